// LLR unit
//
// Search modes scale the counter-hypothesis unit's metric differences on a
// 14-lane scaler shared over the three cycles of a slot. Rank 1 and SFBC go
// through the combining datapath: an SFBC even RE waits in the pair store, and
// its odd partner starts the pair, whose x1 group leaves 11 cycles later in the
// odd RE's slot while every other group leaves 14 cycles after its own input.
// A bit with a prior sends its extrinsic value: the combining path's minimum
// trees, and a stage ahead of the search scaler, take the bit's own converted
// prior out of its difference, both in position order. The controller's tap
// comes a cycle before the input, and we register it here with the context
// fields we use.
module lcw_llr
  import lcw_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_test_en,
    input  logic                  i_flush,
    input  lcw_desc_t [CTX_N-1:0] i_ctx,
    input  lcw_slot_t             i_tap,
    input  lcw_sb_t               i_sb,
    input  lcw_apr_t              i_apr,
    input  lcw_soft_t             i_soft,
    output lcw_slot_t             o_tap,
    output lcw_llrs_t             o_llrs
);

  localparam int unsigned VAL_N = PAM_MAX;
  localparam int unsigned MOD_CODE_N = 2 ** $bits(lcw_mod_e);
  localparam int unsigned LABEL_N = BIT_N / DIM_N;
  localparam int unsigned SLOT_W = $clog2(VAL_N);
  localparam int unsigned SHIFT_W = 8;
  localparam int unsigned SIDE_N = 2;
  localparam int unsigned EVEN = 0;
  localparam int unsigned ODD = 1;
  localparam int unsigned GAIN_PROD_W = NVI_M_W + SCALE_W;
  localparam int unsigned GAIN_ROUND = 16;
  // Cycles from the input: x2 and x1 results of the combining datapath. The search path's
  // group is ready with x2's, after the scaler.
  localparam int unsigned X2_DONE = 5;
  localparam int unsigned X1_DONE = 8;
  localparam int unsigned SCALE_LAT = 2;
  localparam int unsigned LINE_FIRST = X2_DONE + SCALE_LAT + 1;
  localparam int unsigned LINE_LATE = X1_DONE + SCALE_LAT + 1;
  localparam int unsigned GAIN_READY = 2;
  localparam int unsigned COMB_END = X1_DONE + SCALE_LAT;
  // Cycles at which the combining priors form the x2 and x1 penalty tables
  localparam int unsigned X2_TABLE = 1;
  localparam int unsigned X1_TABLE = 4;

  typedef logic signed [SHIFT_W-1:0] shift_t;
  typedef lcw_llr_t [POS_N-1:0][BIT_N-1:0] llr_grid_t;

  typedef struct packed {
    logic [POS_N-1:0][1:0] layer;
    lcw_mod_e [POS_N-1:0]  mods;
  } meta_t;

  typedef struct packed {
    lcw_z_t [1:0][DIM_N-1:0] z;
    lcw_r_t [1:0] r_diag;
    lcw_r_t [DIM_N-1:0] r_cross;
  } pair_sb_t;

  // Priors of position 0, the only position the combining datapath reads
  typedef struct packed {
    logic [BIT_N-1:0] nz;
    logic [BIT_N-1:0] neg;
    lcw_pen_t [BIT_N-1:0] pen;
  } pos_apr_t;

  // Label bits c0..c4 of every slot, per modulation
  function automatic logic [LABEL_N-1:0] label_word(int mod, int slot);
    logic [LABEL_N-1:0] word;
    int value;
    int level;
    int half;
    int pam;
    pam = 2 << mod;
    value = 2 * slot - (VAL_N - 1);
    word = '0;
    word[0] = value < 0;
    level = (value < 0) ? -value : value;
    half = pam / 2;
    for (int index = 1; index < int'(LABEL_N); index++) begin
      if ((1 << index) < pam) begin
        word[index] = level > half;
        level = (level > half) ? level - half : half - level;
        half = half / 2;
      end
    end
    return word;
  endfunction

  // Codes above 1024-QAM are refused at commit, and their rows read as zero
  logic [MOD_CODE_N-1:0][VAL_N-1:0][LABEL_N-1:0] label_table;

  for (genvar mod = 0; mod < MOD_CODE_N; mod++) begin : g_label_mod
    for (genvar slot = 0; slot < VAL_N; slot++) begin : g_label_slot
      if (mod <= int'(MOD_QAM1024)) begin : g_code
        assign label_table[mod][slot] = label_word(mod, slot);
      end else begin : g_refused
        assign label_table[mod][slot] = '0;
      end
    end
  end

  function automatic logic [BIT_N-1:0] bit_mask(lcw_mod_e mod);
    return BIT_N'((1 << mod_bits(mod)) - 1);
  endfunction

  function automatic pos_apr_t first_position(lcw_apr_t apr);
    pos_apr_t result;
    result.nz  = apr.nz[0];
    result.neg = apr.neg[0];
    result.pen = apr.pen[0];
    return result;
  endfunction

  // Tap and context fields, registered a cycle before the input
  typedef struct packed {
    logic apr;
    logic sfbc;
    logic rank1;
    lcw_mod_e [LAYER_N-1:0] mods;
    logic [SCALE_W-1:0] llr_scale;
    logic [CLIP_W-1:0] llr_clip;
  } job_t;

  /* verilator lint_off UNUSEDSIGNAL */
  lcw_desc_t early_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  job_t early_job;
  logic early_comb;
  lcw_slot_t in_tap_r;
  /* verilator lint_off UNUSEDSIGNAL */
  lcw_sb_t in_sb_r;
  /* verilator lint_on UNUSEDSIGNAL */
  job_t job_r;
  logic comb_in_r;

  assign early_desc = ctx_desc(i_ctx, i_tap.ctx);

  always_comb begin
    early_job.apr = early_desc.apr;
    early_job.sfbc = early_desc.mode == MODE_SFBC;
    early_job.rank1 = early_desc.mode == MODE_SU && early_desc.rank_m1 == '0;
    early_job.mods = early_desc.mods;
    early_job.llr_scale = early_desc.llr_scale;
    early_job.llr_clip = early_desc.llr_clip;
  end

  // Rank 1, an SFBC odd RE or an SFBC even RE that ends its job
  assign early_comb = i_tap.valid && !i_flush &&
      (early_job.sfbc ? i_tap.parity || i_tap.job_last : early_job.rank1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_tap_r  <= '0;
      comb_in_r <= 1'b0;
    end else begin
      in_tap_r  <= i_tap;
      comb_in_r <= early_comb;
    end
  end

  // The sideband arrives with the early tap and is taken into a register
  // first, so the counter-hypothesis unit's output register drives no logic.
  always_ff @(posedge i_clk) begin
    in_sb_r <= i_sb;
  end

  always_ff @(posedge i_clk) begin
    job_r <= early_job;
  end

  // Priors arrive with the sideband. Their register is loaded only for REs of prior jobs, and
  // its gate takes the controller's tap through the context table, because no earlier cycle
  // knows the RE. The prior registers keep their load enables behind the gates: they hold an RE
  // for several cycles, and the test enable opens every gate.
  logic apr_load;
  logic apr_clk;
  lcw_apr_t in_apr_r;

  assign apr_load = i_tap.valid && early_desc.apr;

  lcw_clock_gate u_apr_gate (
      .i_clk    (i_clk),
      .i_en     (apr_load),
      .i_test_en(i_test_en),
      .o_gclk   (apr_clk)
  );

  always_ff @(posedge apr_clk) begin
    if (apr_load) begin
      in_apr_r <= i_apr;
    end
  end

  // Input decode
  logic tap_valid;
  logic is_sfbc;
  logic is_rank1;
  logic even_in;
  logic odd_in;
  logic store_even;
  logic lone_in;
  logic rank1_in;
  logic search_in;
  logic direct_in;
  logic live_apr;

  assign tap_valid = in_tap_r.valid && !i_flush;
  assign is_sfbc = job_r.sfbc;
  assign is_rank1 = job_r.rank1;
  assign even_in = tap_valid && is_sfbc && !in_tap_r.parity;
  assign odd_in = tap_valid && is_sfbc && in_tap_r.parity;
  assign store_even = even_in && !in_tap_r.job_last;
  assign lone_in = even_in && in_tap_r.job_last;
  assign rank1_in = tap_valid && !is_sfbc && is_rank1;
  assign search_in = tap_valid && !is_sfbc && !is_rank1;

  // A fill RE has zero priors, and so has every RE of a job without them
  assign live_apr = job_r.apr && !in_tap_r.fill;

  // Pair store
  logic held_r;
  pair_sb_t store_sb_r;
  lcw_slot_t store_tap_r;
  logic [SCALE_W-1:0] store_gain_r;
  shift_t store_shift_r;
  pair_sb_t live_sb;
  logic store_gain_pend_r1;
  logic store_gain_pend_r2;
  lcw_psh_t store_pshift_r;
  logic store_apr_r;
  logic store_apr_en_r;
  logic store_apr_clk;
  pos_apr_t store_prior_r;

  assign direct_in = odd_in && held_r;

  // A fill RE has no factorization, so its values are zero
  always_comb begin
    live_sb.z = in_sb_r.z[1:0];
    live_sb.r_diag = in_sb_r.r_diag[1:0];
    live_sb.r_cross = in_sb_r.r_off[off_index(0, 1)];
    if (in_tap_r.fill) begin
      live_sb = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      held_r <= 1'b0;
    end else if (store_even) begin
      held_r <= 1'b1;
    end else if (odd_in) begin
      held_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (store_even) begin
      store_sb_r     <= live_sb;
      store_tap_r    <= in_tap_r;
      store_pshift_r <= in_sb_r.pshift;
    end
  end

  // The even RE's priors wait with it, on a clock that opens only for an even RE with priors
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      store_apr_r <= 1'b0;
      store_apr_en_r <= 1'b0;
    end else begin
      if (store_even) begin
        store_apr_r <= live_apr;
      end
      store_apr_en_r <= i_tap.valid && early_job.sfbc && early_job.apr && !i_tap.parity &&
          !i_tap.job_last && !i_tap.fill;
    end
  end

  lcw_clock_gate u_store_apr_gate (
      .i_clk    (i_clk),
      .i_en     (store_apr_en_r),
      .i_test_en(i_test_en),
      .o_gclk   (store_apr_clk)
  );

  always_ff @(posedge store_apr_clk) begin
    if (store_apr_en_r) begin
      store_prior_r <= first_position(in_apr_r);
    end
  end

  // Gain and shift of the RE at the input
  logic [GAIN_PROD_W-1:0] gain_prod_nxt;
  logic [GAIN_PROD_W-1:0] gain_prod_r1;
  shift_t shift_nxt;
  shift_t shift_r1;
  logic [GAIN_PROD_W-GAIN_ROUND:0] gain_rounded;
  logic [SCALE_W-1:0] gain_nxt;
  logic [SCALE_W-1:0] gain_r2;
  shift_t shift_r2;

  assign gain_prod_nxt = in_sb_r.nvi_m * job_r.llr_scale;
  // T = NVI_E + 26 - s - 2g, signed
  assign shift_nxt = shift_t'(in_sb_r.nvi_e) + shift_t'(LLR_T_BASE) - shift_t'(in_sb_r.pshift) -
      shift_t'({in_sb_r.gsh, 1'b0});

  always_ff @(posedge i_clk) begin
    gain_prod_r1 <= gain_prod_nxt;
    shift_r1 <= shift_nxt;
  end

  // Round half up: the bit below the cut is the carry in
  assign gain_rounded = {1'b0, gain_prod_r1[GAIN_PROD_W-1:GAIN_ROUND]} +
      (GAIN_PROD_W - GAIN_ROUND + 1)'(gain_prod_r1[GAIN_ROUND-1]);
  assign gain_nxt = gain_rounded[GAIN_PROD_W-GAIN_ROUND] ? '1 : gain_rounded[SCALE_W-1:0];

  always_ff @(posedge i_clk) begin
    gain_r2  <= gain_nxt;
    shift_r2 <= shift_r1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      store_gain_pend_r1 <= 1'b0;
      store_gain_pend_r2 <= 1'b0;
    end else begin
      store_gain_pend_r1 <= store_even;
      store_gain_pend_r2 <= store_gain_pend_r1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (store_gain_pend_r2) begin
      store_gain_r  <= gain_r2;
      store_shift_r <= shift_r2;
    end
  end

  // Combining datapath
  lcw_z_t [SIDE_N-1:0][1:0][DIM_N-1:0] comb_z;
  lcw_r_t [SIDE_N-1:0][1:0] comb_r_diag;
  lcw_r_t [SIDE_N-1:0][DIM_N-1:0] comb_r_cross;
  logic [DIM_N-1:0][LABEL_N-1:0][MET_W:0] x2_mag;
  logic [DIM_N-1:0][LABEL_N-1:0] x2_negative;
  logic [DIM_N-1:0][LABEL_N-1:0] x2_extrinsic;
  logic [DIM_N-1:0][SLOT_W-1:0] x2_argmin;
  logic [DIM_N-1:0][LABEL_N-1:0][MET_W:0] x1_mag;
  logic [DIM_N-1:0][LABEL_N-1:0] x1_negative;
  logic [DIM_N-1:0][LABEL_N-1:0] x1_extrinsic;
  logic [DIM_N-1:0][SLOT_W-1:0] x1_argmin;
  lcw_psh_t comb_pshift;

  always_comb begin
    pair_sb_t even_side;
    pair_sb_t odd_side;
    even_side = live_sb;
    odd_side  = '0;
    if (is_sfbc && in_tap_r.parity) begin
      even_side = held_r ? store_sb_r : '0;
      odd_side  = live_sb;
    end
    comb_z[EVEN] = even_side.z;
    comb_z[ODD] = odd_side.z;
    comb_r_diag[EVEN] = even_side.r_diag;
    comb_r_diag[ODD] = odd_side.r_diag;
    comb_r_cross[EVEN] = even_side.r_cross;
    comb_r_cross[ODD] = odd_side.r_cross;
  end

  // Both REs of a pair share one group, and an odd fill RE carries no shift of its own
  assign comb_pshift = is_sfbc && in_tap_r.parity && held_r ? store_pshift_r : in_sb_r.pshift;

  // The combining datapath and both scalers run on gated clocks, one per register stage, each
  // opened only while the stage before holds an RE. Their registers are pure data.
  localparam int unsigned COMB_STAGE_N = X1_DONE;

  lcw_penv_t [DIM_N-1:0][VAL_N-1:0] x2_pen;
  lcw_penv_t [DIM_N-1:0][VAL_N-1:0] x1_pen;
  logic [DIM_N-1:0][LABEL_N-1:0] x2_nz;
  logic [DIM_N-1:0][LABEL_N-1:0] x2_neg;
  lcw_pen_t [DIM_N-1:0][LABEL_N-1:0] x2_prior_pen;
  logic [DIM_N-1:0][LABEL_N-1:0] x1_nz;
  logic [DIM_N-1:0][LABEL_N-1:0] x1_neg;
  lcw_pen_t [DIM_N-1:0][LABEL_N-1:0] x1_prior_pen;

  logic [COMB_STAGE_N:1] comb_clk;
  logic [COMB_STAGE_N:1] comb_en;
  logic [SCALE_LAT:1] comb_scale_clk;
  logic [SCALE_LAT:1] search_scale_clk;

  lcw_llr_comb u_comb (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stage_clk   (comb_clk),
      .i_tree_load   ({comb_en[X1_DONE], comb_en[X2_DONE]}),
      .i_mod         (job_r.mods[0]),
      .i_cancel      (is_sfbc),
      .i_pshift      (comb_pshift),
      .i_z           (comb_z),
      .i_r_diag      (comb_r_diag),
      .i_r_cross     (comb_r_cross),
      .i_x2_pen      (x2_pen),
      .i_x2_nz       (x2_nz),
      .i_x2_neg      (x2_neg),
      .i_x2_prior_pen(x2_prior_pen),
      .i_x1_pen      (x1_pen),
      .i_x1_nz       (x1_nz),
      .i_x1_neg      (x1_neg),
      .i_x1_prior_pen(x1_prior_pen),
      .o_x2_mag      (x2_mag),
      .o_x2_negative (x2_negative),
      .o_x2_extrinsic(x2_extrinsic),
      .o_x2_argmin   (x2_argmin),
      .o_x1_mag      (x1_mag),
      .o_x1_negative (x1_negative),
      .o_x1_extrinsic(x1_extrinsic),
      .o_x1_argmin   (x1_argmin)
  );

  // Combining control line: x2 of a pair, x1 leaving directly (even RE of a pair) or late
  logic [COMB_END:1] pair_line_r;
  logic [COMB_END:1] direct_line_r;
  logic [COMB_END:1] late_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pair_line_r   <= '0;
      direct_line_r <= '0;
      late_line_r   <= '0;
    end else begin
      pair_line_r   <= {pair_line_r[COMB_END-1:1], odd_in};
      direct_line_r <= {direct_line_r[COMB_END-1:1], direct_in};
      late_line_r   <= {late_line_r[COMB_END-1:1], lone_in || rank1_in};
    end
  end

  // Run lines of the gated stages: an RE in each combining stage, and each scaler call in its
  // two register stages. All of them are formed one cycle ahead, so every enable is a register.
  logic comb_in;
  logic [COMB_STAGE_N-1:1] comb_run_r;
  logic [SCALE_LAT:1] comb_scale_run_r;

  assign comb_in = lone_in || odd_in || rank1_in;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      comb_run_r       <= '0;
      comb_scale_run_r <= '0;
    end else begin
      comb_run_r <= {comb_run_r[COMB_STAGE_N-2:1], comb_in};
      comb_scale_run_r <= {
        comb_scale_run_r[SCALE_LAT-1:1],
        pair_line_r[X2_DONE-1] || direct_line_r[X1_DONE-1] || late_line_r[X1_DONE-1]
      };
    end
  end

  // The first stage's enable does not see a flush that starts in the input cycle. The stage then
  // loads data that no valid line follows, which changes no output.
  assign comb_en = {comb_run_r, comb_in_r};

  for (genvar stage = 1; stage <= COMB_STAGE_N; stage++) begin : g_comb
    lcw_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (comb_en[stage]),
        .i_test_en(i_test_en),
        .o_gclk   (comb_clk[stage])
    );
  end

  for (genvar stage = 1; stage <= SCALE_LAT; stage++) begin : g_comb_scale
    lcw_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (comb_scale_run_r[stage]),
        .i_test_en(i_test_en),
        .o_gclk   (comb_scale_clk[stage])
    );
  end

  // Combining data line: modulations, clip, both REs' gains, the even RE's record
  lcw_mod_e [COMB_END:1][POS_N-1:0] comb_mods_r;
  logic [COMB_END:1][CLIP_W-1:0] comb_clip_r;
  logic [X1_DONE:GAIN_READY+1][SCALE_W-1:0] x1_gain_r;
  shift_t [X1_DONE:GAIN_READY+1] x1_shift_r;
  logic [X2_DONE:GAIN_READY+1][SCALE_W-1:0] x2_gain_r;
  shift_t [X2_DONE:GAIN_READY+1] x2_shift_r;
  lcw_slot_t [COMB_END:GAIN_READY+1] even_tap_r;

  always_ff @(posedge i_clk) begin
    comb_mods_r <= {comb_mods_r[COMB_END-1:1], job_r.mods};
    comb_clip_r <= {comb_clip_r[COMB_END-1:1], job_r.llr_clip};
    x1_gain_r <= {
      x1_gain_r[X1_DONE-1:GAIN_READY+1], direct_line_r[GAIN_READY] ? store_gain_r : gain_r2
    };
    x1_shift_r <= {
      x1_shift_r[X1_DONE-1:GAIN_READY+1], direct_line_r[GAIN_READY] ? store_shift_r : shift_r2
    };
    x2_gain_r <= {x2_gain_r[X2_DONE-1:GAIN_READY+1], gain_r2};
    x2_shift_r <= {x2_shift_r[X2_DONE-1:GAIN_READY+1], shift_r2};
    even_tap_r <= {even_tap_r[COMB_END-1:GAIN_READY+1], store_tap_r};
  end

  // Combining priors: the even side's penalties and own priors score x1, the odd side's x2
  logic comb_even_apr;
  logic comb_odd_apr;
  pos_apr_t comb_even_prior;
  pos_apr_t comb_odd_prior;

  always_comb begin
    if (is_sfbc && in_tap_r.parity) begin
      comb_even_apr   = held_r && store_apr_r;
      comb_odd_apr    = live_apr;
      comb_even_prior = store_prior_r;
      comb_odd_prior  = first_position(in_apr_r);
    end else begin
      comb_even_apr   = live_apr;
      comb_odd_apr    = 1'b0;
      comb_even_prior = first_position(in_apr_r);
      comb_odd_prior  = '0;
    end
  end

  lcw_llr_prior u_prior (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_test_en     (i_test_en),
      .i_flush       (i_flush),
      .i_early       (early_comb && early_job.apr),
      .i_start       (comb_in),
      .i_job_apr     (job_r.apr),
      .i_even_apr    (comb_even_apr),
      .i_odd_apr     (comb_odd_apr),
      .i_even_nz     (comb_even_prior.nz),
      .i_even_neg    (comb_even_prior.neg),
      .i_even_pen    (comb_even_prior.pen),
      .i_odd_nz      (comb_odd_prior.nz),
      .i_odd_neg     (comb_odd_prior.neg),
      .i_odd_pen     (comb_odd_prior.pen),
      .i_x2_mod      (comb_mods_r[X2_TABLE][0]),
      .i_x1_mod      (comb_mods_r[X1_TABLE][0]),
      .o_x2_pen      (x2_pen),
      .o_x2_nz       (x2_nz),
      .o_x2_neg      (x2_neg),
      .o_x2_prior_pen(x2_prior_pen),
      .o_x1_pen      (x1_pen),
      .o_x1_nz       (x1_nz),
      .o_x1_neg      (x1_neg),
      .o_x1_prior_pen(x1_prior_pen)
  );

  // Combining scaler: x2 of a pair in cycle 5, x1 in cycle 8. A bit without a prior takes its
  // decision's sign.
  logic x2_now;
  logic x1_now;
  logic [BIT_N-1:0][MET_W:0] comb_mag;
  logic [BIT_N-1:0] comb_dec;
  logic [BIT_N-1:0] comb_negative;
  logic [BIT_N-1:0] comb_extrinsic;
  logic [SCALE_W-1:0] comb_gain;
  shift_t comb_shift;
  logic [CLIP_W-1:0] comb_clip;
  lcw_llr_t [BIT_N-1:0] comb_llr;
  lcw_mod_e comb_mod;

  assign x2_now = pair_line_r[X2_DONE];
  assign x1_now = direct_line_r[X1_DONE] || late_line_r[X1_DONE];

  always_comb begin
    for (int index = 0; index < int'(LABEL_N); index++) begin
      for (int dim = 0; dim < int'(DIM_N); dim++) begin
        if (x2_now) begin
          comb_mag[DIM_N*index+dim] = x2_mag[dim][index];
          comb_dec[DIM_N*index+dim] = label_table[comb_mods_r[X2_DONE][0]][x2_argmin[dim]][index];
          comb_negative[DIM_N*index+dim] = x2_negative[dim][index];
          comb_extrinsic[DIM_N*index+dim] = x2_extrinsic[dim][index];
        end else begin
          comb_mag[DIM_N*index+dim] = x1_mag[dim][index];
          comb_dec[DIM_N*index+dim] = label_table[comb_mods_r[X1_DONE][0]][x1_argmin[dim]][index];
          comb_negative[DIM_N*index+dim] = x1_negative[dim][index];
          comb_extrinsic[DIM_N*index+dim] = x1_extrinsic[dim][index];
        end
      end
    end
    for (int bit_index = 0; bit_index < int'(BIT_N); bit_index++) begin
      if (!comb_extrinsic[bit_index]) begin
        comb_negative[bit_index] = comb_dec[bit_index];
      end
    end
    comb_gain  = x2_now ? x2_gain_r[X2_DONE] : x1_gain_r[X1_DONE];
    comb_shift = x2_now ? x2_shift_r[X2_DONE] : x1_shift_r[X1_DONE];
    comb_clip  = x2_now ? comb_clip_r[X2_DONE] : comb_clip_r[X1_DONE];
  end

  lcw_llr_scale #(
      .LANES(BIT_N)
  ) u_comb_scale (
      .i_stage_clk(comb_scale_clk),
      .i_mag(comb_mag),
      .i_negative(comb_negative),
      .i_extrinsic(comb_extrinsic),
      .i_gain(comb_gain),
      .i_shift(comb_shift),
      .i_clip(comb_clip),
      .o_llr(comb_llr)
  );

  // Bits past the modulation's Qm are sent as zero
  llr_grid_t comb_grid;
  logic [BIT_N-1:0] comb_keep;

  assign comb_mod  = pair_line_r[X2_DONE+SCALE_LAT] ? comb_mods_r[X2_DONE+SCALE_LAT][0] :
      comb_mods_r[X1_DONE+SCALE_LAT][0];
  assign comb_keep = bit_mask(comb_mod);

  always_comb begin
    comb_grid = '0;
    for (int bit_index = 0; bit_index < int'(BIT_N); bit_index++) begin
      comb_grid[0][bit_index] = comb_keep[bit_index] ? comb_llr[bit_index] : '0;
    end
  end

  // Search path
  llr_grid_t collect_r;
  logic search_done;
  logic search_prior_early;

  assign search_prior_early = i_tap.valid && !i_flush && !early_job.sfbc && !early_job.rank1 &&
      early_job.apr && !i_tap.fill;

  logic [SCALE_LAT:1] search_scale_run;

  lcw_llr_search u_search (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_en    (i_test_en),
      .i_flush      (i_flush),
      .i_prior_early(search_prior_early),
      .i_start      (search_in),
      .i_apr        (live_apr),
      .i_soft       (i_soft),
      .i_prior      (in_apr_r),
      .i_clip       (job_r.llr_clip),
      .i_gain       (gain_r2),
      .i_shift      (shift_r2),
      .i_scale_clk  (search_scale_clk),
      .o_scale_run  (search_scale_run),
      .o_done       (search_done),
      .o_llr        (collect_r)
  );

  // The search scaler's gates stay here beside the combining scaler's
  for (genvar stage = 1; stage <= SCALE_LAT; stage++) begin : g_search_scale
    lcw_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (search_scale_run[stage]),
        .i_test_en(i_test_en),
        .o_gclk   (search_scale_clk[stage])
    );
  end

  // Output line: search and x2 groups enter in cycle 8, late x1 groups in cycle 11
  llr_grid_t [LAT_LLR-1:LINE_FIRST] out_line_r;
  logic x2_done;
  logic late_done;

  assign x2_done   = pair_line_r[X2_DONE+SCALE_LAT];
  assign late_done = late_line_r[X1_DONE+SCALE_LAT];

  always_ff @(posedge i_clk) begin
    for (int stage = LINE_FIRST + 1; stage < int'(LAT_LLR); stage++) begin
      out_line_r[stage] <= out_line_r[stage-1];
    end
    out_line_r[LINE_FIRST] <= x2_done ? comb_grid : collect_r;
    if (late_done) begin
      out_line_r[LINE_LATE] <= comb_grid;
    end
  end

  // Record line: every RE that sends its own group 14 cycles after its input
  lcw_slot_t [LAT_LLR-1:1] tap_line_r;
  meta_t [LAT_LLR-1:1] meta_line_r;
  lcw_slot_t tap_in;
  meta_t meta_in;

  always_comb begin
    tap_in = tap_valid && !store_even ? in_tap_r : '0;
    if (lone_in) begin
      tap_in.err = 1'b1;
    end
    meta_in.mods = job_r.mods;
    for (int pos = 0; pos < int'(POS_N); pos++) begin
      meta_in.layer[pos] = 2'(pos);
    end
    if (search_in) begin
      meta_in.layer = in_sb_r.layer;
      meta_in.mods  = in_sb_r.mods;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      tap_line_r <= '0;
    end else begin
      tap_line_r <= {tap_line_r[LAT_LLR-2:1], tap_in};
    end
  end

  always_ff @(posedge i_clk) begin
    meta_line_r <= {meta_line_r[LAT_LLR-2:1], meta_in};
  end

  // Output register: the even RE of a pair leaves straight from the scaler
  logic direct_done;
  lcw_slot_t tap_r;
  llr_grid_t llr_r;
  meta_t meta_r;

  assign direct_done = direct_line_r[X1_DONE+SCALE_LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      tap_r <= '0;
    end else if (direct_done) begin
      tap_r <= even_tap_r[COMB_END];
    end else begin
      tap_r <= tap_line_r[LAT_LLR-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (direct_done) begin
      llr_r <= comb_grid;
      meta_r.mods <= comb_mods_r[COMB_END];
      for (int pos = 0; pos < int'(POS_N); pos++) begin
        meta_r.layer[pos] <= 2'(pos);
      end
    end else begin
      llr_r  <= out_line_r[LAT_LLR-1];
      meta_r <= meta_line_r[LAT_LLR-1];
    end
  end

  assign o_tap = tap_r;
  assign o_llrs.llr = llr_r;
  assign o_llrs.layer = meta_r.layer;
  assign o_llrs.mods = meta_r.mods;

`ifndef SYNTHESIS
  // T = NVI_E + 26 - s - 2g holds in the shift type for every NVI_E, PED shift and group shift
  initial begin
    a_shift_range :
    assert (LLR_T_BASE + 2 ** NVI_E_W - 1 < 2 ** (SHIFT_W - 1) &&
        int'(LLR_T_BASE) - (2 ** PSH_W - 1) - 2 * (2 ** GSH_W - 1) >= -(2 ** (SHIFT_W - 1)));
  end

  // A valid slot names one of the contexts
  a_tap_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tap.valid |-> 32'(i_tap.ctx) < CTX_N);

  // An odd RE always finds its even RE in the store
  a_odd_has_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) odd_in |-> held_r);

  // A held even RE is followed by its odd RE, never by an RE of another kind
  a_held_then_odd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r && tap_valid |-> odd_in);

  // The two users of the combining scaler never meet, and neither do the output line's writers
  a_scaler_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(x2_now && x1_now));

  a_line_first_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(x2_done && search_done));

  a_late_has_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    late_done |-> tap_line_r[LINE_LATE-1].valid);

  a_direct_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    direct_done |-> !tap_line_r[LAT_LLR-1].valid);

  // The first combining stage's enable, formed a cycle ahead, matches the input
  a_comb_enable_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) comb_en[1] == comb_in);

  // Results are read only from stages whose gates were open for them
  a_comb_x2_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) x2_now |-> $past(
      comb_en[X2_DONE]
  ));

  a_comb_x1_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) x1_now |-> $past(
      comb_en[X1_DONE]
  ));

  a_comb_scale_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    x2_done || late_done || direct_done |-> $past(
      comb_scale_run_r[SCALE_LAT]
  ));

  // Every sent LLR is within the clip. One without a prior is also non-zero with the decision's
  // sign, while an extrinsic value may have either sign or be zero.
  logic [CLIP_W-1:0] check_comb_clip;
  logic [SCALE_LAT:1][BIT_N-1:0] check_comb_ext_r;

  assign check_comb_clip = x2_done ? comb_clip_r[X2_DONE+SCALE_LAT] :
      comb_clip_r[X1_DONE+SCALE_LAT];

  always_ff @(posedge i_clk) begin
    check_comb_ext_r <= {check_comb_ext_r[SCALE_LAT-1:1], comb_extrinsic};
  end

  for (genvar bit_index = 0; bit_index < BIT_N; bit_index++) begin : g_comb_check
    a_comb_llr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (x2_done || late_done || direct_done) && comb_keep[bit_index]
      |-> (check_comb_ext_r[SCALE_LAT][bit_index] || check_comb_clip == '0 ||
      comb_llr[bit_index] != '0) &&
      (comb_llr[bit_index] < 0 ? -comb_llr[bit_index] : comb_llr[bit_index]) <=
      lcw_llr_t'(check_comb_clip));
  end

`endif

endmodule
