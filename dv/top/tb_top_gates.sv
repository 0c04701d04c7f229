// Clock-gate monitor: open cycles of every gate, RE by RE, against the gating rule
//
// A probe bound into every lcw_clock_gate samples its enable. Each open cycle of a gate belongs
// to the RE whose RX handshake lies one of the gate's offsets earlier, on the admission grid,
// and the RE's open cycles must be exactly those that the rule gives for its context in
// gates.txt. The combining scaler's two offsets share a cycle phase, and such a cycle goes to
// the RE whose context opens it. With the test enable high, every gate's clock must also pulse
// in every cycle, while its enable is still checked against the rule.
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
  localparam int POS_N = 4;
  localparam int OFS_TOP_SEARCH = 17;
  localparam int OFS_TOP_LANE = 23;
  localparam int OFS_LOWER[3] = '{27, 39, 51};
  localparam int OFS_CHYP_OBS = 70;
  localparam int OFS_FLIP_TOP = 69;
  localparam int OFS_FLIP_LOW = 78;
  localparam int OFS_REDETECT_A[3] = '{75, 83, 91};
  localparam int OFS_REDETECT_B[3] = '{84, 85, 92};
  localparam int OFS_LLR_COMB = 116;
  localparam int OFS_LLR_SEARCH_SCALE = 118;
  localparam int OFS_COMB_SCALE_X2 = 121;
  localparam int OFS_COMB_SCALE_X1 = 124;
  localparam int ERROR_LIMIT = 20;

  bind lcw_clock_gate tb_top_gate_probe u_gate_probe (
      .i_clk (i_clk),
      .i_en  (i_en),
      .i_gclk(o_gclk)
  );

  int errors;
  gate_t gates[$];
  int part_gate[$];
  int resolve_lag;
  int last_offset;
  int pick_offset[GATE_MAX][3];
  int pick_shared[GATE_MAX][3];
  string case_file;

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

  // Gate table
  function automatic void add_gate(string path, group_e group, rule_e rule, int stage, int lane,
                                   bit lane_gate, int offsets[$], int unit = 0);
    gate_t gate;
    gate.path = path;
    gate.group = group;
    gate.rule = rule;
    gate.stage = stage;
    gate.lane = lane;
    gate.unit = unit;
    gate.lane_gate = lane_gate;
    gate.offset_n = offsets.size();
    foreach (offsets[i]) gate.offsets[i] = offsets[i];
    gate.probe = -1;
    gate.part  = -1;
    foreach (part_gate[p]) begin
      gate_t other;
      other = gates[part_gate[p]];
      if (other.group == group && other.unit == unit && group != TOP_LANE) gate.part = p;
    end
    if (gate.part < 0) begin
      gate.part = part_gate.size();
      part_gate.push_back(gates.size());
    end
    gates.push_back(gate);
  endfunction

  function automatic void build_table();
    string lower;
    string flip;
    string stage_gate;
    for (int s = 1; s <= 5; s++)
    add_gate($sformatf("u_top.g_search[%0d].u_gate", s), TOP_SEARCH, RULE_SEARCH, s, 0, 0,
             '{OFS_TOP_SEARCH + s});
    for (int l = 0; l < LANE_N; l++) begin
      add_gate($sformatf("u_top.g_lane[%0d].u_choose_gate", l), TOP_LANE, RULE_LANE, 0, l, 1,
               '{OFS_TOP_LANE, OFS_TOP_LANE + 1, OFS_TOP_LANE + 2}, l);
      add_gate($sformatf("u_top.g_lane[%0d].u_square_gate", l), TOP_LANE, RULE_LANE, 0, l, 1,
               '{OFS_TOP_LANE + 1, OFS_TOP_LANE + 2, OFS_TOP_LANE + 3}, l);
      add_gate($sformatf("u_top.g_lane[%0d].u_out_gate", l), TOP_LANE, RULE_LANE, 0, l, 1,
               '{OFS_TOP_LANE + 2, OFS_TOP_LANE + 3, OFS_TOP_LANE + 4}, l);
    end

    // Lower stages
    for (int k = 1; k <= 3; k++) begin
      int base;
      base  = OFS_LOWER[k-1];
      lower = $sformatf("u_lower%0d", k);
      add_gate({lower, ".u_slot_gate"}, LOWER_SLOT, RULE_SLOT, k, 0, 0, '{base}, k);
      for (int l = 0; l < LANE_N; l++) begin
        add_gate($sformatf("%s.g_lane[%0d].u_in_gate", lower, l), LOWER_IN, RULE_LANE, k, l, 1,
                 '{base, base + 1, base + 2}, k);
        for (int s = 1; s <= 8; s++)
        add_gate($sformatf("%s.g_lane[%0d].u_lane_pos.g_stage[%0d].u_gate", lower, l, s), LOWER_POS,
                 RULE_LANE_POS, k, l, 1, '{base + s, base + s + 1, base + s + 2}, k);
        for (int s = 1; s <= 10; s++)
        add_gate($sformatf("%s.g_lane[%0d].g_wait[%0d].u_gate", lower, l, s), LOWER_WAIT, RULE_LANE,
                 k, l, 1, '{base + s, base + s + 1, base + s + 2}, k);
      end
    end

    // Counter-hypothesis unit: passes j = 0 to 2 run for positions 2 down to 0
    for (int s = 1; s <= 8; s++)
    add_gate($sformatf("u_chyp.u_m_obs.g_stage[%0d].u_gate", s), CHYP_OBS, RULE_SEARCH, s, 0, 0,
             '{OFS_CHYP_OBS + s, OFS_CHYP_OBS + s + 1, OFS_CHYP_OBS + s + 2});
    for (int s = 1; s <= 6; s++) begin
      add_gate($sformatf("u_chyp.u_flip_top.g_stage[%0d].u_gate", s), CHYP_FLIP_SHARED, RULE_SEARCH,
               s, 0, 0, '{OFS_FLIP_TOP + s});
      add_gate($sformatf("u_chyp.u_flip_low.g_stage[%0d].u_gate", s), CHYP_FLIP_SHARED, RULE_SEARCH,
               s, 0, 0, '{OFS_FLIP_LOW + s, OFS_FLIP_LOW + s + 1, OFS_FLIP_LOW + s + 2}, 1);
    end
    for (int f = 0; f < LANE_N; f++) begin
      for (int s = 2; s <= 6; s++) begin
        add_gate($sformatf("u_chyp.u_flip_top.g_flip[%0d].g_stage[%0d].u_gate", f, s),
                 CHYP_FLIP_LANE, RULE_FLIP_TOP, s, f, 1, '{OFS_FLIP_TOP + s});
        add_gate($sformatf("u_chyp.u_flip_low.g_flip[%0d].g_stage[%0d].u_gate", f, s),
                 CHYP_FLIP_LANE, RULE_FLIP_LOW, s, f, 1,
                 '{OFS_FLIP_LOW + s, OFS_FLIP_LOW + s + 1, OFS_FLIP_LOW + s + 2}, 1);
      end
      for (int s = 1; s <= 8; s++) begin
        add_gate($sformatf("u_chyp.u_redetect.g_lane[%0d].u_a.g_stage[%0d].u_gate", f, s),
                 CHYP_REDETECT_A, RULE_REDETECT_A, s, f, 1,
                 '{OFS_REDETECT_A[0] + s, OFS_REDETECT_A[1] + s, OFS_REDETECT_A[2] + s});
        add_gate($sformatf("u_chyp.u_redetect.g_lane[%0d].u_b.g_stage[%0d].u_gate", f, s),
                 CHYP_REDETECT_B, RULE_REDETECT_B, s, f, 1,
                 '{OFS_REDETECT_B[0] + s, OFS_REDETECT_B[1] + s, OFS_REDETECT_B[2] + s});
      end
    end

    // LLR unit, one register stage per gate
    for (int s = 1; s <= 8; s++)
    add_gate($sformatf("u_llr.g_comb[%0d].u_gate", s), LLR_COMB, RULE_COMB, s, 0, 0,
             '{OFS_LLR_COMB + s});
    for (int s = 1; s <= 2; s++) begin
      add_gate($sformatf("u_llr.g_comb_scale[%0d].u_gate", s), LLR_COMB_SCALE, RULE_COMB_SCALE, s,
               0, 0, '{OFS_COMB_SCALE_X2 + s, OFS_COMB_SCALE_X1 + s});
      add_gate(
          $sformatf("u_llr.g_search_scale[%0d].u_gate", s), LLR_SEARCH_SCALE, RULE_SEARCH, s, 0, 0,
          '{OFS_LLR_SEARCH_SCALE + s, OFS_LLR_SEARCH_SCALE + s + 1, OFS_LLR_SEARCH_SCALE + s + 2});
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
      gates[by_path[name]].probe = p;
    end
    last_offset = 0;
    resolve_lag = -1;
    missing.delete();
    foreach (gates[g]) begin
      if (gates[g].probe < 0) missing.push_back(gates[g].path);
      for (int r = 0; r < 3; r++) begin
        pick_offset[g][r] = -1;
        pick_shared[g][r] = -1;
      end
      for (int i = 0; i < gates[g].offset_n; i++) begin
        int r;
        r = gates[g].offsets[i] % 3;
        if (pick_offset[g][r] < 0) pick_offset[g][r] = i;
        else if (gates[g].group == LLR_COMB_SCALE && pick_shared[g][r] < 0) pick_shared[g][r] = i;
        else
          fail($sformatf(
               "%s: two offsets share a cycle phase, so its cycles cannot be told apart",
               gates[g].path
               ));
        if (gates[g].offsets[i] > last_offset) last_offset = gates[g].offsets[i];
      end
      // Every fill RE opens a search gate or the first combining stage by then, so its
      // slot is known before the combining scaler has to tell two slots apart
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
    bit comb;
    mask = 0;
    comb = combines(re);
    for (int i = 0; i < gate.offset_n; i++) begin
      bit open;
      case (gate.rule)
        RULE_SEARCH: open = searches(re);
        RULE_LANE: open = lane_on(re, i, gate.lane);
        RULE_LANE_POS: open = lane_on(re, i, gate.lane) && re.rank - 1 >= gate.stage;
        RULE_SLOT: open = searches(re) && re.rank - 1 >= gate.stage;
        RULE_FLIP_TOP: open = sent(re, 3, gate.lane);
        RULE_FLIP_LOW: open = sent(re, 2 - i, gate.lane);
        RULE_REDETECT_A: open = sent(re, 3, gate.lane);
        RULE_REDETECT_B: open = sent(re, i == 1 ? 1 : 2, gate.lane);
        RULE_COMB: open = comb;
        // x2 of an SFBC odd RE, then x1 of every combining RE
        default: open = i == 0 ? re.sfbc_role == ROLE_ODD : comb;
      endcase
      if (open) mask |= 1 << i;
    end
    return mask;
  endfunction

  // gates.txt: job lines give RE counts, re lines the model's context of every RE sent
  function automatic void load_pass(string case_dir);
    int fd;
    int line_number;
    string line;
    string word;
    re_ctx_t re;
    int fields;
    case_file = {case_dir, "/gates.txt"};
    expect_ctx.delete();
    fills.delete();
    re_count_of.delete();
    fd = $fopen(case_file, "r");
    if (fd == 0) begin
      fail({"cannot open ", case_file});
      return;
    end
    line_number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      line_number++;
      if (tb_top_pkg::is_blank(line)) continue;
      fields = $sscanf(line, "%s", word);
      if (word == "job") begin
        int tag;
        int count;
        fields = $sscanf(line, "job %h %d", tag, count);
        if (fields != 2) fail($sformatf("%s:%0d: unparsed line", case_file, line_number));
        else re_count_of[tag] = count;
        continue;
      end
      fields = $sscanf(
          line,
          "re %h %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s",
          re.tag,
          re.re,
          re.fill,
          re.mode,
          re.rank,
          re.ant2,
          re.mods[0],
          re.mods[1],
          re.mods[2],
          re.mods[3],
          re.candidates,
          re.l_totals[0],
          re.l_totals[1],
          re.l_totals[2],
          re.l_totals[3],
          re.sfbc_role,
          re.label
      );
      if (word != "re" || fields != 17) begin
        fail($sformatf("%s:%0d: unparsed line", case_file, line_number));
        continue;
      end
      if (re.fill) fills.push_back(re);
      else expect_ctx[key(re.tag, re.re)].push_back(re);
    end
    $fclose(fd);
  endfunction

  // Admission, grid and flush, taken at the rising edge
  always @(posedge i_clk) begin
    bit admitted;
    sampled_cycle   = i_cycle;
    sampled_rst_n   = i_rst_n;
    sampled_test_en = i_test_en;
    if (!i_rst_n) begin
      rx_in_job = 0;
      aw_done   = 0;
      w_done    = 0;
    end else begin
      if (i_rx_tvalid && i_rx_tready) begin
        admitted = 0;
        // A start of no committed job ends the job in progress and is dropped
        if (i_rx_tuser[0]) begin
          rx_in_job = re_count_of.exists(int'(i_rx_tuser[8:1]));
          rx_tag = int'(i_rx_tuser[8:1]);
          rx_re = 0;
          admitted = rx_in_job;
        end else if (rx_in_job) begin
          rx_re++;
          admitted = rx_re < re_count_of[rx_tag];
        end
        if (admitted) begin
          admit(i_cycle, rx_tag, rx_re);
          if (i_rx_tlast || rx_re == re_count_of[rx_tag] - 1) rx_in_job = 0;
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
          rx_in_job   = 0;
        end
        aw_done = 0;
        w_done  = 0;
      end
    end
  end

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
    if (phase < 0) begin
      fail($sformatf("%s open before any RE was admitted", gates[g].path));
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
           "%s open in cycle %0d, which both %s and %s expect",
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

  // A slot with open gates and no handshake is the next fill RE
  function automatic void resolve(int slot);
    if (slot_claimed.exists(slot) || !slot_active.exists(slot) || !slot_active[slot]) return;
    if (is_cut(slot) || fills.size() == 0) return;
    claim(slot, fills.pop_front());
  endfunction

  function automatic bit differs(int slot, re_ctx_t re);
    foreach (gates[g])
    if (gates[g].probe >= 0 && int'(slot_seen[slot][g]) != expected_mask(gates[g], re)) return 1;
    return 0;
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

  // The specification also gives each group's open cycles per RE as a formula, and some per
  // lower stage, flip block or top lane gate, which must agree with the sums over the gate table
  function automatic int part_total(gate_t gate, re_ctx_t re, int sent_bits[POS_N]);
    int search;
    int stage_on;
    int lane_phases;
    search = int'(searches(re));
    stage_on = int'(search != 0 && re.rank - 1 >= gate.unit);
    lane_phases = 0;
    for (int p = 0; p < 3; p++) lane_phases += int'(lane_on(re, p, gate.lane));
    case (gate.group)
      TOP_SEARCH: return 5 * search;
      TOP_LANE: return lane_phases;
      LOWER_SLOT: return stage_on;
      LOWER_IN: return search * re.candidates;
      LOWER_POS: return 8 * re.candidates * stage_on;
      LOWER_WAIT: return 10 * search * re.candidates;
      CHYP_OBS: return 24 * search;
      CHYP_FLIP_SHARED: return gate.unit == 0 ? 6 * search : 18 * search;
      CHYP_FLIP_LANE:
      return gate.unit == 0 ? 5 * sent_bits[3] : 5 * (sent_bits[2] + sent_bits[1] + sent_bits[0]);
      CHYP_REDETECT_A: return 24 * sent_bits[3];
      CHYP_REDETECT_B: return 8 * (2 * sent_bits[2] + sent_bits[1]);
      LLR_COMB: return 8 * int'(combines(re));
      LLR_COMB_SCALE: return 2 * (int'(re.sfbc_role == ROLE_ODD) + int'(combines(re)));
      default: return 6 * search;
    endcase
  endfunction

  function automatic void check_totals(int slot, re_ctx_t re, int expected_count[GROUP_N],
                                       int part_count[]);
    int total[GROUP_N];
    int search;
    int stages;
    int sent_bits[POS_N];
    search = int'(searches(re));
    stages = 0;
    for (int k = 1; k <= 3; k++) if (search != 0 && re.rank - 1 >= k) stages++;
    for (int k = 0; k < POS_N; k++) begin
      sent_bits[k] = 0;
      for (int b = 0; b < 8; b++) sent_bits[k] += int'(sent(re, k, b));
    end
    total[TOP_SEARCH] = 5 * search;
    total[TOP_LANE] = 3 * search * re.candidates;
    total[LOWER_SLOT] = stages;
    total[LOWER_IN] = 3 * search * re.candidates;
    total[LOWER_POS] = 8 * search * re.candidates * stages;
    total[LOWER_WAIT] = 30 * search * re.candidates;
    total[CHYP_OBS] = 24 * search;
    total[CHYP_FLIP_SHARED] = 24 * search;
    total[CHYP_FLIP_LANE] = 5 * (sent_bits[3] + sent_bits[2] + sent_bits[1] + sent_bits[0]);
    total[CHYP_REDETECT_A] = 24 * sent_bits[3];
    total[CHYP_REDETECT_B] = 8 * (2 * sent_bits[2] + sent_bits[1]);
    total[LLR_COMB] = 8 * int'(combines(re));
    total[LLR_COMB_SCALE] = 2 * (int'(re.sfbc_role == ROLE_ODD) + int'(combines(re)));
    total[LLR_SEARCH_SCALE] = 6 * search;
    foreach (total[i])
    if (total[i] != expected_count[i])
      fail($sformatf(
           "%s: the gate table gives group %s %0d cycles, the totals %0d",
           describe(
               slot
           ),
           group_name(
               group_e'(i)
           ),
           expected_count[i],
           total[i]
           ));
    foreach (part_gate[p]) begin
      gate_t gate;
      gate = gates[part_gate[p]];
      if (part_total(gate, re, sent_bits) != part_count[p])
        fail($sformatf(
             "%s: the gate table gives %s and the gates of its part %0d cycles, the totals %0d",
             describe(
                 slot
             ),
             gate.path,
             part_count[p],
             part_total(
                 gate, re, sent_bits
             )
             ));
    end
  endfunction

  // Compare a finished slot with the rule, and count its lane cycles
  function automatic void close_slot(int slot);
    re_ctx_t re;
    int open_count[GROUP_N];
    int expected_count[GROUP_N];
    int part_count[];
    int lane_total;
    int lane_open;
    int mismatches;
    bit cut;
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
    re  = slot_ctx[slot];
    cut = is_cut(slot);
    if (re.fill && !cut && differs(slot, re)) re = fill_order(slot, re);
    foreach (open_count[i]) begin
      open_count[i] = 0;
      expected_count[i] = 0;
    end
    part_count = new[part_gate.size()];
    foreach (part_count[p]) part_count[p] = 0;
    lane_total = 0;
    lane_open = 0;
    mismatches = 0;
    o_cover_open = '0;
    o_cover_closed = '0;
    foreach (gates[g]) begin
      int mask;
      int seen;
      mask = expected_mask(gates[g], re);
      seen = int'(slot_seen[slot][g]);
      open_count[gates[g].group] += $countones(seen);
      expected_count[gates[g].group] += $countones(mask);
      part_count[gates[g].part] += $countones(mask);
      // A lane gate missing from the design leaves its registers on the clock
      if (gates[g].lane_gate) begin
        lane_total += gates[g].offset_n;
        lane_open += gates[g].probe >= 0 ? $countones(seen) : gates[g].offset_n;
      end
      if (seen != 0) o_cover_open[gates[g].group] = 1;
      if (seen == 0) o_cover_closed[gates[g].group] = 1;
      if (gates[g].probe >= 0 && (cut ? (seen & ~mask) != 0 : seen != mask)) begin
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
    check_totals(slot, re, expected_count, part_count);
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
    if ($isunknown(sampled_test_en)) fail("test enable unknown");
    else if (sampled_test_en) check_open();
    if (sampled_rst_n !== 1'b1) begin
      // Reset clears every RE in flight, and the grid starts afresh after it
      drop_all();
      phase = -1;
      quiet_until = cycle + 1;
    end else if (cycle > quiet_until) begin
      foreach (gates[g]) begin
        logic enable;
        if (gates[g].probe < 0) continue;
        enable = tb_top_gate_pkg::enables[gates[g].probe];
        if ($isunknown(enable)) fail($sformatf("%s enable is %b", gates[g].path, enable));
        else if (enable) attribute(g, cycle);
      end
      if (phase >= 0) begin
        resolve(cycle - resolve_lag);
        close_slot(cycle - last_offset - 1);
      end
    end
  end

  // Slots still open at the end, then the gated share per class
  function automatic void report();
    int slots[$];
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
    checked_res = 0;
    cut_res = 0;
    test_cycles = 0;
    build_table();
    // Every probe has registered by the first edge
    @(posedge i_clk);
    match_probes();
  end

endmodule
