// Channel receiver against its mutant, both behind one source that keeps the AXI4-Stream rules
// A beat offered while TREADY is low is stored and offered again, unchanged, until it is taken,
// and TVALID stays low in reset. Every output must match in every cycle.
module lcw_align_ch_miter
  import lcw_pkg::*;
#(
    parameter int unsigned JOB_W = 4
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_flush,
    input logic                                 i_src_valid,
    input logic      [CH_DATA_W-1:0]            i_src_data,
    input logic      [CH_USER_W-1:0]            i_src_user,
    input logic                                 i_src_last,
    input lcw_desc_t [    CTX_N-1:0]            i_ctx,
    input logic      [    CTX_N-1:0][CTX_W-1:0] i_ring,
    input logic      [    JOB_W-1:0]            i_job_tail,
    input logic                                 i_job_alloc,
    input logic      [    JOB_W-1:0]            i_rx_job,
    input logic                                 i_grp_ready
);

  typedef struct packed {
    logic [CH_DATA_W-1:0] data;
    logic [CH_USER_W-1:0] user;
    logic                 last;
  } beat_t;

  typedef struct packed {
    logic             ch_tready;
    logic             grp_valid;
    lcw_grp_t         grp;
    logic [JOB_W-1:0] grp_job;
    logic [JOB_W-1:0] job;
    logic [ERR_N-1:0] err_set;
    logic [TAG_W-1:0] err_tag;
  } side_t;

  // The proof starts in reset
  /* verilator lint_off PROCASSINIT */
  logic started_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Source
  logic  held_r;
  beat_t held_beat_r;
  beat_t beat;
  logic  ch_tvalid;
  side_t gold;
  side_t mutant;

  assign beat = held_r ? held_beat_r : '{data: i_src_data, user: i_src_user, last: i_src_last};
  assign ch_tvalid = i_rst_n && (held_r || i_src_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else begin
      held_r <= ch_tvalid && !gold.ch_tready;
    end
  end

  always_ff @(posedge i_clk) begin
    held_beat_r <= beat;
  end

  lcw_align_ch #(
      .JOB_W(JOB_W)
  ) u_gold (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_ch_tvalid(ch_tvalid),
      .o_ch_tready(gold.ch_tready),
      .i_ch_tdata (beat.data),
      .i_ch_tuser (beat.user),
      .i_ch_tlast (beat.last),
      .i_ctx      (i_ctx),
      .i_ring     (i_ring),
      .i_job_tail (i_job_tail),
      .i_job_alloc(i_job_alloc),
      .i_rx_job   (i_rx_job),
      .o_grp_valid(gold.grp_valid),
      .i_grp_ready(i_grp_ready),
      .o_grp      (gold.grp),
      .o_grp_job  (gold.grp_job),
      .o_job      (gold.job),
      .o_err_set  (gold.err_set),
      .o_err_tag  (gold.err_tag)
  );

  lcw_align_ch_mutant #(
      .JOB_W(JOB_W)
  ) u_mutant (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_ch_tvalid(ch_tvalid),
      .o_ch_tready(mutant.ch_tready),
      .i_ch_tdata (beat.data),
      .i_ch_tuser (beat.user),
      .i_ch_tlast (beat.last),
      .i_ctx      (i_ctx),
      .i_ring     (i_ring),
      .i_job_tail (i_job_tail),
      .i_job_alloc(i_job_alloc),
      .i_rx_job   (i_rx_job),
      .o_grp_valid(mutant.grp_valid),
      .i_grp_ready(i_grp_ready),
      .o_grp      (mutant.grp),
      .o_grp_job  (mutant.grp_job),
      .o_job      (mutant.job),
      .o_err_set  (mutant.err_set),
      .o_err_tag  (mutant.err_tag)
  );

  m_start_in_reset :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  a_control_same :
  assert property (@(posedge i_clk) !started_r ||
    (gold.ch_tready == mutant.ch_tready && gold.grp_valid == mutant.grp_valid &&
     gold.job == mutant.job && gold.err_set == mutant.err_set));

  a_group_same :
  assert property (@(posedge i_clk) !started_r || !gold.grp_valid ||
    (gold.grp == mutant.grp && gold.grp_job == mutant.grp_job));

  a_error_tag_same :
  assert property (@(posedge i_clk) !started_r || gold.err_set == '0 || gold.err_tag == mutant.err_tag);

endmodule
