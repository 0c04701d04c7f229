// List minimum and per-bit list minima of the counter-hypothesis unit
//
// The three phases of a slot stream through one reduction and each phase is
// folded into the accumulators, which hold the whole list seven cycles after
// phase 0. Within a phase we compare every pair of lanes once, by metric and
// then lane, and the list minimum and every per-bit set take the one lane that
// is ahead of all the others in the set. The list minimum keeps the lowest
// slot on ties, and every bit gets the smallest metric with that bit at 0 and
// at 1, kept as a key whose top bit marks an empty set.
module lcw_chyp_list
  import lcw_pkg::*;
  import lcw_chyp_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  lcw_lane_t [LANE_N-1:0]                       i_lane,
    input  lcw_mod_e  [ POS_N-1:0]                       i_mods,
    input  logic                                         i_first,
    output lcw_lane_t                                    o_min,
    output bits_t                                        o_min_bits,
    output key_t      [ POS_N-1:0][BIT_N-1:0][POL_N-1:0] o_bit_key
);

  localparam int unsigned PAIR_N = LANE_N * (LANE_N - 1) / 2;

  typedef logic [LANE_N-1:0] members_t;
  typedef logic [PAIR_N-1:0] pairs_t;
  typedef members_t [POS_N-1:0][BIT_N-1:0][POL_N-1:0] bit_members_t;

  typedef struct packed {
    key_t key;
    lcw_lane_t lane;
    bits_t bits;
  } cand_t;

  // Bit of the lane pair l < m
  function automatic int unsigned pair_of(int unsigned l, int unsigned m);
    return l * LANE_N - l * (l + 1) / 2 + m - l - 1;
  endfunction

  function automatic logic is_ahead(int unsigned l, int unsigned m, pairs_t ahead);
    return (l < m) ? ahead[pair_of(l, m)] : !ahead[pair_of(m, l)];
  endfunction

  function automatic members_t first_of(members_t members, pairs_t ahead);
    members_t first;
    for (int unsigned l = 0; l < LANE_N; l++) begin
      first[l] = members[l];
      for (int unsigned m = 0; m < LANE_N; m++) begin
        if (m != l) begin
          first[l] = first[l] && (!members[m] || is_ahead(l, m, ahead));
        end
      end
    end
    return first;
  endfunction

  // Earlier phases win ties, so M is the lowest slot of equal metrics
  function automatic cand_t pick(cand_t a, cand_t b);
    return (b.key < a.key) ? b : a;
  endfunction

  // Stage 1: labels
  lcw_lane_t [LANE_N-1:0] lane_r;
  bits_t     [LANE_N-1:0] bits_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < LANE_N; l++) begin
      lane_r[l] <= i_lane[l];
      bits_r[l] <= symbol_bits(i_lane[l].sym, i_mods);
    end
  end

  // Stage 2: every pair of lanes compared, lane l ahead of lane m when its
  // key is smaller or equal with l < m, and the members of every per-bit set
  pairs_t ahead_r;
  bit_members_t member_r;
  lcw_lane_t [LANE_N-1:0] lane_r2;
  bits_t [LANE_N-1:0] bits_r2;

  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < LANE_N; l++) begin
      for (int unsigned m = l + 1; m < LANE_N; m++) begin
        ahead_r[pair_of(l, m)] <= {~lane_r[l].valid, lane_r[l].metric} <=
            {~lane_r[m].valid, lane_r[m].metric};
      end
      for (int unsigned k = 0; k < POS_N; k++) begin
        for (int unsigned b = 0; b < BIT_N; b++) begin
          for (int unsigned v = 0; v < POL_N; v++) begin
            member_r[k][b][v][l] <= lane_r[l].valid && (bits_r[l][k][b] == v[0]);
          end
        end
      end
    end
    lane_r2 <= lane_r;
    bits_r2 <= bits_r;
  end

  // Stage 3: the lane ahead of every other lane of each set. The phase minimum
  // is taken over all lanes, with the empty ones ordered last.
  members_t min_first_r;
  bit_members_t first_r;
  lcw_lane_t [LANE_N-1:0] lane_r3;
  bits_t [LANE_N-1:0] bits_r3;

  always_ff @(posedge i_clk) begin
    min_first_r <= first_of('1, ahead_r);
    for (int unsigned k = 0; k < POS_N; k++) begin
      for (int unsigned b = 0; b < BIT_N; b++) begin
        for (int unsigned v = 0; v < POL_N; v++) begin
          first_r[k][b][v] <= first_of(member_r[k][b][v], ahead_r);
        end
      end
    end
    lane_r3 <= lane_r2;
    bits_r3 <= bits_r2;
  end

  // Stage 4: the phase's results, selected from the one-hot winners. An empty
  // set has no winner and gets the flag alone.
  cand_t cand_phase;
  cand_t cand_phase_r;
  key_t [POS_N-1:0][BIT_N-1:0][POL_N-1:0] key_phase;
  key_t [POS_N-1:0][BIT_N-1:0][POL_N-1:0] key_phase_r;
  lcw_met_t metric;

  always_comb begin
    cand_phase = '0;
    for (int unsigned l = 0; l < LANE_N; l++) begin
      if (min_first_r[l]) begin
        cand_phase = cand_phase | {{~lane_r3[l].valid, lane_r3[l].metric}, lane_r3[l], bits_r3[l]};
      end
    end
    for (int unsigned k = 0; k < POS_N; k++) begin
      for (int unsigned b = 0; b < BIT_N; b++) begin
        for (int unsigned v = 0; v < POL_N; v++) begin
          metric = '0;
          for (int unsigned l = 0; l < LANE_N; l++) begin
            metric = metric | (first_r[k][b][v][l] ? lane_r3[l].metric : '0);
          end
          key_phase[k][b][v] = {first_r[k][b][v] == '0, metric};
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cand_phase_r <= cand_phase;
    key_phase_r  <= key_phase;
  end

  // Fold over phases
  cand_t cand_acc_r;
  cand_t cand_acc_nxt;
  key_t [POS_N-1:0][BIT_N-1:0][POL_N-1:0] key_acc_r;
  key_t [POS_N-1:0][BIT_N-1:0][POL_N-1:0] key_acc_nxt;

  always_comb begin
    cand_acc_nxt = i_first ? cand_phase_r : pick(cand_acc_r, cand_phase_r);
    for (int unsigned k = 0; k < POS_N; k++) begin
      for (int unsigned b = 0; b < BIT_N; b++) begin
        for (int unsigned v = 0; v < POL_N; v++) begin
          key_acc_nxt[k][b][v] = i_first ? key_phase_r[k][b][v] :
              min_key(key_acc_r[k][b][v], key_phase_r[k][b][v]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cand_acc_r <= cand_acc_nxt;
    key_acc_r  <= key_acc_nxt;
  end

  assign o_min      = cand_acc_r.lane;
  assign o_min_bits = cand_acc_r.bits;
  assign o_bit_key  = key_acc_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Exactly one lane leads a phase, so its minimum is one lane whole
  a_one_min :
  assert property (!$isunknown($past(ahead_r)) |-> $onehot(min_first_r));
`endif

endmodule
