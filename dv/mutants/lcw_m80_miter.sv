// Miter of the channel receiver and its mutant m80
module lcw_m80_miter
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

  // Held channel beats of the two copies, compared one by one as in the m04 miter
  localparam int unsigned CHAN_BEATS = 2 * ANT_N / BEAT_ANT_N;

  logic beats_same;

  always_comb begin
    beats_same = 1'b1;
    for (int unsigned b = 0; b < CHAN_BEATS; b++) begin
      beats_same = beats_same && u_gold.beat_r[b] == u_mutant.beat_r[b];
    end
  end

  // Every register but the late-start bit
  logic others_same;
  logic late_differs;

  assign others_same = u_gold.state_r == u_mutant.state_r && u_gold.pend_r == u_mutant.pend_r &&
      u_gold.act_r == u_mutant.act_r && u_gold.tready_r == u_mutant.tready_r &&
      u_gold.err_pend_r == u_mutant.err_pend_r && u_gold.tag_pend_r == u_mutant.tag_pend_r &&
      u_gold.out_valid_r == u_mutant.out_valid_r && u_gold.out_r == u_mutant.out_r &&
      u_gold.out_job_r == u_mutant.out_job_r && beats_same &&
      u_gold.u_tags.mark_r == u_mutant.u_tags.mark_r && u_gold.in_order_r == u_mutant.in_order_r &&
      u_gold.skip_start_r == u_mutant.skip_start_r;
  assign late_differs = u_gold.late_r != u_mutant.late_r;

  // Environment. Both copies power up in the same state, and every input is free from then on,
  // resets and flushes included.
  m_start_in_reset :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  m_same_power_up :
  assume property (@(posedge i_clk) started_r || (others_same && !late_differs));

  // Every output equal in every cycle
  a_same_outputs :
  assert property (@(posedge i_clk) gold == mutant);

  // Supporting invariants. The late-start bit differs only in the cycle after a reset or flush cycle,
  // when no action is pending (act_r holds ACT_NONE, code 0) and the ready is low, so nothing
  // executes and its one reader, the mark clear, is idle.
  a_same_registers :
  assert property (@(posedge i_clk) others_same);

  a_late_idle :
  assert property (@(posedge i_clk) !late_differs || (u_gold.act_r == 2'd0 && !u_gold.tready_r));

  // Reachability: the bits part after a reset or flush, and a late start clears its mark later
  c_late_differs :
  cover property (@(posedge i_clk) i_rst_n && !i_flush && started_r && late_differs);

  c_late_clear :
  cover property (@(posedge i_clk) i_rst_n && started_r && u_gold.late_clear);

endmodule
