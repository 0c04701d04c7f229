// LLR scaling lanes
//
// Each lane turns one magnitude into an 8-bit LLR: it multiplies by the group's
// gain G, rounds at the group's shift T, clips and applies the sign. A metric
// difference is sent with a floor of 1, and an extrinsic value, which the user
// has already formed, with no floor. The lanes of one call share G, T and the
// clip. Two register stages, then the LLRs leave combinationally so that the
// user picks the register they land in. There is no control state, and each
// register stage has its own clock so that the user can gate it.
module lcw_llr_scale
  import lcw_pkg::*;
#(
    parameter  int unsigned LANES   = 8,
    localparam int unsigned SHIFT_W = 8
) (
    input  logic        [        2:1]          i_stage_clk,
    input  logic        [  LANES-1:0][MET_W:0] i_mag,
    input  logic        [  LANES-1:0]          i_negative,
    input  logic        [  LANES-1:0]          i_extrinsic,
    input  logic        [SCALE_W-1:0]          i_gain,
    input  logic signed [SHIFT_W-1:0]          i_shift,
    input  logic        [ CLIP_W-1:0]          i_clip,
    output lcw_llr_t    [  LANES-1:0]          o_llr
);

  localparam int unsigned MAG_W = MET_W + 1;
  localparam int unsigned LOW_W = 16;
  localparam int unsigned HIGH_W = MAG_W - LOW_W;
  localparam int unsigned PROD_W = MAG_W + SCALE_W;
  localparam int unsigned WIN_W = PROD_W + LLR_W;
  localparam int unsigned RSH_W = $clog2(WIN_W + 1);
  localparam int unsigned SAT_W = LLR_W;
  // A shift below this is a left shift of more than eight places: any non-zero product saturates
  localparam int LEFT_LIMIT = -(int'(LLR_W) - 1);

  // Stage 1: split product, shift controls
  logic [LANES-1:0] negative_r1;
  logic [LANES-1:0] extrinsic_r1;
  logic [RSH_W-1:0] rsh_nxt;
  logic [RSH_W-1:0] rsh_r1;
  logic [PROD_W-1:0] over_mask_nxt;
  logic [PROD_W-1:0] over_mask_r1;
  logic big_left_r1;
  logic [CLIP_W-1:0] clip_r1;
  int shift_window;

  logic [LANES-1:0][LOW_W+SCALE_W-1:0] prod_low_nxt;
  logic [LANES-1:0][HIGH_W+SCALE_W-1:0] prod_high_nxt;
  logic [LANES-1:0][LOW_W+SCALE_W-1:0] prod_low_r1;
  logic [LANES-1:0][HIGH_W+SCALE_W-1:0] prod_high_r1;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      prod_low_nxt[lane]  = i_mag[lane][LOW_W-1:0] * i_gain;
      prod_high_nxt[lane] = i_mag[lane][MAG_W-1:LOW_W] * i_gain;
    end
  end

  // The window Q = P * 2^8 is shifted right by T + 7, so one right shift covers T from -7 up
  always_comb begin
    shift_window = int'(i_shift) + int'(LLR_W) - 1;
    if (shift_window < 0) begin
      rsh_nxt = '0;
    end else if (shift_window > int'(WIN_W)) begin
      rsh_nxt = RSH_W'(WIN_W);
    end else begin
      rsh_nxt = RSH_W'(shift_window);
    end
    for (int bit_index = 0; bit_index < PROD_W; bit_index++) begin
      over_mask_nxt[bit_index] = bit_index >= int'(rsh_nxt);
    end
  end

  always_ff @(posedge i_stage_clk[1]) begin
    prod_low_r1 <= prod_low_nxt;
    prod_high_r1 <= prod_high_nxt;
    negative_r1 <= i_negative;
    extrinsic_r1 <= i_extrinsic;
    rsh_r1 <= rsh_nxt;
    over_mask_r1 <= over_mask_nxt;
    big_left_r1 <= int'(i_shift) < LEFT_LIMIT;
    clip_r1 <= i_clip;
  end

  // Stage 2: product
  logic [LANES-1:0][PROD_W-1:0] prod_nxt;
  logic [LANES-1:0][PROD_W-1:0] prod_r2;
  logic [LANES-1:0] negative_r2;
  logic [LANES-1:0] extrinsic_r2;
  logic [RSH_W-1:0] rsh_r2;
  logic [PROD_W-1:0] over_mask_r2;
  logic big_left_r2;
  logic [CLIP_W-1:0] clip_r2;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      prod_nxt[lane] = {prod_high_r1[lane], LOW_W'(0)} + PROD_W'(prod_low_r1[lane]);
    end
  end

  always_ff @(posedge i_stage_clk[2]) begin
    prod_r2 <= prod_nxt;
    negative_r2 <= negative_r1;
    extrinsic_r2 <= extrinsic_r1;
    rsh_r2 <= rsh_r1;
    over_mask_r2 <= over_mask_r1;
    big_left_r2 <= big_left_r1;
    clip_r2 <= clip_r1;
  end

  // Shift, saturate, round, clip and sign
  always_comb begin
    logic [WIN_W-1:0] window;
    logic [SAT_W-1:0] shifted;
    logic [SAT_W-1:0] x_sat;
    logic [LLR_W-1:0] rounded;
    logic [LLR_W-1:0] magnitude;
    for (int lane = 0; lane < LANES; lane++) begin
      window  = {prod_r2[lane], LLR_W'(0)};
      shifted = SAT_W'(window >> rsh_r2);
      if (big_left_r2) begin
        x_sat = (prod_r2[lane] != '0) ? '1 : '0;
      end else if ((prod_r2[lane] & over_mask_r2) != '0) begin
        x_sat = '1;
      end else begin
        x_sat = shifted;
      end
      rounded   = LLR_W'(({1'b0, x_sat} + 1'b1) >> 1);
      magnitude = (rounded == '0 && !extrinsic_r2[lane]) ? LLR_W'(1) : rounded;
      if (magnitude > LLR_W'(clip_r2)) begin
        magnitude = LLR_W'(clip_r2);
      end
      o_llr[lane] = negative_r2[lane] ? -lcw_llr_t'(magnitude) : lcw_llr_t'(magnitude);
    end
  end

endmodule
