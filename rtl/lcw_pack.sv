// Output packer
//
// We put each RE's sent LLRs back in transmitted layer order, pack them into
// one 320-bit word and write it, with its own tags, into the 64-entry output
// buffer. The reader moves words into a two-group output queue and sends one
// to three 128-bit beats per group. A group of r beats is written 4 - r cycles
// after the packer input, so that its first beat can leave no earlier than
// LAT_PACK - r + 1 cycles after the input and its last beat leaves at LAT_PACK
// when the stream is not stalled.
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
    // Stall report, credits and context retirement
    output logic                       o_llr_stall,
    output logic                       o_credit_return,
    output logic      [  CREDIT_W-1:0] o_buf_free,
    output logic                       o_grp_written,
    output logic      [     CTX_W-1:0] o_grp_written_ctx,
    output logic                       o_grp_written_last
);

  localparam int unsigned COUNT_W = $clog2(LLR_N + 1);
  localparam int unsigned QM_W = $clog2(BIT_N + 1);
  localparam int unsigned BEATS_W = $clog2(LLR_BEAT_N + 1);
  localparam int unsigned BEAT_W = $clog2(LLR_BEAT_N);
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
    logic [OUTBUF_W-1:0] word;
    entry_tags_t tags;
  } group_t;

  // Beats of a group of COUNT LLRs
  function automatic logic [BEATS_W-1:0] beats_of(logic [COUNT_W-1:0] count);
    beats_of = BEATS_W'(1);
    for (int beat = 1; beat < LLR_BEAT_N; beat++) begin
      if (int'(count) > beat * int'(LLR_KEEP_W)) begin
        beats_of = BEATS_W'(beat + 1);
      end
    end
  endfunction

  // Stage 1: layer order, sent layers and their places in the word
  /* verilator lint_off UNUSEDSIGNAL */
  lcw_desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LAYER_N-1:0][1:0] layer_pos;
  logic [LAYER_N-1:0] layer_sent;
  logic [LAYER_N-1:0][QM_W-1:0] layer_qm;
  logic [LAYER_N-1:0][COUNT_W-1:0] layer_offset;
  logic [COUNT_W-1:0] count;
  logic [BEATS_W-1:0] beats;
  logic valid_r1;
  layer_llrs_t [LAYER_N-1:0] layer_llr_r1;
  logic [LAYER_N-1:0][QM_W-1:0] layer_qm_r1;
  logic [LAYER_N-1:0][COUNT_W-1:0] layer_offset_r1;
  logic [LAYER_N-1:0] layer_sent_r1;
  entry_tags_t tags_r1;
  logic [BEATS_W-1:0] beats_r1;
  logic [CTX_W-1:0] ctx_r1;

  assign desc = ctx_desc(i_ctx, i_tap.ctx);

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
      layer_qm[layer] = QM_W'(mod_bits(desc.mods[layer]));
    end
  end

  // Sent layers back to back, from the context alone
  always_comb begin
    count = '0;
    for (int layer = 0; layer < int'(LAYER_N); layer++) begin
      layer_offset[layer] = count;
      if (layer_sent[layer]) begin
        count = count + COUNT_W'(layer_qm[layer]);
      end
    end
  end

  assign beats = beats_of(count);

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
    end
    layer_qm_r1 <= layer_qm;
    layer_offset_r1 <= layer_offset;
    layer_sent_r1 <= layer_sent;
    tags_r1.tag <= desc.tag;
    tags_r1.re_index <= i_tap.re_index;
    tags_r1.count <= count;
    tags_r1.job_last <= i_tap.job_last;
    tags_r1.err <= i_tap.err || i_tap.fill;
    beats_r1 <= beats;
    ctx_r1 <= i_tap.ctx;
  end

  // Stage 2: the packed word. Three-beat groups are written from it in this cycle, and the
  // other groups go on in their own registers, which need only their beats.
  localparam int unsigned WORD2_W = (LLR_BEAT_N - 1) * LLR_DATA_W;

  logic [OUTBUF_W-1:0] packed_word;
  logic valid_r2;
  logic [WORD2_W-1:0] word_r2;
  entry_tags_t tags_r2;
  logic [BEATS_W-1:0] beats_r2;
  logic [CTX_W-1:0] ctx_r2;

  always_comb begin
    layer_llrs_t masked;
    packed_word = '0;
    for (int layer = 0; layer < int'(LAYER_N); layer++) begin
      for (int bit_index = 0; bit_index < int'(BIT_N); bit_index++) begin
        masked[bit_index] = (bit_index < int'(layer_qm_r1[layer])) ? layer_llr_r1[layer][bit_index] :
            '0;
      end
      if (layer_sent_r1[layer]) begin
        packed_word = packed_word | (OUTBUF_W'(masked) << (LLR_W * layer_offset_r1[layer]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r2 <= 1'b0;
    end else begin
      valid_r2 <= valid_r1 && beats_r1 != BEATS_W'(LLR_BEAT_N);
    end
  end

  always_ff @(posedge i_clk) begin
    word_r2  <= packed_word[WORD2_W-1:0];
    tags_r2  <= tags_r1;
    beats_r2 <= beats_r1;
    ctx_r2   <= ctx_r1;
  end

  // Stage 3: one-beat groups wait a cycle more
  logic valid_r3;
  logic [LLR_DATA_W-1:0] word_r3;
  entry_tags_t tags_r3;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r3 <= 1'b0;
    end else begin
      valid_r3 <= valid_r2 && beats_r2 == BEATS_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    word_r3 <= word_r2[LLR_DATA_W-1:0];
    tags_r3 <= tags_r2;
  end

  // Buffer write. Groups come at least a slot apart, so the three write points never meet.
  logic wr_three;
  logic wr_two;
  logic wr_one;
  logic wr_en;
  logic [OUTBUF_ADDR_W-1:0] wr_ptr_r;
  logic [OUTBUF_W-1:0] wr_word;
  entry_tags_t wr_tags;

  assign wr_three = valid_r1 && beats_r1 == BEATS_W'(LLR_BEAT_N);
  assign wr_two = valid_r2 && beats_r2 == BEATS_W'(2);
  assign wr_one = valid_r3;
  assign wr_en = (wr_three || wr_two || wr_one) && !i_flush && i_rst_n;

  always_comb begin
    if (wr_one) begin
      wr_word = OUTBUF_W'(word_r3);
      wr_tags = tags_r3;
    end else if (wr_two) begin
      wr_word = OUTBUF_W'(word_r2);
      wr_tags = tags_r2;
    end else begin
      wr_word = packed_word;
      wr_tags = tags_r1;
    end
  end

  // Write report to the controller, registered a cycle ahead of the write. It is not masked by
  // the first cycle of a flush or by reset, which the controller handles itself.
  logic written_r;
  logic [CTX_W-1:0] written_ctx_r;
  logic written_last_r;
  logic three_nxt;
  logic two_nxt;
  logic one_nxt;

  assign three_nxt = i_tap.valid && beats == BEATS_W'(LLR_BEAT_N);
  assign two_nxt   = valid_r1 && beats_r1 == BEATS_W'(2);
  assign one_nxt   = valid_r2 && beats_r2 == BEATS_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      written_r <= 1'b0;
    end else begin
      written_r <= three_nxt || two_nxt || one_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (one_nxt) begin
      written_ctx_r  <= ctx_r2;
      written_last_r <= tags_r2.job_last;
    end else if (two_nxt) begin
      written_ctx_r  <= ctx_r1;
      written_last_r <= tags_r1.job_last;
    end else begin
      written_ctx_r  <= i_tap.ctx;
      written_last_r <= i_tap.job_last;
    end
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
  logic [OUTBUF_W-1:0] rd_word;
  logic [TAGS_W-1:0] rd_tags;

  lcw_ram_1r1w #(
      .DEPTH(OUTBUF_N),
      .WIDTH(OUTBUF_W)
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
  logic [BEAT_W-1:0] head_beat_r;
  logic head_cut_r;
  logic head_close_r;
  logic next_valid_r;
  group_t next_r;
  logic close_req_r;
  logic open_r;
  logic [TAG_W-1:0] open_tag_r;

  logic head_eog;
  logic head_last_beat;
  logic transfer;
  logic head_done;
  logic close_now;
  logic [QUEUE_W:0] queued;

  assign head_eog = beats_of(head_r.tags.count) == BEATS_W'(head_beat_r) + 1'b1;
  // A flush ends the head group after the beat on the bus
  assign head_last_beat = head_close_r || head_eog || head_cut_r || i_flush;
  // No reset term here, to keep the reset input off the credit return's path. Every register
  // that a transfer feeds is reset, and the controller ignores the return while in reset.
  assign transfer = head_valid_r && i_llr_tready;
  assign head_done = transfer && head_last_beat;
  assign queued = (QUEUE_W + 1)'(head_valid_r) + (QUEUE_W + 1)'(next_valid_r) +
      (QUEUE_W + 1)'(pend_r);

  // The read may count the head as gone in the cycle its last beat is taken. Without that, a
  // backlog of one-beat groups would leave a gap after every second group, and the output would
  // not catch up on free cycles as the controller's lag count assumes.
  assign rd_en = ready_r != '0 && queued - (QUEUE_W + 1)'(head_done) < (QUEUE_W + 1)'(QUEUE_W) &&
      !i_flush && !close_req_r;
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
      head_beat_r  <= '0;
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
      head_beat_r  <= '0;
    end else if (!head_valid_r || head_done) begin
      head_beat_r  <= '0;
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
        head_beat_r <= head_beat_r + 1'b1;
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
      used_nxt = used_r + CREDIT_W'(wr_en) - CREDIT_W'(head_done && !head_close_r);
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
  // The free count does not include it. We form it apart from the head's own update, from two
  // register terms and the two late inputs, to keep its path to the port short.
  logic return_last;
  logic return_group;

  assign return_group = head_valid_r && !head_close_r;
  assign return_last = return_group && (head_eog || head_cut_r);
  assign o_credit_return = i_llr_tready && (return_last || (return_group && i_flush));
  assign o_buf_free = free_r;

  // Stream
  always_comb begin
    // Nothing is presented while the reset is low
    o_llr_tvalid = head_valid_r && i_rst_n;
    // The third beat runs past the word, and reads zeros there
    o_llr_tdata  = LLR_DATA_W'(head_r.word >> (LLR_DATA_W * head_beat_r));
    for (int lane = 0; lane < int'(LLR_KEEP_W); lane++) begin
      o_llr_tkeep[lane] = int'(head_r.tags.count) > int'(head_beat_r) * int'(LLR_KEEP_W) + lane;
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

  // Every cycle in which a presented beat is not taken, for the controller's lag count
  logic stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_r <= 1'b0;
    end else begin
      stall_r <= o_llr_tvalid && !i_llr_tready;
    end
  end

  assign o_llr_stall = stall_r;

`ifndef SYNTHESIS
  // A valid slot names one of the contexts
  a_tap_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tap.valid |-> 32'(i_tap.ctx) < CTX_N);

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
  a_return_is_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_credit_return == (head_done && !head_close_r));

  a_used_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= CREDIT_W'(OUTBUF_N));

  a_ready_within_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r <= used_r);

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queued <= (QUEUE_W + 1)'(QUEUE_W));

  // The write report and free count match the buffer
  logic [CTX_W-1:0] ctx_r3;

  always_ff @(posedge i_clk) begin
    ctx_r3 <= ctx_r2;
  end

  a_written_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_grp_written == wr_en &&
    (!wr_en || (o_grp_written_ctx == (wr_one ? ctx_r3 : wr_two ? ctx_r2 : ctx_r1) &&
    o_grp_written_last == wr_tags.job_last)));

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r == CREDIT_W'(OUTBUF_N) - used_r);

  // Credits: a write needs a free entry, a return needs a used one
  a_write_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en |-> used_r < CREDIT_W'(OUTBUF_N));

  a_return_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_credit_return |-> used_r != '0);

  // Groups come at least a slot apart, so the three write points never meet
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({wr_three, wr_two, wr_one}));

  // The stall report follows the stream a cycle later
  a_stall_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_llr_tvalid && !i_llr_tready |=> o_llr_stall);

  a_stall_only_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_llr_tvalid && i_llr_tready |=> !o_llr_stall);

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
    wr_en |-> !flush_past_r[1] && !(!wr_three && flush_past_r[2]) && !(wr_one && flush_past_r[3]));
`endif

endmodule
