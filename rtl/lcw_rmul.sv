// R(k,k) times the PAM magnitudes of one tree position
//
// We form R times every odd magnitude 1 to 31 by shift-add in two register
// stages. The first stage holds the sums and differences of two shifted copies
// of R, and the second adds at most one more shifted R. A level product R times
// 2j is an odd product shifted left, so o_lvl is wired from the o_odd registers.
module lcw_rmul
  import lcw_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  lcw_r_t    i_r,
    output lcw_rlvl_t o_lvl,
    output lcw_rodd_t o_odd
);

  localparam int unsigned ODD_N = PAM_MAX / 2;
  localparam int unsigned LEVEL_N = PAM_MAX / 2 - 1;

  // Shift that takes 2j to its odd factor
  function automatic int unsigned even_shift(int unsigned value);
    int unsigned shift;
    shift = 0;
    while (value % 2 == 0) begin
      value = value / 2;
      shift++;
    end
    return shift;
  endfunction

  // Stage 1: R and the two-term multiples
  lcw_rprod_t times1_r;
  lcw_rprod_t times3_r;
  lcw_rprod_t times5_r;
  lcw_rprod_t times7_r;
  lcw_rprod_t times9_r;
  lcw_rprod_t times15_r;
  lcw_rprod_t times17_r;
  lcw_rprod_t times31_r;
  lcw_rprod_t r_wide;

  assign r_wide = lcw_rprod_t'(i_r);

  always_ff @(posedge i_clk) begin
    times1_r  <= r_wide;
    times3_r  <= (r_wide <<< 1) + r_wide;
    times5_r  <= (r_wide <<< 2) + r_wide;
    times7_r  <= (r_wide <<< 3) - r_wide;
    times9_r  <= (r_wide <<< 3) + r_wide;
    times15_r <= (r_wide <<< 4) - r_wide;
    times17_r <= (r_wide <<< 4) + r_wide;
    times31_r <= (r_wide <<< 5) - r_wide;
  end

  // Stage 2: odd multiples 2j + 1, one add each at most
  lcw_rodd_t odd_r;

  always_ff @(posedge i_clk) begin
    odd_r[0]  <= times1_r;
    odd_r[1]  <= times3_r;
    odd_r[2]  <= times5_r;
    odd_r[3]  <= times7_r;
    odd_r[4]  <= times9_r;
    odd_r[5]  <= times3_r + (times1_r <<< 3);
    odd_r[6]  <= times5_r + (times1_r <<< 3);
    odd_r[7]  <= times15_r;
    odd_r[8]  <= times17_r;
    odd_r[9]  <= times3_r + (times1_r <<< 4);
    odd_r[10] <= times5_r + (times1_r <<< 4);
    odd_r[11] <= times7_r + (times1_r <<< 4);
    odd_r[12] <= times9_r + (times1_r <<< 4);
    odd_r[13] <= (times1_r <<< 5) - times5_r;
    odd_r[14] <= (times1_r <<< 5) - times3_r;
    odd_r[15] <= times31_r;
  end

  assign o_odd = odd_r;

  // Levels 2j
  for (genvar j = 1; j <= LEVEL_N; j++) begin : g_lvl
    localparam int unsigned SHIFT = even_shift(2 * j);
    localparam int unsigned ODD_INDEX = ((2 * j >> SHIFT) - 1) / 2;

    assign o_lvl[j] = odd_r[ODD_INDEX] <<< SHIFT;
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Clock edges seen since the start. The clock may be gated all through
  // reset, so we count from time 0 rather than from reset.
  int unsigned edges;

  initial edges = 0;

  always @(posedge i_clk) begin
    if (edges < RMUL_LAT) begin
      edges <= edges + 1;
    end
  end

  for (genvar j = 0; j < ODD_N; j++) begin : g_odd_checks
    a_odd_product :
    assert property (edges == RMUL_LAT && !$isunknown(
        $past(i_r, RMUL_LAT)
    ) |-> o_odd[j] == lcw_rprod_t'(2 * j + 1) * lcw_rprod_t'($past(
        i_r, RMUL_LAT
    )));
  end
`endif

endmodule
