// Re-detection of the positions below every flip
//
// Two banks of ten lane_pos pipelines are shared over the three cycles of a
// slot. Bank A takes the flips of position 3 through positions 2, 1 and 0.
// Bank B takes the flips of position 2 through positions 1 and 0, and those
// of position 1 through position 0. A lane_pos result comes back eight cycles
// after its operands, which is two cycles on in the slot, so the passes of one
// RE on one pipeline never meet those of the REs around it. Bank B returns
// its paths without M's symbols above the flip, which M's line restores.
// The operands of a pass arrive a cycle ahead and are registered, and each
// bank forms R times the levels and odd magnitudes once per pass, for the
// position that the pass slices, for all its pipelines to read.
// A pipeline runs, on its gated clocks, only for a pass whose path carries a
// sent bit, and an idle pipeline adds nothing to its path. The PED shift and
// the priors of the position that a pass slices come in, already registered,
// in the cycle that its lanes read them, zero for REs without priors.
module lcw_chyp_redetect
  import lcw_pkg::*;
  import lcw_chyp_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_test_en,
    input  logic        [LAT_CHYP:0]            i_vld,
    input  logic        [FLIP_N-1:0]            i_a_run,
    input  logic        [FLIP_N-1:0]            i_b_run,
    input  logic        [FLIP_N-1:0][      2:0] i_a_pass,
    input  logic        [FLIP_N-1:0][      2:0] i_b_pass,
    input  lcw_lane_t   [FLIP_N-1:0]            i_top_path,
    input  op_t                                 i_op_a1,
    input  op_t                                 i_op_a2,
    input  op_t                                 i_op_a3,
    input  lcw_lane_t   [FLIP_N-1:0]            i_p2_path,
    input  lcw_lane_t   [FLIP_N-1:0]            i_p1_path,
    input  lcw_sym_t    [ POS_N-1:0][DIM_N-1:0] i_m_sym,
    input  op_t                                 i_op_b1,
    input  op_t                                 i_op_b2,
    input  op_t                                 i_op_b3,
    input  lcw_psh_t                            i_a_pshift,
    input  lane_prior_t                         i_a_prior,
    input  lcw_psh_t                            i_b_pshift,
    input  lane_prior_t                         i_b_prior,
    output lcw_lane_t   [FLIP_N-1:0]            o_path3,
    output lcw_lane_t   [FLIP_N-1:0]            o_path2,
    output lcw_lane_t   [FLIP_N-1:0]            o_path1
);

  localparam int unsigned PATHS_W = $bits(lcw_lane_t) * FLIP_N;

  typedef lcw_lane_t [FLIP_N-1:0] lane_paths_t;

  function automatic lane_paths_t drop_paths_above(lane_paths_t paths, int unsigned k);
    lane_paths_t result;
    for (int unsigned f = 0; f < FLIP_N; f++) begin
      result[f] = drop_lane_above(paths[f], k);
    end
    return result;
  endfunction

  function automatic lane_paths_t restore_paths_above(
      lane_paths_t paths, lcw_sym_t [POS_N-1:0][DIM_N-1:0] m_sym, int unsigned k);
    lane_paths_t result;
    for (int unsigned f = 0; f < FLIP_N; f++) begin
      result[f] = restore_lane_above(paths[f], m_sym, k);
    end
    return result;
  endfunction

  function automatic lane_paths_t extend(lane_paths_t paths, int unsigned k,
                                         lcw_sym_t [FLIP_N-1:0][DIM_N-1:0] sym,
                                         lcw_met_t [FLIP_N-1:0] ped);
    lane_paths_t result;
    result = paths;
    for (int unsigned f = 0; f < FLIP_N; f++) begin
      result[f].sym[k] = sym[f];
      result[f].metric = sat_add(paths[f].metric, ped[f]);
    end
    return result;
  endfunction

  // Each lane selects its path by its own pass lines, which are one-hot and
  // set only for the passes that the lane runs. A select shared by all lanes
  // was the slowest path into their multipliers, and synthesis merges plain
  // copies of it.
  function automatic lcw_lane_t merge_passes(logic [2:0] pass, lcw_lane_t first, lcw_lane_t second,
                                             lcw_lane_t third);
    return (pass[0] ? first : '0) | (pass[1] ? second : '0) | (pass[2] ? third : '0);
  endfunction


  // Bank A
  op_t a_op;
  lane_paths_t a_in;
  lane_paths_t a_path0_d;
  lane_paths_t a_path1;
  lane_paths_t a_path1_d;
  lane_paths_t a_path2;
  lane_paths_t a_path2_d;
  lane_paths_t a_path3;
  lcw_sym_t [FLIP_N-1:0][DIM_N-1:0] a_sym;
  lcw_met_t [FLIP_N-1:0] a_ped;

  lcw_chyp_delay #(
      .WIDTH  (PATHS_W),
      .SRC_END(CYC_A_OP1),
      .DST    (CYC_A_OP2)
  ) u_a_path0 (
      .i_clk (i_clk),
      .i_vld (i_vld),
      .i_data(i_top_path),
      .o_data(a_path0_d)
  );

  assign a_path1 = extend(a_path0_d, 2, a_sym, a_ped);

  lcw_chyp_delay #(
      .WIDTH  (PATHS_W),
      .SRC_END(CYC_A_OP2),
      .DST    (CYC_A_OP3)
  ) u_a_path1 (
      .i_clk (i_clk),
      .i_vld (i_vld),
      .i_data(a_path1),
      .o_data(a_path1_d)
  );

  assign a_path2 = extend(a_path1_d, 1, a_sym, a_ped);

  lcw_chyp_delay #(
      .WIDTH  (PATHS_W),
      .SRC_END(CYC_A_OP3),
      .DST    (CYC_A_DONE)
  ) u_a_path2 (
      .i_clk (i_clk),
      .i_vld (i_vld),
      .i_data(a_path2),
      .o_data(a_path2_d)
  );

  assign a_path3 = extend(a_path2_d, 0, a_sym, a_ped);

  lcw_chyp_delay #(
      .WIDTH  (PATHS_W),
      .SRC_END(CYC_A_DONE),
      .DST    (CYC_A_DONE + 1)
  ) u_a_path3 (
      .i_clk (i_clk),
      .i_vld (i_vld),
      .i_data(a_path3),
      .o_data(o_path3)
  );

  // Bank A operands, registered in the cycle before each pass
  op_t a_op_nxt;

  always_comb begin
    if (i_vld[CYC_A_OP1-1]) begin
      a_op_nxt = i_op_a1;
    end else if (i_vld[CYC_A_OP2-1]) begin
      a_op_nxt = i_op_a2;
    end else begin
      a_op_nxt = i_op_a3;
    end
  end

  always_ff @(posedge i_clk) begin
    a_op <= a_op_nxt;
  end

  // Bank B
  op_t b_op;
  lane_paths_t b_in;
  lane_paths_t b_p2_path0_d;
  lane_paths_t b_p2_path1;
  lane_paths_t b_p2_path1_d;
  lane_paths_t b_p2_path2;
  lane_paths_t b_p1_path0_d;
  lane_paths_t b_p1_path1;
  lcw_sym_t [FLIP_N-1:0][DIM_N-1:0] b_sym;
  lcw_met_t [FLIP_N-1:0] b_ped;

  lcw_chyp_delay #(
      .WIDTH  (PATHS_W),
      .SRC_END(CYC_B_OP1),
      .DST    (CYC_B_OP2)
  ) u_b_p2_path0 (
      .i_clk (i_clk),
      .i_vld (i_vld),
      .i_data(drop_paths_above(i_p2_path, 2)),
      .o_data(b_p2_path0_d)
  );

  assign b_p2_path1 = extend(restore_paths_above(b_p2_path0_d, i_m_sym, 2), 1, b_sym, b_ped);

  lcw_chyp_delay #(
      .WIDTH  (PATHS_W),
      .SRC_END(CYC_B_OP2),
      .DST    (CYC_P2_DONE)
  ) u_b_p2_path1 (
      .i_clk (i_clk),
      .i_vld (i_vld),
      .i_data(drop_paths_above(b_p2_path1, 2)),
      .o_data(b_p2_path1_d)
  );

  assign b_p2_path2 = extend(b_p2_path1_d, 0, b_sym, b_ped);

  lcw_chyp_delay #(
      .WIDTH  (PATHS_W),
      .SRC_END(CYC_P2_DONE),
      .DST    (CYC_GROUP + 1)
  ) u_b_p2_path2 (
      .i_clk (i_clk),
      .i_vld (i_vld),
      .i_data(b_p2_path2),
      .o_data(o_path2)
  );

  lcw_chyp_delay #(
      .WIDTH  (PATHS_W),
      .SRC_END(CYC_B_OP3),
      .DST    (CYC_P1_DONE)
  ) u_b_p1_path0 (
      .i_clk (i_clk),
      .i_vld (i_vld),
      .i_data(drop_paths_above(i_p1_path, 1)),
      .o_data(b_p1_path0_d)
  );

  assign b_p1_path1 = extend(b_p1_path0_d, 0, b_sym, b_ped);

  lcw_chyp_delay #(
      .WIDTH  (PATHS_W),
      .SRC_END(CYC_P1_DONE),
      .DST    (CYC_GROUP + 2)
  ) u_b_p1_path1 (
      .i_clk (i_clk),
      .i_vld (i_vld),
      .i_data(b_p1_path1),
      .o_data(o_path1)
  );

  // Bank B operands, registered in the cycle before each pass
  op_t b_op_nxt;

  always_comb begin
    if (i_vld[CYC_B_OP1-1]) begin
      b_op_nxt = i_op_b1;
    end else if (i_vld[CYC_B_OP3-1]) begin
      b_op_nxt = i_op_b3;
    end else begin
      b_op_nxt = i_op_b2;
    end
  end

  always_ff @(posedge i_clk) begin
    b_op <= b_op_nxt;
  end

  // Level products of each pass. The pass's R is registered in its first
  // cycle, so the products reach the lanes when their stages 4 and 5 read them.
  lcw_r_t a_r_r;
  lcw_rlvl_t a_lvl;
  lcw_rodd_t a_odd;
  lcw_rodd_t a_odd_r;
  lcw_r_t b_r_r;
  lcw_rlvl_t b_lvl;
  lcw_rodd_t b_odd;
  lcw_rodd_t b_odd_r;

  always_ff @(posedge i_clk) begin
    a_r_r   <= a_op.r_diag;
    a_odd_r <= a_odd;
    b_r_r   <= b_op.r_diag;
    b_odd_r <= b_odd;
  end

  lcw_rmul u_a_rmul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_r    (a_r_r),
      .o_lvl  (a_lvl),
      .o_odd  (a_odd)
  );

  lcw_rmul u_b_rmul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_r    (b_r_r),
      .o_lvl  (b_lvl),
      .o_odd  (b_odd)
  );

  // Lane pipelines
  logic [FLIP_N-1:0] a_run_out;
  logic [FLIP_N-1:0] b_run_out;

  for (genvar f = 0; f < FLIP_N; f++) begin : g_lane
    assign a_in[f] = merge_passes(i_a_pass[f], i_top_path[f], a_path1[f], a_path2[f]);
    assign b_in[f] = merge_passes(i_b_pass[f], i_p2_path[f], i_p1_path[f], b_p2_path1[f]);

    lcw_e_t [DIM_N-1:0] a_e_unused;
    lcw_e_t [DIM_N-1:0] b_e_unused;

    lcw_lane_pos u_a (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_test_en(i_test_en),
        .i_run    (i_a_run[f]),
        .i_z      (a_op.z),
        .i_r_row  (a_op.r_row),
        .i_lvl    (a_lvl),
        .i_odd    (a_odd_r),
        .i_sym    (a_in[f].sym),
        .i_mod    (a_op.mod),
        .i_pshift (i_a_pshift),
        .i_neg    (i_a_prior.neg),
        .i_pen    (i_a_prior.pen),
        .o_e      (a_e_unused),
        .o_sym    (a_sym[f]),
        .o_ped    (a_ped[f]),
        .o_run    (a_run_out[f])
    );

    lcw_lane_pos u_b (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_test_en(i_test_en),
        .i_run    (i_b_run[f]),
        .i_z      (b_op.z),
        .i_r_row  (b_op.r_row),
        .i_lvl    (b_lvl),
        .i_odd    (b_odd_r),
        .i_sym    (b_in[f].sym),
        .i_mod    (b_op.mod),
        .i_pshift (i_b_pshift),
        .i_neg    (i_b_prior.neg),
        .i_pen    (i_b_prior.pen),
        .o_e      (b_e_unused),
        .o_sym    (b_sym[f]),
        .o_ped    (b_ped[f]),
        .o_run    (b_run_out[f])
    );
  end

