// Clock-gate monitor: open cycles of every gate, RE by RE, against the gating rule
module tb_top_gates
  import tb_top_gate_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_test_en,
    input  int                 i_cycle,
    // RX admissions
    input  logic               i_rx_tvalid,
    input  logic               i_rx_tready,
    input  logic [        8:0] i_rx_tuser,
    input  logic               i_rx_tlast,
    // Channel groups taken by the QR unit, with the antenna bits and tag of their context
    input  logic               i_qr_take,
    input  logic               i_qr_ant2,
    input  logic               i_qr_ant8,
    input  logic [        7:0] i_qr_tag,
    // AXI4-Lite writes, for the flush
    input  logic               i_awvalid,
    input  logic               i_awready,
    input  logic [       11:0] i_awaddr,
    input  logic               i_wvalid,
    input  logic               i_wready,
    input  logic [       31:0] i_wdata,
    input  logic [        3:0] i_wstrb,
    // Groups opened and left closed by the RE checked in this cycle, for the cover points
    output int                 o_cover_mode,
    output logic [GROUP_N-1:0] o_cover_open,
    output logic [GROUP_N-1:0] o_cover_closed
);

  localparam string DUT_SCOPE = "tb_top.u_dut.";
  localparam string PROBE_NAME = ".u_gate_probe";
  localparam string TWIN_SCOPE = "tb_top.u_twin.";
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam int MODE_SU = 0;
  localparam int MODE_MU = 1;
  localparam int MODE_SFBC = 2;
  localparam int LANE_N = 8;
  localparam int ERROR_LIMIT = 20;
  localparam int APR_DELAY_OPEN[7] = '{99, 102, 105, 108, 111, 114, 115};

  // Words of an re line of gates.txt ahead of the part counts
  localparam int CONTEXT_WORDS = 13 + POS_N + MOD_N;

  bind lcw_clock_gate tb_top_gate_probe u_gate_probe (
      .i_clk (i_clk),
      .i_en  (i_en),
      .i_gclk(o_gclk)
  );

  int errors;
  gate_t gates[$];
  string part_names[$];
  int resolve_lag;
  int last_offset;
  int pick_offset[GATE_MAX][3];
  int pick_shared[GATE_MAX][3];
  string case_file;

  // Parts of the model's per-RE counts, in the order of gates.txt, and each table part's column
  int count_column[$];
  int count_n;

  // Expected contexts, keyed by tag and RE, and fill REs in output order
  re_ctx_t expect_ctx[int][$];
  re_ctx_t fills[$];
  int re_count_of[int];

  // Slots of the admission grid that hold an RE or saw a gate open, keyed by handshake cycle
  bit slot_claimed[int];
  re_ctx_t slot_ctx[int];
  byte unsigned slot_seen[int][GATE_MAX];
  bit slot_active[int];

  // Admissions, grid, flush and reset
  int phase;
  int sampled_cycle;
  logic sampled_rst_n;
  logic sampled_test_en = 1'b0;
  int test_cycles;
  int quiet_until;
  int flush_cycle;
  bit aw_done;
  bit w_done;
  logic [11:0] aw_addr;
  logic [31:0] w_data;
  logic [3:0] w_strb;
  int rx_tag;
  int rx_re;
  bit rx_in_job;
  bit rx_half_held;
  bit eight_antennas[int];
  tb_top_pkg::rx_job_t rx_queue[$];
  tb_top_pkg::rx_drop_t rx_drops;
  bit rx_late_tags[int];
  int early_gate[$];
  int early_cycle[$];

  // QR row gates, per channel group: the group's open cycles counted from the cycle in which
  // the QR unit takes it, and whether E or M opens them
  typedef struct {
    string path;
    bit hi;
    int offsets[$];
    int probe;
  } qr_gate_t;

  localparam int QR_SPAN = 101;
  qr_gate_t qr_gates[$];
  int qr_takes[$];
  int qr_expect[int];
  int qr_seen[int][$];
  int qr_tag[int];
  int qr_checked;
  int qr_cut;

  // Gated share per class of RE
  longint share_total[string];
  longint share_open[string];
  int share_res[string];
  int checked_res;
  int cut_res;

  function automatic void fail(string message);
    errors++;
    $display("ERROR: cycle %0d: gating: %s", sampled_cycle, message);
    if (errors >= ERROR_LIMIT) begin
      $display("TEST FAILED: %0d gating errors", errors);
      $fatal(1, "too many gating errors");
    end
  endfunction

  function automatic int key(int tag, int index);
    return tag * 65536 + index;
  endfunction

  // One row of the gate table: a group, or the part of it that the per-RE counts give on its
  // own. PATH names every gate by {k} for the unit, {l} for the lane and {s} for the stage.
  // FIRST holds, per unit, the offset of the first stage in the first pass, and each further
  // stage opens a cycle later. Every pass adds its offset of PASSES and has its own word of
  // RULES, or the one word given (see rule_of). With SHARED_ENTRY the lanes are the entries
  // of a store, of which the write pointer opens exactly one per pass.
  function automatic void add_row(group_e group, string part, string path, string unit_list,
                                  int lanes, string stages, string first, string passes,
                                  string rules, bit shared_entry = 0);
    string unit_words [$];
    string stage_words[$];
    string first_words[$];
    string pass_words [$];
    string rule_words [$];
    if (unit_list == "") unit_words.push_back("");
    else split(unit_list, unit_words);
    if (stages == "") stage_words.push_back("");
    else expand(stages, stage_words);
    split(first, first_words);
    split(passes, pass_words);
    split(rules, rule_words);
    if (first_words.size() != unit_words.size() || pass_words.size() > PASS_MAX ||
        !(rule_words.size() inside {1, pass_words.size()}))
      $fatal(1, "gate table row %s%s does not match its units or passes", group_name(group), part);
    foreach (unit_words[u]) begin
      for (int l = 0; l < (lanes > 0 ? lanes : 1); l++) begin
        string part_name;
        int part_index;
        part_name =
            fill(fill({group_name(group), part}, "k", unit_words[u]), "l", $sformatf("%0d", l));
        part_index = -1;
        foreach (part_names[p]) if (part_names[p] == part_name) part_index = p;
        if (part_index < 0) begin
          part_index = part_names.size();
          part_names.push_back(part_name);
        end
        foreach (stage_words[s]) begin
          gate_t gate;
          gate.path = fill(fill(fill(path, "k", unit_words[u]), "l", $sformatf("%0d", l)), "s",
                           stage_words[s]);
          gate.group = group;
          gate.part = part_index;
          gate.lane = l;
          gate.unit = unit_words[u].atoi();
          // The gated share counts the search path's lanes of release 1.2 only
          gate.lane_gate = lanes > 0 && group inside {TOP_LANE, LOWER_IN, LOWER_POS, LOWER_WAIT,
              CHYP_FLIP_LANE, CHYP_REDETECT_A, CHYP_REDETECT_B};
          gate.shared_entry = shared_entry;
          gate.follows = -1;
          gate.offset_n = pass_words.size();
          gate.probe = -1;
          foreach (pass_words[i]) begin
            string rule;
            gate.offsets[i] = first_words[u].atoi() + s + pass_words[i].atoi();
            rule = rule_words.size() == 1 ? rule_words[0] : rule_words[i];
            gate.positions[i] = 0;
            if (!rule_of(rule, gate.rules[i], gate.positions[i]))
              $fatal(1, "gate table row %s%s: rule %s", group_name(group), part, rule);
          end
          // A later prior penalty stage opens exactly when the stage before it did
          if (gate.rules[0] inside {RULE_PEN_LANE, RULE_PEN_SENT} && s > 0)
            gate.follows = gates.size() - 1;
          gates.push_back(gate);
        end
      end
    end
  endfunction

  // Rule words: search, lane, lane_stage, stage, sentK, comb, comb_x2, e, m, apr, apr_search,
  // apr_search_re (not a fill RE), apr_lane, apr_stage, apr_sentK, apr_anyK (a bit of position
  // K is sent), apr_comb, apr_even, pen_lane (the lane's position has a non-zero converted
  // prior), pen_sentKJ (bit f of position K is sent and position J has a non-zero converted
  // prior) and never
  function automatic bit rule_of(string word, output rule_e rule, output int position);
    string stem;
    position = 0;
    stem = word;
    if (word.len() == 10 && word.substr(0, 7) == "pen_sent") begin
      rule = RULE_PEN_SENT;
      position = word.substr(8, 9).atoi();
      return 1;
    end
    if (word.len() > 1 && word[word.len()-1] inside {["0" : "3"]} && word.substr(
            0, word.len() - 2
        ) inside {"sent", "apr_sent", "apr_any"}) begin
      stem = word.substr(0, word.len() - 2);
      position = word.substr(word.len() - 1, word.len() - 1).atoi();
    end
    case (stem)
      "search": rule = RULE_SEARCH;
      "lane": rule = RULE_LANE;
      "lane_stage": rule = RULE_LANE_STAGE;
      "stage": rule = RULE_STAGE;
      "sent": rule = RULE_SENT;
      "comb": rule = RULE_COMB;
      "comb_x2": rule = RULE_COMB_X2;
      "e": rule = RULE_E;
      "m": rule = RULE_M;
      "apr": rule = RULE_APR;
      "apr_search": rule = RULE_APR_SEARCH;
      "apr_search_re": rule = RULE_APR_SEARCH_REAL;
      "apr_lane": rule = RULE_APR_LANE;
      "apr_stage": rule = RULE_APR_STAGE;
      "apr_sent": rule = RULE_APR_SENT;
      "apr_any": rule = RULE_APR_ANY_SENT;
      "apr_comb": rule = RULE_APR_COMB;
      "apr_even": rule = RULE_APR_EVEN;
      "pen_lane": rule = RULE_PEN_LANE;
      "pen_sent": rule = RULE_PEN_SENT;
      "never": rule = RULE_NEVER;
      default: return 0;
    endcase
    return stem != word || !(stem inside {"sent", "apr_sent", "apr_any"});
  endfunction

  // The gate table of the specification, with the flip lanes and redetection pipelines of
  // ten bits a position and the lower stages' shared products
  function automatic void build_table();
    // verilog_format: off
    //      group             part    path                                                       units    lanes stages               first       passes    rules
    add_row(TOP_SEARCH,       "",     "u_top.g_search[{s}].u_gate",                              "",      0,    "1:5",               "18",       "0",      "search");
    add_row(TOP_LANE,         ".{l}", "u_top.g_lane[{l}].u_{s}_gate",                            "",      8,    "choose square out", "23",       "0 1 2",  "lane");
    add_row(LOWER_SLOT,       ".{k}", "u_lower{k}.u_slot_gate",                                  "1 2 3", 0,    "",                  "27 39 51", "0",      "stage");
    add_row(LOWER_RPROD,      ".{k}", "u_lower{k}.u_rmul_gate",                                  "1 2 3", 0,    "",                  "28 40 52", "0 1 2",  "stage");
    add_row(LOWER_RPROD,      ".{k}", "u_lower{k}.u_odd_gate",                                   "1 2 3", 0,    "",                  "31 43 55", "0",      "stage");
    add_row(LOWER_IN,         ".{k}", "u_lower{k}.g_lane[{l}].u_in_gate",                        "1 2 3", 8,    "",                  "27 39 51", "0 1 2",  "lane");
    add_row(LOWER_POS,        ".{k}", "u_lower{k}.g_lane[{l}].u_lane_pos.g_stage[{s}].u_gate",   "1 2 3", 8,    "1:8",               "28 40 52", "0 1 2",  "lane_stage");
    add_row(LOWER_WAIT,       ".{k}", "u_lower{k}.g_lane[{l}].g_wait[{s}].u_gate",               "1 2 3", 8,    "1:10",              "28 40 52", "0 1 2",  "lane");
    add_row(CHYP_OBS,         "",     "u_chyp.u_m_obs.g_stage[{s}].u_gate",                      "",      0,    "1:8",               "71",       "0 1 2",  "search");
    add_row(CHYP_FLIP_SHARED, ".top", "u_chyp.u_flip_top.g_stage[{s}].u_gate",                   "",      0,    "1:7",               "70",       "0",      "search");
    add_row(CHYP_FLIP_SHARED, ".low", "u_chyp.u_flip_low.g_stage[{s}].u_gate",                   "",      0,    "1:7",               "79",       "0 1 2",  "search");
    add_row(CHYP_FLIP_LANE,   ".top", "u_chyp.u_flip_top.g_flip[{l}].g_stage[{s}].u_gate",       "",      10,   "2:7",               "71",       "0",      "sent3");
    add_row(CHYP_FLIP_LANE,   ".low", "u_chyp.u_flip_low.g_flip[{l}].g_stage[{s}].u_gate",       "",      10,   "2:7",               "80",       "0 1 2",  "sent2 sent1 sent0");
    add_row(CHYP_REDETECT_A,  "",     "u_chyp.u_redetect.g_lane[{l}].u_a.g_stage[{s}].u_gate",   "",      10,   "1:8",               "77",       "0 8 16", "sent3");
    add_row(CHYP_REDETECT_B,  "",     "u_chyp.u_redetect.g_lane[{l}].u_b.g_stage[{s}].u_gate",   "",      10,   "1:8",               "86",       "0 1 8",  "sent2 sent1 sent2");
    add_row(LLR_COMB,         "",     "u_llr.g_comb[{s}].u_gate",                                "",      0,    "1:8",               "117",      "0",      "comb");
    add_row(LLR_COMB_SCALE,   "",     "u_llr.g_comb_scale[{s}].u_gate",                          "",      0,    "1:2",               "122",      "0 3",    "comb_x2 comb");
    add_row(LLR_SEARCH_SCALE, "",     "u_llr.g_search_scale[{s}].u_gate",                        "",      0,    "1:2",               "119",      "0 1 2",  "search");
    add_row(ROT_ANT_HI,       "",     "u_rot.u_hi_in_gate",                                      "",      0,    "",                  "3",        "0 1 2",  "e");
    add_row(ROT_ANT_HI,       "",     "u_rot.u_hi_prod_gate",                                    "",      0,    "",                  "4",        "0 1 2",  "e");
    add_row(ROT_ANT_HI,       "",     "u_rot.u_hi_sum_gate",                                     "",      0,    "",                  "7",        "0",      "e");
    add_row(ROT_ANT_MID,      "",     "u_rot.u_mid_in_gate",                                     "",      0,    "",                  "3",        "0 1 2",  "m");
    add_row(ROT_ANT_MID,      "",     "u_rot.u_mid_prod_gate",                                   "",      0,    "",                  "4",        "0 1 2",  "m");
    add_row(ROT_ANT_MID,      "",     "u_rot.u_mid_sum_gate",                                    "",      0,    "",                  "7",        "0",      "m");

    // Priors
    add_row(ROT_APR,          "",     "u_rot.u_apr.u_in_gate",                                   "",      0,    "",                  "3",        "0",      "apr");
    add_row(ROT_APR,          "",     "u_rot.u_apr.u_map_gate",                                  "",      0,    "",                  "6",        "0",      "apr");
    add_row(ROT_APR,          "",     "u_rot.u_apr.u_oper_gate",                                 "",      0,    "",                  "7",        "0 1 2",  "apr");
    add_row(ROT_APR,          "",     "u_rot.u_apr.u_prod_gate",                                 "",      0,    "",                  "8",        "0 1 2",  "apr");
    add_row(ROT_APR,          "",     "u_rot.u_apr.u_pen_gate",                                  "",      0,    "",                  "9",        "0 1 2",  "apr");
    add_row(ROT_APR,          "",     "u_rot.u_apr.u_out_gate",                                  "",      0,    "",                  "12",       "0",      "apr");
    add_row(TOP_PRI,          ".entry", "u_top.g_pri_entry[{l}].u_gate",                         "",      4,    "",                  "13",       "0",      "apr_search", 1);
    add_row(TOP_PRI,          ".hold", "u_top.u_pri_hold_gate",                                  "",      0,    "",                  "23",       "0",      "apr_search");
    add_row(TOP_PEN,          "",     "u_top.g_lane[{l}].u_pen_gate",                            "",      8,    "",                  "24",       "0 1 2",  "apr_lane");
    add_row(TOP_APR_OUT,      "",     "u_top.u_apr_out_gate",                                    "",      0,    "",                  "26",       "0",      "apr");
    add_row(SB_APR,           ".top_entry", "u_top.u_sb_store.g_apr_entry[{l}].u_gate",          "",      4,    "",                  "13",       "0",      "apr", 1);
    add_row(SB_APR,           ".top_read", "u_top.u_sb_store.u_read_gate",                       "",      0,    "",                  "25",       "0",      "apr");
    add_row(SB_APR,           ".lower{k}_entry", "u_lower{k}.u_sb_store.g_apr_entry[{l}].u_gate", "1 2 3", 4,   "",                  "27 39 51", "0",      "apr", 1);
    add_row(SB_APR,           ".lower{k}_read", "u_lower{k}.u_sb_store.u_read_gate",             "1 2 3", 0,    "",                  "38 50 62", "0",      "apr");
    add_row(LOWER_PRI,        ".{k}", "u_lower{k}.g_pri_copy[0].u_gate",                         "1 2 3", 0,    "",                  "27 39 51", "0",      "apr_stage");
    add_row(LOWER_PRI,        ".{k}", "u_lower{k}.g_pri_copy[1].u_gate",                         "1 2 3", 0,    "",                  "29 41 53", "0",      "apr_stage");
    add_row(LOWER_PRI,        ".{k}", "u_lower{k}.g_pri_copy[2].u_gate",                         "1 2 3", 0,    "",                  "31 43 55", "0",      "apr_stage");
    add_row(LOWER_PEN,        ".{k}", "u_lower{k}.g_lane[{l}].u_lane_pos.g_pen_stage[{s}].u_gate", "1 2 3", 8,  "5:7",               "32 44 56", "0 1 2",  "pen_lane");
    add_row(CHYP_OBS_PEN,     "",     "u_chyp.u_m_obs.g_pen_stage[{s}].u_gate",                  "",      0,    "5:7",               "75",       "0 1 2",  "never");
    add_row(CHYP_FLIP_PRIOR,  ".top", "u_chyp.u_flip_top.g_prior_stage[{s}].u_gate",             "",      0,    "2:4",               "71",       "0",      "apr_search");
    add_row(CHYP_FLIP_PRIOR,  ".low", "u_chyp.u_flip_low.g_prior_stage[{s}].u_gate",             "",      0,    "2:4",               "80",       "0 1 2",  "apr_search");
    add_row(CHYP_FLIP_LANE_PRIOR, ".top", "u_chyp.u_flip_top.g_flip[{l}].g_prior_stage[{s}].u_gate", "",  10,   "2:6",               "71",       "0",      "apr_sent3");
    add_row(CHYP_FLIP_LANE_PRIOR, ".low", "u_chyp.u_flip_low.g_flip[{l}].g_prior_stage[{s}].u_gate", "",  10,   "2:6",               "80",       "0 1 2",  "apr_sent2 apr_sent1 apr_sent0");
    add_row(CHYP_REDETECT_A_PEN, "",  "u_chyp.u_redetect.g_lane[{l}].u_a.g_pen_stage[{s}].u_gate", "",    10,   "5:7",               "81",       "0 8 16", "pen_sent32 pen_sent31 pen_sent30");
    add_row(CHYP_REDETECT_B_PEN, "",  "u_chyp.u_redetect.g_lane[{l}].u_b.g_pen_stage[{s}].u_gate", "",    10,   "5:7",               "90",       "0 1 8",  "pen_sent21 pen_sent10 pen_sent20");
    add_row(CHYP_PASS_PRIOR,  "",     "u_chyp.u_a_prior_gate",                                   "",      0,    "",                  "80",       "0 8 16", "apr_any3");
    add_row(CHYP_PASS_PRIOR,  "",     "u_chyp.u_b_prior_gate",                                   "",      0,    "",                  "89",       "0 1 8",  "apr_any2 apr_any1 apr_any2");
    add_row(LLR_APR,          ".in",  "u_llr.u_apr_gate",                                        "",      0,    "",                  "116",      "0",      "apr");
    add_row(LLR_APR,          ".store", "u_llr.u_store_apr_gate",                                "",      0,    "",                  "117",      "0",      "apr_even");
    add_row(LLR_APR,          ".comb", "u_llr.u_prior.u_prior_a_gate",                           "",      0,    "",                  "117",      "0",      "apr_comb");
    add_row(LLR_APR,          ".comb", "u_llr.u_prior.u_pen_odd_gate",                           "",      0,    "",                  "118",      "0",      "apr_comb");
    add_row(LLR_APR,          ".comb", "u_llr.u_prior.u_prior_b_gate",                           "",      0,    "",                  "120",      "0",      "apr_comb");
    add_row(LLR_APR,          ".comb", "u_llr.u_prior.u_pen_even_gate",                          "",      0,    "",                  "121",      "0",      "apr_comb");
    add_row(LLR_APR,          ".search", "u_llr.u_search.u_search_prior_gate",                   "",      0,    "",                  "117",      "0",      "apr_search_re");
    add_row(LLR_SEARCH_PRE,   "",     "u_llr.u_search.u_search_pre_gate",                        "",      0,    "",                  "118",      "0 1 2",  "search");
    // verilog_format: on

    // The counter-hypothesis unit's prior lines, three cycles apart, and the delay line of
    // priors beside its sideband
    for (int m = 0; m < 12; m++)
    add_row(CHYP_APR_LINE, "", $sformatf("u_chyp.g_apr_line[%0d].u_gate", m), "", 0, "", $sformatf(
            "%0d", 63 + 3 * m), "0", "apr");
    foreach (APR_DELAY_OPEN[m])
    add_row(CHYP_APR_DELAY, "", $sformatf("u_chyp.u_apr.g_line[%0d].u_gate", m), "", 0, "",
            $sformatf("%0d", APR_DELAY_OPEN[m]), "0", "apr");
  endfunction

  // The QR unit's gate table. Projection block k takes the group in cycle 21 + 25 k.
  function automatic void add_qr(string path, bit hi, int cycles[$]);
    qr_gate_t gate;
    gate.path = path;
    gate.hi = hi;
    gate.offsets = cycles;
    gate.probe = -1;
    qr_gates.push_back(gate);
  endfunction

  function automatic void build_qr_table();
    for (int row_index = 1; row_index >= 0; row_index--) begin
      string row;
      bit hi;
      hi  = row_index != 0;
      row = hi ? "hi" : "mid";
      add_qr({"u_qr.u_scale.u_", row, "_prod_gate"}, hi, '{1, 2, 3, 6, 7});
      add_qr({"u_qr.u_scale.u_", row, "_sum_gate"}, hi, hi ? '{7, 8, 9} : '{7, 8});
      for (int k = 0; k < 4; k++) begin
        int start;
        int prod[$];
        int sum[$];
        string place;
        start = 21 + 25 * k;
        place = $sformatf("u_qr.g_step[%0d].u_proj.u_%s", k, row);
        prod.delete();
        sum.delete();
        if (k < 3) begin
          prod = '{start, start + 2, start + 3, start + 4, start + 5};
          for (int c = start + 7; c <= start + 12; c++) prod.push_back(c);
          for (int c = start + 3; c <= start + 14; c++)
          if (hi || (c <= start + 6 || (c >= start + 8 && c <= start + 13))) sum.push_back(c);
        end else begin
          prod = '{start, start + 2};
          sum  = hi ? '{start + 3, start + 4} : '{start + 3};
        end
        add_qr({place, "_prod_gate"}, hi, prod);
        add_qr({place, "_sum_gate"}, hi, sum);
      end
    end
  endfunction

  // Probes to gates by path, and the offsets that each cycle phase of a gate picks
  function automatic void match_probes();
    int by_path[string];
    string name;
    int scope_length;
    string missing[$];
    scope_length = DUT_SCOPE.len();
    foreach (gates[g]) by_path[gates[g].path] = g;
    foreach (qr_gates[g]) by_path[qr_gates[g].path] = -1 - g;
    foreach (names[p]) begin
      name = names[p];
      if (name.substr(0, TWIN_SCOPE.len() - 1) == TWIN_SCOPE) continue;
      if (name.len() > scope_length + PROBE_NAME.len() && name.substr(
              0, scope_length - 1
          ) == DUT_SCOPE && name.substr(
              name.len() - PROBE_NAME.len(), name.len() - 1
          ) == PROBE_NAME)
        name = name.substr(scope_length, name.len() - PROBE_NAME.len() - 1);
      if (!by_path.exists(name)) begin
        fail($sformatf("clock gate %s is not in the specification's table", name));
        continue;
      end
      if (by_path[name] < 0) qr_gates[-1-by_path[name]].probe = p;
      else gates[by_path[name]].probe = p;
    end
    last_offset = 0;
    resolve_lag = -1;
    missing.delete();
    foreach (qr_gates[g]) if (qr_gates[g].probe < 0) missing.push_back(qr_gates[g].path);
    foreach (gates[g]) begin
      if (gates[g].probe < 0) missing.push_back(gates[g].path);
      for (int r = 0; r < 3; r++) begin
        pick_offset[g][r] = -1;
        pick_shared[g][r] = -1;
      end
      // Two passes may share a cycle phase only under different rules, and the RE that
      // expects the gate there then takes the cycle
      for (int i = 0; i < gates[g].offset_n; i++) begin
        int r;
        r = gates[g].offsets[i] % 3;
        if (pick_offset[g][r] < 0) pick_offset[g][r] = i;
        else if (pick_shared[g][r] < 0 && gates[g].rules[pick_offset[g][r]] != gates[g].rules[i])
          pick_shared[g][r] = i;
        else
          fail($sformatf(
               "%s: two offsets share a cycle phase, so its cycles cannot be told apart",
               gates[g].path
               ));
        if (gates[g].offsets[i] > last_offset) last_offset = gates[g].offsets[i];
      end
      // Every fill RE opens a search gate or the first combining stage by then, so its
      // slot is known before a shared phase has to tell two slots apart
      if (gates[g].group == LLR_COMB && (resolve_lag < 0 || gates[g].offsets[0] < resolve_lag))
        resolve_lag = gates[g].offsets[0];
    end
    foreach (gates[g])
    for (int r = 0; r < 3; r++)
    if (pick_shared[g][r] >= 0 && gates[g].offsets[pick_shared[g][r]] <= resolve_lag)
      fail($sformatf("%s: a shared cycle phase opens before fill REs are placed", gates[g].path));
    if (missing.size() > 0)
      fail(
          $sformatf(
          "%0d clock gates of the table are not in the design, %s first", missing.size(), missing[0]
          ));
  endfunction

  // The rule: the offsets of a gate that an RE opens, bit i for offset i
  function automatic bit searches(re_ctx_t re);
    return re.mode != MODE_SFBC && re.rank >= 2;
  endfunction

  function automatic bit lane_on(re_ctx_t re, int phase_index, int lane);
    return searches(re) && LANE_N * phase_index + lane < re.candidates;
  endfunction

  // Bit b of a position has 2 (modulation + 1) label bits below it
  function automatic bit sent(re_ctx_t re, int position, int bit_index);
    if (!searches(re) || position > re.rank - 1 || bit_index >= 2 * (re.mods[position] + 1))
      return 0;
    return re.mode == MODE_SU || position == re.rank - 1;
  endfunction

  function automatic bit combines(re_ctx_t re);
    return (re.mode == MODE_SU && re.rank == 1) || re.sfbc_role inside {ROLE_ODD, ROLE_LONE};
  endfunction

  function automatic int expected_mask(gate_t gate, re_ctx_t re);
    int mask;
    mask = 0;
    for (int i = 0; i < gate.offset_n; i++) begin
      bit open;
      case (gate.rules[i])
        RULE_SEARCH: open = searches(re);
        RULE_LANE: open = lane_on(re, i, gate.lane);
        RULE_LANE_STAGE: open = lane_on(re, i, gate.lane) && re.rank - 1 >= gate.unit;
        RULE_STAGE: open = searches(re) && re.rank - 1 >= gate.unit;
        RULE_SENT: open = sent(re, gate.positions[i], gate.lane);
        RULE_COMB: open = combines(re);
        RULE_E: open = re.ant8;
        RULE_M: open = !re.ant2;
        RULE_APR: open = re.apr;
        RULE_APR_SEARCH: open = re.apr && searches(re);
        RULE_APR_SEARCH_REAL: open = re.apr && searches(re) && !re.fill;
        RULE_APR_LANE: open = re.apr && lane_on(re, i, gate.lane);
        RULE_APR_STAGE: open = re.apr && searches(re) && re.rank - 1 >= gate.unit;
        RULE_APR_SENT: open = re.apr && sent(re, gate.positions[i], gate.lane);
        RULE_APR_ANY_SENT: open = re.apr && sent(re, gate.positions[i], 0);
        RULE_APR_COMB: open = re.apr && combines(re);
        RULE_APR_EVEN: open = re.apr && re.sfbc_role == ROLE_EVEN && !re.fill;
        RULE_PEN_LANE:
        open = re.apr && lane_on(re, i, gate.lane) && re.rank - 1 >= gate.unit &&
            re.prior_nz[re.rank-1-gate.unit];
        RULE_PEN_SENT:
        open = re.apr && sent(re, gate.positions[i] / 10, gate.lane) &&
            re.prior_nz[gate.positions[i]%10];
        RULE_NEVER: open = 0;
        default: open = re.sfbc_role == ROLE_ODD;
      endcase
      if (open) mask |= 1 << i;
    end
    return mask;
  endfunction

  // gates.txt: the parts line names the count columns, job lines give RE counts, and re lines
  // the model's context and open cycles of every RE sent
  function automatic void load_pass(string case_dir);
    int fd;
    int line_number;
    string line;
    string words[$];
    re_ctx_t re;
    case_file = {case_dir, "/gates.txt"};
    expect_ctx.delete();
    fills.delete();
    re_count_of.delete();
    count_n = -1;
    fd = $fopen(case_file, "r");
    if (fd == 0) begin
      fail({"cannot open ", case_file});
      return;
    end
    line_number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      int field;
      line_number++;
      if (tb_top_pkg::is_blank(line)) continue;
      split(line, words);
      if (words[0] == "parts") begin
        words.pop_front();
        map_parts(words);
        continue;
      end
      if (words[0] == "job" && words.size() == 3) begin
        re_count_of[words[1].atohex()] = words[2].atoi();
        continue;
      end
      if (words[0] != "re" || count_n < 0 || words.size() != CONTEXT_WORDS + count_n) begin
        fail($sformatf("%s:%0d: unparsed line", case_file, line_number));
        continue;
      end
      re.order = line_number;
      re.tag = words[1].atohex();
      re.re = words[2].atoi();
      re.fill = words[3].atoi() != 0;
      re.mode = words[4].atoi();
      re.rank = words[5].atoi();
      re.ant2 = words[6].atoi() != 0;
      re.apr = words[7].atoi() != 0;
      re.prior_nz = words[8].atohex();
      re.wanted = words[9].atoi();
      field = 10;
      foreach (re.mods[k]) re.mods[k] = words[field++].atoi();
      re.candidates = words[field++].atoi();
      foreach (re.l_totals[m]) re.l_totals[m] = words[field++].atoi();
      re.sfbc_role = words[field++].atoi();
      re.label = words[field++];
      re.ant8 = re.label.len() > 3 && re.label.substr(0, 2) == "x8_";
      foreach (re.counts[p]) re.counts[p] = 0;
      for (int p = 0; p < count_n; p++) re.counts[p] = words[field++].atoi();
      if (re.fill) fills.push_back(re);
      else expect_ctx[key(re.tag, re.re)].push_back(re);
    end
    $fclose(fd);
  endfunction

  // Every part of the gate table must have a count column and every column a part
  function automatic void map_parts(string columns[$]);
    count_n = columns.size();
    if (count_n > PART_MAX) fail($sformatf("%s: more than %0d parts", case_file, PART_MAX));
    count_column.delete();
    foreach (part_names[p]) begin
      int column;
      column = -1;
      foreach (columns[c]) if (columns[c] == part_names[p]) column = c;
      // Cases written before eight antennas count no rotation gates. Their gates are still
      // checked RE by RE against the rule, only not against the model's sum.
      if (column < 0 && part_names[p].substr(0, 7) == "rot_ant_")
        $display(
            "gating: %s gives no open cycles of %s, checked by the rule alone",
            case_file,
            part_names[p]
        );
      else if (column < 0)
        fail($sformatf("%s gives no open cycles of %s", case_file, part_names[p]));
      count_column.push_back(column);
    end
    foreach (columns[c])
    if (!(c inside {count_column}))
      fail($sformatf("%s gives open cycles of %s, which no gate belongs to", case_file, columns[c]
           ));
  endfunction

  // Admission, grid and flush, taken at the rising edge
  always @(posedge i_clk) begin
    bit admitted;
    sampled_cycle   = i_cycle;
    sampled_rst_n   = i_rst_n;
    sampled_test_en = i_test_en;
    if (i_rst_n && i_qr_take === 1'b1) qr_take(i_cycle, i_qr_ant2, i_qr_ant8, int'(i_qr_tag));
    if (!i_rst_n) begin
      rx_in_job = 0;
      rx_half_held = 0;
      rx_queue.delete();
      rx_drops = tb_top_pkg::rx_drop_idle();
      rx_late_tags.delete();
      aw_done = 0;
      w_done  = 0;
    end else begin
      if (i_rx_tvalid && i_rx_tready) begin
        admitted = 0;
        // A start of no queued job ends the job in progress and is dropped, as is every beat
        // outside a job, in a run that may end the oldest queued job or silently. An
        // eight-antenna RE is admitted with its second beat, which carries the half flag.
        if ((i_rx_tuser[0] && !tb_top_pkg::rx_queued(
                rx_queue, int'(i_rx_tuser[8:1])
            )) || (!i_rx_tuser[0] && !rx_in_job)) begin
          rx_in_job = 0;
          rx_half_held = 0;
          tb_top_pkg::rx_drop(rx_queue, rx_late_tags, rx_drops, i_rx_tuser[0],
                              int'(i_rx_tuser[8:1]), i_rx_tlast, oldest_beats());
        end else if (i_rx_tuser[0]) begin
          bit held;
          bit queued;
          bit first_due;
          first_due = rx_in_job && !rx_half_held && eight_antennas.exists(rx_tag);
          queued = tb_top_pkg::rx_queued(rx_queue, int'(i_rx_tuser[8:1]));
          held = 0;
          if (queued)
            held = tb_top_pkg::rx_start(rx_queue, rx_late_tags, int'(i_rx_tuser[8:1]), first_due);
          rx_in_job = queued;
          rx_tag = int'(i_rx_tuser[8:1]);
          rx_re = 0;
          rx_half_held = 0;
          tb_top_pkg::rx_drop_start(rx_drops);
          if (rx_in_job && eight_antennas.exists(rx_tag)) first_half();
          else if (rx_in_job && held) admit_held_start();
          else admitted = rx_in_job;
        end else if (rx_in_job && !eight_antennas.exists(rx_tag)) begin
          rx_re++;
          admitted = rx_re < re_count_of[rx_tag];
        end else if (rx_in_job && !rx_half_held) begin
          rx_re++;
          first_half();
        end else if (rx_in_job) begin
          rx_half_held = 0;
          admitted = i_rx_tuser[1];
          rx_in_job = i_rx_tuser[1];
          if (!rx_in_job) rx_drops.silent = !i_rx_tlast;
        end
        if (admitted) begin
          admit(i_cycle, rx_tag, rx_re);
          if (i_rx_tlast || rx_re == re_count_of[rx_tag] - 1) begin
            rx_in_job = 0;
            rx_drops.silent = !i_rx_tlast;
          end
        end
      end

      // A FLUSH write takes effect in the cycle after its last handshake
      if (i_awvalid && i_awready) begin
        aw_done = 1;
        aw_addr = i_awaddr;
      end
      if (i_wvalid && i_wready) begin
        w_done = 1;
        w_data = i_wdata;
        w_strb = i_wstrb;
      end
      if (aw_done && w_done) begin
        if (aw_addr[11:2] == ADDR_CTRL[11:2] && w_strb[0] && w_data[0]) begin
          flush_cycle = i_cycle + 1;
          rx_drops.silent = rx_in_job || rx_half_held || rx_drops.run_beats > 0 || rx_drops.silent;
          rx_drops.run_beats = 0;
          rx_in_job = 0;
          rx_half_held = 0;
          rx_queue.delete();
        end
        aw_done = 0;
        w_done  = 0;
      end
    end
  end

  // A first beat with the half flag or TLAST gives the RE the wrong length, and the job ends
  function automatic void first_half();
    if (i_rx_tlast || (i_rx_tuser[1] && !i_rx_tuser[0])) begin
      rx_in_job = 0;
      rx_drops.silent = !i_rx_tlast;
    end else begin
      rx_half_held = 1;
    end
  endfunction

  // RX beats of the oldest queued job, which a run must reach to end it
  function automatic int oldest_beats();
    if (rx_queue.size() == 0) return 0;
    return re_count_of[rx_queue[0].tag] * (rx_queue[0].ant8 ? 2 : 1);
  endfunction

  // The REs of a job cut by a flush that never come
  function automatic void forget_job(int tag);
    int keys[$];
    foreach (expect_ctx[k]) if (k / 65536 == tag) keys.push_back(k);
    foreach (keys[i]) expect_ctx.delete(keys[i]);
    for (int i = fills.size() - 1; i >= 0; i--) if (fills[i].tag == tag) fills.delete(i);
  endfunction

  // Jobs in commit order, and those whose REs are two beats, told by the testbench at each
  // accepted commit
  function automatic void add_job(int tag, bit ant8);
    if (ant8) eight_antennas[tag] = 1;
    else eight_antennas.delete(tag);
    rx_queue.push_back('{tag: tag, ant8: ant8});
  endfunction

  // A group's rows follow the antenna bits of the context it names, read at the take, so
  // groups that input errors drop or fill in are checked as exactly as any other (bit 0: E,
  // bit 1: M)
  function automatic void qr_take(int cycle, bit ant2, bit ant8, int tag);
    int rows;
    rows = (ant8 ? 1 : 0) | (ant2 ? 0 : 2);
    qr_tag[cycle] = tag;
    qr_takes.push_back(cycle);
    qr_expect[cycle] = rows;
    qr_seen[cycle]   = {};
    foreach (qr_gates[g]) qr_seen[cycle].push_back(0);
  endfunction

  // One open cycle of a QR gate, to the group whose schedule reaches it
  function automatic void qr_attribute(int g, int cycle);
    foreach (qr_takes[t]) begin
      foreach (qr_gates[g].offsets[i]) begin
        if (cycle - qr_takes[t] == qr_gates[g].offsets[i]) begin
          qr_seen[qr_takes[t]][g] |= 1 << i;
          return;
        end
      end
    end
    fail($sformatf(
         "%s open in cycle %0d, which no channel group's schedule reaches", qr_gates[g].path, cycle
         ));
  endfunction

  // Each gate opens its whole schedule or nothing. A group cut by a flush may open less.
  function automatic void qr_close(int take);
    int rows;
    bit cut;
    bit hi_open;
    bit mid_open;
    bit hi_closed;
    bit mid_closed;
    int mismatches;
    rows = qr_expect[take];
    cut = flush_cycle > take && flush_cycle <= take + QR_SPAN;
    hi_open = 1;
    mid_open = 1;
    hi_closed = 1;
    mid_closed = 1;
    foreach (qr_gates[g]) begin
      int full;
      full = (1 << qr_gates[g].offsets.size()) - 1;
      if (qr_gates[g].probe < 0) continue;
      if (qr_seen[take][g] != full) begin
        if (qr_gates[g].hi) hi_open = 0;
        else mid_open = 0;
      end
      if (qr_seen[take][g] != 0) begin
        if (qr_gates[g].hi) hi_closed = 0;
        else mid_closed = 0;
      end
    end
    mismatches = 0;
    foreach (qr_gates[g]) begin
      int full;
      int want;
      full = (1 << qr_gates[g].offsets.size()) - 1;
      want = ((rows >> (qr_gates[g].hi ? 0 : 1)) & 1) != 0 ? full : 0;
      if (qr_gates[g].probe < 0) continue;
      if (cut ? (qr_seen[take][g] & ~want) != 0 : qr_seen[take][g] != want) begin
        mismatches++;
        if (mismatches <= 3)
          fail($sformatf(
               "channel group taken by the QR unit in cycle %0d%s: %s open cycles %b, expected %b",
               take,
               qr_tag.exists(
                   take
               ) ? $sformatf(
                   " (tag %0d)", qr_tag[take]
               ) : "",
               qr_gates[g].path,
               qr_seen[take][g],
               want
               ));
      end
    end
    if (!cut && (rows & 1) != 0 && (rows & 2) == 0)
      fail($sformatf("channel group taken in cycle %0d opens its eight-antenna rows alone", take));
    if (!cut && (!(hi_open || hi_closed) || !(mid_open || mid_closed))) begin
      if (mismatches == 0)
        fail($sformatf("channel group taken in cycle %0d opens part of a row's gates", take));
    end
    if (cut) qr_cut++;
    else qr_checked++;
    qr_expect.delete(take);
    qr_seen.delete(take);
    qr_tag.delete(take);
  endfunction

  function automatic bit opens_any(re_ctx_t re);
    foreach (re.counts[p]) if (re.counts[p] != 0) return 1;
    return 0;
  endfunction

  // RE 0 of a two- or four-antenna job admitted from the hold register has no handshake, so
  // it is placed like a fill RE, in the model's output order
  function automatic void admit_held_start();
    re_ctx_t re;
    int place;
    if (!expect_ctx.exists(key(rx_tag, 0)) || expect_ctx[key(rx_tag, 0)].size() == 0) begin
      fail($sformatf("tag %0d RE 0: no gating context in %s", rx_tag, case_file));
      return;
    end
    re = expect_ctx[key(rx_tag, 0)].pop_front();
    // An RE that opens no gate, such as the even RE of an SFBC pair, leaves no trace to place
    // it by. A gate that opened in its slot would fall to the next fill RE and fail there.
    if (!opens_any(re)) begin
      if (i_rx_tlast || re_count_of[rx_tag] == 1) begin
        rx_in_job = 0;
        rx_drops.silent = !i_rx_tlast;
      end
      return;
    end
    place = fills.size();
    foreach (fills[i]) begin
      if (fills[i].order > re.order && place == fills.size()) place = i;
    end
    fills.insert(place, re);
    if (i_rx_tlast || re_count_of[rx_tag] == 1) begin
      rx_in_job = 0;
      rx_drops.silent = !i_rx_tlast;
    end
  endfunction

  function automatic void admit(int cycle, int tag, int index);
    re_ctx_t re;
    if (phase < 0) phase = cycle % 3;
    if (!expect_ctx.exists(key(tag, index)) || expect_ctx[key(tag, index)].size() == 0) begin
      fail($sformatf("tag %0d RE %0d: no gating context in %s", tag, index, case_file));
      return;
    end
    re = expect_ctx[key(tag, index)].pop_front();
    claim(cycle, re);
  endfunction

  function automatic void claim(int slot, re_ctx_t re);
    slot_claimed[slot] = 1;
    slot_ctx[slot] = re;
    if (!slot_active.exists(slot)) clear_slot(slot);
  endfunction

  function automatic void clear_slot(int slot);
    slot_active[slot] = 0;
    foreach (gates[g]) slot_seen[slot][g] = 0;
  endfunction

  function automatic bit is_cut(int slot);
    return flush_cycle > slot && flush_cycle <= slot + last_offset;
  endfunction

  function automatic string describe(int slot);
    if (!slot_claimed.exists(slot))
      return $sformatf("the slot of cycle %0d, which holds no RE", slot);
    return $sformatf(
        "%sRE %0d of tag %0d (%s, slot of cycle %0d)",
        slot_ctx[slot].fill ? "fill " : "",
        slot_ctx[slot].re,
        slot_ctx[slot].tag,
        slot_ctx[slot].label,
        slot
    );
  endfunction

  // One open cycle of a gate, to its slot
  function automatic void attribute(int g, int cycle);
    int index;
    int slot;
    // A fill RE may come before any handshake, so its cycles wait for the grid
    if (phase < 0) begin
      early_gate.push_back(g);
      early_cycle.push_back(cycle);
      return;
    end
    index = pick_offset[g][((cycle-phase)%3+3)%3];
    if (index < 0) begin
      fail($sformatf("%s open in cycle %0d, which no RE's offsets reach", gates[g].path, cycle));
      return;
    end
    if (pick_shared[g][((cycle-phase)%3+3)%3] >= 0)
      index = pick_shared_offset(g, cycle, index, pick_shared[g][((cycle-phase)%3+3)%3]);
    slot = cycle - gates[g].offsets[index];
    if (!slot_active.exists(slot)) clear_slot(slot);
    slot_active[slot] = 1;
    slot_seen[slot][g] |= 8'(1 << index);
  endfunction

  // Of two offsets in one cycle phase, the one whose RE opens the gate there. With neither, an
  // empty slot takes the cycle, so that an RE in flight at a flush is not blamed for it.
  function automatic int pick_shared_offset(int g, int cycle, int first, int second);
    int picks  [2];
    bit expects[2];
    picks = '{first, second};
    foreach (picks[i]) begin
      int slot;
      slot = cycle - gates[g].offsets[picks[i]];
      expects[i] = slot_claimed.exists(slot) &&
          ((expected_mask(gates[g], slot_ctx[slot]) >> picks[i]) & 1) != 0;
    end
    if (expects[0] && expects[1]) begin
      fail($sformatf(
           "%s open in cycle %0d, which both %s and %s rows",
           gates[g].path,
           cycle,
           describe(
               cycle - gates[g].offsets[first]
           ),
           describe(
               cycle - gates[g].offsets[second]
           )
           ));
      return first;
    end
    if (expects[0]) return first;
    if (expects[1]) return second;
    if (!slot_claimed.exists(cycle - gates[g].offsets[first])) return first;
    if (!slot_claimed.exists(cycle - gates[g].offsets[second])) return second;
    return first;
  endfunction

  // Open cycles seen before the grid was known, and the fill REs of their slots
  function automatic void replay_early(int cycle);
    int slots[$];
    foreach (early_gate[i]) attribute(early_gate[i], early_cycle[i]);
    early_gate.delete();
    early_cycle.delete();
    foreach (slot_active[slot]) if (slot < cycle - resolve_lag) slots.push_back(slot);
    slots.sort();
    foreach (slots[i]) resolve(slots[i]);
  endfunction

  // A slot with open gates and no handshake is the next fill RE
  function automatic void resolve(int slot);
    if (slot_claimed.exists(slot) || !slot_active.exists(slot) || !slot_active[slot]) return;
    if (is_cut(slot) || fills.size() == 0) return;
    claim(slot, fills.pop_front());
  endfunction

  function automatic bit differs(int slot, re_ctx_t re);
    foreach (gates[g])
    if (gates[g].probe >= 0 && !gate_matches(g, slot, expected_mask(gates[g], re), 0)) return 1;
    return 0;
  endfunction

  // A store entry may open wherever the rule allows, and the part's sum is checked apart. A
  // later prior penalty stage must open exactly with the stage before it.
  function automatic bit gate_matches(int g, int slot, int mask, bit cut);
    int seen;
    seen = int'(slot_seen[slot][g]);
    if (cut || gates[g].shared_entry) return (seen & ~mask) == 0;
    if (gates[g].follows >= 0 && gates[gates[g].follows].probe >= 0 &&
        seen != int'(slot_seen[slot][gates[g].follows]))
      return 0;
    return seen == mask;
  endfunction

  // A fill RE has no group, so the specification leaves its modulations by position open. We
  // take the first order of the job's layer modulations that explains every gate, and the
  // model's order when none does.
  function automatic re_ctx_t fill_order(int slot, re_ctx_t re);
    re_ctx_t other;
    int layer_mods[4];
    int pick[4];
    int count;
    count = re.mode == MODE_SFBC ? 1 : re.rank;
    layer_mods = re.mods;
    for (int order = 0; order < 256; order++) begin
      bit distinct;
      distinct = 1;
      for (int k = 0; k < POS_N; k++) pick[k] = k < count ? (order >> (2 * k)) % 4 : k;
      for (int k = 0; k < count; k++) begin
        if (pick[k] >= count) distinct = 0;
        for (int j = 0; j < k; j++) if (pick[j] == pick[k]) distinct = 0;
      end
      if (!distinct || order >= (1 << (2 * count))) continue;
      other = re;
      for (int k = 0; k < count; k++) other.mods[k] = layer_mods[pick[k]];
      other.candidates = re.l_totals[other.mods[re.rank-1]];
      if (!differs(slot, other)) begin
        if (other.mods != re.mods)
          $display(
              "gating: %s opens its gates as with modulations %p by position",
              describe(
                  slot
              ),
              other.mods
          );
        return other;
      end
    end
    return re;
  endfunction

  // The model's open cycles of each part, which the specification's per-RE table gives,
  // must equal the gate table's sum over the part's gates. This checks the gate table.
  function automatic void check_counts(int slot, re_ctx_t re, int part_count[]);
    foreach (part_count[p]) begin
      if (count_column[p] < 0 || part_count[p] == re.counts[count_column[p]]) continue;
      fail($sformatf(
           "%s: the gate table opens %s %0d cycles, the model %0d",
           describe(
               slot
           ),
           part_names[p],
           part_count[p],
           re.counts[count_column[p]]
           ));
    end
  endfunction

  // Compare a finished slot with the rule, and count its lane cycles
  function automatic void close_slot(int slot);
    re_ctx_t re;
    int open_count[GROUP_N];
    int expected_count[GROUP_N];
    int part_count[];
    int entry_seen[];
    int entry_want[];
    int lane_total;
    int lane_open;
    int mismatches;
    bit cut;
    bit reordered;
    if (!slot_claimed.exists(slot)) begin
      if (slot_active.exists(slot) && slot_active[slot] && !is_cut(slot)) begin
        foreach (gates[g]) begin
          if (slot_seen[slot][g] != 0) begin
            fail($sformatf(
                 "%s open for the slot of cycle %0d, which holds no RE", gates[g].path, slot));
            break;
          end
        end
      end
      drop_slot(slot);
      return;
    end
    re = slot_ctx[slot];
    cut = is_cut(slot);
    reordered = 0;
    if (re.fill && !cut && differs(slot, re)) begin
      re = fill_order(slot, re);
      reordered = re.mods != slot_ctx[slot].mods;
    end
    foreach (open_count[i]) begin
      open_count[i] = 0;
      expected_count[i] = 0;
    end
    part_count = new[part_names.size()];
    foreach (part_count[p]) part_count[p] = 0;
    lane_total = 0;
    lane_open = 0;
    mismatches = 0;
    o_cover_open = '0;
    o_cover_closed = '0;
    entry_seen = new[part_names.size()];
    entry_want = new[part_names.size()];
    foreach (entry_seen[p]) begin
      entry_seen[p] = 0;
      entry_want[p] = -1;
    end
    foreach (gates[g]) begin
      int mask;
      int seen;
      mask = expected_mask(gates[g], re);
      seen = int'(slot_seen[slot][g]);
      open_count[gates[g].group] += $countones(seen);
      // The write pointer opens one entry of a store per pass
      if (gates[g].shared_entry) begin
        if (entry_want[gates[g].part] < 0) begin
          entry_want[gates[g].part] = $countones(mask);
          expected_count[gates[g].group] += $countones(mask);
          part_count[gates[g].part] += $countones(mask);
        end
        entry_seen[gates[g].part] += $countones(seen);
      end else begin
        expected_count[gates[g].group] += $countones(mask);
        part_count[gates[g].part] += $countones(mask);
      end
      // A lane gate missing from the design leaves its registers on the clock
      if (gates[g].lane_gate) begin
        lane_total += gates[g].offset_n;
        lane_open += gates[g].probe >= 0 ? $countones(seen) : gates[g].offset_n;
      end
      if (seen != 0) o_cover_open[gates[g].group] = 1;
      if (seen == 0) o_cover_closed[gates[g].group] = 1;
      if (gates[g].probe >= 0 && !gate_matches(g, slot, mask, cut)) begin
        mismatches++;
        if (mismatches <= 3)
          fail($sformatf(
               "%s: %s open %0d cycles (offsets mask %b), expected %0d (mask %b)%s",
               describe(
                   slot
               ),
               gates[g].path,
               $countones(
                   seen
               ),
               seen[7:0],
               $countones(
                   mask
               ),
               mask[7:0],
               cut ? " in flight at a flush" : ""
               ));
      end
    end
    foreach (entry_want[p]) begin
      if (entry_want[p] < 0 || cut || entry_seen[p] == entry_want[p]) continue;
      mismatches++;
      fail($sformatf(
           "%s: the entries of %s open %0d cycles together, expected %0d",
           describe(
               slot
           ),
           part_names[p],
           entry_seen[p],
           entry_want[p]
           ));
    end
    // The model's counts hold for its own order of a fill RE's modulations
    if (!reordered) check_counts(slot, re, part_count);
    if (mismatches > 0) begin
      foreach (open_count[i])
      if (open_count[i] != expected_count[i] && !cut)
        $display(
            "  %s: group %s open %0d cycles, expected %0d",
            describe(
                slot
            ),
            group_name(
                group_e'(i)
            ),
            open_count[i],
            expected_count[i]
        );
    end
    if (cut) cut_res++;
    else begin
      checked_res++;
      share_total[re.label] += longint'(lane_total);
      share_open[re.label] += longint'(lane_open);
      share_res[re.label]++;
      o_cover_mode = re.ant2 ? COVER_X2 : re.mode == MODE_MU ? COVER_MU :
          re.mode == MODE_SFBC ? COVER_SFBC : COVER_SU;
      checked = re;
      checked_valid = 1;
    end
    drop_slot(slot);
  endfunction

  function automatic void drop_slot(int slot);
    slot_claimed.delete(slot);
    slot_ctx.delete(slot);
    slot_seen.delete(slot);
    slot_active.delete(slot);
  endfunction

  function automatic void drop_all();
    slot_claimed.delete();
    slot_ctx.delete();
    slot_seen.delete();
    slot_active.delete();
  endfunction

  // Every gate pulsed in this cycle, in reset too
  function automatic void check_open();
    int closed;
    string first;
    closed = 0;
    foreach (gates[g]) begin
      if (gates[g].probe < 0) continue;
      if (tb_top_gate_pkg::pulses[gates[g].probe] !== 1'b1) begin
        if (closed == 0) first = gates[g].path;
        closed++;
      end
      tb_top_gate_pkg::pulses[gates[g].probe] = 1'b0;
    end
    foreach (qr_gates[g]) begin
      if (qr_gates[g].probe < 0) continue;
      if (tb_top_gate_pkg::pulses[qr_gates[g].probe] !== 1'b1) begin
        if (closed == 0) first = qr_gates[g].path;
        closed++;
      end
      tb_top_gate_pkg::pulses[qr_gates[g].probe] = 1'b0;
    end
    test_cycles++;
    if (closed > 0)
      fail($sformatf(
           "%0d clock gates gave no pulse with the test enable high%s, %s first",
           closed,
           sampled_rst_n === 1'b1 ? "" : " in reset",
           first
           ));
  endfunction

  // Each cycle's enables, taken between the edges
  always @(negedge i_clk) begin
    int cycle;
    cycle = sampled_cycle;
    o_cover_mode = -1;
    o_cover_open = '0;
    o_cover_closed = '0;
    checked_valid = 0;
    if ($isunknown(sampled_test_en)) fail("test enable unknown");
    else if (sampled_test_en) check_open();
    if (sampled_rst_n !== 1'b1) begin
      // Reset clears every RE in flight, and the grid starts afresh after it
      drop_all();
      early_gate.delete();
      early_cycle.delete();
      qr_takes.delete();
      qr_expect.delete();
      qr_seen.delete();
      qr_tag.delete();
      phase = -1;
      quiet_until = cycle + 1;
    end else if (cycle > quiet_until) begin
      foreach (qr_gates[g]) begin
        logic enable;
        if (qr_gates[g].probe < 0) continue;
        enable = tb_top_gate_pkg::enables[qr_gates[g].probe];
        if ($isunknown(enable)) fail($sformatf("%s enable is %b", qr_gates[g].path, enable));
        else if (enable) qr_attribute(g, cycle);
      end
      while (qr_takes.size() > 0 && qr_takes[0] + QR_SPAN < cycle) qr_close(qr_takes.pop_front());
      foreach (gates[g]) begin
        logic enable;
        if (gates[g].probe < 0) continue;
        enable = tb_top_gate_pkg::enables[gates[g].probe];
        if ($isunknown(enable)) fail($sformatf("%s enable is %b", gates[g].path, enable));
        else if (enable) attribute(g, cycle);
      end
      // With no handshake yet, a gate of one pass gives the grid of the fill RE it opened for
      if (phase < 0) begin
        foreach (early_gate[i]) begin
          if (phase < 0 && gates[early_gate[i]].offset_n == 1)
            phase = ((early_cycle[i] - gates[early_gate[i]].offsets[0]) % 3 + 3) % 3;
        end
      end
      if (phase >= 0 && early_gate.size() > 0) replay_early(cycle);
      if (phase >= 0) begin
        resolve(cycle - resolve_lag);
        close_slot(cycle - last_offset - 1);
      end
    end
  end

  // Slots still open at the end, then the gated share per class
  function automatic void report();
    int slots[$];
    if (early_gate.size() > 0)
      fail($sformatf("%s open before any RE was admitted", gates[early_gate[0]].path));
    foreach (slot_active[slot]) slots.push_back(slot);
    foreach (slot_claimed[slot]) if (!slot_active.exists(slot)) slots.push_back(slot);
    foreach (slots[i]) close_slot(slots[i]);
    foreach (fills[i])
    fail($sformatf("fill RE %0d of tag %0d opened no gate", fills[i].re, fills[i].tag));
    foreach (expect_ctx[k]) begin
      re_ctx_t left[$];
      left = expect_ctx[k];
      foreach (left[i]) fail($sformatf("tag %0d RE %0d never admitted", left[i].tag, left[i].re));
    end
    if (i_test_en === 1'b1) begin
      $display("MEASURE gate_test_open_cycles=%0d", test_cycles);
      if (test_cycles == 0) fail("no cycle checked with the test enable high");
    end
    while (qr_takes.size() > 0) qr_close(qr_takes.pop_front());
    $display("MEASURE gate_qr_groups_checked=%0d", qr_checked);
    $display("MEASURE gate_qr_groups_in_flush=%0d", qr_cut);
    $display("MEASURE gate_res_checked=%0d", checked_res);
    $display("MEASURE gate_res_in_flush=%0d", cut_res);
    foreach (share_total[label])
    $display(
        "MEASURE gate_lane_share.%s=%0.3f (%0d REs, %0d of %0d lane cycles open)",
        label,
        1.0 - real'(share_open[label]) / real'(share_total[label]),
        share_res[label],
        share_open[label],
        share_total[label]
    );
  endfunction

  initial begin
    errors = 0;
    phase = -1;
    quiet_until = 0;
    flush_cycle = -1000;
    aw_done = 0;
    w_done = 0;
    rx_in_job = 0;
    rx_half_held = 0;
    rx_drops = tb_top_pkg::rx_drop_idle();
    checked_res = 0;
    cut_res = 0;
    test_cycles = 0;
    qr_checked = 0;
    qr_cut = 0;
    build_table();
    build_qr_table();
    // Every probe has registered by the first edge
    @(posedge i_clk);
    match_probes();
  end

endmodule
