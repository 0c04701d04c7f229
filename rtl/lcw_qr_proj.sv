// Sorted QR: Q column, projections, column updates and new norms of one step
//
// 32 multipliers first scale the pivot column by the inverse square root
// to give the Q column. Then they take one column per cycle, first for the
// projections onto Q, then for the updates and last for the squares of the
// updated columns. The columns still to be placed go first in a packed order
// and the pivot's own projection last, because only its diagonal entry needs
// it. The last step only needs Q and that diagonal entry. The Q products are
// taken in the cycle the group arrives, from the pivot block's registers, and
// every later operation of the bank has its column and coefficient registered
// a cycle ahead, so only the operand select stands before the multipliers.
// Antenna rows 2 and 3 and rows 4 to 7 have their own clock gates, and a row
// that the group does not use is read as zero.
module lcw_qr_proj
  import lcw_pkg::*;
  import lcw_qr_pkg::*;
#(
    parameter bit LAST = 1'b0
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_test_en,
    input  logic          i_flush,
    input  logic          i_valid_ahead,
    input  logic          i_valid,
    input  lcw_qr_state_t i_state,
    output logic          o_valid,
    output logic          o_valid_ahead,
    output lcw_qr_state_t o_state
);

  localparam int unsigned TERM_N = 4;
  localparam int unsigned OTHER_N = COL_N - 1;
  localparam int unsigned PH_RHO = 1;
  localparam int unsigned PH_PIVOT_RHO = LAST ? PH_RHO : PH_RHO + OTHER_N;
  localparam int unsigned PH_UPD = PH_PIVOT_RHO + 2;
  localparam int unsigned PH_NORM = PH_UPD + OTHER_N;
  localparam int unsigned PH_LAST = LAST ? PH_PIVOT_RHO + 4 : PH_NORM + OTHER_N + 2;
  localparam int unsigned SUM1_W = PROD_W + 2;
  localparam int unsigned SUM_W = PROD_W + 4;
  localparam int unsigned MUL_B_W = Y_OUT_W + 1;

  typedef enum logic [2:0] {
    OP_NONE,
    OP_Q,
    OP_RHO,
    OP_UPD,
    OP_NORM
  } op_e;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM1_W-1:0] sum1_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [MUL_B_W-1:0] mul_b_t;

  logic                                         busy_r;
  logic          [  PHASE_W-1:0]                phase_r;
  lcw_qr_state_t                                state_r;
  lcw_qr_state_t                                state_nxt;

  // Columns still to be placed, packed. The pivot is never among them, so
  // the last entry stays empty.
  logic          [    COL_N-1:0][COL_IDX_W-1:0] order;
  logic          [    COL_N-1:0]                order_valid;
  int unsigned                                  order_count;

  // Bank, one complex product of four terms per antenna
  logic                                         sched_busy;
  logic          [  PHASE_W-1:0]                sched_phase;
  logic                                         sched_pick_valid;
  logic          [COL_IDX_W-1:0]                sched_pick;
  logic          [    COL_N-1:0]                sched_upd;
  op_e                                          bank_op_nxt;
  logic          [COL_IDX_W-1:0]                bank_col_nxt;
  op_e                                          bank_op_r;
  logic                                         bank_upd_r;
  logic                                         bank_norm_r;
  logic          [COL_IDX_W-1:0]                bank_col_r;
  lcw_qr_col_t   [    COL_N-1:0]                col_next;
  lcw_qr_col_t                                  op_col_r;
  lcw_qr_part_t  [    DIM_N-1:0]                op_coef_r;
  lcw_qr_part_t  [    ANT_N-1:0][   TERM_N-1:0] mul_a;
  mul_b_t        [    ANT_N-1:0][   TERM_N-1:0] mul_b;
  prod_t         [   TERM_N-1:0]                prod             [ANT_N];
  op_e                                          prod_op_r;
  logic          [COL_IDX_W-1:0]                prod_col_r;

  // Pair sums per antenna
  sum1_t         [    DIM_N-1:0]                level1           [ANT_N];
  op_e                                          level1_op_r;
  logic          [COL_IDX_W-1:0]                level1_col_r;

  // Sums of rows 0 to 3 and of rows 4 to 7
  sum_t          [    DIM_N-1:0]                level2_low_r;
  sum_t          [    DIM_N-1:0]                level2_hi_r;
  sum_t          [    DIM_N-1:0]                level2_hi;
  op_e                                          level2_op_r;
  logic          [COL_IDX_W-1:0]                level2_col_r;

  // Projection sums, rounded in the cycle after
  sum_t          [    DIM_N-1:0]                level3_r;
  op_e                                          level3_op_r;
  logic          [COL_IDX_W-1:0]                level3_col_r;
  lcw_qr_shift_t                                level3_shift_r;

  lcw_qr_part_t  [    COL_N-1:0][    DIM_N-1:0] coef_r;
  lcw_qr_part_t  [    DIM_N-1:0]                coef_nxt;
  lcw_r_t        [    DIM_N-1:0]                entry_nxt;
  sum_t          [    DIM_N-1:0]                entry_shift;
  lcw_qr_col_t                                  updated;
  lcw_qr_qcol_t                                 qcol_nxt;
  prod_t                                        qshift;
  logic                                         qround_bit;

  // Row gates
  logic          [    ANT_N-1:0]                row_used_r;
  logic          [    ANT_N-1:0]                row_q_r;
  logic          [    ANT_N-1:0]                row_upd_r;
  logic                                         slot_nxt;
  logic                                         wide_nxt;
  logic                                         sched_ant2;
  logic                                         sched_ant8;
  logic                                         hi_prod_open_r;
  logic                                         hi_sum_open_r;
  logic                                         hi_slot_r;
  logic                                         hi_wide_r;
  logic                                         hi_wide_late_r;
  logic                                         mid_prod_open_r;
  logic                                         mid_sum_open_r;
  logic                                         mid_slot_r;
  logic                                         hi_prod_clk;
  logic                                         hi_sum_clk;
  logic                                         mid_prod_clk;
  logic                                         mid_sum_clk;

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

  // Bank schedule of the next cycle, from the group that will be held then
  always_comb begin
    sched_busy       = i_valid || (busy_r && phase_r != PHASE_W'(PH_LAST));
    sched_phase      = i_valid ? '0 : phase_r + 1'b1;
    sched_pick_valid = i_valid ? i_state.pick_valid : state_r.pick_valid;
    sched_pick       = i_valid ? i_state.pick : state_r.pick;
    sched_upd        = i_valid ? i_state.upd : state_r.upd;
    sched_ant2       = i_valid ? i_state.ant2 : state_r.ant2;
    sched_ant8       = i_valid ? i_state.ant8 : state_r.ant8;
  end

  // Packed order of the columns to update
  always_comb begin
    order       = '0;
    order_valid = '0;
    order_count = 0;
    for (int s = 0; s < COL_N; s++) begin
      if (sched_upd[s] && order_count < OTHER_N) begin
        order[order_count]       = COL_IDX_W'(s);
        order_valid[order_count] = 1'b1;
        order_count++;
      end
    end
  end

  always_comb begin
    bank_op_nxt  = OP_NONE;
    bank_col_nxt = sched_pick;
    if (sched_busy) begin
      if (sched_phase == PHASE_W'(PH_PIVOT_RHO)) begin
        bank_op_nxt = sched_pick_valid ? OP_RHO : OP_NONE;
      end else if (!LAST && sched_phase >= PHASE_W'(PH_RHO) &&
                   sched_phase < PHASE_W'(PH_PIVOT_RHO)) begin
        bank_col_nxt = order[2'(sched_phase-PHASE_W'(PH_RHO))];
        bank_op_nxt  = order_valid[2'(sched_phase-PHASE_W'(PH_RHO))] ? OP_RHO : OP_NONE;
      end else if (!LAST && sched_phase >= PHASE_W'(PH_UPD) && sched_phase < PHASE_W'(PH_NORM)) begin
        bank_col_nxt = order[2'(sched_phase-PHASE_W'(PH_UPD))];
        bank_op_nxt  = order_valid[2'(sched_phase-PHASE_W'(PH_UPD))] ? OP_UPD : OP_NONE;
      end else if (!LAST && sched_phase >= PHASE_W'(PH_NORM) &&
                   sched_phase < PHASE_W'(PH_NORM + OTHER_N)) begin
        bank_col_nxt = order[2'(sched_phase-PHASE_W'(PH_NORM))];
        bank_op_nxt  = order_valid[2'(sched_phase-PHASE_W'(PH_NORM))] ? OP_NORM : OP_NONE;
      end
    end
  end

  // The column and coefficient are taken as they will stand in the cycle of the
  // multiply, with this cycle's update or projection already written
  always_comb begin
    col_next = i_valid ? i_state.col : state_nxt.col;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      bank_op_r   <= OP_NONE;
      bank_upd_r  <= 1'b0;
      bank_norm_r <= 1'b0;
    end else begin
      bank_op_r   <= bank_op_nxt;
      bank_upd_r  <= bank_op_nxt == OP_UPD;
      bank_norm_r <= bank_op_nxt == OP_NORM;
    end
    bank_col_r <= bank_col_nxt;
    op_col_r   <= col_next[bank_col_nxt];
    if (level3_op_r == OP_RHO && level3_col_r == bank_col_nxt) begin
      op_coef_r <= coef_nxt;
    end else begin
      op_coef_r <= coef_r[bank_col_nxt];
    end
  end

  // Bank operands: v Y, conj(q) w, q c and |w|^2. Terms are re*re, im*im,
  // re*im and im*re of the two operands.
  always_comb begin
    for (int a = 0; a < ANT_N; a++) begin
      if (bank_upd_r) begin
        mul_a[a] = {state_r.qcol[a][1], state_r.qcol[a][0], state_r.qcol[a][1], state_r.qcol[a][0]};
        mul_b[a] = {
          MUL_B_W'(op_coef_r[0]),
          MUL_B_W'(op_coef_r[1]),
          MUL_B_W'(op_coef_r[1]),
          MUL_B_W'(op_coef_r[0])
        };
      end else if (bank_norm_r) begin
        mul_a[a] = {COL_W'(0), COL_W'(0), op_col_r[a][1], op_col_r[a][0]};
        mul_b[a] = {MUL_B_W'(0), MUL_B_W'(0), MUL_B_W'(op_col_r[a][1]), MUL_B_W'(op_col_r[a][0])};
      end else begin
        mul_a[a] = {state_r.qcol[a][1], state_r.qcol[a][0], state_r.qcol[a][1], state_r.qcol[a][0]};
        mul_b[a] = {
          MUL_B_W'(op_col_r[a][0]),
          MUL_B_W'(op_col_r[a][1]),
          MUL_B_W'(op_col_r[a][1]),
          MUL_B_W'(op_col_r[a][0])
        };
      end

      // Q products of the arriving group, whose terms 2 and 3 are not read
      if (row_q_r[a]) begin
        for (int d = 0; d < DIM_N; d++) begin
          mul_a[a][d] = i_state.col[i_state.pick][a][d];
          mul_b[a][d] = {1'b0, i_state.y};
        end
      end
    end
  end

  // Row gates. The product gates open for every bank cycle of the schedule and
  // for the Q products, whether or not a column is there to work on, so the
  // open cycles of a group are the same at every rank.
  always_comb begin
    slot_nxt = 1'b0;
    wide_nxt = 1'b0;
    if (sched_busy) begin
      if (sched_phase == PHASE_W'(PH_PIVOT_RHO) || (!LAST && sched_phase >= PHASE_W'(PH_RHO) &&
                                                    sched_phase < PHASE_W'(PH_PIVOT_RHO))) begin
        slot_nxt = 1'b1;
        wide_nxt = 1'b1;
      end else if (!LAST && sched_phase >= PHASE_W'(PH_UPD) && sched_phase < PHASE_W'(PH_NORM)) begin
        slot_nxt = 1'b1;
      end else if (!LAST && sched_phase >= PHASE_W'(PH_NORM) &&
                   sched_phase < PHASE_W'(PH_NORM + OTHER_N)) begin
        slot_nxt = 1'b1;
        wide_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      hi_prod_open_r  <= 1'b0;
      hi_sum_open_r   <= 1'b0;
      hi_slot_r       <= 1'b0;
      hi_wide_r       <= 1'b0;
      hi_wide_late_r  <= 1'b0;
      mid_prod_open_r <= 1'b0;
      mid_sum_open_r  <= 1'b0;
      mid_slot_r      <= 1'b0;
    end else begin
      hi_prod_open_r  <= (slot_nxt && sched_ant8) || (i_valid_ahead && i_state.ant8);
      hi_slot_r       <= slot_nxt && sched_ant8;
      hi_wide_r       <= wide_nxt && sched_ant8;
      hi_wide_late_r  <= hi_wide_r;
      hi_sum_open_r   <= hi_slot_r || hi_wide_late_r;
      mid_prod_open_r <= (slot_nxt && !sched_ant2) || (i_valid_ahead && !i_state.ant2);
      mid_slot_r      <= slot_nxt && !sched_ant2;
      mid_sum_open_r  <= mid_slot_r;
    end
  end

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

  // Per-row copies of the Q select, set by the pivot block's early valid, and
  // of the update select a stage on. A shared select would drive every
  // operand and adder of the bank.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      row_q_r   <= '0;
      row_upd_r <= '0;
    end else begin
      row_q_r   <= {ANT_N{i_valid_ahead}};
      row_upd_r <= {ANT_N{bank_upd_r}};
    end
  end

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

  // Products and pair sums per row. A row that the group does not use is read
  // as zero, because its registers may hold an earlier group.
  for (genvar a = 0; a < ANT_N; a++) begin : g_row
    logic               row_prod_clk;
    logic               row_sum_clk;
    logic               used;
    prod_t [TERM_N-1:0] prod_r;
    sum1_t [ DIM_N-1:0] level1_r;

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
      for (int t = 0; t < TERM_N; t++) begin
        prod_r[t] <= mul_a[a][t] * mul_b[a][t];
      end
    end

    always_ff @(posedge row_sum_clk) begin
      if (row_upd_r[a]) begin
        level1_r[0] <= sum1_t'(prod[a][0]) - sum1_t'(prod[a][1]);
        level1_r[1] <= sum1_t'(prod[a][2]) + sum1_t'(prod[a][3]);
      end else begin
        level1_r[0] <= sum1_t'(prod[a][0]) + sum1_t'(prod[a][1]);
        level1_r[1] <= sum1_t'(prod[a][2]) - sum1_t'(prod[a][3]);
      end
    end

    assign prod[a]   = used ? prod_r : '0;
    assign level1[a] = used ? level1_r : '0;
  end

  always_ff @(posedge i_clk) begin
    prod_col_r <= bank_col_r;
  end

  // Operation tags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      prod_op_r   <= OP_NONE;
      level1_op_r <= OP_NONE;
      level2_op_r <= OP_NONE;
      level3_op_r <= OP_NONE;
    end else begin
      prod_op_r   <= i_valid ? OP_Q : bank_op_r;
      level1_op_r <= prod_op_r;
      level2_op_r <= level1_op_r;
      level3_op_r <= level2_op_r;
    end
  end

  always_ff @(posedge i_clk) begin
    level1_col_r <= prod_col_r;
  end

  // Four-row sums. Each adds four terms in one stage, which synthesis builds
  // as a carry-save tree and one add, so eight antennas take no more stages
  // than four.
  always_ff @(posedge i_clk) begin
    for (int d = 0; d < DIM_N; d++) begin
      level2_low_r[d] <= sum_t'(level1[0][d]) + sum_t'(level1[1][d]) + sum_t'(level1[2][d]) +
          sum_t'(level1[3][d]);
    end
    level2_col_r <= level1_col_r;
  end

  always_ff @(posedge hi_sum_clk) begin
    for (int d = 0; d < DIM_N; d++) begin
      level2_hi_r[d] <= sum_t'(level1[4][d]) + sum_t'(level1[5][d]) + sum_t'(level1[6][d]) +
          sum_t'(level1[7][d]);
    end
  end

  assign level2_hi = row_used_r[ROW_HI] ? level2_hi_r : '0;

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < DIM_N; d++) begin
      level3_r[d] <= level2_low_r[d] + level2_hi[d];
    end
    level3_col_r   <= level2_col_r;
    level3_shift_r <= state_r.col_shift[level2_col_r];
  end

  // q = sat(rnd(v Y, e), 16), c = sat(rnd(rho, 15), 16), the R entry
  // sat(rnd(rho, 14 + d), 17) and w - rnd(q c, 15), saturated. Every rounding
  // shifts first and then adds the last bit shifted out, as
  // rnd(x, s) = (x >> s) + x[s-1], so no stage holds a three-input add. The
  // update subtracts that bit through the carry of its own subtraction.
  always_comb begin
    for (int a = 0; a < ANT_N; a++) begin
      for (int d = 0; d < DIM_N; d++) begin
        qshift = prod[a][d] >>> state_r.y_exp;
        qround_bit = state_r.y_exp != '0 && prod[a][d][state_r.y_exp-1'b1];
        qcol_nxt[a][d] = saturate(sum_t'(qshift) + sum_t'({1'b0, qround_bit}));
      end
    end
    for (int d = 0; d < DIM_N; d++) begin
      coef_nxt[d] = saturate((level3_r[d] >>> 15) + sum_t'({1'b0, level3_r[d][14]}));
      entry_shift[d] = level3_r[d] >>> (6'd14 + 6'(level3_shift_r));
      entry_nxt[d] =
          saturate_entry(entry_shift[d] + sum_t'({1'b0, level3_r[d][6'd13+6'(level3_shift_r)]}));
    end
    for (int a = 0; a < ANT_N; a++) begin
      for (int d = 0; d < DIM_N; d++) begin
        updated[a][d] = saturate(sum_t'(state_r.col[level1_col_r][a][d]) +
                                 ~(sum_t'(level1[a][d]) >>> 15) +
                                 sum_t'({1'b0, !level1[a][d][14]}));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (level3_op_r == OP_RHO) begin
      coef_r[level3_col_r] <= coef_nxt;
    end
  end

  // Group state
  always_comb begin
    state_nxt = state_r;
    if (busy_r) begin
      if (prod_op_r == OP_Q) begin
        state_nxt.qcol = qcol_nxt;
        state_nxt.q[state_r.row] = qcol_nxt;
      end

      // R entries are written in the common scale
      if (level3_op_r == OP_RHO) begin
        if (level3_col_r == state_r.pick) begin
          state_nxt.r_diag[state_r.row] = entry_nxt[0];
        end
        if (state_r.upd[level3_col_r]) begin
          state_nxt.coef[state_r.row][level3_col_r] = entry_nxt;
        end
      end

      if (level1_op_r == OP_UPD) begin
        state_nxt.col[level1_col_r] = updated;
      end

      if (level2_op_r == OP_NORM) begin
        state_nxt.norm[level2_col_r] = NORM_W'(level2_low_r[0] + level2_hi[0]);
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

  assign o_valid = busy_r && (phase_r == PHASE_W'(PH_LAST));
  assign o_valid_ahead = busy_r && (phase_r == PHASE_W'(PH_LAST - 1));
  assign o_state = state_nxt;

  function automatic lcw_qr_part_t saturate(input sum_t value);
    if (value > sum_t'(32767)) begin
      saturate = 16'sd32767;
    end else if (value < -sum_t'(32768)) begin
      saturate = -16'sd32768;
    end else begin
      saturate = COL_W'(value);
    end
  endfunction

  function automatic lcw_r_t saturate_entry(input sum_t value);
    if (value > sum_t'(2 ** (R_W - 1) - 1)) begin
      saturate_entry = lcw_r_t'(2 ** (R_W - 1) - 1);
    end else if (value < -sum_t'(2 ** (R_W - 1))) begin
      saturate_entry = lcw_r_t'(-(2 ** (R_W - 1)));
    end else begin
      saturate_entry = R_W'(value);
    end
  endfunction

`ifndef SYNTHESIS
  a_valid_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_valid_ahead |=> o_valid);

  a_valid_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(o_valid_ahead));

  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !busy_r || o_valid);

  a_diag_non_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && state_nxt.pick_valid |-> !state_nxt.r_diag[state_nxt.row][R_W-1]);

  // The arriving group's Q products take the bank, so it must be idle then
  a_bank_idle_on_arrival :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> bank_op_r == OP_NONE);

  a_bank_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bank_upd_r == (bank_op_r == OP_UPD) && bank_norm_r == (bank_op_r == OP_NORM));

  // Rows that the group does not use add nothing to Q, R or a norm
  logic unused_rows_zero;

  always_comb begin
    unused_rows_zero = 1'b1;
    for (int a = 0; a < ANT_N; a++) begin
      if (!row_on(
              state_r.ant2, state_r.ant8, a
          ) && (prod[a] != '0 || level1[a] != '0 || state_r.qcol[a] != '0)) begin
        unused_rows_zero = 1'b0;
      end
      for (int c = 0; c < COL_N; c++) begin
        if (!row_on(state_r.ant2, state_r.ant8, a) && state_r.col[c][a] != '0) begin
          unused_rows_zero = 1'b0;
        end
      end
    end
  end

  a_row_selects :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      row_q_r == {ANT_N{i_valid}} && row_upd_r == {ANT_N{prod_op_r == OP_UPD}});

  a_row_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r |-> row_used_r[ROW_MID] == !state_r.ant2 && row_used_r[ROW_HI] == state_r.ant8);

  a_unused_rows_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> unused_rows_zero);

  a_hi_sum_masked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !state_r.ant8 |-> level2_hi == '0);

  a_pivot_not_updated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> !state_r.upd[state_r.pick]);
`endif

endmodule
