// Lower search stage, one tree position
//
// Every candidate lane cancels the interference of its own symbols above
// position rank-1-STAGE, slices both dimensions there and adds the PED and the
// prior penalties of the sliced values to its metric. Eight lane pipelines serve the three phases of a slot and share one
// set of R(k,k) products, formed once per slot. When the job's rank leaves no
// position for this stage, or the job does not search (rank 1, SFBC), the
// lanes pass through unchanged with the same latency.
module lcw_lower
  import lcw_pkg::*;
#(
    parameter int unsigned STAGE = 1
) (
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
    input  lcw_lane_t [LANE_N-1:0] i_lane,
    output lcw_sb_t                o_sb,
    output lcw_apr_t               o_apr,
    output lcw_lane_t [LANE_N-1:0] o_lane
);

  // Input register, gated wait stages for the lane pipeline, the metric update
  // and padding, then the output register
  localparam int unsigned WAIT_N = LAT_LOWER - 2;
  localparam int unsigned SB_DELAY = LAT_LOWER - 1;
  localparam int unsigned SB_DEPTH = (SB_DELAY + PHASE_N - 1) / PHASE_N;

  typedef logic [$clog2(POS_N)-1:0] pos_t;

  typedef struct packed {
    lcw_sym_t [POS_N-1:0][DIM_N-1:0] sym;
    lcw_met_t metric;
  } cand_t;

  // Priors of the stage's position, per dimension and label bit
  typedef struct packed {
    logic [DIM_N-1:0][DIM_BIT_N-1:0] neg;
    lcw_pen_t [DIM_N-1:0][DIM_BIT_N-1:0] pen;
  } pos_pri_t;

  // Position of this stage for the slot's job, from the context's mode and rank
  /* verilator lint_off UNUSEDSIGNAL */
  lcw_desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic active_nxt;
  logic apr_nxt;
  logic pri_nxt_on;
  pos_pri_t pri_nxt;
  pos_t pos_nxt;
  lcw_z_t [DIM_N-1:0] z_nxt;
  lcw_r_t r_diag_nxt;
  lcw_r_t [POS_N-1:0][DIM_N-1:0] r_row_nxt;
  lcw_mod_e mod_nxt;

  always_comb begin
    desc = ctx_desc(i_ctx, i_tap.ctx);
    active_nxt = lcw_gate_pkg::stage_active(desc, STAGE);
    pos_nxt = desc.rank_m1 - pos_t'(STAGE);
    z_nxt = i_sb.z[pos_nxt];
    r_diag_nxt = i_sb.r_diag[pos_nxt];
    mod_nxt = i_sb.mods[pos_nxt];
    apr_nxt = i_tap.valid && desc.apr;
    pri_nxt_on = i_tap.valid && active_nxt && desc.apr;
    for (int unsigned d = 0; d < DIM_N; d++) begin
      for (int unsigned i = 0; i < DIM_BIT_N; i++) begin
        pri_nxt.neg[d][i] = i_apr.neg[pos_nxt][DIM_N*i+d];
        pri_nxt.pen[d][i] = i_apr.pen[pos_nxt][DIM_N*i+d];
      end
    end
    for (int unsigned j = 0; j < POS_N; j++) begin
      r_row_nxt[j] = '0;
      if (j > 32'(pos_nxt)) begin
        r_row_nxt[j] = i_sb.r_off[off_index(32'(pos_nxt), j)];
      end
    end
  end

  // Slot values, held for the three phases. They load with the tap, so the
  // gate takes its enable from the tap in the same cycle. The tap also
  // qualifies the load, because the test enable holds the gate open while
  // phases 1 and 2 still read these registers.
  logic active_r;
  pos_t pos_r;
  logic slot_clk;
  lcw_z_t [DIM_N-1:0] z_r;
  lcw_r_t r_diag_r;
  lcw_r_t [POS_N-1:0][DIM_N-1:0] r_row_r;
  lcw_mod_e mod_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      pos_r    <= '0;
    end else if (i_tap.valid) begin
      active_r <= active_nxt;
      pos_r    <= pos_nxt;
    end
  end

  lcw_clock_gate u_slot_gate (
      .i_clk    (i_clk),
      .i_en     (i_tap.valid && active_nxt),
      .i_test_en(i_test_en),
      .o_gclk   (slot_clk)
  );

  always_ff @(posedge slot_clk) begin
    if (i_tap.valid) begin
      z_r      <= z_nxt;
      r_diag_r <= r_diag_nxt;
      r_row_r  <= r_row_nxt;
      mod_r    <= mod_nxt;
    end
  end

  // Slot window of the three phases after the tap
  logic [1:0] tap_hist_r;
  logic window;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_hist_r <= '0;
    end else begin
      tap_hist_r <= {tap_hist_r[0], i_tap.valid};
    end
  end

  assign window = i_tap.valid || (|tap_hist_r);

  // Tap line of the slot
  logic [SB_DELAY:1] tap_d;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_d <= '0;
    end else begin
      tap_d <= {tap_d[SB_DELAY-1:1], i_tap.valid};
    end
  end

  // PED shift and priors of the position, moved along so that the lanes
  // read them four cycles after they start. Each copy loads before the next
  // slot's tap overwrites the one ahead of it, and the prior copies sit
  // behind gates that open only for REs of prior jobs with a position here.
  // Their ungated flags zero the lane inputs of every other RE.
  localparam int unsigned PRI_COPY_N = 3;

  logic [PRI_COPY_N-1:0] pri_load;
  logic [PRI_COPY_N-1:0] pri_on_r;
  logic [PRI_COPY_N-1:0] pri_open;
  pos_pri_t [PRI_COPY_N-1:0] pri_in;
  pos_pri_t [PRI_COPY_N-1:0] pri_copy;
  lcw_psh_t [PRI_COPY_N-1:0] pshift_r;

  assign pri_load = {tap_d[4], tap_d[2], i_tap.valid};
  assign pri_open = {tap_d[4] && pri_on_r[1], tap_d[2] && pri_on_r[0], pri_nxt_on};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pri_on_r <= '0;
    end else begin
      if (pri_load[0]) begin
        pri_on_r[0] <= pri_nxt_on;
      end
      for (int unsigned c = 1; c < PRI_COPY_N; c++) begin
        if (pri_load[c]) begin
          pri_on_r[c] <= pri_on_r[c-1];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pri_load[0]) begin
      pshift_r[0] <= i_sb.pshift;
    end
    for (int unsigned c = 1; c < PRI_COPY_N; c++) begin
      if (pri_load[c]) begin
        pshift_r[c] <= pshift_r[c-1];
      end
    end
  end

  assign pri_in = {pri_copy[PRI_COPY_N-2:0], pri_nxt};

  for (genvar c = 0; c < PRI_COPY_N; c++) begin : g_pri_copy
    logic copy_clk;
    pos_pri_t copy_r;

    lcw_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (pri_open[c]),
        .i_test_en(i_test_en),
        .o_gclk   (copy_clk)
    );

    always_ff @(posedge copy_clk) begin
      if (pri_load[c]) begin
        copy_r <= pri_in[c];
      end
    end

    assign pri_copy[c] = copy_r;
  end

  logic [DIM_N-1:0][DIM_BIT_N-1:0] lane_neg;
  lcw_pen_t [DIM_N-1:0][DIM_BIT_N-1:0] lane_pen;

  assign lane_neg = pri_on_r[PRI_COPY_N-1] ? pri_copy[PRI_COPY_N-1].neg : '0;
  assign lane_pen = pri_on_r[PRI_COPY_N-1] ? pri_copy[PRI_COPY_N-1].pen : '0;

  // Shared products of R(k,k). A lane reads the levels three cycles after it
  // starts and the odd products four, so the multiplier takes R a cycle after
  // the slot registers and its odd products wait one more cycle. Every
  // register here is a plain pipeline stage, so the products come out the same
  // with the gates held open.
  localparam int unsigned READ_LVL = 3;
  localparam int unsigned ACT_N = READ_LVL + 1;

  if (1 + RMUL_LAT != READ_LVL) begin : g_rmul_lat_check
    $error("the product chain must match the cycle in which a lane reads the levels");
  end

  logic [ACT_N:1] act_r;
  logic rmul_open_r;
  logic rmul_clk;
  logic odd_clk;
  lcw_r_t rmul_in_r;
  lcw_rlvl_t rmul_lvl;
  lcw_rodd_t rmul_odd;
  lcw_rodd_t odd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r       <= '0;
      rmul_open_r <= 1'b0;
    end else begin
      act_r       <= {act_r[ACT_N-1:1], i_tap.valid && active_nxt};
      rmul_open_r <= (i_tap.valid && active_nxt) || (|act_r[RMUL_LAT:1]);
    end
  end

  lcw_clock_gate u_rmul_gate (
      .i_clk    (i_clk),
      .i_en     (rmul_open_r),
      .i_test_en(i_test_en),
      .o_gclk   (rmul_clk)
  );

  lcw_clock_gate u_odd_gate (
      .i_clk    (i_clk),
      .i_en     (act_r[ACT_N]),
      .i_test_en(i_test_en),
      .o_gclk   (odd_clk)
  );

  always_ff @(posedge rmul_clk) begin
    rmul_in_r <= r_diag_r;
  end

  lcw_rmul u_rmul (
      .i_clk  (rmul_clk),
      .i_rst_n(i_rst_n),
      .i_r    (rmul_in_r),
      .o_lvl  (rmul_lvl),
      .o_odd  (rmul_odd)
  );

  always_ff @(posedge odd_clk) begin
    odd_r <= rmul_odd;
  end

  // Lane valid and run lines. Lanes outside the slot window are dropped,
  // because after a flush the stage above still drains slots whose taps were
  // cleared. A lane runs its pipeline when it carries a candidate and the
  // stage has a position.
  logic [LANE_N-1:0] valid_in_r;
  logic [LANE_N-1:0] run_in_r;
  logic [WAIT_N:1][LANE_N-1:0] valid_r;
  logic [WAIT_N:0][LANE_N-1:0] valid_d;
  pos_t pos_d[LAT_LANE_POS+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_in_r <= '0;
      run_in_r   <= '0;
    end else begin
      for (int unsigned l = 0; l < LANE_N; l++) begin
        valid_in_r[l] <= i_lane[l].valid && window;
        run_in_r[l]   <= i_lane[l].valid && window && (i_tap.valid ? active_nxt : active_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_d[WAIT_N-1:0];
    end
  end

  assign valid_d  = {valid_r, valid_in_r};
  assign pos_d[0] = pos_r;

  for (genvar s = 1; s <= LAT_LANE_POS; s++) begin : g_pos
    always_ff @(posedge i_clk) begin
      pos_d[s] <= pos_d[s-1];
    end
  end

  // Lanes: input register, pipeline, and the candidate waiting beside it
  logic [LANE_N-1:0] pos_run;
  lcw_sym_t [LANE_N-1:0][DIM_N-1:0] pos_sym;
  lcw_met_t [LANE_N-1:0] pos_ped;
  cand_t [LANE_N-1:0] cand_upd;

  for (genvar l = 0; l < LANE_N; l++) begin : g_lane
    logic in_clk;
    cand_t in_r;
    cand_t [WAIT_N:0] cand_d;
    lcw_lane_t lane_nxt;
    lcw_lane_t lane_r;

    lcw_clock_gate u_in_gate (
        .i_clk    (i_clk),
        .i_en     (i_lane[l].valid),
        .i_test_en(i_test_en),
        .o_gclk   (in_clk)
    );

    always_ff @(posedge in_clk) begin
      in_r.sym    <= i_lane[l].sym;
      in_r.metric <= i_lane[l].metric;
    end

    assign cand_d[0] = in_r;

    // The lower stages keep no cancelled observation
    /* verilator lint_off PINCONNECTEMPTY */
    lcw_lane_pos u_lane_pos (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_test_en(i_test_en),
        .i_run    (run_in_r[l]),
        .i_z      (z_r),
        .i_r_row  (r_row_r),
        .i_sym    (cand_d[0].sym),
        .i_mod    (mod_r),
        .i_lvl    (rmul_lvl),
        .i_odd    (odd_r),
        .i_pshift (pshift_r[PRI_COPY_N-1]),
        .i_neg    (lane_neg),
        .i_pen    (lane_pen),
        .o_e      (),
        .o_sym    (pos_sym[l]),
        .o_ped    (pos_ped[l]),
        .o_run    (pos_run[l])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Write the sliced symbol and accumulate the metric
    always_comb begin
      cand_upd[l] = cand_d[LAT_LANE_POS];
      if (pos_run[l]) begin
        cand_upd[l].sym[pos_d[LAT_LANE_POS]] = pos_sym[l];
        cand_upd[l].metric = sat_add(cand_d[LAT_LANE_POS].metric, pos_ped[l]);
      end
    end

    // Wait stages 1 to 8 sit beside the pipeline, 9 holds the update, and 10 pads
    for (genvar s = 1; s <= WAIT_N; s++) begin : g_wait
      logic  wait_clk;
      cand_t wait_r;

      lcw_clock_gate u_gate (
          .i_clk    (i_clk),
          .i_en     (valid_d[s-1][l]),
          .i_test_en(i_test_en),
          .o_gclk   (wait_clk)
      );

      always_ff @(posedge wait_clk) begin
        wait_r <= (s == LAT_LANE_POS + 1) ? cand_upd[l] : cand_d[s-1];
      end

      assign cand_d[s] = wait_r;
    end

    // The output register runs on the free clock and loads zeros for a lane
    // without a candidate, because the gated wait stages keep stale data.
    always_comb begin
      lane_nxt = '0;
      if (valid_d[WAIT_N][l]) begin
        lane_nxt.valid  = 1'b1;
        lane_nxt.sym    = cand_d[WAIT_N].sym;
        lane_nxt.metric = cand_d[WAIT_N].metric;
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

  // Sideband store, read one cycle ahead of the output. The stage passes the
  // store's priors on as read, zeros included, so it needs no flag.
  /* verilator lint_off PINCONNECTEMPTY */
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
      .i_rd     (tap_d[SB_DELAY]),
      .o_sb     (o_sb),
      .o_apr_on (),
      .o_apr    (o_apr)
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Slots are at least one slot apart, which bounds the sideband store
  a_tap_spacing :
  assert property (i_tap.valid |=> !i_tap.valid ##1 !i_tap.valid);

  // A valid slot names one of the contexts
  a_tap_context :
  assert property (i_tap.valid |-> 32'(i_tap.ctx) < CTX_N);

  // The lanes read the priors and PED shift of their own slot in the three
  // cycles from the fifth after the tap, zeros for an RE without priors here
  a_pri_slot :
  assert property (tap_d[4] |=> lane_pen == $past(
      pri_nxt_on ? pri_nxt.pen : '0, 5
  ) && lane_neg == $past(
      pri_nxt_on ? pri_nxt.neg : '0, 5
  ) && pshift_r[PRI_COPY_N-1] == $past(
      i_sb.pshift, 5
  ) ##1 $stable(
      lane_pen
  ) [* 2]);

  // Prior copies open only for REs of prior jobs
  a_pri_job :
  assert property (pri_open[0] |-> desc.apr && active_nxt);

  // Candidates run only in the three phases of a slot
  a_lane_phase :
  assert property (|run_in_r |-> $past(window));

  // Reset history, so that a look back over the product chain never reads the state before reset
  logic [READ_LVL+1:1] settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= '0;
    end else begin
      settled_r <= {settled_r[READ_LVL:1], 1'b1};
    end
  end

  // The lanes read the products of their own slot's R(k,k)
  for (genvar j = 0; j < PAM_MAX / 2; j++) begin : g_product_checks
    if (j > 0) begin : g_lvl
      a_lvl_slot :
      assert property (settled_r[READ_LVL] && $past(
          |run_in_r, READ_LVL
      ) |-> rmul_lvl[j] == lcw_rprod_t'(2 * j) * lcw_rprod_t'($past(
          r_diag_r, READ_LVL
      )));
    end

    a_odd_slot :
    assert property (settled_r[READ_LVL+1] && $past(
        |run_in_r, READ_LVL + 1
    ) |-> odd_r[j] == lcw_rprod_t'(2 * j + 1) * lcw_rprod_t'($past(
        r_diag_r, READ_LVL + 1
    )));
  end

  for (genvar l = 0; l < LANE_N; l++) begin : g_lane_checks
    // Only lanes that carry a candidate run, and only when the stage has a position
    a_run_valid :
    assert property (pos_run[l] |-> valid_d[LAT_LANE_POS][l]);

    a_run_rule :
    assert property (run_in_r[l] == (valid_in_r[l] && active_r));

    // A wait stage whose gate was closed holds no candidate in the next cycle
    for (genvar s = 1; s <= WAIT_N; s++) begin : g_wait_checks
      a_wait_open :
      assert property (valid_d[s][l] |-> $past(valid_d[s-1][l]));
    end

    // A position adds to the metric and never takes from it
    a_metric_grows :
    assert property (pos_run[l] |-> cand_upd[l].metric >= g_lane[l].cand_d[LAT_LANE_POS].metric);

    a_in_open :
    assert property (valid_in_r[l] |-> $past(i_lane[l].valid));

    a_out_open :
    assert property (o_lane[l].valid |-> $past(valid_d[WAIT_N][l]));

    // Pass-through: a candidate that did not run leaves unchanged
    /* verilator lint_off TICKCOUNT */
    a_pass_through :
    assert property (o_lane[l].valid && !$past(
        run_in_r[l], LAT_LOWER - 1
    ) |-> o_lane[l] == $past(
        i_lane[l], LAT_LOWER
    ));

    c_pass_through :
    cover property (o_lane[l].valid && !$past(run_in_r[l], LAT_LOWER - 1));
    /* verilator lint_on TICKCOUNT */

    a_idle_zero :
    assert property (!o_lane[l].valid |-> o_lane[l] == '0);
  end
`endif

endmodule
