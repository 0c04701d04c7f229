// Longclaw-MIMO shared types, widths and schedule
package lcw_pkg;

  // The package holds every figure of the specification, and a build need not use them all
  /* verilator lint_off UNUSEDPARAM */

  // Block identity
  localparam logic [31:0] LCW_ID = 32'h4C43_5731;
  localparam logic [31:0] LCW_VERSION = 32'h0001_0300;

  // Array sizes
  localparam int unsigned ANT_N = 8;
  localparam int unsigned BEAT_ANT_N = 4;
  localparam int unsigned LAYER_N = 4;
  localparam int unsigned POS_N = 4;
  localparam int unsigned DIM_N = 2;
  localparam int unsigned LANE_N = 8;
  localparam int unsigned PHASE_N = 3;
  localparam int unsigned SLOT_N = LANE_N * PHASE_N;
  localparam int unsigned BIT_N = 10;
  localparam int unsigned PAM_MAX = 32;
  localparam int unsigned LLR_N = POS_N * BIT_N;
  localparam int unsigned OFF_N = 6;

  // Job contexts, factorization records and output credits
  localparam int unsigned CTX_N = 12;
  localparam int unsigned CTX_W = $clog2(CTX_N);
  localparam int unsigned CTX_CNT_W = $clog2(CTX_N + 1);
  localparam int unsigned RING_N = 2 ** CTX_W;
  localparam int unsigned REC_N = 16;
  localparam int unsigned REC_PTR_W = $clog2(REC_N) + 1;
  localparam int unsigned REC_WORDS = 3;
  localparam int unsigned REC_WORD_W = $clog2(REC_WORDS);
  localparam int unsigned STORE_DEPTH = REC_N * (2 ** REC_WORD_W);
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int unsigned WORD_W = 512;
  localparam int unsigned OUTBUF_N = 64;
  localparam int unsigned OUTBUF_ADDR_W = $clog2(OUTBUF_N);
  localparam int unsigned CREDIT_W = $clog2(OUTBUF_N) + 1;

  // Stream widths
  localparam int unsigned RX_DATA_W = 128;
  localparam int unsigned CH_DATA_W = 256;
  localparam int unsigned LLR_DATA_W = 128;
  localparam int unsigned LLR_KEEP_W = LLR_DATA_W / 8;
  localparam int unsigned LLR_BEAT_N = 3;
  localparam int unsigned OUTBUF_W = LLR_N * 8;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned RX_USER_W = 1 + TAG_W;
  localparam int unsigned CH_USER_W = 2 + TAG_W;
  localparam int unsigned APR_DATA_W = 128;
  localparam int unsigned APR_USER_W = 1 + TAG_W;
  localparam int unsigned RE_W = 16;
  localparam int unsigned LLR_USER_W = TAG_W + RE_W + 3;
  localparam int unsigned GS_W = 8;

  // TUSER bit positions
  localparam int unsigned RX_USER_START = 0;
  localparam int unsigned RX_USER_TAG = 1;
  localparam int unsigned RX_USER_HALF = 1;
  localparam int unsigned CH_USER_START = 0;
  localparam int unsigned CH_USER_END = 1;
  localparam int unsigned CH_USER_TAG = 2;
  localparam int unsigned APR_USER_START = 0;
  localparam int unsigned APR_USER_TAG = 1;
  localparam int unsigned LLR_USER_TAG = 0;
  localparam int unsigned LLR_USER_RE = TAG_W;
  localparam int unsigned LLR_USER_EOG = TAG_W + RE_W;
  localparam int unsigned LLR_USER_ERR = TAG_W + RE_W + 1;
  localparam int unsigned LLR_USER_FLUSH = TAG_W + RE_W + 2;

  // AXI4-Lite
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;

  // Number formats
  localparam int unsigned Y_W = 16;
  localparam int unsigned H_W = 16;
  localparam int unsigned Q_W = 16;
  localparam int unsigned R_W = 17;
  localparam int unsigned Z_W = 23;
  localparam int unsigned SYM_W = 6;
  localparam int unsigned E_W = 26;
  localparam int unsigned MET_W = 28;
  localparam int unsigned DIST_SAT_W = 21;
  localparam int unsigned SQ_W = 2 * (DIST_SAT_W - 1);
  localparam int unsigned DIFF_W = 32;
  localparam int unsigned PSH_W = 5;
  localparam int unsigned PSH_K = 2;
  localparam int unsigned PSH_MAX = 31;
  localparam int unsigned LLR_T_BASE = 26;
  localparam int unsigned COL_SHIFT_MAX = 7;
  localparam int unsigned COL_SHIFT_W = 3;
  localparam int unsigned LLR_W = 8;
  localparam int unsigned CLIP_W = 7;
  localparam int unsigned SCALE_W = 16;
  localparam int unsigned NVI_M_W = 16;
  localparam int unsigned NVI_E_W = 6;
  localparam int unsigned GSH_W = 5;
  localparam int unsigned LVAL_W = 5;
  localparam int unsigned LSUM_MAX = 24;
  localparam logic [MET_W-1:0] MET_MAX = '1;

  // A priori LLRs and their conversion to metric units
  localparam int unsigned APR_BEAT_N = 3;
  localparam int unsigned APR_BUF_GROUPS = 3;
  localparam int unsigned PRIOR_W = 8;
  localparam int unsigned PRIOR_MAX = 127;
  localparam int unsigned PEN_W = 14;
  localparam int unsigned PENV_W = PEN_W + 3;
  localparam int unsigned DIM_BIT_N = BIT_N / DIM_N;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned WY_W = 16;
  localparam int unsigned WSH_W = 5;
  localparam int unsigned RECIP_FRAC = 14;
  localparam int unsigned RECIP_SEED_N = 64;
  localparam int unsigned WEIGHT_CAP_E = 7;

  // Modulation scaling onto the odd-integer grid, round(2^16 / sqrt(E))
  localparam int unsigned CSCALE_W = 16;
  localparam logic [CSCALE_W-1:0] CSCALE_QPSK = 16'd46341;
  localparam logic [CSCALE_W-1:0] CSCALE_QAM16 = 16'd20724;
  localparam logic [CSCALE_W-1:0] CSCALE_QAM64 = 16'd10112;
  localparam logic [CSCALE_W-1:0] CSCALE_QAM256 = 16'd5026;
  localparam logic [CSCALE_W-1:0] CSCALE_QAM1024 = 16'd2510;

  // Unit latencies in cycles and tap offsets from the RX handshake
  localparam int unsigned LAT_IN = 3;
  localparam int unsigned LAT_ROT = 10;
  localparam int unsigned LAT_TOP = 14;
  localparam int unsigned LAT_LOWER = 12;
  localparam int unsigned LAT_CHYP = 54;
  localparam int unsigned LAT_LLR = 14;
  localparam int unsigned LAT_PACK = 6;
  localparam int unsigned LAT_LANE_POS = 8;
  localparam int unsigned RMUL_LAT = 2;
  localparam int unsigned OFS_ROT = LAT_IN;
  localparam int unsigned OFS_TOP = OFS_ROT + LAT_ROT;
  localparam int unsigned OFS_LOW1 = OFS_TOP + LAT_TOP;
  localparam int unsigned OFS_LOW2 = OFS_LOW1 + LAT_LOWER;
  localparam int unsigned OFS_LOW3 = OFS_LOW2 + LAT_LOWER;
  localparam int unsigned OFS_CHYP = OFS_LOW3 + LAT_LOWER;
  localparam int unsigned OFS_LLR = OFS_CHYP + LAT_CHYP;
  localparam int unsigned OFS_PACK = OFS_LLR + LAT_LLR;
  localparam int unsigned LAT = OFS_PACK + LAT_PACK;
  localparam int unsigned LAT_LIMIT = 160;
  localparam int unsigned QR_II = 18;
  localparam int unsigned QR_LAT_LIMIT = 200;
  localparam int unsigned FLUSH_CYCLES = 8;

  // Register map (byte addresses)
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_STATUS = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERR_JOB = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_DONE_JOB = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_CFG = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_SIZE = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_LLR = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_L_QPSK = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_L_QAM16 = 12'h054;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_L_QAM64 = 12'h058;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_L_QAM256 = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMMIT = 12'h070;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_L_QAM1024 = 12'h080;

  // Error status bits
  localparam int unsigned ERR_N = 17;
  localparam int unsigned ERR_DESC = 0;
  localparam int unsigned ERR_BUSY = 1;
  localparam int unsigned ERR_RX_SHORT = 2;
  localparam int unsigned ERR_RX_LONG = 3;
  localparam int unsigned ERR_RX_START = 4;
  localparam int unsigned ERR_CH_SHORT = 5;
  localparam int unsigned ERR_CH_LONG = 6;
  localparam int unsigned ERR_CH_START = 7;
  localparam int unsigned ERR_CH_END_EARLY = 8;
  localparam int unsigned ERR_CH_END_MISSING = 9;
  localparam int unsigned ERR_SFBC_LONE = 10;
  localparam int unsigned ERR_JOB_CUT = 11;
  localparam int unsigned ERR_RX_HALF = 12;
  localparam int unsigned ERR_APR_SHORT = 13;
  localparam int unsigned ERR_APR_LONG = 14;
  localparam int unsigned ERR_APR_START = 15;
  localparam int unsigned ERR_APR_CUT = 16;

  // Interrupt bits
  localparam int unsigned IRQ_N = 4;
  localparam int unsigned IRQ_JOB_DONE = 0;
  localparam int unsigned IRQ_SHADOW_FREE = 1;
  localparam int unsigned IRQ_ERROR = 2;
  localparam int unsigned IRQ_FLUSH_DONE = 3;

  typedef enum logic [1:0] {
    MODE_SU   = 2'd0,
    MODE_MU   = 2'd1,
    MODE_SFBC = 2'd2
  } lcw_mode_e;

  // Code 4 is 1024-QAM. Its top bit sits apart from the two low bits in DESC_CFG.
  typedef enum logic [2:0] {
    MOD_QPSK    = 3'd0,
    MOD_QAM16   = 3'd1,
    MOD_QAM64   = 3'd2,
    MOD_QAM256  = 3'd3,
    MOD_QAM1024 = 3'd4
  } lcw_mod_e;

  typedef logic signed [Y_W-1:0] lcw_y_t;
  typedef logic signed [H_W-1:0] lcw_h_t;
  typedef logic signed [Q_W-1:0] lcw_q_t;
  typedef logic signed [R_W-1:0] lcw_r_t;
  typedef logic signed [Z_W-1:0] lcw_z_t;
  typedef logic signed [SYM_W-1:0] lcw_sym_t;
  typedef logic signed [E_W-1:0] lcw_e_t;
  typedef logic [MET_W-1:0] lcw_met_t;
  typedef logic signed [LLR_W-1:0] lcw_llr_t;
  typedef logic [LVAL_W-1:0] lcw_lval_t;
  typedef logic signed [DIST_SAT_W-1:0] lcw_dist_t;
  typedef logic [PSH_W-1:0] lcw_psh_t;
  typedef logic signed [PRIOR_W-1:0] lcw_prior_t;
  typedef logic [PEN_W-1:0] lcw_pen_t;
  typedef logic [PENV_W-1:0] lcw_penv_t;

  // R(k,k) times the PAM magnitudes, formed once per position and shared by the lanes
  localparam int unsigned RPROD_W = R_W + 5;
  typedef logic signed [RPROD_W-1:0] lcw_rprod_t;
  typedef lcw_rprod_t [PAM_MAX/2-1:1] lcw_rlvl_t;
  typedef lcw_rprod_t [PAM_MAX/2-1:0] lcw_rodd_t;

  // L vectors, one per modulation order
  typedef struct packed {
    lcw_lval_t [31:0] qam1024;
    lcw_lval_t [15:0] qam256;
    lcw_lval_t [7:0]  qam64;
    lcw_lval_t [3:0]  qam16;
    lcw_lval_t [1:0]  qpsk;
  } lcw_lvec_t;

  // Job descriptor, as committed and as held in a context
  typedef struct packed {
    logic apr;
    lcw_mode_e mode;
    logic [1:0] rank_m1;
    logic ant2;
    logic ant8;
    logic [1:0] wanted;
    lcw_mod_e [LAYER_N-1:0] mods;
    logic [TAG_W-1:0] tag;
    logic [RE_W-1:0] re_count;
    logic [GS_W-1:0] group_size;
    logic [SCALE_W-1:0] llr_scale;
    logic [CLIP_W-1:0] llr_clip;
    lcw_lvec_t lvec;
  } lcw_desc_t;

  // One admitted RE, as recorded in the controller's slot line
  typedef struct packed {
    logic valid;
    logic [CTX_W-1:0] ctx;
    logic [RE_W-1:0] re_index;
    logic job_last;
    logic parity;
    logic err;
    logic fill;
    logic [REC_PTR_W-1:0] rec;
    logic rec_last;
  } lcw_slot_t;

  // Channel group from the aligner to the QR unit
  typedef struct packed {
    lcw_h_t [LAYER_N-1:0][ANT_N-1:0][DIM_N-1:0] h;
    logic [NVI_M_W-1:0] nvi_m;
    logic [NVI_E_W-1:0] nvi_e;
    logic [CTX_W-1:0] ctx;
    logic err;
  } lcw_grp_t;

  // Factorization record, three store words
  typedef struct packed {
    logic ant2;
    logic ant8;
    lcw_q_t [POS_N-1:0][ANT_N-1:0][DIM_N-1:0] q;
    lcw_r_t [POS_N-1:0] r_diag;
    lcw_r_t [OFF_N-1:0][DIM_N-1:0] r_off;
    logic [POS_N-1:0][1:0] layer;
    lcw_mod_e [POS_N-1:0] mods;
    logic [GSH_W-1:0] gsh;
    lcw_psh_t pshift;
    logic [WY_W-1:0] wy;
    logic [WSH_W-1:0] wsh;
    logic [NVI_M_W-1:0] nvi_m;
    logic [NVI_E_W-1:0] nvi_e;
    logic [CTX_W-1:0] ctx;
    logic err;
  } lcw_rec_t;
  localparam int unsigned REC_W = $bits(lcw_rec_t);
  localparam int unsigned REC_PAD_W = REC_WORDS * WORD_W - REC_W;

  // Per-RE sideband from the rotation unit onwards
  typedef struct packed {
    lcw_z_t [POS_N-1:0][DIM_N-1:0] z;
    lcw_r_t [POS_N-1:0] r_diag;
    lcw_r_t [OFF_N-1:0][DIM_N-1:0] r_off;
    logic [POS_N-1:0][1:0] layer;
    lcw_mod_e [POS_N-1:0] mods;
    logic [GSH_W-1:0] gsh;
    lcw_psh_t pshift;
    logic [NVI_M_W-1:0] nvi_m;
    logic [NVI_E_W-1:0] nvi_e;
  } lcw_sb_t;

  // One RE's prior group as received, in the order of its LLR group, zero past the group's end
  typedef lcw_prior_t [LLR_N-1:0] lcw_apr_grp_t;

  // One RE's converted priors in position order, bit b of a position as in its LLR order
  typedef struct packed {
    logic [POS_N-1:0][BIT_N-1:0] nz;
    logic [POS_N-1:0][BIT_N-1:0] neg;
    lcw_pen_t [POS_N-1:0][BIT_N-1:0] pen;
  } lcw_apr_t;

  // One candidate on one lane
  typedef struct packed {
    logic valid;
    lcw_sym_t [POS_N-1:0][DIM_N-1:0] sym;
    lcw_met_t metric;
  } lcw_lane_t;

  // Counter-hypothesis results per position and bit
  typedef struct packed {
    logic [POS_N-1:0][BIT_N-1:0] valid;
    logic [POS_N-1:0][BIT_N-1:0] dec;
    lcw_met_t [POS_N-1:0][BIT_N-1:0] delta;
  } lcw_soft_t;

  // LLRs per position and bit, with what the packer needs to reorder them
  typedef struct packed {
    lcw_llr_t [POS_N-1:0][BIT_N-1:0] llr;
    logic [POS_N-1:0][1:0] layer;
    lcw_mod_e [POS_N-1:0] mods;
  } lcw_llrs_t;

  // Off-diagonal R index of position pair (row, col), row < col
  // Positions are below four, so only the two low bits of each argument are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned off_index(int unsigned row, int unsigned col);
    case ({
      row[1:0], col[1:0]
    })
      4'b00_01: off_index = 0;
      4'b00_10: off_index = 1;
      4'b00_11: off_index = 2;
      4'b01_10: off_index = 3;
      4'b01_11: off_index = 4;
      default:  off_index = 5;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // PAM values per dimension and bits per symbol
  function automatic int unsigned pam_size(lcw_mod_e mod);
    case (mod)
      MOD_QPSK: pam_size = 2;
      MOD_QAM16: pam_size = 4;
      MOD_QAM64: pam_size = 8;
      MOD_QAM256: pam_size = 16;
      default: pam_size = 32;
    endcase
  endfunction

  function automatic int unsigned mod_bits(lcw_mod_e mod);
    mod_bits = 2 * (int'(mod) + 1);
  endfunction

  // Metric sum, saturating at MET_MAX
  function automatic lcw_met_t sat_add(lcw_met_t a, lcw_met_t b);
    logic [MET_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[MET_W] ? MET_MAX : sum[MET_W-1:0];
  endfunction

  // Distance saturated symmetrically, so that its square stays below 2^SQ_W
  function automatic lcw_dist_t dist_sat(logic signed [DIFF_W-1:0] d);
    localparam logic signed [DIFF_W-1:0] DistMax = DIFF_W'(2 ** (DIST_SAT_W - 1) - 1);
    if (d > DistMax) return lcw_dist_t'(DistMax);
    if (d < -DistMax) return lcw_dist_t'(-DistMax);
    return lcw_dist_t'(d);
  endfunction

  // PED of one dimension from the square of a saturated distance and the group's PED shift
  function automatic lcw_met_t ped_scale(logic [SQ_W-1:0] square, lcw_psh_t shift);
    logic [SQ_W-1:0] scaled;
    scaled = square >> shift;
    return (scaled > SQ_W'(MET_MAX)) ? MET_MAX : lcw_met_t'(scaled);
  endfunction

  // Label bits c0 to c4 of a PAM value, 38.211 section 5.1, zero above the modulation's bits
  function automatic logic [DIM_BIT_N-1:0] pam_label(lcw_mod_e mod, lcw_sym_t value);
    logic [DIM_BIT_N-1:0] label;
    int unsigned nbits;
    int signed rest;
    nbits = int'(mod) + 1;
    label = '0;
    label[0] = value[SYM_W-1];
    rest = (value < 0) ? -int'(value) : int'(value);
    for (int unsigned i = 1; i < DIM_BIT_N; i++) begin
      if (i < nbits) begin
        label[i] = rest > (1 <<< (nbits - i));
        rest = label[i] ? rest - (1 <<< (nbits - i)) : (1 <<< (nbits - i)) - rest;
      end
    end
    return label;
  endfunction

  // Prior penalty of a PAM value in one dimension: the converted priors of its label bits that
  // disagree with their priors' signs
  function automatic lcw_penv_t pam_penalty(
      lcw_mod_e mod, lcw_sym_t value, logic [DIM_BIT_N-1:0] neg, lcw_pen_t [DIM_BIT_N-1:0] pen);
    logic [DIM_BIT_N-1:0] label;
    lcw_penv_t sum;
    label = pam_label(mod, value);
    sum   = '0;
    for (int unsigned i = 0; i < DIM_BIT_N; i++) begin
      if (label[i] != neg[i]) sum += lcw_penv_t'(pen[i]);
    end
    return sum;
  endfunction

  // Context of a tag. Tags 12 to 15 name no context and read a descriptor of zeros, because an
  // index past the array is X in simulation and left open in synthesis.
  function automatic lcw_desc_t ctx_desc(lcw_desc_t [CTX_N-1:0] ctx, logic [CTX_W-1:0] tag);
    return (32'(tag) < CTX_N) ? ctx[tag] : '0;
  endfunction

  // LLRs of every RE of a job, 2 to 40
  localparam int unsigned LLR_CNT_W = $clog2(LLR_N + 1);
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LLR_CNT_W-1:0] job_llrs(lcw_desc_t desc);
    int unsigned llrs;
    llrs = 0;
    case (desc.mode)
      MODE_SU: begin
        for (int unsigned l = 0; l < LAYER_N; l++) begin
          if (l <= 32'(desc.rank_m1)) llrs += mod_bits(desc.mods[l]);
        end
      end
      MODE_MU: llrs = mod_bits(desc.mods[desc.wanted]);
      default: llrs = mod_bits(desc.mods[0]);
    endcase
    return LLR_CNT_W'(llrs);
  endfunction

  // LLR beats of every RE of a job, 1 to 3
  function automatic logic [1:0] job_beats(lcw_desc_t desc);
    job_beats = 2'((int'(job_llrs(desc)) + LLR_KEEP_W - 1) / LLR_KEEP_W);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [CSCALE_W-1:0] mod_scale(lcw_mod_e mod);
    case (mod)
      MOD_QPSK: mod_scale = CSCALE_QPSK;
      MOD_QAM16: mod_scale = CSCALE_QAM16;
      MOD_QAM64: mod_scale = CSCALE_QAM64;
      MOD_QAM256: mod_scale = CSCALE_QAM256;
      default: mod_scale = CSCALE_QAM1024;
    endcase
  endfunction

  // Default L vectors
  localparam lcw_lvec_t LVEC_DEFAULT = '{
      qam1024: '{
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd2,
          5'd2,
          5'd4,
          5'd4,
          5'd6,
          5'd6
      },
      qam256: '{
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd0,
          5'd1,
          5'd2,
          5'd3,
          5'd3,
          5'd4,
          5'd5,
          5'd6
      },
      qam64: '{5'd0, 5'd0, 5'd2, 5'd2, 5'd3, 5'd3, 5'd5, 5'd5},
      qam16: '{5'd4, 5'd4, 5'd4, 5'd4},
      qpsk: '{5'd2, 5'd2}
  };

  /* verilator lint_on UNUSEDPARAM */

endpackage
