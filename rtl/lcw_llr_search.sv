// Search-mode LLRs
//
// The counter-hypothesis unit's 40 metric differences of an RE are scaled on 14 lanes over the
// three cycles of its slot, 14 bits a phase. A stage ahead of the scaler takes each bit's own
// converted prior out of its difference, so that a bit with a prior sends its extrinsic value.
// The RE's group is ready in o_llr 7 cycles after its start, with o_done.
module lcw_llr_search
  import lcw_pkg::*;
#(
    localparam int unsigned SHIFT_W = 8
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_test_en,
    input  logic                                 i_flush,
    // The next cycle starts a search RE with priors
    input  logic                                 i_prior_early,
    input  logic                                 i_start,
    input  logic                                 i_apr,
    input  lcw_soft_t                            i_soft,
    input  lcw_apr_t                             i_prior,
    input  logic        [ CLIP_W-1:0]            i_clip,
    // Gain and shift two cycles after the start
    input  logic        [SCALE_W-1:0]            i_gain,
    input  logic signed [SHIFT_W-1:0]            i_shift,
    // The scaler's stage clocks, gated by the user from the run line
    input  logic        [        2:1]            i_scale_clk,
    output logic        [        2:1]            o_scale_run,
    output logic                                 o_done,
    output lcw_llr_t    [  POS_N-1:0][BIT_N-1:0] o_llr
);

  localparam int unsigned PHASE_LANES = (LLR_N + PHASE_N - 1) / PHASE_N;
  localparam int unsigned PHASE_W = $clog2(PHASE_N);
  localparam int unsigned SCALE_LAT = 2;
  localparam int unsigned SEARCH_START = 2;

  typedef logic signed [SHIFT_W-1:0] shift_t;

  // Search path: hold the differences for the three phases
  lcw_soft_t soft_r1;
  logic [SEARCH_START+PHASE_N+SCALE_LAT:1] search_line_r;
  logic [SCALE_W-1:0] search_gain_r;
  shift_t search_shift_r;
  logic [SEARCH_START:1][CLIP_W-1:0] search_clip_r;
  logic [CLIP_W-1:0] search_clip_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      search_line_r <= '0;
    end else begin
      search_line_r <= {search_line_r[SEARCH_START+PHASE_N+SCALE_LAT-1:1], i_start};
    end
  end

  // Search priors, for all positions, held for the three phases on a clock that opens only for
  // REs with priors. The ungated line zeroes the flags of every other RE.
  logic search_prior_en_r;
  logic [PHASE_N:1] search_apr_line_r;
  logic search_prior_clk;
  lcw_apr_t search_prior_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      search_prior_en_r <= 1'b0;
      search_apr_line_r <= '0;
    end else begin
      search_prior_en_r <= i_prior_early;
      search_apr_line_r <= {search_apr_line_r[PHASE_N-1:1], i_start && i_apr};
    end
  end

  lcw_clock_gate u_search_prior_gate (
      .i_clk    (i_clk),
      .i_en     (search_prior_en_r),
      .i_test_en(i_test_en),
      .o_gclk   (search_prior_clk)
  );

  always_ff @(posedge search_prior_clk) begin
    if (search_prior_en_r) begin
      search_prior_r <= i_prior;
    end
  end

  // Search scaler stages, open for the three phases of a call, and the extrinsic stage before
  // them
  logic [PHASE_N:1] search_pre_run_r;
  logic [SCALE_LAT:1] search_scale_run_r;
  logic search_pre_clk;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      search_pre_run_r   <= '0;
      search_scale_run_r <= '0;
    end else begin
      search_pre_run_r <= {search_pre_run_r[PHASE_N-1:1], i_start};
      search_scale_run_r <= {
        search_scale_run_r[SCALE_LAT-1:1],
        search_line_r[SEARCH_START+PHASE_N-2:SEARCH_START-1] != '0
      };
    end
  end

  lcw_clock_gate u_search_pre_gate (
      .i_clk    (i_clk),
      .i_en     (search_pre_run_r != '0),
      .i_test_en(i_test_en),
      .o_gclk   (search_pre_clk)
  );

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      soft_r1 <= i_soft;
    end
    search_clip_r <= {search_clip_r[SEARCH_START-1:1], i_clip};
    if (search_line_r[SEARCH_START]) begin
      search_gain_r <= i_gain;
      search_shift_r <= i_shift;
      search_clip_hold_r <= search_clip_r[SEARCH_START];
    end
  end

  // Phase p feeds bits 14p to 14p + 13 of the flattened position-bit index. Its extrinsic values
  // are formed a cycle before it reaches the scaler.
  logic [PHASE_W-1:0] pre_phase;
  logic pre_apr;
  lcw_met_t [PHASE_LANES-1:0] pre_delta;
  logic [PHASE_LANES-1:0] pre_dec;
  logic [PHASE_LANES-1:0] pre_valid;
  logic [PHASE_LANES-1:0] pre_nz;
  logic [PHASE_LANES-1:0] pre_neg;
  lcw_pen_t [PHASE_LANES-1:0] pre_pen;
  logic [PHASE_LANES-1:0][MET_W:0] pre_mag;
  logic [PHASE_LANES-1:0] pre_negative;

  always_comb begin
    pre_phase = '0;
    for (int step = 1; step < int'(PHASE_N); step++) begin
      if (search_line_r[1+step]) begin
        pre_phase = PHASE_W'(step);
      end
    end
  end

  assign pre_apr = search_apr_line_r != '0;

  lcw_met_t [PHASE_N-1:0][PHASE_LANES-1:0] phase_delta_table;
  logic [PHASE_N-1:0][PHASE_LANES-1:0] phase_dec_table;
  logic [PHASE_N-1:0][PHASE_LANES-1:0] phase_valid_table;
  logic [PHASE_N-1:0][PHASE_LANES-1:0] phase_nz_table;
  logic [PHASE_N-1:0][PHASE_LANES-1:0] phase_neg_table;
  lcw_pen_t [PHASE_N-1:0][PHASE_LANES-1:0] phase_pen_table;

  for (genvar step = 0; step < PHASE_N; step++) begin : g_phase
    for (genvar lane = 0; lane < PHASE_LANES; lane++) begin : g_lane
      localparam int unsigned FLAT = step * PHASE_LANES + lane;
      if (FLAT < LLR_N) begin : g_bit
        assign phase_delta_table[step][lane] = soft_r1.delta[FLAT/BIT_N][FLAT%BIT_N];
        assign phase_dec_table[step][lane]   = soft_r1.dec[FLAT/BIT_N][FLAT%BIT_N];
        assign phase_valid_table[step][lane] = soft_r1.valid[FLAT/BIT_N][FLAT%BIT_N];
        assign phase_nz_table[step][lane]    = search_prior_r.nz[FLAT/BIT_N][FLAT%BIT_N];
        assign phase_neg_table[step][lane]   = search_prior_r.neg[FLAT/BIT_N][FLAT%BIT_N];
        assign phase_pen_table[step][lane]   = search_prior_r.pen[FLAT/BIT_N][FLAT%BIT_N];
      end else begin : g_pad
        assign phase_delta_table[step][lane] = '0;
        assign phase_dec_table[step][lane]   = 1'b0;
        assign phase_valid_table[step][lane] = 1'b0;
        assign phase_nz_table[step][lane]    = 1'b0;
        assign phase_neg_table[step][lane]   = 1'b0;
        assign phase_pen_table[step][lane]   = '0;
      end
    end
  end

  always_comb begin
    case (pre_phase)
      PHASE_W'(1): begin
        pre_delta = phase_delta_table[1];
        pre_dec   = phase_dec_table[1];
        pre_valid = phase_valid_table[1];
        pre_nz    = phase_nz_table[1];
        pre_neg   = phase_neg_table[1];
        pre_pen   = phase_pen_table[1];
      end
      PHASE_W'(2): begin
        pre_delta = phase_delta_table[2];
        pre_dec   = phase_dec_table[2];
        pre_valid = phase_valid_table[2];
        pre_nz    = phase_nz_table[2];
        pre_neg   = phase_neg_table[2];
        pre_pen   = phase_pen_table[2];
      end
      default: begin
        pre_delta = phase_delta_table[0];
        pre_dec   = phase_dec_table[0];
        pre_valid = phase_valid_table[0];
        pre_nz    = phase_nz_table[0];
        pre_neg   = phase_neg_table[0];
        pre_pen   = phase_pen_table[0];
      end
    endcase
    if (!pre_apr) begin
      pre_nz = '0;
    end
  end

  // With x = +-delta -+ pen, |x| is delta + pen when the decision and the prior disagree and
  // |delta - pen| when they agree. All three sums are formed side by side.
  always_comb begin
    logic signed [MET_W+1:0] above;
    logic signed [MET_W+1:0] below;
    for (int lane = 0; lane < int'(PHASE_LANES); lane++) begin
      above = (MET_W + 2)'(pre_delta[lane]) - (MET_W + 2)'(pre_pen[lane]);
      below = (MET_W + 2)'(pre_pen[lane]) - (MET_W + 2)'(pre_delta[lane]);
      pre_mag[lane] = (MET_W + 1)'(pre_delta[lane]);
      pre_negative[lane] = pre_dec[lane];
      if (pre_nz[lane]) begin
        if (pre_dec[lane] != pre_neg[lane]) begin
          pre_mag[lane] = (MET_W + 1)'(pre_delta[lane]) + (MET_W + 1)'(pre_pen[lane]);
        end else begin
          pre_mag[lane] = (MET_W + 1)'(above[MET_W+1] ? below : above);
          pre_negative[lane] = pre_dec[lane] ? below[MET_W+1] : above[MET_W+1];
        end
      end
    end
  end

  logic [PHASE_LANES-1:0][MET_W:0] phase_mag_r;
  logic [PHASE_LANES-1:0] phase_negative_r;
  logic [PHASE_LANES-1:0] phase_extrinsic_r;
  logic [PHASE_LANES-1:0] phase_valid;
  logic phase_first;
  logic [SCALE_W-1:0] phase_gain;
  shift_t phase_shift;
  logic [CLIP_W-1:0] phase_clip;
  lcw_llr_t [PHASE_LANES-1:0] phase_llr;

  always_ff @(posedge search_pre_clk) begin
    phase_mag_r <= pre_mag;
    phase_negative_r <= pre_negative;
    phase_extrinsic_r <= pre_nz;
    phase_valid <= pre_valid;
  end

  assign phase_first = search_line_r[SEARCH_START];
  assign phase_gain  = phase_first ? i_gain : search_gain_r;
  assign phase_shift = phase_first ? i_shift : search_shift_r;
  assign phase_clip  = phase_first ? search_clip_r[SEARCH_START] : search_clip_hold_r;

  lcw_llr_scale #(
      .LANES(PHASE_LANES)
  ) u_search_scale (
      .i_stage_clk(i_scale_clk),
      .i_mag(phase_mag_r),
      .i_negative(phase_negative_r),
      .i_extrinsic(phase_extrinsic_r),
      .i_gain(phase_gain),
      .i_shift(phase_shift),
      .i_clip(phase_clip),
      .o_llr(phase_llr)
  );

  // Collect the three phases, dropping bits the counter-hypothesis unit did not send
  logic [SCALE_LAT:1][PHASE_LANES-1:0] phase_valid_r;

  always_ff @(posedge i_clk) begin
    phase_valid_r <= {phase_valid_r[SCALE_LAT-1:1], phase_valid};
  end

  always_ff @(posedge i_clk) begin
    for (int step = 0; step < int'(PHASE_N); step++) begin
      if (search_line_r[SEARCH_START+SCALE_LAT+step]) begin
        for (int lane = 0; lane < int'(PHASE_LANES); lane++) begin
          if (step * int'(PHASE_LANES) + lane < int'(LLR_N)) begin
            o_llr[(step*PHASE_LANES+lane)/BIT_N][(step*PHASE_LANES+lane)%BIT_N] <=
                phase_valid_r[SCALE_LAT][lane] ? phase_llr[lane] : '0;
          end
        end
      end
    end
  end

  assign o_scale_run = search_scale_run_r;
  assign o_done = search_line_r[SEARCH_START+PHASE_N+SCALE_LAT];

`ifndef SYNTHESIS
  a_search_scale_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    search_line_r[SEARCH_START+SCALE_LAT+PHASE_N-1:SEARCH_START+SCALE_LAT] != '0 |->
    $past(
      search_scale_run_r[SCALE_LAT]
  ));

  // Every sent LLR is within the clip. One without a prior is also non-zero with the decision's
  // sign, while an extrinsic value may have either sign or be zero.
  logic [SCALE_LAT:1][PHASE_LANES-1:0] check_negative_r;
  logic [SCALE_LAT:1][PHASE_LANES-1:0] check_ext_r;
  logic [SCALE_LAT:1][CLIP_W-1:0] check_clip_r;

  always_ff @(posedge i_clk) begin
    check_negative_r <= {check_negative_r[SCALE_LAT-1:1], phase_negative_r};
    check_ext_r <= {check_ext_r[SCALE_LAT-1:1], phase_extrinsic_r};
    check_clip_r <= {check_clip_r[SCALE_LAT-1:1], phase_clip};
  end

  for (genvar lane = 0; lane < PHASE_LANES; lane++) begin : g_search_check
    a_search_llr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      search_line_r[SEARCH_START+SCALE_LAT] || search_line_r[SEARCH_START+SCALE_LAT+1] ||
      search_line_r[SEARCH_START+SCALE_LAT+2]
      |-> (check_ext_r[SCALE_LAT][lane] ||
      (phase_llr[lane] < 0) == check_negative_r[SCALE_LAT][lane] &&
      (check_clip_r[SCALE_LAT] == '0 || phase_llr[lane] != '0)) &&
      (phase_llr[lane] < 0 ? -phase_llr[lane] : phase_llr[lane]) <=
      lcw_llr_t'(check_clip_r[SCALE_LAT]));
  end

  // The own prior put back onto an extrinsic difference gives the a posteriori difference, whose
  // sign must agree with the decision
  typedef logic signed [MET_W+1:0] post_t;

  function automatic logic post_agrees(logic [MET_W:0] mag, logic negative, logic neg,
                                       lcw_pen_t pen, logic dec);
    post_t post;
    post = (negative ? -post_t'(mag) : post_t'(mag)) + (neg ? -post_t'(pen) : post_t'(pen));
    return dec ? post <= 0 : post >= 0;
  endfunction

  for (genvar lane = 0; lane < PHASE_LANES; lane++) begin : g_search_post
    a_search_post_sign :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      search_pre_run_r != '0 && pre_nz[lane] |-> post_agrees(
        pre_mag[lane], pre_negative[lane], pre_neg[lane], pre_pen[lane], pre_dec[lane]
    ));
  end

  // An RE without priors never reaches an extrinsic lane, whatever the gate holds
  a_search_no_prior :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pre_apr |-> pre_nz == '0);
`endif

endmodule
