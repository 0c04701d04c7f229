// Zigzag rank of every PAM value of both dimensions of the top position
//
// We slice each dimension as the lanes do and note on which side of the sliced
// value the observation lies. Distances then grow in zigzag order from the
// sliced value, towards that side first, and run on along one side once the
// other side is used up, so a value's rank follows from its offset to the
// sliced value. Ties go to the smaller value. The last stage loads on i_load
// and holds, so the three phases of a slot can read it.
module lcw_top_rank
  import lcw_pkg::*;
#(
    localparam int unsigned GRID_N  = 2 ** (SYM_W - 1),
    localparam int unsigned RANK_W  = $clog2(GRID_N),
    localparam int unsigned STAGE_N = 5
) (
    input  logic        [STAGE_N:1]                             i_stage_clk,
    input  logic                                                i_load,
    input  lcw_z_t      [DIM_N-1:0]                             i_obs,
    input  lcw_r_t                                              i_r_diag,
    input  lcw_mod_e                                            i_mod,
    output logic        [DIM_N-1:0][GRID_N-1:0][    RANK_W-1:0] o_rank,
    output logic signed [DIM_N-1:0][GRID_N-1:0][DIST_SAT_W-1:0] o_dist
);

  localparam int unsigned HALF_N = GRID_N / 2;
  localparam int unsigned THR_N = GRID_N - 1;
  localparam int unsigned OBS_DIFF_W = Z_W + 1;

  typedef logic signed [OBS_DIFF_W-1:0] diff_t;
  typedef logic [RANK_W-1:0] index_t;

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

  // A modulation of P values uses grid indices (32 - P) / 2 up to (32 + P) / 2 - 1
  function automatic index_t first_index(lcw_mod_e mod);
    return index_t'((GRID_N - pam_size(mod)) / 2);
  endfunction

  function automatic index_t last_index(lcw_mod_e mod);
    return index_t'((GRID_N + pam_size(mod)) / 2 - 1);
  endfunction

  // Stage 1: R and its two-term multiples. These are the products of
  // lcw_rmul, written out here because each stage has its own gate.
  lcw_rprod_t times1_r;
  lcw_rprod_t times3_r;
  lcw_rprod_t times5_r;
  lcw_rprod_t times7_r;
  lcw_rprod_t times9_r;
  lcw_rprod_t times15_r;
  lcw_rprod_t times17_r;
  lcw_rprod_t times31_r;
  logic r_zero_r1;
  lcw_z_t [DIM_N-1:0] obs_r1;
  lcw_mod_e mod_r1;
  lcw_rprod_t r_wide;

  assign r_wide = lcw_rprod_t'(i_r_diag);

  always_ff @(posedge i_stage_clk[1]) begin
    times1_r  <= r_wide;
    times3_r  <= (r_wide <<< 1) + r_wide;
    times5_r  <= (r_wide <<< 2) + r_wide;
    times7_r  <= (r_wide <<< 3) - r_wide;
    times9_r  <= (r_wide <<< 3) + r_wide;
    times15_r <= (r_wide <<< 4) - r_wide;
    times17_r <= (r_wide <<< 4) + r_wide;
    times31_r <= (r_wide <<< 5) - r_wide;
    r_zero_r1 <= i_r_diag == '0;
    obs_r1    <= i_obs;
    mod_r1    <= i_mod;
  end

  // Stage 2: R times the odd magnitudes, one add each at most
  lcw_rodd_t odd_r;
  logic r_zero_r2;
  lcw_z_t [DIM_N-1:0] obs_r2;
  lcw_mod_e mod_r2;

  always_ff @(posedge i_stage_clk[2]) begin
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
    r_zero_r2 <= r_zero_r1;
    obs_r2    <= obs_r1;
    mod_r2    <= mod_r1;
  end

  // Levels R times 2j, wired from the odd products
  lcw_rlvl_t lvl;

  for (genvar j = 1; j < HALF_N; j++) begin : g_lvl
    localparam int unsigned SHIFT = even_shift(2 * j);
    localparam int unsigned ODD_INDEX = ((2 * j >> SHIFT) - 1) / 2;

    assign lvl[j] = odd_r[ODD_INDEX] <<< SHIFT;
  end

  // Stage 3: E - R s for every grid value s = 2b - 31, and E against every
  // threshold, where threshold i lies at R (2i - 30) between values i and i + 1
  diff_t [DIM_N-1:0][GRID_N-1:0] diff;
  logic [DIM_N-1:0][THR_N-1:0] above;
  logic [THR_N-1:0] force_passed;
  logic [THR_N-1:0] active;
  logic [DIM_N-1:0][THR_N-1:0] passed_r3;
  logic [DIM_N-1:0][GRID_N-1:0] right_r3;
  diff_t [DIM_N-1:0][GRID_N-1:0] diff_r3;
  lcw_mod_e mod_r3;

  // With R = 0 every value lies at the same distance. Slicing to the first
  // value then ranks them in grid order, which is the tie rule.
  always_comb begin
    for (int unsigned i = 0; i < THR_N; i++) begin
      force_passed[i] = 32'(i) < 32'(first_index(mod_r2));
      active[i] = !r_zero_r2 && (32'(i) >= 32'(first_index(mod_r2))) &&
          (32'(i) < 32'(last_index(mod_r2)));
    end
    for (int unsigned d = 0; d < DIM_N; d++) begin
      for (int unsigned b = 0; b < HALF_N; b++) begin
        diff[d][b] = diff_t'(obs_r2[d]) + diff_t'(odd_r[HALF_N-1-b]);
        diff[d][HALF_N+b] = diff_t'(obs_r2[d]) - diff_t'(odd_r[b]);
      end
      for (int unsigned i = 0; i < HALF_N - 1; i++) begin
        above[d][i] = diff_t'(obs_r2[d]) + diff_t'(lvl[HALF_N-1-i]) > 0;
        above[d][HALF_N+i] = diff_t'(obs_r2[d]) > diff_t'(lvl[i+1]);
      end
      above[d][HALF_N-1] = obs_r2[d] > 0;
    end
  end

  always_ff @(posedge i_stage_clk[3]) begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      passed_r3[d] <= force_passed | (above[d] & active);
      for (int unsigned b = 0; b < GRID_N; b++) begin
        right_r3[d][b] <= diff[d][b] > 0;
        diff_r3[d][b]  <= diff[d][b];
      end
    end
    mod_r3 <= mod_r2;
  end

  // Stage 4: sliced index n where the thermometer of passed thresholds ends,
  // whether E lies above R s_n, which puts the next larger value first, and
  // the saturated distances
  logic [DIM_N-1:0][GRID_N-1:0] edge_at;
  index_t [DIM_N-1:0] slice_index;
  logic [DIM_N-1:0] right_first;
  index_t [DIM_N-1:0] slice_r4;
  logic [DIM_N-1:0] right_first_r4;
  lcw_dist_t [DIM_N-1:0][GRID_N-1:0] dist_r4;
  index_t first_r4;
  index_t last_r4;

  always_comb begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      edge_at[d] = ~{1'b0, passed_r3[d]} & {passed_r3[d], 1'b1};
      slice_index[d] = '0;
      for (int unsigned b = 0; b < GRID_N; b++) begin
        slice_index[d] = slice_index[d] | (edge_at[d][b] ? index_t'(b) : '0);
      end
      right_first[d] = |(edge_at[d] & right_r3[d]);
    end
  end

  always_ff @(posedge i_stage_clk[4]) begin
    slice_r4       <= slice_index;
    right_first_r4 <= right_first;
    for (int unsigned d = 0; d < DIM_N; d++) begin
      for (int unsigned b = 0; b < GRID_N; b++) begin
        dist_r4[d][b] <= dist_sat(DIFF_W'(diff_r3[d][b]));
      end
    end
    first_r4 <= first_index(mod_r3);
    last_r4  <= last_index(mod_r3);
  end

  // Stage 5: a value k places above n comes after k values on its own side
  // and after min(left, k) values below n, or min(left, k - 1) when the
  // larger side goes first. Values below n mirror this.
  index_t [DIM_N-1:0][GRID_N-1:0] rank_nxt;

  always_comb begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      index_t below;
      index_t beyond;
      below  = slice_r4[d] - first_r4;
      beyond = last_r4 - slice_r4[d];
      for (int unsigned b = 0; b < GRID_N; b++) begin
        index_t offset;
        index_t other;
        if (index_t'(b) > slice_r4[d]) begin
          offset = index_t'(b) - slice_r4[d];
          other = right_first_r4[d] ? offset - 1'b1 : offset;
          rank_nxt[d][b] = offset + ((below < other) ? below : other);
        end else begin
          offset = slice_r4[d] - index_t'(b);
          other = right_first_r4[d] ? offset : offset - 1'b1;
          rank_nxt[d][b] = (offset == '0) ? '0 : offset + ((beyond < other) ? beyond : other);
        end
      end
    end
  end

  always_ff @(posedge i_stage_clk[5]) begin
    if (i_load) begin
      o_rank <= rank_nxt;
      o_dist <= dist_r4;
    end
  end

endmodule
