// Rank-1 and SFBC combining datapath
//
// The x2 pass forms the summed PEDs of both REs of a pair for every PAM value,
// decides x2 per part and hands the metrics to two minimum trees. The x1 pass
// cancels the decided x2 from both REs, forms x1's summed PEDs and runs its own
// minimum trees. Rank 1 uses the x1 pass alone with the odd RE and the
// cancellation at zero. Results: x2 after 5 cycles, x1 after 8. No control state,
// and register stage k (1 to 8, the minimum trees included) runs on its own
// clock i_stage_clk[k].
module lcw_llr_comb
  import lcw_pkg::*;
#(
    localparam int unsigned VAL_N   = 16,
    localparam int unsigned LABEL_N = BIT_N / DIM_N,
    localparam int unsigned SLOT_W  = $clog2(VAL_N),
    localparam int unsigned SIDE_N  = 2
) (
    input  logic     [       8:1]                         i_stage_clk,
    input  lcw_mod_e                                      i_mod,
    input  logic                                          i_cancel,
    // Per RE of the pair (0 even, 1 odd): z and R of positions 0 and 1
    input  lcw_z_t   [SIDE_N-1:0][        1:0][DIM_N-1:0] i_z,
    input  lcw_r_t   [SIDE_N-1:0][        1:0]            i_r_diag,
    input  lcw_r_t   [SIDE_N-1:0][  DIM_N-1:0]            i_r_cross,
    output lcw_met_t [ DIM_N-1:0][LABEL_N-1:0]            o_x2_delta,
    output logic     [ DIM_N-1:0][ SLOT_W-1:0]            o_x2_argmin,
    output lcw_met_t [ DIM_N-1:0][LABEL_N-1:0]            o_x1_delta,
    output logic     [ DIM_N-1:0][ SLOT_W-1:0]            o_x1_argmin
);

  localparam int unsigned EVEN = 0;
  localparam int unsigned ODD = 1;
  localparam int unsigned RE = 0;
  localparam int unsigned IM = 1;
  localparam int unsigned PED_W = 2 * DIST_SAT_W - PED_SHIFT + 1;
  localparam int unsigned WIDE_W = 24;
  localparam int unsigned PROD_W = R_W + SYM_W - 1;
  localparam int unsigned SUM_W = PED_W + 2;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [DIST_SAT_W-1:0] dist_t;
  typedef logic [PED_W-1:0] ped_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic int slot_value(int slot);
    return 2 * slot - (VAL_N - 1);
  endfunction

  function automatic dist_t saturate(wide_t d);
    if (d > wide_t'(2 ** (DIST_SAT_W - 1) - 1)) begin
      return dist_t'(2 ** (DIST_SAT_W - 1) - 1);
    end else if (d < -wide_t'(2 ** (DIST_SAT_W - 1))) begin
      return dist_t'(-(2 ** (DIST_SAT_W - 1)));
    end
    return dist_t'(d);
  endfunction

  function automatic ped_t ped(dist_t d);
    logic signed [2*DIST_SAT_W-1:0] square;
    square = d * d;
    return PED_W'(square >>> PED_SHIFT);
  endfunction

  // R times the constant PAM value of a slot, shift and add
  function automatic wide_t pam_mul(lcw_r_t r, int slot);
    return wide_t'(r) * wide_t'(slot_value(slot));
  endfunction

  function automatic logic [VAL_N-1:0] grid_mask(lcw_mod_e mod);
    logic [VAL_N-1:0] mask;
    int value;
    for (int slot = 0; slot < int'(VAL_N); slot++) begin
      value = slot_value(slot);
      mask[slot] = ((value < 0) ? -value : value) <= int'(pam_size(mod)) - 1;
    end
    return mask;
  endfunction

  // One-hot selection of a precomputed product, mirrored for the negated symbol
  function automatic prod_t pick(prod_t [VAL_N-1:0] table_in, logic [VAL_N-1:0] hot, logic mirror);
    prod_t result;
    result = '0;
    for (int slot = 0; slot < int'(VAL_N); slot++) begin
      if (hot[slot]) begin
        result = result | table_in[mirror?int'(VAL_N)-1-slot : slot];
      end
    end
    return result;
  endfunction

  // Stage 1: x2 distances
  dist_t [SIDE_N-1:0][DIM_N-1:0][VAL_N-1:0] x2_dist_nxt;
  dist_t [SIDE_N-1:0][DIM_N-1:0][VAL_N-1:0] x2_dist_r1;
  lcw_z_t [SIDE_N-1:0][DIM_N-1:0] z0_r1;
  lcw_r_t [SIDE_N-1:0] r00_r1;
  lcw_r_t [SIDE_N-1:0][DIM_N-1:0] cross_r1;
  lcw_mod_e mod_r1;
  logic cancel_r1;

  always_comb begin
    for (int slot = 0; slot < int'(VAL_N); slot++) begin
      x2_dist_nxt[EVEN][RE][slot] =
          saturate(wide_t'(i_z[EVEN][1][RE]) + pam_mul(i_r_diag[EVEN][1], slot));
      x2_dist_nxt[EVEN][IM][slot] =
          saturate(wide_t'(i_z[EVEN][1][IM]) - pam_mul(i_r_diag[EVEN][1], slot));
      x2_dist_nxt[ODD][RE][slot] =
          saturate(wide_t'(i_z[ODD][1][RE]) - pam_mul(i_r_diag[ODD][1], slot));
      x2_dist_nxt[ODD][IM][slot] =
          saturate(wide_t'(i_z[ODD][1][IM]) - pam_mul(i_r_diag[ODD][1], slot));
    end
  end

  always_ff @(posedge i_stage_clk[1]) begin
    x2_dist_r1 <= x2_dist_nxt;
    for (int side = 0; side < int'(SIDE_N); side++) begin
      z0_r1[side]  <= i_z[side][0];
      r00_r1[side] <= i_r_diag[side][0];
    end
    cross_r1  <= i_r_cross;
    mod_r1    <= i_mod;
    cancel_r1 <= i_cancel;
  end

  // Stage 2: x2 PEDs
  ped_t [SIDE_N-1:0][DIM_N-1:0][VAL_N-1:0] x2_ped_nxt;
  ped_t [SIDE_N-1:0][DIM_N-1:0][VAL_N-1:0] x2_ped_r2;
  lcw_z_t [SIDE_N-1:0][DIM_N-1:0] z0_r2;
  lcw_r_t [SIDE_N-1:0] r00_r2;
  lcw_r_t [SIDE_N-1:0][DIM_N-1:0] cross_r2;
  lcw_mod_e mod_r2;
  logic cancel_r2;

  always_comb begin
    for (int side = 0; side < int'(SIDE_N); side++) begin
      for (int dim = 0; dim < int'(DIM_N); dim++) begin
        for (int slot = 0; slot < int'(VAL_N); slot++) begin
          x2_ped_nxt[side][dim][slot] = ped(x2_dist_r1[side][dim][slot]);
        end
      end
    end
  end

  always_ff @(posedge i_stage_clk[2]) begin
    x2_ped_r2 <= x2_ped_nxt;
    z0_r2 <= z0_r1;
    r00_r2 <= r00_r1;
    cross_r2 <= cross_r1;
    mod_r2 <= mod_r1;
    cancel_r2 <= cancel_r1;
  end

  // x2 minimum trees
  for (genvar dim = 0; dim < DIM_N; dim++) begin : g_x2_min
    lcw_llr_min u_min (
        .i_stage_clk(i_stage_clk[5:3]),
        .i_mod   (mod_r2),
        .i_ped_a (x2_ped_r2[EVEN][dim]),
        .i_ped_b (x2_ped_r2[ODD][dim]),
        .o_delta (o_x2_delta[dim]),
        .o_argmin(o_x2_argmin[dim])
    );
  end

  // Stage 3: x2 decision. Every value is compared with every other in one level, so the
  // decision is one-hot a cycle after the PEDs. Each compare is a four-input carry-save sum.
  logic [DIM_N-1:0][VAL_N-1:0] x2_hot_nxt;
  logic [DIM_N-1:0][VAL_N-1:0] x2_hot_r3;
  logic [VAL_N-1:0] grid_r2;

  assign grid_r2 = grid_mask(mod_r2);

  // First of two values not above the second, one compare per pair of slots
  logic [DIM_N-1:0][VAL_N-1:0][VAL_N-1:0] not_above;

  always_comb begin
    not_above = '0;
    for (int dim = 0; dim < int'(DIM_N); dim++) begin
      for (int slot = 0; slot < int'(VAL_N); slot++) begin
        for (int other = slot + 1; other < int'(VAL_N); other++) begin
          not_above[dim][slot][other] = sum_t'(x2_ped_r2[EVEN][dim][slot]) +
              sum_t'(x2_ped_r2[ODD][dim][slot]) - sum_t'(x2_ped_r2[EVEN][dim][other]) -
              sum_t'(x2_ped_r2[ODD][dim][other]) <= 0;
        end
      end
    end
  end

  // A value wins when it is strictly below every lower slot and not above every higher one
  always_comb begin
    for (int dim = 0; dim < int'(DIM_N); dim++) begin
      for (int slot = 0; slot < int'(VAL_N); slot++) begin
        x2_hot_nxt[dim][slot] = grid_r2[slot];
        for (int other = 0; other < slot; other++) begin
          if (grid_r2[other] && not_above[dim][other][slot]) begin
            x2_hot_nxt[dim][slot] = 1'b0;
          end
        end
        for (int other = slot + 1; other < int'(VAL_N); other++) begin
          if (grid_r2[other] && !not_above[dim][slot][other]) begin
            x2_hot_nxt[dim][slot] = 1'b0;
          end
        end
      end
    end
  end

  // Stage 3: x1 distances before cancellation, and every product of the cross terms
  wide_t [SIDE_N-1:0][DIM_N-1:0][VAL_N-1:0] x1_base_nxt;
  wide_t [SIDE_N-1:0][DIM_N-1:0][VAL_N-1:0] x1_base_r3;
  prod_t [SIDE_N-1:0][DIM_N-1:0][VAL_N-1:0] cross_prod_nxt;
  prod_t [SIDE_N-1:0][DIM_N-1:0][VAL_N-1:0] cross_prod_r3;
  lcw_mod_e mod_r3;
  logic cancel_r3;

  always_comb begin
    for (int slot = 0; slot < int'(VAL_N); slot++) begin
      x1_base_nxt[EVEN][RE][slot] = wide_t'(z0_r2[EVEN][RE]) - pam_mul(r00_r2[EVEN], slot);
      x1_base_nxt[EVEN][IM][slot] = wide_t'(z0_r2[EVEN][IM]) - pam_mul(r00_r2[EVEN], slot);
      x1_base_nxt[ODD][RE][slot]  = wide_t'(z0_r2[ODD][RE]) - pam_mul(r00_r2[ODD], slot);
      x1_base_nxt[ODD][IM][slot]  = wide_t'(z0_r2[ODD][IM]) + pam_mul(r00_r2[ODD], slot);
      for (int side = 0; side < int'(SIDE_N); side++) begin
        for (int dim = 0; dim < int'(DIM_N); dim++) begin
          cross_prod_nxt[side][dim][slot] = PROD_W'(pam_mul(cross_r2[side][dim], slot));
        end
      end
    end
  end

  always_ff @(posedge i_stage_clk[3]) begin
    x2_hot_r3 <= x2_hot_nxt;
    x1_base_r3 <= x1_base_nxt;
    cross_prod_r3 <= cross_prod_nxt;
    mod_r3 <= mod_r2;
    cancel_r3 <= cancel_r2;
  end

  // Stage 4: cancellation of x2, then x1 distances
  //   even: Re u = Re z0 + a xr + b xi,    Im u = Im z0 - a xi + b xr
  //   odd:  Re u' = Re z0' - a' xr + b' xi, Im u' = Im z0' - a' xi - b' xr
  logic [VAL_N-1:0] hot_re;
  logic [VAL_N-1:0] hot_im;
  prod_t [SIDE_N-1:0][DIM_N-1:0][1:0] term;
  dist_t [SIDE_N-1:0][DIM_N-1:0][VAL_N-1:0] x1_dist_nxt;
  dist_t [SIDE_N-1:0][DIM_N-1:0][VAL_N-1:0] x1_dist_r4;
  lcw_mod_e mod_r4;

  assign hot_re = cancel_r3 ? x2_hot_r3[RE] : '0;
  assign hot_im = cancel_r3 ? x2_hot_r3[IM] : '0;

  always_comb begin
    term[EVEN][RE][0] = pick(cross_prod_r3[EVEN][RE], hot_re, 1'b0);
    term[EVEN][RE][1] = pick(cross_prod_r3[EVEN][IM], hot_im, 1'b0);
    term[EVEN][IM][0] = pick(cross_prod_r3[EVEN][RE], hot_im, 1'b1);
    term[EVEN][IM][1] = pick(cross_prod_r3[EVEN][IM], hot_re, 1'b0);
    term[ODD][RE][0]  = pick(cross_prod_r3[ODD][RE], hot_re, 1'b1);
    term[ODD][RE][1]  = pick(cross_prod_r3[ODD][IM], hot_im, 1'b0);
    term[ODD][IM][0]  = pick(cross_prod_r3[ODD][RE], hot_im, 1'b1);
    term[ODD][IM][1]  = pick(cross_prod_r3[ODD][IM], hot_re, 1'b1);
  end

  always_comb begin
    for (int side = 0; side < int'(SIDE_N); side++) begin
      for (int dim = 0; dim < int'(DIM_N); dim++) begin
        for (int slot = 0; slot < int'(VAL_N); slot++) begin
          x1_dist_nxt[side][dim][slot] =
              saturate(x1_base_r3[side][dim][slot] + wide_t'(term[side][dim][0]) +
                       wide_t'(term[side][dim][1]));
        end
      end
    end
  end

  always_ff @(posedge i_stage_clk[4]) begin
    x1_dist_r4 <= x1_dist_nxt;
    mod_r4 <= mod_r3;
  end

  // Stage 5: x1 PEDs
  ped_t [SIDE_N-1:0][DIM_N-1:0][VAL_N-1:0] x1_ped_nxt;
  ped_t [SIDE_N-1:0][DIM_N-1:0][VAL_N-1:0] x1_ped_r5;
  lcw_mod_e mod_r5;

  always_comb begin
    for (int side = 0; side < int'(SIDE_N); side++) begin
      for (int dim = 0; dim < int'(DIM_N); dim++) begin
        for (int slot = 0; slot < int'(VAL_N); slot++) begin
          x1_ped_nxt[side][dim][slot] = ped(x1_dist_r4[side][dim][slot]);
        end
      end
    end
  end

  always_ff @(posedge i_stage_clk[5]) begin
    x1_ped_r5 <= x1_ped_nxt;
    mod_r5 <= mod_r4;
  end

  // x1 minimum trees
  for (genvar dim = 0; dim < DIM_N; dim++) begin : g_x1_min
    lcw_llr_min u_min (
        .i_stage_clk(i_stage_clk[8:6]),
        .i_mod   (mod_r5),
        .i_ped_a (x1_ped_r5[EVEN][dim]),
        .i_ped_b (x1_ped_r5[ODD][dim]),
        .o_delta (o_x1_delta[dim]),
        .o_argmin(o_x1_argmin[dim])
    );
  end

endmodule
