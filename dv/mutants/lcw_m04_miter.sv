// Miter of the channel receiver and its mutant m04 under the AXI4-Stream source rules
module lcw_m04_miter
  import lcw_pkg::*;
#(
    parameter int unsigned JOB_W = CTX_W + 2
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_flush,
    input logic                                 i_ch_tvalid,
    input logic      [CH_DATA_W-1:0]            i_ch_tdata,
    input logic      [CH_USER_W-1:0]            i_ch_tuser,
    input logic                                 i_ch_tlast,
    input lcw_desc_t [    CTX_N-1:0]            i_ctx,
    input logic      [   RING_N-1:0][CTX_W-1:0] i_ring,
    input logic      [    JOB_W-1:0]            i_job_tail,
    input logic                                 i_job_alloc,
    input logic      [    JOB_W-1:0]            i_rx_job,
    input logic                                 i_grp_ready
);

  typedef struct packed {
    logic             ch_tready;
    logic             grp_valid;
    logic             grp_valid_nxt;
    lcw_grp_t         grp;
    logic [JOB_W-1:0] grp_job;
    logic [JOB_W-1:0] job;
    logic [ERR_N-1:0] err_set;
    logic [TAG_W-1:0] err_tag;
  } ch_out_t;

  ch_out_t gold;
  ch_out_t mutant;

  lcw_align_ch #(
      .JOB_W(JOB_W)
  ) u_gold (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_ch_tvalid    (i_ch_tvalid),
      .o_ch_tready    (gold.ch_tready),
      .i_ch_tdata     (i_ch_tdata),
      .i_ch_tuser     (i_ch_tuser),
      .i_ch_tlast     (i_ch_tlast),
      .i_ctx          (i_ctx),
      .i_ring         (i_ring),
      .i_job_tail     (i_job_tail),
      .i_job_alloc    (i_job_alloc),
      .i_rx_job       (i_rx_job),
      .o_grp_valid    (gold.grp_valid),
      .o_grp_valid_nxt(gold.grp_valid_nxt),
      .i_grp_ready    (i_grp_ready),
      .o_grp          (gold.grp),
      .o_grp_job      (gold.grp_job),
      .o_job          (gold.job),
      .o_err_set      (gold.err_set),
      .o_err_tag      (gold.err_tag)
  );

  lcw_align_ch_mutant #(
      .JOB_W(JOB_W)
  ) u_mutant (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_ch_tvalid    (i_ch_tvalid),
      .o_ch_tready    (mutant.ch_tready),
      .i_ch_tdata     (i_ch_tdata),
      .i_ch_tuser     (i_ch_tuser),
      .i_ch_tlast     (i_ch_tlast),
      .i_ctx          (i_ctx),
      .i_ring         (i_ring),
      .i_job_tail     (i_job_tail),
      .i_job_alloc    (i_job_alloc),
      .i_rx_job       (i_rx_job),
      .o_grp_valid    (mutant.grp_valid),
      .o_grp_valid_nxt(mutant.grp_valid_nxt),
      .i_grp_ready    (i_grp_ready),
      .o_grp          (mutant.grp),
      .o_grp_job      (mutant.grp_job),
      .o_job          (mutant.job),
      .o_err_set      (mutant.err_set),
      .o_err_tag      (mutant.err_tag)
  );

  // The proof starts in reset
  /* verilator lint_off PROCASSINIT */
  logic started_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Source side: a beat offered and not taken, and its payload
  logic                 stall_r;
  logic [CH_DATA_W-1:0] tdata_r;
  logic [CH_USER_W-1:0] tuser_r;
  logic                 tlast_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_r <= 1'b0;
    end else begin
      stall_r <= i_ch_tvalid && !gold.ch_tready;
    end
    tdata_r <= i_ch_tdata;
    tuser_r <= i_ch_tuser;
    tlast_r <= i_ch_tlast;
  end

  // A start beat that the source must keep on the bus in this cycle
  logic start_held;
  assign start_held = stall_r && tuser_r[CH_USER_START];

  // Held channel beats of the two copies. Verilator stops with an internal fault when the whole
  // unpacked array is compared through a hierarchical name, so the beats are compared one by one.
  localparam int unsigned CHAN_BEATS = 2 * ANT_N / BEAT_ANT_N;

  logic beats_same;

  always_comb begin
    beats_same = 1'b1;
    for (int unsigned b = 0; b < CHAN_BEATS; b++) begin
      beats_same = beats_same && u_gold.beat_r[b] == u_mutant.beat_r[b];
    end
  end

  // Marks of passed tags and the flags that write them
  logic marks_same;

  assign marks_same = u_gold.u_tags.mark_r == u_mutant.u_tags.mark_r &&
      u_gold.in_order_r == u_mutant.in_order_r && u_gold.skip_start_r == u_mutant.skip_start_r &&
      u_gold.late_r == u_mutant.late_r;

  // Quiet bits of the two copies
  logic state_quiet_differs;
  logic pend_quiet_differs;
  assign state_quiet_differs = u_gold.state_r.quiet != u_mutant.state_r.quiet;
  assign pend_quiet_differs  = u_gold.pend_r.quiet != u_mutant.pend_r.quiet;

  // Environment. Both copies power up in the same state, and apart from the source rules every
  // input is free, so any descriptors, job queue and group backpressure are covered.
  m_start_in_reset :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  m_same_power_up :
  assume property (@(posedge i_clk) started_r || (
    u_gold.state_r == u_mutant.state_r && u_gold.pend_r == u_mutant.pend_r &&
    u_gold.act_r == u_mutant.act_r && u_gold.tready_r == u_mutant.tready_r &&
    u_gold.err_pend_r == u_mutant.err_pend_r && u_gold.tag_pend_r == u_mutant.tag_pend_r &&
    u_gold.out_valid_r == u_mutant.out_valid_r && u_gold.out_r == u_mutant.out_r &&
    u_gold.out_job_r == u_mutant.out_job_r && beats_same && marks_same));

  m_quiet_in_reset :
  assume property (@(posedge i_clk) i_rst_n || !i_ch_tvalid);

  // Every output equal in every cycle
  a_same_outputs :
  assert property (@(posedge i_clk) gold == mutant);

  // The withdraw task leaves out the rule that holds a beat, and with it the helper invariants,
  // to show that the outputs then differ
