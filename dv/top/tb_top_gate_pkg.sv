// Clock gates of the design, their enables and gated clock pulses, and the gating monitor's types
package tb_top_gate_pkg;

  localparam int GATE_MAX = 2048;
  localparam int OFFSET_MAX = 8;

  // Gate groups of the specification's table
  typedef enum int {
    TOP_SEARCH,
    TOP_LANE,
    LOWER_SLOT,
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
    LLR_SEARCH_SCALE
  } group_e;
  localparam int GROUP_N = 14;

  // Modes of the cover points
  typedef enum int {
    COVER_SU,
    COVER_MU,
    COVER_SFBC,
    COVER_X2
  } cover_mode_e;

  // Which fact of the RE opens each offset of a gate
  typedef enum int {
    RULE_SEARCH,
    RULE_LANE,
    RULE_LANE_POS,
    RULE_SLOT,
    RULE_FLIP_TOP,
    RULE_FLIP_LOW,
    RULE_REDETECT_A,
    RULE_REDETECT_B,
    RULE_COMB,
    RULE_COMB_SCALE
  } rule_e;

  // One gate instance, the cycles after the RX handshake in which it may open for an RE, and
  // the part of its group that a line of the per-RE totals covers (a lower stage, a flip
  // block or a top lane gate)
  typedef struct {
    string path;
    group_e group;
    rule_e rule;
    int stage;
    int lane;
    int unit;
    int part;
    bit lane_gate;
    int offset_n;
    int offsets[OFFSET_MAX];
    int probe;
  } gate_t;

  // One RE's context as the model gives it
  typedef struct {
    int tag;
    int re;
    bit fill;
    int mode;
    int rank;
    bit ant2;
    int mods[4];
    int candidates;
    int l_totals[4];
    int sfbc_role;
    string label;
  } re_ctx_t;

  // SFBC roles: an even RE held for its pair, an odd RE, an even RE that ends its job
  localparam int ROLE_NONE = 0;
  localparam int ROLE_EVEN = 1;
  localparam int ROLE_ODD = 2;
  localparam int ROLE_LONE = 3;

  string names[$];
  logic enables[GATE_MAX];
  logic pulses[GATE_MAX];

  function automatic string group_name(group_e group);
    case (group)
      TOP_SEARCH: return "top_search";
      TOP_LANE: return "top_lane";
      LOWER_SLOT: return "lower_slot";
      LOWER_IN: return "lower_in";
      LOWER_POS: return "lower_pos";
      LOWER_WAIT: return "lower_wait";
      CHYP_OBS: return "chyp_obs";
      CHYP_FLIP_SHARED: return "chyp_flip_shared";
      CHYP_FLIP_LANE: return "chyp_flip_lane";
      CHYP_REDETECT_A: return "chyp_redetect_a";
      CHYP_REDETECT_B: return "chyp_redetect_b";
      LLR_COMB: return "llr_comb";
      LLR_COMB_SCALE: return "llr_comb_scale";
      default: return "llr_search_scale";
    endcase
  endfunction

  function automatic int register(string name);
    if (names.size() >= GATE_MAX) $fatal(1, "more than %0d clock gates", GATE_MAX);
    names.push_back(name);
    enables[names.size()-1] = 1'b0;
    pulses[names.size()-1]  = 1'b0;
    return names.size() - 1;
  endfunction

endpackage
