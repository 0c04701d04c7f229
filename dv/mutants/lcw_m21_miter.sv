// Miter of the LLR unit and its mutant m21, every input free
module lcw_m21_miter
  import lcw_pkg::*;
(
    input logic                                                i_rst_n,
    input logic                                                i_test_en,
    input logic                                                i_flush,
    input lcw_desc_t [CTX_N-1:0]                               i_ctx,
    input lcw_slot_t                                           i_tap,
    input lcw_sb_t                                             i_sb,
    input lcw_apr_t                                            i_apr,
    input lcw_soft_t                                           i_soft,
    // Results of the cut-out combining datapath
    input logic      [DIM_N-1:0][    BIT_N/DIM_N-1:0][MET_W:0] i_x2_mag,
    input logic      [DIM_N-1:0][    BIT_N/DIM_N-1:0]          i_x2_negative,
    input logic      [DIM_N-1:0][    BIT_N/DIM_N-1:0]          i_x2_extrinsic,
    input logic      [DIM_N-1:0][$clog2(PAM_MAX)-1:0]          i_x2_argmin,
    input logic      [DIM_N-1:0][    BIT_N/DIM_N-1:0][MET_W:0] i_x1_mag,
    input logic      [DIM_N-1:0][    BIT_N/DIM_N-1:0]          i_x1_negative,
    input logic      [DIM_N-1:0][    BIT_N/DIM_N-1:0]          i_x1_extrinsic,
    input logic      [DIM_N-1:0][$clog2(PAM_MAX)-1:0]          i_x1_argmin
);

  localparam int unsigned X2_DONE = 5;
  localparam int unsigned X1_DONE = 8;
  localparam int unsigned PHASE_LANES = (LLR_N + PHASE_N - 1) / PHASE_N;

  typedef struct packed {
    lcw_slot_t tap;
    lcw_llrs_t llrs;
  } llr_out_t;

  // The clock gates need real edges, so the proof clock toggles on every step
  logic clk;

  lcw_m21_clock u_clock (.o_clk(clk));

  llr_out_t gold;
  llr_out_t mutant;

  lcw_llr u_gold (
      .i_clk    (clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_flush  (i_flush),
      .i_ctx    (i_ctx),
      .i_tap    (i_tap),
      .i_sb     (i_sb),
      .i_apr    (i_apr),
      .i_soft   (i_soft),
      .o_tap    (gold.tap),
      .o_llrs   (gold.llrs)
  );

  lcw_llr_mutant u_mutant (
      .i_clk    (clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_flush  (i_flush),
      .i_ctx    (i_ctx),
      .i_tap    (i_tap),
      .i_sb     (i_sb),
      .i_apr    (i_apr),
      .i_soft   (i_soft),
      .o_tap    (mutant.tap),
      .o_llrs   (mutant.llrs)
  );

  // The proof starts in reset
  /* verilator lint_off PROCASSINIT */
  logic started_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started_r <= 1'b1;
  end

  // Combining scaler of each copy: the signs it holds, which take the label bits of the decision
  // for a bit without a prior, and the lanes that the modulation of the call in each stage keeps
  logic [BIT_N-1:0] dec_r1_differs;
  logic [BIT_N-1:0] dec_r2_differs;
  logic stage1_call;
  logic stage2_call;
  lcw_mod_e stage1_mod;
  logic [BIT_N-1:0] stage1_keep;

  assign dec_r1_differs = u_gold.u_comb_scale.negative_r1 ^ u_mutant.u_comb_scale.negative_r1;
  assign dec_r2_differs = u_gold.u_comb_scale.negative_r2 ^ u_mutant.u_comb_scale.negative_r2;

  assign stage1_call = u_gold.pair_line_r[X2_DONE+1] || u_gold.direct_line_r[X1_DONE+1] ||
      u_gold.late_line_r[X1_DONE+1];
  assign stage2_call = u_gold.x2_done || u_gold.late_done || u_gold.direct_done;
  assign stage1_mod = u_gold.pair_line_r[X2_DONE+1] ? u_gold.comb_mods_r[X2_DONE+1][0] :
      u_gold.comb_mods_r[X1_DONE+1][0];
  assign stage1_keep = BIT_N'((1 << mod_bits(stage1_mod)) - 1);

  // Every other register of the two copies
  logic llr_same;
  logic scale_same;
  logic gates_same;

  always_comb begin
    llr_same = 1'b1;
    llr_same = llr_same && u_gold.in_tap_r == u_mutant.in_tap_r;
    llr_same = llr_same && u_gold.comb_in_r == u_mutant.comb_in_r;
    llr_same = llr_same && u_gold.in_sb_r == u_mutant.in_sb_r;
    llr_same = llr_same && u_gold.job_r == u_mutant.job_r;
    llr_same = llr_same && u_gold.in_apr_r == u_mutant.in_apr_r;
    llr_same = llr_same && u_gold.held_r == u_mutant.held_r;
    llr_same = llr_same && u_gold.store_sb_r == u_mutant.store_sb_r;
    llr_same = llr_same && u_gold.store_tap_r == u_mutant.store_tap_r;
    llr_same = llr_same && u_gold.store_pshift_r == u_mutant.store_pshift_r;
    llr_same = llr_same && u_gold.store_apr_r == u_mutant.store_apr_r;
    llr_same = llr_same && u_gold.store_apr_en_r == u_mutant.store_apr_en_r;
    llr_same = llr_same && u_gold.store_prior_r == u_mutant.store_prior_r;
    llr_same = llr_same && u_gold.gain_prod_r1 == u_mutant.gain_prod_r1;
    llr_same = llr_same && u_gold.shift_r1 == u_mutant.shift_r1;
    llr_same = llr_same && u_gold.gain_r2 == u_mutant.gain_r2;
    llr_same = llr_same && u_gold.shift_r2 == u_mutant.shift_r2;
    llr_same = llr_same && u_gold.store_gain_pend_r1 == u_mutant.store_gain_pend_r1;
    llr_same = llr_same && u_gold.store_gain_pend_r2 == u_mutant.store_gain_pend_r2;
    llr_same = llr_same && u_gold.store_gain_r == u_mutant.store_gain_r;
    llr_same = llr_same && u_gold.store_shift_r == u_mutant.store_shift_r;
    llr_same = llr_same && u_gold.pair_line_r == u_mutant.pair_line_r;
    llr_same = llr_same && u_gold.direct_line_r == u_mutant.direct_line_r;
    llr_same = llr_same && u_gold.late_line_r == u_mutant.late_line_r;
    llr_same = llr_same && u_gold.comb_run_r == u_mutant.comb_run_r;
    llr_same = llr_same && u_gold.comb_scale_run_r == u_mutant.comb_scale_run_r;
    llr_same = llr_same && u_gold.comb_mods_r == u_mutant.comb_mods_r;
    llr_same = llr_same && u_gold.comb_clip_r == u_mutant.comb_clip_r;
    llr_same = llr_same && u_gold.x1_gain_r == u_mutant.x1_gain_r;
    llr_same = llr_same && u_gold.x1_shift_r == u_mutant.x1_shift_r;
    llr_same = llr_same && u_gold.x2_gain_r == u_mutant.x2_gain_r;
    llr_same = llr_same && u_gold.x2_shift_r == u_mutant.x2_shift_r;
    llr_same = llr_same && u_gold.even_tap_r == u_mutant.even_tap_r;
    llr_same = llr_same && u_gold.out_line_r == u_mutant.out_line_r;
    llr_same = llr_same && u_gold.tap_line_r == u_mutant.tap_line_r;
    llr_same = llr_same && u_gold.meta_line_r == u_mutant.meta_line_r;
    llr_same = llr_same && u_gold.tap_r == u_mutant.tap_r;
    llr_same = llr_same && u_gold.llr_r == u_mutant.llr_r;
    llr_same = llr_same && u_gold.meta_r == u_mutant.meta_r;
    llr_same = llr_same && u_gold.u_prior.apr_in_r == u_mutant.u_prior.apr_in_r;
    llr_same = llr_same && u_gold.u_prior.apr_run_r == u_mutant.u_prior.apr_run_r;
    llr_same = llr_same && u_gold.u_prior.even_apr_line_r == u_mutant.u_prior.even_apr_line_r;
    llr_same = llr_same && u_gold.u_prior.odd_apr_line_r == u_mutant.u_prior.odd_apr_line_r;
    llr_same = llr_same && u_gold.u_prior.pen_even_r == u_mutant.u_prior.pen_even_r;
    llr_same = llr_same && u_gold.u_prior.pen_odd_r == u_mutant.u_prior.pen_odd_r;
    llr_same = llr_same && u_gold.u_prior.prior_a == u_mutant.u_prior.prior_a;
    llr_same = llr_same && u_gold.u_prior.prior_b == u_mutant.u_prior.prior_b;
    llr_same = llr_same && u_gold.u_search.soft_r1 == u_mutant.u_search.soft_r1;
    llr_same = llr_same && u_gold.u_search.search_line_r == u_mutant.u_search.search_line_r;
    llr_same = llr_same && u_gold.u_search.search_apr_line_r == u_mutant.u_search.search_apr_line_r;
    llr_same = llr_same && u_gold.u_search.search_pre_run_r == u_mutant.u_search.search_pre_run_r;
    llr_same = llr_same && u_gold.u_search.search_prior_en_r == u_mutant.u_search.search_prior_en_r;
    llr_same = llr_same && u_gold.u_search.search_prior_r == u_mutant.u_search.search_prior_r;
    llr_same = llr_same && u_gold.u_search.search_scale_run_r == u_mutant.u_search.search_scale_run_r;
    llr_same = llr_same && u_gold.u_search.search_gain_r == u_mutant.u_search.search_gain_r;
    llr_same = llr_same && u_gold.u_search.search_shift_r == u_mutant.u_search.search_shift_r;
    llr_same = llr_same && u_gold.u_search.search_clip_r == u_mutant.u_search.search_clip_r;
    llr_same = llr_same && u_gold.u_search.search_clip_hold_r == u_mutant.u_search.search_clip_hold_r;
    llr_same = llr_same && u_gold.u_search.phase_valid == u_mutant.u_search.phase_valid;
    llr_same = llr_same && u_gold.u_search.phase_valid_r == u_mutant.u_search.phase_valid_r;
    llr_same = llr_same && u_gold.u_search.phase_mag_r == u_mutant.u_search.phase_mag_r;
    llr_same = llr_same && u_gold.u_search.phase_negative_r == u_mutant.u_search.phase_negative_r;
    llr_same = llr_same && u_gold.u_search.phase_extrinsic_r == u_mutant.u_search.phase_extrinsic_r;
    llr_same = llr_same && u_gold.u_search.o_llr == u_mutant.u_search.o_llr;
  end

  // Both scalers, the combining scaler's signs left out
  always_comb begin
    scale_same = 1'b1;
    scale_same = scale_same && u_gold.u_comb_scale.prod_low_r1 == u_mutant.u_comb_scale.prod_low_r1;
    scale_same = scale_same &&
        u_gold.u_comb_scale.prod_high_r1 == u_mutant.u_comb_scale.prod_high_r1;
    scale_same = scale_same &&
        u_gold.u_comb_scale.extrinsic_r1 == u_mutant.u_comb_scale.extrinsic_r1;
    scale_same = scale_same && u_gold.u_comb_scale.rsh_r1 == u_mutant.u_comb_scale.rsh_r1;
    scale_same = scale_same &&
        u_gold.u_comb_scale.over_mask_r1 == u_mutant.u_comb_scale.over_mask_r1;
    scale_same = scale_same && u_gold.u_comb_scale.big_left_r1 == u_mutant.u_comb_scale.big_left_r1;
    scale_same = scale_same && u_gold.u_comb_scale.clip_r1 == u_mutant.u_comb_scale.clip_r1;
    scale_same = scale_same && u_gold.u_comb_scale.prod_r2 == u_mutant.u_comb_scale.prod_r2;
    scale_same = scale_same &&
        u_gold.u_comb_scale.extrinsic_r2 == u_mutant.u_comb_scale.extrinsic_r2;
    scale_same = scale_same && u_gold.u_comb_scale.rsh_r2 == u_mutant.u_comb_scale.rsh_r2;
    scale_same = scale_same &&
        u_gold.u_comb_scale.over_mask_r2 == u_mutant.u_comb_scale.over_mask_r2;
    scale_same = scale_same && u_gold.u_comb_scale.big_left_r2 == u_mutant.u_comb_scale.big_left_r2;
    scale_same = scale_same && u_gold.u_comb_scale.clip_r2 == u_mutant.u_comb_scale.clip_r2;
    scale_same = scale_same &&
        u_gold.u_search.u_search_scale.prod_low_r1 == u_mutant.u_search.u_search_scale.prod_low_r1;
    scale_same = scale_same &&
        u_gold.u_search.u_search_scale.prod_high_r1 == u_mutant.u_search.u_search_scale.prod_high_r1;
    scale_same = scale_same &&
        u_gold.u_search.u_search_scale.extrinsic_r1 == u_mutant.u_search.u_search_scale.extrinsic_r1;
    scale_same = scale_same &&
        u_gold.u_search.u_search_scale.rsh_r1 == u_mutant.u_search.u_search_scale.rsh_r1;
    scale_same = scale_same &&
        u_gold.u_search.u_search_scale.over_mask_r1 == u_mutant.u_search.u_search_scale.over_mask_r1;
    scale_same = scale_same &&
        u_gold.u_search.u_search_scale.big_left_r1 == u_mutant.u_search.u_search_scale.big_left_r1;
    scale_same = scale_same &&
        u_gold.u_search.u_search_scale.clip_r1 == u_mutant.u_search.u_search_scale.clip_r1;
    scale_same = scale_same &&
        u_gold.u_search.u_search_scale.prod_r2 == u_mutant.u_search.u_search_scale.prod_r2;
    scale_same = scale_same &&
        u_gold.u_search.u_search_scale.extrinsic_r2 == u_mutant.u_search.u_search_scale.extrinsic_r2;
    scale_same = scale_same &&
        u_gold.u_search.u_search_scale.rsh_r2 == u_mutant.u_search.u_search_scale.rsh_r2;
    scale_same = scale_same &&
        u_gold.u_search.u_search_scale.over_mask_r2 == u_mutant.u_search.u_search_scale.over_mask_r2;
    scale_same = scale_same &&
        u_gold.u_search.u_search_scale.big_left_r2 == u_mutant.u_search.u_search_scale.big_left_r2;
    scale_same = scale_same &&
        u_gold.u_search.u_search_scale.clip_r2 == u_mutant.u_search.u_search_scale.clip_r2;
    scale_same = scale_same &&
        u_gold.u_search.u_search_scale.negative_r1 == u_mutant.u_search.u_search_scale.negative_r1;
    scale_same = scale_same &&
        u_gold.u_search.u_search_scale.negative_r2 == u_mutant.u_search.u_search_scale.negative_r2;
  end

  // Enable latches of the clock gates
  always_comb begin
    gates_same = 1'b1;
    gates_same = gates_same &&
        u_gold.g_comb[1].u_gate.enable_latch == u_mutant.g_comb[1].u_gate.enable_latch;
    gates_same = gates_same &&
        u_gold.g_comb[2].u_gate.enable_latch == u_mutant.g_comb[2].u_gate.enable_latch;
    gates_same = gates_same &&
        u_gold.g_comb[3].u_gate.enable_latch == u_mutant.g_comb[3].u_gate.enable_latch;
    gates_same = gates_same &&
        u_gold.g_comb[4].u_gate.enable_latch == u_mutant.g_comb[4].u_gate.enable_latch;
    gates_same = gates_same &&
        u_gold.g_comb[5].u_gate.enable_latch == u_mutant.g_comb[5].u_gate.enable_latch;
    gates_same = gates_same &&
        u_gold.g_comb[6].u_gate.enable_latch == u_mutant.g_comb[6].u_gate.enable_latch;
    gates_same = gates_same &&
        u_gold.g_comb[7].u_gate.enable_latch == u_mutant.g_comb[7].u_gate.enable_latch;
    gates_same = gates_same &&
        u_gold.g_comb[8].u_gate.enable_latch == u_mutant.g_comb[8].u_gate.enable_latch;
    gates_same = gates_same &&
        u_gold.g_comb_scale[1].u_gate.enable_latch == u_mutant.g_comb_scale[1].u_gate.enable_latch;
    gates_same = gates_same &&
        u_gold.g_comb_scale[2].u_gate.enable_latch == u_mutant.g_comb_scale[2].u_gate.enable_latch;
    gates_same = gates_same &&
        u_gold.g_search_scale[1].u_gate.enable_latch == u_mutant.g_search_scale[1].u_gate.enable_latch;
    gates_same = gates_same &&
        u_gold.g_search_scale[2].u_gate.enable_latch == u_mutant.g_search_scale[2].u_gate.enable_latch;
    gates_same = gates_same && u_gold.u_apr_gate.enable_latch == u_mutant.u_apr_gate.enable_latch;
    gates_same = gates_same &&
        u_gold.u_store_apr_gate.enable_latch == u_mutant.u_store_apr_gate.enable_latch;
    gates_same = gates_same &&
        u_gold.u_prior.u_prior_a_gate.enable_latch == u_mutant.u_prior.u_prior_a_gate.enable_latch;
    gates_same = gates_same &&
        u_gold.u_prior.u_pen_odd_gate.enable_latch == u_mutant.u_prior.u_pen_odd_gate.enable_latch;
    gates_same = gates_same &&
        u_gold.u_prior.u_prior_b_gate.enable_latch == u_mutant.u_prior.u_prior_b_gate.enable_latch;
    gates_same = gates_same &&
        u_gold.u_prior.u_pen_even_gate.enable_latch == u_mutant.u_prior.u_pen_even_gate.enable_latch;
    gates_same = gates_same &&
        u_gold.u_search.u_search_prior_gate.enable_latch == u_mutant.u_search.u_search_prior_gate.enable_latch;
    gates_same = gates_same &&
        u_gold.u_search.u_search_pre_gate.enable_latch == u_mutant.u_search.u_search_pre_gate.enable_latch;
  end

  // Environment. Both copies power up in the same state, and every input is free.
  m_start_in_reset :
  assume property (@(posedge clk) started_r || !i_rst_n);

  m_same_power_up :
  assume property (@(posedge clk) started_r || (llr_same && scale_same && gates_same &&
    dec_r1_differs == '0 && dec_r2_differs == '0));

  // The script cuts every wide multiplier out of both copies, because the solver cannot show two
  // copies of a multiplier equal bit by bit. Each cut product is free, and the copies' products
  // agree whenever their operands do.
  always_comb begin
    m_gain_product :
    assume (!(u_gold.in_sb_r.nvi_m == u_mutant.in_sb_r.nvi_m &&
        u_gold.job_r.llr_scale == u_mutant.job_r.llr_scale) ||
        u_gold.gain_prod_nxt == u_mutant.gain_prod_nxt);
    for (int lane = 0; lane < int'(BIT_N); lane++) begin
      assume (!(u_gold.u_comb_scale.i_mag[lane] == u_mutant.u_comb_scale.i_mag[lane] &&
          u_gold.u_comb_scale.i_gain == u_mutant.u_comb_scale.i_gain) ||
          (u_gold.u_comb_scale.prod_low_nxt[lane] == u_mutant.u_comb_scale.prod_low_nxt[lane] &&
          u_gold.u_comb_scale.prod_high_nxt[lane] == u_mutant.u_comb_scale.prod_high_nxt[lane]));
    end
    for (int lane = 0; lane < int'(PHASE_LANES); lane++) begin
      assume (!(u_gold.u_search.u_search_scale.i_mag[lane] == u_mutant.u_search.u_search_scale.i_mag[lane] &&
          u_gold.u_search.u_search_scale.i_gain == u_mutant.u_search.u_search_scale.i_gain) ||
          (u_gold.u_search.u_search_scale.prod_low_nxt[lane] ==
          u_mutant.u_search.u_search_scale.prod_low_nxt[lane] &&
          u_gold.u_search.u_search_scale.prod_high_nxt[lane] ==
          u_mutant.u_search.u_search_scale.prod_high_nxt[lane]));
    end
  end

`ifndef LCW_UNMASKED
  // The combining datapath is cut out, and both copies read the same free results in every step.
  // This holds for the real datapath because both copies start it in the same state and feed it
  // the same inputs.
  a_same_comb_inputs :
  assert property (@(posedge clk) !started_r || (u_gold.comb_clk == u_mutant.comb_clk &&
    u_gold.job_r.mods[0] == u_mutant.job_r.mods[0] && u_gold.is_sfbc == u_mutant.is_sfbc &&
    u_gold.comb_z == u_mutant.comb_z && u_gold.comb_r_diag == u_mutant.comb_r_diag &&
    u_gold.comb_r_cross == u_mutant.comb_r_cross && u_gold.comb_pshift == u_mutant.comb_pshift &&
    u_gold.x2_pen == u_mutant.x2_pen && u_gold.x2_nz == u_mutant.x2_nz &&
    u_gold.x2_neg == u_mutant.x2_neg && u_gold.x2_prior_pen == u_mutant.x2_prior_pen &&
    u_gold.x1_pen == u_mutant.x1_pen && u_gold.x1_nz == u_mutant.x1_nz &&
    u_gold.x1_neg == u_mutant.x1_neg && u_gold.x1_prior_pen == u_mutant.x1_prior_pen));

  // Every output equal in every cycle
  a_same_outputs :
  assert property (@(posedge clk) gold == mutant);

  // Helper invariants. The run lines of the scaler stages follow the call lines, so a stage holds
  // a call's decisions whenever that call is due in it.
  a_stage1_run :
  assert property (@(posedge clk) !started_r ||
    u_gold.comb_scale_run_r[1] == (u_gold.x2_now || u_gold.x1_now));

  a_stage2_run :
  assert property (@(posedge clk) !started_r || u_gold.comb_scale_run_r[2] == stage1_call);

  // The copies' decisions differ only in lanes that the call's modulation drops
  a_stage1_dec :
  assert property (@(posedge clk) !started_r || !stage1_call ||
    (dec_r1_differs & stage1_keep) == '0);

  a_stage2_dec :
  assert property (@(posedge clk) !started_r || !stage2_call ||
    (dec_r2_differs & u_gold.comb_keep) == '0);

  a_same_registers :
  assert property (@(posedge clk) llr_same && scale_same && gates_same);

  // Reachability: the copies' signs part
  c_dec_differs :
  cover property (@(posedge clk) started_r && dec_r1_differs != '0);
`endif

  // The unmasked task compares the signs that the combining scaler holds for a call, ahead of
  // the mask, and must fail. To keep its search short, it runs SFBC 16-QAM jobs from one reset
  // on, with no flush and the test enable low.
`ifdef LCW_UNMASKED
  m_plain_run :
  assume property (@(posedge clk) !started_r || (i_rst_n && !i_flush && !i_test_en));

  always_comb begin
    for (int job_context = 0; job_context < int'(CTX_N); job_context++) begin
      assume (i_ctx[job_context].mode == MODE_SFBC && i_ctx[job_context].mods[0] == MOD_QAM16);
    end
  end

  a_same_call_decisions :
  assert property (@(posedge clk) !started_r || !stage2_call || dec_r2_differs == '0);
`endif

endmodule
