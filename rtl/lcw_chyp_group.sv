// Reduction of eight flip paths of one position
//
// Every bit gets the smallest metric among the paths that agree with M's bit
// and among those that differ, and the group's best path is found in tie
// order. Positions from TREE_POS_N up cannot differ from M in this group, so
// they take the group minimum as the agreeing value and no differing one.
// Four cycles from the paths to the result, one compare level per cycle and
// one group per cycle.
module lcw_chyp_group
  import lcw_pkg::*;
  import lcw_chyp_pkg::*;
#(
    parameter int unsigned TREE_POS_N = POS_N
) (
    input  logic                   i_clk,
    input  lcw_lane_t [FLIP_N-1:0] i_path,
    input  lcw_mod_e  [ POS_N-1:0] i_mods,
    input  bits_t                  i_m_bits,
    output bit_key_t               o_key,
    output best_t                  o_best
);

  localparam int unsigned HALF_N = FLIP_N / 4;
  localparam int unsigned PAIR_N = FLIP_N / 2;

  // Labels
  best_t [FLIP_N-1:0] path_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned f = 0; f < FLIP_N; f++) begin
      path_r[f].valid  <= i_path[f].valid;
      path_r[f].metric <= i_path[f].metric;
      path_r[f].bits   <= symbol_bits(i_path[f].sym, i_mods);
    end
  end

  // Eight paths to four
  key_t [TREE_POS_N-1:0][BIT_N-1:0][POL_N-1:0][FLIP_N-1:0] key;
  key_t [TREE_POS_N-1:0][BIT_N-1:0][POL_N-1:0][PAIR_N-1:0] key_pair_r;
  best_t [FLIP_N-1:0] ordered;
  best_t [PAIR_N-1:0] best_pair_r;

  always_comb begin
    for (int unsigned f = 0; f < FLIP_N; f++) begin
      ordered[f] = path_r[tie_lane(f)];
      for (int unsigned k = 0; k < TREE_POS_N; k++) begin
        for (int unsigned b = 0; b < BIT_N; b++) begin
          key[k][b][AGREE][f] = {
            ~(path_r[f].valid && path_r[f].bits[k][b] == i_m_bits[k][b]), path_r[f].metric
          };
          key[k][b][DIFFER][f] = {
            ~(path_r[f].valid && path_r[f].bits[k][b] != i_m_bits[k][b]), path_r[f].metric
          };
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < PAIR_N; p++) begin
      for (int unsigned k = 0; k < TREE_POS_N; k++) begin
        for (int unsigned b = 0; b < BIT_N; b++) begin
          for (int unsigned v = 0; v < POL_N; v++) begin
            key_pair_r[k][b][v][p] <= min_key(key[k][b][v][2*p], key[k][b][v][2*p+1]);
          end
        end
      end
      best_pair_r[p] <= pick_best(ordered[2*p], ordered[2*p+1]);
    end
  end

  // Four to two
  key_t [TREE_POS_N-1:0][BIT_N-1:0][POL_N-1:0][HALF_N-1:0] key_half_r;
  best_t [HALF_N-1:0] best_half_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned h = 0; h < HALF_N; h++) begin
      for (int unsigned k = 0; k < TREE_POS_N; k++) begin
        for (int unsigned b = 0; b < BIT_N; b++) begin
          for (int unsigned v = 0; v < POL_N; v++) begin
            key_half_r[k][b][v][h] <= min_key(key_pair_r[k][b][v][2*h], key_pair_r[k][b][v][2*h+1]);
          end
        end
      end
      best_half_r[h] <= pick_best(best_pair_r[2*h], best_pair_r[2*h+1]);
    end
  end

  // Last level, the best path's metric being the group minimum
  bit_key_t key_min;
  best_t best;

  always_comb begin
    best = pick_best(best_half_r[0], best_half_r[1]);
    for (int unsigned k = 0; k < TREE_POS_N; k++) begin
      for (int unsigned b = 0; b < BIT_N; b++) begin
        for (int unsigned v = 0; v < POL_N; v++) begin
          key_min[k][b][v] = min_key(key_half_r[k][b][v][0], key_half_r[k][b][v][1]);
        end
      end
    end
    for (int unsigned k = TREE_POS_N; k < POS_N; k++) begin
      for (int unsigned b = 0; b < BIT_N; b++) begin
        key_min[k][b][AGREE]  = {~best.valid, best.metric};
        key_min[k][b][DIFFER] = '1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_key  <= key_min;
    o_best <= best;
  end

endmodule
