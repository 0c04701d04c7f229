// Rank-1 and SFBC combining datapath
//
// The x2 pass forms the summed PEDs of both REs of a pair for every PAM value, decides x2 per
// part and hands the PEDs to two minimum trees. The x1 pass cancels the decided x2 from both REs,
// forms x1's PEDs and runs its own minimum trees. Rank 1 uses the x1 pass alone with the odd RE
// and the cancellation at zero. The x2 decision that is cancelled is distance-only, while both
// passes' minimum trees add the prior penalties of the RE that sends the symbol and take each
// bit's own prior out of its difference. Results: x2 after 5 cycles, x1 after 8. No control
// state, and register stage k (1 to 8, the minimum trees included) runs on its own clock
// i_stage_clk[k].
module lcw_llr_comb
  import lcw_pkg::*;
#(
    localparam int unsigned VAL_N   = PAM_MAX,
    localparam int unsigned LABEL_N = BIT_N / DIM_N,
    localparam int unsigned SLOT_W  = $clog2(VAL_N),
    localparam int unsigned SIDE_N  = 2
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic      [       8:1]                         i_stage_clk,
    // The x2 and x1 trees' last stages load in this cycle, for the checks only
    input  logic      [       1:0]                         i_tree_load,
    input  lcw_mod_e                                       i_mod,
    input  logic                                           i_cancel,
    input  lcw_psh_t                                       i_pshift,
    // Per RE of the pair (0 even, 1 odd): z and R of positions 0 and 1
    input  lcw_z_t    [SIDE_N-1:0][        1:0][DIM_N-1:0] i_z,
    input  lcw_r_t    [SIDE_N-1:0][        1:0]            i_r_diag,
    input  lcw_r_t    [SIDE_N-1:0][  DIM_N-1:0]            i_r_cross,
    // Penalties per PAM slot, x2's with stage 2 and x1's with stage 5, and the own priors of the
    // label bits a cycle later
    input  lcw_penv_t [ DIM_N-1:0][  VAL_N-1:0]            i_x2_pen,
    input  logic      [ DIM_N-1:0][LABEL_N-1:0]            i_x2_nz,
    input  logic      [ DIM_N-1:0][LABEL_N-1:0]            i_x2_neg,
    input  lcw_pen_t  [ DIM_N-1:0][LABEL_N-1:0]            i_x2_prior_pen,
    input  lcw_penv_t [ DIM_N-1:0][  VAL_N-1:0]            i_x1_pen,
    input  logic      [ DIM_N-1:0][LABEL_N-1:0]            i_x1_nz,
    input  logic      [ DIM_N-1:0][LABEL_N-1:0]            i_x1_neg,
    input  lcw_pen_t  [ DIM_N-1:0][LABEL_N-1:0]            i_x1_prior_pen,
    output logic      [ DIM_N-1:0][LABEL_N-1:0][  MET_W:0] o_x2_mag,
    output logic      [ DIM_N-1:0][LABEL_N-1:0]            o_x2_negative,
    output logic      [ DIM_N-1:0][LABEL_N-1:0]            o_x2_extrinsic,
    output logic      [ DIM_N-1:0][ SLOT_W-1:0]            o_x2_argmin,
    output logic      [ DIM_N-1:0][LABEL_N-1:0][  MET_W:0] o_x1_mag,
    output logic      [ DIM_N-1:0][LABEL_N-1:0]            o_x1_negative,
    output logic      [ DIM_N-1:0][LABEL_N-1:0]            o_x1_extrinsic,
    output logic      [ DIM_N-1:0][ SLOT_W-1:0]            o_x1_argmin
);

  localparam int unsigned EVEN = 0;
  localparam int unsigned ODD = 1;
  localparam int unsigned RE = 0;
  localparam int unsigned IM = 1;
  localparam int unsigned MAG_N = VAL_N / 2;
  localparam int unsigned WIDE_W = Z_W + 2;
  localparam int unsigned PROD_W = R_W + SYM_W - 1;
  localparam int unsigned SUM_W = MET_W + 2;

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef lcw_dist_t dist_t;
  typedef lcw_met_t ped_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef prod_t [MAG_N-1:0] mag_prod_t;

  // Slot j holds s = 2j - 31, and slots MAG_N + m and MAG_N - 1 - m hold +-(2m + 1)
  function automatic int slot_value(int slot);
    return 2 * slot - (VAL_N - 1);
  endfunction

  function automatic ped_t ped(dist_t d, lcw_psh_t shift);
    return ped_scale(SQ_W'(d * d), shift);
  endfunction

  // R times the odd magnitudes 1, 3, ..., 31, shift and add
  function automatic mag_prod_t odd_products(lcw_r_t r);
    mag_prod_t result;
    for (int mag = 0; mag < int'(MAG_N); mag++) begin
      result[mag] = PROD_W'(wide_t'(r) * wide_t'(2 * mag + 1));
    end
    return result;
  endfunction

  // Signed product of a slot from the magnitude products
  function automatic wide_t slot_product(mag_prod_t table_in, int slot);
    if (slot >= int'(MAG_N)) begin
      return wide_t'(table_in[slot-int'(MAG_N)]);
    end
    return -wide_t'(table_in[int'(MAG_N)-1-slot]);
  endfunction

  function automatic int magnitude_index(int slot);
    return (slot >= int'(MAG_N)) ? slot - int'(MAG_N) : int'(MAG_N) - 1 - slot;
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

  // Stage 1: x2 distances
  mag_prod_t [SIDE_N-1:0] r11_prod;
  dist_t [SIDE_N-1:0][DIM_N-1:0][VAL_N-1:0] x2_dist_nxt;
  dist_t [SIDE_N-1:0][DIM_N-1:0][VAL_N-1:0] x2_dist_r1;
  lcw_z_t [SIDE_N-1:0][DIM_N-1:0] z0_r1;
  lcw_r_t [SIDE_N-1:0] r00_r1;
  lcw_r_t [SIDE_N-1:0][DIM_N-1:0] cross_r1;
  lcw_mod_e mod_r1;
  lcw_psh_t shift_r1;

  always_comb begin
    for (int side = 0; side < int'(SIDE_N); side++) begin
      r11_prod[side] = odd_products(i_r_diag[side][1]);
    end
    for (int slot = 0; slot < int'(VAL_N); slot++) begin
      x2_dist_nxt[EVEN][RE][slot] =
          dist_sat(DIFF_W'(wide_t'(i_z[EVEN][1][RE]) + slot_product(r11_prod[EVEN], slot)));
      x2_dist_nxt[EVEN][IM][slot] =
          dist_sat(DIFF_W'(wide_t'(i_z[EVEN][1][IM]) - slot_product(r11_prod[EVEN], slot)));
      x2_dist_nxt[ODD][RE][slot] =
          dist_sat(DIFF_W'(wide_t'(i_z[ODD][1][RE]) - slot_product(r11_prod[ODD], slot)));
      x2_dist_nxt[ODD][IM][slot] =
          dist_sat(DIFF_W'(wide_t'(i_z[ODD][1][IM]) - slot_product(r11_prod[ODD], slot)));
    end
  end

  always_ff @(posedge i_stage_clk[1]) begin
    x2_dist_r1 <= x2_dist_nxt;
    for (int side = 0; side < int'(SIDE_N); side++) begin
      z0_r1[side]  <= i_z[side][0];
      r00_r1[side] <= i_r_diag[side][0];
    end
    // Without cancellation R(0,1) enters as zero, so stage 4 needs no gate on its picks
    cross_r1 <= i_cancel ? i_r_cross : '0;
    mod_r1   <= i_mod;
    shift_r1 <= i_pshift;
  end

  // Stage 2: x2 PEDs
  ped_t [SIDE_N-1:0][DIM_N-1:0][VAL_N-1:0] x2_ped_nxt;
  ped_t [SIDE_N-1:0][DIM_N-1:0][VAL_N-1:0] x2_ped_r2;
  lcw_z_t [SIDE_N-1:0][DIM_N-1:0] z0_r2;
  lcw_r_t [SIDE_N-1:0] r00_r2;
  lcw_r_t [SIDE_N-1:0][DIM_N-1:0] cross_r2;
  lcw_mod_e mod_r2;
  lcw_psh_t shift_r2;

  always_comb begin
    for (int side = 0; side < int'(SIDE_N); side++) begin
      for (int dim = 0; dim < int'(DIM_N); dim++) begin
        for (int slot = 0; slot < int'(VAL_N); slot++) begin
          x2_ped_nxt[side][dim][slot] = ped(x2_dist_r1[side][dim][slot], shift_r1);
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
    shift_r2 <= shift_r1;
  end

  // x2 minimum trees
  for (genvar dim = 0; dim < DIM_N; dim++) begin : g_x2_min
    lcw_llr_min u_min (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_stage_clk(i_stage_clk[5:3]),
        .i_check    (i_tree_load[0]),
        .i_mod      (mod_r2),
        .i_ped_a    (x2_ped_r2[EVEN][dim]),
        .i_ped_b    (x2_ped_r2[ODD][dim]),
        .i_pen      (i_x2_pen[dim]),
        .i_nz       (i_x2_nz[dim]),
        .i_neg      (i_x2_neg[dim]),
        .i_prior_pen(i_x2_prior_pen[dim]),
        .o_mag      (o_x2_mag[dim]),
        .o_negative (o_x2_negative[dim]),
        .o_extrinsic(o_x2_extrinsic[dim]),
        .o_argmin   (o_x2_argmin[dim])
    );
  end

  // Stage 3: x2 decision. Every slot is compared with every other in a single level, because a
  // pair compare followed by a compare of the 16 winners does not fit the cycle. Each compare is a
  // four-input sum of both REs' PEDs, and ties go to the lower slot as in the trees.
  localparam int unsigned ORDER_N = VAL_N * (VAL_N - 1) / 2;
  localparam int unsigned ORDER_W = $clog2(ORDER_N);

  function automatic logic not_above(ped_t first_a, ped_t first_b, ped_t second_a, ped_t second_b);
    return sum_t'(first_a) + sum_t'(first_b) - sum_t'(second_a) - sum_t'(second_b) <= 0;
  endfunction

  function automatic logic reaches_max(ped_t a, ped_t b);
    return sum_t'(a) + sum_t'(b) >= sum_t'(MET_MAX);
  endfunction

  // Position of the slot pair low < high in the triangle of compares
  function automatic int order_index(int low, int high);
    return low * (2 * int'(VAL_N) - low - 1) / 2 + high - low - 1;
  endfunction

  logic [VAL_N-1:0] grid_r2;
  logic [DIM_N-1:0][VAL_N-1:0] x2_full;
  logic [DIM_N-1:0][ORDER_N-1:0] low_first;
  logic [DIM_N-1:0][VAL_N-1:0] x2_hot_nxt;
  logic [DIM_N-1:0][VAL_N-1:0] x2_hot_r3;

  assign grid_r2 = grid_mask(mod_r2);

  // The summed metric saturates at MET_MAX, so a slot that reaches it is never above another.
  // Its flag is a two-input sum beside the four-input compares and joins them in the first gate.
  always_comb begin
    logic [ORDER_W-1:0] order;
    for (int dim = 0; dim < int'(DIM_N); dim++) begin
      for (int slot = 0; slot < int'(VAL_N); slot++) begin
        x2_full[dim][slot] = reaches_max(x2_ped_r2[EVEN][dim][slot], x2_ped_r2[ODD][dim][slot]);
      end
      for (int low = 0; low < int'(VAL_N); low++) begin
        for (int high = low + 1; high < int'(VAL_N); high++) begin
          order = ORDER_W'(order_index(low, high));
          low_first[dim][order] = x2_full[dim][high] || not_above(
            x2_ped_r2[EVEN][dim][low],
            x2_ped_r2[ODD][dim][low],
            x2_ped_r2[EVEN][dim][high],
            x2_ped_r2[ODD][dim][high]
          );
        end
      end
    end
  end

  // A slot wins when it is strictly below every lower slot and not above every higher one
  always_comb begin
    for (int dim = 0; dim < int'(DIM_N); dim++) begin
      for (int slot = 0; slot < int'(VAL_N); slot++) begin
        x2_hot_nxt[dim][slot] = grid_r2[slot];
        for (int other = 0; other < int'(VAL_N); other++) begin
          if (other < slot && grid_r2[other] && low_first[dim][order_index(other, slot)]) begin
            x2_hot_nxt[dim][slot] = 1'b0;
          end
          if (other > slot && grid_r2[other] && !low_first[dim][order_index(slot, other)]) begin
            x2_hot_nxt[dim][slot] = 1'b0;
          end
        end
      end
    end
  end

  // Stage 3: R times the magnitudes for x1 and the cross terms
  mag_prod_t [SIDE_N-1:0] r00_prod_nxt;
  mag_prod_t [SIDE_N-1:0] r00_prod_r3;
  mag_prod_t [SIDE_N-1:0][DIM_N-1:0] cross_prod_nxt;
  mag_prod_t [SIDE_N-1:0][DIM_N-1:0] cross_prod_r3;
  lcw_z_t [SIDE_N-1:0][DIM_N-1:0] z0_r3;
  lcw_mod_e mod_r3;
  lcw_psh_t shift_r3;

  always_comb begin
    for (int side = 0; side < int'(SIDE_N); side++) begin
      r00_prod_nxt[side] = odd_products(r00_r2[side]);
      for (int dim = 0; dim < int'(DIM_N); dim++) begin
        cross_prod_nxt[side][dim] = odd_products(cross_r2[side][dim]);
      end
    end
  end

  always_ff @(posedge i_stage_clk[3]) begin
    x2_hot_r3 <= x2_hot_nxt;
    r00_prod_r3 <= r00_prod_nxt;
    cross_prod_r3 <= cross_prod_nxt;
    z0_r3 <= z0_r2;
    mod_r3 <= mod_r2;
    shift_r3 <= shift_r2;
  end

  // Stage 4: cancellation of x2, then x1 distances
  //   even: Re u = Re z0 + a xr + b xi,    Im u = Im z0 - a xi + b xr
  //   odd:  Re u' = Re z0' - a' xr + b' xi, Im u' = Im z0' - a' xi - b' xr
  // Each term is a magnitude product picked by the decision's magnitude, negated by its sign
  // through an inversion and a carry into the sum.
  logic [DIM_N-1:0][MAG_N-1:0] x2_mag_hot;
  logic [DIM_N-1:0] x2_negative;
  prod_t [SIDE_N-1:0][DIM_N-1:0][1:0] term;
  logic [SIDE_N-1:0][DIM_N-1:0][1:0] term_negate;
  logic [SIDE_N-1:0][DIM_N-1:0] x1_negate;
  dist_t [SIDE_N-1:0][DIM_N-1:0][VAL_N-1:0] x1_dist_nxt;
  dist_t [SIDE_N-1:0][DIM_N-1:0][VAL_N-1:0] x1_dist_r4;
  lcw_mod_e mod_r4;
  lcw_psh_t shift_r4;

  function automatic prod_t pick(mag_prod_t table_in, logic [MAG_N-1:0] hot);
    prod_t result;
    result = '0;
    for (int mag = 0; mag < int'(MAG_N); mag++) begin
      if (hot[mag]) begin
        result = result | table_in[mag];
      end
    end
    return result;
  endfunction

  always_comb begin
    for (int dim = 0; dim < int'(DIM_N); dim++) begin
      for (int mag = 0; mag < int'(MAG_N); mag++) begin
        x2_mag_hot[dim][mag] = x2_hot_r3[dim][MAG_N+mag] || x2_hot_r3[dim][MAG_N-1-mag];
      end
      x2_negative[dim] = x2_hot_r3[dim][MAG_N-1:0] != '0;
    end

    term[EVEN][RE][0] = pick(cross_prod_r3[EVEN][RE], x2_mag_hot[RE]);
    term[EVEN][RE][1] = pick(cross_prod_r3[EVEN][IM], x2_mag_hot[IM]);
    term[EVEN][IM][0] = pick(cross_prod_r3[EVEN][RE], x2_mag_hot[IM]);
    term[EVEN][IM][1] = pick(cross_prod_r3[EVEN][IM], x2_mag_hot[RE]);
    term[ODD][RE][0] = pick(cross_prod_r3[ODD][RE], x2_mag_hot[RE]);
    term[ODD][RE][1] = pick(cross_prod_r3[ODD][IM], x2_mag_hot[IM]);
    term[ODD][IM][0] = pick(cross_prod_r3[ODD][RE], x2_mag_hot[IM]);
    term[ODD][IM][1] = pick(cross_prod_r3[ODD][IM], x2_mag_hot[RE]);

    term_negate[EVEN][RE][0] = x2_negative[RE];
    term_negate[EVEN][RE][1] = x2_negative[IM];
    term_negate[EVEN][IM][0] = !x2_negative[IM];
    term_negate[EVEN][IM][1] = x2_negative[RE];
    term_negate[ODD][RE][0] = !x2_negative[RE];
    term_negate[ODD][RE][1] = x2_negative[IM];
    term_negate[ODD][IM][0] = !x2_negative[IM];
    term_negate[ODD][IM][1] = !x2_negative[RE];

    // R00 s enters negated except on the odd imaginary side
    x1_negate[EVEN][RE] = 1'b1;
    x1_negate[EVEN][IM] = 1'b1;
    x1_negate[ODD][RE] = 1'b1;
    x1_negate[ODD][IM] = 1'b0;
  end

  // A negated product is its inversion plus one, and the ones go in as carries of the same sum
  function automatic wide_t invert_if(prod_t value, logic invert);
    prod_t result;
    result = invert ? ~value : value;
    return wide_t'(result);
  endfunction

  always_comb begin
    logic  own_negate;
    wide_t own;
    wide_t first;
    wide_t second;
    wide_t carries;
    wide_t total;
    for (int side = 0; side < int'(SIDE_N); side++) begin
      for (int dim = 0; dim < int'(DIM_N); dim++) begin
        first  = invert_if(term[side][dim][0], term_negate[side][dim][0]);
        second = invert_if(term[side][dim][1], term_negate[side][dim][1]);
        for (int slot = 0; slot < int'(VAL_N); slot++) begin
          own_negate = x1_negate[side][dim] ^ (slot < int'(MAG_N));
          own = invert_if(r00_prod_r3[side][magnitude_index(slot)], own_negate);
          carries = wide_t'(own_negate) + wide_t'(term_negate[side][dim][0]) +
              wide_t'(term_negate[side][dim][1]);
          total = wide_t'(z0_r3[side][dim]) + own + first + second + carries;
          x1_dist_nxt[side][dim][slot] = dist_sat(DIFF_W'(total));
        end
      end
    end
  end

  always_ff @(posedge i_stage_clk[4]) begin
    x1_dist_r4 <= x1_dist_nxt;
    mod_r4 <= mod_r3;
    shift_r4 <= shift_r3;
  end

  // Stage 5: x1 PEDs
  ped_t [SIDE_N-1:0][DIM_N-1:0][VAL_N-1:0] x1_ped_nxt;
  ped_t [SIDE_N-1:0][DIM_N-1:0][VAL_N-1:0] x1_ped_r5;
  lcw_mod_e mod_r5;

  always_comb begin
    for (int side = 0; side < int'(SIDE_N); side++) begin
      for (int dim = 0; dim < int'(DIM_N); dim++) begin
        for (int slot = 0; slot < int'(VAL_N); slot++) begin
          x1_ped_nxt[side][dim][slot] = ped(x1_dist_r4[side][dim][slot], shift_r4);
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
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_stage_clk(i_stage_clk[8:6]),
        .i_check    (i_tree_load[1]),
        .i_mod      (mod_r5),
        .i_ped_a    (x1_ped_r5[EVEN][dim]),
        .i_ped_b    (x1_ped_r5[ODD][dim]),
        .i_pen      (i_x1_pen[dim]),
        .i_nz       (i_x1_nz[dim]),
        .i_neg      (i_x1_neg[dim]),
        .i_prior_pen(i_x1_prior_pen[dim]),
        .o_mag      (o_x1_mag[dim]),
        .o_negative (o_x1_negative[dim]),
        .o_extrinsic(o_x1_extrinsic[dim]),
        .o_argmin   (o_x1_argmin[dim])
    );
  end

endmodule
