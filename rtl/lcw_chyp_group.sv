// Reduction of the ten flip paths of one position
//
// Every bit gets the smallest metric among the paths that agree with M's bit
// and among those that differ, and the group's best path is found in tie
// order. Positions from TREE_POS_N up cannot differ from M in this group, so
// they take the group minimum as the agreeing value and no differing one.
// The ten paths go down to five, three, two and one, an odd last entry
// passing a level unchanged, so five cycles from the paths to the result at
// one compare level per cycle and one group per cycle.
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

  localparam int unsigned PAIR_N = (FLIP_N + 1) / 2;
  localparam int unsigned TRIO_N = (PAIR_N + 1) / 2;
  localparam int unsigned DUO_N = (TRIO_N + 1) / 2;

  typedef key_t [TREE_POS_N-1:0][BIT_N-1:0][POL_N-1:0] tree_key_t;

  function automatic tree_key_t merge(tree_key_t a, tree_key_t b);
    tree_key_t result;
    for (int unsigned k = 0; k < TREE_POS_N; k++) begin
      for (int unsigned b_index = 0; b_index < BIT_N; b_index++) begin
        for (int unsigned v = 0; v < POL_N; v++) begin
          result[k][b_index][v] = min_key(a[k][b_index][v], b[k][b_index][v]);
        end
      end
    end
    return result;
  endfunction

  // Labels
  best_t [FLIP_N-1:0] path_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned f = 0; f < FLIP_N; f++) begin
      path_r[f].valid  <= i_path[f].valid;
      path_r[f].metric <= i_path[f].metric;
      path_r[f].bits   <= symbol_bits(i_path[f].sym, i_mods);
    end
  end

  // Ten paths to five
  tree_key_t [FLIP_N-1:0] key;
  best_t [FLIP_N-1:0] ordered;
  tree_key_t [PAIR_N-1:0] key_pair_r;
  best_t [PAIR_N-1:0] best_pair_r;

  always_comb begin
    for (int unsigned f = 0; f < FLIP_N; f++) begin
      ordered[f] = path_r[tie_lane(f)];
      for (int unsigned k = 0; k < TREE_POS_N; k++) begin
        for (int unsigned b = 0; b < BIT_N; b++) begin
          key[f][k][b][AGREE] = {
            ~(path_r[f].valid && path_r[f].bits[k][b] == i_m_bits[k][b]), path_r[f].metric
          };
          key[f][k][b][DIFFER] = {
            ~(path_r[f].valid && path_r[f].bits[k][b] != i_m_bits[k][b]), path_r[f].metric
          };
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < PAIR_N; p++) begin
      key_pair_r[p]  <= merge(key[2*p], key[2*p+1]);
      best_pair_r[p] <= pick_best(ordered[2*p], ordered[2*p+1]);
    end
  end

  // Five to three
  tree_key_t [TRIO_N-1:0] key_trio_r;
  best_t [TRIO_N-1:0] best_trio_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned t = 0; t < PAIR_N / 2; t++) begin
      key_trio_r[t]  <= merge(key_pair_r[2*t], key_pair_r[2*t+1]);
      best_trio_r[t] <= pick_best(best_pair_r[2*t], best_pair_r[2*t+1]);
    end
    key_trio_r[TRIO_N-1]  <= key_pair_r[PAIR_N-1];
    best_trio_r[TRIO_N-1] <= best_pair_r[PAIR_N-1];
  end

  // Three to two
  tree_key_t [DUO_N-1:0] key_duo_r;
  best_t [DUO_N-1:0] best_duo_r;

  always_ff @(posedge i_clk) begin
    key_duo_r[0]  <= merge(key_trio_r[0], key_trio_r[1]);
    best_duo_r[0] <= pick_best(best_trio_r[0], best_trio_r[1]);
    key_duo_r[1]  <= key_trio_r[2];
    best_duo_r[1] <= best_trio_r[2];
  end

  // Last level, the best path's metric being the group minimum
  tree_key_t key_last;
  bit_key_t key_min;
  best_t best;

  always_comb begin
    best = pick_best(best_duo_r[0], best_duo_r[1]);
    key_last = merge(key_duo_r[0], key_duo_r[1]);
    for (int unsigned k = 0; k < TREE_POS_N; k++) begin
      key_min[k] = key_last[k];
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

`ifndef SYNTHESIS
  // The levels above are written out for exactly ten paths
  initial begin
    a_path_count : assert (FLIP_N == 10 && PAIR_N == 5 && TRIO_N == 3 && DUO_N == 2);
  end
`endif

endmodule
