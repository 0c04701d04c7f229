// Sorted QR: pivot choice and inverse square root of one step
//
// We pick the column for this step from the norms in the common scale and the
// job's ordering rule, and normalize the column's own norm to [2^28, 2^30). A
// constant table gives the seed and its square, so the first Newton step
// starts with its second multiply, and both steps then share one multiplier.
// The inverse square root and its exponent go to the projection block, 10
// cycles after the group entered.
module lcw_qr_pivot
  import lcw_pkg::*;
  import lcw_qr_pkg::*;
#(
    parameter int unsigned STEP = 0
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_flush,
    input  logic          i_valid,
    input  lcw_qr_state_t i_state,
    output logic          o_valid,
    output logic          o_valid_ahead,
    output lcw_qr_state_t o_state
);

  localparam int unsigned PH_SELECT = 0;
  localparam int unsigned PH_SEED = 1;
  localparam int unsigned PH_NEWTON = 2;
  localparam int unsigned PH_LAST = PH_NEWTON + 7;
  localparam int unsigned UNIT_FRAC = 14;
  localparam int unsigned WIDE_W = NORM_W + UNIT_FRAC;
  localparam int unsigned ISQ_PROD_W = 2 * ISQ_W;
  localparam int unsigned Y_MAX = 1 << 15;

  // Newton phases after the seed: p U, t, Y t, then Y Y, p U, t, Y t
  localparam int unsigned NP_SEED_PU = 0;
  localparam int unsigned NP_SEED_T = 1;
  localparam int unsigned NP_YY = 3;
  localparam int unsigned NP_PU = 4;
  localparam int unsigned NP_T = 5;

  // Operand choices other than Y t, one flag each
  localparam int unsigned SEL_SEED_PU = 0;
  localparam int unsigned SEL_YY = 1;
  localparam int unsigned SEL_PU = 2;
  localparam int unsigned SEL_N = 3;

  typedef logic [ISQ_W-1:0] isq_t;

  logic                                      busy_r;
  logic                                      last_r;
  logic          [   PHASE_W-1:0]            phase_r;
  lcw_qr_state_t                             state_r;
  lcw_qr_state_t                             state_nxt;

  // Pivot choice
  logic          [     COL_N-1:0]            candidate;
  logic          [ COL_IDX_W-1:0]            pick_nxt;
  logic                                      pick_valid_nxt;
  logic          [ COL_IDX_W-1:0]            row_nxt;
  logic          [     COL_N-1:0]            upd_nxt;
  logic          [     COL_N-1:0][EXP_W-1:0] col_exp;
  logic          [     COL_N-1:0]            col_nonzero;
  lcw_qr_norm_t                              norm_r;
  logic          [     EXP_W-1:0]            exp_r;
  logic                                      nonzero_r;

  // Inverse square root
  isq_t                                      unit_norm;
  isq_t                                      y_r;
  isq_t                                      u_r;
  isq_t                                      t_r;
  isq_t                                      y_step;
  logic          [ISQ_PROD_W-1:0]            prod_r;
  logic          [ISQ_PROD_W-1:0]            newton_w;
  logic          [   PHASE_W-1:0]            next_phase;
  logic          [   PHASE_W-1:0]            newton_phase;
  logic          [     SEL_N-1:0]            mul_sel_nxt;
  logic          [     SEL_N-1:0]            mul_sel_r;
  isq_t                                      mul_a;
  isq_t                                      mul_b;
  logic                                      mul_en_nxt;
  logic                                      mul_en_r;

  // Phase counter, with the last phase flagged by a register of its own
  // because the projection block's operand select hangs on it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r  <= 1'b0;
      phase_r <= '0;
      last_r  <= 1'b0;
    end else if (i_valid) begin
      busy_r  <= 1'b1;
      phase_r <= '0;
      last_r  <= 1'b0;
    end else if (busy_r) begin
      busy_r  <= (phase_r != PHASE_W'(PH_LAST));
      phase_r <= phase_r + 1'b1;
      last_r  <= (phase_r == PHASE_W'(PH_LAST - 1));
    end
  end

  // Pivot by ordering rule, e = floor(msb(n) / 2) of every column
  always_comb begin
    candidate = state_r.remain & ~state_r.aside;
    if (state_r.sfbc) begin
      pick_nxt       = SFBC_PICK[STEP];
      pick_valid_nxt = 1'b1;
      row_nxt        = SFBC_PICK[STEP];
      upd_nxt        = SFBC_UPD[STEP];
    end else begin
      pick_valid_nxt = |state_r.remain;
      row_nxt        = COL_IDX_W'(STEP);
      if (candidate != '0) begin
        pick_nxt = argmin(candidate, state_r.norm, state_r.col_shift);
      end else begin
        pick_nxt = argmin(state_r.remain & state_r.aside, state_r.norm, state_r.col_shift);
      end
      upd_nxt = pick_valid_nxt ? state_r.remain & ~(COL_N'(1) << pick_nxt) : '0;
    end
    for (int s = 0; s < COL_N; s++) begin
      col_exp[s]     = EXP_W'(msb_index(64'(state_r.norm[s])) >> 1);
      col_nonzero[s] = state_r.norm[s] != '0;
    end
  end

  // U = N >> 14 with N = n 2^(28 - 2e), the seed index is N >> 24
  always_comb begin
    unit_norm = isq_t'(WIDE_W'({norm_r, UNIT_FRAC'(0)}) >> {exp_r, 1'b0});
  end

  // Newton steps on one multiplier, whose operand select and enable are
  // registered a cycle ahead
  always_comb begin
    next_phase = i_valid ? '0 : phase_r + 1'b1;
    newton_phase = next_phase - PHASE_W'(PH_NEWTON);
    mul_en_nxt = (i_valid || (busy_r && phase_r != PHASE_W'(PH_LAST))) &&
        next_phase >= PHASE_W'(PH_NEWTON) && next_phase < PHASE_W'(PH_LAST) &&
        newton_phase != PHASE_W'(NP_SEED_T) && newton_phase != PHASE_W'(NP_T);
    mul_sel_nxt[SEL_SEED_PU] = newton_phase == PHASE_W'(NP_SEED_PU);
    mul_sel_nxt[SEL_YY] = newton_phase == PHASE_W'(NP_YY);
    mul_sel_nxt[SEL_PU] = newton_phase == PHASE_W'(NP_PU);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      mul_en_r <= 1'b0;
    end else begin
      mul_en_r <= mul_en_nxt;
    end
    mul_sel_r <= mul_sel_nxt;
  end

  always_comb begin
    y_step   = isq_t'(prod_r[ISQ_PROD_W-1:15]);
    newton_w = prod_r >> 16;
    if (mul_sel_r[SEL_SEED_PU]) begin
      mul_a = t_r;
      mul_b = u_r;
    end else if (mul_sel_r[SEL_YY]) begin
      mul_a = y_step;
      mul_b = y_step;
    end else if (mul_sel_r[SEL_PU]) begin
      mul_a = isq_t'(prod_r[ISQ_PROD_W-1:14]);
      mul_b = u_r;
    end else begin
      mul_a = y_r;
      mul_b = t_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (busy_r) begin
      if (phase_r == PHASE_W'(PH_SELECT)) begin
        norm_r    <= pick_valid_nxt ? state_r.norm[pick_nxt] : '0;
        exp_r     <= pick_valid_nxt ? col_exp[pick_nxt] : '0;
        nonzero_r <= pick_valid_nxt && col_nonzero[pick_nxt];
      end

      // seed Y0 and p = (Y0 Y0) >> 14, held in t_r until the first multiply
      if (phase_r == PHASE_W'(PH_SEED)) begin
        y_r <= seed_lookup(unit_norm[15:10]);
        t_r <= seed_square_lookup(unit_norm[15:10]);
        u_r <= unit_norm;
      end

      if (mul_en_r) begin
        prod_r <= mul_a * mul_b;
      end
      if (phase_r == PHASE_W'(PH_NEWTON + NP_SEED_T) || phase_r == PHASE_W'(PH_NEWTON + NP_T)) begin
        t_r <= (newton_w < ISQ_PROD_W'(NEWTON_THREE_HALVES)) ?
            isq_t'(ISQ_PROD_W'(NEWTON_THREE_HALVES) - newton_w) : '0;
      end
      if (phase_r == PHASE_W'(PH_NEWTON + NP_YY)) begin
        y_r <= y_step;
      end
    end
  end

  // Group state
  always_comb begin
    state_nxt = state_r;
    if (busy_r && phase_r == PHASE_W'(PH_SELECT)) begin
      state_nxt.pick       = pick_nxt;
      state_nxt.pick_valid = pick_valid_nxt;
      state_nxt.row        = row_nxt;
      state_nxt.upd        = upd_nxt;
      if (pick_valid_nxt) begin
        state_nxt.remain[pick_nxt] = 1'b0;
        state_nxt.pos[pick_nxt]    = row_nxt;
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

  // The group leaves from the registers, because the projection block
  // multiplies by Y in this cycle
  always_comb begin
    o_state       = state_r;
    o_state.y     = nonzero_r ? Y_OUT_W'(y_step) : '0;
    o_state.y_exp = exp_r;
  end

  assign o_valid = last_r;

  // The projection block sets its row gates for the Q products from this
  assign o_valid_ahead = busy_r && phase_r == PHASE_W'(PH_LAST - 1);

  // SEED[i] = round(2^14 / sqrt((i + 0.5) / 64)), i = 16 ... 63
  function automatic isq_t seed_lookup(input logic [5:0] index);
    logic [15:0] seed_value;
    case (index)
      6'd16:   seed_value = 16'd32268;
      6'd17:   seed_value = 16'd31332;
      6'd18:   seed_value = 16'd30474;
      6'd19:   seed_value = 16'd29682;
      6'd20:   seed_value = 16'd28949;
      6'd21:   seed_value = 16'd28268;
      6'd22:   seed_value = 16'd27632;
      6'd23:   seed_value = 16'd27038;
      6'd24:   seed_value = 16'd26481;
      6'd25:   seed_value = 16'd25956;
      6'd26:   seed_value = 16'd25462;
      6'd27:   seed_value = 16'd24994;
      6'd28:   seed_value = 16'd24552;
      6'd29:   seed_value = 16'd24132;
      6'd30:   seed_value = 16'd23733;
      6'd31:   seed_value = 16'd23354;
      6'd32:   seed_value = 16'd22992;
      6'd33:   seed_value = 16'd22646;
      6'd34:   seed_value = 16'd22315;
      6'd35:   seed_value = 16'd21999;
      6'd36:   seed_value = 16'd21695;
      6'd37:   seed_value = 16'd21404;
      6'd38:   seed_value = 16'd21124;
      6'd39:   seed_value = 16'd20855;
      6'd40:   seed_value = 16'd20596;
      6'd41:   seed_value = 16'd20346;
      6'd42:   seed_value = 16'd20106;
      6'd43:   seed_value = 16'd19873;
      6'd44:   seed_value = 16'd19649;
      6'd45:   seed_value = 16'd19431;
      6'd46:   seed_value = 16'd19221;
      6'd47:   seed_value = 16'd19018;
      6'd48:   seed_value = 16'd18821;
      6'd49:   seed_value = 16'd18630;
      6'd50:   seed_value = 16'd18444;
      6'd51:   seed_value = 16'd18264;
      6'd52:   seed_value = 16'd18090;
      6'd53:   seed_value = 16'd17920;
      6'd54:   seed_value = 16'd17755;
      6'd55:   seed_value = 16'd17594;
      6'd56:   seed_value = 16'd17438;
      6'd57:   seed_value = 16'd17285;
      6'd58:   seed_value = 16'd17137;
      6'd59:   seed_value = 16'd16992;
      6'd60:   seed_value = 16'd16851;
      6'd61:   seed_value = 16'd16714;
      6'd62:   seed_value = 16'd16579;
      6'd63:   seed_value = 16'd16448;
      // a normalized norm never indexes below 16
      default: seed_value = 16'd0;
    endcase
    seed_lookup = ISQ_W'(seed_value);
  endfunction

  // (SEED[i] SEED[i]) >> 14
  function automatic isq_t seed_square_lookup(input logic [5:0] index);
    logic [15:0] square_value;
    case (index)
      6'd16:   square_value = 16'd63551;
      6'd17:   square_value = 16'd59917;
      6'd18:   square_value = 16'd56681;
      6'd19:   square_value = 16'd53773;
      6'd20:   square_value = 16'd51150;
      6'd21:   square_value = 16'd48771;
      6'd22:   square_value = 16'd46602;
      6'd23:   square_value = 16'd44619;
      6'd24:   square_value = 16'd42800;
      6'd25:   square_value = 16'd41120;
      6'd26:   square_value = 16'd39569;
      6'd27:   square_value = 16'd38128;
      6'd28:   square_value = 16'd36792;
      6'd29:   square_value = 16'd35544;
      6'd30:   square_value = 16'd34378;
      6'd31:   square_value = 16'd33289;
      6'd32:   square_value = 16'd32265;
      6'd33:   square_value = 16'd31301;
      6'd34:   square_value = 16'd30393;
      6'd35:   square_value = 16'd29538;
      6'd36:   square_value = 16'd28727;
      6'd37:   square_value = 16'd27962;
      6'd38:   square_value = 16'd27235;
      6'd39:   square_value = 16'd26546;
      6'd40:   square_value = 16'd25890;
      6'd41:   square_value = 16'd25266;
      6'd42:   square_value = 16'd24673;
      6'd43:   square_value = 16'd24104;
      6'd44:   square_value = 16'd23564;
      6'd45:   square_value = 16'd23044;
      6'd46:   square_value = 16'd22549;
      6'd47:   square_value = 16'd22075;
      6'd48:   square_value = 16'd21620;
      6'd49:   square_value = 16'd21183;
      6'd50:   square_value = 16'd20763;
      6'd51:   square_value = 16'd20359;
      6'd52:   square_value = 16'd19973;
      6'd53:   square_value = 16'd19600;
      6'd54:   square_value = 16'd19240;
      6'd55:   square_value = 16'd18893;
      6'd56:   square_value = 16'd18559;
      6'd57:   square_value = 16'd18235;
      6'd58:   square_value = 16'd17924;
      6'd59:   square_value = 16'd17622;
      6'd60:   square_value = 16'd17331;
      6'd61:   square_value = 16'd17050;
      6'd62:   square_value = 16'd16776;
      6'd63:   square_value = 16'd16512;
      default: square_value = 16'd0;
    endcase
    seed_square_lookup = ISQ_W'(square_value);
  endfunction

`ifndef SYNTHESIS
  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !busy_r || o_valid);

  // Newton iterates stay at or below 2^15, which sizes the operands
  a_isqrt_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> y_step <= isq_t'(Y_MAX));

  a_valid_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_valid_ahead |=> o_valid);

  a_last_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      last_r == (busy_r && phase_r == PHASE_W'(PH_LAST)));

  a_seed_defined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && phase_r == PHASE_W'(PH_NEWTON) && nonzero_r |-> y_r != '0);
`endif

endmodule
