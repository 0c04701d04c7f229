// Per-dimension decision and bit metric differences
//
// We add the two PED halves of every PAM value, then run one minimum tree per
// label bit and bit value and one argmin tree over all values. PAM values sit
// at fixed slots (slot j holds s = 2j - 15), so a tree leaf picks its slot by
// modulation. Three register stages, each on its own clock, and no control
// state.
module lcw_llr_min
  import lcw_pkg::*;
#(
    localparam int unsigned VAL_N   = 16,
    localparam int unsigned LABEL_N = BIT_N / DIM_N,
    localparam int unsigned SLOT_W  = $clog2(VAL_N),
    localparam int unsigned PED_W   = 2 * DIST_SAT_W - PED_SHIFT + 1
) (
    input  logic     [        3:1]            i_stage_clk,
    input  lcw_mod_e                          i_mod,
    input  logic     [  VAL_N-1:0][PED_W-1:0] i_ped_a,
    input  logic     [  VAL_N-1:0][PED_W-1:0] i_ped_b,
    output lcw_met_t [LABEL_N-1:0]            o_delta,
    output logic     [ SLOT_W-1:0]            o_argmin
);

  localparam int unsigned LEAF_N = VAL_N / 2;
  localparam int unsigned KEY_W = MET_W + 1;
  localparam int unsigned DIFF_W = KEY_W + 1;
  localparam logic [KEY_W-1:0] KEY_EMPTY = {1'b1, MET_W'(0)};

  typedef logic [KEY_W-1:0] key_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  // PAM value of slot j, the label bit of a value and whether the slot is on the grid
  function automatic int slot_value(int slot);
    return 2 * slot - (VAL_N - 1);
  endfunction

  function automatic int label_bit(int value, int pam, int index);
    int level;
    int half;
    if (index == 0) begin
      return (value < 0) ? 1 : 0;
    end
    level = (value < 0) ? -value : value;
    half  = pam / 2;
    for (int step = 1; step < index; step++) begin
      level = (level > half) ? level - half : half - level;
      half  = half / 2;
    end
    return (level > half) ? 1 : 0;
  endfunction

  function automatic bit on_grid(int slot, int pam);
    int value;
    value = slot_value(slot);
    return ((value < 0) ? -value : value) <= pam - 1;
  endfunction

  // Slot of leaf k of the set of values whose label bit equals bit_value, or -1
  function automatic int leaf_slot(int mod, int index, int bit_value, int leaf);
    int pam;
    int found;
    pam   = 2 << mod;
    found = 0;
    if ((1 << index) >= pam) begin
      return -1;
    end
    for (int slot = 0; slot < int'(VAL_N); slot++) begin
      if (on_grid(slot, pam) && label_bit(slot_value(slot), pam, index) == bit_value) begin
        if (found == leaf) begin
          return slot;
        end
        found++;
      end
    end
    return -1;
  endfunction

  function automatic key_t key_min(key_t a, key_t b);
    return (a <= b) ? a : b;
  endfunction

  // Stage 1: metrics
  logic [VAL_N-1:0][MET_W-1:0] metric_nxt;
  logic [VAL_N-1:0][MET_W-1:0] metric_r1;
  lcw_mod_e mod_r1;

  always_comb begin
    for (int slot = 0; slot < int'(VAL_N); slot++) begin
      metric_nxt[slot] = MET_W'(i_ped_a[slot]) + MET_W'(i_ped_b[slot]);
    end
  end

  always_ff @(posedge i_stage_clk[1]) begin
    metric_r1 <= metric_nxt;
    mod_r1 <= i_mod;
  end

  // Stage 2: leaves by modulation
  key_t [LABEL_N-1:0][1:0][LEAF_N-1:0] leaf;
  key_t [VAL_N-1:0] arg_leaf;

  for (genvar index = 0; index < LABEL_N; index++) begin : g_label
    for (genvar bit_value = 0; bit_value < 2; bit_value++) begin : g_value
      for (genvar leaf_index = 0; leaf_index < LEAF_N; leaf_index++) begin : g_leaf
        key_t [3:0] choice;
        for (genvar mod = 0; mod < 4; mod++) begin : g_mod
          localparam int SLOT = leaf_slot(mod, index, bit_value, leaf_index);
          if (SLOT >= 0) begin : g_used
            assign choice[mod] = {1'b0, metric_r1[SLOT]};
          end else begin : g_empty
            assign choice[mod] = KEY_EMPTY;
          end
        end
        assign leaf[index][bit_value][leaf_index] = choice[mod_r1];
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < int'(VAL_N); slot++) begin
      arg_leaf[slot] = on_grid(slot, int'(pam_size(mod_r1))) ? {1'b0, metric_r1[slot]} : KEY_EMPTY;
    end
  end

  // Stage 2: two tree levels. Ties go to the lower slot, which is always the left operand.
  key_t [LABEL_N-1:0][1:0][1:0] pair_nxt;
  key_t [LABEL_N-1:0][1:0][1:0] pair_r2;
  key_t [3:0] quad_nxt;
  key_t [3:0] quad_r2;
  logic [3:0][1:0] quad_index_nxt;
  logic [3:0][1:0] quad_index_r2;

  always_comb begin
    for (int index = 0; index < int'(LABEL_N); index++) begin
      for (int bit_value = 0; bit_value < 2; bit_value++) begin
        for (int half = 0; half < 2; half++) begin
          pair_nxt[index][bit_value][half] = key_min(
            key_min(
              leaf[index][bit_value][4*half], leaf[index][bit_value][4*half+1]
            ),
            key_min(
              leaf[index][bit_value][4*half+2], leaf[index][bit_value][4*half+3])
          );
        end
      end
    end
  end

  always_comb begin
    logic left_low;
    logic right_low;
    key_t left;
    key_t right;
    for (int quad = 0; quad < 4; quad++) begin
      left_low = arg_leaf[4*quad] <= arg_leaf[4*quad+1];
      right_low = arg_leaf[4*quad+2] <= arg_leaf[4*quad+3];
      left = left_low ? arg_leaf[4*quad] : arg_leaf[4*quad+1];
      right = right_low ? arg_leaf[4*quad+2] : arg_leaf[4*quad+3];
      if (left <= right) begin
        quad_nxt[quad] = left;
        quad_index_nxt[quad] = {1'b0, !left_low};
      end else begin
        quad_nxt[quad] = right;
        quad_index_nxt[quad] = {1'b1, !right_low};
      end
    end
  end

  always_ff @(posedge i_stage_clk[2]) begin
    pair_r2 <= pair_nxt;
    quad_r2 <= quad_nxt;
    quad_index_r2 <= quad_index_nxt;
  end

  // Stage 3: last level and the difference of the two minima in one step. All four
  // pairwise differences are formed next to the comparisons, so no adder follows a compare.
  lcw_met_t [LABEL_N-1:0] delta_nxt;
  logic [SLOT_W-1:0] argmin_nxt;

  always_comb begin
    logic zero_second;
    logic one_second;
    diff_t [1:0][1:0] forward;
    diff_t [1:0][1:0] backward;
    for (int index = 0; index < int'(LABEL_N); index++) begin
      zero_second = pair_r2[index][0][1] < pair_r2[index][0][0];
      one_second  = pair_r2[index][1][1] < pair_r2[index][1][0];
      for (int zero = 0; zero < 2; zero++) begin
        for (int one = 0; one < 2; one++) begin
          forward[zero][one]  = diff_t'(pair_r2[index][0][zero]) - diff_t'(pair_r2[index][1][one]);
          backward[zero][one] = diff_t'(pair_r2[index][1][one]) - diff_t'(pair_r2[index][0][zero]);
        end
      end
      delta_nxt[index] = MET_W'(forward[zero_second][one_second][DIFF_W-1] ?
                                  backward[zero_second][one_second] :
                                  forward[zero_second][one_second]);
    end
  end

  always_comb begin
    logic low_first;
    logic high_first;
    key_t low;
    key_t high;
    low_first = quad_r2[0] <= quad_r2[1];
    high_first = quad_r2[2] <= quad_r2[3];
    low = low_first ? quad_r2[0] : quad_r2[1];
    high = high_first ? quad_r2[2] : quad_r2[3];
    if (low <= high) begin
      argmin_nxt = low_first ? {2'b00, quad_index_r2[0]} : {2'b01, quad_index_r2[1]};
    end else begin
      argmin_nxt = high_first ? {2'b10, quad_index_r2[2]} : {2'b11, quad_index_r2[3]};
    end
  end

  always_ff @(posedge i_stage_clk[3]) begin
    o_delta  <= delta_nxt;
    o_argmin <= argmin_nxt;
  end

endmodule
