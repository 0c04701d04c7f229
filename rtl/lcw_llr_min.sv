// Per-dimension decision and bit metric differences
//
// A slot's metric is the sum of two PEDs and its prior penalty. One minimum tree over the 32 PAM
// slots gives the decision and the smallest metric of every aligned block of 2, 4, 8 and 16
// slots. The 1024-QAM label bits c0 to c3 are constant on such blocks, so their per-bit minima
// come from block minima, and only c4 has leaves of its own. A lower modulation sits on the inner
// slots, where its bit j > 0 is 1024-QAM bit j + 4 - mod (bit 1 inverted), so the same trees
// serve every modulation. A bit with a prior has its own converted prior taken out of the signed
// difference in the last step, which gives its extrinsic value, and the inversion then sets the
// sign.
module lcw_llr_min
  import lcw_pkg::*;
#(
    localparam int unsigned VAL_N   = PAM_MAX,
    localparam int unsigned LABEL_N = BIT_N / DIM_N,
    localparam int unsigned SLOT_W  = $clog2(VAL_N)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic      [        3:1]          i_stage_clk,
    // Stage 3 loads in this cycle, for the checks only
    input  logic                             i_check,
    input  lcw_mod_e                         i_mod,
    input  lcw_met_t  [  VAL_N-1:0]          i_ped_a,
    input  lcw_met_t  [  VAL_N-1:0]          i_ped_b,
    input  lcw_penv_t [  VAL_N-1:0]          i_pen,
    // Own priors of the label bits, a cycle after the PEDs
    input  logic      [LABEL_N-1:0]          i_nz,
    input  logic      [LABEL_N-1:0]          i_neg,
    input  lcw_pen_t  [LABEL_N-1:0]          i_prior_pen,
    output logic      [LABEL_N-1:0][MET_W:0] o_mag,
    output logic      [LABEL_N-1:0]          o_negative,
    output logic      [LABEL_N-1:0]          o_extrinsic,
    output logic      [ SLOT_W-1:0]          o_argmin
);

  localparam int unsigned LAST = LABEL_N - 1;
  localparam int unsigned PAIR_N = VAL_N / 2;
  localparam int unsigned QUAD_N = VAL_N / 4;
  localparam int unsigned OCT_N = VAL_N / 8;
  localparam int unsigned KEY_W = MET_W + 1;
  localparam int unsigned KEY_DIFF_W = KEY_W + 1;
  localparam int unsigned SUM_W = MET_W + 3;

  // A key is the metric with an empty flag on top, so an empty node loses every compare
  typedef logic [KEY_W-1:0] key_t;
  typedef logic signed [KEY_DIFF_W-1:0] diff_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  typedef struct packed {
    key_t key;
    logic [SLOT_W-1:0] slot;
  } node_t;

  function automatic int slot_value(int slot);
    return 2 * slot - (VAL_N - 1);
  endfunction

  function automatic int label_bit(int value, int index);
    int level;
    int half;
    if (index == 0) begin
      return (value < 0) ? 1 : 0;
    end
    level = (value < 0) ? -value : value;
    half  = VAL_N / 2;
    for (int step = 1; step < index; step++) begin
      level = (level > half) ? level - half : half - level;
      half  = half / 2;
    end
    return (level > half) ? 1 : 0;
  endfunction

  function automatic logic [VAL_N-1:0] grid_mask(lcw_mod_e mod);
    logic [VAL_N-1:0] mask;
    int value;
    for (int slot = 0; slot < int'(VAL_N); slot++) begin
      value = slot_value(slot);
      mask[slot] = ((value < 0) ? -value : value) <= int'(pam_size(mod)) - 1;
    end
    return mask;
  endfunction

  // Leaf k of the slots whose bit c4 is bit_value, in ascending order
  function automatic int last_leaf(int bit_value, int leaf);
    int found;
    found = 0;
    for (int slot = 0; slot < int'(VAL_N); slot++) begin
      if (label_bit(slot_value(slot), LAST) == bit_value) begin
        if (found == leaf) begin
          return slot;
        end
        found++;
      end
    end
    return 0;
  endfunction

  // Block k of size 2^(4 - index) among those whose label bit index is bit_value
  function automatic int label_block(int index, int bit_value, int block);
    int size;
    int found;
    size  = 1 << (LAST - index);
    found = 0;
    for (int start = 0; start < int'(VAL_N); start += size) begin
      if (label_bit(slot_value(start), index) == bit_value) begin
        if (found == block) begin
          return start / size;
        end
        found++;
      end
    end
    return 0;
  endfunction

  // 1024-QAM tree that holds the modulation's label bit index
  function automatic int bit_tree(lcw_mod_e mod, int index);
    return (index == 0) ? 0 : index + int'(LAST) - int'(mod);
  endfunction

  // The modulation's label bit index reads as the inverse of its tree's bit, taken at value 1
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic tree_inverted(lcw_mod_e mod, int index);
    logic [LABEL_N-1:0] label;
    label = pam_label(mod, lcw_sym_t'(1));
    return label[index] != 1'(label_bit(1, bit_tree(mod, index)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic key_t key_min(key_t first, key_t second);
    return (first <= second) ? first : second;
  endfunction

  // Ties go to the first node, which holds the lower slots
  function automatic node_t node_min(node_t first, node_t second, int level);
    node_t result;
    if (first.key <= second.key) begin
      result = first;
    end else begin
      result = second;
      result.slot[level-1] = 1'b1;
    end
    return result;
  endfunction

  // A metric saturates at MET_MAX, so a second node that reaches it is never lower. The flag is
  // a three-input sum beside the six-input compare, and each is written as one sum so that it
  // maps to carry-save adders and a single carry chain.
  function automatic logic second_lower(lcw_met_t first_a, lcw_met_t first_b, lcw_penv_t first_pen,
                                        lcw_met_t second_a, lcw_met_t second_b,
                                        lcw_penv_t second_pen);
    return sum_t'(second_a) + sum_t'(second_b) + sum_t'(second_pen) < sum_t'(MET_MAX) &&
        sum_t'(second_a) + sum_t'(second_b) + sum_t'(second_pen) - sum_t'(first_a) -
        sum_t'(first_b) - sum_t'(first_pen) < 0;
  endfunction

  // Stage 1: metrics, and beside the adds the first tree level from six-input compares
  logic [VAL_N-1:0] on_grid;
  lcw_met_t [VAL_N-1:0] metric;
  node_t [PAIR_N-1:0] pair_nxt;
  node_t [PAIR_N-1:0] pair_r1;
  key_t [1:0][PAIR_N/2-1:0] last_nxt;
  key_t [1:0][PAIR_N/2-1:0] last_r1;
  lcw_mod_e mod_r1;

  assign on_grid = grid_mask(i_mod);

  always_comb begin
    sum_t total;
    for (int slot = 0; slot < int'(VAL_N); slot++) begin
      total = sum_t'(i_ped_a[slot]) + sum_t'(i_ped_b[slot]) + sum_t'(i_pen[slot]);
      metric[slot] = (total >= sum_t'(MET_MAX)) ? MET_MAX : MET_W'(total);
    end
  end

  for (genvar pair = 0; pair < PAIR_N; pair++) begin : g_pair
    localparam int FIRST = 2 * pair;
    localparam int SECOND = 2 * pair + 1;
    logic take_second;

    assign take_second = on_grid[SECOND] && (!on_grid[FIRST] || second_lower(
        i_ped_a[FIRST],
        i_ped_b[FIRST],
        i_pen[FIRST],
        i_ped_a[SECOND],
        i_ped_b[SECOND],
        i_pen[SECOND]
    ));

    always_comb begin
      pair_nxt[pair] = '0;
      pair_nxt[pair].key = take_second ? {1'b0, metric[SECOND]} : {!on_grid[FIRST], metric[FIRST]};
      pair_nxt[pair].slot[0] = take_second;
    end
  end

  for (genvar bit_value = 0; bit_value < 2; bit_value++) begin : g_last_value
    for (genvar pair = 0; pair < PAIR_N / 2; pair++) begin : g_last_pair
      localparam int FIRST = last_leaf(bit_value, 2 * pair);
      localparam int SECOND = last_leaf(bit_value, 2 * pair + 1);
      logic take_second;

      assign take_second = on_grid[SECOND] && (!on_grid[FIRST] || second_lower(
          i_ped_a[FIRST],
          i_ped_b[FIRST],
          i_pen[FIRST],
          i_ped_a[SECOND],
          i_ped_b[SECOND],
          i_pen[SECOND]
      ));
      assign last_nxt[bit_value][pair] = take_second ? {1'b0, metric[SECOND]} :
          {!on_grid[FIRST], metric[FIRST]};
    end
  end

  always_ff @(posedge i_stage_clk[1]) begin
    pair_r1 <= pair_nxt;
    last_r1 <= last_nxt;
    mod_r1  <= i_mod;
  end

  // Stage 2: two more levels down to blocks of eight, and two candidates a bit value for c2 to c4
  node_t [QUAD_N-1:0] quad;
  node_t [OCT_N-1:0] oct_nxt;
  node_t [OCT_N-1:0] oct_r2;
  key_t [LAST:2][1:0][1:0] cand_nxt;
  key_t [LAST:2][1:0][1:0] cand_r2;
  lcw_mod_e mod_r2;

  always_comb begin
    for (int block = 0; block < int'(QUAD_N); block++) begin
      quad[block] = node_min(pair_r1[2*block], pair_r1[2*block+1], 2);
    end
    for (int block = 0; block < int'(OCT_N); block++) begin
      oct_nxt[block] = node_min(quad[2*block], quad[2*block+1], 3);
    end
  end

  for (genvar bit_value = 0; bit_value < 2; bit_value++) begin : g_cand_value
    key_t [3:0] last_level2;
    key_t [3:0] pair_level2;
    key_t [3:0] quad_level1;

    for (genvar node = 0; node < 4; node++) begin : g_level2
      localparam int FIRST_PAIR = label_block(LAST - 1, bit_value, 2 * node);
      localparam int SECOND_PAIR = label_block(LAST - 1, bit_value, 2 * node + 1);
      localparam int QUAD = label_block(LAST - 2, bit_value, node);

      assign last_level2[node] = key_min(last_r1[bit_value][2*node], last_r1[bit_value][2*node+1]);
      assign pair_level2[node] = key_min(pair_r1[FIRST_PAIR].key, pair_r1[SECOND_PAIR].key);
      assign quad_level1[node] = quad[QUAD].key;
    end

    for (genvar node = 0; node < 2; node++) begin : g_cand
      assign cand_nxt[LAST][bit_value][node] = key_min(last_level2[2*node], last_level2[2*node+1]);
      assign cand_nxt[LAST-1][bit_value][node] = key_min(
          pair_level2[2*node], pair_level2[2*node+1]
      );
      assign cand_nxt[LAST-2][bit_value][node] = key_min(
          quad_level1[2*node], quad_level1[2*node+1]
      );
    end
  end

  // Own priors per tree: the signed term that moves the tree's difference (cand1 - cand0) to the
  // extrinsic value, and whether the tree reads the bit inverted. Trees no bit uses take none.
  logic [LAST:0] tree_nz_nxt;
  logic [LAST:0] tree_add_nxt;
  logic [LAST:0] tree_flip_nxt;
  lcw_pen_t [LAST:0] tree_pen_nxt;
  logic [LAST:0] tree_nz_r2;
  logic [LAST:0] tree_add_r2;
  logic [LAST:0] tree_flip_r2;
  lcw_pen_t [LAST:0] tree_pen_r2;

  always_comb begin
    tree_nz_nxt   = '0;
    tree_add_nxt  = '0;
    tree_flip_nxt = '0;
    tree_pen_nxt  = '0;
    for (int index = 0; index < int'(LABEL_N); index++) begin
      for (int tree = 0; tree <= int'(LAST); tree++) begin
        if (index <= int'(mod_r1) && bit_tree(mod_r1, index) == tree) begin
          tree_nz_nxt[tree]   = i_nz[index];
          tree_add_nxt[tree]  = i_neg[index] ^ tree_inverted(mod_r1, index);
          tree_flip_nxt[tree] = tree_inverted(mod_r1, index);
          tree_pen_nxt[tree]  = i_nz[index] ? i_prior_pen[index] : '0;
        end
      end
    end
  end

  always_ff @(posedge i_stage_clk[2]) begin
    oct_r2 <= oct_nxt;
    cand_r2 <= cand_nxt;
    mod_r2 <= mod_r1;
    tree_nz_r2 <= tree_nz_nxt;
    tree_add_r2 <= tree_add_nxt;
    tree_flip_r2 <= tree_flip_nxt;
    tree_pen_r2 <= tree_pen_nxt;
  end

  // Stage 3: the last two levels of the decision, and each bit's difference of the two minima in
  // one step. The four differences of each sign, with the own prior as a third term, are formed
  // beside the compares, so no adder follows a compare. c1 and c0 take their candidates from the
  // blocks of eight.
  key_t [LAST:0][1:0][1:0] cand;
  logic [LAST:0][MET_W:0] tree_mag;
  logic [LAST:0] tree_negative;
  logic [LABEL_N-1:0][MET_W:0] mag_nxt;
  logic [LABEL_N-1:0] negative_nxt;
  logic [LABEL_N-1:0] extrinsic_nxt;
  node_t [1:0] half;
  logic [SLOT_W-1:0] argmin_nxt;

  assign cand[LAST:2] = cand_r2;

  for (genvar bit_value = 0; bit_value < 2; bit_value++) begin : g_oct_cand
    localparam int HALF = label_block(0, bit_value, 0);

    for (genvar node = 0; node < 2; node++) begin : g_node
      localparam int OCT = label_block(1, bit_value, node);

      assign cand[1][bit_value][node] = oct_r2[OCT].key;
      assign cand[0][bit_value][node] = oct_r2[2*HALF+node].key;
    end
  end

  always_comb begin
    logic zero_second;
    logic one_second;
    diff_t [1:0][1:0] forward;
    diff_t [1:0][1:0] backward;
    diff_t own;
    diff_t forward_pick;
    diff_t backward_pick;
    for (int tree = 0; tree <= int'(LAST); tree++) begin
      zero_second = cand[tree][0][1] < cand[tree][0][0];
      one_second = cand[tree][1][1] < cand[tree][1][0];
      own = tree_add_r2[tree] ? diff_t'(tree_pen_r2[tree]) : -diff_t'(tree_pen_r2[tree]);
      for (int zero = 0; zero < 2; zero++) begin
        for (int one = 0; one < 2; one++) begin
          forward[zero][one]  = diff_t'(cand[tree][0][zero]) - diff_t'(cand[tree][1][one]) - own;
          backward[zero][one] = diff_t'(cand[tree][1][one]) - diff_t'(cand[tree][0][zero]) + own;
        end
      end
      forward_pick = forward[zero_second][one_second];
      backward_pick = backward[zero_second][one_second];
      tree_mag[tree] = (MET_W + 1)'(backward_pick[KEY_DIFF_W-1] ? forward_pick : backward_pick);
      tree_negative[tree] = tree_flip_r2[tree] ? forward_pick[KEY_DIFF_W-1] :
          backward_pick[KEY_DIFF_W-1];
    end

    // Bits past the modulation's own read as zero
    for (int index = 0; index < int'(LABEL_N); index++) begin
      mag_nxt[index] = '0;
      negative_nxt[index] = 1'b0;
      extrinsic_nxt[index] = 1'b0;
      for (int tree = 0; tree <= int'(LAST); tree++) begin
        if (index <= int'(mod_r2) && bit_tree(mod_r2, index) == tree) begin
          mag_nxt[index] = tree_mag[tree];
          negative_nxt[index] = tree_negative[tree];
          extrinsic_nxt[index] = tree_nz_r2[tree];
        end
      end
    end
  end

  always_comb begin
    for (int block = 0; block < 2; block++) begin
      half[block] = node_min(oct_r2[2*block], oct_r2[2*block+1], 4);
    end
    argmin_nxt = (half[0].key <= half[1].key) ? half[0].slot : half[1].slot | SLOT_W'(PAIR_N);
  end

  always_ff @(posedge i_stage_clk[3]) begin
    o_mag <= mag_nxt;
    o_negative <= negative_nxt;
    o_extrinsic <= extrinsic_nxt;
    o_argmin <= argmin_nxt;
  end

`ifndef SYNTHESIS
  // The own prior put back onto each bit's result gives the a posteriori difference, whose sign
  // must agree with the decision's label bit
  typedef logic signed [MET_W+1:0] post_t;

  logic [LABEL_N-1:0] post_agrees;

  always_comb begin
    post_t post;
    logic [LABEL_N-1:0] label;
    label = pam_label(mod_r2, lcw_sym_t'(slot_value(int'(argmin_nxt))));
    post  = '0;
    for (int index = 0; index < int'(LABEL_N); index++) begin
      post_agrees[index] = 1'b1;
      for (int tree = 0; tree <= int'(LAST); tree++) begin
        if (index <= int'(mod_r2) && bit_tree(
                mod_r2, index
            ) == tree && !cand[tree][0][0][MET_W] && !cand[tree][1][0][MET_W]) begin
          post = negative_nxt[index] ? -post_t'(mag_nxt[index]) : post_t'(mag_nxt[index]);
          post += (tree_add_r2[tree] ^ tree_flip_r2[tree]) ? -post_t'(tree_pen_r2[tree]) :
              post_t'(tree_pen_r2[tree]);
          post_agrees[index] = label[index] ? post <= 0 : post >= 0;
        end
      end
    end
  end

  a_post_sign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_check |-> post_agrees == '1);
`endif

endmodule
