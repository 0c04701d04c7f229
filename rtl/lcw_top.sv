// Top search stage: full expansion of the top position
//
// Both dimensions of the top position rank their PAM values by distance from
// the rotated value, and the slot map of the top modulation's L vector pairs
// parent ranks (real part) with child ranks (imaginary part). Slot i leaves on
// lane i mod 8 in phase i / 8 with its symbol at the top position and the
// PEDs and prior penalties of both dimensions as its metric, while the ranking
// stays distance-only. Rank-1 and SFBC jobs do not search, so their lanes stay
// invalid while the sideband and the priors pass on. The ranking and the slot
// map run on gated clocks only for REs that search, and each lane stage only
// for a lane that carries a candidate.
module lcw_top
  import lcw_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_test_en,
    input  lcw_desc_t [ CTX_N-1:0] i_ctx,
    // The stage reads only the valid bit and context of the slot record
    /* verilator lint_off UNUSEDSIGNAL */
    input  lcw_slot_t              i_tap,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lcw_sb_t                i_sb,
    input  lcw_apr_t               i_apr,
    output lcw_sb_t                o_sb,
    output lcw_apr_t               o_apr,
    output lcw_lane_t [LANE_N-1:0] o_lane
);

  localparam int unsigned GRID_N = 2 ** (SYM_W - 1);
  localparam int unsigned RANK_W = $clog2(GRID_N);
  localparam int unsigned RANK_LAT = 5;
  localparam int unsigned LANE_LAT = 4;
  localparam int unsigned SEL_WAIT = LAT_TOP - 1 - RANK_LAT - LANE_LAT;
  localparam int unsigned LOAD_AT = 1 + SEL_WAIT + RANK_LAT - 1;
  localparam int unsigned PHASE_AT = LOAD_AT + 1;
  localparam int unsigned SEL_DEPTH = (SEL_WAIT + PHASE_N - 1) / PHASE_N;
  localparam int unsigned SEL_PTR_W = $clog2(SEL_DEPTH);
  localparam int unsigned SB_READ_AT = LAT_TOP - 2;
  localparam int unsigned SB_DEPTH = (SB_READ_AT + PHASE_N - 1) / PHASE_N;
  localparam int unsigned PRI_DEPTH = PHASE_AT / PHASE_N + 1;
  localparam int unsigned PRI_PTR_W = $clog2(PRI_DEPTH);
  localparam int unsigned MET_SUM_W = MET_W + 2;

  typedef logic [$clog2(POS_N)-1:0] pos_t;
  typedef logic [SQ_W-1:0] sq_t;
  typedef logic signed [2*DIST_SAT_W-1:0] sq_signed_t;
  typedef logic [MET_SUM_W-1:0] met_sum_t;

  typedef struct packed {
    pos_t top;
    lcw_z_t [DIM_N-1:0] obs;
    lcw_r_t r_diag;
    lcw_mod_e mod;
    lcw_psh_t pshift;
    lcw_lval_t [GRID_N-1:0] lvec;
  } slot_sel_t;

  // Priors of the top position, per dimension and label bit
  typedef struct packed {
    logic [DIM_N-1:0][DIM_BIT_N-1:0] neg;
    lcw_pen_t [DIM_N-1:0][DIM_BIT_N-1:0] pen;
  } top_pri_t;

  // L vector of a modulation, padded with zeros to the full grid
  function automatic lcw_lval_t [GRID_N-1:0] grid_lvec(lcw_lvec_t lvec, lcw_mod_e mod);
    lcw_lval_t [GRID_N-1:0] out;
    out = '0;
    case (mod)
      MOD_QPSK: out[1:0] = lvec.qpsk;
      MOD_QAM16: out[3:0] = lvec.qam16;
      MOD_QAM64: out[7:0] = lvec.qam64;
      MOD_QAM256: out[15:0] = lvec.qam256;
      default: out = lvec.qam1024;
    endcase
    return out;
  endfunction

  // A modulation of P levels uses the middle P values of the grid
  function automatic logic [GRID_N-1:0] grid_levels(lcw_mod_e mod);
    logic [GRID_N-1:0] ok;
    int unsigned first;
    first = (GRID_N - pam_size(mod)) / 2;
    for (int unsigned b = 0; b < GRID_N; b++) begin
      ok[b] = (b >= first) && (b < first + pam_size(mod));
    end
    return ok;
  endfunction

  // Slot values of the top position, from the context's mode, rank and L vectors
  /* verilator lint_off UNUSEDSIGNAL */
  lcw_desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  lcw_mod_e top_mod;
  logic search_nxt;
  logic apr_nxt;
  slot_sel_t sel_nxt;
  top_pri_t pri_nxt;

  always_comb begin
    desc = ctx_desc(i_ctx, i_tap.ctx);
    search_nxt = i_tap.valid && lcw_gate_pkg::searches(desc);
    apr_nxt = i_tap.valid && desc.apr;
    sel_nxt.top = desc.rank_m1;
    top_mod = i_sb.mods[desc.rank_m1];
    sel_nxt.obs = i_sb.z[desc.rank_m1];
    sel_nxt.r_diag = i_sb.r_diag[desc.rank_m1];
    sel_nxt.mod = top_mod;
    sel_nxt.pshift = i_sb.pshift;
    sel_nxt.lvec = grid_lvec(desc.lvec, top_mod);
    for (int unsigned d = 0; d < DIM_N; d++) begin
      for (int unsigned i = 0; i < DIM_BIT_N; i++) begin
        pri_nxt.neg[d][i] = i_apr.neg[desc.rank_m1][DIM_N*i+d];
        pri_nxt.pen[d][i] = i_apr.pen[desc.rank_m1][DIM_N*i+d];
      end
    end
  end

  // Valid line from the tap
  logic [LAT_TOP-1:1] valid_d;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_d <= '0;
    end else begin
      valid_d <= {valid_d[LAT_TOP-2:1], i_tap.valid};
    end
  end

  // Slot values wait in a small store until the ranking starts
  localparam int unsigned SEL_W = $bits(slot_sel_t);

  logic [SEL_WAIT:0] search_d;
  logic [SEL_PTR_W-1:0] sel_wr_ptr_r;
  logic [SEL_PTR_W-1:0] sel_rd_ptr_r;
  logic [SEL_W-1:0] sel_rd_data;
  slot_sel_t sel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_d     <= '0;
      sel_wr_ptr_r <= '0;
      sel_rd_ptr_r <= '0;
    end else begin
      search_d <= {search_d[SEL_WAIT-1:0], search_nxt};
      if (i_tap.valid) begin
        sel_wr_ptr_r <= (sel_wr_ptr_r == SEL_PTR_W'(SEL_DEPTH - 1)) ? '0 : sel_wr_ptr_r + 1'b1;
      end
      if (valid_d[SEL_WAIT]) begin
        sel_rd_ptr_r <= (sel_rd_ptr_r == SEL_PTR_W'(SEL_DEPTH - 1)) ? '0 : sel_rd_ptr_r + 1'b1;
      end
    end
  end

  lcw_ram_1r1w #(
      .DEPTH(SEL_DEPTH),
      .WIDTH(SEL_W)
  ) u_sel_store (
      .i_clk    (i_clk),
      .i_wr_en  (i_tap.valid),
      .i_wr_addr(sel_wr_ptr_r),
      .i_wr_data(sel_nxt),
      .i_rd_en  (valid_d[SEL_WAIT]),
      .i_rd_addr(sel_rd_ptr_r),
      .o_rd_data(sel_rd_data)
  );

  assign sel = slot_sel_t'(sel_rd_data);

  // Ranks of both dimensions and the slot map
  logic [DIM_N-1:0][GRID_N-1:0][RANK_W-1:0] rank;
  lcw_dist_t [DIM_N-1:0][GRID_N-1:0] rank_dist;
  logic [SLOT_N-1:0][RANK_W-1:0] slot_parent;
  lcw_lval_t [SLOT_N-1:0] slot_child;
  logic [SLOT_N-1:0] slot_valid;
  logic [LANE_N-1:0] phase0_load;
  logic [RANK_LAT:1] search_clk;

  lcw_top_rank u_rank (
      .i_stage_clk(search_clk),
      .i_load     (valid_d[LOAD_AT]),
      .i_obs      (sel.obs),
      .i_r_diag   (sel.r_diag),
      .i_mod      (sel.mod),
      .o_rank     (rank),
      .o_dist     (rank_dist)
  );

  lcw_top_slot_map u_slot_map (
      .i_stage_clk  (search_clk),
      .i_load       (valid_d[LOAD_AT]),
      .i_lvec       (sel.lvec),
      .o_parent     (slot_parent),
      .o_child      (slot_child),
      .o_valid      (slot_valid),
      .o_phase0_load(phase0_load)
  );

  // Per-slot values that the ranking does not carry
  localparam int unsigned HOLD_DELAY = RANK_LAT - 1;

  logic [HOLD_DELAY:1] hold_search_d;
  pos_t [HOLD_DELAY:1] hold_top_d;
  lcw_mod_e [HOLD_DELAY:1] hold_mod_d;
  lcw_psh_t [HOLD_DELAY:1] hold_pshift_d;
  logic search_r;
  pos_t top_r;
  lcw_mod_e mod_r;
  lcw_psh_t pshift_r;
  logic [GRID_N-1:0] level_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_search_d <= '0;
      search_r <= 1'b0;
    end else begin
      hold_search_d <= {hold_search_d[HOLD_DELAY-1:1], search_d[SEL_WAIT]};
      if (valid_d[LOAD_AT]) begin
        search_r <= hold_search_d[HOLD_DELAY];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    hold_top_d <= {hold_top_d[HOLD_DELAY-1:1], sel.top};
    hold_mod_d <= {hold_mod_d[HOLD_DELAY-1:1], sel.mod};
    hold_pshift_d <= {hold_pshift_d[HOLD_DELAY-1:1], sel.pshift};
    if (valid_d[LOAD_AT]) begin
      top_r      <= hold_top_d[HOLD_DELAY];
      mod_r      <= hold_mod_d[HOLD_DELAY];
      pshift_r   <= hold_pshift_d[HOLD_DELAY];
      level_ok_r <= grid_levels(hold_mod_d[HOLD_DELAY]);
    end
  end

  // Priors of the top position wait in gated entries from the tap until the
  // first phase. An entry opens only for an RE of a prior job that searches,
  // and its ungated flag stands for the priors of every other RE as zero.
  logic [PRI_PTR_W-1:0] pri_wr_ptr_r;
  logic [PRI_PTR_W-1:0] pri_rd_ptr_r;
  logic [PRI_DEPTH-1:0] pri_entry_on_r;
  top_pri_t [PRI_DEPTH-1:0] pri_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pri_wr_ptr_r   <= '0;
      pri_rd_ptr_r   <= '0;
      pri_entry_on_r <= '0;
    end else begin
      if (i_tap.valid) begin
        pri_wr_ptr_r <= (pri_wr_ptr_r == PRI_PTR_W'(PRI_DEPTH - 1)) ? '0 : pri_wr_ptr_r + 1'b1;
        pri_entry_on_r[pri_wr_ptr_r] <= search_nxt && apr_nxt;
      end
      if (valid_d[PHASE_AT]) begin
        pri_rd_ptr_r <= (pri_rd_ptr_r == PRI_PTR_W'(PRI_DEPTH - 1)) ? '0 : pri_rd_ptr_r + 1'b1;
      end
    end
  end

  for (genvar e = 0; e < PRI_DEPTH; e++) begin : g_pri_entry
    logic entry_clk;
    logic write;
    top_pri_t pri_r;

    assign write = i_tap.valid && (pri_wr_ptr_r == PRI_PTR_W'(e));

    lcw_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (write && search_nxt && apr_nxt),
        .i_test_en(i_test_en),
        .o_gclk   (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      if (write) begin
        pri_r <= pri_nxt;
      end
    end

    assign pri_entry[e] = pri_r;
  end

  // Priors held for the square stage of the three phases
  logic pen_on_r;
  logic pri_hold_clk;
  top_pri_t pri_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pen_on_r <= 1'b0;
    end else if (valid_d[PHASE_AT]) begin
      pen_on_r <= pri_entry_on_r[pri_rd_ptr_r];
    end
  end

  lcw_clock_gate u_pri_hold_gate (
      .i_clk    (i_clk),
      .i_en     (valid_d[PHASE_AT] && pri_entry_on_r[pri_rd_ptr_r]),
      .i_test_en(i_test_en),
      .o_gclk   (pri_hold_clk)
  );

  always_ff @(posedge pri_hold_clk) begin
    if (valid_d[PHASE_AT]) begin
      pri_hold_r <= pri_entry[pri_rd_ptr_r];
    end
  end

  // Search stages of the ranking and the slot map, one gate each, open when
  // the RE in the stage searches
  logic [RANK_LAT:1] search_en;

  assign search_en = {hold_search_d, search_d[SEL_WAIT]};

  for (genvar s = 1; s <= RANK_LAT; s++) begin : g_search
    lcw_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (search_en[s]),
        .i_test_en(i_test_en),
        .o_gclk   (search_clk[s])
    );
  end

  // Lane choice: each lane takes slot 8p + lane in phase p
  logic [PHASE_N-1:0] phase;
  logic [LANE_N-1:0] choose_valid;
  lcw_sym_t [LANE_N-1:0][DIM_N-1:0] choose_sym;
  lcw_dist_t [LANE_N-1:0][DIM_N-1:0] choose_dist;

  assign phase = valid_d[PHASE_AT+PHASE_N-1:PHASE_AT];

  always_comb begin
    for (int unsigned l = 0; l < LANE_N; l++) begin
      logic [DIM_N-1:0][RANK_W-1:0] want;
      want = '0;
      for (int unsigned p = 0; p < PHASE_N; p++) begin
        if (phase[p]) begin
          want[0] = slot_parent[LANE_N*p+l];
          want[1] = slot_child[LANE_N*p+l][RANK_W-1:0];
        end
      end
      for (int unsigned d = 0; d < DIM_N; d++) begin
        choose_sym[l][d]  = '0;
        choose_dist[l][d] = '0;
        for (int unsigned b = 0; b < GRID_N; b++) begin
          if (level_ok_r[b] && (rank[d][b] == want[d])) begin
            choose_sym[l][d]  = choose_sym[l][d] | lcw_sym_t'(2 * b - (GRID_N - 1));
            choose_dist[l][d] = choose_dist[l][d] | rank_dist[d][b];
          end
        end
      end
    end
  end

  // Lane run bits, formed one cycle ahead of the phase from the slot map
  logic [LANE_N-1:0] lane_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_run_r <= '0;
    end else if (valid_d[LOAD_AT]) begin
      lane_run_r <= hold_search_d[HOLD_DELAY] ? phase0_load : '0;
    end else if (phase[0]) begin
      lane_run_r <= search_r ? slot_valid[2*LANE_N-1:LANE_N] : '0;
    end else if (phase[1]) begin
      lane_run_r <= search_r ? slot_valid[3*LANE_N-1:2*LANE_N] : '0;
    end else begin
      lane_run_r <= '0;
    end
  end

  assign choose_valid = lane_run_r;

  // Lane stages: choice, squares, metric and the output register. Valid lines
  // run free, and each gated stage's data loads on a gate opened by the valid
  // before it.
  logic [LANE_N-1:0] choose_valid_r;
  pos_t choose_top_r;
  lcw_mod_e choose_mod_r;
  lcw_psh_t choose_pshift_r;
  logic [LANE_N-1:0] square_valid_r;
  pos_t square_top_r;
  lcw_psh_t square_pshift_r;
  logic [LANE_N-1:0] lane_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      choose_valid_r <= '0;
      square_valid_r <= '0;
      lane_valid_r   <= '0;
    end else begin
      choose_valid_r <= choose_valid;
      square_valid_r <= choose_valid_r;
      lane_valid_r   <= square_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    choose_top_r    <= top_r;
    choose_mod_r    <= mod_r;
    choose_pshift_r <= pshift_r;
    square_top_r    <= choose_top_r;
    square_pshift_r <= choose_pshift_r;
  end

  for (genvar l = 0; l < LANE_N; l++) begin : g_lane
    logic choose_clk;
    logic square_clk;
    logic out_clk;
    logic pen_clk;
    logic pen_lane_r;
    lcw_sym_t [DIM_N-1:0] choose_sym_r;
    lcw_dist_t [DIM_N-1:0] choose_dist_r;
    lcw_sym_t [DIM_N-1:0] square_sym_r;
    sq_t [DIM_N-1:0] square_r;
    lcw_penv_t [DIM_N-1:0] pen_r;
    lcw_penv_t [DIM_N-1:0] pen_used;
    lcw_met_t [DIM_N-1:0] ped;
    met_sum_t metric_sum;
    lcw_sym_t [POS_N-1:0][DIM_N-1:0] sym_nxt;
    lcw_sym_t [POS_N-1:0][DIM_N-1:0] sym_r;
    lcw_met_t metric_r;
    lcw_lane_t lane_nxt;
    lcw_lane_t lane_r;

    lcw_clock_gate u_choose_gate (
        .i_clk    (i_clk),
        .i_en     (choose_valid[l]),
        .i_test_en(i_test_en),
        .o_gclk   (choose_clk)
    );

    lcw_clock_gate u_square_gate (
        .i_clk    (i_clk),
        .i_en     (choose_valid_r[l]),
        .i_test_en(i_test_en),
        .o_gclk   (square_clk)
    );

    lcw_clock_gate u_out_gate (
        .i_clk    (i_clk),
        .i_en     (square_valid_r[l]),
        .i_test_en(i_test_en),
        .o_gclk   (out_clk)
    );

    always_ff @(posedge choose_clk) begin
      choose_sym_r  <= choose_sym[l];
      choose_dist_r <= choose_dist[l];
    end

    always_ff @(posedge square_clk) begin
      square_sym_r <= choose_sym_r;
      for (int unsigned d = 0; d < DIM_N; d++) begin
        square_r[d] <= sq_t'(sq_signed_t'(choose_dist_r[d]) * sq_signed_t'(choose_dist_r[d]));
      end
    end

    // Penalties of the chosen values, beside the squares
    lcw_clock_gate u_pen_gate (
        .i_clk    (i_clk),
        .i_en     (choose_valid_r[l] && pen_on_r),
        .i_test_en(i_test_en),
        .o_gclk   (pen_clk)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pen_lane_r <= 1'b0;
      end else begin
        pen_lane_r <= choose_valid_r[l] && pen_on_r;
      end
    end

    always_ff @(posedge pen_clk) begin
      for (int unsigned d = 0; d < DIM_N; d++) begin
        pen_r[d] <=
            pam_penalty(choose_mod_r, choose_sym_r[d], pri_hold_r.neg[d], pri_hold_r.pen[d]);
      end
    end

    always_comb begin
      sym_nxt = '0;
      sym_nxt[square_top_r] = square_sym_r;
    end

    // Both PEDs and both penalties
    always_comb begin
      for (int unsigned d = 0; d < DIM_N; d++) begin
        ped[d] = ped_scale(square_r[d], square_pshift_r);
      end
      // The ungated flag masks the operands, so a closed gate's stale penalty never counts
      pen_used = pen_lane_r ? pen_r : '0;
      metric_sum = met_sum_t'(ped[0]) + met_sum_t'(ped[1]) + met_sum_t'(pen_used[0]) +
          met_sum_t'(pen_used[1]);
    end

    always_ff @(posedge out_clk) begin
      sym_r    <= sym_nxt;
      metric_r <= (metric_sum > met_sum_t'(MET_MAX)) ? MET_MAX : lcw_met_t'(metric_sum);
    end

    // The output register runs on the free clock and loads zeros for a lane
    // without a candidate, because the gated metric stage keeps stale data.
    always_comb begin
      lane_nxt = '0;
      if (lane_valid_r[l]) begin
        lane_nxt.valid  = 1'b1;
        lane_nxt.sym    = sym_r;
        lane_nxt.metric = metric_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lane_r <= '0;
      end else begin
        lane_r <= lane_nxt;
      end
    end

    assign o_lane[l] = lane_r;
  end

  // Sideband store, read two cycles ahead of the output
  lcw_sb_t sb_rd_data;
  lcw_sb_t sb_r;
  logic apr_rd_on;
  lcw_apr_t apr_rd_data;

  lcw_sb_fifo #(
      .DEPTH(SB_DEPTH)
  ) u_sb_store (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_wr     (i_tap.valid),
      .i_sb     (i_sb),
      .i_apr_on (apr_nxt),
      .i_apr    (i_apr),
      .i_rd     (valid_d[SB_READ_AT]),
      .o_sb     (sb_rd_data),
      .o_apr_on (apr_rd_on),
      .o_apr    (apr_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (valid_d[SB_READ_AT+1]) begin
      sb_r <= sb_rd_data;
    end
  end

  assign o_sb = sb_r;

  // Prior output register, gated like the store's entries
  logic apr_out_on_r;
  logic apr_out_clk;
  lcw_apr_t apr_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apr_out_on_r <= 1'b0;
    end else if (valid_d[SB_READ_AT+1]) begin
      apr_out_on_r <= apr_rd_on;
    end
  end

  lcw_clock_gate u_apr_out_gate (
      .i_clk    (i_clk),
      .i_en     (valid_d[SB_READ_AT+1] && apr_rd_on),
      .i_test_en(i_test_en),
      .o_gclk   (apr_out_clk)
  );

  always_ff @(posedge apr_out_clk) begin
    if (valid_d[SB_READ_AT+1]) begin
      apr_out_r <= apr_rd_data;
    end
  end

  assign o_apr = apr_out_on_r ? apr_out_r : '0;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  logic [LANE_N-1:0] lane_valid_out;
  for (genvar l = 0; l < LANE_N; l++) begin : g_valid_out
    assign lane_valid_out[l] = o_lane[l].valid;
  end

  // Slots are at least one slot apart, which bounds the sideband store
  a_tap_spacing :
  assert property (i_tap.valid |=> !i_tap.valid ##1 !i_tap.valid);

  // A valid slot names one of the contexts
  a_tap_context :
  assert property (i_tap.valid |-> 32'(i_tap.ctx) < CTX_N);

  // Candidates leave only in the three phases of a slot
  a_lane_phase :
  assert property (|lane_valid_out |-> $past(|phase, LANE_LAT));

  // The allowed values of each dimension get distinct ranks 0 to P-1
  function automatic logic ranks_are_order(logic [GRID_N-1:0][RANK_W-1:0] ranks,
                                           logic [GRID_N-1:0] ok);
    logic [GRID_N-1:0] seen;
    int unsigned count;
    seen  = '0;
    count = $countones(ok);
    for (int unsigned b = 0; b < GRID_N; b++) begin
      if (ok[b]) begin
        if (32'(ranks[b]) >= count || seen[ranks[b]]) begin
          return 1'b0;
        end
        seen[ranks[b]] = 1'b1;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic dists_symmetric(lcw_dist_t [GRID_N-1:0] dists);
    for (int unsigned b = 0; b < GRID_N; b++) begin
      if (dists[b] == lcw_dist_t'(-(2 ** (DIST_SAT_W - 1)))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // The ranking and the slot map hold values only for REs that search
  for (genvar d = 0; d < DIM_N; d++) begin : g_rank_checks
    a_rank_order :
    assert property ($past(
        valid_d[LOAD_AT] && hold_search_d[HOLD_DELAY]
    ) |-> ranks_are_order(
        rank[d], level_ok_r
    ));

    a_dist_range :
    assert property ($past(
        valid_d[LOAD_AT] && hold_search_d[HOLD_DELAY]
    ) |-> dists_symmetric(
        rank_dist[d]
    ));
  end

  // A lane without priors scores distance only, and a penalty never lowers
  // the metric below the distance or lifts it past the ten largest priors
  localparam int unsigned PEN_MAX = 2 * DIM_BIT_N * PRIOR_MAX * 2 ** (RECIP_FRAC - WEIGHT_CAP_E);

  for (genvar l = 0; l < LANE_N; l++) begin : g_metric_checks
    met_sum_t dist_metric;

    assign dist_metric = met_sum_t'(g_lane[l].ped[0]) + met_sum_t'(g_lane[l].ped[1]);

    a_pen_off :
    assert property (square_valid_r[l] && !g_lane[l].pen_lane_r |->
        g_lane[l].metric_sum == dist_metric);

    a_pen_floor :
    assert property (square_valid_r[l] |-> g_lane[l].metric_sum >= dist_metric);

    a_pen_range :
    assert property (square_valid_r[l] && g_lane[l].pen_lane_r |->
        32'(g_lane[l].pen_r[0]) + 32'(g_lane[l].pen_r[1]) <= PEN_MAX);

    // Penalties only for REs of prior jobs
    a_pen_job :
    assert property (g_lane[l].pen_lane_r |-> $past(pen_on_r));
  end

  // Priors and sideband leave together, and an RE without priors leaves with none
  a_apr_zero :
  assert property (valid_d[SB_READ_AT+1] && !apr_rd_on |=> o_apr == '0);

  // Filled slots run from slot 0 without a gap
  a_slot_prefix :
  assert property ($past(
      valid_d[LOAD_AT] && hold_search_d[HOLD_DELAY]
  ) |-> (slot_valid & (slot_valid + 1'b1)) == '0);

  // Lane run bits follow the slot map: slot 8p + lane, filled and within the grid
  logic [LANE_N-1:0] lane_rule;

  always_comb begin
    for (int unsigned l = 0; l < LANE_N; l++) begin
      lane_rule[l] = 1'b0;
      for (int unsigned p = 0; p < PHASE_N; p++) begin
        if (phase[p]) begin
          lane_rule[l] = slot_valid[LANE_N*p+l] && (32'(slot_child[LANE_N*p+l]) < GRID_N);
        end
      end
    end
  end

  a_lane_rule :
  assert property (choose_valid == (lane_rule & {LANE_N{search_r}}));

  // A lane stage whose gate was closed holds no candidate in the next cycle
  a_square_open :
  assert property ((square_valid_r & ~$past(choose_valid_r)) == '0);

  a_out_open :
  assert property ((lane_valid_r & ~$past(square_valid_r)) == '0);

  a_lane_out :
  assert property ((lane_valid_out & ~$past(lane_valid_r)) == '0);

  for (genvar l = 0; l < LANE_N; l++) begin : g_idle_checks
    a_idle_zero :
    assert property (!o_lane[l].valid |-> o_lane[l] == '0);
  end

  c_last_phase_partial :
  cover property (search_r && phase[2] && choose_valid != '0 && !choose_valid[LANE_N-1]);

  // Reset history, so that a look back over LANE_LAT cycles never reads the state before reset
  logic [LANE_LAT:1] settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= '0;
    end else begin
      settled_r <= {settled_r[LANE_LAT-1:1], 1'b1};
    end
  end

  // Slot 0 of a searching slot is never empty, because L[0] >= 1
  a_slot0 :
  assert property (settled_r[LANE_LAT] && $past(
      phase[0] && search_r, LANE_LAT
  ) |-> o_lane[0].valid);
`endif

endmodule
