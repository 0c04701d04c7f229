// Counter-hypothesis unit
//
// We find the list minimum M and its cancelled observations, then build one
// flip path per sent bit, which takes the nearest value with that bit flipped,
// keeps M above it and detects the positions below afresh. The decision is
// the minimum over the list and the flip paths, and each sent bit gets the
// metric difference to the best member with the other bit value. Every step
// runs at a fixed cycle after the tap, and a register holds one RE per slot.
// The priors of an RE travel beside its sideband on gated registers that
// load only for prior jobs, and an ungated flag zeroes them for every other RE.
module lcw_chyp
  import lcw_pkg::*;
  import lcw_chyp_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_test_en,
    input  lcw_desc_t [ CTX_N-1:0] i_ctx,
    // Only the valid bit and the context tag matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lcw_slot_t              i_tap,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lcw_sb_t                i_sb,
    input  lcw_apr_t               i_apr,
    input  lcw_lane_t [LANE_N-1:0] i_lane,
    output lcw_sb_t                o_sb,
    output lcw_apr_t               o_apr,
    output lcw_soft_t              o_soft
);

  // The sideband is held up to the last lane_pos pass
  localparam int unsigned SB_REG_N = (CYC_B_OP2 - 1) / 3 + 1;
  localparam int unsigned SB_LAST = 3 * SB_REG_N;
  localparam int unsigned M_REG_N = (CYC_GROUP + 2 - CYC_LIST_DONE - 1) / 3 + 1;

  typedef struct packed {
    bits_t sent;
    logic [POS_N-1:0] active;
    logic apr;
    lcw_psh_t pshift;
  } ctl_t;

  typedef lcw_sym_t [POS_N-1:0][DIM_N-1:0] syms_t;

  // Sideband register holding an RE in cycle c
  function automatic int unsigned sb_at(int unsigned c);
    return (c - 1) / 3;
  endfunction

  function automatic int unsigned m_at(int unsigned c);
    return (c - CYC_LIST_DONE - 1) / 3;
  endfunction

  // Line registers holding the RE at each step
  localparam int unsigned TOP_SB = sb_at(CYC_TOP_FLIP);
  localparam int unsigned SB_A1 = sb_at(CYC_A_OP1);
  localparam int unsigned SB_B1 = sb_at(CYC_B_OP1);
  localparam int unsigned SB_B3 = sb_at(CYC_B_OP3);
  localparam int unsigned SB_P0 = sb_at(CYC_P0_DONE);

  // The lane_pos operands are registered in the cycle before each pass
  localparam int unsigned OP_A1 = sb_at(CYC_A_OP1 - 1);
  localparam int unsigned OP_A2 = sb_at(CYC_A_OP2 - 1);
  localparam int unsigned OP_A3 = sb_at(CYC_A_OP3 - 1);
  localparam int unsigned OP_B1 = sb_at(CYC_B_OP1 - 1);
  localparam int unsigned OP_B2 = sb_at(CYC_B_OP2 - 1);
  localparam int unsigned OP_B3 = sb_at(CYC_B_OP3 - 1);
  localparam int unsigned M_A1 = m_at(CYC_A_OP1);
  localparam int unsigned M_B1 = m_at(CYC_B_OP1);
  localparam int unsigned M_B3 = m_at(CYC_B_OP3);
  localparam int unsigned M_P0 = m_at(CYC_P0_DONE);
  localparam int unsigned M_B2 = m_at(CYC_B_OP2);
  localparam int unsigned M_G2 = m_at(CYC_GROUP + 1);
  localparam int unsigned M_G1 = m_at(CYC_GROUP + 2);

  // Control and prior lines reach the last lane_pos read of the priors
  localparam int unsigned CTL_REG_N = sb_at(CYC_B_OP2 + LANE_PRIOR_READ - 1) + 1;
  localparam int unsigned APR_LAST = 3 * CTL_REG_N;

  // RE position in the unit
  logic [LAT_CHYP:0] vld;
  logic [LAT_CHYP:1] vld_r;

  assign vld = {vld_r, i_tap.valid};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r <= '0;
    end else begin
      vld_r <= vld[LAT_CHYP-1:0];
    end
  end

  // Sent bits and active positions
  /* verilator lint_off UNUSEDSIGNAL */
  lcw_desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] rank_m1;
  ctl_t ctl;

  assign desc = ctx_desc(i_ctx, i_tap.ctx);
  assign rank_m1 = desc.rank_m1;

  always_comb begin
    for (int unsigned k = 0; k < POS_N; k++) begin
      ctl.active[k] = k <= int'(rank_m1);
    end
    ctl.sent = i_tap.valid ? lcw_gate_pkg::sent_bits(desc, i_sb.mods) : '0;
    ctl.apr = i_tap.valid && desc.apr;
    ctl.pshift = i_sb.pshift;
  end

  // Sideband and control lines
  lcw_sb_t [SB_REG_N-1:0] sb_r;
  ctl_t [CTL_REG_N-1:0] ctl_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned m = 0; m < SB_REG_N; m++) begin
      if (vld[3*m]) begin
        sb_r[m] <= (m == 0) ? i_sb : sb_r[(m==0)?0 : m-1];
      end
    end
    for (int unsigned m = 0; m < CTL_REG_N; m++) begin
      if (vld[3*m]) begin
        ctl_r[m] <= (m == 0) ? ctl : ctl_r[(m==0)?0 : m-1];
      end
    end
  end

  // Prior line, one gate per register
  lcw_apr_t [CTL_REG_N-1:0] apr_r;

  for (genvar m = 0; m < CTL_REG_N; m++) begin : g_apr_line
    logic apr_load;
    logic apr_clk;

    if (m == 0) begin : g_first
      assign apr_load = vld[0] && ctl.apr;
    end else begin : g_next
      assign apr_load = vld[3*m] && ctl_r[m-1].apr;
    end

    lcw_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (apr_load),
        .i_test_en(i_test_en),
        .o_gclk   (apr_clk)
    );

    lcw_apr_t apr_q;

    // The load follows the line's valid, not the prior flag, because the flag
    // decodes the tap's context and that path is too slow for the 640 enables.
    // With the gate open an RE without priors loads zeros or stale values,
    // which the ungated flag masks downstream.
    always_ff @(posedge apr_clk) begin
      if (vld[3*m]) begin
        apr_q <= (m == 0) ? i_apr : apr_r[(m==0)?0 : m-1];
      end
    end

    assign apr_r[m] = apr_q;
  end

  // Run and sent bits of the gated pipelines, registered one cycle ahead of
  // each pass from the RE's own sent bits
  logic obs_run_r;
  logic top_run_r;
  logic top_apr_r;
  logic [FLIP_N-1:0] top_sent_r;
  logic low_run_r;
  logic low_apr_r;
  logic [FLIP_N-1:0] low_sent_r;
  logic [FLIP_N-1:0] a_run_r;
  logic [FLIP_N-1:0] b_run_r;
  logic [FLIP_N-1:0][2:0] a_pass_r;
  logic [FLIP_N-1:0][2:0] b_pass_r;

  function automatic logic searching(bits_t sent);
    return sent != '0;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      obs_run_r  <= 1'b0;
      top_run_r  <= 1'b0;
      top_apr_r  <= 1'b0;
      top_sent_r <= '0;
      low_run_r  <= 1'b0;
      low_apr_r  <= 1'b0;
      low_sent_r <= '0;
      a_run_r    <= '0;
      b_run_r    <= '0;
      a_pass_r   <= '0;
      b_pass_r   <= '0;
    end else begin
      obs_run_r <= 1'b0;
      for (int unsigned j = 0; j < 3; j++) begin
        if (vld[CYC_M_OBS-1+j] && searching(ctl_r[sb_at(CYC_M_OBS-1+j)].sent)) begin
          obs_run_r <= 1'b1;
        end
      end
      top_run_r  <= vld[CYC_TOP_FLIP-1] && searching(ctl_r[sb_at(CYC_TOP_FLIP-1)].sent);
      top_apr_r  <= vld[CYC_TOP_FLIP-1] && ctl_r[sb_at(CYC_TOP_FLIP-1)].apr;
      top_sent_r <= vld[CYC_TOP_FLIP-1] ? ctl_r[sb_at(CYC_TOP_FLIP-1)].sent[3] : '0;
      low_run_r  <= 1'b0;
      low_apr_r  <= 1'b0;
      low_sent_r <= '0;
      for (int unsigned j = 0; j < 3; j++) begin
        if (vld[CYC_LOW_FLIP-1+j]) begin
          low_run_r  <= searching(ctl_r[sb_at(CYC_LOW_FLIP-1+j)].sent);
          low_apr_r  <= ctl_r[sb_at(CYC_LOW_FLIP-1+j)].apr;
          low_sent_r <= ctl_r[sb_at(CYC_LOW_FLIP-1+j)].sent[2-j];
        end
      end
      a_run_r <= '0;
      if (vld[CYC_A_OP1-1]) begin
        a_run_r <= ctl_r[sb_at(CYC_A_OP1-1)].sent[3];
      end else if (vld[CYC_A_OP2-1]) begin
        a_run_r <= ctl_r[sb_at(CYC_A_OP2-1)].sent[3];
      end else if (vld[CYC_A_OP3-1]) begin
        a_run_r <= ctl_r[sb_at(CYC_A_OP3-1)].sent[3];
      end
      b_run_r <= '0;
      if (vld[CYC_B_OP1-1]) begin
        b_run_r <= ctl_r[sb_at(CYC_B_OP1-1)].sent[2];
      end else if (vld[CYC_B_OP3-1]) begin
        b_run_r <= ctl_r[sb_at(CYC_B_OP3-1)].sent[1];
      end else if (vld[CYC_B_OP2-1]) begin
        b_run_r <= ctl_r[sb_at(CYC_B_OP2-1)].sent[2];
      end
      for (int unsigned f = 0; f < FLIP_N; f++) begin
        a_pass_r[f] <= {
          vld[CYC_A_OP3-1] && ctl_r[sb_at(CYC_A_OP3-1)].sent[3][f],
          vld[CYC_A_OP2-1] && ctl_r[sb_at(CYC_A_OP2-1)].sent[3][f],
          vld[CYC_A_OP1-1] && ctl_r[sb_at(CYC_A_OP1-1)].sent[3][f]
        };
        b_pass_r[f] <= {
          vld[CYC_B_OP2-1] && ctl_r[sb_at(CYC_B_OP2-1)].sent[2][f],
          vld[CYC_B_OP3-1] && ctl_r[sb_at(CYC_B_OP3-1)].sent[1][f],
          vld[CYC_B_OP1-1] && ctl_r[sb_at(CYC_B_OP1-1)].sent[2][f]
        };
      end
    end
  end

  // List minimum and per-bit list minima
  lcw_mod_e [POS_N-1:0] list_mods;
  lcw_lane_t list_min;
  bits_t list_min_bits;
  key_t [POS_N-1:0][BIT_N-1:0][POL_N-1:0] list_key;
  m_info_t m_info;

  assign list_mods = vld[0] ? i_sb.mods : sb_r[0].mods;

  lcw_chyp_list u_list (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_lane    (i_lane),
      .i_mods    (list_mods),
      .i_first   (vld[CYC_LIST_FOLD]),
      .o_min     (list_min),
      .o_min_bits(list_min_bits),
      .o_bit_key (list_key)
  );

  always_comb begin
    m_info.metric = list_min.metric;
    m_info.bits   = list_min_bits;
    for (int unsigned k = 0; k < POS_N; k++) begin
      for (int unsigned b = 0; b < BIT_N; b++) begin
        m_info.list_differ[k][b] = list_key[k][b][!list_min_bits[k][b]];
      end
    end
  end

  // M's symbols, one register per slot
  syms_t [M_REG_N-1:0] m_sym_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned m = 0; m < M_REG_N; m++) begin
      if (vld[CYC_LIST_DONE+3*m]) begin
        m_sym_r[m] <= (m == 0) ? list_min.sym : m_sym_r[(m==0)?0 : m-1];
      end
    end
  end

  // M's cancelled observations at positions 2, 1 and 0
  op_t m_op_nxt;
  op_t m_op;
  lcw_e_t [DIM_N-1:0] m_obs;
  lcw_sym_t [DIM_N-1:0] m_obs_sym_unused;
  lcw_met_t m_obs_ped_unused;

  always_comb begin
    if (vld[CYC_M_OBS-1]) begin
      m_op_nxt = operands(sb_r[sb_at(CYC_M_OBS-1)], ctl_r[sb_at(CYC_M_OBS-1)].active, 2);
    end else if (vld[CYC_M_OBS]) begin
      m_op_nxt = operands(sb_r[sb_at(CYC_M_OBS)], ctl_r[sb_at(CYC_M_OBS)].active, 1);
    end else begin
      m_op_nxt = operands(sb_r[sb_at(CYC_M_OBS+1)], ctl_r[sb_at(CYC_M_OBS+1)].active, 0);
    end
  end

  always_ff @(posedge i_clk) begin
    m_op <= m_op_nxt;
  end

  // Level products of each observation pass
  lcw_r_t m_r_r;
  lcw_rlvl_t m_lvl;
  lcw_rodd_t m_odd;
  lcw_rodd_t m_odd_r;

  always_ff @(posedge i_clk) begin
    m_r_r   <= m_op.r_diag;
    m_odd_r <= m_odd;
  end

  lcw_rmul u_m_rmul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_r    (m_r_r),
      .o_lvl  (m_lvl),
      .o_odd  (m_odd)
  );

  logic m_obs_run;

  lcw_lane_pos u_m_obs (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_run    (obs_run_r),
      .i_z      (m_op.z),
      .i_r_row  (m_op.r_row),
      .i_lvl    (m_lvl),
      .i_odd    (m_odd_r),
      .i_sym    (m_sym_r[m_at(CYC_M_OBS)]),
      .i_mod    (m_op.mod),
      .i_pshift ('0),
      .i_neg    ('0),
      .i_pen    ('0),
      .o_e      (m_obs),
      .o_sym    (m_obs_sym_unused),
      .o_ped    (m_obs_ped_unused),
      .o_run    (m_obs_run)
  );

  // Flips of position 3, whose observation is z itself. The line register
  // that holds R two cycles ahead feeds the products directly.
  lcw_rodd_t top_odd;
  lcw_rlvl_t top_lvl_unused;

  lcw_rmul u_top_rmul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_r    (sb_r[sb_at(CYC_TOP_FLIP-RMUL_LAT)].r_diag[3]),
      .o_lvl  (top_lvl_unused),
      .o_odd  (top_odd)
  );

  lcw_e_t [DIM_N-1:0] top_e;
  lcw_sym_t [FLIP_N-1:0] top_sym;
  lcw_met_t [FLIP_N-1:0] top_metric;
  lcw_met_t top_above;
  paths_t top_path;

  always_comb begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      top_e[d] = lcw_e_t'(sb_r[TOP_SB].z[3][d]);
    end
  end

  lcw_apr_t top_apr;

  assign top_apr = apr_r[sb_at(CYC_TOP_FLIP+1)];

  lcw_chyp_flip u_flip_top (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_run    (top_run_r),
      .i_sent   (top_sent_r),
      .i_apr_on (top_apr_r),
      .i_e      (top_e),
      .i_odd    (top_odd),
      .i_mod    (sb_r[TOP_SB].mods[3]),
      .i_active (ctl_r[TOP_SB].active[3]),
      .i_pshift (ctl_r[TOP_SB].pshift),
      .i_m_sym  (m_sym_r[m_at(CYC_TOP_FLIP+1)][3]),
      .i_nz     (top_apr.nz[3]),
      .i_neg    (top_apr.neg[3]),
      .i_pen    (top_apr.pen[3]),
      .i_first  (1'b1),
      .i_above  ('0),
      .o_sym    (top_sym),
      .o_metric (top_metric),
      .o_above  (top_above)
  );

  assign top_path = flip_paths(m_sym_r[M_A1], 3, top_sym, top_metric, ctl_r[SB_A1].sent[3]);

  // Flips of positions 2, 1 and 0 in consecutive cycles, with R selected
  // a cycle ahead of the products
  localparam int unsigned CYC_LOW_R = CYC_LOW_FLIP - RMUL_LAT - 1;

  lcw_r_t low_r_nxt;
  lcw_r_t low_r_r;
  lcw_rodd_t low_odd;
  lcw_rlvl_t low_lvl_unused;

  always_comb begin
    if (vld[CYC_LOW_R]) begin
      low_r_nxt = sb_r[sb_at(CYC_LOW_R)].r_diag[2];
    end else if (vld[CYC_LOW_R+1]) begin
      low_r_nxt = sb_r[sb_at(CYC_LOW_R+1)].r_diag[1];
    end else begin
      low_r_nxt = sb_r[sb_at(CYC_LOW_R+2)].r_diag[0];
    end
  end

  always_ff @(posedge i_clk) begin
    low_r_r <= low_r_nxt;
  end

  lcw_rmul u_low_rmul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_r    (low_r_r),
      .o_lvl  (low_lvl_unused),
      .o_odd  (low_odd)
  );

  lcw_mod_e low_mod;
  logic low_active;
  lcw_psh_t low_pshift;
  lcw_sym_t [DIM_N-1:0] low_m_sym;
  logic [BIT_N-1:0] low_nz;
  logic [BIT_N-1:0] low_neg;
  lcw_pen_t [BIT_N-1:0] low_pen;
  lcw_met_t low_above_first;
  lcw_sym_t [FLIP_N-1:0] low_sym;
  lcw_met_t [FLIP_N-1:0] low_metric;
  lcw_met_t low_above_unused;
  paths_t p2_path;
  paths_t p1_path;
  paths_t p0_path;

  always_comb begin
    if (vld[CYC_LOW_FLIP]) begin
      low_mod    = sb_r[sb_at(CYC_LOW_FLIP)].mods[2];
      low_active = ctl_r[sb_at(CYC_LOW_FLIP)].active[2];
      low_pshift = ctl_r[sb_at(CYC_LOW_FLIP)].pshift;
    end else if (vld[CYC_LOW_FLIP+1]) begin
      low_mod    = sb_r[sb_at(CYC_LOW_FLIP+1)].mods[1];
      low_active = ctl_r[sb_at(CYC_LOW_FLIP+1)].active[1];
      low_pshift = ctl_r[sb_at(CYC_LOW_FLIP+1)].pshift;
    end else begin
      low_mod    = sb_r[sb_at(CYC_LOW_FLIP+2)].mods[0];
      low_active = ctl_r[sb_at(CYC_LOW_FLIP+2)].active[0];
      low_pshift = ctl_r[sb_at(CYC_LOW_FLIP+2)].pshift;
    end
    if (vld[CYC_LOW_FLIP+1]) begin
      low_m_sym = m_sym_r[m_at(CYC_LOW_FLIP+1)][2];
      low_nz    = apr_r[sb_at(CYC_LOW_FLIP+1)].nz[2];
      low_neg   = apr_r[sb_at(CYC_LOW_FLIP+1)].neg[2];
      low_pen   = apr_r[sb_at(CYC_LOW_FLIP+1)].pen[2];
    end else if (vld[CYC_LOW_FLIP+2]) begin
      low_m_sym = m_sym_r[m_at(CYC_LOW_FLIP+2)][1];
      low_nz    = apr_r[sb_at(CYC_LOW_FLIP+2)].nz[1];
      low_neg   = apr_r[sb_at(CYC_LOW_FLIP+2)].neg[1];
      low_pen   = apr_r[sb_at(CYC_LOW_FLIP+2)].pen[1];
    end else begin
      low_m_sym = m_sym_r[m_at(CYC_LOW_FLIP+3)][0];
      low_nz    = apr_r[sb_at(CYC_LOW_FLIP+3)].nz[0];
      low_neg   = apr_r[sb_at(CYC_LOW_FLIP+3)].neg[0];
      low_pen   = apr_r[sb_at(CYC_LOW_FLIP+3)].pen[0];
    end
  end

  lcw_chyp_delay #(
      .WIDTH  (MET_W),
      .SRC_END(CYC_A_OP1),
      .DST    (CYC_LOW_FLIP + FLIP_LAT - 1)
  ) u_above (
      .i_clk (i_clk),
      .i_vld (vld),
      .i_data(top_above),
      .o_data(low_above_first)
  );

  lcw_chyp_flip u_flip_low (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_run    (low_run_r),
      .i_sent   (low_sent_r),
      .i_apr_on (low_apr_r),
      .i_e      (m_obs),
      .i_odd    (low_odd),
      .i_mod    (low_mod),
      .i_active (low_active),
      .i_pshift (low_pshift),
      .i_m_sym  (low_m_sym),
      .i_nz     (low_nz),
      .i_neg    (low_neg),
      .i_pen    (low_pen),
      .i_first  (vld[CYC_LOW_FLIP+FLIP_LAT-1]),
      .i_above  (low_above_first),
      .o_sym    (low_sym),
      .o_metric (low_metric),
      .o_above  (low_above_unused)
  );

  assign p2_path = flip_paths(m_sym_r[M_B1], 2, low_sym, low_metric, ctl_r[SB_B1].sent[2]);
  assign p1_path = flip_paths(m_sym_r[M_B3], 1, low_sym, low_metric, ctl_r[SB_B3].sent[1]);
  assign p0_path = flip_paths(m_sym_r[M_P0], 0, low_sym, low_metric, ctl_r[SB_P0].sent[0]);

  // Priors and PED shift of every lane_pos pass, registered in the cycle
  // before the lanes read them. The priors load only for passes that run.
  localparam int unsigned A_READ1 = CYC_A_OP1 + LANE_PRIOR_READ - 1;
  localparam int unsigned A_READ2 = CYC_A_OP2 + LANE_PRIOR_READ - 1;
  localparam int unsigned A_READ3 = CYC_A_OP3 + LANE_PRIOR_READ - 1;
  localparam int unsigned B_READ1 = CYC_B_OP1 + LANE_PRIOR_READ - 1;
  localparam int unsigned B_READ2 = CYC_B_OP2 + LANE_PRIOR_READ - 1;
  localparam int unsigned B_READ3 = CYC_B_OP3 + LANE_PRIOR_READ - 1;

  logic a_prior_on_nxt;
  logic b_prior_on_nxt;
  lane_prior_t a_prior_nxt;
  lane_prior_t b_prior_nxt;
  lcw_psh_t a_pshift_nxt;
  lcw_psh_t b_pshift_nxt;

  always_comb begin
    if (vld[A_READ1]) begin
      a_prior_on_nxt = ctl_r[sb_at(A_READ1)].apr && |ctl_r[sb_at(A_READ1)].sent[3];
      a_prior_nxt    = lane_prior(apr_r[sb_at(A_READ1)], 2);
      a_pshift_nxt   = ctl_r[sb_at(A_READ1)].pshift;
    end else if (vld[A_READ2]) begin
      a_prior_on_nxt = ctl_r[sb_at(A_READ2)].apr && |ctl_r[sb_at(A_READ2)].sent[3];
      a_prior_nxt    = lane_prior(apr_r[sb_at(A_READ2)], 1);
      a_pshift_nxt   = ctl_r[sb_at(A_READ2)].pshift;
    end else begin
      a_prior_on_nxt = vld[A_READ3] && ctl_r[sb_at(A_READ3)].apr && |ctl_r[sb_at(A_READ3)].sent[3];
      a_prior_nxt    = lane_prior(apr_r[sb_at(A_READ3)], 0);
      a_pshift_nxt   = ctl_r[sb_at(A_READ3)].pshift;
    end
    if (vld[B_READ1]) begin
      b_prior_on_nxt = ctl_r[sb_at(B_READ1)].apr && |ctl_r[sb_at(B_READ1)].sent[2];
      b_prior_nxt    = lane_prior(apr_r[sb_at(B_READ1)], 1);
      b_pshift_nxt   = ctl_r[sb_at(B_READ1)].pshift;
    end else if (vld[B_READ3]) begin
      b_prior_on_nxt = ctl_r[sb_at(B_READ3)].apr && |ctl_r[sb_at(B_READ3)].sent[1];
      b_prior_nxt    = lane_prior(apr_r[sb_at(B_READ3)], 0);
      b_pshift_nxt   = ctl_r[sb_at(B_READ3)].pshift;
    end else begin
      b_prior_on_nxt = vld[B_READ2] && ctl_r[sb_at(B_READ2)].apr && |ctl_r[sb_at(B_READ2)].sent[2];
      b_prior_nxt    = lane_prior(apr_r[sb_at(B_READ2)], 0);
      b_pshift_nxt   = ctl_r[sb_at(B_READ2)].pshift;
    end
  end

  logic a_prior_on_r;
  logic b_prior_on_r;
  lcw_psh_t a_pshift_r;
  lcw_psh_t b_pshift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_prior_on_r <= 1'b0;
      b_prior_on_r <= 1'b0;
    end else begin
      a_prior_on_r <= a_prior_on_nxt;
      b_prior_on_r <= b_prior_on_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    a_pshift_r <= a_pshift_nxt;
    b_pshift_r <= b_pshift_nxt;
  end

  lane_prior_t a_prior_r;
  lane_prior_t b_prior_r;
  logic a_prior_clk;
  logic b_prior_clk;

  lcw_clock_gate u_a_prior_gate (
      .i_clk    (i_clk),
      .i_en     (a_prior_on_nxt),
      .i_test_en(i_test_en),
      .o_gclk   (a_prior_clk)
  );

  lcw_clock_gate u_b_prior_gate (
      .i_clk    (i_clk),
      .i_en     (b_prior_on_nxt),
      .i_test_en(i_test_en),
      .o_gclk   (b_prior_clk)
  );

  always_ff @(posedge a_prior_clk) begin
    a_prior_r <= a_prior_nxt;
  end

  always_ff @(posedge b_prior_clk) begin
    b_prior_r <= b_prior_nxt;
  end

  // The lanes see zero priors for every RE without them
  lane_prior_t a_prior;
  lane_prior_t b_prior;

  assign a_prior = a_prior_on_r ? a_prior_r : '0;
  assign b_prior = b_prior_on_r ? b_prior_r : '0;

  // Re-detection below the flips
  paths_t path3;
  paths_t path2;
  paths_t path1;
  paths_t path0;

  lcw_chyp_redetect u_redetect (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_test_en (i_test_en),
      .i_vld     (vld),
      .i_a_run   (a_run_r),
      .i_b_run   (b_run_r),
      .i_a_pass  (a_pass_r),
      .i_b_pass  (b_pass_r),
      .i_top_path(top_path),
      .i_op_a1   (operands(sb_r[OP_A1], ctl_r[OP_A1].active, 2)),
      .i_op_a2   (operands(sb_r[OP_A2], ctl_r[OP_A2].active, 1)),
      .i_op_a3   (operands(sb_r[OP_A3], ctl_r[OP_A3].active, 0)),
      .i_p2_path (p2_path),
      .i_p1_path (p1_path),
      .i_m_sym   (m_sym_r[M_B2]),
      .i_op_b1   (operands(sb_r[OP_B1], ctl_r[OP_B1].active, 1)),
      .i_op_b2   (operands(sb_r[OP_B2], ctl_r[OP_B2].active, 0)),
      .i_op_b3   (operands(sb_r[OP_B3], ctl_r[OP_B3].active, 0)),
      .i_a_pshift(a_pshift_r),
      .i_a_prior (a_prior),
      .i_b_pshift(b_pshift_r),
      .i_b_prior (b_prior),
      .o_path3   (path3),
      .o_path2   (path2),
      .o_path1   (path1)
  );

  lcw_chyp_delay #(
      .WIDTH  ($bits(paths_t)),
      .SRC_END(CYC_P0_DONE),
      .DST    (CYC_GROUP + 2)
  ) u_path0 (
      .i_clk (i_clk),
      .i_vld (vld),
      .i_data(drop_above(p0_path, 0)),
      .o_data(path0)
  );

  // Group reductions, positions 3, 2 and 1 sharing one
  lcw_mod_e [POS_N-1:0] group_mods;
  bits_t group_m_bits;
  paths_t group_path;
  bit_key_t upper_key;
  best_t upper_best;
  bit_key_t low_key;
  best_t low_best;

  lcw_chyp_delay #(
      .WIDTH  ($bits(group_mods)),
      .SRC_END(SB_LAST),
      .DST    (CYC_GROUP),
      .WINDOW (3)
  ) u_group_mods (
      .i_clk (i_clk),
      .i_vld (vld),
      .i_data(sb_r[SB_REG_N-1].mods),
      .o_data(group_mods)
  );

  lcw_chyp_delay #(
      .WIDTH  ($bits(bits_t)),
      .SRC_END(CYC_LIST_DONE),
      .DST    (CYC_GROUP + 1),
      .WINDOW (3)
  ) u_group_m_bits (
      .i_clk (i_clk),
      .i_vld (vld),
      .i_data(list_min_bits),
      .o_data(group_m_bits)
  );

  always_comb begin
    if (vld[CYC_GROUP]) begin
      group_path = path3;
    end else if (vld[CYC_GROUP+1]) begin
      group_path = restore_above(path2, m_sym_r[M_G2], 2);
    end else begin
      group_path = restore_above(path1, m_sym_r[M_G1], 1);
    end
  end

  lcw_chyp_group u_group_upper (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_path  (group_path),
      .i_mods  (group_mods),
      .i_m_bits(group_m_bits),
      .o_key   (upper_key),
      .o_best  (upper_best)
  );

  lcw_chyp_group #(
      .TREE_POS_N(1)
  ) u_group_low (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_path  (restore_above(path0, m_sym_r[M_G1], 0)),
      .i_mods  (group_mods),
      .i_m_bits(group_m_bits),
      .o_key   (low_key),
      .o_best  (low_best)
  );

  // Decision
  m_info_t decide_m;
  bits_t decide_sent;
  lcw_soft_t decided;

  lcw_chyp_delay #(
      .WIDTH  ($bits(m_info_t)),
      .SRC_END(CYC_LIST_DONE),
      .DST    (CYC_DECIDE)
  ) u_decide_m (
      .i_clk (i_clk),
      .i_vld (vld),
      .i_data(m_info),
      .o_data(decide_m)
  );

  lcw_chyp_delay #(
      .WIDTH  ($bits(bits_t)),
      .SRC_END(SB_LAST),
      .DST    (CYC_DELTA)
  ) u_decide_sent (
      .i_clk (i_clk),
      .i_vld (vld),
      .i_data(ctl_r[SB_REG_N-1].sent),
      .o_data(decide_sent)
  );

  lcw_chyp_decide u_decide (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_vld       (vld),
      .i_upper_key (upper_key),
      .i_upper_best(upper_best),
      .i_low_key   (low_key),
      .i_low_best  (low_best),
      .i_m         (decide_m),
      .i_sent      (decide_sent),
      .o_soft      (decided)
  );

  lcw_chyp_delay #(
      .WIDTH  ($bits(lcw_soft_t)),
      .SRC_END(CYC_SOFT),
      .DST    (LAT_CHYP),
      .WINDOW (3)
  ) u_soft (
      .i_clk (i_clk),
      .i_vld (vld),
      .i_data(decided),
      .o_data(o_soft)
  );

  // Sideband to the LLR unit
  sb_keep_t keep;
  sb_keep_t keep_out;

  always_comb begin
    keep.z      = sb_r[SB_REG_N-1].z[1:0];
    keep.r_diag = sb_r[SB_REG_N-1].r_diag[1:0];
    keep.r_off  = sb_r[SB_REG_N-1].r_off[off_index(0, 1)];
    keep.layer  = sb_r[SB_REG_N-1].layer;
    keep.mods   = sb_r[SB_REG_N-1].mods;
    keep.gsh    = sb_r[SB_REG_N-1].gsh;
    keep.pshift = sb_r[SB_REG_N-1].pshift;
    keep.nvi_m  = sb_r[SB_REG_N-1].nvi_m;
    keep.nvi_e  = sb_r[SB_REG_N-1].nvi_e;
  end

  // The sideband leaves a cycle early, beside the LLR unit's early tap
  lcw_chyp_delay #(
      .WIDTH  ($bits(sb_keep_t)),
      .SRC_END(SB_LAST),
      .DST    (LAT_CHYP - 1),
      .WINDOW (3)
  ) u_sb (
      .i_clk (i_clk),
      .i_vld (vld),
      .i_data(keep),
      .o_data(keep_out)
  );

  always_comb begin
    o_sb                        = '0;
    o_sb.z[1:0]                 = keep_out.z;
    o_sb.r_diag[1:0]            = keep_out.r_diag;
    o_sb.r_off[off_index(0, 1)] = keep_out.r_off;
    o_sb.layer                  = keep_out.layer;
    o_sb.mods                   = keep_out.mods;
    o_sb.gsh                    = keep_out.gsh;
    o_sb.pshift                 = keep_out.pshift;
    o_sb.nvi_m                  = keep_out.nvi_m;
    o_sb.nvi_e                  = keep_out.nvi_e;
  end

  // Priors to the LLR unit beside the sideband
  lcw_chyp_apr_delay #(
      .SRC_END(APR_LAST),
      .DST    (LAT_CHYP - 1)
  ) u_apr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_vld    (vld),
      .i_on     (ctl_r[CTL_REG_N-1].apr),
      .i_apr    (apr_r[CTL_REG_N-1]),
      .o_apr    (o_apr)
  );

`ifndef SYNTHESIS
  // REs arrive on the slot grid, which the lane_pos sharing relies on
  logic [LAT_CHYP:1] off_grid;

  always_comb begin
    for (int unsigned c = 1; c <= LAT_CHYP; c++) begin
      off_grid[c] = (c % 3) != 0;
    end
  end

  a_slot_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tap.valid |-> !(|(vld_r & off_grid)));

  a_list_min_exists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vld[CYC_LIST_DONE] && |ctl_r[sb_at(
      CYC_LIST_DONE
  )].sent |-> list_min.valid);

  // M's observations are delivered exactly when the low flips run on them
  a_obs_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) low_run_r == m_obs_run);

  a_tap_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_tap.valid));

  // A valid slot names one of the contexts
  a_tap_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tap.valid |-> 32'(i_tap.ctx) < CTX_N);
`endif

endmodule
