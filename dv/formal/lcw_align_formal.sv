// Proof harness of the input aligner's framing
// The assumptions describe the sources, the controller, the QR unit and the rotation unit around
// lcw_align, with jobs of at most MAX_RES REs in groups of at most MAX_GROUP, at two, four or eight
// antennas. Jobs are numbered in
// commit order, and one free record position (i_watch) stands for every record: the REs paired
// with it must belong to the job and group it was sent for. Every check is a clocked property of
// one expression, so the proof tool and the simulators read the same text. While i_apr_rules is
// set, the prior source keeps the framing rules and marks each group with its RE index and job
// tag, which lets the properties follow every group to its RE.
module lcw_align_formal
  import lcw_pkg::*;
#(
    parameter int unsigned MAX_RES   = 4,
    parameter int unsigned MAX_GROUP = 2,
    parameter int unsigned MAX_JOBS  = 2,
    parameter int unsigned CH_WAIT   = 2 * MAX_JOBS * MAX_RES + 16,
    parameter int unsigned RX_WAIT   = 12,
    parameter int unsigned APR_WAIT  = 8,
    parameter int unsigned FLUSH_LEN = FLUSH_CYCLES
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_flush,
    input logic                       i_rx_tvalid,
    input logic      [ RX_DATA_W-1:0] i_rx_tdata,
    input logic      [ RX_USER_W-1:0] i_rx_tuser,
    input logic                       i_rx_tlast,
    input logic                       i_ch_tvalid,
    input logic      [ CH_DATA_W-1:0] i_ch_tdata,
    input logic      [ CH_USER_W-1:0] i_ch_tuser,
    input logic                       i_ch_tlast,
    input logic                       i_apr_tvalid,
    input logic      [APR_DATA_W-1:0] i_apr_tdata,
    input logic      [APR_USER_W-1:0] i_apr_tuser,
    input logic                       i_apr_tlast,
    input logic                       i_apr_rules,
    input lcw_desc_t [     CTX_N-1:0] i_ctx,
    input logic                       i_alloc_valid,
    input logic      [     CTX_W-1:0] i_alloc_ctx,
    input logic                       i_retire,
    input logic      [     CTX_W-1:0] i_retire_ctx,
    input logic                       i_grp_ready,
    input logic      [ REC_PTR_W-1:0] i_rec_loaded,
    input logic      [LLR_BEAT_N-1:0] i_credit_ok,
    input logic      [ REC_PTR_W-1:0] i_watch
);

  // Commit numbers wrap at more than twice the contexts, so that the order of two held jobs
  // follows from their difference
  localparam int unsigned JOB_ID_W = $clog2(2 * CTX_N);
  localparam int unsigned COUNT_W = $clog2(MAX_RES + 1) + 1;
  localparam int unsigned WAIT_W = 10;
  localparam int unsigned FLUSH_W = $clog2(FLUSH_LEN + 1);
  localparam int unsigned REC_BUFFERS = 3;
  localparam int unsigned Y_DELAY = OFS_ROT - 1;

  logic                                rx_tready;
  logic                                ch_tready;
  logic                                apr_tready;
  lcw_apr_grp_t                        adm_apr;
  logic                                grp_valid;
  lcw_grp_t                            grp;
  logic                                rec_skip;
  lcw_slot_t                           adm;
  lcw_y_t       [ANT_N-1:0][DIM_N-1:0] adm_y;
  logic         [ERR_N-1:0]            err_set;
  logic         [TAG_W-1:0]            err_tag;
  logic         [CTX_N-1:0]            active_r;

  lcw_align u_align (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_rx_tvalid  (i_rx_tvalid),
      .o_rx_tready  (rx_tready),
      .i_rx_tdata   (i_rx_tdata),
      .i_rx_tuser   (i_rx_tuser),
      .i_rx_tlast   (i_rx_tlast),
      .i_ch_tvalid  (i_ch_tvalid),
      .o_ch_tready  (ch_tready),
      .i_ch_tdata   (i_ch_tdata),
      .i_ch_tuser   (i_ch_tuser),
      .i_ch_tlast   (i_ch_tlast),
      .i_apr_tvalid (i_apr_tvalid),
      .o_apr_tready (apr_tready),
      .i_apr_tdata  (i_apr_tdata),
      .i_apr_tuser  (i_apr_tuser),
      .i_apr_tlast  (i_apr_tlast),
      .i_ctx        (i_ctx),
      .i_ctx_active (active_r),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc_ctx  (i_alloc_ctx),
      .o_grp_valid  (grp_valid),
      .i_grp_ready  (i_grp_ready),
      .o_grp        (grp),
      .i_rec_loaded (i_rec_loaded),
      .o_rec_skip   (rec_skip),
      .i_credit_ok  (i_credit_ok),
      .o_adm        (adm),
      .o_adm_y      (adm_y),
      .o_adm_apr    (adm_apr),
      .o_err_set    (err_set),
      .o_err_tag    (err_tag)
  );

  // Descriptor fields the framing reads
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
  } ctx_view_t;

  function automatic logic descriptor_ok(ctx_view_t desc);
    logic ok;
    ok = desc.re_count != '0 && desc.re_count <= RE_W'(MAX_RES) && desc.group_size != '0 &&
        desc.group_size <= GS_W'(MAX_GROUP) && !(desc.ant2 && desc.rank_m1 > 2'd1) &&
        !(desc.ant2 && desc.ant8);
    for (int l = 0; l < LAYER_N; l++) begin
      ok = ok && desc.mods[l] <= MOD_QAM1024;
    end
    case (desc.mode)
      MODE_SU:   return ok;
      MODE_MU:   return ok && desc.rank_m1 != '0 && desc.wanted <= desc.rank_m1;
      MODE_SFBC: return ok && desc.rank_m1 == 2'd1 && !desc.group_size[0] && !desc.re_count[0];
      default:   return 1'b0;
    endcase
  endfunction

  function automatic logic [COUNT_W-1:0] group_count(ctx_view_t desc);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int re = 0; re < MAX_RES; re++) begin
      if (RE_W'(re) < desc.re_count && (re == 0 || GS_W'(re) % desc.group_size == '0)) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  ctx_view_t [CTX_N-1:0] ctx_view;
  ctx_view_t [CTX_N-1:0] ctx_view_r;

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      ctx_view[c] = '{
          apr: i_ctx[c].apr,
          mode: i_ctx[c].mode,
          rank_m1: i_ctx[c].rank_m1,
          ant2: i_ctx[c].ant2,
          ant8: i_ctx[c].ant8,
          wanted: i_ctx[c].wanted,
          mods: i_ctx[c].mods,
          tag: i_ctx[c].tag,
          re_count: i_ctx[c].re_count,
          group_size: i_ctx[c].group_size
      };
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_view_r <= ctx_view;
  end

  // The proof starts in reset, and every reset lasts two cycles or more
  /* verilator lint_off PROCASSINIT */
  logic       started_r = 1'b0;
  logic [1:0] rst_n_hist_r = 2'b11;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    rst_n_hist_r <= {rst_n_hist_r[0], i_rst_n};
  end

  logic after_reset;
  assign after_reset = i_rst_n && !rst_n_hist_r[0];

  // Flush windows of FLUSH_LEN cycles, at least one cycle apart
  logic               flush_r;
  logic               flush_start;
  logic [FLUSH_W-1:0] flush_left_r;

  assign flush_start = i_rst_n && i_flush && !flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
      flush_left_r <= '0;
    end else begin
      flush_r <= i_flush;
      if (flush_start) begin
        flush_left_r <= FLUSH_W'(FLUSH_LEN - 1);
      end else if (flush_left_r != '0) begin
        flush_left_r <= flush_left_r - 1'b1;
      end
    end
  end

  // Handshakes
  logic rx_take;
  logic ch_take;
  logic apr_take;
  logic grp_take;
  logic clear;

  assign rx_take  = i_rst_n && i_rx_tvalid && rx_tready;
  assign ch_take  = i_rst_n && i_ch_tvalid && ch_tready;
  assign apr_take = i_rst_n && i_apr_tvalid && apr_tready;
  assign grp_take = i_rst_n && grp_valid && i_grp_ready;
  assign clear    = !i_rst_n || i_flush;

  // Record counts
  logic [REC_PTR_W-1:0] sent_r;
  logic [REC_PTR_W-1:0] loaded_r;
  logic [REC_PTR_W-1:0] released_r;
  logic [          1:0] release_count;

  assign release_count = 2'(adm.valid && adm.rec_last) + 2'(rec_skip);

  // A skip may name a record not loaded yet. The rotation unit then frees it as it loads it, so
  // the buffers hold nothing while the releases run ahead.
  logic [REC_PTR_W-1:0] releases_ahead;
  logic [REC_PTR_W-1:0] buffers_held;

  assign releases_ahead = REC_PTR_W'(released_r - loaded_r);
  assign buffers_held = (releases_ahead != '0 && releases_ahead <= REC_PTR_W'(REC_N)) ? '0 :
      REC_PTR_W'(loaded_r - released_r);

  // Jobs in commit order: their number, whether the context holds one, whether each input still
  // waits for its start, and whether its last RE was admitted
  logic [JOB_ID_W-1:0]                job_next_r;
  logic [   CTX_N-1:0][ JOB_ID_W-1:0] job_r;
  logic [   CTX_N-1:0]                rx_queued_r;
  logic [   CTX_N-1:0]                ch_queued_r;
  logic [   CTX_N-1:0]                apr_queued_r;
  logic [   CTX_N-1:0]                ended_r;
  logic [   CTX_N-1:0][  COUNT_W-1:0] groups_r;
  logic [   CTX_N-1:0][  COUNT_W-1:0] next_re_r;
  logic [   CTX_N-1:0][REC_PTR_W-1:0] first_rec_r;
  logic [   CTX_N-1:0]                alloc_lower;

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      alloc_lower[c] = 1'b0;
      for (int lower = 0; lower < c; lower++) begin
        if (!active_r[lower]) begin
          alloc_lower[c] = 1'b1;
        end
      end
    end
  end

  // Older of two queued jobs, by commit number
  function automatic logic older(logic [JOB_ID_W-1:0] first, logic [JOB_ID_W-1:0] second);
    return JOB_ID_W'(second - first) != '0 && JOB_ID_W'(second - first) <= JOB_ID_W'(CTX_N);
  endfunction

  // Queued contexts whose tag a start beat carries, and the oldest queued job of an input
  function automatic logic [CTX_N-1:0] tag_hits(logic [CTX_N-1:0] queued, logic [TAG_W-1:0] tag,
                                                ctx_view_t [CTX_N-1:0] view);
    logic [CTX_N-1:0] hits;
    for (int c = 0; c < CTX_N; c++) begin
      hits[c] = queued[c] && view[c].tag == tag;
    end
    return hits;
  endfunction

  function automatic logic [CTX_N-1:0] oldest(logic [CTX_N-1:0] queued,
                                              logic [CTX_N-1:0][JOB_ID_W-1:0] jobs);
    logic [CTX_N-1:0] first;
    for (int c = 0; c < CTX_N; c++) begin
      first[c] = queued[c];
      for (int other = 0; other < CTX_N; other++) begin
        if (queued[other] && other != c && older(jobs[other], jobs[c])) begin
          first[c] = 1'b0;
        end
      end
    end
    return first;
  endfunction

  // A start beat taken for a queued job starts it and drops every job queued before it
  function automatic logic [CTX_N-1:0] after_start(logic [CTX_N-1:0] queued, logic [CTX_N-1:0] hits,
                                                   logic [CTX_N-1:0][JOB_ID_W-1:0] jobs);
    logic [CTX_N-1:0] left;
    left = queued;
    for (int c = 0; c < CTX_N; c++) begin
      if (hits[c]) begin
        for (int other = 0; other < CTX_N; other++) begin
          if (!older(jobs[c], jobs[other])) begin
            left[other] = 1'b0;
          end
        end
      end
    end
    return left;
  endfunction

  logic             rx_start;
  logic             ch_start;
  logic [TAG_W-1:0] rx_tag;
  logic [TAG_W-1:0] ch_tag;
  logic [CTX_N-1:0] rx_hits;
  logic [CTX_N-1:0] ch_hits;
  logic [CTX_N-1:0] rx_head;
  logic             apr_start;
  logic [TAG_W-1:0] apr_tag;
  logic [CTX_N-1:0] apr_hits;
  logic [CTX_N-1:0] apr_head;

  assign rx_start = i_rx_tuser[RX_USER_START];
  assign ch_start = i_ch_tuser[CH_USER_START];
  assign rx_tag = i_rx_tuser[RX_USER_TAG+:TAG_W];
  assign ch_tag = i_ch_tuser[CH_USER_TAG+:TAG_W];
  assign rx_hits = tag_hits(rx_queued_r, rx_tag, ctx_view);
  assign ch_hits = tag_hits(ch_queued_r, ch_tag, ctx_view);
  assign rx_head = oldest(rx_queued_r, job_r);
  assign apr_start = i_apr_tuser[APR_USER_START];
  assign apr_tag = i_apr_tuser[APR_USER_TAG+:TAG_W];
  assign apr_hits = tag_hits(apr_queued_r, apr_tag, ctx_view);
  assign apr_head = oldest(apr_queued_r, job_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_next_r <= '0;
    end else if (i_alloc_valid) begin
      job_next_r <= job_next_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      active_r     <= '0;
      rx_queued_r  <= '0;
      ch_queued_r  <= '0;
      apr_queued_r <= '0;
      ended_r      <= '0;
    end else begin
      if (rx_take && rx_start) begin
        rx_queued_r <= after_start(rx_queued_r, rx_hits, job_r);
      end
      if (ch_take && ch_start) begin
        ch_queued_r <= after_start(ch_queued_r, ch_hits, job_r);
      end
      if (apr_take && apr_start) begin
        apr_queued_r <= after_start(apr_queued_r, apr_hits, job_r);
      end
      if (adm.valid && adm.job_last) begin
        ended_r[adm.ctx] <= 1'b1;
      end
      if (i_retire) begin
        active_r[i_retire_ctx] <= 1'b0;
      end
      if (i_alloc_valid) begin
        active_r[i_alloc_ctx]     <= 1'b1;
        rx_queued_r[i_alloc_ctx]  <= 1'b1;
        ch_queued_r[i_alloc_ctx]  <= 1'b1;
        apr_queued_r[i_alloc_ctx] <= ctx_view[i_alloc_ctx].apr;
        ended_r[i_alloc_ctx]      <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CTX_N; c++) begin
      if (i_alloc_valid && i_alloc_ctx == CTX_W'(c)) begin
        job_r[c]     <= job_next_r;
        groups_r[c]  <= '0;
        next_re_r[c] <= '0;
      end else begin
        if (grp_take && grp.ctx == CTX_W'(c)) begin
          groups_r[c] <= groups_r[c] + 1'b1;
          if (groups_r[c] == '0) begin
            first_rec_r[c] <= sent_r;
          end
        end
        if (adm.valid && adm.ctx == CTX_W'(c)) begin
          next_re_r[c] <= COUNT_W'(adm.re_index + 1'b1);
        end
      end
    end
  end

  // Records: sent to the QR unit, loaded by the rotation unit into its three buffers, and
  // released by the last RE of their group or a skip
  always_ff @(posedge i_clk) begin
    if (clear) begin
      sent_r     <= '0;
      loaded_r   <= '0;
      released_r <= '0;
    end else begin
      sent_r     <= sent_r + REC_PTR_W'(grp_take);
      loaded_r   <= i_rec_loaded;
      released_r <= released_r + REC_PTR_W'(release_count);
    end
  end

  // The watched record
  logic                 watch_valid_r;
  logic [    CTX_W-1:0] watch_ctx_r;
  logic [ JOB_ID_W-1:0] watch_job_r;
  logic [  COUNT_W-1:0] watch_group_r;
  logic [REC_PTR_W-1:0] watch_r;
  logic                 watch_re;
  logic [     RE_W-1:0] group_first_re;
  logic [     RE_W-1:0] group_end_re;

  assign watch_re = adm.valid && !adm.fill && adm.rec == i_watch && watch_valid_r;
  assign group_first_re = RE_W'(watch_group_r) * RE_W'(ctx_view[watch_ctx_r].group_size);
  assign group_end_re = group_first_re + RE_W'(ctx_view[watch_ctx_r].group_size);

  always_ff @(posedge i_clk) begin
    watch_r <= i_watch;
    if (clear) begin
      watch_valid_r <= 1'b0;
    end else if (grp_take && sent_r == i_watch) begin
      watch_valid_r <= 1'b1;
      watch_ctx_r   <= grp.ctx;
      watch_job_r   <= job_r[grp.ctx];
      watch_group_r <= groups_r[grp.ctx];
    end else if (REC_PTR_W'(i_watch - released_r) < REC_PTR_W'(release_count)) begin
      watch_valid_r <= 1'b0;
    end
  end

  // Prior source position under the rules: the job in progress, its beats left, the beat of the
  // group and the RE. Groups complete per context count the REs whose prior group is in.
  logic                          apr_in_job_r;
  logic [CTX_W-1:0]              apr_ctx_r;
  logic [      8:0]              apr_left_r;
  logic [      1:0]              apr_beat_r;
  logic [ RE_W-1:0]              apr_re_r;
  logic [CTX_N-1:0][COUNT_W-1:0] apr_done_r;
  logic [CTX_N-1:0][COUNT_W-1:0] apr_done_seen_r;
  logic [CTX_W-1:0]              apr_head_ctx;
  logic [CTX_W-1:0]              apr_beat_ctx;
  logic [      1:0]              apr_group_beats;
  logic [      8:0]              apr_job_beats;
  logic                          apr_group_end;

  always_comb begin
    apr_head_ctx = '0;
    for (int c = 0; c < CTX_N; c++) begin
      if (apr_head[c]) begin
        apr_head_ctx = CTX_W'(c);
      end
    end
  end

  assign apr_beat_ctx = apr_in_job_r ? apr_ctx_r : apr_head_ctx;
  assign apr_group_beats = job_beats(i_ctx[apr_beat_ctx]);
  assign apr_job_beats = 9'(apr_group_beats) * 9'(i_ctx[apr_beat_ctx].re_count);
  assign apr_group_end = (apr_in_job_r ? apr_beat_r : 2'd0) == apr_group_beats - 1'b1;

  always_ff @(posedge i_clk) begin
    apr_done_seen_r <= apr_done_r;
    if (clear) begin
      apr_in_job_r <= 1'b0;
      apr_beat_r   <= '0;
      apr_re_r     <= '0;
      apr_left_r   <= '0;
    end else if (apr_take && i_apr_rules) begin
      apr_ctx_r    <= apr_beat_ctx;
      apr_in_job_r <= !i_apr_tlast;
      apr_left_r   <= (apr_in_job_r ? apr_left_r : apr_job_beats) - 1'b1;
      apr_beat_r   <= apr_group_end ? '0 : (apr_in_job_r ? apr_beat_r : '0) + 1'b1;
      if (!apr_in_job_r) begin
        apr_re_r <= RE_W'(apr_group_end);
      end else if (apr_group_end) begin
        apr_re_r <= apr_re_r + 1'b1;
      end
    end
    for (int c = 0; c < CTX_N; c++) begin
      if (clear || (i_alloc_valid && i_alloc_ctx == CTX_W'(c))) begin
        apr_done_r[c] <= '0;
      end else if (apr_take && i_apr_rules && apr_group_end && apr_beat_ctx == CTX_W'(c)) begin
        apr_done_r[c] <= apr_done_r[c] + 1'b1;
      end
    end
  end

  // Prior groups in the aligner whose RE is not yet admitted
  logic [COUNT_W+3:0] apr_pending;

  always_comb begin
    apr_pending = '0;
    for (int c = 0; c < CTX_N; c++) begin
      if (active_r[c] && !ended_r[c] && ctx_view[c].apr) begin
        apr_pending = apr_pending + (COUNT_W + 4)'(apr_done_r[c] - next_re_r[c]);
      end
    end
  end

  // Waits of a prior beat under the rules, counted while fewer than three groups are pending
  logic [WAIT_W-1:0] apr_wait_r;

  always_ff @(posedge i_clk) begin
    if (clear || !i_apr_tvalid || apr_take || !i_apr_rules) begin
      apr_wait_r <= '0;
    end else if (apr_pending < (COUNT_W + 4)'(APR_BUF_GROUPS) && apr_wait_r != '1) begin
      apr_wait_r <= apr_wait_r + 1'b1;
    end
  end

  // Waits of a start beat that carries a queued job's tag, counted in the cycles in which the QR
  // unit is ready (channel input), or the head job's first record is loaded and a credit is
  // there (RX input)
  logic [WAIT_W-1:0] ch_wait_r;
  logic [WAIT_W-1:0] rx_wait_r;
  logic              rx_ready_to_start;
  logic [ CTX_W-1:0] rx_head_ctx;

  always_comb begin
    rx_head_ctx = '0;
    for (int c = 0; c < CTX_N; c++) begin
      if (rx_head[c]) begin
        rx_head_ctx = CTX_W'(c);
      end
    end
  end

  // The head job's first record is loaded, and credits and the context are there
  assign rx_ready_to_start = (rx_hits & rx_head) != '0 && groups_r[rx_head_ctx] != '0 &&
      (!ctx_view[rx_head_ctx].apr || (i_apr_rules && apr_done_seen_r[rx_head_ctx] != '0)) &&
      REC_PTR_W'(loaded_r - first_rec_r[rx_head_ctx]) != '0 &&
      REC_PTR_W'(loaded_r - first_rec_r[rx_head_ctx]) <= REC_PTR_W'(REC_N) && i_credit_ok == '1;

  always_ff @(posedge i_clk) begin
    if (clear || !i_ch_tvalid || !ch_start || ch_hits == '0 || ch_take) begin
      ch_wait_r <= '0;
    end else if (i_grp_ready && ch_wait_r != '1) begin
      ch_wait_r <= ch_wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear || !i_rx_tvalid || !rx_start || (rx_hits & rx_head) == '0 || rx_take) begin
      rx_wait_r <= '0;
    end else if (rx_ready_to_start && rx_wait_r != '1) begin
      rx_wait_r <= rx_wait_r + 1'b1;
    end
  end

  // Stream beats, for the hold rules
  logic                  rx_stall_r;
  logic                  ch_stall_r;
  logic                  apr_stall_r;
  logic                  apr_rules_r;
  logic [APR_DATA_W-1:0] apr_tdata_r;
  logic [APR_USER_W-1:0] apr_tuser_r;
  logic                  apr_tlast_r;
  logic [ RX_DATA_W-1:0] rx_tdata_r;
  logic [ RX_USER_W-1:0] rx_tuser_r;
  logic                  rx_tlast_r;
  logic [ CH_DATA_W-1:0] ch_tdata_r;
  logic [ CH_USER_W-1:0] ch_tuser_r;
  logic                  ch_tlast_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_stall_r  <= 1'b0;
      ch_stall_r  <= 1'b0;
      apr_stall_r <= 1'b0;
    end else begin
      rx_stall_r  <= i_rx_tvalid && !rx_tready;
      ch_stall_r  <= i_ch_tvalid && !ch_tready;
      apr_stall_r <= i_apr_tvalid && !apr_tready;
    end
    apr_rules_r <= i_apr_rules;
    apr_tdata_r <= i_apr_tdata;
    apr_tuser_r <= i_apr_tuser;
    apr_tlast_r <= i_apr_tlast;
    rx_tdata_r  <= i_rx_tdata;
    rx_tuser_r  <= i_rx_tuser;
    rx_tlast_r  <= i_rx_tlast;
    ch_tdata_r  <= i_ch_tdata;
    ch_tuser_r  <= i_ch_tuser;
    ch_tlast_r  <= i_ch_tlast;
  end

  // The last two RX beats taken, and the admission record and expected vector
  // followed to the cycle the vector leaves
  typedef struct packed {
    logic [RX_DATA_W-1:0] data;
    logic [RX_USER_W-1:0] user;
    logic                 last;
  } rx_beat_t;

  rx_beat_t [1:0] taken_r;
  logic [2:0] take_hist_r;
  lcw_slot_t [Y_DELAY-1:0] adm_hist_r;
  lcw_y_t [Y_DELAY-1:0][ANT_N-1:0][DIM_N-1:0] y_expect_r;
  lcw_y_t [ANT_N-1:0][DIM_N-1:0] y_expect;
  logic pair_re;
  logic first_ok;
  logic second_ok;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      take_hist_r <= '0;
    end else begin
      take_hist_r <= {take_hist_r[1:0], rx_take};
    end
    if (rx_take) begin
      taken_r <= {taken_r[0], rx_beat_t'({i_rx_tdata, i_rx_tuser, i_rx_tlast})};
    end
  end

  assign pair_re = adm.valid && !adm.fill && ctx_view[adm.ctx].ant8;
  assign first_ok = (taken_r[1].user[RX_USER_START] || !taken_r[1].user[RX_USER_HALF]) &&
      !taken_r[1].last;
  assign second_ok = !taken_r[0].user[RX_USER_START] && taken_r[0].user[RX_USER_HALF];

  always_comb begin
    y_expect = '0;
    if (adm.valid && !adm.fill) begin
      y_expect[BEAT_ANT_N-1:0] = ctx_view[adm.ctx].ant8 ? taken_r[1].data : taken_r[0].data;
      if (ctx_view[adm.ctx].ant8) begin
        y_expect[ANT_N-1:BEAT_ANT_N] = taken_r[0].data;
      end
      if (ctx_view[adm.ctx].ant2) begin
        y_expect[ANT_N-1:2] = '0;
      end
    end
  end

  // Prior flag and tag of each admitted RE's job, kept since its context may be reused before the
  // vector leaves
  logic [Y_DELAY-1:0]            apr_hist_r;
  logic [Y_DELAY-1:0][TAG_W-1:0] tag_hist_r;

  always_ff @(posedge i_clk) begin
    adm_hist_r <= {adm_hist_r[Y_DELAY-2:0], clear ? '0 : adm};
    apr_hist_r <= {apr_hist_r[Y_DELAY-2:0], ctx_view[adm.ctx].apr};
    tag_hist_r <= {tag_hist_r[Y_DELAY-2:0], ctx_view[adm.ctx].tag};
    y_expect_r <= {y_expect_r[Y_DELAY-2:0], y_expect};
  end

  // Environment
  m_start_in_reset :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  m_reset_length :
  assume property (@(posedge i_clk) !(i_rst_n && !rst_n_hist_r[0] && rst_n_hist_r[1]));

  m_flush_length :
  assume property (@(posedge i_clk) !i_rst_n || i_flush == (flush_left_r != '0 || flush_start));

  m_flush_after_reset :
  assume property (@(posedge i_clk) !i_flush || !after_reset);

  m_rx_quiet_in_reset :
  assume property (@(posedge i_clk) i_rst_n || !i_rx_tvalid);

  m_ch_quiet_in_reset :
  assume property (@(posedge i_clk) i_rst_n || !i_ch_tvalid);

  m_apr_quiet_in_reset :
  assume property (@(posedge i_clk) i_rst_n || !i_apr_tvalid);

  m_apr_held :
  assume property (@(posedge i_clk) !i_rst_n || !apr_stall_r ||
    (i_apr_tvalid && i_apr_tdata == apr_tdata_r && i_apr_tuser == apr_tuser_r &&
     i_apr_tlast == apr_tlast_r));

  // The rules are chosen in reset
  m_apr_rules_held :
  assume property (@(posedge i_clk) !i_rst_n || !started_r || i_apr_rules == apr_rules_r);

  // Under the rules a beat starts the oldest queued prior job, or continues the job in progress
  // with TLAST on its last beat, and a group's first beat carries its RE index and job tag
  m_apr_rules_start :
  assume property (@(posedge i_clk) !i_apr_rules || !i_apr_tvalid || apr_in_job_r ||
    (apr_start && (apr_hits & apr_head) != '0 && i_apr_tlast == (apr_job_beats == 9'd1) &&
     i_apr_tdata[15:0] == {ctx_view[apr_head_ctx].tag, 8'h00}));

  m_apr_rules_body :
  assume property (@(posedge i_clk) !i_apr_rules || !i_apr_tvalid || !apr_in_job_r ||
    (!apr_start && i_apr_tlast == (apr_left_r == 9'd1) &&
     (apr_beat_r != '0 || i_apr_tdata[15:0] == {ctx_view[apr_ctx_r].tag, apr_re_r[7:0]})));

  m_rx_held :
  assume property (@(posedge i_clk) !i_rst_n || !rx_stall_r ||
    (i_rx_tvalid && i_rx_tdata == rx_tdata_r && i_rx_tuser == rx_tuser_r && i_rx_tlast == rx_tlast_r));

  m_ch_held :
  assume property (@(posedge i_clk) !i_rst_n || !ch_stall_r ||
    (i_ch_tvalid && i_ch_tdata == ch_tdata_r && i_ch_tuser == ch_tuser_r && i_ch_tlast == ch_tlast_r));

  // The controller's context numbers name contexts, and a new job takes the lowest free one
  m_alloc_lowest_free :
  assume property (@(posedge i_clk) !i_alloc_valid ||
    (i_rst_n && !i_flush && 32'(i_alloc_ctx) < CTX_N && !active_r[i_alloc_ctx] &&
     !alloc_lower[i_alloc_ctx]));

  m_alloc_limit :
  assume property (@(posedge i_clk) !i_alloc_valid || $countones(active_r) < MAX_JOBS);

  m_alloc_descriptor :
  assume property (@(posedge i_clk) !i_alloc_valid || descriptor_ok(ctx_view[i_alloc_ctx]));

  // Tags of the jobs held are distinct, so that a start beat names one job
  m_alloc_tag :
  assume property (@(posedge i_clk) !i_alloc_valid || tag_hits(
      active_r, ctx_view[i_alloc_ctx].tag, ctx_view
  ) == '0);

  // A context is retired once its job's last RE was admitted and every one of its groups was
  // sent. Reuse of a context while the channel receiver still owes groups of its old job is left
  // out, because a group names its job only by context.
  m_retire_ended :
  assume property (@(posedge i_clk) !i_retire ||
    (i_rst_n && !i_flush && 32'(i_retire_ctx) < CTX_N && active_r[i_retire_ctx] &&
     ended_r[i_retire_ctx] && !apr_queued_r[i_retire_ctx] &&
     !(apr_in_job_r && apr_ctx_r == i_retire_ctx) &&
     groups_r[i_retire_ctx] == group_count(
      ctx_view[i_retire_ctx]
  )));

  for (genvar c = 0; c < CTX_N; c++) begin : g_context_held
    m_context_held :
    assume property (@(posedge i_clk)
      !i_rst_n || !started_r || i_flush || !active_r[c] || ctx_view[c] == ctx_view_r[c]);
  end

  m_loaded_count :
  assume property (@(posedge i_clk) clear || i_rec_loaded == loaded_r ||
    (i_rec_loaded == loaded_r + 1'b1 && loaded_r != sent_r &&
     buffers_held < REC_PTR_W'(REC_BUFFERS)));

  m_loaded_clear :
  assume property (@(posedge i_clk) !clear || i_rec_loaded == '0);

  m_credit_nested :
  assume property (@(posedge i_clk) ((i_credit_ok >> 1) & ~i_credit_ok) == '0);

  m_watch_held :
  assume property (@(posedge i_clk) !i_rst_n || !watch_valid_r || i_watch == watch_r);

  // No transfer in reset, in the cycle after it, or during a flush
  a_rx_closed :
  assert property (@(posedge i_clk) !rx_tready || (i_rst_n && !after_reset && !i_flush));

  a_ch_closed :
  assert property (@(posedge i_clk) !ch_tready || (i_rst_n && !after_reset && !i_flush));

  a_apr_closed :
  assert property (@(posedge i_clk) !apr_tready || (i_rst_n && !after_reset && !i_flush));

  // Every RE of a prior job leaves with its own prior group under the rules, and every other RE,
  // a fill included, with zero priors
  a_apr_group :
  assert property (@(posedge i_clk) clear || !adm_hist_r[Y_DELAY-1].valid ||
    adm_hist_r[Y_DELAY-1].fill || !apr_hist_r[Y_DELAY-1] || !i_apr_rules ||
    (adm_apr[0] == adm_hist_r[Y_DELAY-1].re_index[7:0] && adm_apr[1] == tag_hist_r[Y_DELAY-1]));

  a_apr_zero :
  assert property (@(posedge i_clk) clear || !adm_hist_r[Y_DELAY-1].valid ||
    !(adm_hist_r[Y_DELAY-1].fill || !apr_hist_r[Y_DELAY-1]) || adm_apr == '0);

  // No prior error under the rules
  a_apr_no_error :
  assert property (@(posedge i_clk) clear || !i_apr_rules ||
    err_set[ERR_APR_CUT:ERR_APR_SHORT] == '0);

  // A prior beat under the rules is taken within its bound while fewer than three groups wait
  a_apr_taken :
  assert property (@(posedge i_clk) !i_rst_n || apr_wait_r < WAIT_W'(APR_WAIT));

  // Groups go to jobs that hold a context, no more than the job's count
  a_group_job :
  assert property (@(posedge i_clk) clear || !grp_take ||
    (32'(grp.ctx) < CTX_N && active_r[grp.ctx]));

  a_group_count :
  assert property (@(posedge i_clk) clear || !grp_take || groups_r[grp.ctx] < group_count(
      ctx_view[grp.ctx]
  ));

  // REs go to jobs that hold a context, in order, within the count, and none after the last
  a_re_job :
  assert property (@(posedge i_clk) clear || !adm.valid ||
    (32'(adm.ctx) < CTX_N && active_r[adm.ctx] && !ended_r[adm.ctx]));

  a_re_order :
  assert property (@(posedge i_clk) clear || !adm.valid || adm.re_index == RE_W'(next_re_r[adm.ctx]));

  a_re_count :
  assert property (@(posedge i_clk) clear || !adm.valid ||
    adm.re_index < ctx_view[adm.ctx].re_count);

  a_re_last :
  assert property (@(posedge i_clk) clear || !adm.valid || adm.job_last ||
    adm.re_index + 1'b1 < ctx_view[adm.ctx].re_count);

  // Every RE is paired with a record of its own job and group
  a_pair_job :
  assert property (@(posedge i_clk) clear || !watch_re ||
    (adm.ctx == watch_ctx_r && job_r[adm.ctx] == watch_job_r));

  a_pair_group :
  assert property (@(posedge i_clk) clear || !watch_re ||
    (adm.re_index >= group_first_re && adm.re_index < group_end_re));

  a_pair_loaded :
  assert property (@(posedge i_clk) clear || !adm.valid || adm.fill ||
    (REC_PTR_W'(loaded_r - adm.rec) != '0 && REC_PTR_W'(loaded_r - adm.rec) <= REC_PTR_W'(REC_BUFFERS)));

  // An eight-antenna RE is a first beat and a second beat with the half flag, and the second
  // beat's handshake is the admission
  a_pair_taken :
  assert property (@(posedge i_clk) clear || !pair_re || take_hist_r[0]);

  a_pair_flags :
  assert property (@(posedge i_clk) clear || !pair_re || (first_ok && second_ok));

  // Every admitted vector is the beats it was taken from, zero in unused antennas and for fills
  a_pair_data :
  assert property (@(posedge i_clk) clear || !adm_hist_r[Y_DELAY-1].valid ||
    adm_y == y_expect_r[Y_DELAY-1]);

  // RX_HALF comes only with the fill that ends an eight-antenna job
  a_half_fill :
  assert property (@(posedge i_clk) clear || !err_set[ERR_RX_HALF] ||
    (adm.valid && adm.fill && adm.job_last && ctx_view[adm.ctx].ant8));

  // At most two beats every three cycles
  a_rx_rate :
  assert property (@(posedge i_clk) clear || !(rx_take && take_hist_r[0] && take_hist_r[1]));

  // A start beat of a queued job is taken within its bound. On the channel input that is two
  // ready cycles for every group the jobs held may still be owed, plus 16.
  a_ch_start_taken :
  assert property (@(posedge i_clk) !i_rst_n || ch_wait_r < WAIT_W'(CH_WAIT));

  a_rx_start_taken :
  assert property (@(posedge i_clk) !i_rst_n || rx_wait_r < WAIT_W'(RX_WAIT));

  // Reachability
  c_watched_pair :
  cover property (@(posedge i_clk) i_rst_n && watch_re && adm.job_last);

  c_second_group :
  cover property (@(posedge i_clk) i_rst_n && watch_re && watch_group_r != '0);

  c_pair :
  cover property (@(posedge i_clk) i_rst_n && pair_re && adm.job_last);

  c_pair_second_job :
  cover property (@(posedge i_clk) i_rst_n && pair_re && job_r[adm.ctx] != '0);

  c_half_error :
  cover property (@(posedge i_clk) i_rst_n && err_set[ERR_RX_HALF]);

  c_apr_group :
  cover property (@(posedge i_clk) i_rst_n && adm_hist_r[Y_DELAY-1].valid &&
    !adm_hist_r[Y_DELAY-1].fill && apr_hist_r[Y_DELAY-1] && i_apr_rules &&
    adm_hist_r[Y_DELAY-1].re_index != '0);

  c_apr_error :
  cover property (@(posedge i_clk) i_rst_n && err_set[ERR_APR_SHORT]);

  c_later_job_start :
  cover property (@(posedge i_clk) ch_take && ch_start && (ch_hits & oldest(
      ch_queued_r, job_r
  )) == '0 && ch_hits != '0);

endmodule
