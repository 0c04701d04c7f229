// Zigzag rank of every PAM value of one dimension of the top position
//
// Each value s of the 16-level grid gets its distance |E - R s|, and its rank
// counts the allowed values that come before it in the order (distance, s),
// so the nearest value has rank 0 and ties go to the smaller value. The last
// stage loads on i_load and holds, so the three phases of a slot can read it.
module lcw_top_rank
  import lcw_pkg::*;
#(
    localparam int unsigned GRID_N  = 2 ** (SYM_W - 1),
    localparam int unsigned RANK_W  = $clog2(GRID_N),
    localparam int unsigned STAGE_N = 5
) (
    input  logic        [ STAGE_N:1]                 i_stage_clk,
    input  logic                                     i_load,
    input  lcw_z_t                                   i_obs,
    input  lcw_r_t                                   i_r_diag,
    input  logic        [GRID_N-1:0]                 i_level_ok,
    output logic        [GRID_N-1:0][    RANK_W-1:0] o_rank,
    output logic signed [GRID_N-1:0][DIST_SAT_W-1:0] o_dist
);

  localparam int unsigned HALF_N = GRID_N / 2;
  localparam int unsigned MULT_W = R_W + SYM_W - 1;
  localparam int unsigned DIFF_W = Z_W + 1;
  localparam int unsigned MAG_W = Z_W;

  typedef logic signed [MULT_W-1:0] mult_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [MAG_W-1:0] mag_t;
  typedef logic signed [DIST_SAT_W-1:0] dist_t;

  function automatic dist_t saturate(diff_t d);
    if (d > diff_t'(2 ** (DIST_SAT_W - 1) - 1)) begin
      return dist_t'(2 ** (DIST_SAT_W - 1) - 1);
    end else if (d < -diff_t'(2 ** (DIST_SAT_W - 1))) begin
      return dist_t'(-(2 ** (DIST_SAT_W - 1)));
    end
    return dist_t'(d);
  endfunction

  // Stage 1: R times the odd values 1 to 15, shift-add
  mult_t [HALF_N-1:0] mult_r;
  lcw_z_t obs_r1;
  logic [GRID_N-1:0] ok_r1;

  always_ff @(posedge i_stage_clk[1]) begin
    mult_r[0] <= mult_t'(i_r_diag);
    mult_r[1] <= (mult_t'(i_r_diag) <<< 1) + mult_t'(i_r_diag);
    mult_r[2] <= (mult_t'(i_r_diag) <<< 2) + mult_t'(i_r_diag);
    mult_r[3] <= (mult_t'(i_r_diag) <<< 3) - mult_t'(i_r_diag);
    mult_r[4] <= (mult_t'(i_r_diag) <<< 3) + mult_t'(i_r_diag);
    mult_r[5] <= (mult_t'(i_r_diag) <<< 3) + (mult_t'(i_r_diag) <<< 1) + mult_t'(i_r_diag);
    mult_r[6] <= (mult_t'(i_r_diag) <<< 4) - (mult_t'(i_r_diag) <<< 1) - mult_t'(i_r_diag);
    mult_r[7] <= (mult_t'(i_r_diag) <<< 4) - mult_t'(i_r_diag);
    obs_r1 <= i_obs;
    ok_r1 <= i_level_ok;
  end

  // Stage 2: E - R s for s = 2b - 15
  diff_t [GRID_N-1:0] diff_r;
  logic  [GRID_N-1:0] ok_r2;

  always_ff @(posedge i_stage_clk[2]) begin
    for (int unsigned b = 0; b < HALF_N; b++) begin
      diff_r[b]        <= diff_t'(obs_r1) + diff_t'(mult_r[HALF_N-1-b]);
      diff_r[HALF_N+b] <= diff_t'(obs_r1) - diff_t'(mult_r[b]);
    end
    ok_r2 <= ok_r1;
  end

  // Stage 3: distance and saturated difference
  mag_t  [GRID_N-1:0] mag_r;
  dist_t [GRID_N-1:0] dist_r3;
  logic  [GRID_N-1:0] ok_r3;

  always_ff @(posedge i_stage_clk[3]) begin
    for (int unsigned b = 0; b < GRID_N; b++) begin
      mag_r[b]   <= mag_t'(diff_r[b] < 0 ? -diff_r[b] : diff_r[b]);
      dist_r3[b] <= saturate(diff_r[b]);
    end
    ok_r3 <= ok_r2;
  end

  // Stage 4: all pairs, a before b when a < b and |a| <= |b|
  logic [GRID_N-1:0][GRID_N-1:0] first_r;
  dist_t [GRID_N-1:0] dist_r4;
  logic [GRID_N-1:0] ok_r4;

  always_ff @(posedge i_stage_clk[4]) begin
    first_r <= '0;
    for (int unsigned a = 0; a < GRID_N; a++) begin
      for (int unsigned b = a + 1; b < GRID_N; b++) begin
        first_r[a][b] <= mag_r[a] <= mag_r[b];
      end
    end
    dist_r4 <= dist_r3;
    ok_r4   <= ok_r3;
  end

  // Stage 5: rank as the count of allowed values ahead, held for the phases
  logic [GRID_N-1:0][RANK_W-1:0] rank_nxt;

  always_comb begin
    for (int unsigned b = 0; b < GRID_N; b++) begin
      rank_nxt[b] = '0;
      for (int unsigned a = 0; a < GRID_N; a++) begin
        if (a < b) begin
          rank_nxt[b] = rank_nxt[b] + RANK_W'(ok_r4[a] && first_r[a][b]);
        end else if (a > b) begin
          rank_nxt[b] = rank_nxt[b] + RANK_W'(ok_r4[a] && !first_r[b][a]);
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
