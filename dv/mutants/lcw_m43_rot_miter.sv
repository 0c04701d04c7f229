// Two rotation units that see different received vectors in cycles without a valid tap
module lcw_m43_rot_miter
  import lcw_pkg::*;
(
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic                                    i_test_en,
    input logic                                    i_flush,
    input lcw_desc_t    [    CTX_N-1:0]            i_ctx,
    input logic                                    i_st_free,
    input logic                                    i_st_rd_valid,
    input logic         [   WORD_W-1:0]            i_st_rd_data,
    input logic         [REC_PTR_W-1:0]            i_rec_wr,
    input logic                                    i_rec_skip,
    input lcw_slot_t                               i_tap,
    input lcw_y_t       [    ANT_N-1:0][DIM_N-1:0] i_y,
    input lcw_y_t       [    ANT_N-1:0][DIM_N-1:0] i_y_other,
    input lcw_apr_grp_t                            i_apr_grp
);

  typedef struct packed {
    logic                    st_rd_en;
    logic [STORE_ADDR_W-1:0] st_rd_addr;
    logic [REC_PTR_W-1:0]    rec_rd;
    logic [REC_PTR_W-1:0]    rec_loaded;
    lcw_sb_t                 sb;
    lcw_apr_t                apr;
  } rot_out_t;

  rot_out_t first;
  rot_out_t second;

  lcw_rot u_first (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_en    (i_test_en),
      .i_flush      (i_flush),
      .i_ctx        (i_ctx),
      .i_st_free    (i_st_free),
      .o_st_rd_en   (first.st_rd_en),
      .o_st_rd_addr (first.st_rd_addr),
      .i_st_rd_valid(i_st_rd_valid),
      .i_st_rd_data (i_st_rd_data),
      .i_rec_wr     (i_rec_wr),
      .o_rec_rd     (first.rec_rd),
      .o_rec_loaded (first.rec_loaded),
      .i_rec_skip   (i_rec_skip),
      .i_tap        (i_tap),
      .i_y          (i_y),
      .i_apr_grp    (i_apr_grp),
      .o_sb         (first.sb),
      .o_apr        (first.apr)
  );

  lcw_rot u_second (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_en    (i_test_en),
      .i_flush      (i_flush),
      .i_ctx        (i_ctx),
      .i_st_free    (i_st_free),
      .o_st_rd_en   (second.st_rd_en),
      .o_st_rd_addr (second.st_rd_addr),
      .i_st_rd_valid(i_st_rd_valid),
      .i_st_rd_data (i_st_rd_data),
      .i_rec_wr     (i_rec_wr),
      .o_rec_rd     (second.rec_rd),
      .o_rec_loaded (second.rec_loaded),
      .i_rec_skip   (i_rec_skip),
      .i_tap        (i_tap),
      .i_y          (i_y_other),
      .i_apr_grp    (i_apr_grp),
      .o_sb         (second.sb),
      .o_apr        (second.apr)
  );

  // The proof starts at power-up
  /* verilator lint_off PROCASSINIT */
  logic started_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Record buffers of the two units
  logic buffers_same;

  assign buffers_same = u_first.u_buf.req_seq_r == u_second.u_buf.req_seq_r &&
      u_first.u_buf.req_word_r == u_second.u_buf.req_word_r &&
      u_first.u_buf.req_r == u_second.u_buf.req_r &&
      u_first.u_buf.req_addr_r == u_second.u_buf.req_addr_r &&
      u_first.u_buf.in_flight_r == u_second.u_buf.in_flight_r &&
      u_first.u_buf.ret_word_r == u_second.u_buf.ret_word_r &&
      u_first.u_buf.load_buf_r == u_second.u_buf.load_buf_r &&
      u_first.u_buf.loaded_r == u_second.u_buf.loaded_r &&
      u_first.u_buf.pend_r == u_second.u_buf.pend_r &&
      u_first.u_buf.rel_buf_r == u_second.u_buf.rel_buf_r &&
      u_first.u_buf.rd_r == u_second.u_buf.rd_r &&
      u_first.u_buf.valid_r == u_second.u_buf.valid_r &&
      u_first.u_buf.seq_r == u_second.u_buf.seq_r &&
      u_first.u_buf.data_r == u_second.u_buf.data_r &&
      u_first.u_buf.leaf_r == u_second.u_buf.leaf_r &&
      u_first.u_buf.pair_r == u_second.u_buf.pair_r &&
      u_first.u_buf.quad_r == u_second.u_buf.quad_r &&
      u_first.u_buf.bound_buf_r == u_second.u_buf.bound_buf_r &&
      u_first.u_buf.bound_r == u_second.u_buf.bound_r &&
      u_first.u_buf.bound_seq_line_r == u_second.u_buf.bound_seq_line_r &&
      u_first.u_buf.bound_seq_r == u_second.u_buf.bound_seq_r;

  // Antenna banks of the two units
  logic banks_same;

  assign banks_same = u_first.g_bank[0].q_r == u_second.g_bank[0].q_r &&
      u_first.g_bank[0].y_r == u_second.g_bank[0].y_r &&
      u_first.g_bank[0].mul_a_r == u_second.g_bank[0].mul_a_r &&
      u_first.g_bank[0].mul_b_r == u_second.g_bank[0].mul_b_r &&
      u_first.g_bank[0].prod_r == u_second.g_bank[0].prod_r &&
      u_first.g_bank[0].sum1_r == u_second.g_bank[0].sum1_r &&
      u_first.g_bank[1].q_r == u_second.g_bank[1].q_r &&
      u_first.g_bank[1].y_r == u_second.g_bank[1].y_r &&
      u_first.g_bank[1].mul_a_r == u_second.g_bank[1].mul_a_r &&
      u_first.g_bank[1].mul_b_r == u_second.g_bank[1].mul_b_r &&
      u_first.g_bank[1].prod_r == u_second.g_bank[1].prod_r &&
      u_first.g_bank[1].sum1_r == u_second.g_bank[1].sum1_r &&
      u_first.g_bank[2].q_r == u_second.g_bank[2].q_r &&
      u_first.g_bank[2].y_r == u_second.g_bank[2].y_r &&
      u_first.g_bank[2].mul_a_r == u_second.g_bank[2].mul_a_r &&
      u_first.g_bank[2].mul_b_r == u_second.g_bank[2].mul_b_r &&
      u_first.g_bank[2].prod_r == u_second.g_bank[2].prod_r &&
      u_first.g_bank[2].sum1_r == u_second.g_bank[2].sum1_r &&
      u_first.g_bank[3].q_r == u_second.g_bank[3].q_r &&
      u_first.g_bank[3].y_r == u_second.g_bank[3].y_r &&
      u_first.g_bank[3].mul_a_r == u_second.g_bank[3].mul_a_r &&
      u_first.g_bank[3].mul_b_r == u_second.g_bank[3].mul_b_r &&
      u_first.g_bank[3].prod_r == u_second.g_bank[3].prod_r &&
      u_first.g_bank[3].sum1_r == u_second.g_bank[3].sum1_r;

  // Slot line, adder tree and output of the two units
  logic pipeline_same;

  assign pipeline_same = u_first.meta_r == u_second.meta_r &&
      u_first.hold_r == u_second.hold_r && u_first.bound_r == u_second.bound_r &&
      u_first.skip_r == u_second.skip_r && u_first.sum2_r == u_second.sum2_r &&
      u_first.sum3_r == u_second.sum3_r && u_first.sum_r == u_second.sum_r &&
      u_first.z_base_r == u_second.z_base_r && u_first.z_inc_r == u_second.z_inc_r &&
      u_first.o_sb == u_second.o_sb;

  // Prior paths of the two units
  logic priors_same;

  assign priors_same = u_first.u_apr.first_r == u_second.u_apr.first_r &&
      u_first.u_apr.out_r == u_second.u_apr.out_r &&
      u_first.u_apr.grp_r == u_second.u_apr.grp_r &&
      u_first.u_apr.layer_r == u_second.u_apr.layer_r &&
      u_first.u_apr.line_r == u_second.u_apr.line_r &&
      u_first.u_apr.map_mag_r == u_second.u_apr.map_mag_r &&
      u_first.u_apr.map_neg_r == u_second.u_apr.map_neg_r &&
      u_first.u_apr.map_nz_r == u_second.u_apr.map_nz_r &&
      u_first.u_apr.map_wsh_r == u_second.u_apr.map_wsh_r &&
      u_first.u_apr.map_wy_r == u_second.u_apr.map_wy_r &&
      u_first.u_apr.mode_r == u_second.u_apr.mode_r &&
      u_first.u_apr.mods_r == u_second.u_apr.mods_r &&
      u_first.u_apr.oper_mag_r == u_second.u_apr.oper_mag_r &&
      u_first.u_apr.oper_neg_r == u_second.u_apr.oper_neg_r &&
      u_first.u_apr.oper_nz_r == u_second.u_apr.oper_nz_r &&
      u_first.u_apr.oper_wsh_r == u_second.u_apr.oper_wsh_r &&
      u_first.u_apr.oper_wy_r == u_second.u_apr.oper_wy_r &&
      u_first.u_apr.out_apr_r == u_second.u_apr.out_apr_r &&
      u_first.u_apr.pen_neg_r == u_second.u_apr.pen_neg_r &&
      u_first.u_apr.pen_nz_r == u_second.u_apr.pen_nz_r &&
      u_first.u_apr.pen_r == u_second.u_apr.pen_r &&
      u_first.u_apr.prod_neg_r == u_second.u_apr.prod_neg_r &&
      u_first.u_apr.prod_nz_r == u_second.u_apr.prod_nz_r &&
      u_first.u_apr.prod_r == u_second.u_apr.prod_r &&
      u_first.u_apr.prod_wsh_r == u_second.u_apr.prod_wsh_r &&
      u_first.u_apr.rank_m1_r == u_second.u_apr.rank_m1_r &&
      u_first.u_apr.wanted_r == u_second.u_apr.wanted_r &&
      u_first.u_apr.wsh_r == u_second.u_apr.wsh_r &&
      u_first.u_apr.wy_r == u_second.u_apr.wy_r;

  // The properties are immediate, so that the induction step starts from two equal states. With
  // clocked ones it starts from values sampled a cycle earlier, and the solver did not finish
  // comparing the two units' multipliers within 15 minutes.

  // Environment. Both units power up in the same state and see the same inputs, except that the
  // received vectors may differ in every cycle without a valid tap.
  always_comb begin
    m_same_power_up :
    assume (started_r || (buffers_same && banks_same && pipeline_same && priors_same));
`ifndef LCW_VECTOR_AT_TAP
    m_same_vector_at_tap : assume (!i_tap.valid || i_y == i_y_other);
`endif
  end

  // Every output equal in every cycle, and the helper invariant that every register is equal
  always_comb begin
    a_same_outputs : assert (first == second);
`ifndef LCW_VECTOR_AT_TAP
    a_same_registers : assert (buffers_same && banks_same && pipeline_same && priors_same);
`endif
  end

endmodule