`ifndef SYNTHESIS
  logic a_pass;
  logic b_pass;
  logic a_back;
  logic b_back;
  logic [FLIP_N-1:0] a_in_valid;
  logic [FLIP_N-1:0] b_in_valid;

  assign a_pass = i_vld[CYC_A_OP1] || i_vld[CYC_A_OP2] || i_vld[CYC_A_OP3];
  assign b_pass = i_vld[CYC_B_OP1] || i_vld[CYC_B_OP2] || i_vld[CYC_B_OP3];
  assign a_back = i_vld[CYC_A_OP2] || i_vld[CYC_A_OP3] || i_vld[CYC_A_DONE];
  assign b_back = i_vld[CYC_B_OP2] || i_vld[CYC_P1_DONE] || i_vld[CYC_P2_DONE];

  for (genvar f = 0; f < FLIP_N; f++) begin : g_valid
    assign a_in_valid[f] = merge_passes(
        {
          i_vld[CYC_A_OP3], i_vld[CYC_A_OP2], i_vld[CYC_A_OP1]
        },
        i_top_path[f],
        a_path1[f],
        a_path2[f]
    ).valid;
    assign b_in_valid[f] = merge_passes(
        {
          i_vld[CYC_B_OP2], i_vld[CYC_B_OP3], i_vld[CYC_B_OP1]
        },
        i_p2_path[f],
        i_p1_path[f],
        b_p2_path1[f]
    ).valid;

    // The pass lines of a lane are its run bit spread over the passes
    a_lane_a_pass :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_a_pass[f] == ({i_vld[CYC_A_OP3], i_vld[CYC_A_OP2], i_vld[CYC_A_OP1]} & {3{i_a_run[f]}}));
    a_lane_b_pass :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_b_pass[f] == ({i_vld[CYC_B_OP2], i_vld[CYC_B_OP3], i_vld[CYC_B_OP1]} & {3{i_b_run[f]}}));
  end

  // A pipeline runs for exactly the passes whose path carries a sent bit
  a_bank_a_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_a_run == (a_pass ? a_in_valid : '0));
  a_bank_b_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_run == (b_pass ? b_in_valid : '0));

  // Results come back exactly in the cycles that read them
  a_bank_a_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a_run_out != '0 |-> a_back);
  a_bank_b_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_run_out != '0 |-> b_back);

  // The products of a pass arrive in the cycles that the lanes read them
  initial begin
    a_product_timing : assert (RMUL_LAT + 1 == LANE_LVL_READ && LANE_ODD_READ == LANE_LVL_READ + 1);
  end

  // One pass per pipeline and cycle
  a_bank_a_pass_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_vld[CYC_A_OP1], i_vld[CYC_A_OP2], i_vld[CYC_A_OP3]}
  ));
  a_bank_b_pass_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_vld[CYC_B_OP1], i_vld[CYC_B_OP2], i_vld[CYC_B_OP3]}
  ));
`endif

endmodule
