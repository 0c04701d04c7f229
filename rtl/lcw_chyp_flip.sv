// Flip values and flip-path metrics of one tree position
//
// For every label bit of both dimensions we find the PAM value nearest to M's
// cancelled observation whose bit differs from M's, and the metric of the
// path down to this position. The distances to all 32 values give a
// thermometer code, so the nearest allowed value is the highest allowed one
// below the observation or the lowest allowed one at or above it. In a prior
// job each flip also scores the value with the bit flipped whose other label
// bits follow their priors, and takes it only when its distance plus penalty
// is strictly lower. One position enters per cycle with R times the odd
// magnitudes, M's values and the position's priors come one cycle later and
// the metric above the position six cycles later. Shared stages run on gated
// clocks while the position's RE searches, each flip lane only while its bit
// is sent, and the prior logic only for REs of prior jobs.
module lcw_chyp_flip
  import lcw_pkg::*;
  import lcw_chyp_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_test_en,
    input  logic                   i_run,
    input  logic      [FLIP_N-1:0] i_sent,
    input  logic                   i_apr_on,
    input  lcw_e_t    [ DIM_N-1:0] i_e,
    input  lcw_rodd_t              i_odd,
    input  lcw_mod_e               i_mod,
    input  logic                   i_active,
    input  lcw_psh_t               i_pshift,
    input  lcw_sym_t  [ DIM_N-1:0] i_m_sym,
    input  logic      [ BIT_N-1:0] i_nz,
    input  logic      [ BIT_N-1:0] i_neg,
    input  lcw_pen_t  [ BIT_N-1:0] i_pen,
    input  logic                   i_first,
    input  lcw_met_t               i_above,
    output lcw_sym_t  [FLIP_N-1:0] o_sym,
    output lcw_met_t  [FLIP_N-1:0] o_metric,
    output lcw_met_t               o_above
);

  localparam int unsigned STAGE_N = FLIP_LAT;

  typedef logic [SQ_W-1:0] square_t;
  typedef logic signed [2*DIST_SAT_W-1:0] product_t;
  typedef logic [DIM_BIT_N-1:0] dim_neg_t;
  typedef lcw_pen_t [DIM_BIT_N-1:0] dim_pen_t;

  function automatic lcw_dist_t distance(diff_t d);
    return dist_sat(lcw_pkg::DIFF_W'(d));
  endfunction

  function automatic square_t square_of(lcw_dist_t d);
    return square_t'(product_t'(d) * product_t'(d));
  endfunction

  // Priors of one dimension, label bit i at NR bit 2i + d
  function automatic dim_neg_t dim_neg(logic [BIT_N-1:0] neg, int unsigned d);
    dim_neg_t result;
    for (int unsigned i = 0; i < DIM_BIT_N; i++) begin
      result[i] = neg[2*i+d];
    end
    return result;
  endfunction

  function automatic dim_pen_t dim_pen(lcw_pen_t [BIT_N-1:0] pen, int unsigned d);
    dim_pen_t result;
    for (int unsigned i = 0; i < DIM_BIT_N; i++) begin
      result[i] = pen[2*i+d];
    end
    return result;
  endfunction

  function automatic lcw_met_t add_penalty(lcw_met_t ped, lcw_penv_t penalty);
    return sat_add(ped, lcw_met_t'(penalty));
  endfunction

  // Run, sent and prior lines, and the gates of the shared stages
  logic [STAGE_N:1] run_r;
  logic [STAGE_N:1][FLIP_N-1:0] sent_r;
  logic [STAGE_N:1] apr_r;
  logic [STAGE_N:1] run_en;
  logic [STAGE_N:1][FLIP_N-1:0] sent_en;
  logic [STAGE_N:1] apr_en;
  logic [STAGE_N:1] shared_clk;
  logic [4:2] prior_clk;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r  <= '0;
      sent_r <= '0;
      apr_r  <= '0;
    end else begin
      run_r  <= run_en;
      sent_r <= sent_en;
      apr_r  <= apr_en;
    end
  end

  assign run_en  = {run_r[STAGE_N-1:1], i_run};
  assign sent_en = {sent_r[STAGE_N-1:1], i_sent};
  assign apr_en  = {apr_r[STAGE_N-1:1], i_run && i_apr_on};

  for (genvar s = 1; s <= STAGE_N; s++) begin : g_stage
    lcw_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (run_en[s]),
        .i_test_en(i_test_en),
        .o_gclk   (shared_clk[s])
    );
  end

  for (genvar s = 2; s <= 4; s++) begin : g_prior_stage
    lcw_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (apr_en[s]),
        .i_test_en(i_test_en),
        .o_gclk   (prior_clk[s])
    );
  end

  // Stage 1: observation minus R times every value, the values 2i + 1 and
  // -(2i + 1) sitting at levels LEVEL_N / 2 + i and LEVEL_N / 2 - 1 - i
  localparam int unsigned HALF_N = LEVEL_N / 2;

  diff_t [DIM_N-1:0][LEVEL_N-1:0] diff_r1;
  logic zero_r1;
  lcw_mod_e mod_r1;
  logic active_r1;
  lcw_psh_t pshift_r1;

  always_ff @(posedge shared_clk[1]) begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      for (int unsigned i = 0; i < HALF_N; i++) begin
        diff_r1[d][HALF_N+i]   <= diff_t'(i_e[d]) - diff_t'(i_odd[i]);
        diff_r1[d][HALF_N-1-i] <= diff_t'(i_e[d]) + diff_t'(i_odd[i]);
      end
    end
    zero_r1   <= i_odd[0] == '0;
    mod_r1    <= i_mod;
    active_r1 <= i_active;
    pshift_r1 <= i_pshift;
  end

  // Stage 2: nearest allowed value on either side of the observation, and
  // the value whose other label bits follow their priors
  logic [DIM_N-1:0][LEVEL_N-1:0] below;
  logic [LEVEL_N-1:0] grid;
  label_t used;
  label_t [DIM_N-1:0] m_label;
  level_t [DIM_N-1:0] m_level;
  logic [FLIP_N-1:0][LEVEL_N-1:0] allowed;
  logic [FLIP_N-1:0] has_low_nxt;
  logic [FLIP_N-1:0] has_high_nxt;
  level_t [FLIP_N-1:0] low_nxt;
  level_t [FLIP_N-1:0] high_nxt;
  label_t [FLIP_N-1:0] want;
  logic [FLIP_N-1:0][LEVEL_N-1:0] match;
  level_t [FLIP_N-1:0] prior_nxt;

  always_comb begin
    grid = grid_mask(mod_r1);
    used = label_t'((1 << (int'(mod_r1) + 1)) - 1);
    for (int unsigned d = 0; d < DIM_N; d++) begin
      m_level[d] = level_of(i_m_sym[d]);
      m_label[d] = LABEL_TABLE[mod_r1][m_level[d]];
      for (int unsigned j = 0; j < LEVEL_N; j++) begin
        // With R zero every value is equally near, so the lowest allowed one wins
        below[d][j] = !zero_r1 && diff_r1[d][j] > 0;
      end
    end
    for (int unsigned f = 0; f < FLIP_N; f++) begin
      has_low_nxt[f]  = 1'b0;
      has_high_nxt[f] = 1'b0;
      low_nxt[f]      = '0;
      high_nxt[f]     = '0;
      for (int unsigned j = 0; j < LEVEL_N; j++) begin
        allowed[f][j] = grid[j] && (LABEL_TABLE[mod_r1][j][f/DIM_N] != m_label[f%DIM_N][f/DIM_N]);
      end
      for (int unsigned j = 0; j < LEVEL_N; j++) begin
        if (allowed[f][j] && below[f%DIM_N][j]) begin
          has_low_nxt[f] = 1'b1;
          low_nxt[f]     = level_t'(j);
        end
      end
      for (int unsigned j = LEVEL_N; j > 0; j--) begin
        if (allowed[f][j-1] && !below[f%DIM_N][j-1]) begin
          has_high_nxt[f] = 1'b1;
          high_nxt[f]     = level_t'(j - 1);
        end
      end
    end
    for (int unsigned f = 0; f < FLIP_N; f++) begin
      for (int unsigned i = 0; i < LABEL_N; i++) begin
        if (i == f / DIM_N) begin
          want[f][i] = !m_label[f%DIM_N][i];
        end else if (i_nz[2*i+f%DIM_N]) begin
          want[f][i] = i_neg[2*i+f%DIM_N];
        end else begin
          want[f][i] = m_label[f%DIM_N][i];
        end
      end
      prior_nxt[f] = '0;
      for (int unsigned j = 0; j < LEVEL_N; j++) begin
        match[f][j]  = grid[j] && (((LABEL_TABLE[mod_r1][j] ^ want[f]) & used) == '0);
        prior_nxt[f] = prior_nxt[f] | (match[f][j] ? level_t'(j) : '0);
      end
    end
  end

  logic [FLIP_N-1:0] has_low_r2;
  logic [FLIP_N-1:0] has_high_r2;
  level_t [FLIP_N-1:0] low_r2;
  level_t [FLIP_N-1:0] high_r2;
  diff_t [FLIP_N-1:0] low_diff_r2;
  diff_t [FLIP_N-1:0] high_diff_r2;
  level_t [FLIP_N-1:0] prior_r2;
  diff_t [FLIP_N-1:0] prior_diff_r2;
  diff_t [DIM_N-1:0] m_diff_r2;
  level_t [DIM_N-1:0] m_level_r2;
  logic active_r2;
  lcw_mod_e mod_r2;
  lcw_psh_t pshift_r2;
  logic [BIT_N-1:0] neg_r2;
  lcw_pen_t [BIT_N-1:0] pen_r2;

  always_ff @(posedge shared_clk[2]) begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      m_diff_r2[d] <= diff_r1[d][m_level[d]];
    end
    m_level_r2 <= m_level;
    active_r2  <= active_r1;
    mod_r2     <= mod_r1;
    pshift_r2  <= pshift_r1;
  end

  always_ff @(posedge prior_clk[2]) begin
    neg_r2 <= i_neg;
    pen_r2 <= i_pen;
  end

  // Stage 3: pick the nearer side, ties to the lower value, and M's penalties
  logic [FLIP_N-1:0] take_low;
  diff_t [FLIP_N-1:0] side_sum;
  level_t [FLIP_N-1:0] level_r3;
  lcw_dist_t [FLIP_N-1:0] dist_r3;
  level_t [FLIP_N-1:0] prior_r3;
  lcw_dist_t [FLIP_N-1:0] prior_dist_r3;
  lcw_dist_t [DIM_N-1:0] m_dist_r3;
  logic active_r3;
  lcw_mod_e mod_r3;
  lcw_psh_t pshift_r3;
  logic [BIT_N-1:0] neg_r3;
  lcw_pen_t [BIT_N-1:0] pen_r3;
  lcw_penv_t [DIM_N-1:0] m_pen_r3;

  always_comb begin
    for (int unsigned f = 0; f < FLIP_N; f++) begin
      side_sum[f] = low_diff_r2[f] + high_diff_r2[f];
      take_low[f] = has_low_r2[f] && (!has_high_r2[f] || side_sum[f] <= 0);
    end
  end

  always_ff @(posedge shared_clk[3]) begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      m_dist_r3[d] <= distance(m_diff_r2[d]);
    end
    active_r3 <= active_r2;
    mod_r3    <= mod_r2;
    pshift_r3 <= pshift_r2;
  end

  always_ff @(posedge prior_clk[3]) begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      m_pen_r3[d] <=
          pam_penalty(mod_r2, value_of(m_level_r2[d]), dim_neg(neg_r2, d), dim_pen(pen_r2, d));
    end
    neg_r3 <= neg_r2;
    pen_r3 <= pen_r2;
  end

  // Stage 4: squares and the penalties of the flip values
  square_t [FLIP_N-1:0] square_r4;
  square_t [FLIP_N-1:0] prior_square_r4;
  lcw_penv_t [FLIP_N-1:0] pen_r4;
  lcw_penv_t [FLIP_N-1:0] prior_pen_r4;
  level_t [FLIP_N-1:0] level_r4;
  level_t [FLIP_N-1:0] prior_r4;
  square_t [DIM_N-1:0] m_square_r4;
  lcw_penv_t [DIM_N-1:0] m_pen_r4;
  logic active_r4;
  lcw_psh_t pshift_r4;

  always_ff @(posedge shared_clk[4]) begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      m_square_r4[d] <= square_of(m_dist_r3[d]);
    end
    active_r4 <= active_r3;
    pshift_r4 <= pshift_r3;
  end

  always_ff @(posedge prior_clk[4]) begin
    m_pen_r4 <= m_pen_r3;
  end

  // Stage 5: distance plus penalty of each flip value, and M's per dimension.
  // A flag that rides the free clock masks every penalty here, so the stale
  // contents of a closed prior gate never reach a metric.
  lcw_met_t [FLIP_N-1:0] cost_r5;
  lcw_met_t [FLIP_N-1:0] prior_cost_r5;
  level_t [FLIP_N-1:0] level_r5;
  level_t [FLIP_N-1:0] prior_r5;
  lcw_met_t [DIM_N-1:0] m_cost_r5;
  logic active_r5;

  always_ff @(posedge shared_clk[5]) begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      m_cost_r5[d] <=
          add_penalty(ped_scale(m_square_r4[d], pshift_r4), apr_r[4] ? m_pen_r4[d] : '0);
    end
    active_r5 <= active_r4;
  end

  // Stage 6: M's PED of the position, and each flip's choice
  lcw_met_t m_ped_sum_r6;
  logic [FLIP_N-1:0] take_prior_r6;
  lcw_met_t [FLIP_N-1:0] part_r6;
  lcw_met_t [FLIP_N-1:0] prior_part_r6;
  level_t [FLIP_N-1:0] level_r6;
  level_t [FLIP_N-1:0] prior_r6;

  always_ff @(posedge shared_clk[6]) begin
    m_ped_sum_r6 <= active_r5 ? sat_add(m_cost_r5[0], m_cost_r5[1]) : '0;
  end

  // Stage 7: add the metric above the position
  lcw_met_t above_cur;
  lcw_met_t above_r;

  assign above_cur = i_first ? i_above : above_r;

  always_ff @(posedge shared_clk[7]) begin
    above_r <= sat_add(above_cur, m_ped_sum_r6);
  end

  assign o_above = above_r;

  // Flip lanes, stages 2 to 7, with the prior value's stages on gates of their own
  lcw_met_t [FLIP_N-1:0] metric_r7;
  lcw_sym_t [FLIP_N-1:0] sym_r7;

  for (genvar f = 0; f < FLIP_N; f++) begin : g_flip
    logic [STAGE_N:2] lane_clk;
    logic [6:2] prior_lane_clk;

    for (genvar s = 2; s <= STAGE_N; s++) begin : g_stage
      lcw_clock_gate u_gate (
          .i_clk    (i_clk),
          .i_en     (sent_en[s][f]),
          .i_test_en(i_test_en),
          .o_gclk   (lane_clk[s])
      );
    end

    for (genvar s = 2; s <= 6; s++) begin : g_prior_stage
      lcw_clock_gate u_gate (
          .i_clk    (i_clk),
          .i_en     (sent_en[s][f] && apr_en[s]),
          .i_test_en(i_test_en),
          .o_gclk   (prior_lane_clk[s])
      );
    end

    logic   has_low_q;
    logic   has_high_q;
    level_t low_q;
    level_t high_q;
    diff_t  low_diff_q;
    diff_t  high_diff_q;

    always_ff @(posedge lane_clk[2]) begin
      has_low_q   <= has_low_nxt[f];
      has_high_q  <= has_high_nxt[f];
      low_q       <= low_nxt[f];
      high_q      <= high_nxt[f];
      low_diff_q  <= diff_r1[f%DIM_N][low_nxt[f]];
      high_diff_q <= diff_r1[f%DIM_N][high_nxt[f]];
    end

    assign has_low_r2[f]   = has_low_q;
    assign has_high_r2[f]  = has_high_q;
    assign low_r2[f]       = low_q;
    assign high_r2[f]      = high_q;
    assign low_diff_r2[f]  = low_diff_q;
    assign high_diff_r2[f] = high_diff_q;

    level_t prior_q2;
    diff_t  prior_diff_q2;

    always_ff @(posedge prior_lane_clk[2]) begin
      prior_q2      <= prior_nxt[f];
      prior_diff_q2 <= diff_r1[f%DIM_N][prior_nxt[f]];
    end

    assign prior_r2[f]      = prior_q2;
    assign prior_diff_r2[f] = prior_diff_q2;

    level_t    level_q3;
    lcw_dist_t dist_q3;

    always_ff @(posedge lane_clk[3]) begin
      level_q3 <= take_low[f] ? low_r2[f] : high_r2[f];
      dist_q3  <= take_low[f] ? distance(low_diff_r2[f]) : distance(high_diff_r2[f]);
    end

    assign level_r3[f] = level_q3;
    assign dist_r3[f]  = dist_q3;

    level_t    prior_q3;
    lcw_dist_t prior_dist_q3;

    always_ff @(posedge prior_lane_clk[3]) begin
      prior_q3      <= prior_r2[f];
      prior_dist_q3 <= distance(prior_diff_r2[f]);
    end

    assign prior_r3[f]      = prior_q3;
    assign prior_dist_r3[f] = prior_dist_q3;

    square_t square_q4;
    level_t  level_q4;

    always_ff @(posedge lane_clk[4]) begin
      square_q4 <= square_of(dist_r3[f]);
      level_q4  <= level_r3[f];
    end

    assign square_r4[f] = square_q4;
    assign level_r4[f]  = level_q4;

    square_t   prior_square_q4;
    lcw_penv_t pen_q4;
    lcw_penv_t prior_pen_q4;
    level_t    prior_q4;

    always_ff @(posedge prior_lane_clk[4]) begin
      prior_square_q4 <= square_of(prior_dist_r3[f]);
      pen_q4 <= pam_penalty(
          mod_r3, value_of(level_r3[f]), dim_neg(neg_r3, f % DIM_N), dim_pen(pen_r3, f % DIM_N)
      );
      prior_pen_q4 <= pam_penalty(
          mod_r3, value_of(prior_r3[f]), dim_neg(neg_r3, f % DIM_N), dim_pen(pen_r3, f % DIM_N)
      );
      prior_q4 <= prior_r3[f];
    end

    assign prior_square_r4[f] = prior_square_q4;
    assign pen_r4[f]          = pen_q4;
    assign prior_pen_r4[f]    = prior_pen_q4;
    assign prior_r4[f]        = prior_q4;

    lcw_met_t cost_q5;
    level_t   level_q5;

    always_ff @(posedge lane_clk[5]) begin
      cost_q5  <= add_penalty(ped_scale(square_r4[f], pshift_r4), apr_r[4] ? pen_r4[f] : '0);
      level_q5 <= level_r4[f];
    end

    assign cost_r5[f]  = cost_q5;
    assign level_r5[f] = level_q5;

    lcw_met_t prior_cost_q5;
    level_t   prior_q5;

    always_ff @(posedge prior_lane_clk[5]) begin
      prior_cost_q5 <= add_penalty(ped_scale(prior_square_r4[f], pshift_r4), prior_pen_r4[f]);
      prior_q5      <= prior_r4[f];
    end

    assign prior_cost_r5[f] = prior_cost_q5;
    assign prior_r5[f]      = prior_q5;

    // The prior value wins only when strictly cheaper, so zero priors keep
    // the nearest value
    logic     take_prior_q6;
    lcw_met_t part_q6;
    level_t   level_q6;

    always_ff @(posedge lane_clk[6]) begin
      take_prior_q6 <= apr_r[5] && (prior_cost_r5[f] < cost_r5[f]);
      part_q6       <= sat_add(cost_r5[f], m_cost_r5[1-f%DIM_N]);
      level_q6      <= level_r5[f];
    end

    assign take_prior_r6[f] = take_prior_q6;
    assign part_r6[f]       = part_q6;
    assign level_r6[f]      = level_q6;

    lcw_met_t prior_part_q6;
    level_t   prior_q6;

    always_ff @(posedge prior_lane_clk[6]) begin
      prior_part_q6 <= sat_add(prior_cost_r5[f], m_cost_r5[1-f%DIM_N]);
      prior_q6      <= prior_r5[f];
    end

    assign prior_part_r6[f] = prior_part_q6;
    assign prior_r6[f]      = prior_q6;

    lcw_met_t metric_q7;
    lcw_sym_t sym_q7;

    always_ff @(posedge lane_clk[7]) begin
      metric_q7 <= sat_add(take_prior_r6[f] ? prior_part_r6[f] : part_r6[f], above_cur);
      sym_q7    <= value_of(take_prior_r6[f] ? prior_r6[f] : level_r6[f]);
    end

    assign metric_r7[f] = metric_q7;
    assign sym_r7[f]    = sym_q7;

    // An unsent flip lane leaves zero
    assign o_metric[f]  = sent_r[STAGE_N][f] ? metric_r7[f] : '0;
    assign o_sym[f]     = sent_r[STAGE_N][f] ? sym_r7[f] : '0;
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // A sent lane runs with the shared stages
  a_sent_runs :
  assert property (i_sent != '0 |-> i_run);

  // A stage whose gate was closed holds no flip in the next cycle
  for (genvar s = 2; s <= STAGE_N; s++) begin : g_open_checks
    a_run_open :
    assert property (run_r[s] |-> $past(run_r[s-1]));

    a_sent_open :
    assert property ((sent_r[s] & ~$past(sent_r[s-1])) == '0);

    a_apr_open :
    assert property (apr_r[s] |-> run_r[s]);
  end

  for (genvar f = 0; f < FLIP_N; f++) begin : g_flip_checks
    a_idle_zero :
    assert property (!sent_r[STAGE_N][f] |-> o_metric[f] == '0 && o_sym[f] == '0);

    // Every label with the bit flipped names exactly one value of the grid
    a_prior_value :
    assert property (sent_en[2][f] && apr_en[2] |-> $onehot(match[f]));
  end
`endif

endmodule
