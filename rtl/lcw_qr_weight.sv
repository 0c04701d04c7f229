// Sorted QR: LLR factor, PED shift and prior weight of a group
//
// The factor G = rnd(NVI_M * LLR_SCALE, 16) sets the group's PED shift s, and
// its reciprocal gives the weight Y 2^-u that turns a prior into metric units.
// We normalize G to [2^15, 2^16), look up a seed for 2^30 / G and take one
// Newton step. The three products share one multiplier, whose operands are
// loaded a cycle ahead. The scale block starts us with its group and hands us
// the group shift once it has it. The results hold until the next group.
module lcw_qr_weight
  import lcw_pkg::*;
#(
    parameter int unsigned GSH_PHASE = 4
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush,
    input  logic                   i_valid,
    input  logic     [NVI_M_W-1:0] i_nvi_m,
    input  logic     [NVI_E_W-1:0] i_nvi_e,
    input  logic     [SCALE_W-1:0] i_llr_scale,
    input  logic     [  GSH_W-1:0] i_gsh,
    output logic                   o_valid,
    output lcw_psh_t               o_pshift,
    output logic     [   WY_W-1:0] o_wy,
    output logic     [  WSH_W-1:0] o_wsh
);

  localparam int unsigned PHASE_W = 4;
  localparam int unsigned PROD_W = 2 * GAIN_W;
  localparam int unsigned TOP_W = $clog2(GAIN_W);
  localparam int unsigned EXP_W = 8;
  localparam int unsigned SEED_IDX_W = $clog2(RECIP_SEED_N);

  // Phases after the group arrives
  localparam int unsigned PH_FACTOR_MUL = 0;
  localparam int unsigned PH_FACTOR = 1;
  localparam int unsigned PH_NORM = 2;
  localparam int unsigned PH_SEED = 3;
  localparam int unsigned PH_STEP_MUL = 4;
  localparam int unsigned PH_STEP = 5;
  localparam int unsigned PH_RECIP_MUL = 6;
  localparam int unsigned PH_WEIGHT = 7;
  localparam int unsigned PH_LAST = 8;

  // The shifts follow g
  localparam int unsigned PH_EXCESS = GSH_PHASE;
  localparam int unsigned PH_SHIFT = PH_EXCESS + 1;
  localparam int unsigned PH_EXP = PH_SHIFT + 1;

  localparam logic [WY_W-1:0] WY_CAP = WY_W'(1 << RECIP_FRAC);
  localparam logic [WSH_W-1:0] WSH_CAP = WSH_W'(WEIGHT_CAP_E);
  localparam int WSH_MAX = 2 ** WSH_W - 1;
  localparam logic [GAIN_W:0] STEP_ONE = (GAIN_W + 1)'(1 << (GAIN_W - 1));

  typedef logic signed [EXP_W-1:0] exp_t;

  logic                   busy_r;
  logic     [PHASE_W-1:0] phase_r;

  // Shared multiplier
  logic     [ GAIN_W-1:0] mul_a_r;
  logic     [ GAIN_W-1:0] mul_b_r;
  logic     [ PROD_W-1:0] prod_r;

  // Factor and its reciprocal
  logic     [NVI_E_W-1:0] nvi_e_r;
  logic     [ GAIN_W-1:0] gain_r;
  logic     [   GAIN_W:0] gain_round;
  logic                   gain_zero_r;
  logic     [  TOP_W-1:0] top_r;
  logic     [ GAIN_W-1:0] norm_r;
  logic     [ GAIN_W-1:0] seed_r;
  logic     [   GAIN_W:0] step;

  // Shifts
  exp_t                   excess_r;
  exp_t                   exponent_r;
  exp_t                   exponent;
  logic     [  GSH_W-1:0] gsh_r;
  lcw_psh_t               pshift_r;
  logic     [   WY_W-1:0] wy_r;
  logic     [  WSH_W-1:0] wsh_r;

  if (PH_EXP >= PH_WEIGHT) begin : g_phase_check
    $error("group shift arrives too late for the weight");
  end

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

  // G = min(65535, rnd(NVI_M * LLR_SCALE, 16))
  assign gain_round = (GAIN_W + 1)'(prod_r[PROD_W-1:GAIN_W]) + (GAIN_W + 1)'(prod_r[GAIN_W-1]);

  // 2^15 - t with t = (Gn * Y0) >> 16, never negative because t stays near 2^14
  assign step = STEP_ONE - (GAIN_W + 1)'(prod_r[PROD_W-1:GAIN_W]);

  // E = T - msb(G) - 1 with T = NVI_E + 26 - s - 2g
  assign exponent = exp_t'(nvi_e_r) + exp_t'(LLR_T_BASE - 1) - exp_t'(pshift_r) -
      exp_t'({gsh_r, 1'b0}) - exp_t'(top_r);

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      mul_a_r <= i_nvi_m;
      mul_b_r <= i_llr_scale;
      nvi_e_r <= i_nvi_e;
    end
    if (busy_r) begin
      if (phase_r == PHASE_W'(PH_FACTOR_MUL) || phase_r == PHASE_W'(PH_STEP_MUL) ||
          phase_r == PHASE_W'(PH_RECIP_MUL)) begin
        prod_r <= mul_a_r * mul_b_r;
      end

      if (phase_r == PHASE_W'(PH_FACTOR)) begin
        gain_r <= gain_round[GAIN_W] ? '1 : gain_round[GAIN_W-1:0];
      end

      // Gn = G << (15 - msb(G)), the seed index is Gn >> 9 less 64
      if (phase_r == PHASE_W'(PH_NORM)) begin
        top_r       <= msb_of(gain_r);
        norm_r      <= gain_r << (TOP_W'(GAIN_W - 1) - msb_of(gain_r));
        gain_zero_r <= gain_r == '0;
      end

      if (phase_r == PHASE_W'(PH_SEED)) begin
        mul_a_r <= norm_r;
        mul_b_r <= seed_lookup(norm_r[GAIN_W-2-:SEED_IDX_W]);
        seed_r  <= seed_lookup(norm_r[GAIN_W-2-:SEED_IDX_W]);
      end

      if (phase_r == PHASE_W'(PH_STEP)) begin
        mul_a_r <= seed_r;
        mul_b_r <= step[GAIN_W-1:0];
      end

      // s = clamp(NVI_E + 26 - 2g - msb(G) - 1 - PSH_K, 0, 31), and 31 for G = 0. One output
      // LLR unit is then 2^PSH_K to 2^(PSH_K + 1) metric units unless s is clamped.
      if (phase_r == PHASE_W'(PH_EXCESS)) begin
        gsh_r <= i_gsh;
        excess_r <= exp_t'(nvi_e_r) + exp_t'(LLR_T_BASE - 1 - PSH_K) - exp_t'({i_gsh, 1'b0}) -
            exp_t'(top_r);
      end
      if (phase_r == PHASE_W'(PH_SHIFT)) begin
        if (gain_zero_r || excess_r > exp_t'(PSH_MAX)) begin
          pshift_r <= PSH_W'(PSH_MAX);
        end else if (excess_r < 0) begin
          pshift_r <= '0;
        end else begin
          pshift_r <= PSH_W'(excess_r);
        end
      end
      if (phase_r == PHASE_W'(PH_EXP)) begin
        exponent_r <= exponent;
      end

      // The cap of 2^7 metric units per LLR unit keeps a penalty below 2^14. G = 0 takes it too.
      if (phase_r == PHASE_W'(PH_WEIGHT)) begin
        if (gain_zero_r || exponent_r >= exp_t'(WEIGHT_CAP_E)) begin
          wy_r  <= WY_CAP;
          wsh_r <= WSH_CAP;
        end else begin
          wy_r <= prod_r[RECIP_FRAC+:WY_W];
          wsh_r <= (exponent_r < exp_t'(int'(RECIP_FRAC) - WSH_MAX)) ? WSH_W'(WSH_MAX) :
              WSH_W'(exp_t'(RECIP_FRAC) - exponent_r);
        end
      end
    end
  end

  assign o_valid  = busy_r && phase_r == PHASE_W'(PH_LAST);
  assign o_pshift = pshift_r;
  assign o_wy     = wy_r;
  assign o_wsh    = wsh_r;

  // Index of the top set bit, 0 for 0
  function automatic logic [TOP_W-1:0] msb_of(input logic [GAIN_W-1:0] value);
    msb_of = '0;
    for (int bit_index = 0; bit_index < GAIN_W; bit_index++) begin
      if (value[bit_index]) begin
        msb_of = TOP_W'(bit_index);
      end
    end
  endfunction

  // SEED[i] = round(2^21 / (64 + i + 0.5)), i = 0 ... 63
  function automatic logic [GAIN_W-1:0] seed_lookup(input logic [SEED_IDX_W-1:0] index);
    logic [GAIN_W-1:0] seed_value;
    case (index)
      6'd0:  seed_value = 16'd32514;
      6'd1:  seed_value = 16'd32018;
      6'd2:  seed_value = 16'd31536;
      6'd3:  seed_value = 16'd31069;
      6'd4:  seed_value = 16'd30615;
      6'd5:  seed_value = 16'd30175;
      6'd6:  seed_value = 16'd29747;
      6'd7:  seed_value = 16'd29331;
      6'd8:  seed_value = 16'd28926;
      6'd9:  seed_value = 16'd28533;
      6'd10: seed_value = 16'd28150;
      6'd11: seed_value = 16'd27777;
      6'd12: seed_value = 16'd27414;
      6'd13: seed_value = 16'd27060;
      6'd14: seed_value = 16'd26715;
      6'd15: seed_value = 16'd26379;
      6'd16: seed_value = 16'd26052;
      6'd17: seed_value = 16'd25732;
      6'd18: seed_value = 16'd25420;
      6'd19: seed_value = 16'd25116;
      6'd20: seed_value = 16'd24818;
      6'd21: seed_value = 16'd24528;
      6'd22: seed_value = 16'd24245;
      6'd23: seed_value = 16'd23967;
      6'd24: seed_value = 16'd23697;
      6'd25: seed_value = 16'd23432;
      6'd26: seed_value = 16'd23173;
      6'd27: seed_value = 16'd22920;
      6'd28: seed_value = 16'd22672;
      6'd29: seed_value = 16'd22429;
      6'd30: seed_value = 16'd22192;
      6'd31: seed_value = 16'd21960;
      6'd32: seed_value = 16'd21732;
      6'd33: seed_value = 16'd21509;
      6'd34: seed_value = 16'd21291;
      6'd35: seed_value = 16'd21077;
      6'd36: seed_value = 16'd20867;
      6'd37: seed_value = 16'd20662;
      6'd38: seed_value = 16'd20460;
      6'd39: seed_value = 16'd20262;
      6'd40: seed_value = 16'd20068;
      6'd41: seed_value = 16'd19878;
      6'd42: seed_value = 16'd19692;
      6'd43: seed_value = 16'd19508;
      6'd44: seed_value = 16'd19329;
      6'd45: seed_value = 16'd19152;
      6'd46: seed_value = 16'd18979;
      6'd47: seed_value = 16'd18809;
      6'd48: seed_value = 16'd18641;
      6'd49: seed_value = 16'd18477;
      6'd50: seed_value = 16'd18316;
      6'd51: seed_value = 16'd18157;
      6'd52: seed_value = 16'd18001;
      6'd53: seed_value = 16'd17848;
      6'd54: seed_value = 16'd17697;
      6'd55: seed_value = 16'd17549;
      6'd56: seed_value = 16'd17404;
      6'd57: seed_value = 16'd17261;
      6'd58: seed_value = 16'd17120;
      6'd59: seed_value = 16'd16981;
      6'd60: seed_value = 16'd16845;
      6'd61: seed_value = 16'd16710;
      6'd62: seed_value = 16'd16578;
      6'd63: seed_value = 16'd16448;
    endcase
    seed_lookup = seed_value;
  endfunction

`ifndef SYNTHESIS
  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !busy_r || o_valid);

  a_gain_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && phase_r == PHASE_W'(PH_FACTOR) |-> !gain_round[GAIN_W]);

  a_norm_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && phase_r == PHASE_W'(PH_SEED) && !gain_zero_r |-> norm_r[GAIN_W-1]);

  a_step_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && phase_r == PHASE_W'(PH_STEP) && !gain_zero_r |-> !step[GAIN_W] && step != '0);

  a_weight_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r && phase_r == PHASE_W'(PH_WEIGHT) |-> prod_r[PROD_W-1:RECIP_FRAC+WY_W] == '0);

  a_weight_uncapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_wy != WY_CAP |-> o_wsh > WSH_CAP);
`endif

endmodule
