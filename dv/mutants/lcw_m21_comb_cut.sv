// Combining datapath cut out of the m21 proof. Its results are free inputs of the miter, shared
// by both copies.
module lcw_llr_comb
  import lcw_pkg::*;
#(
    localparam int unsigned VAL_N   = PAM_MAX,
    localparam int unsigned LABEL_N = BIT_N / DIM_N,
    localparam int unsigned SLOT_W  = $clog2(VAL_N),
    localparam int unsigned SIDE_N  = 2
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic      [       8:1]                         i_stage_clk,
    input  logic      [       1:0]                         i_tree_load,
    input  lcw_mod_e                                       i_mod,
    input  logic                                           i_cancel,
    input  lcw_psh_t                                       i_pshift,
    input  lcw_z_t    [SIDE_N-1:0][        1:0][DIM_N-1:0] i_z,
    input  lcw_r_t    [SIDE_N-1:0][        1:0]            i_r_diag,
    input  lcw_r_t    [SIDE_N-1:0][  DIM_N-1:0]            i_r_cross,
    input  lcw_penv_t [ DIM_N-1:0][  VAL_N-1:0]            i_x2_pen,
    input  logic      [ DIM_N-1:0][LABEL_N-1:0]            i_x2_nz,
    input  logic      [ DIM_N-1:0][LABEL_N-1:0]            i_x2_neg,
    input  lcw_pen_t  [ DIM_N-1:0][LABEL_N-1:0]            i_x2_prior_pen,
    input  lcw_penv_t [ DIM_N-1:0][  VAL_N-1:0]            i_x1_pen,
    input  logic      [ DIM_N-1:0][LABEL_N-1:0]            i_x1_nz,
    input  logic      [ DIM_N-1:0][LABEL_N-1:0]            i_x1_neg,
    input  lcw_pen_t  [ DIM_N-1:0][LABEL_N-1:0]            i_x1_prior_pen,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [ DIM_N-1:0][LABEL_N-1:0][  MET_W:0] o_x2_mag,
    output logic      [ DIM_N-1:0][LABEL_N-1:0]            o_x2_negative,
    output logic      [ DIM_N-1:0][LABEL_N-1:0]            o_x2_extrinsic,
    output logic      [ DIM_N-1:0][ SLOT_W-1:0]            o_x2_argmin,
    output logic      [ DIM_N-1:0][LABEL_N-1:0][  MET_W:0] o_x1_mag,
    output logic      [ DIM_N-1:0][LABEL_N-1:0]            o_x1_negative,
    output logic      [ DIM_N-1:0][LABEL_N-1:0]            o_x1_extrinsic,
    output logic      [ DIM_N-1:0][ SLOT_W-1:0]            o_x1_argmin
);

  assign o_x2_mag       = lcw_m21_miter.i_x2_mag;
  assign o_x2_negative  = lcw_m21_miter.i_x2_negative;
  assign o_x2_extrinsic = lcw_m21_miter.i_x2_extrinsic;
  assign o_x2_argmin    = lcw_m21_miter.i_x2_argmin;
  assign o_x1_mag       = lcw_m21_miter.i_x1_mag;
  assign o_x1_negative  = lcw_m21_miter.i_x1_negative;
  assign o_x1_extrinsic = lcw_m21_miter.i_x1_extrinsic;
  assign o_x1_argmin    = lcw_m21_miter.i_x1_argmin;

endmodule
