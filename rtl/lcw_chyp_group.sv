// Reduction of the ten flip paths of one position
//
// Every bit gets the smallest metric among the paths that agree with M's bit
// and among those that differ, and the group's best path is found in tie
// order. Rather than a compare tree per bit, we compare every pair of paths
// once, by metric and then tie order, and each bit takes the one member of its
// set that is ahead of all the others. Positions from TREE_POS_N up cannot
// differ from M in this group, so they take the group minimum as the agreeing
// value and no differing one. Three cycles from the paths to the result, one
// group per cycle.
module lcw_chyp_group
  import lcw_pkg::*;
  import lcw_chyp_pkg::*;
#(
    parameter int unsigned TREE_POS_N = POS_N
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  lcw_lane_t [FLIP_N-1:0] i_path,
    input  lcw_mod_e  [ POS_N-1:0] i_mods,
    input  bits_t                  i_m_bits,
    output bit_key_t               o_key,
    output best_t                  o_best
);

  localparam int unsigned PAIR_N = FLIP_N * (FLIP_N - 1) / 2;

  typedef logic [FLIP_N-1:0] members_t;
  typedef logic [PAIR_N-1:0] pairs_t;

  // Bit of the pair r < s
  function automatic int unsigned pair_of(int unsigned r, int unsigned s);
    return r * FLIP_N - r * (r + 1) / 2 + s - r - 1;
  endfunction

  // Stage 1: labels, in tie order
  best_t [FLIP_N-1:0] path_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned r = 0; r < FLIP_N; r++) begin
      path_r[r].valid  <= i_path[tie_lane(r)].valid;
      path_r[r].metric <= i_path[tie_lane(r)].metric;
      path_r[r].bits   <= symbol_bits(i_path[tie_lane(r)].sym, i_mods);
    end
  end

  // Stage 2: every pair compared, and the members of every per-bit set. Path
  // r is ahead of path s when its key is smaller, or equal with r first in
  // tie order.
  pairs_t ahead_r;
  members_t [TREE_POS_N-1:0][BIT_N-1:0][POL_N-1:0] member_r;
  best_t [FLIP_N-1:0] path_r2;

  always_ff @(posedge i_clk) begin
    for (int unsigned r = 0; r < FLIP_N; r++) begin
      for (int unsigned s = r + 1; s < FLIP_N; s++) begin
        ahead_r[pair_of(r, s)] <= {~path_r[r].valid, path_r[r].metric} <=
            {~path_r[s].valid, path_r[s].metric};
      end
      for (int unsigned k = 0; k < TREE_POS_N; k++) begin
        for (int unsigned b = 0; b < BIT_N; b++) begin
          member_r[k][b][AGREE][r]  <= path_r[r].valid && path_r[r].bits[k][b] == i_m_bits[k][b];
          member_r[k][b][DIFFER][r] <= path_r[r].valid && path_r[r].bits[k][b] != i_m_bits[k][b];
        end
      end
    end
    path_r2 <= path_r;
  end

  // Stage 3: the member ahead of every other member of its set
  function automatic logic is_ahead(int unsigned r, int unsigned s, pairs_t ahead);
    return (r < s) ? ahead[pair_of(r, s)] : !ahead[pair_of(s, r)];
  endfunction

  function automatic members_t first_of(members_t members, pairs_t ahead);
    members_t first;
    for (int unsigned r = 0; r < FLIP_N; r++) begin
      first[r] = members[r];
      for (int unsigned s = 0; s < FLIP_N; s++) begin
        if (s != r) begin
          first[r] = first[r] && (!members[s] || is_ahead(r, s, ahead));
        end
      end
    end
    return first;
  endfunction

  // The winner is one-hot, or none for an empty set, whose key is then all
  // flag and no metric
  function automatic key_t key_of(members_t first, best_t [FLIP_N-1:0] path);
    lcw_met_t metric;
    metric = '0;
    for (int unsigned r = 0; r < FLIP_N; r++) begin
      metric = metric | (first[r] ? path[r].metric : '0);
    end
    return {first == '0, metric};
  endfunction

  bit_key_t key_min;
  members_t best_first;
  best_t best;

  // Every path takes part in the best pick, the invalid ones ordered last
  always_comb begin
    best_first = first_of('1, ahead_r);
    best = '0;
    for (int unsigned r = 0; r < FLIP_N; r++) begin
      best = best | (best_first[r] ? path_r2[r] : '0);
    end
    for (int unsigned k = 0; k < TREE_POS_N; k++) begin
      for (int unsigned b = 0; b < BIT_N; b++) begin
        for (int unsigned v = 0; v < POL_N; v++) begin
          key_min[k][b][v] = key_of(first_of(member_r[k][b][v], ahead_r), path_r2);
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

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Exactly one path leads, so the best pick selects one path whole
  a_one_best :
  assert property (!$isunknown(ahead_r) |-> $onehot(best_first));
`endif

endmodule
