// Flip values and flip-path metrics of one tree position
//
// For every label bit of both dimensions we find the PAM value nearest to M's
// cancelled observation whose bit differs from M's, and the metric of the
// path down to this position. The distances to all 32 values give a
// thermometer code, so the nearest allowed value is the highest allowed one
// below the observation or the lowest allowed one at or above it. One
// position enters per cycle with R times the odd magnitudes, M's values come
// one cycle later and the metric above the position five cycles later. The
// part shared by all flips runs on gated clocks while the position's RE
// searches, and each flip lane only while its bit is sent, so an unsent lane
// leaves zero.
module lcw_chyp_flip
  import lcw_pkg::*;
  import lcw_chyp_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_test_en,
    input  logic                   i_run,
    input  logic      [FLIP_N-1:0] i_sent,
    input  lcw_e_t    [ DIM_N-1:0] i_e,
    input  lcw_rodd_t              i_odd,
    input  lcw_mod_e               i_mod,
    input  logic                   i_active,
    input  lcw_sym_t  [ DIM_N-1:0] i_m_sym,
    input  logic                   i_first,
    input  lcw_met_t               i_above,
    output lcw_sym_t  [FLIP_N-1:0] o_sym,
    output lcw_met_t  [FLIP_N-1:0] o_metric,
    output lcw_met_t               o_above
);

  // A symmetric distance squares to below 2^(2 DIST_SAT_W - 2), so one PED
  // fits a metric and only the sums saturate
  localparam int unsigned PED_W = 2 * (DIST_SAT_W - 1) - PED_SHIFT;

  typedef logic signed [DIST_SAT_W-1:0] dist_t;
  typedef logic [PED_W-1:0] ped_t;

  function automatic dist_t saturate(diff_t d);
    if (d > diff_t'(2 ** (DIST_SAT_W - 1) - 1)) begin
      return dist_t'(2 ** (DIST_SAT_W - 1) - 1);
    end else if (d < -diff_t'(2 ** (DIST_SAT_W - 1) - 1)) begin
      return dist_t'(-(2 ** (DIST_SAT_W - 1) - 1));
    end
    return dist_t'(d);
  endfunction

  function automatic ped_t ped_of(dist_t d);
    logic signed [2*DIST_SAT_W-1:0] square;
    square = d * d;
    return ped_t'(square >> PED_SHIFT);
  endfunction

  // Run and sent lines, and the gates of the shared stages
  localparam int unsigned STAGE_N = 6;

  logic [STAGE_N:1] run_r;
  logic [STAGE_N:1][FLIP_N-1:0] sent_r;
  logic [STAGE_N:1] run_en;
  logic [STAGE_N:1][FLIP_N-1:0] sent_en;
  logic [STAGE_N:1] shared_clk;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r  <= '0;
      sent_r <= '0;
    end else begin
      run_r  <= run_en;
      sent_r <= sent_en;
    end
  end

  assign run_en  = {run_r[STAGE_N-1:1], i_run};
  assign sent_en = {sent_r[STAGE_N-1:1], i_sent};

  for (genvar s = 1; s <= STAGE_N; s++) begin : g_stage
    lcw_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (run_en[s]),
        .i_test_en(i_test_en),
        .o_gclk   (shared_clk[s])
    );
  end

  // Stage 1: observation minus R times every value, the values 2i + 1 and
  // -(2i + 1) sitting at levels LEVEL_N / 2 + i and LEVEL_N / 2 - 1 - i
  localparam int unsigned HALF_N = LEVEL_N / 2;

  diff_t [DIM_N-1:0][LEVEL_N-1:0] diff_r1;
  logic zero_r1;
  lcw_mod_e mod_r1;
  logic active_r1;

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
  end

  // Stage 2: nearest allowed value on either side of the observation
  logic [DIM_N-1:0][LEVEL_N-1:0] below;
  logic [LEVEL_N-1:0] grid;
  label_t [DIM_N-1:0] m_label;
  level_t [DIM_N-1:0] m_level;
  logic [FLIP_N-1:0][LEVEL_N-1:0] allowed;
  logic [FLIP_N-1:0] has_low_nxt;
  logic [FLIP_N-1:0] has_high_nxt;
  level_t [FLIP_N-1:0] low_nxt;
  level_t [FLIP_N-1:0] high_nxt;

  always_comb begin
    grid = grid_mask(mod_r1);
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
  end

  logic [FLIP_N-1:0] has_low_r2;
  logic [FLIP_N-1:0] has_high_r2;
  level_t [FLIP_N-1:0] low_r2;
  level_t [FLIP_N-1:0] high_r2;
  diff_t [FLIP_N-1:0] low_diff_r2;
  diff_t [FLIP_N-1:0] high_diff_r2;
  diff_t [DIM_N-1:0] m_diff_r2;
  logic active_r2;

  always_ff @(posedge shared_clk[2]) begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      m_diff_r2[d] <= diff_r1[d][m_level[d]];
    end
    active_r2 <= active_r1;
  end

  // Stage 3: pick the nearer side, ties to the lower value
  logic [FLIP_N-1:0] take_low;
  diff_t [FLIP_N-1:0] side_sum;
  level_t [FLIP_N-1:0] level_r3;
  dist_t [FLIP_N-1:0] dist_r3;
  dist_t [DIM_N-1:0] m_dist_r3;
  logic active_r3;

  always_comb begin
    for (int unsigned f = 0; f < FLIP_N; f++) begin
      side_sum[f] = low_diff_r2[f] + high_diff_r2[f];
      take_low[f] = has_low_r2[f] && (!has_high_r2[f] || side_sum[f] <= 0);
    end
  end

  always_ff @(posedge shared_clk[3]) begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      m_dist_r3[d] <= saturate(m_diff_r2[d]);
    end
    active_r3 <= active_r2;
  end

  // Stage 4: squares
  ped_t [FLIP_N-1:0] ped_r4;
  ped_t [DIM_N-1:0] m_ped_r4;
  level_t [FLIP_N-1:0] level_r4;
  logic active_r4;

  always_ff @(posedge shared_clk[4]) begin
    for (int unsigned d = 0; d < DIM_N; d++) begin
      m_ped_r4[d] <= ped_of(m_dist_r3[d]);
    end
    active_r4 <= active_r3;
  end

  // Stage 5: this position's PED of each flip path, and M's
  lcw_met_t [FLIP_N-1:0] part_r5;
  lcw_met_t m_ped_sum_r5;
  level_t [FLIP_N-1:0] level_r5;

  always_ff @(posedge shared_clk[5]) begin
    m_ped_sum_r5 <= active_r4 ? sat_add(lcw_met_t'(m_ped_r4[0]), lcw_met_t'(m_ped_r4[1])) : '0;
  end

  // Stage 6: add the metric above the position
  lcw_met_t above_cur;
  lcw_met_t above_r;

  assign above_cur = i_first ? i_above : above_r;

  always_ff @(posedge shared_clk[6]) begin
    above_r <= sat_add(above_cur, m_ped_sum_r5);
  end

  assign o_above = above_r;

  // Flip lanes, stages 2 to 6
  lcw_met_t [FLIP_N-1:0] metric_r6;
  lcw_sym_t [FLIP_N-1:0] sym_r6;

  for (genvar f = 0; f < FLIP_N; f++) begin : g_flip
    logic [STAGE_N:2] lane_clk;

    for (genvar s = 2; s <= STAGE_N; s++) begin : g_stage
      lcw_clock_gate u_gate (
          .i_clk    (i_clk),
          .i_en     (sent_en[s][f]),
          .i_test_en(i_test_en),
          .o_gclk   (lane_clk[s])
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

    level_t level_q3;
    dist_t  dist_q3;

    always_ff @(posedge lane_clk[3]) begin
      level_q3 <= take_low[f] ? low_r2[f] : high_r2[f];
      dist_q3  <= take_low[f] ? saturate(low_diff_r2[f]) : saturate(high_diff_r2[f]);
    end

    assign level_r3[f] = level_q3;
    assign dist_r3[f]  = dist_q3;

    ped_t   ped_q4;
    level_t level_q4;

    always_ff @(posedge lane_clk[4]) begin
      ped_q4   <= ped_of(dist_r3[f]);
      level_q4 <= level_r3[f];
    end

    assign ped_r4[f]   = ped_q4;
    assign level_r4[f] = level_q4;

    lcw_met_t part_q5;
    level_t   level_q5;

    always_ff @(posedge lane_clk[5]) begin
      part_q5  <= sat_add(lcw_met_t'(ped_r4[f]), lcw_met_t'(m_ped_r4[1-f%DIM_N]));
      level_q5 <= level_r4[f];
    end

    assign part_r5[f]  = part_q5;
    assign level_r5[f] = level_q5;

    lcw_met_t metric_q6;
    lcw_sym_t sym_q6;

    always_ff @(posedge lane_clk[6]) begin
      metric_q6 <= sat_add(part_r5[f], above_cur);
      sym_q6    <= value_of(level_r5[f]);
    end

    assign metric_r6[f] = metric_q6;
    assign sym_r6[f]    = sym_q6;

    // An unsent flip lane leaves zero
    assign o_metric[f]  = sent_r[STAGE_N][f] ? metric_r6[f] : '0;
    assign o_sym[f]     = sent_r[STAGE_N][f] ? sym_r6[f] : '0;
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
  end

  for (genvar f = 0; f < FLIP_N; f++) begin : g_idle_checks
    a_idle_zero :
    assert property (!sent_r[STAGE_N][f] |-> o_metric[f] == '0 && o_sym[f] == '0);
  end

  // A PED stays below MET_MAX, at most (2^19 - 1)^2 >> 12
  localparam longint unsigned DIST_MAX = 2 ** (DIST_SAT_W - 1) - 1;
  localparam longint unsigned PED_MAX = (DIST_MAX * DIST_MAX) >> PED_SHIFT;

  for (genvar f = 0; f < FLIP_N; f++) begin : g_ped_checks
    a_ped_range :
    assert property (sent_r[4][f] |-> longint'(ped_r4[f]) <= PED_MAX);
  end

  for (genvar d = 0; d < DIM_N; d++) begin : g_m_ped_checks
    a_m_ped_range :
    assert property (run_r[4] |-> longint'(m_ped_r4[d]) <= PED_MAX);
  end
`endif

endmodule
