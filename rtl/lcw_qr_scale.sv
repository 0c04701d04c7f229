// Sorted QR: modulation scaling, group shift and first column norms
//
// We scale two columns per cycle on 32 multipliers and OR the magnitudes of
// each column's scaled parts, whose top bit is the top bit of the largest one,
// to get the column's own shift. The largest of these is the group shift, and
// a weaker column is rounded with up to seven more fraction bits. The rounded
// columns are then squared on the same multipliers.
// The last cycle reserves the top column when the job expands its top symbol
// fully and hands the state on, 11 cycles after the group entered. The LLR
// factor, PED shift and prior weight are formed beside this in lcw_qr_weight.
// Antenna rows 2 and 3 and rows 4 to 7 have their own clock gates, and a row
// that the group does not use is read as zero.
module lcw_qr_scale
  import lcw_pkg::*;
  import lcw_qr_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_test_en,
    input  logic                        i_flush,
    input  logic                        i_valid,
    input  lcw_qr_state_t               i_state,
    input  logic          [SCALE_W-1:0] i_llr_scale,
    output logic                        o_valid,
    output lcw_qr_state_t               o_state
);

  localparam int unsigned PAIR_N = COL_N / 2;
  localparam int unsigned PH_SCALE = 0;
  localparam int unsigned PH_SHIFT = PH_SCALE + PAIR_N + 1;
  localparam int unsigned PH_ROUND = PH_SHIFT + 1;
  localparam int unsigned PH_SQUARE = PH_ROUND + 1;
  localparam int unsigned PH_NORM = PH_SQUARE + 3;
  localparam int unsigned PH_LAST = PH_NORM + PAIR_N;

  typedef logic signed [APRIME_W-1:0] aprime_t;
  typedef logic [APRIME_W-2:0] magnitude_t;
  typedef logic [NORM_W-1:0] sum_t;

  logic                                    busy_r;
  logic          [ PHASE_W-1:0]            phase_r;
  lcw_qr_state_t                           state_r;
  lcw_qr_state_t                           state_nxt;

  // Multiplier bank, two columns
  logic                                    in_scale_r;
  logic                                    in_square_r;
  logic          [         0:0]            bank_pair_r;
  logic          [CSCALE_W-1:0]            col_scale_r     [PAIR_N];
  logic signed   [   COL_W-1:0]            mul_a           [PAIR_N] [ANT_N][DIM_N];
  logic signed   [   COL_W+1:0]            mul_b           [PAIR_N] [ANT_N][DIM_N];
  logic signed   [ 2*COL_W+1:0]            product         [PAIR_N] [ANT_N][DIM_N];
  aprime_t       [  PAIR_N-1:0][DIM_N-1:0] prod            [ ANT_N];
  logic          [         0:0]            prod_pair_r;

  // Scaled columns, the group shift and the column shifts
  aprime_t       [   COL_N-1:0][DIM_N-1:0] aprime          [ ANT_N];
  magnitude_t    [   COL_N-1:0]            magnitude_r;
  magnitude_t    [  PAIR_N-1:0]            magnitude_nxt;
  magnitude_t                              group_magnitude;
  logic          [   GSH_W-1:0]            gsh_nxt;
  logic          [   GSH_W-1:0]            col_gsh         [ COL_N];
  logic          [   GSH_W-1:0]            col_gap         [ COL_N];
  lcw_qr_shift_t [   COL_N-1:0]            col_shift_nxt;
  logic          [   GSH_W-1:0]            round_shift_nxt [ COL_N];
  logic          [   GSH_W-1:0]            round_shift_r   [ COL_N];
  logic          [   GSH_W-1:0]            round_shift;
  logic          [         0:0]            round_pair;

  // Norm adder tree, per column of the pair: one sum per antenna, then rows
  // 0 to 3 and rows 4 to 7
  sum_t          [  PAIR_N-1:0]            level1          [ ANT_N];
  sum_t                                    level2_low_r    [PAIR_N];
  sum_t                                    level2_hi_r     [PAIR_N];
  logic          [         0:0]            level1_pair_r;
  logic          [         0:0]            level2_pair_r;

  // Row gates
  logic          [   ANT_N-1:0]            row_used_r;
  logic                                    hi_prod_open_r;
  logic                                    hi_sum_open_r;
  logic                                    mid_prod_open_r;
  logic                                    mid_sum_open_r;
  logic                                    hi_prod_clk;
  logic                                    hi_sum_clk;
  logic                                    mid_prod_clk;
  logic                                    mid_sum_clk;

  // Factor, PED shift and prior weight
  logic                                    weight_valid;
  lcw_psh_t                                pshift;
  logic          [    WY_W-1:0]            wy;
  logic          [   WSH_W-1:0]            wsh;

  // Phase counter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r  <= 1'b0;
      phase_r <= '0;
    end else if (i_valid) begin
      busy_r  <= 1'b1;
      phase_r <= '0;
    end else if (busy_r) begin
      busy_r  <= (phase_r != PHASE_W'(PH_LAST));
      phase_r <= phase_r + 1'b1;
    end
  end

  // Bank operands: H times the column's scale, then A squared
  //
  // The pair, the operation and the scales are registered a cycle ahead in
  // the bank schedule below. They are taken from the group that the block
  // will hold in the cycle of the multiply, so only the operand select stands
  // before the multipliers.
  always_comb begin
    for (int c = 0; c < PAIR_N; c++) begin
      for (int a = 0; a < ANT_N; a++) begin
        for (int d = 0; d < DIM_N; d++) begin
          mul_a[c][a][d] = state_r.col[2*bank_pair_r+c][a][d];
          if (in_scale_r) begin
            mul_b[c][a][d] = {2'b00, col_scale_r[c]};
          end else begin
            mul_b[c][a][d] = (COL_W + 2)'(state_r.col[2*bank_pair_r+c][a][d]);
          end
          product[c][a][d] = mul_a[c][a][d] * mul_b[c][a][d];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    prod_pair_r <= bank_pair_r;
  end

  // Row gates
  lcw_clock_gate u_hi_prod_gate (
      .i_clk    (i_clk),
      .i_en     (hi_prod_open_r),
      .i_test_en(i_test_en),
      .o_gclk   (hi_prod_clk)
  );

  lcw_clock_gate u_hi_sum_gate (
      .i_clk    (i_clk),
      .i_en     (hi_sum_open_r),
      .i_test_en(i_test_en),
      .o_gclk   (hi_sum_clk)
  );

  lcw_clock_gate u_mid_prod_gate (
      .i_clk    (i_clk),
      .i_en     (mid_prod_open_r),
      .i_test_en(i_test_en),
      .o_gclk   (mid_prod_clk)
  );

  lcw_clock_gate u_mid_sum_gate (
      .i_clk    (i_clk),
      .i_en     (mid_sum_open_r),
      .i_test_en(i_test_en),
      .o_gclk   (mid_sum_clk)
  );

  // Row use, one register per row loaded with the group state, which keeps
  // the fan-out of the masks off the sums
  always_ff @(posedge i_clk) begin
    for (int a = 0; a < ANT_N; a++) begin
      if (i_valid) begin
        row_used_r[a] <= row_on(i_state.ant2, i_state.ant8, a);
      end else begin
        row_used_r[a] <= row_on(state_r.ant2, state_r.ant8, a);
      end
    end
  end

  // Per-row products, scaled parts and first sums. A row that the group does
  // not use is read as zero, because its registers may hold an earlier group.
  for (genvar a = 0; a < ANT_N; a++) begin : g_row
    logic                            row_prod_clk;
    logic                            row_sum_clk;
    logic                            used;
    aprime_t [PAIR_N-1:0][DIM_N-1:0] prod_r;
    aprime_t [ COL_N-1:0][DIM_N-1:0] aprime_r;
    sum_t    [PAIR_N-1:0]            level1_r;

    if (a >= ROW_HI) begin : g_hi
      assign row_prod_clk = hi_prod_clk;
      assign row_sum_clk  = hi_sum_clk;
    end else if (a >= ROW_MID) begin : g_mid
      assign row_prod_clk = mid_prod_clk;
      assign row_sum_clk  = mid_sum_clk;
    end else begin : g_low
      assign row_prod_clk = i_clk;
      assign row_sum_clk  = i_clk;
    end

    assign used = row_used_r[a];

    always_ff @(posedge row_prod_clk) begin
      if (in_scale_r || in_square_r) begin
        for (int c = 0; c < PAIR_N; c++) begin
          for (int d = 0; d < DIM_N; d++) begin
            prod_r[c][d] <= APRIME_W'(product[c][a][d]);
          end
        end
      end
      if (busy_r && phase_r > PHASE_W'(PH_SCALE) && phase_r <= PHASE_W'(PH_SCALE + PAIR_N)) begin
        for (int c = 0; c < PAIR_N; c++) begin
          for (int d = 0; d < DIM_N; d++) begin
            aprime_r[2*prod_pair_r+c][d] <= prod_r[c][d];
          end
        end
      end
    end

    assign prod[a]   = used ? prod_r : '0;
    assign aprime[a] = used ? aprime_r : '0;
    assign level1[a] = used ? level1_r : '0;

    always_ff @(posedge row_sum_clk) begin
      for (int c = 0; c < PAIR_N; c++) begin
        level1_r[c] <= sum_t'(prod[a][c][0]) + sum_t'(prod[a][c][1]);
      end
    end
  end

  // Largest magnitude of each column, as an OR of its magnitudes
  always_comb begin
    for (int c = 0; c < PAIR_N; c++) begin
      magnitude_nxt[c] = '0;
      for (int a = 0; a < ANT_N; a++) begin
        for (int d = 0; d < DIM_N; d++) begin
          magnitude_nxt[c] = magnitude_nxt[c] |
              magnitude_t'(prod[a][c][d][APRIME_W-1] ? -prod[a][c][d] : prod[a][c][d]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (busy_r && phase_r > PHASE_W'(PH_SCALE) && phase_r <= PHASE_W'(PH_SCALE + PAIR_N)) begin
      for (int c = 0; c < PAIR_N; c++) begin
        magnitude_r[2*prod_pair_r+c] <= magnitude_nxt[c];
      end
    end
  end

  // Group shift g, column shifts d = min(7, g - g_l) and the rounding shifts
  // g - d. An all-zero column takes g_l = g, so inactive columns get d = 0.
  always_comb begin
    group_magnitude = '0;
    for (int c = 0; c < COL_N; c++) begin
      group_magnitude = group_magnitude | magnitude_r[c];
    end
    gsh_nxt = shift_of(group_magnitude);
    for (int c = 0; c < COL_N; c++) begin
      col_gsh[c] = magnitude_r[c] == '0 ? gsh_nxt : shift_of(magnitude_r[c]);
      col_gap[c] = gsh_nxt - col_gsh[c];
      if (!state_r.remain[c]) begin
        col_shift_nxt[c] = '0;
      end else if (col_gap[c] > GSH_W'(COL_SHIFT_MAX)) begin
        col_shift_nxt[c] = COL_SHIFT_W'(COL_SHIFT_MAX);
      end else begin
        col_shift_nxt[c] = COL_SHIFT_W'(col_gap[c]);
      end
      round_shift_nxt[c] = gsh_nxt - GSH_W'(col_shift_nxt[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (busy_r && phase_r == PHASE_W'(PH_SHIFT)) begin
      round_shift_r <= round_shift_nxt;
    end
  end

  // The group shift is in the state from the cycle after PH_SHIFT
  lcw_qr_weight #(
      .GSH_PHASE(PH_SHIFT + 1)
  ) u_weight (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_valid    (i_valid),
      .i_nvi_m    (i_state.nvi_m),
      .i_nvi_e    (i_state.nvi_e),
      .i_llr_scale(i_llr_scale),
      .i_gsh      (state_r.gsh),
      .o_valid    (weight_valid),
      .o_pshift   (pshift),
      .o_wy       (wy),
      .o_wsh      (wsh)
  );

  // Four-row sums. Each adds four terms in one stage, which synthesis builds
  // as a carry-save tree and one add, so eight antennas take no more stages
  // than four.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < PAIR_N; c++) begin
      level2_low_r[c] <= level1[0][c] + level1[1][c] + level1[2][c] + level1[3][c];
    end
    level1_pair_r <= prod_pair_r;
    level2_pair_r <= level1_pair_r;
  end

  always_ff @(posedge hi_sum_clk) begin
    for (int c = 0; c < PAIR_N; c++) begin
      level2_hi_r[c] <= level1[4][c] + level1[5][c] + level1[6][c] + level1[7][c];
    end
  end

  // Group state
  always_comb begin
    state_nxt   = state_r;
    round_pair  = 1'(phase_r - PHASE_W'(PH_ROUND));
    round_shift = '0;
    if (busy_r) begin
      if (phase_r == PHASE_W'(PH_SHIFT)) begin
        state_nxt.gsh       = gsh_nxt;
        state_nxt.col_shift = col_shift_nxt;
      end

      // A = rnd(A', g - d), shifted first and then incremented by the last bit
      // shifted out, which keeps the add to the 16 bits that are kept
      if (phase_r >= PHASE_W'(PH_ROUND) && phase_r < PHASE_W'(PH_ROUND + PAIR_N)) begin
        for (int c = 0; c < PAIR_N; c++) begin
          round_shift = round_shift_r[2*round_pair+c];
          for (int a = 0; a < ANT_N; a++) begin
            for (int d = 0; d < DIM_N; d++) begin
              state_nxt.col[2*round_pair+c][a][d] =
                  COL_W'(aprime[a][2*round_pair+c][d] >>> round_shift) + COL_W'(
                  round_shift != '0 && aprime[a][2*round_pair+c][d][round_shift-1'b1]);
            end
          end
        end
      end

      if (phase_r >= PHASE_W'(PH_NORM) && phase_r < PHASE_W'(PH_NORM + PAIR_N)) begin
        for (int c = 0; c < PAIR_N; c++) begin
          state_nxt.norm[2*level2_pair_r+c] = level2_low_r[c] +
              (row_used_r[ROW_HI] ? level2_hi_r[c] : '0);
        end
      end

      if (weight_valid) begin
        state_nxt.pshift = pshift;
        state_nxt.wy     = wy;
        state_nxt.wsh    = wsh;
      end

      // top column of a full expansion
      if (phase_r == PHASE_W'(PH_LAST) && state_r.full) begin
        state_nxt.aside = COL_N'(1) << argmin(state_r.remain, state_r.norm, state_r.col_shift);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      state_r <= i_state;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Bank schedule of the next cycle
  logic                   sched_busy;
  logic     [PHASE_W-1:0] sched_phase;
  logic                   sched_sfbc;
  logic                   sched_ant2;
  logic                   sched_ant8;
  lcw_mod_e [LAYER_N-1:0] sched_mods;
  logic                   in_scale_nxt;
  logic                   in_square_nxt;
  logic     [        0:0] bank_pair_nxt;
  logic                   prod_open_nxt;
  logic                   mid_sum_open_nxt;
  logic                   hi_sum_open_nxt;

  always_comb begin
    sched_busy = i_valid || (busy_r && phase_r != PHASE_W'(PH_LAST));
    sched_phase = i_valid ? '0 : phase_r + 1'b1;
    sched_sfbc = i_valid ? i_state.sfbc : state_r.sfbc;
    sched_ant2 = i_valid ? i_state.ant2 : state_r.ant2;
    sched_ant8 = i_valid ? i_state.ant8 : state_r.ant8;
    sched_mods = i_valid ? i_state.mods : state_r.mods;
    in_scale_nxt = sched_busy && (sched_phase < PHASE_W'(PH_SCALE + PAIR_N));
    in_square_nxt = sched_busy && (sched_phase >= PHASE_W'(PH_SQUARE)) &&
        (sched_phase < PHASE_W'(PH_SQUARE + PAIR_N));
    bank_pair_nxt = in_scale_nxt ? 1'(sched_phase - PHASE_W'(PH_SCALE)) :
        1'(sched_phase - PHASE_W'(PH_SQUARE));

    // products and their copies in A', then first sums and four-row sums
    prod_open_nxt = in_scale_nxt || in_square_nxt ||
        (sched_busy && sched_phase == PHASE_W'(PH_SCALE + PAIR_N));
    mid_sum_open_nxt = sched_busy && sched_phase > PHASE_W'(PH_SQUARE) &&
        sched_phase <= PHASE_W'(PH_SQUARE + PAIR_N);
    hi_sum_open_nxt = sched_busy && sched_phase > PHASE_W'(PH_SQUARE) &&
        sched_phase <= PHASE_W'(PH_SQUARE + PAIR_N + 1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_scale_r      <= 1'b0;
      in_square_r     <= 1'b0;
      hi_prod_open_r  <= 1'b0;
      hi_sum_open_r   <= 1'b0;
      mid_prod_open_r <= 1'b0;
      mid_sum_open_r  <= 1'b0;
    end else begin
      in_scale_r      <= in_scale_nxt;
      in_square_r     <= in_square_nxt;
      hi_prod_open_r  <= prod_open_nxt && sched_ant8;
      hi_sum_open_r   <= hi_sum_open_nxt && sched_ant8;
      mid_prod_open_r <= prod_open_nxt && !sched_ant2;
      mid_sum_open_r  <= mid_sum_open_nxt && !sched_ant2;
    end
    bank_pair_r <= bank_pair_nxt;
    for (int c = 0; c < PAIR_N; c++) begin
      col_scale_r[c] <= mod_scale(sched_sfbc ? sched_mods[0] : sched_mods[2*bank_pair_nxt+c]);
    end
  end

  assign o_valid = busy_r && (phase_r == PHASE_W'(PH_LAST));
  assign o_state = state_nxt;

  // min(20, max(1, msb(m) - 12)), and 1 for m = 0
  function automatic logic [GSH_W-1:0] shift_of(input magnitude_t magnitude);
    logic [5:0] top;
    top = msb_index(64'(magnitude));
    if (magnitude == '0 || top <= 6'(GSH_MSB_OFFSET + GSH_MIN)) begin
      shift_of = GSH_W'(GSH_MIN);
    end else if (top >= 6'(GSH_MSB_OFFSET + GSH_MAX)) begin
      shift_of = GSH_W'(GSH_MAX);
    end else begin
      shift_of = GSH_W'(top - 6'(GSH_MSB_OFFSET));
    end
  endfunction

`ifndef SYNTHESIS
  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !busy_r || o_valid);

  // The factor, PED shift and weight reach the state before it is handed on
  a_weight_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      weight_valid |-> busy_r && phase_r < PHASE_W'(PH_LAST));

  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> state_r.gsh >= GSH_W'(GSH_MIN) && state_r.gsh <= GSH_W'(GSH_MAX));

  // Rounding may carry a part up to the bound itself
  localparam lcw_qr_part_t SCALED_BOUND = lcw_qr_part_t'(1 << (GSH_MSB_OFFSET + 1));
  logic scaled_in_range;
  logic unused_rows_zero;
  logic masked_terms_zero;

  always_comb begin
    scaled_in_range   = 1'b1;
    unused_rows_zero  = 1'b1;
    masked_terms_zero = 1'b1;
    for (int c = 0; c < COL_N; c++) begin
      for (int a = 0; a < ANT_N; a++) begin
        for (int d = 0; d < DIM_N; d++) begin
          if (state_r.col[c][a][d] > SCALED_BOUND || state_r.col[c][a][d] < -SCALED_BOUND) begin
            scaled_in_range = 1'b0;
          end
          if (!row_on(
                  state_r.ant2, state_r.ant8, a
              ) && (state_r.col[c][a][d] != '0 || aprime[a][c][d] != '0)) begin
            unused_rows_zero = 1'b0;
          end
        end
      end
    end
    for (int c = 0; c < PAIR_N; c++) begin
      for (int a = 0; a < ANT_N; a++) begin
        if (!row_on(
                state_r.ant2, state_r.ant8, a
            ) && (level1[a][c] != '0 || prod[a][c][0] != '0 || prod[a][c][1] != '0)) begin
          masked_terms_zero = 1'b0;
        end
      end
    end
  end

  a_scaled_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> scaled_in_range);

  // Column shifts lie in 0 to 7, so every rounding shift is within seven of g
  // and at least 1. They are 0 on inactive columns and on the column that
  // sets g.
  logic col_shift_in_range;
  logic col_shift_inactive_zero;
  logic col_shift_strongest_zero;
  logic group_shift_largest;

  always_comb begin
    col_shift_in_range       = 1'b1;
    col_shift_inactive_zero  = 1'b1;
    col_shift_strongest_zero = state_r.remain == '0;
    group_shift_largest      = 1'b1;
    for (int c = 0; c < COL_N; c++) begin
      if (round_shift_r[c] != state_r.gsh - GSH_W'(state_r.col_shift[c]) ||
          round_shift_r[c] > state_r.gsh || round_shift_r[c] < GSH_W'(GSH_MIN) ||
          int'(round_shift_r[c]) + COL_SHIFT_MAX < int'(state_r.gsh)) begin
        col_shift_in_range = 1'b0;
      end
      if (!state_r.remain[c] && state_r.col_shift[c] != '0) begin
        col_shift_inactive_zero = 1'b0;
      end
      if (state_r.remain[c] && state_r.col_shift[c] == '0) begin
        col_shift_strongest_zero = 1'b1;
      end
      if (col_gsh[c] > gsh_nxt) begin
        group_shift_largest = 1'b0;
      end
    end
  end

  a_col_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> col_shift_in_range);

  a_col_shift_inactive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> col_shift_inactive_zero);

  a_col_shift_strongest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> col_shift_strongest_zero);

  a_group_shift_largest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && phase_r == PHASE_W'(PH_SHIFT) |-> group_shift_largest);

  // Rows that the group does not use add nothing to A, the shift or a norm
  a_row_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r |-> row_used_r[ROW_MID] == !state_r.ant2 && row_used_r[ROW_HI] == state_r.ant8);

  a_unused_rows_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> unused_rows_zero);

  a_masked_terms_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> masked_terms_zero);

  a_antenna_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> !(state_r.ant2 && state_r.ant8));
`endif

endmodule
