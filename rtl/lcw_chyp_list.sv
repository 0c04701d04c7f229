// List minimum and per-bit list minima of the counter-hypothesis unit
//
// The three phases of a slot stream through one set of trees, one compare level
// per cycle, and each phase is folded into the accumulators, which hold the
// whole list seven cycles after phase 0. The list minimum keeps the lowest
// slot on ties, and every bit gets the smallest metric with that bit at 0 and
// at 1, kept as a key whose top bit marks an empty set.
module lcw_chyp_list
  import lcw_pkg::*;
  import lcw_chyp_pkg::*;
(
    input  logic                                         i_clk,
    input  lcw_lane_t [LANE_N-1:0]                       i_lane,
    input  lcw_mod_e  [ POS_N-1:0]                       i_mods,
    input  logic                                         i_first,
    output lcw_lane_t                                    o_min,
    output bits_t                                        o_min_bits,
    output key_t      [ POS_N-1:0][BIT_N-1:0][POL_N-1:0] o_bit_key
);

  localparam int unsigned PAIR_N = LANE_N / 2;
  localparam int unsigned HALF_N = PAIR_N / 2;

  typedef struct packed {
    key_t key;
    lcw_lane_t lane;
    bits_t bits;
  } cand_t;

  // Earlier lanes and phases win ties, so M is the lowest slot of equal metrics
  function automatic cand_t pick(cand_t a, cand_t b);
    return (b.key < a.key) ? b : a;
  endfunction

  // Labels
  lcw_lane_t [LANE_N-1:0] lane_r;
  bits_t     [LANE_N-1:0] bits_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < LANE_N; l++) begin
      lane_r[l] <= i_lane[l];
      bits_r[l] <= symbol_bits(i_lane[l].sym, i_mods);
    end
  end

  // Lanes to pairs
  cand_t [LANE_N-1:0] cand;
  cand_t [PAIR_N-1:0] cand_pair_r;
  key_t [POS_N-1:0][BIT_N-1:0][POL_N-1:0][LANE_N-1:0] lane_key;
  key_t [POS_N-1:0][BIT_N-1:0][POL_N-1:0][PAIR_N-1:0] key_pair_r;

  always_comb begin
    for (int unsigned l = 0; l < LANE_N; l++) begin
      cand[l].key  = {~lane_r[l].valid, lane_r[l].metric};
      cand[l].lane = lane_r[l];
      cand[l].bits = bits_r[l];
      for (int unsigned k = 0; k < POS_N; k++) begin
        for (int unsigned b = 0; b < BIT_N; b++) begin
          for (int unsigned v = 0; v < POL_N; v++) begin
            lane_key[k][b][v][l] = {
              ~(lane_r[l].valid && (bits_r[l][k][b] == v[0])), lane_r[l].metric
            };
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < PAIR_N; p++) begin
      cand_pair_r[p] <= pick(cand[2*p], cand[2*p+1]);
      for (int unsigned k = 0; k < POS_N; k++) begin
        for (int unsigned b = 0; b < BIT_N; b++) begin
          for (int unsigned v = 0; v < POL_N; v++) begin
            key_pair_r[k][b][v][p] <= min_key(lane_key[k][b][v][2*p], lane_key[k][b][v][2*p+1]);
          end
        end
      end
    end
  end

  // Pairs to halves
  cand_t [HALF_N-1:0] cand_half_r;
  key_t [POS_N-1:0][BIT_N-1:0][POL_N-1:0][HALF_N-1:0] key_half_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned h = 0; h < HALF_N; h++) begin
      cand_half_r[h] <= pick(cand_pair_r[2*h], cand_pair_r[2*h+1]);
      for (int unsigned k = 0; k < POS_N; k++) begin
        for (int unsigned b = 0; b < BIT_N; b++) begin
          for (int unsigned v = 0; v < POL_N; v++) begin
            key_half_r[k][b][v][h] <= min_key(key_pair_r[k][b][v][2*h], key_pair_r[k][b][v][2*h+1]);
          end
        end
      end
    end
  end

  // Halves to one
  cand_t cand_phase_r;
  key_t [POS_N-1:0][BIT_N-1:0][POL_N-1:0] key_phase_r;

  always_ff @(posedge i_clk) begin
    cand_phase_r <= pick(cand_half_r[0], cand_half_r[1]);
    for (int unsigned k = 0; k < POS_N; k++) begin
      for (int unsigned b = 0; b < BIT_N; b++) begin
        for (int unsigned v = 0; v < POL_N; v++) begin
          key_phase_r[k][b][v] <= min_key(key_half_r[k][b][v][0], key_half_r[k][b][v][1]);
        end
      end
    end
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
  // Three tree levels reduce exactly eight lanes
  initial begin
    a_lane_count : assert (LANE_N == 8);
  end
`endif

endmodule
