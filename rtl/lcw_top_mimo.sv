// Longclaw-MIMO soft-output 4x4 MIMO detector
module lcw_top_mimo
  import lcw_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_test_en,
    // AXI4-Lite host port
    input  logic                     i_s_axil_awvalid,
    output logic                     o_s_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic                     i_s_axil_wvalid,
    output logic                     o_s_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] i_s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] i_s_axil_wstrb,
    output logic                     o_s_axil_bvalid,
    input  logic                     i_s_axil_bready,
    output logic [              1:0] o_s_axil_bresp,
    input  logic                     i_s_axil_arvalid,
    output logic                     o_s_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] i_s_axil_araddr,
    output logic                     o_s_axil_rvalid,
    input  logic                     i_s_axil_rready,
    output logic [  AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic [              1:0] o_s_axil_rresp,
    // Received vectors
    input  logic                     i_rx_tvalid,
    output logic                     o_rx_tready,
    input  logic [    RX_DATA_W-1:0] i_rx_tdata,
    input  logic [    RX_USER_W-1:0] i_rx_tuser,
    input  logic                     i_rx_tlast,
    // Channel groups
    input  logic                     i_ch_tvalid,
    output logic                     o_ch_tready,
    input  logic [    CH_DATA_W-1:0] i_ch_tdata,
    input  logic [    CH_USER_W-1:0] i_ch_tuser,
    input  logic                     i_ch_tlast,
    // A priori LLR groups
    input  logic                     i_apr_tvalid,
    output logic                     o_apr_tready,
    input  logic [   APR_DATA_W-1:0] i_apr_tdata,
    input  logic [   APR_USER_W-1:0] i_apr_tuser,
    input  logic                     i_apr_tlast,
    // LLR groups
    output logic                     o_llr_tvalid,
    input  logic                     i_llr_tready,
    output logic [   LLR_DATA_W-1:0] o_llr_tdata,
    output logic [   LLR_KEEP_W-1:0] o_llr_tkeep,
    output logic [   LLR_USER_W-1:0] o_llr_tuser,
    output logic                     o_llr_tlast,
    // Interrupt
    output logic                     o_irq
);

  // Descriptor handoff and flush
  logic                                        desc_valid;
  lcw_desc_t                                   desc;
  logic                                        desc_ready;
  logic                                        flush;

  // Contexts
  lcw_desc_t    [       CTX_N-1:0]             ctx;
  logic         [       CTX_N-1:0]             ctx_active;
  logic                                        alloc_valid;
  logic         [       CTX_W-1:0]             alloc_ctx;
  logic         [   CTX_CNT_W-1:0]             ctx_used;
  logic                                        busy;
  logic                                        job_done;
  logic         [       TAG_W-1:0]             job_done_tag;

  // Errors
  logic         [       ERR_N-1:0]             err_set;
  logic         [       TAG_W-1:0]             err_tag;

  // Channel groups and factorization records
  logic                                        grp_valid;
  logic                                        grp_ready;
  lcw_grp_t                                    grp;
  logic         [   REC_PTR_W-1:0]             rec_wr;
  logic         [   REC_PTR_W-1:0]             rec_rd;
  logic         [   REC_PTR_W-1:0]             rec_loaded;
  logic                                        rec_skip;
  logic                                        st_free;
  logic                                        st_rd_en;
  logic         [STORE_ADDR_W-1:0]             st_rd_addr;
  logic                                        st_rd_valid;
  logic         [      WORD_W-1:0]             st_rd_data;

  // Admission, credits and the slot line
  lcw_slot_t                                   adm;
  lcw_y_t       [       ANT_N-1:0][ DIM_N-1:0] adm_y;
  logic         [  LLR_BEAT_N-1:0]             credit_ok;
  logic                                        credit_return;
  logic         [    CREDIT_W-1:0]             buf_free;
  logic                                        llr_stall;
  lcw_slot_t                                   tap_rot;
  lcw_slot_t                                   tap_top;
  lcw_slot_t    [             2:0]             tap_low;
  lcw_slot_t                                   tap_chyp;
  lcw_slot_t                                   tap_llr;
  lcw_slot_t                                   tap_pack;
  logic                                        grp_written;
  logic         [       CTX_W-1:0]             grp_written_ctx;
  logic                                        grp_written_last;

  // Detection datapath
  lcw_sb_t                                     sb_rot;
  lcw_sb_t                                     sb_top;
  lcw_sb_t      [             2:0]             sb_low;
  lcw_sb_t                                     sb_chyp;
  lcw_lane_t    [      LANE_N-1:0]             lane_top;
  lcw_lane_t    [             2:0][LANE_N-1:0] lane_low;
  lcw_soft_t                                   chyp_soft;
  lcw_llrs_t                                   llrs;

  // Prior groups and converted priors
  lcw_apr_grp_t                                adm_apr;
  lcw_apr_t                                    apr_rot;
  lcw_apr_t                                    apr_top;
  lcw_apr_t     [             2:0]             apr_low;
  lcw_apr_t                                    apr_chyp;

  lcw_regs u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_awvalid     (i_s_axil_awvalid),
      .o_awready     (o_s_axil_awready),
      .i_awaddr      (i_s_axil_awaddr),
      .i_wvalid      (i_s_axil_wvalid),
      .o_wready      (o_s_axil_wready),
      .i_wdata       (i_s_axil_wdata),
      .i_wstrb       (i_s_axil_wstrb),
      .o_bvalid      (o_s_axil_bvalid),
      .i_bready      (i_s_axil_bready),
      .o_bresp       (o_s_axil_bresp),
      .i_arvalid     (i_s_axil_arvalid),
      .o_arready     (o_s_axil_arready),
      .i_araddr      (i_s_axil_araddr),
      .o_rvalid      (o_s_axil_rvalid),
      .i_rready      (i_s_axil_rready),
      .o_rdata       (o_s_axil_rdata),
      .o_rresp       (o_s_axil_rresp),
      .o_desc_valid  (desc_valid),
      .o_desc        (desc),
      .i_desc_ready  (desc_ready),
      .o_flush       (flush),
      .i_job_done    (job_done),
      .i_job_done_tag(job_done_tag),
      .i_err_set     (err_set),
      .i_err_tag     (err_tag),
      .i_ctx_used    (ctx_used),
      .i_busy        (busy),
      .o_irq         (o_irq)
  );

  // The LLR unit registers its tap, so it takes it a cycle early
  lcw_ctrl #(
      .TAP_LLR(OFS_LLR - 1)
  ) u_ctrl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_desc_valid      (desc_valid),
      .i_desc            (desc),
      .o_desc_ready      (desc_ready),
      .i_flush           (flush),
      .o_ctx             (ctx),
      .o_ctx_active      (ctx_active),
      .o_alloc_valid     (alloc_valid),
      .o_alloc_ctx       (alloc_ctx),
      .o_ctx_used        (ctx_used),
      .o_busy            (busy),
      .i_adm             (adm),
      .o_credit_ok       (credit_ok),
      .i_credit_return   (credit_return),
      .i_buf_free        (buf_free),
      .i_llr_stall       (llr_stall),
      .o_tap_rot         (tap_rot),
      .o_tap_top         (tap_top),
      .o_tap_low         (tap_low),
      .o_tap_chyp        (tap_chyp),
      .o_tap_llr         (tap_llr),
      .i_grp_written     (grp_written),
      .i_grp_written_ctx (grp_written_ctx),
      .i_grp_written_last(grp_written_last),
      .o_job_done        (job_done),
      .o_job_done_tag    (job_done_tag)
  );

  lcw_align u_align (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (flush),
      .i_rx_tvalid  (i_rx_tvalid),
      .o_rx_tready  (o_rx_tready),
      .i_rx_tdata   (i_rx_tdata),
      .i_rx_tuser   (i_rx_tuser),
      .i_rx_tlast   (i_rx_tlast),
      .i_ch_tvalid  (i_ch_tvalid),
      .o_ch_tready  (o_ch_tready),
      .i_ch_tdata   (i_ch_tdata),
      .i_ch_tuser   (i_ch_tuser),
      .i_ch_tlast   (i_ch_tlast),
      .i_apr_tvalid (i_apr_tvalid),
      .o_apr_tready (o_apr_tready),
      .i_apr_tdata  (i_apr_tdata),
      .i_apr_tuser  (i_apr_tuser),
      .i_apr_tlast  (i_apr_tlast),
      .i_ctx        (ctx),
      .i_ctx_active (ctx_active),
      .i_alloc_valid(alloc_valid),
      .i_alloc_ctx  (alloc_ctx),
      .o_grp_valid  (grp_valid),
      .i_grp_ready  (grp_ready),
      .o_grp        (grp),
      .i_rec_loaded (rec_loaded),
      .o_rec_skip   (rec_skip),
      .i_credit_ok  (credit_ok),
      .o_adm        (adm),
      .o_adm_y      (adm_y),
      .o_adm_apr    (adm_apr),
      .o_err_set    (err_set),
      .o_err_tag    (err_tag)
  );

  lcw_qr u_qr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_en    (i_test_en),
      .i_flush      (flush),
      .i_ctx        (ctx),
      .i_grp_valid  (grp_valid),
      .o_grp_ready  (grp_ready),
      .i_grp        (grp),
      .o_rec_wr     (rec_wr),
      .i_rec_rd     (rec_rd),
      .o_st_free    (st_free),
      .i_st_rd_en   (st_rd_en),
      .i_st_rd_addr (st_rd_addr),
      .o_st_rd_valid(st_rd_valid),
      .o_st_rd_data (st_rd_data)
  );

  lcw_rot u_rot (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_en    (i_test_en),
      .i_flush      (flush),
      .i_ctx        (ctx),
      .i_st_free    (st_free),
      .o_st_rd_en   (st_rd_en),
      .o_st_rd_addr (st_rd_addr),
      .i_st_rd_valid(st_rd_valid),
      .i_st_rd_data (st_rd_data),
      .i_rec_wr     (rec_wr),
      .o_rec_rd     (rec_rd),
      .o_rec_loaded (rec_loaded),
      .i_rec_skip   (rec_skip),
      .i_tap        (tap_rot),
      .i_y          (adm_y),
      .i_apr_grp    (adm_apr),
      .o_sb         (sb_rot),
      .o_apr        (apr_rot)
  );

  lcw_top u_top (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_test_en(i_test_en),
      .i_ctx  (ctx),
      .i_tap  (tap_top),
      .i_sb   (sb_rot),
      .i_apr  (apr_rot),
      .o_sb   (sb_top),
      .o_apr  (apr_top),
      .o_lane (lane_top)
  );

  lcw_lower #(
      .STAGE(1)
  ) u_lower1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_test_en(i_test_en),
      .i_ctx  (ctx),
      .i_tap  (tap_low[0]),
      .i_sb   (sb_top),
      .i_apr  (apr_top),
      .i_lane (lane_top),
      .o_sb   (sb_low[0]),
      .o_apr  (apr_low[0]),
      .o_lane (lane_low[0])
  );

  lcw_lower #(
      .STAGE(2)
  ) u_lower2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_test_en(i_test_en),
      .i_ctx  (ctx),
      .i_tap  (tap_low[1]),
      .i_sb   (sb_low[0]),
      .i_apr  (apr_low[0]),
      .i_lane (lane_low[0]),
      .o_sb   (sb_low[1]),
      .o_apr  (apr_low[1]),
      .o_lane (lane_low[1])
  );

  lcw_lower #(
      .STAGE(3)
  ) u_lower3 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_test_en(i_test_en),
      .i_ctx  (ctx),
      .i_tap  (tap_low[2]),
      .i_sb   (sb_low[1]),
      .i_apr  (apr_low[1]),
      .i_lane (lane_low[1]),
      .o_sb   (sb_low[2]),
      .o_apr  (apr_low[2]),
      .o_lane (lane_low[2])
  );

  lcw_chyp u_chyp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_test_en(i_test_en),
      .i_ctx  (ctx),
      .i_tap  (tap_chyp),
      .i_sb   (sb_low[2]),
      .i_apr  (apr_low[2]),
      .i_lane (lane_low[2]),
      .o_sb   (sb_chyp),
      .o_apr  (apr_chyp),
      .o_soft (chyp_soft)
  );

  lcw_llr u_llr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_test_en(i_test_en),
      .i_flush(flush),
      .i_ctx  (ctx),
      .i_tap  (tap_llr),
      .i_sb   (sb_chyp),
      .i_apr  (apr_chyp),
      .i_soft (chyp_soft),
      .o_tap  (tap_pack),
      .o_llrs (llrs)
  );

  lcw_pack u_pack (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (flush),
      .i_ctx             (ctx),
      .i_tap             (tap_pack),
      .i_llrs            (llrs),
      .o_llr_tvalid      (o_llr_tvalid),
      .i_llr_tready      (i_llr_tready),
      .o_llr_tdata       (o_llr_tdata),
      .o_llr_tkeep       (o_llr_tkeep),
      .o_llr_tuser       (o_llr_tuser),
      .o_llr_tlast       (o_llr_tlast),
      .o_llr_stall       (llr_stall),
      .o_credit_return   (credit_return),
      .o_buf_free        (buf_free),
      .o_grp_written     (grp_written),
      .o_grp_written_ctx (grp_written_ctx),
      .o_grp_written_last(grp_written_last)
  );

endmodule
