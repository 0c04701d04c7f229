// Sorted QR unit against the reference model's cases
module tb_qr;
  import lcw_pkg::*;

  localparam int CLK_PERIOD = 10;
  localparam string CASE_FILE_DEFAULT = "dv/tests/cases/qr/qr.txt";
  localparam string CASE8_FILE_DEFAULT = "dv/tests/cases/qr/qr8.txt";
  localparam int CASE_MIN = 40;
  localparam int CASE8_MIN = 40;

  // Every group takes this long from its take to its record count, at every
  // antenna count
  localparam int QR_LATENCY = 106;
  localparam int TEST_EN_HOLD_MAX = 64;
  localparam int RELEASE_DELAY_MAX = 300;
  localparam int DEFICIENT_DIAG = 2;

  // The group shift leaves the scaled channel's parts below 2^13
  localparam int SCALED_MSB = 12;

  // Reconstruction bound, max |A - Q R| per part in half units of A. Q has 15
  // fraction bits and R one more than A, so q R carries 16.
  localparam int RECON_BOUND_HALVES = 5;
  localparam longint QR_ONE = 64'd65536;

  // Largest relative error of the prior weight Y 2^-u against 2^T / G
  localparam real WEIGHT_TOLERANCE = 1.0e-3;

  // Stimulus kinds that must be present
  localparam int KIND_ZERO = 0;
  localparam int KIND_SATURATED = 1;
  localparam int KIND_DEFICIENT = 2;
  localparam int KIND_QAM1024 = 3;
  localparam int KIND_SHIFT_PART = 4;
  localparam int KIND_SHIFT_MAX = 5;
  localparam int KIND_GAIN_ZERO = 6;
  localparam int KIND_WEIGHT_CAP = 7;
  localparam int KIND_WEIGHT = 8;
  localparam int KIND_PSHIFT_LOW = 9;
  localparam int KIND_PSHIFT_HIGH = 10;
  localparam int KIND_PSHIFT_MID = 11;
  localparam int KIND_WSH_MAX = 12;
  localparam int KIND_N = 13;

  // Case file layout of release 1.1: four antennas and no eight-antenna bits
  localparam int ANT4_N = 4;
  localparam int SLOT_W = $clog2(REC_N);

  typedef struct packed {
    lcw_mode_e mode;
    logic [1:0] rank_m1;
    logic ant2;
    logic [1:0] wanted;
    lcw_mod_e [LAYER_N-1:0] mods;
    logic [TAG_W-1:0] tag;
    logic [RE_W-1:0] re_count;
    logic [GS_W-1:0] group_size;
    logic [SCALE_W-1:0] llr_scale;
    logic [CLIP_W-1:0] llr_clip;
    lcw_lvec_t lvec;
  } desc4_t;

  typedef struct packed {
    lcw_h_t [LAYER_N-1:0][ANT4_N-1:0][DIM_N-1:0] h;
    logic [NVI_M_W-1:0] nvi_m;
    logic [NVI_E_W-1:0] nvi_e;
    logic [CTX_W-1:0] ctx;
    logic err;
  } grp4_t;

  typedef struct packed {
    lcw_q_t [POS_N-1:0][ANT4_N-1:0][DIM_N-1:0] q;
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
  } rec4_t;

  logic                         clk;
  logic                         rst_n;
  logic                         test_en;
  logic                         flush;
  lcw_desc_t [       CTX_N-1:0] ctx;
  logic                         grp_valid;
  logic                         grp_ready;
  lcw_grp_t                     grp;
  logic      [   REC_PTR_W-1:0] rec_wr;
  logic      [   REC_PTR_W-1:0] rec_rd;
  logic                         st_free;
  logic                         st_rd_en;
  logic      [STORE_ADDR_W-1:0] st_rd_addr;
  logic                         st_rd_valid;
  logic      [      WORD_W-1:0] st_rd_data;

  lcw_qr u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_en    (test_en),
      .i_flush      (flush),
      .i_ctx        (ctx),
      .i_grp_valid  (grp_valid),
      .o_grp_ready  (grp_ready),
      .i_grp        (grp),
      .o_rec_wr     (rec_wr),
      .i_rec_rd     (rec_rd),
      .o_st_free    (st_free),
      .i_st_rd_en   (st_rd_en),
      .i_st_rd_addr (st_rd_addr),
      .o_st_rd_valid(st_rd_valid),
      .o_st_rd_data (st_rd_data)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // Cases from the reference model
  lcw_desc_t                 case_desc             [     $];
  lcw_grp_t                  case_grp              [     $];
  lcw_rec_t                  case_rec              [     $];

  // Groups taken and not yet checked, oldest first
  int                        pending_case          [     $];
  longint                    pending_take          [     $];
  longint                    pending_done          [     $];
  logic      [   WORD_W-1:0] word_q                [     $];

  longint                    cycle;
  longint                    recon_max;
  int                        errors;
  int                        checked;
  int                        taken;
  int                        released;
  int                        latency_min;
  int                        latency_max;
  int                        spacing_min;
  int                        spacing_max_full_rate;
  longint                    last_take;
  bit                        full_rate;
  bit                        reader_on;
  bit                        reader_busy;
  int                        release_delay_max;
  int                        seen_mode_rank        [     3] [4];
  int                        seen_ant2             [     2];
  int                        seen_ant8             [     2];
  int                        antenna_changes;
  int                        last_antennas;
  int                        test_en_takes         [     2];
  int                        seen_kind             [KIND_N];
  int                        seen_ctx              [ CTX_N];
  logic      [REC_PTR_W-1:0] rec_wr_last;

  always @(posedge clk) cycle <= cycle + 1;

  // Reads put off because the store is written in the next cycle, cycles with
  // every record in use
  int read_deferred;
  int store_full;
  bit read_wanted;

  always @(posedge clk) begin
    if (rst_n && read_wanted && !st_free) read_deferred <= read_deferred + 1;
    if (rst_n && taken - released == REC_N) store_full <= store_full + 1;
  end

  // Store read data
  always @(posedge clk) begin
    if (rst_n && st_rd_valid) begin
      word_q.push_back(st_rd_data);
    end
  end

  // Record completion times
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      rec_wr_last <= '0;
    end else if (rec_wr != rec_wr_last) begin
      pending_done.push_back(cycle);
      rec_wr_last <= rec_wr;
    end
  end

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endtask

  task automatic load_file(input string path, input bit four_antennas, input int minimum);
    string     line;
    int        file;
    int        fields;
    int        count;
    desc4_t    desc4;
    grp4_t     group4;
    rec4_t     rec4;
    lcw_desc_t desc;
    lcw_grp_t  group;
    lcw_rec_t  rec;

    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    count = 0;
    while ($fgets(
        line, file
    ) > 0) begin
      if (line.len() <= 1 || line.getc(0) == "#") begin
        continue;
      end
      if (four_antennas) begin
        fields = $sscanf(line, "%h %h %h", desc4, group4, rec4);
        desc = widen_desc(desc4);
        group = widen_group(group4);
        rec = widen_record(rec4, desc4.ant2);
      end else begin
        fields = $sscanf(line, "%h %h %h", desc, group, rec);
      end
      if (fields != 3) begin
        fail($sformatf("unparsed line %0d of %s", count + 1, path));
        continue;
      end
      if (!four_antennas && !desc.ant8) begin
        fail($sformatf("line %0d of %s is not an eight-antenna group", count + 1, path));
      end
      case_desc.push_back(desc);
      case_grp.push_back(group);
      case_rec.push_back(rec);
      count++;
    end
    $fclose(file);
    $display("%0d cases from %s", count, path);
    if (count < minimum) begin
      fail($sformatf("%0d cases in %s, at least %0d needed", count, path, minimum));
    end
  endtask

  // The two files are mixed in a seeded order, so the antenna count changes
  // from group to group in both directions
  task automatic load_cases();
    string     path;
    lcw_desc_t desc;
    lcw_grp_t  group;
    lcw_rec_t  rec;
    int        other;

    if (!$value$plusargs("CASES=%s", path)) begin
      path = CASE_FILE_DEFAULT;
    end
    load_file(path, 1'b1, CASE_MIN);
    if (!$value$plusargs("CASES8=%s", path)) begin
      path = CASE8_FILE_DEFAULT;
    end
    load_file(path, 1'b0, CASE8_MIN);
    for (int i = case_desc.size() - 1; i > 0; i--) begin
      other = $urandom_range(i, 0);
      desc = case_desc[i];
      group = case_grp[i];
      rec = case_rec[i];
      case_desc[i] = case_desc[other];
      case_grp[i] = case_grp[other];
      case_rec[i] = case_rec[other];
      case_desc[other] = desc;
      case_grp[other] = group;
      case_rec[other] = rec;
    end
    for (int i = 0; i < case_desc.size(); i++) begin
      // Contexts round robin over all twelve, in place of the file's
      case_grp[i].ctx = CTX_W'(i % CTX_N);
      case_rec[i].ctx = CTX_W'(i % CTX_N);
    end
  endtask

  function automatic lcw_desc_t widen_desc(input desc4_t desc4);
    lcw_desc_t desc;
    desc            = '0;
    desc.mode       = desc4.mode;
    desc.rank_m1    = desc4.rank_m1;
    desc.ant2       = desc4.ant2;
    desc.wanted     = desc4.wanted;
    desc.mods       = desc4.mods;
    desc.tag        = desc4.tag;
    desc.re_count   = desc4.re_count;
    desc.group_size = desc4.group_size;
    desc.llr_scale  = desc4.llr_scale;
    desc.llr_clip   = desc4.llr_clip;
    desc.lvec       = desc4.lvec;
    return desc;
  endfunction

  function automatic lcw_grp_t widen_group(input grp4_t group4);
    lcw_grp_t group;
    group = '0;
    for (int l = 0; l < LAYER_N; l++) begin
      for (int a = 0; a < ANT4_N; a++) begin
        group.h[l][a] = group4.h[l][a];
      end
    end
    group.nvi_m = group4.nvi_m;
    group.nvi_e = group4.nvi_e;
    group.ctx   = CTX_W'(group4.ctx);
    group.err   = group4.err;
    return group;
  endfunction

  function automatic lcw_rec_t widen_record(input rec4_t rec4, input logic ant2);
    lcw_rec_t rec;
    rec = '0;
    rec.ant2 = ant2;
    for (int p = 0; p < POS_N; p++) begin
      for (int a = 0; a < ANT4_N; a++) begin
        rec.q[p][a] = rec4.q[p][a];
      end
    end
    rec.r_diag = rec4.r_diag;
    rec.r_off  = rec4.r_off;
    rec.layer  = rec4.layer;
    rec.mods   = rec4.mods;
    rec.gsh    = rec4.gsh;
    rec.pshift = rec4.pshift;
    rec.wy     = rec4.wy;
    rec.wsh    = rec4.wsh;
    rec.nvi_m  = rec4.nvi_m;
    rec.nvi_e  = rec4.nvi_e;
    rec.ctx    = CTX_W'(rec4.ctx);
    rec.err    = rec4.err;
    return rec;
  endfunction


  // min(20, max(1, msb(m) - 12)), and 1 for m = 0
  function automatic int shift_of(input longint largest);
    int top_bit;
    top_bit = -1;
    for (int b = 0; b < 40; b++) begin
      if (largest[b]) top_bit = b;
    end
    shift_of = top_bit - SCALED_MSB;
    if (shift_of < 1) shift_of = 1;
    if (shift_of > 20) shift_of = 20;
  endfunction

  // Scaled channel in the common scale, rnd(A', g), with the group shift g
  // and each column's shift d = min(7, g - g_l), 0 on inactive columns
  task automatic scaled_channel(input lcw_desc_t desc, input lcw_grp_t group,
                                output longint channel[LAYER_N][ANT_N][DIM_N], output int shift,
                                output int col_shift[LAYER_N]);
    longint   scaled     [LAYER_N] [ANT_N][DIM_N];
    longint   largest;
    longint   col_largest[LAYER_N];
    int       layers;
    lcw_mod_e mod;

    layers  = (desc.mode == MODE_SFBC) ? 2 : int'(desc.rank_m1) + 1;
    largest = 0;
    for (int l = 0; l < LAYER_N; l++) begin
      mod = (desc.mode == MODE_SFBC) ? desc.mods[0] : desc.mods[l];
      col_largest[l] = 0;
      for (int a = 0; a < ANT_N; a++) begin
        for (int d = 0; d < DIM_N; d++) begin
          scaled[l][a][d] = 0;
          if (l < layers && !(desc.ant2 && a >= 2) && !(!desc.ant8 && a >= 4)) begin
            scaled[l][a][d] = longint'(group.h[l][a][d]) * longint'(mod_scale(mod));
          end
          if (scaled[l][a][d] > col_largest[l]) col_largest[l] = scaled[l][a][d];
          if (-scaled[l][a][d] > col_largest[l]) col_largest[l] = -scaled[l][a][d];
        end
      end
      if (col_largest[l] > largest) largest = col_largest[l];
    end
    shift = shift_of(largest);
    for (int l = 0; l < LAYER_N; l++) begin
      col_shift[l] = 0;
      if (l < layers && col_largest[l] != 0) begin
        col_shift[l] = shift - shift_of(col_largest[l]);
        if (col_shift[l] > COL_SHIFT_MAX) col_shift[l] = COL_SHIFT_MAX;
      end
      for (int a = 0; a < ANT_N; a++) begin
        for (int d = 0; d < DIM_N; d++) begin
          channel[l][a][d] = (scaled[l][a][d] + (64'sd1 <<< (shift - 1))) >>> shift;
        end
      end
    end
  endtask

  function automatic int top_bit(input longint value);
    top_bit = 0;
    for (int b = 0; b < 63; b++) begin
      if (value[b]) top_bit = b;
    end
  endfunction

  // PED shift and prior weight against the LLR factor G and the LLR shift T
  // of the group. The weight Y 2^-u must be within WEIGHT_TOLERANCE of 2^T / G
  // unless it is capped.
  task automatic check_weight(input int index, input lcw_rec_t rec, input int shift);
    longint gain;
    int     top;
    int     pshift;
    int     llr_shift;
    int     exponent;
    int     wsh;
    real    exact;
    real    error;

    gain = (longint'(case_grp[index].nvi_m) * longint'(case_desc[index].llr_scale) + 64'd32768) >>>
        16;
    if (gain > 65535) gain = 65535;
    top = top_bit(gain);
    if (gain == 0) begin
      pshift = PSH_MAX;
    end else begin
      pshift = int'(case_grp[index].nvi_e) + LLR_T_BASE - 2 * shift - top - 1 - PSH_K;
      if (pshift < 0) pshift = 0;
      if (pshift > PSH_MAX) pshift = PSH_MAX;
    end
    llr_shift = int'(case_grp[index].nvi_e) + LLR_T_BASE - pshift - 2 * shift;
    exponent  = llr_shift - top - 1;
    if (int'(rec.pshift) != pshift) begin
      fail($sformatf("case %0d: PED shift %0d, %0d expected", index, rec.pshift, pshift));
    end

    if (gain == 0) seen_kind[KIND_GAIN_ZERO]++;
    else if (pshift == 0) seen_kind[KIND_PSHIFT_LOW]++;
    else if (pshift == PSH_MAX) seen_kind[KIND_PSHIFT_HIGH]++;
    else seen_kind[KIND_PSHIFT_MID]++;

    if (gain == 0 || exponent >= int'(WEIGHT_CAP_E)) begin
      if (gain != 0) seen_kind[KIND_WEIGHT_CAP]++;
      if (rec.wy != WY_W'(1 << RECIP_FRAC) || rec.wsh != WSH_W'(WEIGHT_CAP_E)) begin
        fail($sformatf("case %0d: weight %0d >> %0d, the cap expected", index, rec.wy, rec.wsh));
      end
      return;
    end

    seen_kind[KIND_WEIGHT]++;
    wsh = int'(RECIP_FRAC) - exponent;
    if (wsh > 2 ** WSH_W - 1) begin
      wsh = 2 ** WSH_W - 1;
      seen_kind[KIND_WSH_MAX]++;
    end
    if (int'(rec.wsh) != wsh) begin
      fail($sformatf("case %0d: weight shift %0d, %0d expected", index, rec.wsh, wsh));
    end

    // Y approximates 2^(14 - E + T) / G = 2^(15 + msb(G)) / G, in [2^14, 2^15]
    exact = real'(64'd1 << (int'(RECIP_FRAC) - exponent + llr_shift)) / real'(gain);
    error = (real'(rec.wy) - exact) / exact;
    if (error < 0.0) error = -error;
    if (error > WEIGHT_TOLERANCE) begin
      fail($sformatf("case %0d: weight %0d, %0.1f expected", index, rec.wy, exact));
    end
  endtask

  // R entry (row, col) as a complex pair
  function automatic void r_entry(input lcw_rec_t rec, input int row, input int col,
                                  output longint re, output longint im);
    if (row == col) begin
      re = longint'(rec.r_diag[row]);
      im = 0;
    end else begin
      re = longint'(rec.r_off[off_index(row, col)][0]);
      im = longint'(rec.r_off[off_index(row, col)][1]);
    end
  endfunction

  // Invariants on the record read back: diagonal, shift, reconstruction
  task automatic check_invariants(input int index, input lcw_rec_t rec);
    longint    channel  [LAYER_N] [ANT_N][DIM_N];
    int        shift;
    int        first;
    int        last;
    int        halves;
    longint    r_re;
    longint    r_im;
    longint    acc_re;
    longint    acc_im;
    longint    diff_re;
    longint    diff_im;
    int        col_shift[LAYER_N];
    lcw_desc_t desc;

    desc = case_desc[index];
    scaled_channel(desc, case_grp[index], channel, shift, col_shift);
    if (int'(rec.gsh) != shift) begin
      fail($sformatf("case %0d: group shift %0d, channel gives %0d", index, rec.gsh, shift));
    end
    check_weight(index, rec, shift);
    for (int p = 0; p < POS_N; p++) begin
      if (rec.r_diag[p] < 0) begin
        fail($sformatf("case %0d: negative R(%0d,%0d)", index, p, p));
      end
    end

    halves = (desc.mode == MODE_SFBC) ? 2 : 1;
    for (int half = 0; half < halves; half++) begin
      first = 2 * half;
      last  = (desc.mode == MODE_SFBC) ? first + 1 : int'(desc.rank_m1);
      for (int p = first; p <= last; p++) begin
        for (int a = 0; a < ANT_N; a++) begin
          acc_re = 0;
          acc_im = 0;
          for (int k = first; k <= p; k++) begin
            r_entry(rec, k, p, r_re, r_im);
            acc_re += longint'(rec.q[k][a][0]) * r_re - longint'(rec.q[k][a][1]) * r_im;
            acc_im += longint'(rec.q[k][a][0]) * r_im + longint'(rec.q[k][a][1]) * r_re;
          end
          diff_re = channel[rec.layer[p]][a][0] * QR_ONE - acc_re;
          diff_im = channel[rec.layer[p]][a][1] * QR_ONE - acc_im;
          if (diff_re < 0) diff_re = -diff_re;
          if (diff_im < 0) diff_im = -diff_im;
          if (diff_re > recon_max) recon_max = diff_re;
          if (diff_im > recon_max) recon_max = diff_im;
          if (2 * diff_re > RECON_BOUND_HALVES * QR_ONE ||
              2 * diff_im > RECON_BOUND_HALVES * QR_ONE)
          begin
            fail($sformatf(
                 "case %0d: |A - QR| above %0.1f at position %0d antenna %0d",
                 index,
                 real'(RECON_BOUND_HALVES) / 2.0,
                 p,
                 a
                 ));
          end
        end
        if (p > first && int'(rec.r_diag[p]) <= DEFICIENT_DIAG &&
            int'(rec.r_diag[first]) > DEFICIENT_DIAG) begin
          seen_kind[KIND_DEFICIENT]++;
        end
      end
    end
  endtask

  // Stimulus classes seen, so that a thin case file fails
  task automatic note_case(input int index);
    lcw_desc_t desc;
    bit        all_zero;
    bit        saturated;
    lcw_h_t    part;
    lcw_mod_e  layer_mod;
    longint    channel    [LAYER_N] [ANT_N][DIM_N];
    int        shift;
    int        col_shift  [LAYER_N];
    int        shift_most;

    desc = case_desc[index];
    seen_ctx[case_grp[index].ctx]++;
    seen_mode_rank[desc.mode][desc.rank_m1]++;
    seen_ant2[desc.ant2]++;
    seen_ant8[desc.ant8]++;
    test_en_takes[test_en]++;
    if (last_antennas != 0 && last_antennas != antennas(desc)) antenna_changes++;
    last_antennas = antennas(desc);
    all_zero = 1'b1;
    saturated = 1'b0;
    for (int l = 0; l < LAYER_N; l++) begin
      for (int a = 0; a < ANT_N; a++) begin
        for (int d = 0; d < DIM_N; d++) begin
          part = case_grp[index].h[l][a][d];
          if (part != '0) all_zero = 1'b0;
          if (part == 16'sh7fff || part == 16'sh8000) saturated = 1'b1;
        end
      end
    end
    if (all_zero) seen_kind[KIND_ZERO]++;
    if (saturated) seen_kind[KIND_SATURATED]++;
    for (int l = 0; l <= int'(desc.rank_m1); l++) begin
      layer_mod = (desc.mode == MODE_SFBC) ? desc.mods[0] : desc.mods[l];
      if (layer_mod == MOD_QAM1024) begin
        seen_kind[KIND_QAM1024]++;
        break;
      end
    end
    scaled_channel(desc, case_grp[index], channel, shift, col_shift);
    shift_most = 0;
    foreach (col_shift[l]) begin
      if (col_shift[l] > shift_most) shift_most = col_shift[l];
    end
    if (shift_most == COL_SHIFT_MAX) seen_kind[KIND_SHIFT_MAX]++;
    else if (shift_most > 0) seen_kind[KIND_SHIFT_PART]++;
  endtask

  function automatic int antennas(input lcw_desc_t desc);
    return desc.ant8 ? 8 : desc.ant2 ? 2 : 4;
  endfunction

  task automatic compare_record(input int index, input lcw_rec_t rec);
    if (rec !== case_rec[index]) begin
      fail($sformatf("case %0d: record differs from the model", index));
      for (int p = 0; p < POS_N; p++) begin
        $display("  position %0d: layer %0d/%0d mod %0d/%0d diag %0d/%0d", p, rec.layer[p],
                 case_rec[index].layer[p], rec.mods[p], case_rec[index].mods[p], rec.r_diag[p],
                 case_rec[index].r_diag[p]);
        if (rec.q[p] != case_rec[index].q[p]) begin
          $display("  position %0d: Q column differs", p);
        end
      end
      for (int i = 0; i < OFF_N; i++) begin
        if (rec.r_off[i] != case_rec[index].r_off[i]) begin
          $display("  off-diagonal %0d: (%0d, %0d), model (%0d, %0d)", i, rec.r_off[i][0],
                   rec.r_off[i][1], case_rec[index].r_off[i][0], case_rec[index].r_off[i][1]);
        end
      end
      $display("  shift %0d/%0d nvi %0h/%0h ctx %0d/%0d err %0d/%0d", rec.gsh, case_rec[index].gsh,
               rec.nvi_m, case_rec[index].nvi_m, rec.ctx, case_rec[index].ctx, rec.err,
               case_rec[index].err);
      $display("  PED shift %0d/%0d weight %0d/%0d >> %0d/%0d", rec.pshift, case_rec[index].pshift,
               rec.wy, case_rec[index].wy, rec.wsh, case_rec[index].wsh);
    end
  endtask

  // Rotation-side reader: loads each record in order, checks it, releases it
  // Store words of the oldest unreleased record. A word is read only in a
  // cycle that the unit announced free in the cycle before.
  task automatic fetch_record(output logic [REC_WORDS*WORD_W-1:0] words);
    read_wanted = 1'b1;
    for (int w = 0; w < REC_WORDS; w++) begin
      while (!st_free) begin
        st_rd_en <= 1'b0;
        @(posedge clk);
      end
      st_rd_en   <= 1'b1;
      st_rd_addr <= {SLOT_W'(released % REC_N), REC_WORD_W'(w)};
      @(posedge clk);
    end
    st_rd_en <= 1'b0;
    read_wanted = 1'b0;
    while (word_q.size() < REC_WORDS) @(posedge clk);
    for (int w = 0; w < REC_WORDS; w++) begin
      words[w*WORD_W+:WORD_W] = word_q.pop_front();
    end
  endtask

  task automatic read_record();
    logic     [REC_WORDS*WORD_W-1:0] words;
    logic     [REC_WORDS*WORD_W-1:0] again;
    lcw_rec_t                        rec;
    int                              index;
    int                              latency;
    int                              delay;

    reader_busy = 1'b1;
    fetch_record(words);
    rec = lcw_rec_t'(words[REC_W-1:0]);
    if (words[REC_WORDS*WORD_W-1:REC_W] != '0) begin
      fail("record padding not zero");
    end

    index   = pending_case.pop_front();
    latency = int'(pending_done.pop_front() - pending_take.pop_front());
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
    if (latency > QR_LAT_LIMIT) begin
      fail($sformatf("case %0d: channel-group latency %0d above %0d", index, latency, QR_LAT_LIMIT
           ));
    end
    if (latency != QR_LATENCY) begin
      fail($sformatf("case %0d: channel-group latency %0d, %0d expected", index, latency, QR_LATENCY
           ));
    end
    compare_record(index, rec);
    check_invariants(index, rec);
    checked++;

    // while held, the record reads back unchanged as later records are written
    delay = (release_delay_max > 0) ? $urandom_range(release_delay_max, 0) : 0;
    while (delay > 0) begin
      repeat ($urandom_range(
          delay, 1
      )) begin
        @(posedge clk);
        delay--;
      end
      fetch_record(again);
      if (again !== words) begin
        fail($sformatf("case %0d: record changed while held", index));
      end
    end
    rec_rd <= rec_rd + 1'b1;
    released++;
    reader_busy = 1'b0;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (reader_on && rst_n && !flush && pending_done.size() > 0 && pending_case.size() > 0) begin
        read_record();
      end
    end
  end

  // The test enable opens every gate and must not change a record
  initial begin
    test_en = 1'b0;
    forever begin
      repeat ($urandom_range(TEST_EN_HOLD_MAX, 1)) @(posedge clk);
      test_en <= 1'($urandom_range(1, 0));
    end
  end

  // Channel groups from the aligner side
  task automatic send_group(input int index);
    int spacing;

    ctx[case_grp[index].ctx] <= case_desc[index];
    grp                      <= case_grp[index];
    grp_valid                <= 1'b1;
    @(posedge clk);
    while (!grp_ready) @(posedge clk);
    spacing = int'(cycle - last_take);
    if (taken > 0 && spacing < spacing_min) spacing_min = spacing;
    if (full_rate && taken > 0 && spacing > spacing_max_full_rate) spacing_max_full_rate = spacing;
    if (taken - released > REC_N) begin
      fail($sformatf("%0d groups held against %0d records", taken - released, REC_N));
    end
    last_take = cycle;
    pending_case.push_back(index);
    pending_take.push_back(cycle);
    note_case(index);
    taken++;
  endtask

  task automatic wait_drained();
    grp_valid <= 1'b0;
    while (pending_case.size() > 0) @(posedge clk);
    while (reader_busy) @(posedge clk);
  endtask

  // Everything in flight and in the store is dropped
  task automatic restart_pointers();
    pending_case.delete();
    pending_take.delete();
    pending_done.delete();
    word_q.delete();
    taken    = 0;
    released = 0;
  endtask

  task automatic interrupt(input bit by_reset, inout int next);
    reader_on = 1'b0;
    wait_reader_idle();
    for (int i = 0; i < 6 && next < case_desc.size(); i++) begin
      send_group(next);
      next++;
    end
    grp_valid <= 1'b0;
    repeat (40) @(posedge clk);
    if (by_reset) begin
      rst_n <= 1'b0;
    end else begin
      flush <= 1'b1;
    end
    grp_valid <= 1'b1;
    grp       <= case_grp[next];
    @(posedge clk);
    rec_rd <= '0;
    repeat (FLUSH_CYCLES - 1) @(posedge clk);
    restart_pointers();
    rst_n <= 1'b1;
    flush <= 1'b0;

    // a group offered in the first cycle after the reset or flush is not taken then
    @(posedge clk);
    if (grp_ready) begin
      fail("group taken in the first cycle after a reset or flush");
    end
    if (rec_wr != '0) begin
      fail("record count not restarted");
    end
    grp_valid <= 1'b0;
    reader_on = 1'b1;
  endtask

  task automatic wait_reader_idle();
    while (reader_busy) @(posedge clk);
  endtask

  initial begin
    int next;
    int stop;
    bit coverage_ok;

    rst_n                 = 1'b0;
    flush                 = 1'b0;
    grp_valid             = 1'b0;
    grp                   = '0;
    ctx                   = '0;
    rec_rd                = '0;
    st_rd_en              = 1'b0;
    st_rd_addr            = '0;
    cycle                 = 0;
    recon_max             = 0;
    errors                = 0;
    checked               = 0;
    taken                 = 0;
    released              = 0;
    latency_min           = 1 << 30;
    latency_max           = 0;
    spacing_min           = 1 << 30;
    spacing_max_full_rate = 0;
    last_take             = 0;
    full_rate             = 1'b0;
    reader_on             = 1'b1;
    reader_busy           = 1'b0;
    release_delay_max     = 0;
    foreach (seen_mode_rank[m, r]) seen_mode_rank[m][r] = 0;
    foreach (seen_ant2[i]) seen_ant2[i] = 0;
    foreach (seen_ant8[i]) seen_ant8[i] = 0;
    foreach (test_en_takes[i]) test_en_takes[i] = 0;
    antenna_changes = 0;
    last_antennas   = 0;
    foreach (seen_kind[i]) seen_kind[i] = 0;
    foreach (seen_ctx[i]) seen_ctx[i] = 0;

    load_cases();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    next = 0;
    if (case_desc.size() >= CASE_MIN) begin
      // Full rate: records released at once, a group every QR_II cycles
      full_rate = 1'b1;
      stop = case_desc.size() * 2 / 5;
      while (next < stop) begin
        send_group(next);
        next++;
      end
      full_rate = 1'b0;
      wait_drained();

      // Slow release, so the store fills and admission waits for free records
      release_delay_max = RELEASE_DELAY_MAX;
      stop = case_desc.size() * 3 / 5;
      while (next < stop) begin
        send_group(next);
        next++;
      end
      wait_drained();
      release_delay_max = 0;

      // Flush and reset in mid traffic
      interrupt(1'b0, next);
      stop = next + (case_desc.size() - next) / 2;
      while (next < stop) begin
        send_group(next);
        next++;
      end
      wait_drained();
      interrupt(1'b1, next);
      while (next < case_desc.size()) begin
        send_group(next);
        next++;
      end
      wait_drained();
    end

    // Stimulus classes
    coverage_ok = 1'b1;
    for (int r = 0; r < 4; r++) begin
      if (seen_mode_rank[MODE_SU][r] == 0) coverage_ok = 1'b0;
      if (r > 0 && seen_mode_rank[MODE_MU][r] == 0) coverage_ok = 1'b0;
    end
    if (seen_mode_rank[MODE_SFBC][1] == 0 || seen_ant2[0] == 0 || seen_ant2[1] == 0) begin
      coverage_ok = 1'b0;
    end
    if (seen_ant8[1] == 0 || antenna_changes == 0 || test_en_takes[0] == 0 ||
        test_en_takes[1] == 0) begin
      coverage_ok = 1'b0;
    end
    for (int k = 0; k < KIND_N; k++) begin
      if (seen_kind[k] == 0) coverage_ok = 1'b0;
    end
    if (!coverage_ok) begin
      fail($sformatf(
           {
             "cases miss a class: zero %0d saturated %0d deficient %0d 1024-QAM %0d, ",
             "column shift 1 to 6 %0d, 7 %0d, ",
             "G zero %0d, weight capped %0d, uncapped %0d, weight shift held at 31 %0d, ",
             "PED shift 0 %0d, 31 %0d, between %0d, ",
             "two antennas %0d, eight %0d, antenna changes %0d, test enable low %0d high %0d"
           },
           seen_kind[KIND_ZERO],
           seen_kind[KIND_SATURATED],
           seen_kind[KIND_DEFICIENT],
           seen_kind[KIND_QAM1024],
           seen_kind[KIND_SHIFT_PART],
           seen_kind[KIND_SHIFT_MAX],
           seen_kind[KIND_GAIN_ZERO],
           seen_kind[KIND_WEIGHT_CAP],
           seen_kind[KIND_WEIGHT],
           seen_kind[KIND_WSH_MAX],
           seen_kind[KIND_PSHIFT_LOW],
           seen_kind[KIND_PSHIFT_HIGH],
           seen_kind[KIND_PSHIFT_MID],
           seen_ant2[1],
           seen_ant8[1],
           antenna_changes,
           test_en_takes[0],
           test_en_takes[1]
           ));
    end

    foreach (seen_ctx[c]) begin
      if (seen_ctx[c] == 0) fail($sformatf("no group taken with context %0d", c));
    end

    if (read_deferred == 0 || store_full == 0) begin
      fail($sformatf(
           "store reads deferred in %0d cycles, store full in %0d", read_deferred, store_full));
    end
    if (spacing_min < QR_II) begin
      fail($sformatf("groups taken %0d cycles apart", spacing_min));
    end
    if (spacing_max_full_rate != QR_II) begin
      fail($sformatf(
           "full-rate spacing up to %0d cycles, %0d expected", spacing_max_full_rate, QR_II));
    end
    if (checked == 0) begin
      fail("no record checked");
    end

    $display("records checked %0d, latency %0d to %0d cycles (limit %0d), spacing %0d at full rate",
             checked, latency_min, latency_max, QR_LAT_LIMIT, spacing_max_full_rate);
    $display("largest |A - QR| %0.3f of a unit of A, bound %0.1f",
             real'(recon_max) / real'(QR_ONE), real'(RECON_BOUND_HALVES) / 2.0);
    $display("store reads deferred in %0d cycles, store full in %0d cycles", read_deferred,
             store_full);
    $display("classes: zero %0d saturated %0d deficient %0d 1024-QAM %0d, two antennas %0d",
             seen_kind[KIND_ZERO], seen_kind[KIND_SATURATED], seen_kind[KIND_DEFICIENT],
             seen_kind[KIND_QAM1024], seen_ant2[1]);
    $display("column shift of 1 to 6 at most %0d, of 7 %0d", seen_kind[KIND_SHIFT_PART],
             seen_kind[KIND_SHIFT_MAX]);
    $display("G zero %0d, weight capped %0d, uncapped %0d, of them with the shift held at 31 %0d",
             seen_kind[KIND_GAIN_ZERO], seen_kind[KIND_WEIGHT_CAP], seen_kind[KIND_WEIGHT],
             seen_kind[KIND_WSH_MAX]);
    $display("PED shift 0 %0d, 31 %0d, between %0d", seen_kind[KIND_PSHIFT_LOW],
             seen_kind[KIND_PSHIFT_HIGH], seen_kind[KIND_PSHIFT_MID]);
    $display("eight antennas %0d, antenna count changes %0d, taken with test enable high %0d",
             seen_ant8[1], antenna_changes, test_en_takes[1]);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(CLK_PERIOD * 64'd5_000_000);
    $display("TEST FAILED: time-out");
    $fatal(1);
  end

`ifndef SYNTHESIS
  rank1_taken :
  cover property (@(posedge clk) rst_n && grp_valid && grp_ready && ctx[grp.ctx].rank_m1 == 2'd0);
  rank2_taken :
  cover property (@(posedge clk) rst_n && grp_valid && grp_ready && ctx[grp.ctx].rank_m1 == 2'd1);
  rank3_taken :
  cover property (@(posedge clk) rst_n && grp_valid && grp_ready && ctx[grp.ctx].rank_m1 == 2'd2);
  rank4_taken :
  cover property (@(posedge clk) rst_n && grp_valid && grp_ready && ctx[grp.ctx].rank_m1 == 2'd3);
  two_antennas_taken :
  cover property (@(posedge clk) rst_n && grp_valid && grp_ready && ctx[grp.ctx].ant2);
  eight_antennas_taken :
  cover property (@(posedge clk) rst_n && grp_valid && grp_ready && ctx[grp.ctx].ant8);
  group_waits :
  cover property (@(posedge clk) rst_n && grp_valid && !grp_ready);
  all_records_in_use :
  cover property (@(posedge clk) rst_n && taken - released == REC_N);
  store_read_deferred :
  cover property (@(posedge clk) rst_n && read_wanted && !st_free);
  flush_in_flight :
  cover property (@(posedge clk) rst_n && flush && taken != released);
`endif

endmodule
