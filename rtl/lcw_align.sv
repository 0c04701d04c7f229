// Input aligner: the three stream receivers, the job queue and the record queue
//
// Committed jobs enter one ring in commit order, and the RX and channel receivers each keep
// their own position in it, so the channel stream can run jobs ahead of the RX stream. The prior
// receiver keeps a ring of prior jobs alone, and the RX side takes a prior group from its buffer
// at admission. Every group sent to the QR unit leaves an entry in the record queue (its job and
// error flag); the RX side takes a group's record from the queue head, which also gives the
// record sequence number.
module lcw_align
  import lcw_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_flush,
    input  logic                                     i_rx_tvalid,
    output logic                                     o_rx_tready,
    input  logic         [ RX_DATA_W-1:0]            i_rx_tdata,
    input  logic         [ RX_USER_W-1:0]            i_rx_tuser,
    input  logic                                     i_rx_tlast,
    input  logic                                     i_ch_tvalid,
    output logic                                     o_ch_tready,
    input  logic         [ CH_DATA_W-1:0]            i_ch_tdata,
    input  logic         [ CH_USER_W-1:0]            i_ch_tuser,
    input  logic                                     i_ch_tlast,
    input  logic                                     i_apr_tvalid,
    output logic                                     o_apr_tready,
    input  logic         [APR_DATA_W-1:0]            i_apr_tdata,
    input  logic         [APR_USER_W-1:0]            i_apr_tuser,
    input  logic                                     i_apr_tlast,
    input  lcw_desc_t    [     CTX_N-1:0]            i_ctx,
    input  logic         [     CTX_N-1:0]            i_ctx_active,
    input  logic                                     i_alloc_valid,
    input  logic         [     CTX_W-1:0]            i_alloc_ctx,
    output logic                                     o_grp_valid,
    input  logic                                     i_grp_ready,
    output lcw_grp_t                                 o_grp,
    input  logic         [ REC_PTR_W-1:0]            i_rec_loaded,
    output logic                                     o_rec_skip,
    input  logic         [LLR_BEAT_N-1:0]            i_credit_ok,
    output lcw_slot_t                                o_adm,
    output lcw_y_t       [     ANT_N-1:0][DIM_N-1:0] o_adm_y,
    output lcw_apr_grp_t                             o_adm_apr,
    output logic         [     ERR_N-1:0]            o_err_set,
    output logic         [     TAG_W-1:0]            o_err_tag
);

  // Job sequence numbers wrap at more than twice the CTX_N + 1 jobs queued at once, so that an
  // age compare never mistakes a later job for an earlier one
  localparam int unsigned JOB_W = CTX_W + 2;
  localparam int unsigned RING_W = CTX_W;

  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic             err;
  } rec_entry_t;

  // Job ring
  logic         [   RING_N-1:0][CTX_W-1:0] ring_r;
  logic         [    JOB_W-1:0]            job_tail_r;

  // Record queue
  rec_entry_t   [    REC_N-1:0]            rec_q_r;
  logic         [REC_PTR_W-1:0]            rec_wr_r;
  logic         [REC_PTR_W-1:0]            rec_rd_r;
  logic         [REC_PTR_W-1:0]            rec_wr_nxt;
  logic         [REC_PTR_W-1:0]            rec_rd_nxt;
  logic                                    rec_valid;
  logic                                    rec_full;
  logic                                    rec_pop;
  logic                                    rec_push;
  rec_entry_t                              rec_head;

  // Group output
  logic                                    grp_valid_r;
  logic                                    ch_grp_valid;
  logic                                    ch_grp_valid_nxt;

  // Receivers
  logic         [    JOB_W-1:0]            ch_grp_job;
  logic         [    JOB_W-1:0]            rx_job;
  logic         [    JOB_W-1:0]            ch_job;
  logic         [    ERR_N-1:0]            rx_err;
  logic         [    TAG_W-1:0]            rx_err_tag;
  logic         [    ERR_N-1:0]            ch_err;
  logic         [    TAG_W-1:0]            ch_err_tag;
  logic         [    ERR_N-1:0]            apr_err;
  logic         [    TAG_W-1:0]            apr_err_tag;
  logic         [    ERR_N-1:0]            err_set_r;

  // Prior buffer head
  logic                                    apr_valid;
  logic         [    JOB_W-1:0]            apr_job;
  logic                                    apr_grp_err;
  lcw_apr_grp_t                            apr_grp;
  logic                                    apr_pop;
  logic         [    TAG_W-1:0]            err_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      job_tail_r <= '0;
      ring_r     <= '0;
    end else if (i_alloc_valid) begin
      job_tail_r                     <= job_tail_r + 1'b1;
      ring_r[job_tail_r[RING_W-1:0]] <= i_alloc_ctx;
    end
  end

  // Record queue, one entry per group the QR unit has taken. A group is
  // offered only while the queue has room for it, and the valid is formed
  // from next-cycle values so that it leaves from a register.
  assign rec_full   = (rec_wr_r - rec_rd_r) == REC_PTR_W'(REC_N);
  assign rec_valid  = (rec_wr_r != rec_rd_r);
  assign rec_head   = rec_q_r[rec_rd_r[REC_PTR_W-2:0]];
  assign rec_push   = grp_valid_r && i_grp_ready;
  assign rec_wr_nxt = rec_wr_r + REC_PTR_W'(rec_push);
  assign rec_rd_nxt = rec_rd_r + REC_PTR_W'(rec_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rec_wr_r    <= '0;
      rec_rd_r    <= '0;
      grp_valid_r <= 1'b0;
    end else begin
      rec_wr_r    <= rec_wr_nxt;
      rec_rd_r    <= rec_rd_nxt;
      grp_valid_r <= ch_grp_valid_nxt && (rec_wr_nxt - rec_rd_nxt) != REC_PTR_W'(REC_N);
    end
  end

  assign o_grp_valid = grp_valid_r;

  always_ff @(posedge i_clk) begin
    if (rec_push) begin
      rec_q_r[rec_wr_r[REC_PTR_W-2:0]] <= '{job: ch_grp_job, err: o_grp.err};
    end
  end

  lcw_align_rx #(
      .JOB_W(JOB_W)
  ) u_rx (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_rx_tvalid (i_rx_tvalid),
      .o_rx_tready (o_rx_tready),
      .i_rx_tdata  (i_rx_tdata),
      .i_rx_tuser  (i_rx_tuser),
      .i_rx_tlast  (i_rx_tlast),
      .i_ctx       (i_ctx),
      .i_ctx_active(i_ctx_active),
      .i_ring      (ring_r),
      .i_job_tail  (job_tail_r),
      .i_job_alloc (i_alloc_valid),
      .i_alloc_ctx (i_alloc_ctx),
      .i_rec_valid (rec_valid),
      .i_rec_job   (rec_head.job),
      .i_rec_err   (rec_head.err),
      .i_rec_seq   (rec_rd_r),
      .i_rec_loaded(i_rec_loaded),
      .o_rec_pop   (rec_pop),
      .o_rec_skip  (o_rec_skip),
      .i_credit_ok (i_credit_ok),
      .i_apr_valid (apr_valid),
      .i_apr_job   (apr_job),
      .i_apr_err   (apr_grp_err),
      .i_apr_grp   (apr_grp),
      .o_apr_pop   (apr_pop),
      .o_adm       (o_adm),
      .o_adm_y     (o_adm_y),
      .o_adm_apr   (o_adm_apr),
      .o_job       (rx_job),
      .o_err_set   (rx_err),
      .o_err_tag   (rx_err_tag)
  );

  lcw_align_ch #(
      .JOB_W(JOB_W)
  ) u_ch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_ch_tvalid    (i_ch_tvalid),
      .o_ch_tready    (o_ch_tready),
      .i_ch_tdata     (i_ch_tdata),
      .i_ch_tuser     (i_ch_tuser),
      .i_ch_tlast     (i_ch_tlast),
      .i_ctx          (i_ctx),
      .i_ring         (ring_r),
      .i_job_tail     (job_tail_r),
      .i_job_alloc    (i_alloc_valid),
      .i_rx_job       (rx_job),
      .o_grp_valid    (ch_grp_valid),
      .o_grp_valid_nxt(ch_grp_valid_nxt),
      .i_grp_ready    (rec_push),
      .o_grp          (o_grp),
      .o_grp_job      (ch_grp_job),
      .o_job          (ch_job),
      .o_err_set      (ch_err),
      .o_err_tag      (ch_err_tag)
  );

  lcw_align_apr #(
      .JOB_W(JOB_W)
  ) u_apr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_apr_tvalid(i_apr_tvalid),
      .o_apr_tready(o_apr_tready),
      .i_apr_tdata (i_apr_tdata),
      .i_apr_tuser (i_apr_tuser),
      .i_apr_tlast (i_apr_tlast),
      .i_ctx       (i_ctx),
      .i_job_tail  (job_tail_r),
      .i_job_alloc (i_alloc_valid),
      .i_alloc_ctx (i_alloc_ctx),
      .i_rx_job    (rx_job),
      .o_grp_valid (apr_valid),
      .o_grp_job   (apr_job),
      .o_grp_err   (apr_grp_err),
      .o_grp       (apr_grp),
      .i_grp_pop   (apr_pop),
      .o_err_set   (apr_err),
      .o_err_tag   (apr_err_tag)
  );

  // Errors of the inputs in one cycle: the tag of the lowest bit's job. The prior input's bits
  // are above every other.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      err_set_r <= '0;
      err_tag_r <= '0;
    end else begin
      err_set_r <= rx_err | ch_err | apr_err;
      if (rx_err[ERR_RX_START:ERR_RX_SHORT] != '0 || (rx_err != '0 && ch_err == '0)) begin
        err_tag_r <= rx_err_tag;
      end else if (ch_err != '0) begin
        err_tag_r <= ch_err_tag;
      end else if (apr_err != '0) begin
        err_tag_r <= apr_err_tag;
      end
    end
  end

  assign o_err_set = err_set_r;
  assign o_err_tag = err_tag_r;

`ifndef SYNTHESIS
  // Every context number taken in or sent on names a context
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> 32'(i_alloc_ctx) < CTX_N);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grp_valid |-> 32'(o_grp.ctx) < CTX_N);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_adm.valid |-> 32'(o_adm.ctx) < CTX_N);

  // The ring holds every job that one of the inputs has not started
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (job_tail_r - rx_job) <= JOB_W'(CTX_N));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (job_tail_r - ch_job) <= JOB_W'(CTX_N + 1));

  // The RX side never starts a job before the channel side
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (ch_job - rx_job) <= JOB_W'(CTX_N) || (rx_job - ch_job) == JOB_W'(1));

  // Record queue bounds, and a group offered exactly when the receiver holds
  // one and the queue has room
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !(rec_pop && !rec_valid));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !(rec_push && rec_full));
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      grp_valid_r == (ch_grp_valid && !rec_full));

  // Error bits of the inputs never overlap
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rx_err & ch_err) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((rx_err | ch_err) & apr_err) == '0);
`endif

endmodule
