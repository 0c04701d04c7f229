// Counter-hypothesis unit types, bit labels and schedule
package lcw_chyp_pkg;

  import lcw_pkg::*;

  // Every PAM value of the 1024-QAM grid, index j for the value 2j - 31
  localparam int unsigned LEVEL_N = PAM_MAX;
  localparam int unsigned LEVEL_W = $clog2(PAM_MAX);
  localparam int unsigned LABEL_N = BIT_N / DIM_N;
  localparam int unsigned MOD_CODE_N = 2 ** $bits(lcw_mod_e);
  localparam int unsigned FLIP_N = BIT_N;
  localparam int unsigned KEY_W = MET_W + 1;
  localparam int unsigned POL_N = 2;

  // Cancelled observation minus R times a PAM value
  localparam int unsigned OBS_DIFF_W = E_W + 1;

  // A lane_pos pass reads the level products 3 cycles and the odd ones, the
  // PED shift and the priors 4 cycles after its operands
  localparam int unsigned LANE_LVL_READ = 3;
  localparam int unsigned LANE_ODD_READ = 4;
  localparam int unsigned LANE_PRIOR_READ = 4;

  // Cycles after the unit's input at which each step takes its operands. Every
  // tree and fold compares one level of keys per cycle.
  localparam int unsigned CYC_LIST_FOLD = 4;
  localparam int unsigned CYC_LIST_DONE = CYC_LIST_FOLD + PHASE_N;
  localparam int unsigned CYC_TOP_FLIP = CYC_LIST_DONE;
  localparam int unsigned CYC_M_OBS = CYC_LIST_DONE + 1;
  localparam int unsigned CYC_LOW_FLIP = CYC_M_OBS + LAT_LANE_POS;
  localparam int unsigned FLIP_LAT = 7;
  localparam int unsigned CYC_A_OP1 = CYC_TOP_FLIP + FLIP_LAT;
  localparam int unsigned CYC_A_OP2 = CYC_A_OP1 + LAT_LANE_POS;
  localparam int unsigned CYC_A_OP3 = CYC_A_OP2 + LAT_LANE_POS;
  localparam int unsigned CYC_A_DONE = CYC_A_OP3 + LAT_LANE_POS;
  localparam int unsigned CYC_B_OP1 = CYC_LOW_FLIP + FLIP_LAT;
  localparam int unsigned CYC_B_OP3 = CYC_B_OP1 + 1;
  localparam int unsigned CYC_B_OP2 = CYC_B_OP1 + LAT_LANE_POS;
  localparam int unsigned CYC_P0_DONE = CYC_B_OP1 + 2;
  localparam int unsigned CYC_P1_DONE = CYC_B_OP3 + LAT_LANE_POS;
  localparam int unsigned CYC_P2_DONE = CYC_B_OP2 + LAT_LANE_POS;
  localparam int unsigned GROUP_LAT = 3;
  localparam int unsigned CYC_GROUP = CYC_A_DONE + 1;
  localparam int unsigned CYC_MERGE = CYC_GROUP + GROUP_LAT;
  localparam int unsigned CYC_DECIDE = CYC_MERGE + 4;
  localparam int unsigned CYC_DELTA = CYC_DECIDE + 1;
  localparam int unsigned CYC_SOFT = CYC_DELTA + 1;

  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [LABEL_N-1:0] label_t;
  typedef logic [KEY_W-1:0] key_t;
  typedef logic signed [OBS_DIFF_W-1:0] diff_t;
  typedef logic [POS_N-1:0][BIT_N-1:0] bits_t;
  typedef lcw_met_t [POS_N-1:0][BIT_N-1:0] bit_met_t;

  // Per-bit minima of a set of paths, as keys whose top bit marks an empty
  // set, for the paths that agree with M's bit (AGREE) and those that differ
  localparam int unsigned AGREE = 0;
  localparam int unsigned DIFFER = 1;
  typedef key_t [POS_N-1:0][BIT_N-1:0][POL_N-1:0] bit_key_t;

  // List minimum M with the list's smallest metric differing from M per bit
  typedef struct packed {
    lcw_met_t                    metric;
    bits_t                       bits;
    key_t [POS_N-1:0][BIT_N-1:0] list_differ;
  } m_info_t;

  // Best path of a set with its bit labels
  typedef struct packed {
    logic     valid;
    lcw_met_t metric;
    bits_t    bits;
  } best_t;

  // Operands of one lane_pos pass at one position
  typedef struct packed {
    lcw_z_t [DIM_N-1:0] z;
    lcw_r_t r_diag;
    lcw_r_t [POS_N-1:0][DIM_N-1:0] r_row;
    lcw_mod_e mod;
  } op_t;

  // Priors of one position as a lane_pos pass reads them, label bit i of
  // dimension d from NR bit 2i + d
  typedef struct packed {
    logic [DIM_N-1:0][DIM_BIT_N-1:0] neg;
    lcw_pen_t [DIM_N-1:0][DIM_BIT_N-1:0] pen;
  } lane_prior_t;

  // The nonzero flags are not read by the lanes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lane_prior_t lane_prior(lcw_apr_t apr, int unsigned k);
    /* verilator lint_on UNUSEDSIGNAL */
    lane_prior_t prior;
    for (int unsigned d = 0; d < DIM_N; d++) begin
      for (int unsigned i = 0; i < DIM_BIT_N; i++) begin
        prior.neg[d][i] = apr.neg[k][2*i+d];
        prior.pen[d][i] = apr.pen[k][2*i+d];
      end
    end
    return prior;
  endfunction

  // Sideband fields read after this unit
  typedef struct packed {
    lcw_z_t [1:0][DIM_N-1:0] z;
    lcw_r_t [1:0] r_diag;
    lcw_r_t [DIM_N-1:0] r_off;
    logic [POS_N-1:0][1:0] layer;
    lcw_mod_e [POS_N-1:0] mods;
    logic [GSH_W-1:0] gsh;
    lcw_psh_t pshift;
    logic [NVI_M_W-1:0] nvi_m;
    logic [NVI_E_W-1:0] nvi_e;
  } sb_keep_t;

  // R entries of columns at or above the rank are dropped, so unused positions
  // never cancel.
  // The layer, shift and noise fields of the sideband are not operands.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic op_t operands(lcw_sb_t sb, logic [POS_N-1:0] active, int unsigned k);
    /* verilator lint_on UNUSEDSIGNAL */
    op_t op;
    op.z = sb.z[k];
    op.r_diag = sb.r_diag[k];
    op.mod = sb.mods[k];
    for (int unsigned j = 0; j < POS_N; j++) begin
      op.r_row[j] = (j > k && active[j]) ? sb.r_off[off_index(k, j)] : '0;
    end
    return op;
  endfunction

  // Flip paths of position k: M's symbols with one dimension replaced. The
  // positions below k stay zero until re-detected, so no stale value travels.
  typedef lcw_lane_t [FLIP_N-1:0] paths_t;

  function automatic paths_t flip_paths(lcw_sym_t [POS_N-1:0][DIM_N-1:0] m_sym, int unsigned k,
                                        lcw_sym_t [FLIP_N-1:0] value, lcw_met_t [FLIP_N-1:0] metric,
                                        logic [FLIP_N-1:0] sent);
    paths_t paths;
    for (int unsigned f = 0; f < FLIP_N; f++) begin
      paths[f].valid = sent[f];
      paths[f].sym   = m_sym;
      for (int unsigned j = 0; j < k; j++) begin
        paths[f].sym[j] = '0;
      end
      paths[f].sym[k][f%DIM_N] = value[f];
      paths[f].metric = metric[f];
    end
    return paths;
  endfunction

  function automatic level_t level_of(lcw_sym_t s);
    return {~s[SYM_W-1], s[SYM_W-2:1]};
  endfunction

  function automatic lcw_sym_t value_of(level_t j);
    return {~j[LEVEL_W-1], j[LEVEL_W-2:0], 1'b1};
  endfunction

  // Gray labels c0, c1, ... of each value, per bits per dimension
  function automatic label_t label_formula(int unsigned nbits, int signed v);
    label_t c;
    int signed u;
    int signed half;
    c = '0;
    c[0] = v < 0;
    u = (v < 0) ? -v : v;
    for (int unsigned i = 1; i < nbits; i++) begin
      half = 1 << (nbits - i);
      c[i] = u > half;
      u = (u > half) ? u - half : half - u;
    end
    return c;
  endfunction

  typedef label_t [LEVEL_N-1:0] label_row_t;

  function automatic label_row_t label_row(int unsigned nbits);
    label_row_t row;
    for (int unsigned j = 0; j < LEVEL_N; j++) begin
      row[j] = label_formula(nbits, 2 * int'(j) - int'(LEVEL_N - 1));
    end
    return row;
  endfunction

  // Codes above 1024-QAM are refused at commit, and read like 1024-QAM here
  // so that the table is defined for every code
  typedef label_row_t [MOD_CODE_N-1:0] label_table_t;

  function automatic label_table_t label_table();
    label_table_t table_rows;
    for (int unsigned m = 0; m < MOD_CODE_N; m++) begin
      table_rows[m] = label_row((m < LABEL_N) ? m + 1 : LABEL_N);
    end
    return table_rows;
  endfunction

  localparam label_table_t LABEL_TABLE = label_table();

  function automatic label_t label_of(lcw_mod_e mod, lcw_sym_t s);
    return LABEL_TABLE[mod][level_of(s)];
  endfunction

  // Levels of the 32-value grid that belong to the modulation's grid
  function automatic logic [LEVEL_N-1:0] grid_mask(lcw_mod_e mod);
    logic [LEVEL_N-1:0] mask;
    for (int unsigned j = 0; j < LEVEL_N; j++) begin
      mask[j] = (j >= LEVEL_N / 2 - pam_size(mod) / 2) && (j < LEVEL_N / 2 + pam_size(mod) / 2);
    end
    return mask;
  endfunction

  // NR bit b = 2i + d of every position from the symbols
  function automatic bits_t symbol_bits(lcw_sym_t [POS_N-1:0][DIM_N-1:0] sym,
                                        lcw_mod_e [POS_N-1:0] mods);
    bits_t  bits;
    label_t label;
    for (int unsigned k = 0; k < POS_N; k++) begin
      for (int unsigned d = 0; d < DIM_N; d++) begin
        label = label_of(mods[k], sym[k][d]);
        for (int unsigned i = 0; i < LABEL_N; i++) begin
          bits[k][2*i+d] = label[i];
        end
      end
    end
    return bits;
  endfunction

  // Flip lane of NR bit b in tie order: real c0, c1, ..., then imaginary c0, ...
  function automatic int unsigned tie_lane(int unsigned rank);
    return (rank < LABEL_N) ? 2 * rank : 2 * (rank - LABEL_N) + 1;
  endfunction

  // Positions above k of a flip path are M's, so the delay lines leave them
  // out and they are put back from M's own line where they are read
  function automatic lcw_lane_t drop_lane_above(lcw_lane_t path, int unsigned k);
    lcw_lane_t result;
    result = path;
    for (int unsigned j = k + 1; j < POS_N; j++) begin
      result.sym[j] = '0;
    end
    return result;
  endfunction

  function automatic lcw_lane_t restore_lane_above(
      lcw_lane_t path, lcw_sym_t [POS_N-1:0][DIM_N-1:0] m_sym, int unsigned k);
    lcw_lane_t result;
    result = path;
    for (int unsigned j = k + 1; j < POS_N; j++) begin
      result.sym[j] = m_sym[j];
    end
    return result;
  endfunction

  function automatic paths_t drop_above(paths_t paths, int unsigned k);
    paths_t result;
    for (int unsigned f = 0; f < FLIP_N; f++) begin
      result[f] = drop_lane_above(paths[f], k);
    end
    return result;
  endfunction

  function automatic paths_t restore_above(paths_t paths, lcw_sym_t [POS_N-1:0][DIM_N-1:0] m_sym,
                                           int unsigned k);
    paths_t result;
    for (int unsigned f = 0; f < FLIP_N; f++) begin
      result[f] = restore_lane_above(paths[f], m_sym, k);
    end
    return result;
  endfunction

  function automatic key_t min_key(key_t a, key_t b);
    return (b < a) ? b : a;
  endfunction

  // Earlier wins ties, so a chain of picks keeps the tie order of its inputs
  function automatic best_t pick_best(best_t a, best_t b);
    return ({~b.valid, b.metric} < {~a.valid, a.metric}) ? b : a;
  endfunction

endpackage
