// Clock gates of the design, their enables and gated clock pulses, and the gating monitor's types
package tb_top_gate_pkg;

  localparam int GATE_MAX = 4096;
  localparam int PASS_MAX = 8;
  localparam int PART_MAX = 128;
  localparam int POS_N = 4;
  localparam int MOD_N = 5;

  // Gate groups of the specification's table
  typedef enum int {
    TOP_SEARCH,
    TOP_LANE,
    LOWER_SLOT,
    LOWER_RPROD,
    LOWER_IN,
    LOWER_POS,
    LOWER_WAIT,
    CHYP_OBS,
    CHYP_FLIP_SHARED,
    CHYP_FLIP_LANE,
    CHYP_REDETECT_A,
    CHYP_REDETECT_B,
    LLR_COMB,
    LLR_COMB_SCALE,
    LLR_SEARCH_SCALE,
    ROT_ANT_HI,
    ROT_ANT_MID,
    QR_ROW_HI,
    QR_ROW_MID,
    ROT_APR,
    TOP_PRI,
    TOP_PEN,
    TOP_APR_OUT,
    SB_APR,
    LOWER_PRI,
    LOWER_PEN,
    CHYP_OBS_PEN,
    CHYP_FLIP_PRIOR,
    CHYP_FLIP_LANE_PRIOR,
    CHYP_REDETECT_A_PEN,
    CHYP_REDETECT_B_PEN,
    CHYP_PASS_PRIOR,
    CHYP_APR_LINE,
    CHYP_APR_DELAY,
    LLR_APR,
    LLR_SEARCH_PRE
  } group_e;
  localparam int GROUP_N = 36;

  // Modes of the cover points
  typedef enum int {
    COVER_SU,
    COVER_MU,
    COVER_SFBC,
    COVER_X2
  } cover_mode_e;

  // What opens a gate in one pass: the RE searches, its lane carries a candidate in that
  // phase (and the lower stage has a position), the lower stage has a position, a bit of a
  // position is sent, the RE combines, it is an SFBC odd RE, or its group has eight antennas
  // (E) or more than two (M). The APR rules add that the RE's job has priors, and the prior
  // penalty rules that the position's converted priors are not all zero.
  typedef enum int {
    RULE_SEARCH,
    RULE_LANE,
    RULE_LANE_STAGE,
    RULE_STAGE,
    RULE_SENT,
    RULE_COMB,
    RULE_COMB_X2,
    RULE_E,
    RULE_M,
    RULE_APR,
    RULE_APR_SEARCH,
    RULE_APR_SEARCH_REAL,
    RULE_APR_LANE,
    RULE_APR_STAGE,
    RULE_APR_SENT,
    RULE_APR_ANY_SENT,
    RULE_APR_COMB,
    RULE_APR_EVEN,
    RULE_PEN_LANE,
    RULE_PEN_SENT,
    RULE_NEVER
  } rule_e;

  // One gate instance and the cycles after the RX handshake in which it may open for an RE
  typedef struct {
    string path;
    group_e group;
    int part;
    int lane;
    int unit;
    bit lane_gate;
    bit shared_entry;
    int follows;
    int offset_n;
    int offsets[PASS_MAX];
    rule_e rules[PASS_MAX];
    int positions[PASS_MAX];
    int probe;
  } gate_t;

  // One RE's context and open cycles per part, as the model gives them
  typedef struct {
    int tag;
    int re;
    bit fill;
    int mode;
    int rank;
    bit ant2;
    bit ant8;
    bit apr;
    int prior_nz;
    int wanted;
    int mods[POS_N];
    int candidates;
    int l_totals[MOD_N];
    int sfbc_role;
    string label;
    int counts[PART_MAX];
    int order;
  } re_ctx_t;

  // SFBC roles: an even RE held for its pair, an odd RE, an even RE that ends its job
  localparam int ROLE_NONE = 0;
  localparam int ROLE_EVEN = 1;
  localparam int ROLE_ODD = 2;
  localparam int ROLE_LONE = 3;

  string names[$];
  logic enables[GATE_MAX];
  logic pulses[GATE_MAX];

  // The RE that the monitor checked in this cycle, for the cover points
  bit checked_valid;
  re_ctx_t checked;

  function automatic string group_name(group_e group);
    string name;
    name = group.name();
    return name.tolower();
  endfunction

  function automatic int register(string name);
    if (names.size() >= GATE_MAX) $fatal(1, "more than %0d clock gates", GATE_MAX);
    names.push_back(name);
    enables[names.size()-1] = 1'b0;
    pulses[names.size()-1]  = 1'b0;
    return names.size() - 1;
  endfunction

  // Words of a line, and "A:B" as the numbers A to B
  function automatic void split(string text, ref string words[$]);
    int start;
    words.delete();
    start = -1;
    for (int i = 0; i <= text.len(); i++) begin
      bit space;
      space = i == text.len() || text[i] inside {8'h20, 8'h09, 8'h0A, 8'h0D};
      if (space && start >= 0) begin
        words.push_back(text.substr(start, i - 1));
        start = -1;
      end else if (!space && start < 0) start = i;
    end
  endfunction

  function automatic void expand(string text, ref string words[$]);
    string listed[$];
    split(text, listed);
    words.delete();
    foreach (listed[i]) begin
      int colon;
      colon = -1;
      for (int c = 0; c < listed[i].len(); c++) if (listed[i][c] == ":") colon = c;
      if (colon < 0) words.push_back(listed[i]);
      else
        for (
            int n = listed[i].substr(0, colon - 1).atoi();
            n <= listed[i].substr(colon + 1, listed[i].len() - 1).atoi();
            n++
        )
        words.push_back($sformatf("%0d", n));
    end
  endfunction

  // A template with {key} replaced by value
  function automatic string fill(string text, string key, string value);
    string marker;
    marker = {"{", key, "}"};
    for (int i = 0; i + marker.len() <= text.len(); i++)
    if (text.substr(i, i + marker.len() - 1) == marker)
      return fill(
          {text.substr(0, i - 1), value, text.substr(i + marker.len(), text.len() - 1)}, key, value
      );
    return text;
  endfunction

endpackage
