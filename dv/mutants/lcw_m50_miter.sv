// Miter of the top search stage and its copy with mutant m50 in the ranking
module lcw_m50_miter
  import lcw_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_test_en,
    input lcw_desc_t [CTX_N-1:0] i_ctx,
    input lcw_slot_t             i_tap,
    input lcw_sb_t               i_sb
);

  localparam int unsigned GRID_N = 2 ** (SYM_W - 1);
  localparam int unsigned RANK_W = $clog2(GRID_N);
  localparam int unsigned SEL_WAIT = LAT_TOP - 10;
  localparam int unsigned SEL_DEPTH = 2;
  localparam int unsigned SB_DEPTH = 4;

  typedef logic signed [DIST_SAT_W-1:0] dist_t;

  // The two saturated values: the unchanged ranking gives LOW, the mutant HIGH.
  // The differ task relates LOW to HIGH - 1 instead, a pair whose squares are
  // not equal, and its square lemma must fail.
  localparam dist_t HIGH = dist_t'(2 ** (DIST_SAT_W - 1) - 1);
  localparam dist_t LOW = -HIGH;
`ifdef LCW_M50_DIFFER
  localparam dist_t PAIRED = HIGH - 1'b1;
`else
  localparam dist_t PAIRED = HIGH;
`endif

  typedef struct packed {
    lcw_sb_t                sb;
    lcw_lane_t [LANE_N-1:0] lane;
  } top_out_t;

  top_out_t gold;
  top_out_t mutant;

  lcw_top u_gold (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_ctx    (i_ctx),
      .i_tap    (i_tap),
      .i_sb     (i_sb),
      .o_sb     (gold.sb),
      .o_lane   (gold.lane)
  );

  lcw_top_mutant u_mutant (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_ctx    (i_ctx),
      .i_tap    (i_tap),
      .i_sb     (i_sb),
      .o_sb     (mutant.sb),
      .o_lane   (mutant.lane)
  );

  // A distance of the mutant stands for the same distance of the unchanged
  // copy, or is PAIRED where that one is LOW
  function automatic logic related(dist_t golden, dist_t changed);
    return changed == golden || (golden == LOW && changed == PAIRED);
  endfunction

  // The allowed values of one dimension have distinct ranks
  function automatic logic ranks_distinct(logic [GRID_N-1:0][RANK_W-1:0] ranks,
                                          logic [GRID_N-1:0] ok);
    logic distinct;
    distinct = 1'b1;
    for (int unsigned a = 0; a < GRID_N; a++) begin
      for (int unsigned b = a + 1; b < GRID_N; b++) begin
        if (ok[a] && ok[b] && ranks[a] == ranks[b]) begin
          distinct = 1'b0;
        end
      end
    end
    return distinct;
  endfunction

  // The proof starts in reset
  /* verilator lint_off PROCASSINIT */
  logic started_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Registers of the two copies that hold no distance
  logic ranking_same;
  logic slot_map_same;
  logic stores_same;
  logic control_same;
  logic lanes_same;

  assign ranking_same = u_gold.u_rank.times1_r == u_mutant.u_rank.times1_r &&
      u_gold.u_rank.times3_r == u_mutant.u_rank.times3_r &&
      u_gold.u_rank.times5_r == u_mutant.u_rank.times5_r &&
      u_gold.u_rank.times7_r == u_mutant.u_rank.times7_r &&
      u_gold.u_rank.times9_r == u_mutant.u_rank.times9_r &&
      u_gold.u_rank.times15_r == u_mutant.u_rank.times15_r &&
      u_gold.u_rank.times17_r == u_mutant.u_rank.times17_r &&
      u_gold.u_rank.times31_r == u_mutant.u_rank.times31_r &&
      u_gold.u_rank.r_zero_r1 == u_mutant.u_rank.r_zero_r1 &&
      u_gold.u_rank.obs_r1 == u_mutant.u_rank.obs_r1 &&
      u_gold.u_rank.mod_r1 == u_mutant.u_rank.mod_r1 &&
      u_gold.u_rank.odd_r == u_mutant.u_rank.odd_r &&
      u_gold.u_rank.r_zero_r2 == u_mutant.u_rank.r_zero_r2 &&
      u_gold.u_rank.obs_r2 == u_mutant.u_rank.obs_r2 &&
      u_gold.u_rank.mod_r2 == u_mutant.u_rank.mod_r2 &&
      u_gold.u_rank.passed_r3 == u_mutant.u_rank.passed_r3 &&
      u_gold.u_rank.right_r3 == u_mutant.u_rank.right_r3 &&
      u_gold.u_rank.diff_r3 == u_mutant.u_rank.diff_r3 &&
      u_gold.u_rank.mod_r3 == u_mutant.u_rank.mod_r3 &&
      u_gold.u_rank.slice_r4 == u_mutant.u_rank.slice_r4 &&
      u_gold.u_rank.right_first_r4 == u_mutant.u_rank.right_first_r4 &&
      u_gold.u_rank.first_r4 == u_mutant.u_rank.first_r4 &&
      u_gold.u_rank.last_r4 == u_mutant.u_rank.last_r4 &&
      u_gold.u_rank.o_rank == u_mutant.u_rank.o_rank;

  assign slot_map_same = u_gold.u_slot_map.part_r == u_mutant.u_slot_map.part_r &&
      u_gold.u_slot_map.end_r == u_mutant.u_slot_map.end_r &&
      u_gold.u_slot_map.passed_r == u_mutant.u_slot_map.passed_r &&
      u_gold.u_slot_map.end_r3 == u_mutant.u_slot_map.end_r3 &&
      u_gold.u_slot_map.parent_r == u_mutant.u_slot_map.parent_r &&
      u_gold.u_slot_map.end_r4 == u_mutant.u_slot_map.end_r4 &&
      u_gold.u_slot_map.o_parent == u_mutant.u_slot_map.o_parent &&
      u_gold.u_slot_map.o_child == u_mutant.u_slot_map.o_child &&
      u_gold.u_slot_map.o_valid == u_mutant.u_slot_map.o_valid;

  // Store words one by one, as in the other miters
  always_comb begin
    stores_same = u_gold.u_sel_store.g_flops.rd_data_r == u_mutant.u_sel_store.g_flops.rd_data_r &&
        u_gold.u_sb_store.wr_ptr_r == u_mutant.u_sb_store.wr_ptr_r &&
        u_gold.u_sb_store.rd_ptr_r == u_mutant.u_sb_store.rd_ptr_r &&
        u_gold.u_sb_store.u_store.g_flops.rd_data_r ==
        u_mutant.u_sb_store.u_store.g_flops.rd_data_r;
    for (int unsigned a = 0; a < SEL_DEPTH; a++) begin
      stores_same = stores_same &&
          u_gold.u_sel_store.g_flops.mem_r[a] == u_mutant.u_sel_store.g_flops.mem_r[a];
    end
    for (int unsigned a = 0; a < SB_DEPTH; a++) begin
      stores_same = stores_same &&
          u_gold.u_sb_store.u_store.g_flops.mem_r[a] == u_mutant.u_sb_store.u_store.g_flops.mem_r[a];
    end
  end

  assign control_same = u_gold.valid_d == u_mutant.valid_d &&
      u_gold.search_d == u_mutant.search_d &&
      u_gold.sel_wr_ptr_r == u_mutant.sel_wr_ptr_r &&
      u_gold.sel_rd_ptr_r == u_mutant.sel_rd_ptr_r &&
      u_gold.hold_search_d == u_mutant.hold_search_d &&
      u_gold.search_r == u_mutant.search_r &&
      u_gold.hold_top_d == u_mutant.hold_top_d &&
      u_gold.hold_mod_d == u_mutant.hold_mod_d &&
      u_gold.top_r == u_mutant.top_r &&
      u_gold.level_ok_r == u_mutant.level_ok_r &&
      u_gold.lane_run_r == u_mutant.lane_run_r &&
      u_gold.choose_valid_r == u_mutant.choose_valid_r &&
      u_gold.square_valid_r == u_mutant.square_valid_r &&
      u_gold.lane_valid_r == u_mutant.lane_valid_r &&
      u_gold.choose_top_r == u_mutant.choose_top_r &&
      u_gold.square_top_r == u_mutant.square_top_r &&
      u_gold.sb_r == u_mutant.sb_r;

  // Lane registers. Symbols and outputs are equal in every cycle, and a
  // stage's distance, square or metric wherever it carries a candidate.
  logic [LANE_N-1:0] lane_same;
  logic [LANE_N-1:0][DIM_N-1:0] choose_related;
  logic [LANE_N-1:0][DIM_N-1:0] choose_equal;
  logic [LANE_N-1:0][DIM_N-1:0] choose_saturated;
  logic [LANE_N-1:0][DIM_N-1:0] square_same;
  logic [LANE_N-1:0] metric_same;
  logic [LANE_N-1:0] square_open;

  for (genvar l = 0; l < LANE_N; l++) begin : g_lane
    assign lane_same[l] = u_gold.g_lane[l].choose_sym_r == u_mutant.g_lane[l].choose_sym_r &&
        u_gold.g_lane[l].square_sym_r == u_mutant.g_lane[l].square_sym_r &&
        u_gold.g_lane[l].sym_r == u_mutant.g_lane[l].sym_r &&
        u_gold.g_lane[l].lane_r == u_mutant.g_lane[l].lane_r;
    assign metric_same[l] = u_gold.g_lane[l].metric_r == u_mutant.g_lane[l].metric_r;
    assign square_open[l] = (u_gold.choose_valid_r[l] || i_test_en) &&
        (u_mutant.choose_valid_r[l] || i_test_en);
    for (genvar d = 0; d < DIM_N; d++) begin : g_dim
      assign choose_related[l][d] = related(
          u_gold.g_lane[l].choose_dist_r[d], u_mutant.g_lane[l].choose_dist_r[d]
      );
      assign choose_equal[l][d] =
          u_gold.g_lane[l].choose_dist_r[d] == u_mutant.g_lane[l].choose_dist_r[d];
      assign choose_saturated[l][d] =
          u_gold.g_lane[l].choose_dist_r[d] == LOW && u_mutant.g_lane[l].choose_dist_r[d] == PAIRED;
      assign square_same[l][d] = u_gold.g_lane[l].square_r[d] == u_mutant.g_lane[l].square_r[d];
    end
  end

  assign lanes_same = &lane_same;

  // Distances of the ranking
  logic [DIM_N-1:0][GRID_N-1:0] stage_related;
  logic [DIM_N-1:0][GRID_N-1:0] out_related;

  for (genvar d = 0; d < DIM_N; d++) begin : g_dist
    for (genvar b = 0; b < GRID_N; b++) begin : g_value
      assign stage_related[d][b] = related(
          u_gold.u_rank.dist_r4[d][b], u_mutant.u_rank.dist_r4[d][b]
      );
      assign out_related[d][b] = related(u_gold.u_rank.o_dist[d][b], u_mutant.u_rank.o_dist[d][b]);
    end
  end

  // Environment: taps at least a slot apart out of reset, and the QR unit's
  // non-negative R diagonal. Every other input is free, and a tap may come in
  // reset, as the controller's tap register still holds one in the first
  // cycle of a reset.
  m_tap_spacing :
  assume property (@(posedge i_clk) !started_r || !(|u_gold.valid_d[2:1]) || !i_tap.valid);

  m_diag_non_negative :
  assume property (@(posedge i_clk) !i_tap.valid || (!i_sb.r_diag[0][R_W-1] &&
    !i_sb.r_diag[1][R_W-1] && !i_sb.r_diag[2][R_W-1] && !i_sb.r_diag[3][R_W-1]));

  // Values each lane chooses, formed as the stage forms them. A lane with a
  // candidate chooses one value at most in each dimension. The ranks task
  // proves this on the unchanged copy, and the prove task assumes it.
  logic [LANE_N-1:0][DIM_N-1:0][GRID_N-1:0] match;
  logic [LANE_N-1:0] choice_single;

  always_comb begin
    for (int unsigned l = 0; l < LANE_N; l++) begin
      logic [DIM_N-1:0][RANK_W-1:0] want;
      want = '0;
      for (int unsigned p = 0; p < PHASE_N; p++) begin
        if (u_gold.phase[p]) begin
          want[0] = u_gold.slot_parent[LANE_N*p+l];
          want[1] = u_gold.slot_child[LANE_N*p+l][RANK_W-1:0];
        end
      end
      choice_single[l] = 1'b1;
      for (int unsigned d = 0; d < DIM_N; d++) begin
        for (int unsigned b = 0; b < GRID_N; b++) begin
          match[l][d][b] = u_gold.level_ok_r[b] && (u_gold.rank[d][b] == want[d]);
        end
        choice_single[l] = choice_single[l] && (match[l][d] & (match[l][d] - 1'b1)) == '0;
      end
    end
  end

  logic choices_hold;
  assign choices_hold = (u_gold.lane_run_r & ~choice_single) == '0;

  // A searching RE's ranks are distinct among the modulation's values
  logic ranks_ok;
  assign ranks_ok = !u_gold.search_r || (ranks_distinct(
      u_gold.rank[0], u_gold.level_ok_r
  ) && ranks_distinct(
      u_gold.rank[1], u_gold.level_ok_r
  ));

  // Square lemma: a square stage that loads related distances loads equal
  // squares
  logic [LANE_N-1:0][DIM_N-1:0] square_loads_related_r;
  logic [LANE_N-1:0][DIM_N-1:0] square_lemma;

  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < LANE_N; l++) begin
      square_loads_related_r[l] <= {DIM_N{square_open[l]}} & choose_related[l];
    end
  end

  assign square_lemma = ~{LANE_N * DIM_N{started_r}} | ~square_loads_related_r | square_same;

`ifdef LCW_M50_SQUARE
  // Square task. The script cuts every register of the two copies but the
  // squares, so each cycle starts from any state. Cycle t takes one lane and
  // dimension alone, equal distances in the first 16 cycles and the
  // saturated pair in the next 16, and the lemma is checked there a cycle
  // later, with every other lane and dimension free. A fixed element per
  // cycle keeps the solver's equalities at top level, where a free index
  // left the equal case open after minutes.
  localparam int unsigned ELEMENT_N = LANE_N * DIM_N;
  localparam int unsigned STEP_N = 2 * ELEMENT_N;
  localparam int unsigned STEP_W = $clog2(STEP_N) + 1;
  localparam int unsigned ELEMENT_W = $clog2(ELEMENT_N);

  /* verilator lint_off PROCASSINIT */
  logic [STEP_W-1:0] step_r = '0;
  logic [STEP_W-1:0] step_d = STEP_W'(STEP_N);
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    if (step_r != STEP_W'(STEP_N)) begin
      step_r <= step_r + 1'b1;
    end
    step_d <= step_r;
  end

  logic [ELEMENT_N-1:0] equal_flat;
  logic [ELEMENT_N-1:0] saturated_flat;
  logic [ELEMENT_N-1:0] lemma_flat;
  logic [ELEMENT_W-1:0] element;
  logic [ELEMENT_W-1:0] element_d;

  assign equal_flat = choose_equal;
  assign saturated_flat = choose_saturated;
  assign lemma_flat = square_lemma;
  assign element = step_r[ELEMENT_W-1:0];
  assign element_d = step_d[ELEMENT_W-1:0];

  m_square_case :
  assume property (@(posedge i_clk) step_r == STEP_W'(STEP_N) ||
    (step_r < STEP_W'(ELEMENT_N) ? equal_flat[element] : saturated_flat[element]));

  a_square_lemma :
  assert property (@(posedge i_clk) step_d == STEP_W'(STEP_N) || lemma_flat[element_d]);
`elsif LCW_M50_CHOICES
  // Choices task: in any state in which the ranks task's invariants hold.
  // The checks are immediate, so the solver sees one state and no step.
  always_comb begin
    m_ranks : assume (ranks_ok && (u_gold.lane_run_r == '0 || u_gold.search_r));
  end

  always_comb begin
    a_choices : assert (choices_hold);
  end
`else
  // Every other task starts in reset
  m_start_in_reset :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
`endif

`ifndef LCW_M50_SQUARE
`ifndef LCW_M50_CHOICES
`ifndef LCW_M50_RANKS
  // Both copies leave the same power-up state
  m_same_power_up :
  assume property (@(posedge i_clk) started_r || (ranking_same && slot_map_same &&
    stores_same && control_same && lanes_same && &metric_same && &square_same &&
    &choose_equal && &stage_related && &out_related));
`endif
`endif
`endif

`ifdef LCW_M50_RANKS
  // Ranks task, on the unchanged copy. The helper invariants follow a
  // searching RE from the selection store through the ranking.
  localparam int unsigned DIAG_SIGN = GRID_N * LVAL_W + $bits(lcw_mod_e) + R_W - 1;

  function automatic logic [RANK_W-1:0] first_index(lcw_mod_e mod);
    return RANK_W'((GRID_N - pam_size(mod)) / 2);
  endfunction

  function automatic logic [RANK_W-1:0] last_index(lcw_mod_e mod);
    return RANK_W'((GRID_N + pam_size(mod)) / 2 - 1);
  endfunction

  // Values of index i and above, and below index i
  function automatic logic [GRID_N-2:0] from_index(logic [RANK_W-1:0] i);
    return ~((GRID_N - 1)'(1) << i) + 1'b1;
  endfunction

  // Valid line and search flags in step
  logic line_ok;
  always_comb begin
    line_ok = 1'b1;
    for (int unsigned i = 0; i <= SEL_WAIT; i++) begin
      line_ok = line_ok && (!u_gold.search_d[i] || u_gold.valid_d[i+1]);
    end
    for (int unsigned j = 1; j <= 4; j++) begin
      line_ok = line_ok && (!u_gold.hold_search_d[j] || u_gold.valid_d[SEL_WAIT+1+j]);
    end
    for (int unsigned i = 1; i + 2 < LAT_TOP; i++) begin
      line_ok = line_ok && (!u_gold.valid_d[i] || !(u_gold.valid_d[i+1] || u_gold.valid_d[i+2]));
    end
  end

  // Selection store: the read pointer trails by the taps in flight, and every
  // word in flight and the read word hold a non-negative R
  logic store_ok;
  always_comb begin
    logic address;
    logic parity;
    store_ok = u_gold.sel_wr_ptr_r == (u_gold.sel_rd_ptr_r ^ (^u_gold.valid_d[SEL_WAIT:1]));
    parity   = 1'b0;
    for (int unsigned i = SEL_WAIT; i >= 1; i--) begin
      address = u_gold.sel_rd_ptr_r ^ parity;
      store_ok = store_ok && (!u_gold.valid_d[i] ||
          !u_gold.u_sel_store.g_flops.mem_r[address][DIAG_SIGN]);
      parity = parity ^ u_gold.valid_d[i];
    end
    store_ok = store_ok && (!u_gold.valid_d[SEL_WAIT+1] || !u_gold.sel.r_diag[R_W-1]);
  end

  // Ranking stages 3 and 4 of a searching RE: the passed thresholds form a
  // thermometer within the modulation's values, and the sliced index lies
  // within them
  logic stages_ok;
  always_comb begin
    lcw_mod_e mod3;
    lcw_mod_e mod4;
    mod3 = u_gold.hold_mod_d[3];
    mod4 = u_gold.hold_mod_d[4];
    stages_ok = 1'b1;
    if (u_gold.hold_search_d[3]) begin
      stages_ok = stages_ok && u_gold.u_rank.mod_r3 == mod3;
      for (int unsigned d = 0; d < DIM_N; d++) begin
        stages_ok = stages_ok &&
            (u_gold.u_rank.passed_r3[d] & (u_gold.u_rank.passed_r3[d] + 1'b1)) == '0 &&
            (u_gold.u_rank.passed_r3[d] & from_index(last_index(mod3))) == '0 &&
            (~u_gold.u_rank.passed_r3[d] & ~from_index(first_index(mod3))) == '0;
      end
    end
    if (u_gold.hold_search_d[4]) begin
      stages_ok = stages_ok && u_gold.u_rank.first_r4 == first_index(mod4) &&
          u_gold.u_rank.last_r4 == last_index(mod4);
      for (int unsigned d = 0; d < DIM_N; d++) begin
        stages_ok = stages_ok && u_gold.u_rank.slice_r4[d] >= first_index(mod4) &&
            u_gold.u_rank.slice_r4[d] <= last_index(mod4);
      end
    end
  end

  a_line :
  assert property (@(posedge i_clk) !started_r || line_ok);

  a_store :
  assert property (@(posedge i_clk) !started_r || store_ok);

  a_stages :
  assert property (@(posedge i_clk) !started_r || stages_ok);

  a_ranks :
  assert property (@(posedge i_clk) !started_r || ranks_ok);

  a_lane_run_search :
  assert property (@(posedge i_clk) !started_r || u_gold.lane_run_r == '0 || u_gold.search_r);

`endif

`ifdef LCW_M50_PROVE
  // Prove tasks: the choices and square tasks give their two assumptions
  m_choices :
  assume property (@(posedge i_clk) !started_r || choices_hold);

  m_square_lemma :
  assume property (@(posedge i_clk) &square_lemma);

  // Helper invariants. Every register but the distances is equal, the
  // ranking's distances are related, and each lane stage's distance, square
  // and metric agree wherever the stage carries a candidate.
  logic [LANE_N-1:0] choose_ok;
  logic [LANE_N-1:0] square_ok;
  logic [LANE_N-1:0] metric_ok;

  for (genvar l = 0; l < LANE_N; l++) begin : g_lane_check
    assign choose_ok[l] = !u_gold.choose_valid_r[l] || &choose_related[l];
    assign square_ok[l] = !u_gold.square_valid_r[l] || &square_same[l];
    assign metric_ok[l] = !u_gold.lane_valid_r[l] || metric_same[l];
  end

  typedef enum int unsigned {
    GROUP_RANKING,
    GROUP_DISTANCES,
    GROUP_STORES,
    GROUP_CONTROL,
    GROUP_CHOOSE,
    GROUP_SQUARE,
    GROUP_N
  } group_e;

  logic [GROUP_N-1:0] groups_hold;
  assign groups_hold[GROUP_RANKING] = ranking_same;
  assign groups_hold[GROUP_DISTANCES] = &stage_related && &out_related;
  assign groups_hold[GROUP_STORES] = stores_same && slot_map_same;
  assign groups_hold[GROUP_CONTROL] = control_same && lanes_same && gold == mutant;
  assign groups_hold[GROUP_CHOOSE] = &choose_ok;
  assign groups_hold[GROUP_SQUARE] = &square_ok && &metric_ok;

  // The helpers are split into six groups, one task each. A task proves
  // its group in a cycle from its own group one cycle earlier and all the
  // groups two cycles earlier, so the tasks together are one induction over
  // time and no task leans on another's claim for the same cycle. The
  // group's check runs a cycle late, as every clocked assertion does here,
  // so the assumption reads the groups through two registers.
  logic started_d;
  logic [2:1] groups_hold_d;

  always_ff @(posedge i_clk) begin
    started_d <= started_r;
    groups_hold_d <= {groups_hold_d[1], &groups_hold};
  end

  m_groups_before :
  assume property (@(posedge i_clk) !started_d || groups_hold_d[2]);

`ifdef LCW_M50_GROUP
  a_group :
  assert property (@(posedge i_clk) groups_hold[`LCW_M50_GROUP]);
`else
  // Parted task: under the same assumptions the two rankings must come to
  // give different distances, so the mutated line is reached. Power-up
  // distances are taken equal here, because related ones would part at once.
  m_power_up_equal :
  assume property (@(posedge i_clk) started_r || (u_gold.u_rank.o_dist == u_mutant.u_rank.o_dist &&
    u_gold.u_rank.dist_r4 == u_mutant.u_rank.dist_r4));

  a_dist_equal :
  assert property (@(posedge i_clk) u_gold.u_rank.o_dist == u_mutant.u_rank.o_dist);
`endif
`endif

endmodule