`ifndef LCW_SOURCE_WITHDRAWS
  m_held :
  assume property (@(posedge i_clk) !i_rst_n || !stall_r ||
    (i_ch_tvalid && i_ch_tdata == tdata_r && i_ch_tuser == tuser_r && i_ch_tlast == tlast_r));

  // Helper invariants. Every register but the quiet bits is equal, and the quiet bits differ only
  // while a start beat is held, which every decision that reads them rules out. A decision that
  // takes a beat writes the bit from equal values, so the copies agree again by the handshake.
  a_same_state :
  assert property (@(posedge i_clk) $countones(
      u_gold.state_r ^ u_mutant.state_r
  ) == int'(state_quiet_differs) && $countones(
      u_gold.pend_r ^ u_mutant.pend_r
  ) == int'(pend_quiet_differs));

  a_same_registers :
  assert property (@(posedge i_clk)
    u_gold.act_r == u_mutant.act_r && u_gold.tready_r == u_mutant.tready_r &&
    u_gold.err_pend_r == u_mutant.err_pend_r && u_gold.tag_pend_r == u_mutant.tag_pend_r &&
    u_gold.out_valid_r == u_mutant.out_valid_r && u_gold.out_r == u_mutant.out_r &&
    u_gold.out_job_r == u_mutant.out_job_r && beats_same && marks_same);

  // The receiver has three modes from reset on, and the fourth code would take a start beat as a
  // group beat
  a_mode_known :
  assert property (@(posedge i_clk) !started_r ||
    (u_gold.state_r.mode != 2'd3 && u_gold.pend_r.mode != 2'd3));

  // No decision is made while the ready is up, so a beat that a decision leaves is held
  a_no_decision_at_ready :
  assert property (@(posedge i_clk) !started_r || !u_gold.tready_r || !u_gold.decide);

  a_state_quiet :
  assert property (@(posedge i_clk) !state_quiet_differs || start_held);

  a_pend_quiet :
  assert property (@(posedge i_clk) !pend_quiet_differs || start_held || !u_gold.exec);

  a_pend_quiet_ready :
  assert property (@(posedge i_clk) !pend_quiet_differs || !u_gold.tready_r);
`endif

  // Reachability: the copies part and meet again
  c_quiet_differs :
  cover property (@(posedge i_clk) i_rst_n && state_quiet_differs);

  c_start_taken :
  cover property (@(posedge i_clk) i_rst_n && state_quiet_differs && i_ch_tvalid && gold.ch_tready);

endmodule
