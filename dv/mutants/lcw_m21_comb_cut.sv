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
    input  logic     [       8:1]                         i_stage_clk,
    input  lcw_mod_e                                      i_mod,
    input  logic                                          i_cancel,
    input  lcw_z_t   [SIDE_N-1:0][        1:0][DIM_N-1:0] i_z,
    input  lcw_r_t   [SIDE_N-1:0][        1:0]            i_r_diag,
    input  lcw_r_t   [SIDE_N-1:0][  DIM_N-1:0]            i_r_cross,
    /* verilator lint_on UNUSEDSIGNAL */
    output lcw_met_t [ DIM_N-1:0][LABEL_N-1:0]            o_x2_delta,
    output logic     [ DIM_N-1:0][ SLOT_W-1:0]            o_x2_argmin,
    output lcw_met_t [ DIM_N-1:0][LABEL_N-1:0]            o_x1_delta,
    output logic     [ DIM_N-1:0][ SLOT_W-1:0]            o_x1_argmin
);

  assign o_x2_delta  = lcw_m21_miter.i_x2_delta;
  assign o_x2_argmin = lcw_m21_miter.i_x2_argmin;
  assign o_x1_delta  = lcw_m21_miter.i_x1_delta;
  assign o_x1_argmin = lcw_m21_miter.i_x1_argmin;

endmodule
