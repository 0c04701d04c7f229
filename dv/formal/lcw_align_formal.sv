// Proof harness of the input aligner's framing
// The assumptions describe the sources, the controller, the QR unit and the rotation unit around
// lcw_align, with jobs of at most MAX_RES REs in groups of at most MAX_GROUP, at two, four or eight
// antennas. Jobs are numbered in commit order, and one free record position (i_watch) stands for
// every record: the REs paired with it must belong to the job and group it was sent for. A
// reference model of each input's framing follows the beats taken against its queue of jobs, so
// the properties can name the fills, zero groups and error bits that the rules give. Every check
// is a clocked property of one expression, so the proof tool and the simulators read the same
// text. While i_apr_rules is set, the prior source keeps the framing rules and marks each group
// with its RE index and job tag, which lets the properties follow every group to its RE.
module lcw_align_formal
  import lcw_pkg::*;
#(
    parameter int unsigned MAX_RES   = 4,
    parameter int unsigned MAX_GROUP = 2,
    parameter int unsigned MAX_JOBS  = 2,
    parameter int unsigned CH_WAIT   = 2 * MAX_JOBS * MAX_RES + 16,
    parameter int unsigned RX_WAIT   = 12,
    parameter int unsigned APR_WAIT  = 8,
    parameter int unsigned OWED_WAIT = 6,
    // Commit numbers, from whose difference the order of two held jobs follows. A job can stay
    // held while many later ones retire, so the simulation widens them.
    parameter int unsigned JOB_ID_W  = $clog2(2 * CTX_N),
    // Tags whose marks each input's model keeps, a power of two, all 256 as in the rules. With
    // fewer, the descriptors and the start beats carry only the tags kept (m_tags_kept).
    parameter int unsigned MARK_N    = 2 ** TAG_W,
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

  localparam int unsigned COUNT_W = $clog2(MAX_RES + 1) + 1;
  localparam int unsigned WAIT_W = 10;
  localparam int unsigned FLUSH_W = $clog2(FLUSH_LEN + 1);
  localparam int unsigned REC_BUFFERS = 3;
  localparam int unsigned Y_DELAY = OFS_ROT - 1;
  localparam int unsigned RUN_W = $clog2(3 * MAX_RES + 1) + 1;
  localparam int unsigned EVENT_W = $clog2(CTX_N + 2) + 1;
  localparam int unsigned CREDIT_BITS = 10;
  // Contexts that jobs can take. Every job takes the lowest free context, so with at most
  // MAX_JOBS held no higher one is ever used, and the reference logic leaves them out.
  localparam int unsigned CTX_M = MAX_JOBS < CTX_N ? MAX_JOBS : CTX_N;
  localparam int CREDIT_MAX = 200;
  localparam int unsigned MARK_W = MARK_N > 1 ? $clog2(MARK_N) : 1;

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

  // Groups of a job, counted by their first REs so that no divider is needed
  function automatic logic [COUNT_W-1:0] group_count(ctx_view_t desc);
    logic [COUNT_W-1:0] count;
    logic [   RE_W:0] first;
    count = '0;
    first = '0;
    for (int group = 0; group < MAX_RES; group++) begin
      if (first < {1'b0, desc.re_count}) begin
        count = count + 1'b1;
      end
      first = first + (RE_W + 1)'(desc.group_size);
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

  logic [CTX_N-1:0][COUNT_W-1:0] group_counts;

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      group_counts[c] = c < CTX_M ? group_count(ctx_view[c]) : '0;
    end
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
    logic [JOB_ID_W-1:0] distance;
    distance = second - first;
    return distance != '0 && !distance[JOB_ID_W-1];
  endfunction

  // Queued contexts whose tag a start beat carries, and the oldest queued job of an input
  function automatic logic [CTX_N-1:0] tag_hits(logic [CTX_N-1:0] queued, logic [TAG_W-1:0] tag,
                                                ctx_view_t [CTX_N-1:0] view);
    logic [CTX_N-1:0] hits;
    for (int c = 0; c < CTX_N; c++) begin
      hits[c] = c < CTX_M && queued[c] && view[c].tag == tag;
    end
    return hits;
  endfunction

  function automatic logic [CTX_N-1:0] oldest(logic [CTX_N-1:0] queued,
                                              logic [CTX_N-1:0][JOB_ID_W-1:0] jobs);
    logic [CTX_N-1:0] first;
    for (int c = 0; c < CTX_N; c++) begin
      first[c] = c < CTX_M && queued[c];
      for (int other = 0; other < CTX_M; other++) begin
        if (queued[other] && other != c && older(jobs[other], jobs[c])) begin
          first[c] = 1'b0;
        end
      end
    end
    return first;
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
    for (int c = 0; c < CTX_M; c++) begin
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
    for (int c = 0; c < CTX_M; c++) begin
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
    for (int c = 0; c < CTX_M; c++) begin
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

  // Framing references. Each input's model judges a beat in the cycle it is taken, or a start
  // held while its queue was empty in the first cycle a job is queued. A model that meets a case
  // the rules leave to the implementation's timing marks itself lost, which turns its checks off
  // until the next flush, and its error checks until the next reset. After a flush a model may be
  // unsure whether its input is in a silent drop, and it becomes sure again at the next start or
  // end mark.
  typedef enum logic [1:0] {
    FRAME_EXPECT,
    FRAME_JOB,
    FRAME_RUN,
    FRAME_DROP
  } frame_e;

  // Marks of an input, one for each tag kept, and whether the model knows each one
  typedef struct packed {
    logic [MARK_N-1:0] marked;
    logic [MARK_N-1:0] known;
  } marks_t;

  // Lowest context of a mask, and the queued jobs older than a context's
  function automatic logic [CTX_W-1:0] first_index(logic [CTX_N-1:0] mask);
    logic [CTX_W-1:0] index;
    index = '0;
    for (int c = CTX_M - 1; c >= 0; c--) begin
      if (mask[c]) begin
        index = CTX_W'(c);
      end
    end
    return index;
  endfunction

  function automatic logic [CTX_N-1:0] older_queued(
      logic [CTX_N-1:0] queued, logic [CTX_N-1:0][JOB_ID_W-1:0] jobs, logic [CTX_W-1:0] ctx);
    logic [CTX_N-1:0] ahead;
    for (int c = 0; c < CTX_N; c++) begin
      ahead[c] = c < CTX_M && queued[c] && older(jobs[c], jobs[ctx]);
    end
    return ahead;
  endfunction

  // A beat marks the tags of a set of jobs, clears one tag's mark (a late start), or clears every
  // mark (a start of the oldest queued job that skipped none)
  function automatic marks_t update_marks(marks_t marks, logic [CTX_N-1:0] jobs, logic unmark,
                                          logic [TAG_W-1:0] tag, logic clear_all,
                                          ctx_view_t [CTX_N-1:0] view);
    marks_t result;
    result = marks;
    if (clear_all) begin
      result.marked = '0;
      result.known  = '1;
    end
    if (unmark) begin
      result.marked[MARK_W'(tag)] = 1'b0;
      result.known[MARK_W'(tag)]  = 1'b1;
    end
    for (int c = 0; c < CTX_M; c++) begin
      if (jobs[c]) begin
        result.marked[MARK_W'(view[c].tag)] = 1'b1;
        result.known[MARK_W'(view[c].tag)]  = 1'b1;
      end
    end
    return result;
  endfunction

  // A lost model no longer knows which tags its input has marked
  function automatic marks_t forget_marks(marks_t marks);
    marks_t result;
    result       = marks;
    result.known = '0;
    return result;
  endfunction

  // RX input
  frame_e               rx_frame_r;
  logic                 rx_unsure_r;
  logic                 rx_lost_r;
  logic                 rx_checked_r;
  logic   [  CTX_W-1:0] rx_job_ctx_r;
  logic   [COUNT_W-1:0] rx_job_re_r;
  logic                 rx_job_half_r;
  logic   [  RUN_W-1:0] rx_run_r;
  marks_t               rx_marks_r;
  logic                 rx_pend_r;
  logic   [  TAG_W-1:0] rx_pend_tag_r;
  logic                 rx_pend_last_r;
  logic                 rx_held_r;
  logic                 rx_held_start_r;
  logic   [  TAG_W-1:0] rx_held_tag_r;
  logic   [  CTX_N-1:0] rx_fill_due_r;
  logic   [  CTX_N-1:0] rx_run_ended_r;

  logic                 rx_pend_judge;
  logic                 rx_judge;
  logic                 rx_beat_valid;
  logic                 rx_beat_start;
  logic   [  TAG_W-1:0] rx_beat_tag;
  logic                 rx_beat_half;
  logic                 rx_beat_last;
  logic   [  CTX_N-1:0] rx_beat_hits;
  logic                 rx_beat_marked;
  logic                 rx_beat_known;
  logic   [  CTX_N-1:0] rx_mark_set;
  logic                 rx_mark_clear;
  logic   [  RUN_W-1:0] rx_head_len;

  frame_e               rx_frame_nxt;
  logic                 rx_unsure_nxt;
  logic                 rx_lost_nxt;
  logic   [  CTX_W-1:0] rx_job_ctx_nxt;
  logic   [COUNT_W-1:0] rx_job_re_nxt;
  logic                 rx_job_half_nxt;
  logic   [  RUN_W-1:0] rx_run_nxt;
  logic                 rx_pend_nxt;
  logic   [  CTX_N-1:0] rx_remove;
  logic   [  CTX_N-1:0] rx_fill_set;
  logic   [  CTX_N-1:0] rx_run_end_set;
  logic   [EVENT_W-1:0] rx_ev_start;
  logic                 rx_ev_short;
  logic                 rx_ev_long;
  logic                 rx_ev_cut;
  logic                 rx_ev_half;
  logic                 rx_short_run;
  logic                 rx_late_start;
  logic                 rx_expect;
  logic                 rx_in_job;
  logic                 rx_in_run;
  logic   [  CTX_W-1:0] rx_work_ctx;
  logic   [COUNT_W-1:0] rx_work_re;
  logic                 rx_work_half;
  logic   [  RUN_W-1:0] rx_work_run;
  logic   [  CTX_N-1:0] rx_skipped;

  assign rx_pend_judge = rx_pend_r && rx_queued_r != '0;
  assign rx_judge = rx_take || rx_pend_judge;
  assign rx_beat_valid = i_rst_n && (rx_pend_judge || i_rx_tvalid);
  assign rx_beat_start = rx_pend_judge || rx_start;
  assign rx_beat_tag = rx_pend_judge ? rx_pend_tag_r : rx_tag;
  assign rx_beat_half = !rx_beat_start && i_rx_tuser[RX_USER_HALF];
  assign rx_beat_last = rx_pend_judge ? rx_pend_last_r : i_rx_tlast;
  assign rx_beat_hits = tag_hits(rx_queued_r, rx_beat_tag, ctx_view);
  assign rx_beat_marked = rx_marks_r.marked[MARK_W'(rx_beat_tag)];
  assign rx_beat_known = rx_marks_r.known[MARK_W'(rx_beat_tag)];
  assign rx_head_len = RUN_W'(ctx_view[rx_head_ctx].re_count) << ctx_view[rx_head_ctx].ant8;

  always_comb begin
    rx_frame_nxt = rx_frame_r;
    rx_unsure_nxt = rx_unsure_r;
    rx_lost_nxt = 1'b0;
    rx_job_ctx_nxt = rx_job_ctx_r;
    rx_job_re_nxt = rx_job_re_r;
    rx_job_half_nxt = rx_job_half_r;
    rx_run_nxt = rx_run_r;
    rx_pend_nxt = rx_pend_r && !rx_pend_judge;
    rx_remove = '0;
    rx_fill_set = '0;
    rx_run_end_set = '0;
    rx_ev_start = '0;
    rx_ev_short = 1'b0;
    rx_ev_long = 1'b0;
    rx_ev_cut = 1'b0;
    rx_ev_half = 1'b0;
    rx_short_run = 1'b0;
    rx_late_start = 1'b0;
    rx_mark_set = '0;
    rx_mark_clear = 1'b0;
    rx_expect = 1'b0;
    rx_in_job = 1'b0;
    rx_in_run = 1'b0;
    rx_work_ctx = rx_job_ctx_r;
    rx_work_re = rx_job_re_r;
    rx_work_half = rx_job_half_r;
    rx_work_run = rx_run_r == '1 ? rx_run_r : rx_run_r + 1'b1;
    rx_skipped = '0;

    // Beat in the state it finds
    case (rx_frame_r)
      FRAME_JOB: begin
        if (rx_beat_start) begin
          rx_ev_cut = 1'b1;
          rx_fill_set[rx_job_ctx_r] = 1'b1;
          rx_expect = 1'b1;
        end else begin
          rx_in_job = 1'b1;
        end
      end
      FRAME_RUN: begin
        if (rx_beat_start) begin
          rx_short_run = 1'b1;
          rx_expect = 1'b1;
        end else begin
          rx_in_run = 1'b1;
        end
      end
      FRAME_DROP: begin
        if (rx_beat_start) begin
          rx_expect = 1'b1;
        end else if (rx_beat_last) begin
          rx_frame_nxt = FRAME_EXPECT;
        end
      end
      default: rx_expect = 1'b1;
    endcase

    // Framing table
    if (rx_expect) begin
      rx_frame_nxt = FRAME_EXPECT;
      if (rx_beat_start) begin
        rx_unsure_nxt = 1'b0;
        if (rx_queued_r == '0) begin
          rx_pend_nxt = 1'b1;
        end else if (rx_beat_hits != '0) begin
          rx_work_ctx = first_index(rx_beat_hits);
          rx_skipped = older_queued(rx_queued_r, job_r, rx_work_ctx);
          rx_ev_start = EVENT_W'($countones(rx_skipped));
          rx_fill_set = rx_fill_set | rx_skipped;
          rx_remove = rx_skipped | rx_beat_hits;
          rx_mark_set = rx_skipped != '0 ? rx_remove : '0;
          rx_mark_clear = rx_skipped == '0;
          rx_in_job = 1'b1;
          rx_work_re = '0;
          rx_work_half = 1'b0;
        end else if (!rx_beat_known) begin
          rx_lost_nxt = 1'b1;
        end else if (rx_beat_marked) begin
          rx_ev_start   = 1;
          rx_late_start = 1'b1;
          rx_frame_nxt  = rx_beat_last ? FRAME_EXPECT : FRAME_DROP;
        end else begin
          rx_ev_start = 1;
          rx_in_run   = 1'b1;
          rx_work_run = 1;
        end
      end else if (rx_queued_r == '0) begin
        if (rx_beat_last) begin
          rx_unsure_nxt = 1'b0;
        end
      end else if (rx_unsure_r) begin
        rx_lost_nxt = 1'b1;
      end else begin
        rx_ev_start = 1;
        rx_in_run   = 1'b1;
        rx_work_run = 1;
      end
    end

    // Beat of a job's RE
    if (rx_in_job) begin
      rx_frame_nxt = FRAME_JOB;
      rx_job_ctx_nxt = rx_work_ctx;
      rx_job_re_nxt = rx_work_re;
      rx_job_half_nxt = 1'b0;
      if (ctx_view[rx_work_ctx].ant8 && !rx_work_half) begin
        if (rx_beat_half || rx_beat_last) begin
          rx_ev_half = 1'b1;
          rx_fill_set[rx_work_ctx] = 1'b1;
          rx_frame_nxt = rx_beat_last ? FRAME_EXPECT : FRAME_DROP;
        end else begin
          rx_job_half_nxt = 1'b1;
        end
      end else if (ctx_view[rx_work_ctx].ant8 && !rx_beat_half) begin
        rx_ev_half = 1'b1;
        rx_fill_set[rx_work_ctx] = 1'b1;
        rx_frame_nxt = rx_beat_last ? FRAME_EXPECT : FRAME_DROP;
      end else if (RE_W'(rx_work_re) + 1'b1 == ctx_view[rx_work_ctx].re_count) begin
        if (rx_beat_last) begin
          rx_frame_nxt = FRAME_EXPECT;
        end else begin
          rx_ev_long   = 1'b1;
          rx_frame_nxt = FRAME_DROP;
        end
      end else if (rx_beat_last) begin
        rx_ev_short  = 1'b1;
        rx_frame_nxt = FRAME_EXPECT;
      end else begin
        rx_job_re_nxt = rx_work_re + 1'b1;
      end
    end

    // Beat of a run, which ends the oldest job only when its TLAST completes that job's length
    if (rx_in_run) begin
      rx_frame_nxt = FRAME_EXPECT;
      if (!rx_beat_last) begin
        rx_frame_nxt = FRAME_RUN;
        rx_run_nxt   = rx_work_run;
      end else if (rx_work_run == rx_head_len) begin
        rx_fill_set[rx_head_ctx] = 1'b1;
        rx_remove[rx_head_ctx] = 1'b1;
        rx_mark_set[rx_head_ctx] = 1'b1;
        rx_run_end_set[rx_head_ctx] = 1'b1;
      end else begin
        rx_short_run = 1'b1;
      end
    end
  end

  // A start beat that names no queued job and whose judgment may come before or after a commit of
  // its own tag, because the input may judge a beat on the port before it takes it or after it
  // took it into the hold register, and a beat without a start on the port in the cycle of the
  // first commit, which the input may judge before it sees that job queued
  logic rx_clash;

  assign rx_clash = i_alloc_valid && ((i_rx_tvalid && rx_expect && !rx_beat_start && rx_queued_r == '0) ||
      ((rx_take || (i_rx_tvalid && rx_queued_r != '0)) && rx_start &&
       rx_tag == ctx_view[i_alloc_ctx].tag) ||
      (rx_held_r && rx_held_start_r && rx_held_tag_r == ctx_view[i_alloc_ctx].tag) ||
      (rx_pend_r && rx_pend_tag_r == ctx_view[i_alloc_ctx].tag));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_frame_r     <= FRAME_EXPECT;
      rx_unsure_r    <= 1'b0;
      rx_lost_r      <= 1'b0;
      rx_checked_r   <= 1'b1;
      rx_marks_r     <= '{marked: '0, known: '1};
      rx_pend_r      <= 1'b0;
      rx_held_r      <= 1'b0;
      rx_fill_due_r  <= '0;
      rx_run_ended_r <= '0;
    end else if (i_flush) begin
      // A flush leaves partial input in a silent drop, and keeps the marks
      if (flush_start) begin
        rx_frame_r <= (!rx_lost_r && (rx_frame_r != FRAME_EXPECT || rx_pend_r)) ? FRAME_DROP :
            FRAME_EXPECT;
        rx_unsure_r <= rx_lost_r ||
            (rx_frame_r == FRAME_EXPECT && !rx_pend_r && (rx_unsure_r || rx_held_r));
        rx_lost_r <= 1'b0;
        rx_pend_r <= 1'b0;
        rx_held_r <= 1'b0;
      end
      rx_fill_due_r  <= '0;
      rx_run_ended_r <= '0;
    end else begin
      if (rx_judge) begin
        rx_frame_r    <= rx_frame_nxt;
        rx_unsure_r   <= rx_unsure_nxt;
        rx_job_ctx_r  <= rx_job_ctx_nxt;
        rx_job_re_r   <= rx_job_re_nxt;
        rx_job_half_r <= rx_job_half_nxt;
        rx_run_r      <= rx_run_nxt;
        if (!rx_lost_r) begin
          rx_marks_r <= update_marks(rx_marks_r, rx_mark_set, rx_late_start, rx_beat_tag,
                                     rx_mark_clear, ctx_view);
        end
        rx_pend_r <= rx_pend_nxt;
        if (!rx_pend_judge) begin
          rx_pend_tag_r  <= rx_tag;
          rx_pend_last_r <= i_rx_tlast;
        end
      end
      if ((rx_judge && rx_lost_nxt) || (rx_pend_judge && rx_take) || rx_clash) begin
        rx_lost_r    <= 1'b1;
        rx_checked_r <= 1'b0;
        rx_marks_r <= forget_marks(rx_marks_r);
      end
      // A start of no queued job is never admitted, so it stays in the hold register until it is
      // judged, also when taken beside the admission of an eight-antenna RE
      if (rx_take) begin
        rx_held_r       <= !(adm.valid && !adm.fill) || (rx_start && rx_beat_hits == '0);
        rx_held_start_r <= rx_start && rx_beat_hits == '0;
        rx_held_tag_r   <= rx_tag;
      end else if (adm.valid && !adm.fill) begin
        rx_held_r <= 1'b0;
      end
      for (int c = 0; c < CTX_N; c++) begin
        if (i_alloc_valid && i_alloc_ctx == CTX_W'(c)) begin
          rx_fill_due_r[c]  <= 1'b0;
          rx_run_ended_r[c] <= 1'b0;
        end else begin
          // A fill may come before its cause is taken
          if (rx_judge && rx_fill_set[c] && !ended_r[c] &&
              !(adm.valid && adm.job_last && adm.ctx == CTX_W'(c))) begin
            rx_fill_due_r[c] <= 1'b1;
          end else if (adm.valid && adm.fill && adm.ctx == CTX_W'(c)) begin
            rx_fill_due_r[c] <= 1'b0;
          end
          if (rx_judge && rx_run_end_set[c]) begin
            rx_run_ended_r[c] <= 1'b1;
          end
        end
      end
    end
  end

  // Channel input, whose packets end at TLAST or at a start beat
  typedef struct packed {
    logic ends;
    logic drop;
    logic end_missing;
    logic end_early;
    logic [COUNT_W-1:0] next_group;
  } group_end_t;

  // Outcome of a job's packet: the last group ends the job, an end flag before it ends the job
  // early, and the rest of a long packet is dropped through its TLAST
  function automatic group_end_t ch_group_end(logic [COUNT_W-1:0] groups, logic [COUNT_W-1:0] group,
                                              logic end_flag, logic over);
    group_end_t result;
    result = '0;
    result.next_group = group + 1'b1;
    if (group + 1'b1 == groups) begin
      result.ends = 1'b1;
      result.end_missing = !end_flag;
      result.drop = !end_flag || !over;
    end else if (end_flag) begin
      result.ends = 1'b1;
      result.end_early = 1'b1;
      result.drop = !over;
    end
    return result;
  endfunction

  frame_e                                ch_frame_r;
  logic                                  ch_unsure_r;
  logic                                  ch_lost_r;
  logic                                  ch_checked_r;
  logic       [  CTX_W-1:0]              ch_job_ctx_r;
  logic       [COUNT_W-1:0]              ch_job_group_r;
  logic       [COUNT_W-1:0]              ch_run_r;
  marks_t                                ch_marks_r;
  logic                                  ch_in_packet_r;
  logic                                  ch_packet_end_r;
  logic                                  ch_packet_unknown_r;
  logic       [        2:0]              ch_packet_beats_r;
  logic       [  CTX_N-1:0]              ch_zero_r;
  logic       [  CTX_N-1:0]              ch_skip_r;
  logic       [  CTX_N-1:0][COUNT_W-1:0] ch_zero_from_r;
  logic       [  CTX_N-1:0]              ch_run_ended_r;

  logic                                  ch_first;
  logic                                  ch_packet_flag;
  logic                                  ch_end_known;
  logic                                  ch_end_mark;
  logic       [        2:0]              ch_beat_number;
  logic       [  CTX_N-1:0]              ch_head;
  logic       [  CTX_W-1:0]              ch_head_ctx;
  logic       [COUNT_W-1:0]              ch_head_len;
  logic       [        2:0]              ch_need;
  logic                                  ch_beat_marked;
  logic                                  ch_beat_known;
  logic       [  CTX_N-1:0]              ch_mark_set;
  logic                                  ch_mark_clear;

  frame_e                                ch_frame_nxt;
  logic                                  ch_unsure_nxt;
  logic                                  ch_lost_nxt;
  logic       [  CTX_W-1:0]              ch_job_ctx_nxt;
  logic       [COUNT_W-1:0]              ch_job_group_nxt;
  logic       [COUNT_W-1:0]              ch_run_nxt;
  logic       [  CTX_N-1:0]              ch_remove;
  logic       [  CTX_N-1:0]              ch_skip_set;
  logic       [  CTX_N-1:0]              ch_run_end_set;
  logic                                  ch_early_set;
  logic       [  CTX_W-1:0]              ch_early_ctx;
  logic       [COUNT_W-1:0]              ch_early_from;
  logic       [EVENT_W-1:0]              ch_ev_start;
  logic                                  ch_ev_short;
  logic                                  ch_ev_long;
  logic                                  ch_ev_end_early;
  logic                                  ch_ev_end_missing;
  logic                                  ch_allow_short;
  logic                                  ch_cut_short;
  logic                                  ch_cut_early;
  logic                                  ch_short_run;
  logic                                  ch_late_start;
  logic                                  ch_expect;
  logic                                  ch_in_job;
  logic                                  ch_in_run;
  logic       [  CTX_W-1:0]              ch_work_ctx;
  logic       [COUNT_W-1:0]              ch_work_group;
  logic       [COUNT_W-1:0]              ch_work_run;
  logic       [        2:0]              ch_work_need;
  logic       [  CTX_N-1:0]              ch_skipped;
  group_end_t                            ch_cut_end;
  group_end_t                            ch_packet_end;

  assign ch_first = ch_start || !ch_in_packet_r;
  assign ch_packet_flag = ch_first ? i_ch_tuser[CH_USER_END] : ch_packet_end_r;
  assign ch_end_known = ch_first || !ch_packet_unknown_r;
  assign ch_end_mark = i_ch_tlast && ch_packet_flag && ch_end_known;
  assign ch_beat_number = ch_first ? 3'd1 :
      (ch_packet_beats_r == 3'd7 ? 3'd7 : ch_packet_beats_r + 1'b1);
  assign ch_head = oldest(ch_queued_r, job_r);
  assign ch_head_ctx = first_index(ch_head);
  assign ch_head_len = group_counts[ch_head_ctx];
  assign ch_need = ctx_view[ch_job_ctx_r].ant8 ? 3'd5 : 3'd3;
  assign ch_beat_marked = ch_marks_r.marked[MARK_W'(ch_tag)];
  assign ch_beat_known = ch_marks_r.known[MARK_W'(ch_tag)];

  always_comb begin
    ch_frame_nxt = ch_frame_r;
    ch_unsure_nxt = ch_unsure_r;
    ch_lost_nxt = 1'b0;
    ch_job_ctx_nxt = ch_job_ctx_r;
    ch_job_group_nxt = ch_job_group_r;
    ch_run_nxt = ch_run_r;
    ch_remove = '0;
    ch_skip_set = '0;
    ch_run_end_set = '0;
    ch_early_set = 1'b0;
    ch_early_ctx = ch_job_ctx_r;
    ch_early_from = ch_job_group_r;
    ch_ev_start = '0;
    ch_ev_short = 1'b0;
    ch_ev_long = 1'b0;
    ch_ev_end_early = 1'b0;
    ch_ev_end_missing = 1'b0;
    ch_allow_short = 1'b0;
    ch_cut_short = 1'b0;
    ch_cut_early = 1'b0;
    ch_short_run = 1'b0;
    ch_late_start = 1'b0;
    ch_mark_set = '0;
    ch_mark_clear = 1'b0;
    ch_expect = 1'b0;
    ch_in_job = 1'b0;
    ch_in_run = 1'b0;
    ch_work_ctx = ch_job_ctx_r;
    ch_work_group = ch_job_group_r;
    ch_work_run = ch_run_r;
    ch_work_need = ch_need;
    ch_skipped = '0;
    ch_cut_end = '0;
    ch_packet_end = '0;

    // Beat in the state it finds
    case (ch_frame_r)
      FRAME_JOB: begin
        if (ch_start) begin
          // A start cuts the packet in progress, then ends the job if it is still open. The end
          // flag's errors were counted at the packet's first beat.
          if (ch_in_packet_r && ch_packet_beats_r <= ch_need) begin
            ch_cut_short = ch_packet_beats_r < ch_need;
            ch_allow_short = ch_packet_beats_r == ch_need;
            ch_cut_end =
                ch_group_end(group_counts[ch_job_ctx_r], ch_job_group_r, ch_packet_end_r, 1'b1);
            ch_early_set = ch_cut_end.end_early;
            ch_early_from = ch_cut_end.next_group;
          end
          // A start that cuts a packet before the last group is a start inside the job, also
          // when that packet's end flag ended the job early
          if (!ch_cut_end.ends || ch_cut_end.end_early) begin
            ch_cut_early = 1'b1;
            ch_early_set = 1'b1;
            ch_early_from = ch_in_packet_r && ch_packet_beats_r <= ch_need ?
                ch_cut_end.next_group : ch_job_group_r;
          end
          ch_expect = 1'b1;
        end else begin
          ch_in_job = 1'b1;
        end
      end
      FRAME_RUN: begin
        if (ch_start) begin
          ch_short_run = 1'b1;
          ch_expect = 1'b1;
        end else begin
          ch_in_run = 1'b1;
        end
      end
      FRAME_DROP: begin
        if (ch_start) begin
          ch_expect = 1'b1;
        end else if (i_ch_tlast && !ch_end_known) begin
          ch_frame_nxt  = FRAME_EXPECT;
          ch_unsure_nxt = 1'b1;
        end else if (ch_end_mark) begin
          ch_frame_nxt = FRAME_EXPECT;
        end
      end
      default: ch_expect = 1'b1;
    endcase

    // Framing table
    if (ch_expect) begin
      ch_frame_nxt = FRAME_EXPECT;
      if (ch_start) begin
        ch_unsure_nxt = 1'b0;
        if (ch_queued_r == '0) begin
          ch_lost_nxt = 1'b1;
        end else if (ch_hits != '0) begin
          ch_work_ctx = first_index(ch_hits);
          ch_skipped = older_queued(ch_queued_r, job_r, ch_work_ctx);
          ch_ev_start = EVENT_W'($countones(ch_skipped));
          ch_skip_set = ch_skipped;
          ch_remove = ch_skipped | ch_hits;
          ch_mark_set = ch_skipped != '0 ? ch_remove : '0;
          ch_mark_clear = ch_skipped == '0;
          ch_in_job = 1'b1;
          ch_work_group = '0;
        end else if (!ch_beat_known) begin
          ch_lost_nxt = 1'b1;
        end else if (ch_beat_marked) begin
          ch_ev_start   = 1;
          ch_late_start = 1'b1;
          ch_frame_nxt  = ch_end_mark ? FRAME_EXPECT : FRAME_DROP;
        end else begin
          ch_ev_start = 1;
          ch_in_run   = 1'b1;
          ch_work_run = '0;
        end
      end else if (ch_queued_r == '0) begin
        if (ch_end_mark) begin
          ch_unsure_nxt = 1'b0;
        end
      end else if (ch_unsure_r) begin
        ch_lost_nxt = 1'b1;
      end else begin
        ch_ev_start = 1;
        ch_in_run   = 1'b1;
        ch_work_run = '0;
      end
    end

    // Beat of a job's packet
    if (ch_in_job) begin
      ch_frame_nxt = FRAME_JOB;
      ch_job_ctx_nxt = ch_work_ctx;
      ch_job_group_nxt = ch_work_group;
      ch_work_need = ctx_view[ch_work_ctx].ant8 ? 3'd5 : 3'd3;

      // The end flag is read from a packet's first beat, and its errors can be raised there
      if (ch_first) begin
        ch_packet_end =
            ch_group_end(group_counts[ch_work_ctx], ch_work_group, ch_packet_flag, 1'b1);
        ch_ev_end_missing = ch_packet_end.end_missing;
        ch_ev_end_early = ch_packet_end.end_early;
      end

      // A packet's last beat without TLAST makes it long at once, or short when a start follows
      ch_ev_long = ch_beat_number == ch_work_need && !i_ch_tlast;
      if (ch_beat_number <= ch_work_need && i_ch_tlast) begin
        ch_ev_short = ch_beat_number < ch_work_need;
        ch_packet_end =
            ch_group_end(group_counts[ch_work_ctx], ch_work_group, ch_packet_flag, 1'b1);
      end else if (ch_beat_number == ch_work_need + 1'b1) begin
        ch_packet_end =
            ch_group_end(group_counts[ch_work_ctx], ch_work_group, ch_packet_flag, i_ch_tlast);
      end
      if ((ch_beat_number <= ch_work_need && i_ch_tlast) ||
          ch_beat_number == ch_work_need + 1'b1) begin
        ch_job_group_nxt = ch_packet_end.next_group;
        if (ch_packet_end.end_early) begin
          ch_early_set  = 1'b1;
          ch_early_ctx  = ch_work_ctx;
          ch_early_from = ch_packet_end.next_group;
        end
        if (ch_packet_end.ends) begin
          ch_frame_nxt = ch_packet_end.drop ? FRAME_DROP : FRAME_EXPECT;
        end
      end
    end

    // Beat of a run, which counts packets by TLAST and ends the oldest job only when its end
    // mark completes that job's length
    if (ch_in_run) begin
      ch_run_nxt   = (i_ch_tlast && ch_work_run != '1) ? ch_work_run + 1'b1 : ch_work_run;
      ch_frame_nxt = FRAME_EXPECT;
      if (!ch_end_mark) begin
        ch_frame_nxt = FRAME_RUN;
      end else if (ch_run_nxt == ch_head_len) begin
        ch_skip_set[ch_head_ctx] = 1'b1;
        ch_remove[ch_head_ctx] = 1'b1;
        ch_mark_set[ch_head_ctx] = 1'b1;
        ch_run_end_set[ch_head_ctx] = 1'b1;
      end else begin
        ch_short_run = 1'b1;
      end
    end
  end

  logic ch_clash;

  assign ch_clash = i_alloc_valid && ((i_ch_tvalid && ch_expect && !ch_start && ch_queued_r == '0) ||
      ((ch_take || (i_ch_tvalid && ch_queued_r != '0)) && ch_start &&
       ch_tag == ctx_view[i_alloc_ctx].tag));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ch_frame_r          <= FRAME_EXPECT;
      ch_unsure_r         <= 1'b0;
      ch_lost_r           <= 1'b0;
      ch_checked_r        <= 1'b1;
      ch_marks_r          <= '{marked: '0, known: '1};
      ch_in_packet_r      <= 1'b0;
      ch_packet_unknown_r <= 1'b0;
      ch_zero_r           <= '0;
      ch_skip_r           <= '0;
      ch_run_ended_r      <= '0;
    end else if (i_flush) begin
      if (flush_start) begin
        ch_frame_r <= (!ch_lost_r && ch_frame_r != FRAME_EXPECT) ? FRAME_DROP : FRAME_EXPECT;
        ch_unsure_r <= ch_lost_r || (ch_frame_r == FRAME_EXPECT && (ch_unsure_r || ch_in_packet_r));
        ch_lost_r <= 1'b0;
        ch_packet_unknown_r <= ch_packet_unknown_r || ch_in_packet_r;
      end
      ch_zero_r      <= '0;
      ch_skip_r      <= '0;
      ch_run_ended_r <= '0;
    end else begin
      if (ch_take) begin
        ch_frame_r     <= ch_frame_nxt;
        ch_unsure_r    <= ch_unsure_nxt;
        ch_job_ctx_r   <= ch_job_ctx_nxt;
        ch_job_group_r <= ch_job_group_nxt;
        ch_run_r       <= ch_run_nxt;
        if (!ch_lost_r) begin
          ch_marks_r <=
              update_marks(ch_marks_r, ch_mark_set, ch_late_start, ch_tag, ch_mark_clear, ctx_view);
        end
        ch_in_packet_r      <= !i_ch_tlast;
        ch_packet_end_r     <= ch_packet_flag;
        ch_packet_beats_r   <= ch_beat_number;
        ch_packet_unknown_r <= ch_packet_unknown_r && !ch_first && !i_ch_tlast;
      end
      if ((ch_take && ch_lost_nxt) || ch_clash) begin
        ch_lost_r    <= 1'b1;
        ch_checked_r <= 1'b0;
        ch_marks_r <= forget_marks(ch_marks_r);
      end
      for (int c = 0; c < CTX_N; c++) begin
        if (i_alloc_valid && i_alloc_ctx == CTX_W'(c)) begin
          ch_zero_r[c]      <= 1'b0;
          ch_skip_r[c]      <= 1'b0;
          ch_run_ended_r[c] <= 1'b0;
        end else if (ch_take) begin
          if (ch_skip_set[c]) begin
            ch_zero_r[c]      <= 1'b1;
            ch_skip_r[c]      <= 1'b1;
            ch_zero_from_r[c] <= '0;
          end else if (ch_early_set && ch_early_ctx == CTX_W'(c)) begin
            ch_zero_r[c]      <= 1'b1;
            ch_zero_from_r[c] <= ch_early_from;
          end
          if (ch_run_end_set[c]) begin
            ch_run_ended_r[c] <= 1'b1;
          end
        end
      end
    end
  end

  // Prior input, framed by beats against the queue of jobs with priors
  frame_e                            apr_frame_r;
  logic                              apr_unsure_r;
  logic                              apr_lost_r;
  logic                              apr_checked_r;
  logic                              apr_took_r;
  logic   [  CTX_W-1:0]              apr_job_ctx_r;
  logic   [COUNT_W-1:0]              apr_job_group_r;
  logic   [        1:0]              apr_job_beat_r;
  logic   [  RUN_W-1:0]              apr_run_r;
  marks_t                            apr_marks_r;
  logic                              apr_pend_r;
  logic   [  TAG_W-1:0]              apr_pend_tag_r;
  logic                              apr_pend_last_r;
  logic   [  CTX_N-1:0]              apr_zero_r;
  logic   [  CTX_N-1:0]              apr_skip_r;
  logic   [  CTX_N-1:0]              apr_skip_seen_r;
  logic   [  CTX_N-1:0][COUNT_W-1:0] apr_zero_from_r;
  logic   [  CTX_N-1:0]              apr_run_ended_r;

  logic                              apr_pend_judge;
  logic                              apr_judge;
  logic                              apr_beat_valid;
  logic                              apr_beat_start;
  logic   [  TAG_W-1:0]              apr_beat_tag;
  logic                              apr_beat_last;
  logic   [  CTX_N-1:0]              apr_beat_hits;
  logic                              apr_beat_marked;
  logic                              apr_beat_known;
  logic   [  CTX_N-1:0]              apr_mark_set;
  logic                              apr_mark_clear;
  logic   [  RUN_W-1:0]              apr_head_len;

  frame_e                            apr_frame_nxt;
  logic                              apr_unsure_nxt;
  logic                              apr_lost_nxt;
  logic   [  CTX_W-1:0]              apr_job_ctx_nxt;
  logic   [COUNT_W-1:0]              apr_job_group_nxt;
  logic   [        1:0]              apr_job_beat_nxt;
  logic   [  RUN_W-1:0]              apr_run_nxt;
  logic                              apr_pend_nxt;
  logic   [  CTX_N-1:0]              apr_remove;
  logic   [  CTX_N-1:0]              apr_skip_set;
  logic   [  CTX_N-1:0]              apr_run_end_set;
  logic                              apr_cut_set;
  logic                              apr_short_set;
  logic   [EVENT_W-1:0]              apr_ev_start;
  logic                              apr_ev_short;
  logic                              apr_ev_long;
  logic                              apr_ev_cut;
  logic                              apr_short_run;
  logic                              apr_late_start;
  logic                              apr_expect;
  logic                              apr_in_job;
  logic                              apr_in_run;
  logic   [  CTX_W-1:0]              apr_work_ctx;
  logic   [COUNT_W-1:0]              apr_work_group;
  logic   [        1:0]              apr_work_beat;
  logic   [        1:0]              apr_work_beats;
  logic   [  RUN_W-1:0]              apr_work_run;
  logic   [  CTX_N-1:0]              apr_skipped;

  assign apr_pend_judge = apr_pend_r && apr_queued_r != '0;
  assign apr_judge = apr_take || apr_pend_judge;
  assign apr_beat_valid = i_rst_n && (apr_pend_judge || i_apr_tvalid);
  assign apr_beat_start = apr_pend_judge || apr_start;
  assign apr_beat_tag = apr_pend_judge ? apr_pend_tag_r : apr_tag;
  assign apr_beat_last = apr_pend_judge ? apr_pend_last_r : i_apr_tlast;
  assign apr_beat_hits = tag_hits(apr_queued_r, apr_beat_tag, ctx_view);
  assign apr_beat_marked = apr_marks_r.marked[MARK_W'(apr_beat_tag)];
  assign apr_beat_known = apr_marks_r.known[MARK_W'(apr_beat_tag)];
  assign apr_head_len = RUN_W'(job_beats(
      i_ctx[apr_head_ctx]
  )) * RUN_W'(ctx_view[apr_head_ctx].re_count);

  always_comb begin
    apr_frame_nxt = apr_frame_r;
    apr_unsure_nxt = apr_unsure_r;
    apr_lost_nxt = 1'b0;
    apr_job_ctx_nxt = apr_job_ctx_r;
    apr_job_group_nxt = apr_job_group_r;
    apr_job_beat_nxt = apr_job_beat_r;
    apr_run_nxt = apr_run_r;
    apr_pend_nxt = apr_pend_r && !apr_pend_judge;
    apr_remove = '0;
    apr_skip_set = '0;
    apr_run_end_set = '0;
    apr_cut_set = 1'b0;
    apr_short_set = 1'b0;
    apr_ev_start = '0;
    apr_ev_short = 1'b0;
    apr_ev_long = 1'b0;
    apr_ev_cut = 1'b0;
    apr_short_run = 1'b0;
    apr_late_start = 1'b0;
    apr_mark_set = '0;
    apr_mark_clear = 1'b0;
    apr_expect = 1'b0;
    apr_in_job = 1'b0;
    apr_in_run = 1'b0;
    apr_work_ctx = apr_job_ctx_r;
    apr_work_group = apr_job_group_r;
    apr_work_beat = apr_job_beat_r;
    apr_work_beats = '0;
    apr_work_run = apr_run_r == '1 ? apr_run_r : apr_run_r + 1'b1;
    apr_skipped = '0;

    // Beat in the state it finds
    case (apr_frame_r)
      FRAME_JOB: begin
        if (apr_beat_start) begin
          apr_ev_cut  = 1'b1;
          apr_cut_set = 1'b1;
          apr_expect  = 1'b1;
        end else begin
          apr_in_job = 1'b1;
        end
      end
      FRAME_RUN: begin
        if (apr_beat_start) begin
          apr_short_run = 1'b1;
          apr_expect = 1'b1;
        end else begin
          apr_in_run = 1'b1;
        end
      end
      FRAME_DROP: begin
        if (apr_beat_start) begin
          apr_expect = 1'b1;
        end else if (apr_beat_last) begin
          apr_frame_nxt = FRAME_EXPECT;
        end
      end
      default: apr_expect = 1'b1;
    endcase

    // Framing table
    if (apr_expect) begin
      apr_frame_nxt = FRAME_EXPECT;
      if (apr_beat_start) begin
        apr_unsure_nxt = 1'b0;
        if (apr_queued_r == '0) begin
          apr_pend_nxt = 1'b1;
        end else if (apr_beat_hits != '0) begin
          apr_work_ctx = first_index(apr_beat_hits);
          apr_skipped = older_queued(apr_queued_r, job_r, apr_work_ctx);
          apr_ev_start = EVENT_W'($countones(apr_skipped));
          apr_skip_set = apr_skipped;
          apr_remove = apr_skipped | apr_beat_hits;
          apr_mark_set = apr_skipped != '0 ? apr_remove : '0;
          apr_mark_clear = apr_skipped == '0;
          apr_in_job = 1'b1;
          apr_work_group = '0;
          apr_work_beat = '0;
        end else if (!apr_beat_known) begin
          apr_lost_nxt = 1'b1;
        end else if (apr_beat_marked) begin
          apr_ev_start   = 1;
          apr_late_start = 1'b1;
          apr_frame_nxt  = apr_beat_last ? FRAME_EXPECT : FRAME_DROP;
        end else begin
          apr_ev_start = 1;
          apr_in_run   = 1'b1;
          apr_work_run = 1;
        end
      end else if (apr_queued_r == '0) begin
        if (apr_beat_last) begin
          apr_unsure_nxt = 1'b0;
        end
      end else if (apr_unsure_r) begin
        apr_lost_nxt = 1'b1;
      end else begin
        apr_ev_start = 1;
        apr_in_run   = 1'b1;
        apr_work_run = 1;
      end
    end

    // Beat of a job's prior group
    if (apr_in_job) begin
      apr_work_beats  = job_beats(i_ctx[apr_work_ctx]);
      apr_frame_nxt   = FRAME_JOB;
      apr_job_ctx_nxt = apr_work_ctx;
      if (RE_W'(apr_work_group) + 1'b1 == ctx_view[apr_work_ctx].re_count &&
          apr_work_beat + 1'b1 == apr_work_beats) begin
        if (apr_beat_last) begin
          apr_frame_nxt = FRAME_EXPECT;
        end else begin
          apr_ev_long   = 1'b1;
          apr_frame_nxt = FRAME_DROP;
        end
      end else if (apr_beat_last) begin
        apr_ev_short  = 1'b1;
        apr_short_set = 1'b1;
        apr_frame_nxt = FRAME_EXPECT;
      end else if (apr_work_beat + 1'b1 == apr_work_beats) begin
        apr_job_group_nxt = apr_work_group + 1'b1;
        apr_job_beat_nxt  = '0;
      end else begin
        apr_job_group_nxt = apr_work_group;
        apr_job_beat_nxt  = apr_work_beat + 1'b1;
      end
    end

    // Beat of a run, which ends the oldest job only when its TLAST completes that job's length
    if (apr_in_run) begin
      apr_frame_nxt = FRAME_EXPECT;
      if (!apr_beat_last) begin
        apr_frame_nxt = FRAME_RUN;
        apr_run_nxt   = apr_work_run;
      end else if (apr_work_run == apr_head_len) begin
        apr_skip_set[apr_head_ctx] = 1'b1;
        apr_remove[apr_head_ctx] = 1'b1;
        apr_mark_set[apr_head_ctx] = 1'b1;
        apr_run_end_set[apr_head_ctx] = 1'b1;
      end else begin
        apr_short_run = 1'b1;
      end
    end
  end

  // Contexts of the jobs in progress, which must not retire
  logic [CTX_N-1:0] rx_job_open;
  logic [CTX_N-1:0] ch_job_open;
  logic [CTX_N-1:0] apr_job_open;

  always_comb begin
    rx_job_open = '0;
    ch_job_open = '0;
    apr_job_open = '0;
    rx_job_open[rx_job_ctx_r] = rx_frame_r == FRAME_JOB;
    ch_job_open[ch_job_ctx_r] = ch_frame_r == FRAME_JOB;
    apr_job_open[apr_job_ctx_r] = apr_frame_r == FRAME_JOB;
  end

  logic apr_clash;
  logic apr_held_drop_r;
  logic apr_held_start_r;
  logic [TAG_W-1:0] apr_held_tag_r;

  assign apr_clash = i_alloc_valid && ctx_view[i_alloc_ctx].apr && ((i_apr_tvalid && apr_expect && !apr_beat_start &&
      apr_queued_r == '0) ||
      ((apr_take || (i_apr_tvalid && apr_queued_r != '0)) && apr_start &&
       apr_tag == ctx_view[i_alloc_ctx].tag) ||
      (apr_pend_r && apr_pend_tag_r == ctx_view[i_alloc_ctx].tag) ||
      apr_held_drop_r || (apr_held_start_r && apr_held_tag_r == ctx_view[i_alloc_ctx].tag));

  // The last beat taken may wait in the hold register behind the zero groups of an ended job and
  // be judged only then: a beat without a start that found no job queued, and a start that named
  // none. A commit before the next beat may change how it is judged.
  always_ff @(posedge i_clk) begin
    if (clear) begin
      apr_held_drop_r  <= 1'b0;
      apr_held_start_r <= 1'b0;
    end else if (apr_take) begin
      apr_held_drop_r  <= apr_expect && !apr_start && apr_queued_r == '0;
      apr_held_start_r <= apr_start && apr_beat_hits == '0;
      apr_held_tag_r   <= apr_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apr_frame_r     <= FRAME_EXPECT;
      apr_unsure_r    <= 1'b0;
      apr_lost_r      <= 1'b0;
      apr_checked_r   <= 1'b1;
      apr_took_r      <= 1'b0;
      apr_marks_r     <= '{marked: '0, known: '1};
      apr_pend_r      <= 1'b0;
      apr_zero_r      <= '0;
      apr_skip_r      <= '0;
      apr_run_ended_r <= '0;
    end else if (i_flush) begin
      // Every beat taken may still sit in the hold register, so only a flush that follows no
      // beat since the last reset or flush leaves the input sure to expect a start
      if (flush_start) begin
        apr_frame_r <= (!apr_lost_r && (apr_frame_r != FRAME_EXPECT || apr_pend_r)) ? FRAME_DROP :
            FRAME_EXPECT;
        apr_unsure_r <= apr_lost_r ||
            (apr_frame_r == FRAME_EXPECT && !apr_pend_r && (apr_unsure_r || apr_took_r));
        apr_lost_r <= 1'b0;
        apr_took_r <= 1'b0;
        apr_pend_r <= 1'b0;
      end
      apr_zero_r      <= '0;
      apr_skip_r      <= '0;
      apr_run_ended_r <= '0;
    end else begin
      if (apr_judge) begin
        apr_frame_r     <= apr_frame_nxt;
        apr_unsure_r    <= apr_unsure_nxt;
        apr_job_ctx_r   <= apr_job_ctx_nxt;
        apr_job_group_r <= apr_job_group_nxt;
        apr_job_beat_r  <= apr_job_beat_nxt;
        apr_run_r       <= apr_run_nxt;
        if (!apr_lost_r) begin
          apr_marks_r <= update_marks(apr_marks_r, apr_mark_set, apr_late_start, apr_beat_tag,
                                      apr_mark_clear, ctx_view);
        end
        apr_pend_r <= apr_pend_nxt;
        if (!apr_pend_judge) begin
          apr_pend_tag_r  <= apr_tag;
          apr_pend_last_r <= i_apr_tlast;
        end
      end
      if (apr_take) begin
        apr_took_r <= 1'b1;
      end
      if ((apr_judge && apr_lost_nxt) || (apr_pend_judge && apr_take) || apr_clash) begin
        apr_lost_r    <= 1'b1;
        apr_checked_r <= 1'b0;
        apr_marks_r <= forget_marks(apr_marks_r);
      end
      for (int c = 0; c < CTX_N; c++) begin
        if (i_alloc_valid && i_alloc_ctx == CTX_W'(c)) begin
          apr_zero_r[c]      <= 1'b0;
          apr_skip_r[c]      <= 1'b0;
          apr_run_ended_r[c] <= 1'b0;
        end else if (apr_judge) begin
          if (apr_skip_set[c]) begin
            apr_zero_r[c]      <= 1'b1;
            apr_skip_r[c]      <= 1'b1;
            apr_zero_from_r[c] <= '0;
          end else if (apr_short_set && apr_work_ctx == CTX_W'(c)) begin
            apr_zero_r[c]      <= 1'b1;
            apr_zero_from_r[c] <= apr_work_group;
          end else if (apr_cut_set && apr_job_ctx_r == CTX_W'(c)) begin
            apr_zero_r[c]      <= 1'b1;
            apr_zero_from_r[c] <= apr_job_group_r;
          end
          if (apr_run_end_set[c]) begin
            apr_run_ended_r[c] <= 1'b1;
          end
        end
      end
    end
    apr_skip_seen_r <= apr_skip_r;
  end

  // Error events against the errors raised. A beat's events are counted when it is judged, and
  // the beat on the port may have raised its own already.
  localparam logic [ERR_N-1:0] RX_ERRORS = ERR_N'((1 << ERR_RX_SHORT) | (1 << ERR_RX_LONG) |
      (1 << ERR_RX_START) | (1 << ERR_JOB_CUT) | (1 << ERR_RX_HALF));
  localparam logic [ERR_N-1:0] CH_ERRORS = ERR_N'((1 << ERR_CH_SHORT) | (1 << ERR_CH_LONG) |
      (1 << ERR_CH_START) | (1 << ERR_CH_END_EARLY) | (1 << ERR_CH_END_MISSING));
  localparam logic [ERR_N-1:0] APR_ERRORS = ERR_N'((1 << ERR_APR_SHORT) | (1 << ERR_APR_LONG) |
      (1 << ERR_APR_START) | (1 << ERR_APR_CUT));

  logic [ERR_N-1:0][    EVENT_W-1:0] events;
  logic [ERR_N-1:0][    EVENT_W-1:0] events_waiting_r;
  logic [ERR_N-1:0][    EVENT_W-1:0] events_judged;
  logic [ERR_N-1:0]                  error_checked;
  logic [ERR_N-1:0][CREDIT_BITS-1:0] credit_r;

  always_comb begin
    events = '0;
    if (rx_beat_valid) begin
      events[ERR_RX_START] = rx_ev_start;
      events[ERR_RX_SHORT] = EVENT_W'(rx_ev_short);
      events[ERR_RX_LONG]  = EVENT_W'(rx_ev_long);
      events[ERR_JOB_CUT]  = EVENT_W'(rx_ev_cut);
      events[ERR_RX_HALF]  = EVENT_W'(rx_ev_half);
    end
    if (i_rst_n && i_ch_tvalid) begin
      events[ERR_CH_START] = ch_ev_start;
      events[ERR_CH_SHORT] = EVENT_W'(ch_ev_short) + EVENT_W'(ch_cut_short) + EVENT_W'(ch_allow_short);
      events[ERR_CH_LONG] = EVENT_W'(ch_ev_long);
      events[ERR_CH_END_EARLY] = EVENT_W'(ch_ev_end_early) + EVENT_W'(ch_cut_early);
      events[ERR_CH_END_MISSING] = EVENT_W'(ch_ev_end_missing);
    end
    if (apr_beat_valid) begin
      events[ERR_APR_START] = apr_ev_start;
      events[ERR_APR_SHORT] = EVENT_W'(apr_ev_short);
      events[ERR_APR_LONG]  = EVENT_W'(apr_ev_long);
      events[ERR_APR_CUT]   = EVENT_W'(apr_ev_cut);
    end
    for (int b = 0; b < ERR_N; b++) begin
      events_judged[b] = '0;
      if ((RX_ERRORS[b] && rx_judge) || (CH_ERRORS[b] && ch_take) ||
          (APR_ERRORS[b] && apr_judge)) begin
        events_judged[b] = events[b];
      end
      error_checked[b] = (RX_ERRORS[b] && rx_checked_r && !rx_lost_r) ||
          (CH_ERRORS[b] && ch_checked_r && !ch_lost_r) ||
          (APR_ERRORS[b] && apr_checked_r && !apr_lost_r);
    end
  end

  function automatic int credit_left(logic [CREDIT_BITS-1:0] credit, logic [EVENT_W-1:0] count);
    return int'($signed(credit)) + int'(count);
  endfunction

  // The events of a beat left waiting on the port, as its errors may be raised a cycle after the
  // input saw it
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < ERR_N; b++) begin
      events_waiting_r[b] <= events[b] - events_judged[b];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < ERR_N; b++) begin
      if (!i_rst_n) begin
        credit_r[b] <= '0;
      end else if (flush_start && credit_r[b][CREDIT_BITS-1]) begin
        // A beat whose errors were raised before it was taken may be judged again after a flush
        credit_r[b] <= '0;
      end else if (int'($signed(credit_r[b])) < CREDIT_MAX) begin
        credit_r[b] <= credit_r[b] + CREDIT_BITS'(events_judged[b]) - CREDIT_BITS'(err_set[b]);
      end else begin
        credit_r[b] <= credit_r[b] - CREDIT_BITS'(err_set[b]);
      end
    end
  end

  // Cycles in which something owed by the new framing rules could go and did not: the fill RE
  // at index 0 of the oldest unfinished job, the start beat of that job once its first prior
  // group was replaced by a skip or a run, and the first group of the oldest job still owed
  // groups once its channel input skipped it or ended it by a run
  logic [ CTX_N-1:0] unfinished;
  logic [ CTX_N-1:0] owing;
  logic [ CTX_N-1:0] first_unfinished;
  logic [ CTX_N-1:0] first_owing;
  logic [ CTX_W-1:0] unfinished_ctx;
  logic [ CTX_W-1:0] owing_ctx;
  logic              first_record_loaded;
  logic [       1:0] credit_hist_r;
  logic              credit_steady;
  logic              fill_owed;
  logic              apr_start_owed;
  logic              ch_group_owed;
  logic              store_room;
  logic [WAIT_W-1:0] fill_wait_r;
  logic [WAIT_W-1:0] apr_start_wait_r;
  logic [WAIT_W-1:0] ch_group_wait_r;

  always_comb begin
    for (int c = 0; c < CTX_N; c++) begin
      unfinished[c] = c < CTX_M && active_r[c] && !ended_r[c];
      owing[c] = unfinished[c] && groups_r[c] < group_counts[c];
    end
  end

  assign first_unfinished = oldest(unfinished, job_r);
  assign first_owing = oldest(owing, job_r);
  assign unfinished_ctx = first_index(first_unfinished);
  assign owing_ctx = first_index(first_owing);
  assign first_record_loaded = groups_r[unfinished_ctx] != '0 &&
      REC_PTR_W'(loaded_r - first_rec_r[unfinished_ctx]) != '0 &&
      REC_PTR_W'(loaded_r - first_rec_r[unfinished_ctx]) <= REC_PTR_W'(REC_N);
  // Admission sees the credits through registers, so a credit counts once it has stood for a
  // slot
  assign credit_steady = i_credit_ok == '1 && credit_hist_r == '1;
  assign fill_owed = unfinished != '0 && rx_fill_due_r[unfinished_ctx] &&
      next_re_r[unfinished_ctx] == '0 && !rx_lost_r;
  assign apr_start_owed = unfinished != '0 && ctx_view[unfinished_ctx].apr &&
      apr_skip_seen_r[unfinished_ctx] && !apr_lost_r && rx_queued_r[unfinished_ctx] &&
      !rx_lost_r && i_rx_tvalid && rx_start && rx_tag == ctx_view[unfinished_ctx].tag;
  // The factorization store holds REC_N records, so a group waits while that many are out
  assign store_room = REC_PTR_W'(sent_r - released_r) < REC_PTR_W'(REC_N);
  assign ch_group_owed = owing != '0 && ch_skip_r[owing_ctx] && groups_r[owing_ctx] == '0 &&
      !ch_lost_r;

  always_ff @(posedge i_clk) begin
    credit_hist_r <= {credit_hist_r[0], i_credit_ok == '1};
    if (clear || !fill_owed || (adm.valid && adm.ctx == unfinished_ctx)) begin
      fill_wait_r <= '0;
    end else if (first_record_loaded && credit_steady && fill_wait_r != '1) begin
      fill_wait_r <= fill_wait_r + 1'b1;
    end
    if (clear || !apr_start_owed || rx_take) begin
      apr_start_wait_r <= '0;
    end else if (first_record_loaded && credit_steady && apr_start_wait_r != '1) begin
      apr_start_wait_r <= apr_start_wait_r + 1'b1;
    end
    if (clear || !ch_group_owed || grp_take) begin
      ch_group_wait_r <= '0;
    end else if (i_grp_ready && store_room && ch_group_wait_r != '1) begin
      ch_group_wait_r <= ch_group_wait_r + 1'b1;
    end
  end

  // Prior replacement of each admitted RE, followed to the cycle its priors leave
  logic               replaced;
  logic [Y_DELAY-1:0] replaced_hist_r;

  assign replaced = adm.valid && !adm.fill && ctx_view[adm.ctx].apr && apr_zero_r[adm.ctx] &&
      COUNT_W'(adm.re_index) >= apr_zero_from_r[adm.ctx] && !apr_lost_r;

  always_ff @(posedge i_clk) begin
    replaced_hist_r <= {replaced_hist_r[Y_DELAY-2:0], !clear && replaced};
  end

  // Start waits, off while the model of the input is lost
  always_ff @(posedge i_clk) begin
    if (clear || !i_ch_tvalid || !ch_start || ch_hits == '0 || ch_take || ch_lost_r) begin
      ch_wait_r <= '0;
    end else if (i_grp_ready && ch_wait_r != '1) begin
      ch_wait_r <= ch_wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear || !i_rx_tvalid || !rx_start || (rx_hits & rx_head) == '0 || rx_take || rx_lost_r) begin
      rx_wait_r <= '0;
    end else if (rx_ready_to_start && rx_wait_r != '1) begin
      rx_wait_r <= rx_wait_r + 1'b1;
    end
  end

  // Queues follow the framing references
  always_ff @(posedge i_clk) begin
    if (clear) begin
      active_r     <= '0;
      rx_queued_r  <= '0;
      ch_queued_r  <= '0;
      apr_queued_r <= '0;
      ended_r      <= '0;
    end else begin
      if (rx_judge) begin
        rx_queued_r <= rx_queued_r & ~rx_remove;
      end
      if (ch_take) begin
        ch_queued_r <= ch_queued_r & ~ch_remove;
      end
      if (apr_judge) begin
        apr_queued_r <= apr_queued_r & ~apr_remove;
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

  // Environment
  m_start_in_reset :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  m_reset_length :
  assume property (@(posedge i_clk) !(i_rst_n && !rst_n_hist_r[0] && rst_n_hist_r[1]));

  m_flush_length :
  assume property (@(posedge i_clk) !i_rst_n || i_flush == (flush_left_r != '0 || flush_start));

  m_flush_after_reset :
  assume property (@(posedge i_clk) !i_flush || !after_reset);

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
  assume property (@(posedge i_clk) !i_rst_n || !i_apr_rules || !i_apr_tvalid || apr_in_job_r ||
    (apr_start && (apr_hits & apr_head) != '0 && i_apr_tlast == (apr_job_beats == 9'd1) &&
     i_apr_tdata[15:0] == {ctx_view[apr_head_ctx].tag, 8'h00}));

  m_apr_rules_body :
  assume property (@(posedge i_clk) !i_rst_n || !i_apr_rules || !i_apr_tvalid || !apr_in_job_r ||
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

  // With fewer marks kept than tags, only the tags kept are used
  m_tags_kept :
  assume property (@(posedge i_clk) MARK_N >= 2 ** TAG_W || !i_rst_n ||
    ((!i_alloc_valid || 32'(ctx_view[i_alloc_ctx].tag) < MARK_N) &&
     (!i_rx_tvalid || !rx_start || 32'(rx_tag) < MARK_N) &&
     (!i_ch_tvalid || !ch_start || 32'(ch_tag) < MARK_N) &&
     (!i_apr_tvalid || !apr_start || 32'(apr_tag) < MARK_N)));

  // Tags of the jobs held are distinct, so that a start beat names one job
  m_alloc_tag :
  assume property (@(posedge i_clk) !i_alloc_valid || tag_hits(
      active_r, ctx_view[i_alloc_ctx].tag, ctx_view
  ) == '0);

  // A context is retired once its job's last RE was admitted and every one of its groups was
  // sent, and once every input has passed the job and left it. Reuse of a context while the
  // channel receiver still owes groups of its old job is left out, because a group names its job
  // only by context. The controller frees a context a latency after the job's last RE, so the
  // inputs are done with the job by then.
  m_retire_ended :
  assume property (@(posedge i_clk) !i_retire ||
    (i_rst_n && !i_flush && 32'(i_retire_ctx) < CTX_N && active_r[i_retire_ctx] &&
     ended_r[i_retire_ctx] && !rx_queued_r[i_retire_ctx] && !ch_queued_r[i_retire_ctx] &&
     !apr_queued_r[i_retire_ctx] &&
     !rx_job_open[i_retire_ctx] && !ch_job_open[i_retire_ctx] && !apr_job_open[i_retire_ctx] &&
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

  // A fill RE only for a job that its RX input ended with one, and REs, prior groups and channel
  // groups only for jobs that their input started, skipped or ended by a run. Groups that the
  // rules replace are zero and flagged.
  a_fill_due :
  assert property (@(posedge i_clk) clear || !adm.valid || !adm.fill || rx_lost_r ||
    rx_fill_due_r[adm.ctx] || (rx_beat_valid && rx_fill_set[adm.ctx]));

  a_fill_last :
  assert property (@(posedge i_clk) clear || !adm.valid || !adm.fill || adm.job_last);

  a_re_started :
  assert property (@(posedge i_clk) clear || !adm.valid || adm.fill || rx_lost_r ||
    !rx_queued_r[adm.ctx] || (rx_beat_valid && rx_remove[adm.ctx]));

  a_apr_started :
  assert property (@(posedge i_clk) clear || !adm.valid || adm.fill || !ctx_view[adm.ctx].apr ||
    apr_lost_r || !apr_queued_r[adm.ctx] || (apr_beat_valid && apr_remove[adm.ctx]));

  a_apr_replaced :
  assert property (@(posedge i_clk) clear || !replaced_hist_r[Y_DELAY-1] || adm_apr == '0);

  a_group_started :
  assert property (@(posedge i_clk) clear || !grp_take || ch_lost_r || !ch_queued_r[grp.ctx] ||
    (i_rst_n && i_ch_tvalid && ch_remove[grp.ctx]));

  // The channel input has no hold register, so a start waits on the port while its queue is empty
  a_ch_start_waits :
  assert property (@(posedge i_clk) !ch_take || !ch_start || ch_queued_r != '0 || i_alloc_valid ||
    ch_lost_r);

  a_group_zero :
  assert property (@(posedge i_clk) clear || !grp_take || ch_lost_r ||
    !((ch_zero_r[grp.ctx] && groups_r[grp.ctx] >= ch_zero_from_r[grp.ctx]) ||
      (i_rst_n && i_ch_tvalid && ch_skip_set[grp.ctx])) || (grp.err && grp.h == '0));

  // A job that a run ended, or whose start named a later job, gets its fill RE, its first zero
  // group or its RE 0 with zero priors within two slots of cycles in which it can, with no later
  // start needed
  a_fill_owed :
  assert property (@(posedge i_clk) !i_rst_n || fill_wait_r < WAIT_W'(OWED_WAIT));

  a_apr_start_owed :
  assert property (@(posedge i_clk) !i_rst_n || apr_start_wait_r < WAIT_W'(OWED_WAIT));

  a_ch_group_owed :
  assert property (@(posedge i_clk) !i_rst_n || ch_group_wait_r < WAIT_W'(OWED_WAIT));

  // No error bit beyond the events of the beats judged, so none from the later beats of a run or
  // from a silent drop
  for (genvar b = 0; b < ERR_N; b++) begin : g_error_event
    a_error_event :
    assert property (@(posedge i_clk) !i_rst_n || !err_set[b] || !error_checked[b] || credit_left(
        credit_r[b], events[b] > events_waiting_r[b] ? events[b] : events_waiting_r[b]
    ) > 0);
  end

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

  c_run_fill :
  cover property (@(posedge i_clk) i_rst_n && adm.valid && adm.fill && rx_run_ended_r[adm.ctx]);

  c_run_zero_group :
  cover property (@(posedge i_clk) i_rst_n && grp_take && ch_run_ended_r[grp.ctx]);

  c_run_zero_priors :
  cover property (@(posedge i_clk) i_rst_n && replaced && apr_run_ended_r[adm.ctx]);

  c_short_run :
  cover property (@(posedge i_clk) i_rst_n && ch_take && ch_short_run && !ch_lost_r);

  c_late_start :
  cover property (@(posedge i_clk) i_rst_n && ch_take && ch_late_start && !ch_lost_r);

  c_silent_drop :
  cover property (@(posedge i_clk) i_rst_n && ch_take && ch_frame_r == FRAME_DROP && !ch_start &&
    !ch_lost_r && !ch_unsure_r);

  c_later_job_start :
  cover property (@(posedge i_clk) ch_take && ch_start && (ch_hits & oldest(
      ch_queued_r, job_r
  )) == '0 && ch_hits != '0);

endmodule
