// Output packer
//
// We put each RE's sent LLRs back in transmitted layer order, pack them into
// one 256-bit word and write it, with its own tags, into the 64-entry output
// buffer. The reader moves words into a two-group output queue and sends one
// or two 128-bit beats per group. A one-beat group is written a cycle later
// than a two-beat one, so that the group's last beat always leaves 6 cycles
// after the packer input when the stream is not stalled.
module lcw_pack
  import lcw_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  lcw_desc_t [     CTX_N-1:0] i_ctx,
    // The record's parity and factorization fields, and the per-position modulations, are for
    // other units: the packer takes each layer's modulation from the context
    /* verilator lint_off UNUSEDSIGNAL */
    input  lcw_slot_t                  i_tap,
    input  lcw_llrs_t                  i_llrs,
    /* verilator lint_on UNUSEDSIGNAL */
    // LLR stream
    output logic                       o_llr_tvalid,
    input  logic                       i_llr_tready,
    output logic      [LLR_DATA_W-1:0] o_llr_tdata,
    output logic      [LLR_KEEP_W-1:0] o_llr_tkeep,
    output logic      [LLR_USER_W-1:0] o_llr_tuser,
    output logic                       o_llr_tlast,
    // Credits and context retirement
    output logic                       o_credit_return,
    output logic      [  CREDIT_W-1:0] o_buf_free,
    output logic                       o_grp_written,
    output logic      [     CTX_W-1:0] o_grp_written_ctx,
    output logic                       o_grp_written_last
);

  localparam int unsigned COUNT_W = $clog2(LLR_N + 1);
  localparam int unsigned QM_W = $clog2(BIT_N + 1);
  localparam int unsigned GROUP_W = LLR_N * LLR_W;
  localparam int unsigned QUEUE_W = 2;

  typedef lcw_llr_t [BIT_N-1:0] layer_llrs_t;

  // Per-entry tags, kept beside the word
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [RE_W-1:0] re_index;
    logic [COUNT_W-1:0] count;
    logic job_last;
    logic err;
  } entry_tags_t;

  localparam int unsigned TAGS_W = $bits(entry_tags_t);

  // One group in the output queue
  typedef struct packed {
    logic [GROUP_W-1:0] word;
    entry_tags_t tags;
  } group_t;

  // Stage 1: layer order, sent layers
  /* verilator lint_off UNUSEDSIGNAL */
  lcw_desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LAYER_N-1:0][1:0] layer_pos;
  logic [LAYER_N-1:0] layer_sent;
  logic valid_r1;
  layer_llrs_t [LAYER_N-1:0] layer_llr_r1;
  logic [LAYER_N-1:0][QM_W-1:0] layer_qm_r1;
  logic [LAYER_N-1:0] layer_sent_r1;
  logic [TAG_W-1:0] tag_r1;
  logic [RE_W-1:0] re_index_r1;
  logic job_last_r1;
  logic err_r1;
  logic [CTX_W-1:0] ctx_r1;

  assign desc = i_ctx[i_tap.ctx];

  // The lowest position that carries the layer
  always_comb begin
    for (int layer = 0; layer < int'(LAYER_N); layer++) begin
      layer_pos[layer] = '0;
      for (int pos = int'(POS_N) - 1; pos >= 0; pos--) begin
        if (i_llrs.layer[pos] == 2'(layer)) begin
          layer_pos[layer] = 2'(pos);
        end
      end
      case (desc.mode)
        MODE_MU:   layer_sent[layer] = desc.wanted == 2'(layer);
        MODE_SFBC: layer_sent[layer] = layer == 0;
        default:   layer_sent[layer] = 2'(layer) <= desc.rank_m1;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r1 <= 1'b0;
    end else begin
      valid_r1 <= i_tap.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int layer = 0; layer < int'(LAYER_N); layer++) begin
      layer_llr_r1[layer] <= i_llrs.llr[layer_pos[layer]];
      layer_qm_r1[layer]  <= QM_W'(mod_bits(desc.mods[layer]));
    end
    layer_sent_r1 <= layer_sent;
    tag_r1 <= desc.tag;
    re_index_r1 <= i_tap.re_index;
    job_last_r1 <= i_tap.job_last;
    err_r1 <= i_tap.err || i_tap.fill;
    ctx_r1 <= i_tap.ctx;
  end

  // Stage 2: pack the sent layers back to back
  logic [LAYER_N-1:0][COUNT_W-1:0] offset;
  logic [COUNT_W-1:0] count;
  logic [GROUP_W-1:0] packed_word;
  logic valid_r2;
  logic [GROUP_W-1:0] word_r2;
  entry_tags_t tags_r2;
  logic [CTX_W-1:0] ctx_r2;
  logic two_beats_r2;

  always_comb begin
    layer_llrs_t masked;
    count = '0;
    packed_word = '0;
    for (int layer = 0; layer < int'(LAYER_N); layer++) begin
      offset[layer] = count;
      for (int bit_index = 0; bit_index < int'(BIT_N); bit_index++) begin
        masked[bit_index] = (bit_index < int'(layer_qm_r1[layer])) ? layer_llr_r1[layer][bit_index] :
            '0;
      end
      if (layer_sent_r1[layer]) begin
        packed_word = packed_word | (GROUP_W'(masked) << (LLR_W * offset[layer]));
        count = count + COUNT_W'(layer_qm_r1[layer]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r2 <= 1'b0;
    end else begin
      valid_r2 <= valid_r1;
    end
  end

  always_ff @(posedge i_clk) begin
    word_r2 <= packed_word;
    tags_r2.tag <= tag_r1;
    tags_r2.re_index <= re_index_r1;
    tags_r2.count <= count;
    tags_r2.job_last <= job_last_r1;
    tags_r2.err <= err_r1;
    ctx_r2 <= ctx_r1;
    two_beats_r2 <= count > COUNT_W'(LLR_KEEP_W);
  end

  // Stage 3: one-beat groups wait a cycle
  logic valid_r3;
  logic [GROUP_W-1:0] word_r3;
  entry_tags_t tags_r3;
  logic [CTX_W-1:0] ctx_r3;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r3 <= 1'b0;
    end else begin
      valid_r3 <= valid_r2 && !two_beats_r2;
    end
  end

  always_ff @(posedge i_clk) begin
    word_r3 <= word_r2;
    tags_r3 <= tags_r2;
    ctx_r3  <= ctx_r2;
  end

  // Buffer write
  logic wr_en;
  logic wr_late;
  logic [OUTBUF_ADDR_W-1:0] wr_ptr_r;
  logic [GROUP_W-1:0] wr_word;
  entry_tags_t wr_tags;

  assign wr_late = valid_r3;
  assign wr_en   = ((valid_r2 && two_beats_r2) || wr_late) && !i_flush && i_rst_n;
  assign wr_word = wr_late ? word_r3 : word_r2;
  assign wr_tags = wr_late ? tags_r3 : tags_r2;

  // Write report to the controller, registered a cycle ahead of the write. It is not masked by
  // the first cycle of a flush or by reset, which the controller handles itself.
  logic written_r;
  logic [CTX_W-1:0] written_ctx_r;
  logic written_last_r;
  logic late_nxt;

  assign late_nxt = valid_r2 && !two_beats_r2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      written_r <= 1'b0;
    end else begin
      written_r <= (valid_r1 && count > COUNT_W'(LLR_KEEP_W)) || late_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    written_ctx_r  <= late_nxt ? ctx_r2 : ctx_r1;
    written_last_r <= late_nxt ? tags_r2.job_last : job_last_r1;
  end

  assign o_grp_written = written_r;
  assign o_grp_written_ctx = written_ctx_r;
  assign o_grp_written_last = written_last_r;

  // Buffer read
  logic rd_en;
  logic [OUTBUF_ADDR_W-1:0] rd_ptr_r;
  logic [CREDIT_W-1:0] ready_r;
  logic [CREDIT_W-1:0] used_r;
  logic [CREDIT_W-1:0] used_nxt;
  logic [CREDIT_W-1:0] free_r;
  logic pend_r;
  logic [GROUP_W-1:0] rd_word;
  logic [TAGS_W-1:0] rd_tags;

  lcw_ram_1r1w #(
      .DEPTH(OUTBUF_N),
      .WIDTH(GROUP_W)
  ) u_words (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(wr_word),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(rd_word)
  );

  lcw_ram_1r1w #(
      .DEPTH(OUTBUF_N),
      .WIDTH(TAGS_W)
  ) u_tags (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(wr_tags),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(rd_tags)
  );

  // Output queue: the head is on the bus, the second waits behind it
  logic head_valid_r;
  group_t head_r;
  logic head_beat_r;
  logic head_cut_r;
  logic head_close_r;
  logic next_valid_r;
  group_t next_r;
  logic close_req_r;
  logic open_r;
  logic [TAG_W-1:0] open_tag_r;

  logic head_two;
  logic head_eog;
  logic head_last_beat;
  logic transfer;
  logic head_done;
  logic close_now;
  logic [QUEUE_W:0] queued;

  assign head_two = head_r.tags.count > COUNT_W'(LLR_KEEP_W);
  assign head_eog = !head_two || head_beat_r;
  // A flush ends the head group after the beat on the bus
  assign head_last_beat = head_close_r || head_eog || head_cut_r || i_flush;
  assign transfer = o_llr_tvalid && i_llr_tready;
  assign head_done = transfer && head_last_beat;
  assign queued = (QUEUE_W + 1)'(head_valid_r) + (QUEUE_W + 1)'(next_valid_r) +
      (QUEUE_W + 1)'(pend_r);
  assign rd_en = ready_r != '0 && queued < (QUEUE_W + 1)'(QUEUE_W) && !i_flush && !close_req_r;
  assign close_now = close_req_r && !head_valid_r && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= 1'b0;
    end else begin
      pend_r <= rd_en;
    end
  end

  // Queue update: keep the head unless it is done, then fill from the second entry and the RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      next_valid_r <= 1'b0;
      head_beat_r  <= 1'b0;
      head_cut_r   <= 1'b0;
      head_close_r <= 1'b0;
    end else if (i_flush) begin
      head_valid_r <= head_valid_r && !head_done;
      head_cut_r   <= head_valid_r && !head_done;
      next_valid_r <= 1'b0;
    end else if (close_now) begin
      head_valid_r <= open_r;
      head_close_r <= open_r;
      head_cut_r   <= 1'b0;
      head_beat_r  <= 1'b0;
    end else if (!head_valid_r || head_done) begin
      head_beat_r  <= 1'b0;
      head_cut_r   <= 1'b0;
      head_close_r <= 1'b0;
      if (next_valid_r) begin
        head_valid_r <= 1'b1;
        next_valid_r <= pend_r;
      end else begin
        head_valid_r <= pend_r;
        next_valid_r <= 1'b0;
      end
    end else begin
      if (transfer) begin
        head_beat_r <= 1'b1;
      end
      if (pend_r) begin
        next_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (close_now) begin
      head_r <= '0;
      head_r.tags.tag <= open_tag_r;
    end else if (!i_flush && (!head_valid_r || head_done) && (next_valid_r || pend_r)) begin
      if (next_valid_r) begin
        head_r <= next_r;
      end else begin
        head_r <= group_t'({rd_word, rd_tags});
      end
    end
    if (!i_flush && pend_r && (next_valid_r || (head_valid_r && !head_done))) begin
      next_r <= group_t'({rd_word, rd_tags});
    end
  end

  // A flush closes the packet at the output if it is still open once the beat on the bus is gone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_req_r <= 1'b0;
    end else if (i_flush) begin
      close_req_r <= 1'b1;
    end else if (close_now) begin
      close_req_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      open_tag_r <= '0;
    end else if (transfer) begin
      open_r <= !o_llr_tlast;
      open_tag_r <= head_r.tags.tag;
    end
  end

  // Pointers and counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      ready_r  <= '0;
    end else begin
      if (wr_en) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (rd_en) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      ready_r <= ready_r + CREDIT_W'(wr_en) - CREDIT_W'(rd_en);
    end
  end

  // An entry holds its credit until its group's last beat leaves. A flush frees every entry
  // but the group on the bus, whose credit comes back with that beat.
  always_comb begin
    if (i_flush) begin
      used_nxt = CREDIT_W'(head_valid_r && !head_close_r && !head_done);
    end else begin
      used_nxt = used_r + CREDIT_W'(wr_en) - CREDIT_W'(o_credit_return);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
      free_r <= CREDIT_W'(OUTBUF_N);
    end else begin
      used_r <= used_nxt;
      free_r <= CREDIT_W'(OUTBUF_N) - used_nxt;
    end
  end

  // The return follows the stream's ready in the same cycle, so it cannot come from a register.
  // The free count does not include it.
  assign o_credit_return = head_done && !head_close_r;
  assign o_buf_free = free_r;

  // Stream
  always_comb begin
    // Nothing is presented while the reset is low
    o_llr_tvalid = head_valid_r && i_rst_n;
    o_llr_tdata  = head_beat_r ? head_r.word[GROUP_W-1:LLR_DATA_W] : head_r.word[LLR_DATA_W-1:0];
    o_llr_tkeep  = '0;
    for (int lane = 0; lane < int'(LLR_KEEP_W); lane++) begin
      o_llr_tkeep[lane] = int'(head_r.tags.count) > (head_beat_r ? lane + int'(LLR_KEEP_W) : lane);
    end
    o_llr_tuser = '0;
    o_llr_tuser[LLR_USER_TAG+:TAG_W] = head_r.tags.tag;
    o_llr_tuser[LLR_USER_RE+:RE_W] = head_r.tags.re_index;
    o_llr_tuser[LLR_USER_EOG] = head_eog && !head_close_r;
    o_llr_tuser[LLR_USER_ERR] = head_r.tags.err;
    o_llr_tuser[LLR_USER_FLUSH] = head_close_r;
    // Qualified by the valid so that TLAST is known from reset, while head_r is not
    o_llr_tlast = head_valid_r && (head_close_r || (head_eog && head_r.tags.job_last));
  end

`ifndef SYNTHESIS
  // A presented beat holds until it is taken
  a_stream_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_llr_tvalid && !i_llr_tready |=> o_llr_tvalid && $stable(
      o_llr_tdata
  ) && $stable(
      o_llr_tkeep
  ) && $stable(
      o_llr_tuser
  ) && $stable(
      o_llr_tlast
  ));

  // Occupancy: never past the buffer, and entries waiting to be read hold credits
  a_used_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= CREDIT_W'(OUTBUF_N));

  a_ready_within_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r <= used_r);

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queued <= (QUEUE_W + 1)'(QUEUE_W));

  // The write report and free count match the buffer
  a_written_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_grp_written == wr_en &&
    (!wr_en || (o_grp_written_ctx == (wr_late ? ctx_r3 : ctx_r2) &&
    o_grp_written_last == wr_tags.job_last)));

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r == CREDIT_W'(OUTBUF_N) - used_r);

  // Credits: a write needs a free entry, a return needs a used one
  a_write_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en |-> used_r < CREDIT_W'(OUTBUF_N));

  a_return_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_credit_return |-> used_r != '0);

  // Writes come at most one per two cycles, so the two write stages never meet
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(valid_r2 && two_beats_r2 && wr_late));

  // Nothing is presented during reset and in the cycle after it
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_llr_tvalid);

  a_quiet_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_llr_tvalid);

  // No buffer write for a group that entered in or before a flush cycle
  logic [3:1] flush_past_r;

  always_ff @(posedge i_clk) begin
    flush_past_r <= {flush_past_r[2:1], i_flush};
  end

  a_no_write_from_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_en |-> flush_past_r[2:1] == '0 && !(wr_late && flush_past_r[3]));
`endif

endmodule
