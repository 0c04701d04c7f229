// Register and job unit
// The AXI4-Lite slave holds the shadow descriptor, checks it at commit and hands it to the
// controller, and keeps status, interrupts and errors. Each request channel has one register,
// and a request is taken only when its response has room, so every request takes effect exactly
// one cycle after its last handshake (the later of AW and W for a write) and requests act in the
// order of their handshakes. Three-entry response queues keep one read and one write per cycle.
module lcw_regs
  import lcw_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // AXI4-Lite
    input  logic                          i_awvalid,
    output logic                          o_awready,
    input  logic      [  AXIL_ADDR_W-1:0] i_awaddr,
    input  logic                          i_wvalid,
    output logic                          o_wready,
    input  logic      [  AXIL_DATA_W-1:0] i_wdata,
    input  logic      [AXIL_DATA_W/8-1:0] i_wstrb,
    output logic                          o_bvalid,
    input  logic                          i_bready,
    output logic      [              1:0] o_bresp,
    input  logic                          i_arvalid,
    output logic                          o_arready,
    input  logic      [  AXIL_ADDR_W-1:0] i_araddr,
    output logic                          o_rvalid,
    input  logic                          i_rready,
    output logic      [  AXIL_DATA_W-1:0] o_rdata,
    output logic      [              1:0] o_rresp,
    // Descriptor handoff
    output logic                          o_desc_valid,
    output lcw_desc_t                     o_desc,
    input  logic                          i_desc_ready,
    // Flush
    output logic                          o_flush,
    // Events and status from the pipeline
    input  logic                          i_job_done,
    input  logic      [        TAG_W-1:0] i_job_done_tag,
    input  logic      [        ERR_N-1:0] i_err_set,
    input  logic      [        TAG_W-1:0] i_err_tag,
    input  logic      [    CTX_CNT_W-1:0] i_ctx_used,
    input  logic                          i_busy,
    output logic                          o_irq
);

  localparam int unsigned STRB_W = AXIL_DATA_W / 8;
  localparam int unsigned RESP_W = 2;
  localparam int unsigned RDATA_W = AXIL_DATA_W + RESP_W;
  localparam int unsigned RESP_DEPTH = 3;
  localparam int unsigned RESP_COUNT_W = $clog2(RESP_DEPTH + 1);
  localparam int unsigned MODE_W = 2;
  localparam int unsigned RANK_W = 2;
  localparam int unsigned MODS_W = 2 * LAYER_N;
  localparam int unsigned MODX_LSB = 24;
  localparam int unsigned APR_BIT = 28;
  localparam int unsigned DONE_COUNT_W = 16;
  localparam int unsigned FLUSH_W = $clog2(FLUSH_CYCLES + 1);

  // L registers: QPSK, 16-QAM, two for 64-QAM, four for 256-QAM, then eight for 1024-QAM in a
  // block of their own
  localparam int unsigned LREG_N = 16;
  localparam int unsigned LREG_W = $clog2(LREG_N);
  localparam int unsigned LREG_ENTRY_N = 4;
  localparam int unsigned LSUM_W = 7;
  localparam int unsigned LREG_QPSK = 0;
  localparam int unsigned LREG_QAM16 = 1;
  localparam int unsigned LREG_QAM64 = 2;
  localparam int unsigned LREG_QAM256 = 4;
  localparam int unsigned LREG_QAM1024 = 8;
  localparam int unsigned LREG_QAM1024_N = LREG_N - LREG_QAM1024;

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_VERSION,
    SEL_CTRL,
    SEL_STATUS,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_ERR_STATUS,
    SEL_ERR_JOB,
    SEL_DONE_JOB,
    SEL_DESC_CFG,
    SEL_DESC_SIZE,
    SEL_DESC_LLR,
    SEL_DESC_L,
    SEL_COMMIT
  } sel_e;

  // Address decode
  localparam int unsigned WORD_ADDR_W = AXIL_ADDR_W - 2;
  localparam logic [WORD_ADDR_W-1:0] WORD_ID = REG_ID[AXIL_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_VERSION = REG_VERSION[AXIL_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_CTRL = REG_CTRL[AXIL_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_STATUS = REG_STATUS[AXIL_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_IRQ_STATUS = REG_IRQ_STATUS[AXIL_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_IRQ_ENABLE = REG_IRQ_ENABLE[AXIL_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_ERR_STATUS = REG_ERR_STATUS[AXIL_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_ERR_JOB = REG_ERR_JOB[AXIL_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_DONE_JOB = REG_DONE_JOB[AXIL_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_DESC_CFG = REG_DESC_CFG[AXIL_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_DESC_SIZE = REG_DESC_SIZE[AXIL_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_DESC_LLR = REG_DESC_LLR[AXIL_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_DESC_L_QPSK = REG_DESC_L_QPSK[AXIL_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_COMMIT = REG_COMMIT[AXIL_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_DESC_L_QAM1024 = REG_DESC_L_QAM1024[AXIL_ADDR_W-1:2];
  localparam logic [WORD_ADDR_W-1:0] WORD_DESC_L_QAM1024_N = WORD_ADDR_W'(LREG_QAM1024_N);

  // Bits [1:0] pick a byte, which WSTRB already does for AXI4-Lite.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WORD_ADDR_W-1:0] word_of(logic [AXIL_ADDR_W-1:0] addr);
    word_of = addr[AXIL_ADDR_W-1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic sel_e decode(logic [WORD_ADDR_W-1:0] word);
    case (word)
      WORD_ID: decode = SEL_ID;
      WORD_VERSION: decode = SEL_VERSION;
      WORD_CTRL: decode = SEL_CTRL;
      WORD_STATUS: decode = SEL_STATUS;
      WORD_IRQ_STATUS: decode = SEL_IRQ_STATUS;
      WORD_IRQ_ENABLE: decode = SEL_IRQ_ENABLE;
      WORD_ERR_STATUS: decode = SEL_ERR_STATUS;
      WORD_ERR_JOB: decode = SEL_ERR_JOB;
      WORD_DONE_JOB: decode = SEL_DONE_JOB;
      WORD_DESC_CFG: decode = SEL_DESC_CFG;
      WORD_DESC_SIZE: decode = SEL_DESC_SIZE;
      WORD_DESC_LLR: decode = SEL_DESC_LLR;
      WORD_COMMIT: decode = SEL_COMMIT;
      default: begin
        if (word >= WORD_DESC_L_QPSK && word < WORD_COMMIT) begin
          decode = SEL_DESC_L;
        end else if (word >= WORD_DESC_L_QAM1024 &&
                     word < WORD_DESC_L_QAM1024 + WORD_DESC_L_QAM1024_N) begin
          decode = SEL_DESC_L;
        end else begin
          decode = SEL_NONE;
        end
      end
    endcase
  endfunction

  function automatic logic [LREG_W-1:0] lreg_index(logic [WORD_ADDR_W-1:0] word);
    if (word >= WORD_DESC_L_QAM1024) begin
      lreg_index = LREG_W'(word - WORD_DESC_L_QAM1024) + LREG_W'(LREG_QAM1024);
    end else begin
      lreg_index = LREG_W'(word - WORD_DESC_L_QPSK);
    end
  endfunction

  function automatic int unsigned lreg_pam(int unsigned index);
    if (index == LREG_QPSK) begin
      lreg_pam = 2;
    end else if (index == LREG_QAM16) begin
      lreg_pam = 4;
    end else if (index < LREG_QAM256) begin
      lreg_pam = 8;
    end else if (index < LREG_QAM1024) begin
      lreg_pam = 16;
    end else begin
      lreg_pam = 32;
    end
  endfunction

  function automatic int unsigned lreg_entries(int unsigned index);
    lreg_entries = (index == LREG_QPSK) ? 2 : LREG_ENTRY_N;
  endfunction

  function automatic logic lreg_first(int unsigned index);
    lreg_first = index == LREG_QPSK || index == LREG_QAM16 || index == LREG_QAM64 ||
        index == LREG_QAM256 || index == LREG_QAM1024;
  endfunction

  // Sum of one L register and whether an entry breaks a per-entry rule
  function automatic logic [LSUM_W-1:0] lreg_sum(lcw_lval_t [LREG_ENTRY_N-1:0] entry);
    lreg_sum = (LSUM_W'(entry[0]) + LSUM_W'(entry[1])) + (LSUM_W'(entry[2]) + LSUM_W'(entry[3]));
  endfunction

  function automatic logic lreg_bad(lcw_lval_t [LREG_ENTRY_N-1:0] entry, int unsigned index);
    lreg_bad = lreg_first(index) && entry[0] == '0;
    for (int i = 0; i < LREG_ENTRY_N; i++) begin
      if (32'(entry[i]) > lreg_pam(index)) begin
        lreg_bad = 1'b1;
      end
    end
  endfunction

  function automatic lcw_lval_t [LREG_ENTRY_N-1:0] lreg_default(int unsigned index);
    for (int i = 0; i < LREG_ENTRY_N; i++) begin
      if (index == LREG_QPSK) begin
        lreg_default[i] = (i < 2) ? LVEC_DEFAULT.qpsk[i%2] : '0;
      end else if (index == LREG_QAM16) begin
        lreg_default[i] = LVEC_DEFAULT.qam16[i];
      end else if (index < LREG_QAM256) begin
        lreg_default[i] = LVEC_DEFAULT.qam64[(index-LREG_QAM64)*LREG_ENTRY_N+i];
      end else if (index < LREG_QAM1024) begin
        lreg_default[i] = LVEC_DEFAULT.qam256[(index-LREG_QAM256)*LREG_ENTRY_N+i];
      end else begin
        lreg_default[i] = LVEC_DEFAULT.qam1024[(index-LREG_QAM1024)*LREG_ENTRY_N+i];
      end
    end
  endfunction

  // Port state
  logic                                           port_en_r;
  logic                                           flushing;
  logic                                           port_open;
  logic                                           aw_ready;
  logic                                           w_ready;
  logic                                           ar_ready;
  logic                                           aw_held_r;
  logic      [ AXIL_ADDR_W-1:0]                   aw_addr_r;
  logic                                           w_held_r;
  logic      [ AXIL_DATA_W-1:0]                   w_data_r;
  logic      [      STRB_W-1:0]                   w_strb_r;
  logic      [RESP_COUNT_W-1:0]                   b_count;
  logic                                           b_room;
  logic                                           b_valid;
  logic      [RESP_COUNT_W-1:0]                   r_count;
  logic                                           r_room;
  logic                                           r_valid;
  logic                                           aw_hs;
  logic                                           w_hs;
  logic                                           ar_hs;
  logic                                           aw_held_nxt;
  logic                                           w_held_nxt;
  logic                                           ar_held_r;
  logic      [ AXIL_ADDR_W-1:0]                   ar_addr_r;
  logic      [ AXIL_ADDR_W-1:0]                   new_addr;
  logic                                           new_flush_bit;

  // Write and read in this cycle
  logic                                           wr_fire;
  logic      [ AXIL_ADDR_W-1:0]                   wr_addr;
  logic      [ AXIL_DATA_W-1:0]                   wr_data;
  logic      [      STRB_W-1:0]                   wr_strb;
  sel_e                                           wr_sel;
  logic                                           wr_desc;
  logic                                           wr_busy;
  logic                                           wr_slverr;
  logic                                           rd_fire;
  sel_e                                           rd_sel;
  logic      [ AXIL_DATA_W-1:0]                   rd_data;

  // Shadow descriptor
  logic      [      MODE_W-1:0]                   mode_r;
  logic      [      RANK_W-1:0]                   rank_m1_r;
  logic                                           ant2_r;
  logic                                           ant8_r;
  logic      [      RANK_W-1:0]                   wanted_r;
  logic      [       TAG_W-1:0]                   tag_r;
  logic      [      MODS_W-1:0]                   mods_r;
  logic      [     LAYER_N-1:0]                   modx_r;
  logic                                           apr_r;
  logic      [        RE_W-1:0]                   re_count_r;
  logic      [        GS_W-1:0]                   group_size_r;
  logic      [     SCALE_W-1:0]                   llr_scale_r;
  logic      [      CLIP_W-1:0]                   llr_clip_r;
  lcw_lval_t [      LREG_N-1:0][LREG_ENTRY_N-1:0] lreg_r;
  logic      [      MODE_W-1:0]                   mode_nxt;
  logic      [      RANK_W-1:0]                   rank_m1_nxt;
  logic                                           ant2_nxt;
  logic                                           ant8_nxt;
  logic      [      RANK_W-1:0]                   wanted_nxt;
  logic      [       TAG_W-1:0]                   tag_nxt;
  logic      [      MODS_W-1:0]                   mods_nxt;
  logic      [     LAYER_N-1:0]                   modx_nxt;
  logic                                           apr_nxt;
  logic      [        RE_W-1:0]                   re_count_nxt;
  logic      [        GS_W-1:0]                   group_size_nxt;
  logic      [     SCALE_W-1:0]                   llr_scale_nxt;
  logic      [      CLIP_W-1:0]                   llr_clip_nxt;
  lcw_lval_t [      LREG_N-1:0][LREG_ENTRY_N-1:0] lreg_nxt;
  logic      [      LSUM_W-1:0]                   lsum_r          [LREG_N];
  logic      [      LSUM_W-1:0]                   lsum_nxt        [LREG_N];
  logic      [      LREG_N-1:0]                   lbad_r;
  logic      [      LREG_N-1:0]                   lbad_nxt;

  // Commit
  logic                                           desc_take;
  logic                                           pending_r;
  logic                                           pending_nxt;
  logic                                           commit_hit;
  logic                                           desc_bad;
  logic      [      LSUM_W+1:0]                   lsum_qam64;
  logic      [      LSUM_W+1:0]                   lsum_qam256;
  logic      [      LSUM_W+2:0]                   lsum_qam1024;
  logic                                           mod_bad;

  // Status, interrupts and errors
  logic                                           flush_req_nxt;
  logic      [     FLUSH_W-1:0]                   flush_left_r;
  logic                                           flush_r;
  logic                                           flush_done;
  logic      [       IRQ_N-1:0]                   irq_status_r;
  logic      [       IRQ_N-1:0]                   irq_status_nxt;
  logic      [       IRQ_N-1:0]                   irq_enable_r;
  logic      [       IRQ_N-1:0]                   irq_enable_nxt;
  logic      [       IRQ_N-1:0]                   irq_set;
  logic                                           irq_r;
  logic      [       ERR_N-1:0]                   err_status_r;
  logic      [       ERR_N-1:0]                   err_status_nxt;
  logic      [       ERR_N-1:0]                   err_kept;
  logic      [       ERR_N-1:0]                   err_event;
  logic      [       ERR_N-1:0]                   err_own;
  logic                                           err_job_valid_r;
  logic      [       TAG_W-1:0]                   err_job_tag_r;
  logic      [       TAG_W-1:0]                   err_job_tag_nxt;
  logic      [       TAG_W-1:0]                   done_tag_r;
  logic      [DONE_COUNT_W-1:0]                   done_count_r;

  // Channel readiness
  assign flushing = flush_r;
  assign port_open = port_en_r && !flushing;
  assign wr_fire = aw_held_r && w_held_r;
  assign rd_fire = ar_held_r;
  assign b_room = 32'(b_count) + 32'(wr_fire) < RESP_DEPTH;
  assign r_room = 32'(r_count) + 32'(rd_fire) < RESP_DEPTH;
  assign aw_ready = port_open && b_room && !(aw_held_r && !w_held_r);
  assign w_ready = port_open && b_room && !(w_held_r && !aw_held_r);
  assign ar_ready = port_open && r_room;

  // The reset input only masks the ports, because the reset of every register wins inside
  assign o_awready = i_rst_n && aw_ready;
  assign o_wready = i_rst_n && w_ready;
  assign o_arready = i_rst_n && ar_ready;

  assign aw_hs = i_awvalid && aw_ready;
  assign w_hs = i_wvalid && w_ready;
  assign ar_hs = i_arvalid && ar_ready;
  assign aw_held_nxt = aw_hs || (aw_held_r && !wr_fire);
  assign w_held_nxt = w_hs || (w_held_r && !wr_fire);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_en_r <= 1'b0;
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      ar_held_r <= 1'b0;
    end else begin
      port_en_r <= 1'b1;
      aw_held_r <= aw_held_nxt;
      w_held_r  <= w_held_nxt;
      ar_held_r <= ar_hs;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_hs) begin
      aw_addr_r <= i_awaddr;
    end
    if (w_hs) begin
      w_data_r <= i_wdata;
      w_strb_r <= i_wstrb;
    end
    if (ar_hs) begin
      ar_addr_r <= i_araddr;
    end
  end

  // Write from the request registers
  assign wr_addr = aw_addr_r;
  assign wr_data = w_data_r;
  assign wr_strb = w_strb_r;
  assign wr_sel = decode(word_of(wr_addr));
  assign wr_desc = wr_sel == SEL_DESC_CFG || wr_sel == SEL_DESC_SIZE || wr_sel == SEL_DESC_LLR ||
      wr_sel == SEL_DESC_L || wr_sel == SEL_COMMIT;
  assign wr_busy = wr_fire && wr_desc && pending_r;
  assign commit_hit = wr_fire && wr_sel == SEL_COMMIT && !pending_r && wr_strb[0] && wr_data[0];

  // A flush starts in the cycle after its write's last handshake, one cycle before the write
  // itself comes out of the request registers, so we decode it at the port.
  assign new_addr = aw_hs ? i_awaddr : aw_addr_r;
  assign new_flush_bit = w_hs ? i_wdata[0] && i_wstrb[0] : w_data_r[0] && w_strb_r[0];
  assign flush_req_nxt = (aw_hs || w_hs) && aw_held_nxt && w_held_nxt && decode(
      word_of(new_addr)
  ) == SEL_CTRL && new_flush_bit;

  // Commit checks
  assign lsum_qam64 = (LSUM_W + 2)'(lsum_r[LREG_QAM64]) + (LSUM_W + 2)'(lsum_r[LREG_QAM64+1]);
  assign lsum_qam256 =
      ((LSUM_W + 2)'(lsum_r[LREG_QAM256]) + (LSUM_W + 2)'(lsum_r[LREG_QAM256+1])) +
      ((LSUM_W + 2)'(lsum_r[LREG_QAM256+2]) + (LSUM_W + 2)'(lsum_r[LREG_QAM256+3]));

  always_comb begin
    lsum_qam1024 = '0;
    for (int index = LREG_QAM1024; index < LREG_N; index++) begin
      lsum_qam1024 = lsum_qam1024 + (LSUM_W + 3)'(lsum_r[index]);
    end
  end

  // Codes 5 to 7 are refused on every layer, sent or not
  always_comb begin
    mod_bad = 1'b0;
    for (int layer = 0; layer < LAYER_N; layer++) begin
      if ({modx_r[layer], mods_r[2*layer+:2]} > MOD_QAM1024) begin
        mod_bad = 1'b1;
      end
    end
  end

  always_comb begin
    desc_bad = 1'b0;
    if (mode_r == 2'd3) begin
      desc_bad = 1'b1;
    end
    if (re_count_r == '0 || group_size_r == '0 || llr_clip_r == '0) begin
      desc_bad = 1'b1;
    end
    if (ant2_r && rank_m1_r > 2'd1) begin
      desc_bad = 1'b1;
    end
    if (ant2_r && ant8_r) begin
      desc_bad = 1'b1;
    end
    if (mode_r == MODE_MU && (rank_m1_r == '0 || wanted_r > rank_m1_r)) begin
      desc_bad = 1'b1;
    end
    if (mode_r == MODE_SFBC && (rank_m1_r != 2'd1 || group_size_r[0] || re_count_r[0])) begin
      desc_bad = 1'b1;
    end
    if (mod_bad || lbad_r != '0) begin
      desc_bad = 1'b1;
    end
    if (lsum_r[LREG_QPSK] > LSUM_W'(LSUM_MAX) || lsum_r[LREG_QAM16] > LSUM_W'(LSUM_MAX) ||
        lsum_qam64 > (LSUM_W + 2)'(LSUM_MAX) || lsum_qam256 > (LSUM_W + 2)'(LSUM_MAX) ||
        lsum_qam1024 > (LSUM_W + 3)'(LSUM_MAX)) begin
      desc_bad = 1'b1;
    end
  end

  // Descriptor writes, per byte
  always_comb begin
    mode_nxt = mode_r;
    rank_m1_nxt = rank_m1_r;
    ant2_nxt = ant2_r;
    ant8_nxt = ant8_r;
    wanted_nxt = wanted_r;
    tag_nxt = tag_r;
    mods_nxt = mods_r;
    modx_nxt = modx_r;
    apr_nxt = apr_r;
    re_count_nxt = re_count_r;
    group_size_nxt = group_size_r;
    llr_scale_nxt = llr_scale_r;
    llr_clip_nxt = llr_clip_r;
    lreg_nxt = lreg_r;

    if (wr_fire && !pending_r) begin
      case (wr_sel)
        SEL_DESC_CFG: begin
          if (wr_strb[0]) begin
            mode_nxt = wr_data[1:0];
            rank_m1_nxt = wr_data[3:2];
            ant2_nxt = wr_data[4];
            ant8_nxt = wr_data[5];
            wanted_nxt = wr_data[7:6];
          end
          if (wr_strb[1]) begin
            tag_nxt = wr_data[15:8];
          end
          if (wr_strb[2]) begin
            mods_nxt = wr_data[23:16];
          end
          if (wr_strb[3]) begin
            modx_nxt = wr_data[MODX_LSB+:LAYER_N];
            apr_nxt  = wr_data[APR_BIT];
          end
        end
        SEL_DESC_SIZE: begin
          if (wr_strb[0]) begin
            re_count_nxt[7:0] = wr_data[7:0];
          end
          if (wr_strb[1]) begin
            re_count_nxt[15:8] = wr_data[15:8];
          end
          if (wr_strb[2]) begin
            group_size_nxt = wr_data[23:16];
          end
        end
        SEL_DESC_LLR: begin
          if (wr_strb[0]) begin
            llr_scale_nxt[7:0] = wr_data[7:0];
          end
          if (wr_strb[1]) begin
            llr_scale_nxt[15:8] = wr_data[15:8];
          end
          if (wr_strb[2]) begin
            llr_clip_nxt = wr_data[22:16];
          end
        end
        SEL_DESC_L: begin
          for (int i = 0; i < LREG_ENTRY_N; i++) begin
            if (wr_strb[i] && i < lreg_entries(32'(lreg_index(word_of(wr_addr))))) begin
              lreg_nxt[lreg_index(word_of(wr_addr))][i] = wr_data[8*i+:LVAL_W];
            end
          end
        end
        default: ;
      endcase
    end

    for (int index = 0; index < LREG_N; index++) begin
      lsum_nxt[index] = lreg_sum(lreg_nxt[index]);
      lbad_nxt[index] = lreg_bad(lreg_nxt[index], index);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= MODE_SU;
      rank_m1_r <= '0;
      ant2_r <= 1'b0;
      ant8_r <= 1'b0;
      wanted_r <= '0;
      tag_r <= '0;
      mods_r <= '0;
      modx_r <= '0;
      apr_r <= 1'b0;
      re_count_r <= RE_W'(1);
      group_size_r <= GS_W'(1);
      llr_scale_r <= SCALE_W'(16'h0100);
      llr_clip_r <= CLIP_W'(127);
      for (int index = 0; index < LREG_N; index++) begin
        lreg_r[index] <= lreg_default(index);
        lsum_r[index] <= lreg_sum(lreg_default(index));
        lbad_r[index] <= lreg_bad(lreg_default(index), index);
      end
    end else begin
      mode_r <= mode_nxt;
      rank_m1_r <= rank_m1_nxt;
      ant2_r <= ant2_nxt;
      ant8_r <= ant8_nxt;
      wanted_r <= wanted_nxt;
      tag_r <= tag_nxt;
      mods_r <= mods_nxt;
      modx_r <= modx_nxt;
      apr_r <= apr_nxt;
      re_count_r <= re_count_nxt;
      group_size_r <= group_size_nxt;
      llr_scale_r <= llr_scale_nxt;
      llr_clip_r <= llr_clip_nxt;
      lreg_r <= lreg_nxt;
      lsum_r <= lsum_nxt;
      lbad_r <= lbad_nxt;
    end
  end

  // Shadow state. A flush drops a pending descriptor without setting SHADOW_FREE.
  always_comb begin
    pending_nxt = pending_r;
    if (desc_take) begin
      pending_nxt = 1'b0;
    end
    if (commit_hit && !desc_bad) begin
      pending_nxt = 1'b1;
    end
    if (flush_req_nxt) begin
      pending_nxt = 1'b0;
    end
  end

  // Descriptor to the controller. The ready is the controller's register, and both units form
  // the transfer from the same three registers.
  assign desc_take = pending_r && i_desc_ready && !flush_r;
  assign o_desc_valid = pending_r;

  always_comb begin
    o_desc.apr = apr_r;
    o_desc.mode = lcw_mode_e'(mode_r);
    o_desc.rank_m1 = rank_m1_r;
    o_desc.ant2 = ant2_r;
    o_desc.ant8 = ant8_r;
    o_desc.wanted = wanted_r;
    for (int layer = 0; layer < LAYER_N; layer++) begin
      o_desc.mods[layer] = lcw_mod_e'({modx_r[layer], mods_r[2*layer+:2]});
    end
    o_desc.tag = tag_r;
    o_desc.re_count = re_count_r;
    o_desc.group_size = group_size_r;
    o_desc.llr_scale = llr_scale_r;
    o_desc.llr_clip = llr_clip_r;
    for (int i = 0; i < 2; i++) begin
      o_desc.lvec.qpsk[i] = lreg_r[LREG_QPSK][i];
    end
    for (int i = 0; i < 4; i++) begin
      o_desc.lvec.qam16[i] = lreg_r[LREG_QAM16][i];
    end
    for (int i = 0; i < 8; i++) begin
      o_desc.lvec.qam64[i] = lreg_r[LREG_QAM64+i/LREG_ENTRY_N][i%LREG_ENTRY_N];
    end
    for (int i = 0; i < 16; i++) begin
      o_desc.lvec.qam256[i] = lreg_r[LREG_QAM256+i/LREG_ENTRY_N][i%LREG_ENTRY_N];
    end
    for (int i = 0; i < 32; i++) begin
      o_desc.lvec.qam1024[i] = lreg_r[LREG_QAM1024+i/LREG_ENTRY_N][i%LREG_ENTRY_N];
    end
  end

  // Flush length. We count the flush here as well, so FLUSH_DONE can be read in the first cycle
  // the port is open again.
  assign flush_done = flush_left_r == FLUSH_W'(1);

  // Errors. The unit's own errors (DESC, BUSY) are the lowest bits and carry the shadow's tag.
  always_comb begin
    err_own = '0;
    err_own[ERR_DESC] = commit_hit && desc_bad;
    err_own[ERR_BUSY] = wr_busy;
    err_event = err_own | i_err_set;

    err_kept = err_status_r;
    if (wr_fire && wr_sel == SEL_ERR_STATUS) begin
      for (int i = 0; i < ERR_N; i++) begin
        if (wr_strb[i/8] && wr_data[i]) begin
          err_kept[i] = 1'b0;
        end
      end
    end
    err_status_nxt  = err_kept | err_event;

    // First error since ERR_STATUS was last zero
    err_job_tag_nxt = err_job_tag_r;
    if (err_kept == '0) begin
      err_job_tag_nxt = '0;
      if (err_own != '0) begin
        err_job_tag_nxt = tag_r;
      end else if (err_event != '0) begin
        err_job_tag_nxt = i_err_tag;
      end
    end
  end

  // Interrupts
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_JOB_DONE] = i_job_done;
    irq_set[IRQ_SHADOW_FREE] = desc_take;
    irq_set[IRQ_ERROR] = err_event != '0;
    irq_set[IRQ_FLUSH_DONE] = flush_done;

    irq_status_nxt = irq_status_r;
    irq_enable_nxt = irq_enable_r;
    if (wr_fire && wr_strb[0]) begin
      if (wr_sel == SEL_IRQ_STATUS) begin
        irq_status_nxt = irq_status_r & ~wr_data[IRQ_N-1:0];
      end
      if (wr_sel == SEL_IRQ_ENABLE) begin
        irq_enable_nxt = wr_data[IRQ_N-1:0];
      end
    end
    irq_status_nxt = irq_status_nxt | irq_set;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      flush_left_r <= '0;
      flush_r <= 1'b0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
      err_status_r <= '0;
      err_job_valid_r <= 1'b0;
      err_job_tag_r <= '0;
      done_tag_r <= '0;
      done_count_r <= '0;
    end else begin
      pending_r <= pending_nxt;
      if (flush_req_nxt) begin
        flush_left_r <= FLUSH_W'(FLUSH_CYCLES);
      end else if (flush_left_r != '0) begin
        flush_left_r <= flush_left_r - 1'b1;
      end
      flush_r <= flush_req_nxt || flush_left_r > FLUSH_W'(1);
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= (irq_status_nxt & irq_enable_nxt) != '0;
      err_status_r <= err_status_nxt;
      err_job_valid_r <= err_status_nxt != '0;
      err_job_tag_r <= err_job_tag_nxt;
      if (i_job_done) begin
        done_tag_r   <= i_job_done_tag;
        done_count_r <= done_count_r + 1'b1;
      end
    end
  end

  assign o_flush = flush_r;
  assign o_irq = i_rst_n && irq_r;

  // Write response
  assign wr_slverr = wr_sel == SEL_NONE || wr_busy || (commit_hit && desc_bad);

  lcw_regs_queue #(
      .WIDTH(RESP_W),
      .DEPTH(RESP_DEPTH)
  ) u_bq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (wr_fire),
      .i_data (wr_slverr ? AXI_RESP_SLVERR : AXI_RESP_OKAY),
      .o_count(b_count),
      .o_valid(b_valid),
      .i_ready(i_bready),
      .o_data (o_bresp)
  );

  assign o_bvalid = i_rst_n && b_valid;

  // Read data
  assign rd_sel   = decode(word_of(ar_addr_r));

  always_comb begin
    rd_data = '0;
    case (rd_sel)
      SEL_ID: rd_data = LCW_ID;
      SEL_VERSION: rd_data = LCW_VERSION;
      SEL_CTRL: rd_data[0] = flushing;
      SEL_STATUS: begin
        rd_data[0] = pending_r;
        rd_data[1] = flushing;
        rd_data[2] = i_busy;
        rd_data[4+:CTX_CNT_W] = i_ctx_used;
      end
      SEL_IRQ_STATUS: rd_data[IRQ_N-1:0] = irq_status_r;
      SEL_IRQ_ENABLE: rd_data[IRQ_N-1:0] = irq_enable_r;
      SEL_ERR_STATUS: rd_data[ERR_N-1:0] = err_status_r;
      SEL_ERR_JOB: begin
        rd_data[TAG_W-1:0] = err_job_tag_r;
        rd_data[31] = err_job_valid_r;
      end
      SEL_DONE_JOB: begin
        rd_data[TAG_W-1:0] = done_tag_r;
        rd_data[31:16] = done_count_r;
      end
      SEL_DESC_CFG: begin
        rd_data[1:0] = mode_r;
        rd_data[3:2] = rank_m1_r;
        rd_data[4] = ant2_r;
        rd_data[5] = ant8_r;
        rd_data[7:6] = wanted_r;
        rd_data[15:8] = tag_r;
        rd_data[23:16] = mods_r;
        rd_data[MODX_LSB+:LAYER_N] = modx_r;
        rd_data[APR_BIT] = apr_r;
      end
      SEL_DESC_SIZE: begin
        rd_data[15:0]  = re_count_r;
        rd_data[23:16] = group_size_r;
      end
      SEL_DESC_LLR: begin
        rd_data[15:0]  = llr_scale_r;
        rd_data[22:16] = llr_clip_r;
      end
      SEL_DESC_L: begin
        for (int i = 0; i < LREG_ENTRY_N; i++) begin
          rd_data[8*i+:LVAL_W] = lreg_r[lreg_index(word_of(ar_addr_r))][i];
        end
      end
      default: ;
    endcase
  end

  lcw_regs_queue #(
      .WIDTH(RDATA_W),
      .DEPTH(RESP_DEPTH)
  ) u_rq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rd_fire),
      .i_data ({rd_sel == SEL_NONE ? AXI_RESP_SLVERR : AXI_RESP_OKAY, rd_data}),
      .o_count(r_count),
      .o_valid(r_valid),
      .i_ready(i_rready),
      .o_data ({o_rresp, o_rdata})
  );

  assign o_rvalid = i_rst_n && r_valid;

`ifndef SYNTHESIS
  a_only_flush_write_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_fire && flushing) || wr_sel == SEL_CTRL);

  a_no_request_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !flushing || !(aw_hs || w_hs || ar_hs));

  a_flush_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (flush_left_r != '0) == flush_r);

  a_no_pending_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !flush_r || !pending_r);

  a_desc_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n && pending_r
  ) || o_desc == $past(
      o_desc
  ));

  a_desc_antennas :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_desc_valid || !(o_desc.ant2 && o_desc.ant8));

  a_err_job_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_job_valid_r == (err_status_r != '0));

  a_bvalid_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n && o_bvalid && !i_bready
  ) || (o_bvalid && o_bresp == $past(
      o_bresp
  )));

  a_rvalid_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n && o_rvalid && !i_rready
  ) || (o_rvalid && {o_rresp, o_rdata} == $past(
      {o_rresp, o_rdata}
  )));
`endif

endmodule
