// One tree position for one candidate lane
//
// We cancel the interference of the positions above from the rotated value,
// slice both dimensions on the position's PAM grid and form the position's
// PED, with the prior penalties of the sliced values added. R(k,k) times the
// levels and the odd magnitudes comes from outside, formed once per position
// and shared by the lanes. The pipeline takes a new candidate every cycle.
// Each stage runs on its own gated clock, opened only while the stage before
// holds a candidate, and the outputs read as zero in every cycle that
// delivers none.
module lcw_lane_pos
  import lcw_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_test_en,
    input  logic                                 i_run,
    input  lcw_z_t    [DIM_N-1:0]                i_z,
    input  lcw_r_t    [POS_N-1:0][    DIM_N-1:0] i_r_row,
    input  lcw_sym_t  [POS_N-1:0][    DIM_N-1:0] i_sym,
    input  lcw_mod_e                             i_mod,
    input  lcw_rlvl_t                            i_lvl,
    input  lcw_rodd_t                            i_odd,
    input  lcw_psh_t                             i_pshift,
    input  logic      [DIM_N-1:0][DIM_BIT_N-1:0] i_neg,
    input  lcw_pen_t  [DIM_N-1:0][DIM_BIT_N-1:0] i_pen,
    output lcw_e_t    [DIM_N-1:0]                o_e,
    output lcw_sym_t  [DIM_N-1:0]                o_sym,
    output lcw_met_t                             o_ped,
    output logic                                 o_run
);

  // R times a PAM value stays below 2^21 in magnitude, and e below 2^25
  localparam int unsigned PROD_W = R_W + SYM_W - 1;
  localparam int unsigned SUM_W = PROD_W + 4;
  localparam int unsigned TERM_N = 2 * POS_N;
  localparam int unsigned GROUP_N = 3;
  localparam int unsigned LEVEL_N = PAM_MAX / 2 - 1;
  localparam int unsigned THR_N = PAM_MAX - 1;
  localparam int unsigned INDEX_W = $clog2(PAM_MAX);
  localparam int unsigned ODD_W = INDEX_W - 1;
  localparam int unsigned PEN_SUM_W = PENV_W + 1;
  localparam int unsigned MET_SUM_W = MET_W + 2;

  // Cancellation sign of every product, set where the term is subtracted
  localparam logic [DIM_N-1:0][TERM_N-1:0] TERM_NEG = {8'hff, 8'h55};

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [SQ_W-1:0] sq_t;
  typedef logic signed [2*DIST_SAT_W-1:0] sq_signed_t;
  typedef logic [PEN_SUM_W-1:0] pen_sum_t;
  typedef logic [MET_SUM_W-1:0] met_sum_t;

  // Signed R times a signed symbol, one shifted copy of R per symbol bit
  function automatic prod_t pam_mul(lcw_r_t r, lcw_sym_t s);
    prod_t r_wide;
    prod_t sum;
    r_wide = prod_t'(r);
    sum = '0;
    for (int unsigned b = 0; b < SYM_W - 1; b++) begin
      if (s[b]) begin
        sum = sum + (r_wide <<< b);
      end
    end
    if (s[SYM_W-1]) begin
      sum = sum - (r_wide <<< (SYM_W - 1));
    end
    return sum;
  endfunction

  // Threshold i sits at 2 (i - 15) R. On a grid of P values only the middle
  // P - 1 thresholds count, so we force those below to passed and those above
  // to not passed. The passed thresholds then stay a thermometer code.
  function automatic logic [THR_N-1:0] forced_passed(lcw_mod_e mod);
    logic [THR_N-1:0] mask;
    int unsigned half;
    half = pam_size(mod) / 2 - 1;
    for (int unsigned i = 0; i < THR_N; i++) begin
      mask[i] = i < LEVEL_N - half;
    end
    return mask;
  endfunction

  function automatic logic [THR_N-1:0] active_thresholds(lcw_mod_e mod);
    logic [THR_N-1:0] mask;
    int unsigned half;
    half = pam_size(mod) / 2 - 1;
    for (int unsigned i = 0; i < THR_N; i++) begin
      mask[i] = (i >= LEVEL_N - half) && (i <= LEVEL_N + half);
    end
    return mask;
  endfunction

  // Run line and one clock gate per stage
  logic [LAT_LANE_POS:1] run_r;
  logic [LAT_LANE_POS:1] stage_en;
  logic [LAT_LANE_POS:1] stage_clk;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= '0;
    end else begin
      run_r <= {run_r[LAT_LANE_POS-1:1], i_run};
    end
  end

  assign stage_en = {run_r[LAT_LANE_POS-1:1], i_run};

  for (genvar s = 1; s <= LAT_LANE_POS; s++) begin : g_stage
    lcw_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (stage_en[s]),
        .i_test_en(i_test_en),
        .o_gclk   (stage_clk[s])
    );
  end

  // Stage 1: products R(k,j) x_j, signs applied in stage 2
  prod_t [DIM_N-1:0][TERM_N-1:0] term_r;
  lcw_z_t [DIM_N-1:0] z_r1;
  lcw_mod_e mod_r1;

  always_ff @(posedge stage_clk[1]) begin
    for (int unsigned j = 0; j < POS_N; j++) begin
      term_r[0][2*j]   <= pam_mul(i_r_row[j][0], i_sym[j][0]);
      term_r[0][2*j+1] <= pam_mul(i_r_row[j][1], i_sym[j][1]);
      term_r[1][2*j]   <= pam_mul(i_r_row[j][0], i_sym[j][1]);
      term_r[1][2*j+1] <= pam_mul(i_r_row[j][1], i_sym[j][0]);
    end
    z_r1   <= i_z;
    mod_r1 <= i_mod;
  end

  // Stage 2: three partial sums per dimension
  sum_t [DIM_N-1:0][TERM_N-1:0] signed_term;
  sum_t [DIM_N-1:0][GROUP_N-1:0] part_r;
  lcw_mod_e mod_r2;

  always_comb begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      for (int unsigned i = 0; i < TERM_N; i++) begin
        signed_term[d][i] = TERM_NEG[d][i] ? -sum_t'(term_r[d][i]) : sum_t'(term_r[d][i]);
      end
    end
  end

  always_ff @(posedge stage_clk[2]) begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      part_r[d][0] <= sum_t'(z_r1[d]) + signed_term[d][0] + signed_term[d][1];
      part_r[d][1] <= signed_term[d][2] + signed_term[d][3] + signed_term[d][4];
      part_r[d][2] <= signed_term[d][5] + signed_term[d][6] + signed_term[d][7];
    end
    mod_r2 <= mod_r1;
  end

  // Stage 3: cancelled observation
  sum_t [DIM_N-1:0] e_r3;
  lcw_mod_e mod_r3;

  always_ff @(posedge stage_clk[3]) begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      e_r3[d] <= part_r[d][0] + part_r[d][1] + part_r[d][2];
    end
    mod_r3 <= mod_r2;
  end

  // Stage 4: compare against R times every decision level
  logic [THR_N-1:0] force_passed;
  logic [THR_N-1:0] active;
  logic [DIM_N-1:0][THR_N-1:0] above;
  logic [DIM_N-1:0][THR_N-1:0] passed_r;
  sum_t [DIM_N-1:0] e_r4;
  lcw_mod_e mod_r4;

  always_comb begin
    force_passed = forced_passed(mod_r3);
    active = active_thresholds(mod_r3);
    for (int unsigned d = 0; d < DIM_N; d++) begin
      for (int unsigned i = 0; i < LEVEL_N; i++) begin
        above[d][i] = e_r3[d] + sum_t'(i_lvl[LEVEL_N-i]) > 0;
        above[d][LEVEL_N+1+i] = e_r3[d] > sum_t'(i_lvl[i+1]);
      end
      above[d][LEVEL_N] = e_r3[d] > 0;
    end
  end

  always_ff @(posedge stage_clk[4]) begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      passed_r[d] <= force_passed | (above[d] & active);
    end
    e_r4   <= e_r3;
    mod_r4 <= mod_r3;
  end

  // Stage 5: the sliced value 2b - 31 sits where the thermometer ends, at
  // grid index b, and selects R times its magnitude
  logic [DIM_N-1:0][PAM_MAX-1:0] edge_at;
  logic [DIM_N-1:0][INDEX_W-1:0] index;
  logic [DIM_N-1:0][ODD_W-1:0] odd_index;
  lcw_sym_t [DIM_N-1:0] sym;
  lcw_sym_t [DIM_N-1:0] sym_r5;
  lcw_rprod_t [DIM_N-1:0] slice_r5;
  sum_t [DIM_N-1:0] e_r5;
  lcw_mod_e mod_r5;
  lcw_psh_t pshift_r5;

  always_comb begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      edge_at[d] = ~{1'b0, passed_r[d]} & {passed_r[d], 1'b1};
      index[d]   = '0;
      for (int unsigned b = 0; b < PAM_MAX; b++) begin
        index[d] = index[d] | (edge_at[d][b] ? INDEX_W'(b) : '0);
      end
      sym[d] = {~index[d][INDEX_W-1], index[d][INDEX_W-2:0], 1'b1};
      odd_index[d] = index[d][ODD_W-1:0] ^ {ODD_W{~index[d][INDEX_W-1]}};
    end
  end

  always_ff @(posedge stage_clk[5]) begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      sym_r5[d]   <= sym[d];
      slice_r5[d] <= i_odd[odd_index[d]];
    end
    e_r5      <= e_r4;
    mod_r5    <= mod_r4;
    pshift_r5 <= i_pshift;
  end

  // Penalty gates open only for a candidate with a non-zero prior. Their flag
  // line rides the free clock and masks the penalty at the last add, so a
  // closed gate's stale priors never reach o_ped.
  logic pen_any;
  logic [7:5] pen_on_r;
  logic [7:5] pen_en;
  logic [7:5] pen_clk;

  assign pen_any = run_r[4] && (i_pen != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pen_on_r <= '0;
    end else begin
      pen_on_r <= {pen_on_r[6:5], pen_any};
    end
  end

  assign pen_en = {pen_on_r[6:5], pen_any};

  for (genvar s = 5; s <= 7; s++) begin : g_pen_stage
    lcw_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (pen_en[s]),
        .i_test_en(i_test_en),
        .o_gclk   (pen_clk[s])
    );
  end

  // Stage 5: priors of the position
  logic [DIM_N-1:0][DIM_BIT_N-1:0] neg_r5;
  lcw_pen_t [DIM_N-1:0][DIM_BIT_N-1:0] pen_r5;

  always_ff @(posedge pen_clk[5]) begin
    neg_r5 <= i_neg;
    pen_r5 <= i_pen;
  end

  // Stage 6: distance to the sliced point
  lcw_dist_t [DIM_N-1:0] dist_r6;
  lcw_sym_t [DIM_N-1:0] sym_r6;
  sum_t [DIM_N-1:0] e_r6;
  lcw_psh_t pshift_r6;

  always_ff @(posedge stage_clk[6]) begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      if (sym_r5[d][SYM_W-1]) begin
        dist_r6[d] <= dist_sat(DIFF_W'(e_r5[d] + sum_t'(slice_r5[d])));
      end else begin
        dist_r6[d] <= dist_sat(DIFF_W'(e_r5[d] - sum_t'(slice_r5[d])));
      end
    end
    sym_r6    <= sym_r5;
    e_r6      <= e_r5;
    pshift_r6 <= pshift_r5;
  end

  // Stage 6: penalty of each sliced value
  lcw_penv_t [DIM_N-1:0] pen_dim_r6;

  always_ff @(posedge pen_clk[6]) begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      pen_dim_r6[d] <= pam_penalty(mod_r5, sym_r5[d], neg_r5[d], pen_r5[d]);
    end
  end

  // Stage 7: squares
  sq_t [DIM_N-1:0] square_r7;
  lcw_sym_t [DIM_N-1:0] sym_r7;
  sum_t [DIM_N-1:0] e_r7;
  lcw_psh_t pshift_r7;

  always_ff @(posedge stage_clk[7]) begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      square_r7[d] <= sq_t'(sq_signed_t'(dist_r6[d]) * sq_signed_t'(dist_r6[d]));
    end
    sym_r7    <= sym_r6;
    e_r7      <= e_r6;
    pshift_r7 <= pshift_r6;
  end

  // Stage 7: penalty of the position
  pen_sum_t pen_sum_r7;

  always_ff @(posedge pen_clk[7]) begin
    pen_sum_r7 <= pen_sum_t'(pen_dim_r6[0]) + pen_sum_t'(pen_dim_r6[1]);
  end

  // Stage 8: PED of both dimensions plus the penalty
  lcw_met_t [DIM_N-1:0] ped_dim;
  pen_sum_t pen_used;
  met_sum_t ped_total;
  lcw_e_t [DIM_N-1:0] e_r8;
  lcw_sym_t [DIM_N-1:0] sym_r8;
  lcw_met_t ped_r8;

  always_comb begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      ped_dim[d] = ped_scale(square_r7[d], pshift_r7);
    end
    pen_used  = pen_on_r[7] ? pen_sum_r7 : '0;
    ped_total = met_sum_t'(ped_dim[0]) + met_sum_t'(ped_dim[1]) + met_sum_t'(pen_used);
  end

  always_ff @(posedge stage_clk[8]) begin
    ped_r8 <= (ped_total > met_sum_t'(MET_MAX)) ? MET_MAX : lcw_met_t'(ped_total);
    sym_r8 <= sym_r7;
    for (int unsigned d = 0; d < DIM_N; d++) begin
      e_r8[d] <= lcw_e_t'(e_r7[d]);
    end
  end

  assign o_run = run_r[LAT_LANE_POS];
  assign o_e   = o_run ? e_r8 : '0;
  assign o_sym = o_run ? sym_r8 : '0;
  assign o_ped = o_run ? ped_r8 : '0;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // A delivered candidate passed every stage with its gate open
  a_run_line :
  assert property (o_run |-> $past(i_run, LAT_LANE_POS));

  a_sym_odd :
  assert property (o_run |-> o_sym[0][0] && o_sym[1][0]);

  // Distance-only PED of the candidate in stage 8, for the checks below
  met_sum_t dist_ped;
  assign dist_ped = met_sum_t'(ped_dim[0]) + met_sum_t'(ped_dim[1]);

  // Zero priors add nothing, and a penalty never lowers the PED
  a_pen_zero :
  assert property (run_r[4] && i_pen == '0 |-> ##4 o_ped == (($past(
      dist_ped
  ) > met_sum_t'(MET_MAX)) ? MET_MAX : lcw_met_t'($past(
      dist_ped
  ))));

  a_pen_floor :
  assert property (run_r[7] && dist_ped <= met_sum_t'(MET_MAX) |=> ped_r8 >= lcw_met_t'($past(
      dist_ped
  )));

  // Ten converted priors of at most 127 x 2^14 / 2^7 each
  a_pen_bound :
  assert property (run_r[7] && pen_on_r[7] |-> pen_sum_r7 <= pen_sum_t'(2 * DIM_BIT_N * PRIOR_MAX * 2 ** (RECIP_FRAC - WEIGHT_CAP_E)));

  // R(k,k) is never negative, so the passed levels form a thermometer code
  for (genvar d = 0; d < DIM_N; d++) begin : g_dim_checks
    a_thermometer :
    assert property (run_r[4] |-> $onehot(edge_at[d]));
  end

  // Nothing leaves a closed pipeline
  a_idle_zero :
  assert property (!o_run |-> o_e == '0 && o_sym == '0 && o_ped == '0);
`endif

endmodule
