// Decision and metric differences over the whole hypothesis set
//
// The group results arrive in tie order (positions 3, 2 and 1 on the shared
// reduction, then position 0) and are folded one per cycle into one set of
// per-bit minima and one best flip path. The decision D is that path only when
// it is below M, because the list comes first on ties. A bit whose D value
// agrees with M takes its counter-hypothesis from the members that differ from
// M, and otherwise from those that agree with M, M itself included.
module lcw_chyp_decide
  import lcw_pkg::*;
  import lcw_chyp_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic      [LAT_CHYP:0] i_vld,
    input  bit_key_t               i_upper_key,
    input  best_t                  i_upper_best,
    input  bit_key_t               i_low_key,
    input  best_t                  i_low_best,
    input  m_info_t                i_m,
    input  bits_t                  i_sent,
    output lcw_soft_t              o_soft
);

  function automatic bit_key_t merge_keys(bit_key_t a, bit_key_t b);
    bit_key_t result;
    for (int unsigned k = 0; k < POS_N; k++) begin
      for (int unsigned bit_index = 0; bit_index < BIT_N; bit_index++) begin
        for (int unsigned v = 0; v < POL_N; v++) begin
          result[k][bit_index][v] = min_key(a[k][bit_index][v], b[k][bit_index][v]);
        end
      end
    end
    return result;
  endfunction

  // Fold of the upper groups. The accumulator takes the next RE's first group
  // while position 0 is merged into a register of its own, so the four groups
  // of an RE fit in its three cycles at one merge per cycle.
  bit_key_t acc_key_r;
  bit_key_t acc_key_nxt;
  best_t acc_best_r;
  best_t acc_best_nxt;
  bit_key_t low_key_r;
  best_t low_best_r;
  bit_key_t all_key_r;
  best_t all_best_r;

  always_comb begin
    acc_key_nxt  = i_vld[CYC_MERGE] ? i_upper_key : merge_keys(acc_key_r, i_upper_key);
    acc_best_nxt = i_vld[CYC_MERGE] ? i_upper_best : pick_best(acc_best_r, i_upper_best);
  end

  always_ff @(posedge i_clk) begin
    acc_key_r  <= acc_key_nxt;
    acc_best_r <= acc_best_nxt;
    if (i_vld[CYC_MERGE+2]) begin
      low_key_r  <= i_low_key;
      low_best_r <= i_low_best;
    end
    all_key_r  <= merge_keys(acc_key_r, low_key_r);
    all_best_r <= pick_best(acc_best_r, low_best_r);
  end

  // Decision and counter-hypothesis metrics. Both candidates of every counter
  // are formed beside the decision compare, which then only selects.
  logic take_flip;
  bits_t d_bits;
  lcw_met_t d_metric;
  key_t [POS_N-1:0][BIT_N-1:0] counter_agree;
  key_t [POS_N-1:0][BIT_N-1:0] counter_differ;
  key_t [POS_N-1:0][BIT_N-1:0] counter;
  bits_t d_bits_r;
  lcw_met_t d_metric_r;
  key_t [POS_N-1:0][BIT_N-1:0] counter_r;

  always_comb begin
    take_flip = all_best_r.valid && all_best_r.metric < i_m.metric;
    d_bits    = take_flip ? all_best_r.bits : i_m.bits;
    d_metric  = take_flip ? all_best_r.metric : i_m.metric;
    for (int unsigned k = 0; k < POS_N; k++) begin
      for (int unsigned b = 0; b < BIT_N; b++) begin
        counter_agree[k][b] = min_key(i_m.list_differ[k][b], all_key_r[k][b][DIFFER]);
        counter_differ[k][b] = min_key({1'b0, i_m.metric}, all_key_r[k][b][AGREE]);
        counter[k][b] = (d_bits[k][b] == i_m.bits[k][b]) ? counter_agree[k][b] :
            counter_differ[k][b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    d_bits_r   <= d_bits;
    d_metric_r <= d_metric;
    counter_r  <= counter;
  end

  // Differences
  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < POS_N; k++) begin
      for (int unsigned b = 0; b < BIT_N; b++) begin
        o_soft.valid[k][b] <= i_sent[k][b];
        o_soft.dec[k][b]   <= d_bits_r[k][b];
        o_soft.delta[k][b] <= counter_r[k][b][MET_W-1:0] - d_metric_r;
      end
    end
  end

`ifndef SYNTHESIS
  // Every sent bit has a counter-hypothesis no better than the decision
  for (genvar k = 0; k < POS_N; k++) begin : g_checks
    for (genvar b = 0; b < BIT_N; b++) begin : g_bit
      a_counter_exists :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_vld[CYC_DELTA] && i_sent[k][b] |-> !counter_r[k][b][MET_W]);
      a_counter_not_below :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_vld[CYC_DELTA] && i_sent[k][b] |-> counter_r[k][b][MET_W-1:0] >= d_metric_r);
    end
  end
`endif

endmodule
