// Miter of the RX receiver and its mutant m43, with the controller that turns admissions into taps
module lcw_m43_align_miter
  import lcw_pkg::*;
#(
    parameter int unsigned JOB_W = CTX_W + 2
) (
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic                                     i_flush,
    input logic                                     i_rx_tvalid,
    input logic         [ RX_DATA_W-1:0]            i_rx_tdata,
    input logic         [ RX_USER_W-1:0]            i_rx_tuser,
    input logic                                     i_rx_tlast,
    input lcw_desc_t    [     CTX_N-1:0]            i_ctx,
    input logic         [     CTX_N-1:0]            i_ctx_active,
    input logic         [    RING_N-1:0][CTX_W-1:0] i_ring,
    input logic         [     JOB_W-1:0]            i_job_tail,
    input logic                                     i_job_alloc,
    input logic         [     CTX_W-1:0]            i_alloc_ctx,
    input logic                                     i_rec_valid,
    input logic         [     JOB_W-1:0]            i_rec_job,
    input logic                                     i_rec_err,
    input logic         [ REC_PTR_W-1:0]            i_rec_seq,
    input logic         [ REC_PTR_W-1:0]            i_rec_loaded,
    input logic         [LLR_BEAT_N-1:0]            i_credit_ok,
    input logic                                     i_apr_valid,
    input logic         [     JOB_W-1:0]            i_apr_job,
    input logic                                     i_apr_err,
    input lcw_apr_grp_t                             i_apr_grp,
    input logic                                     i_desc_valid,
    input lcw_desc_t                                i_desc,
    input logic                                     i_credit_return,
    input logic         [  CREDIT_W-1:0]            i_buf_free,
    input logic                                     i_llr_stall,
    input logic                                     i_grp_written,
    input logic         [     CTX_W-1:0]            i_grp_written_ctx,
    input logic                                     i_grp_written_last
);

  typedef struct packed {
    logic             rx_tready;
    logic             rec_pop;
    logic             rec_skip;
    logic             apr_pop;
    lcw_slot_t        adm;
    lcw_apr_grp_t     adm_apr;
    logic [JOB_W-1:0] job;
    logic [ERR_N-1:0] err_set;
    logic [TAG_W-1:0] err_tag;
  } rx_out_t;

  typedef lcw_y_t [ANT_N-1:0][DIM_N-1:0] y_vec_t;

  rx_out_t gold;
  rx_out_t mutant;
  y_vec_t  gold_y;
  y_vec_t  mutant_y;

  lcw_align_rx #(
      .JOB_W(JOB_W)
  ) u_gold (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_rx_tvalid (i_rx_tvalid),
      .o_rx_tready (gold.rx_tready),
      .i_rx_tdata  (i_rx_tdata),
      .i_rx_tuser  (i_rx_tuser),
      .i_rx_tlast  (i_rx_tlast),
      .i_ctx       (i_ctx),
      .i_ctx_active(i_ctx_active),
      .i_ring      (i_ring),
      .i_job_tail  (i_job_tail),
      .i_job_alloc (i_job_alloc),
      .i_alloc_ctx (i_alloc_ctx),
      .i_rec_valid (i_rec_valid),
      .i_rec_job   (i_rec_job),
      .i_rec_err   (i_rec_err),
      .i_rec_seq   (i_rec_seq),
      .i_rec_loaded(i_rec_loaded),
      .o_rec_pop   (gold.rec_pop),
      .o_rec_skip  (gold.rec_skip),
      .i_credit_ok (i_credit_ok),
      .i_apr_valid (i_apr_valid),
      .i_apr_job   (i_apr_job),
      .i_apr_err   (i_apr_err),
      .i_apr_grp   (i_apr_grp),
      .o_apr_pop   (gold.apr_pop),
      .o_adm       (gold.adm),
      .o_adm_y     (gold_y),
      .o_adm_apr   (gold.adm_apr),
      .o_job       (gold.job),
      .o_err_set   (gold.err_set),
      .o_err_tag   (gold.err_tag)
  );

  lcw_align_rx_mutant #(
      .JOB_W(JOB_W)
  ) u_mutant (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_rx_tvalid (i_rx_tvalid),
      .o_rx_tready (mutant.rx_tready),
      .i_rx_tdata  (i_rx_tdata),
      .i_rx_tuser  (i_rx_tuser),
      .i_rx_tlast  (i_rx_tlast),
      .i_ctx       (i_ctx),
      .i_ctx_active(i_ctx_active),
      .i_ring      (i_ring),
      .i_job_tail  (i_job_tail),
      .i_job_alloc (i_job_alloc),
      .i_alloc_ctx (i_alloc_ctx),
      .i_rec_valid (i_rec_valid),
      .i_rec_job   (i_rec_job),
      .i_rec_err   (i_rec_err),
      .i_rec_seq   (i_rec_seq),
      .i_rec_loaded(i_rec_loaded),
      .o_rec_pop   (mutant.rec_pop),
      .o_rec_skip  (mutant.rec_skip),
      .i_credit_ok (i_credit_ok),
      .i_apr_valid (i_apr_valid),
      .i_apr_job   (i_apr_job),
      .i_apr_err   (i_apr_err),
      .i_apr_grp   (i_apr_grp),
      .o_apr_pop   (mutant.apr_pop),
      .o_adm       (mutant.adm),
      .o_adm_y     (mutant_y),
      .o_adm_apr   (mutant.adm_apr),
      .o_job       (mutant.job),
      .o_err_set   (mutant.err_set),
      .o_err_tag   (mutant.err_tag)
  );

  // The controller as the block instantiates it, fed by the unchanged receiver. Its other inputs
  // and the receiver's are free, so the loop through the contexts and credits is cut, and only
  // the rotation unit's tap and the valid line are read.
  // verilator lint_off UNUSEDSIGNAL
  lcw_desc_t [     CTX_N-1:0] ctrl_ctx;
  logic      [     CTX_N-1:0] ctrl_ctx_active;
  logic                       ctrl_alloc_valid;
  logic      [     CTX_W-1:0] ctrl_alloc_ctx;
  logic      [ CTX_CNT_W-1:0] ctrl_ctx_used;
  logic                       ctrl_busy;
  logic                       ctrl_desc_ready;
  logic      [LLR_BEAT_N-1:0] ctrl_credit_ok;
  lcw_slot_t                  tap_rot;
  lcw_slot_t                  tap_top;
  lcw_slot_t [           2:0] tap_low;
  lcw_slot_t                  tap_chyp;
  lcw_slot_t                  tap_llr;
  logic                       ctrl_job_done;
  logic      [     TAG_W-1:0] ctrl_job_done_tag;
  // verilator lint_on UNUSEDSIGNAL

  lcw_ctrl #(
      .TAP_LLR(OFS_LLR - 1)
  ) u_ctrl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_desc_valid      (i_desc_valid),
      .i_desc            (i_desc),
      .o_desc_ready      (ctrl_desc_ready),
      .i_flush           (i_flush),
      .o_ctx             (ctrl_ctx),
      .o_ctx_active      (ctrl_ctx_active),
      .o_alloc_valid     (ctrl_alloc_valid),
      .o_alloc_ctx       (ctrl_alloc_ctx),
      .o_ctx_used        (ctrl_ctx_used),
      .o_busy            (ctrl_busy),
      .i_adm             (gold.adm),
      .o_credit_ok       (ctrl_credit_ok),
      .i_credit_return   (i_credit_return),
      .i_buf_free        (i_buf_free),
      .i_llr_stall       (i_llr_stall),
      .o_tap_rot         (tap_rot),
      .o_tap_top         (tap_top),
      .o_tap_low         (tap_low),
      .o_tap_chyp        (tap_chyp),
      .o_tap_llr         (tap_llr),
      .i_grp_written     (i_grp_written),
      .i_grp_written_ctx (i_grp_written_ctx),
      .i_grp_written_last(i_grp_written_last),
      .o_job_done        (ctrl_job_done),
      .o_job_done_tag    (ctrl_job_done_tag)
  );

  // The proof starts at power-up
  /* verilator lint_off PROCASSINIT */
  logic started_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Register groups of the two copies
  logic control_same;
  logic data_same;
  logic y_hold_differs;
  logic [OFS_ROT-1:0] y_differs;

  assign control_same = u_gold.state_r == u_mutant.state_r && u_gold.pend_r == u_mutant.pend_r &&
      u_gold.act_r == u_mutant.act_r && u_gold.tready_r == u_mutant.tready_r &&
      u_gold.slot_pend_r == u_mutant.slot_pend_r && u_gold.err_pend_r == u_mutant.err_pend_r &&
      u_gold.tag_pend_r == u_mutant.tag_pend_r && u_gold.pop_pend_r == u_mutant.pop_pend_r &&
      u_gold.drop_hold_pend_r == u_mutant.drop_hold_pend_r && u_gold.o_adm == u_mutant.o_adm &&
      u_gold.apr_pend_r == u_mutant.apr_pend_r &&
      u_gold.o_rec_skip == u_mutant.o_rec_skip && u_gold.hold_valid_r == u_mutant.hold_valid_r &&
      u_gold.hold_ready_r == u_mutant.hold_ready_r && u_gold.grid_r == u_mutant.grid_r &&
      u_gold.late_pend_r == u_mutant.late_pend_r && u_gold.pass_pend_r == u_mutant.pass_pend_r &&
      u_gold.pass_mark_pend_r == u_mutant.pass_mark_pend_r;

  assign data_same = u_gold.beats_r == u_mutant.beats_r &&
      u_gold.hold_data_r == u_mutant.hold_data_r && u_gold.hold_user_r == u_mutant.hold_user_r &&
      u_gold.hold_last_r == u_mutant.hold_last_r && u_gold.apr_r == u_mutant.apr_r &&
      u_gold.u_marks.mark_r == u_mutant.u_marks.mark_r &&
      u_gold.beat_tag_pend_r == u_mutant.beat_tag_pend_r;

  assign y_hold_differs = u_gold.y_hold_pend_r != u_mutant.y_hold_pend_r;

  always_comb begin
    for (int unsigned s = 0; s < OFS_ROT; s++) begin
      y_differs[s] = u_gold.y_r[s] != u_mutant.y_r[s];
    end
  end

  // Environment. Both copies power up in the same state, and every input is free from then on,
  // resets and flushes included.
  m_same_power_up :
  assume property (@(posedge i_clk) started_r ||
    (control_same && data_same && !y_hold_differs && y_differs == '0));

  // Every output but the vector equal in every cycle, and the vector equal whenever the
  // rotation unit's tap reads it
  a_same_outputs :
  assert property (@(posedge i_clk) gold == mutant);

`ifdef LCW_READ_ALWAYS
  a_same_vector :
  assert property (@(posedge i_clk) gold_y == mutant_y);
`else
  a_same_vector_at_tap :
  assert property (@(posedge i_clk) !tap_rot.valid || gold_y == mutant_y);

  // Helper invariants. Only the vector's hold select and its delay line may differ. The select
  // differs only with the registers it came out of reset with, so no slot is pending, and a
  // difference then moves down the delay line one stage ahead of the valid line, in step with a
  // slot that no admission filled.
  a_same_registers :
  assert property (@(posedge i_clk) control_same && data_same);

  a_hold_select_no_slot :
  assert property (@(posedge i_clk) !y_hold_differs || !u_gold.slot_pend_r.valid);

  a_vector_no_admission :
  assert property (@(posedge i_clk) !y_differs[0] || !u_gold.o_adm.valid);

  for (genvar s = 1; s < OFS_ROT; s++) begin : g_line
    a_vector_line_empty :
    assert property (@(posedge i_clk) !y_differs[s] || !u_ctrl.line_r[s-1]);
  end
`endif

  // Reachability: the vectors part after a reset or flush, and a tap reads the vector later
  /* verilator lint_off PROCASSINIT */
  logic parted_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    if (started_r && gold_y != mutant_y) begin
      parted_r <= 1'b1;
    end
  end

  c_vector_differs :
  cover property (@(posedge i_clk) started_r && gold_y != mutant_y);

  c_tap_after_parting :
  cover property (@(posedge i_clk) parted_r && tap_rot.valid);

endmodule
