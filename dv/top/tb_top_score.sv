// LLR scoreboard, output framing and the measurements taken at the ports
module tb_top_score
  import tb_top_pkg::*;
(
    input logic         i_clk,
    input int           i_cycle,
    // LLR stream
    input logic         i_llr_tvalid,
    input logic         i_llr_tready,
    input logic [127:0] i_llr_tdata,
    input logic [ 15:0] i_llr_tkeep,
    input logic [ 26:0] i_llr_tuser,
    input logic         i_llr_tlast,
    // Input monitors
    input logic         i_rx_tvalid,
    input logic         i_rx_tready,
    input logic [  8:0] i_rx_tuser,
    input logic         i_rx_tlast,
    input logic         i_ch_tvalid,
    input logic         i_ch_tready,
    input logic [  9:0] i_ch_tuser,
    input logic         i_ch_tlast
);

  localparam int MODE_SFBC = 2;
  localparam int ERROR_LIMIT = 20;
  localparam int OUTBUF_ENTRIES = 64;

  // An RE admitted this many cycles or more after the last refused beat, with the lag count at
  // 0, must leave at LAT. The count sees refused beats through the block's registers, so REs
  // admitted sooner may still leave late.
  localparam int CATCH_UP_CYCLES = 3;

  // How an RE was admitted: behind the output or too soon after a refused beat, on schedule
  // before any refused beat, or on schedule after one
  typedef enum int {
    SCHEDULE_OFF,
    SCHEDULE_FIRST,
    SCHEDULE_AGAIN
  } schedule_e;

  typedef enum int {
    FLUSH_NONE,
    FLUSH_WAIT,
    FLUSH_CLOSED
  } flush_e;

  int errors;
  int beats_seen;
  int groups_seen;

  // Expected beats and committed jobs
  out_beat_t expected[$];
  job_t jobs[$];
  int next_re;
  int beat_index;
  bit packet_open;
  int first_beat_cycle;
  flush_e flush_state;
  bit held_allowed;
  bit fill_group;

  // Ways an eight-antenna RE can have the wrong length
  typedef enum int {
    HALF_ON_FIRST,
    HALF_MISSING,
    HALF_FIRST_LAST
  } half_form_e;

  // Latency bookkeeping by tag and RE index
  int rx_time[int][$];
  int held_start[int];
  rx_job_t rx_queue[$];
  bit rx_late_tags[int];
  int rx_handshakes[$];
  int rx_handshake_tags[$];
  int rx_tag;
  int rx_re;
  int rx_valid_since;
  int rx_last_handshake;
  int tag_group_size[int];
  int tag_re_count[int];
  int tag_antennas[int];
  int tag_beats[int];
  bit rx_in_job;
  bit rx_half_held;
  rx_drop_t rx_drops;
  int grid_phase;
  int lat_expected;
  int lat_min;
  int lat_max;
  int lat_count;
  int lat_gap_count;
  int fill_partner;
  int outstanding_max;

  // Output schedule: refused beats (TVALID high, TREADY low) and the lag count they build,
  // which every slot without an admission takes down by 3
  int lag;
  int lag_max;
  int last_refused;
  int refused_count;
  int refused_through[$];
  int schedule_cycle;
  bit schedule_known;
  schedule_e on_schedule[int][$];
  int schedule_res;
  int schedule_admitted;
  bit llr_waiting;
  int presented_at;
  int last_beat_cycle;

  // Admission rate of every RE, or of the REs of rate_jobs jobs from tag rate_tag on against
  // their own limit
  int rate_tag;
  int rate_jobs;
  real rate_limit;

  // Channel groups by tag and index
  int ch_last_time[int];
  int ch_groups[$];
  int ch_tag;
  int ch_group;
  int chlat_min;
  int chlat_max;
  int chlat_count;
  int ch_beat;

  // Events for the cover points: wrong-length REs by form, five-beat packets cut short or
  // too long, and job changes between antenna counts with the previous job in flight
  int half_forms[3];
  int ch_short5;
  int ch_long5;
  int antennas_last;
  int antenna_change;
  int antenna_changes;

  initial clear();

  function automatic void clear();
    errors = 0;
    grid_phase = -1;
    last_refused = -1;
    refused_count = 0;
    refused_through.delete();
    schedule_cycle = -1;
    llr_waiting = 0;
    presented_at = -1;
    last_beat_cycle = -1;
    rate_tag = -1;
    rate_jobs = 1;
    rate_limit = 3.0;
    foreach (half_forms[i]) half_forms[i] = 0;
    ch_short5 = 0;
    ch_long5 = 0;
    antenna_change = 0;
    antenna_changes = 0;
    rx_late_tags.delete();
    restart();
  endfunction

  // Everything but the error count and the admission grid, which a flush keeps
  function automatic void restart();
    beats_seen  = 0;
    groups_seen = 0;
    expected.delete();
    jobs.delete();
    next_re = 0;
    beat_index = 0;
    packet_open = 0;
    first_beat_cycle = 0;
    flush_state = FLUSH_NONE;
    held_allowed = 0;
    fill_group = 0;
    rx_time.delete();
    held_start.delete();
    rx_queue.delete();
    rx_handshakes.delete();
    rx_handshake_tags.delete();
    rx_tag = -1;
    rx_re = 0;
    rx_valid_since = -1;
    rx_last_handshake = -1;
    tag_group_size.delete();
    tag_re_count.delete();
    tag_antennas.delete();
    tag_beats.delete();
    rx_in_job = 0;
    rx_half_held = 0;
    rx_drops = rx_drop_idle();
    antennas_last = 0;
    lat_expected = -1;
    lat_min = 0;
    lat_max = 0;
    lat_count = 0;
    lat_gap_count = 0;
    fill_partner = -1;
    outstanding_max = 0;
    lag = 0;
    lag_max = 0;
    schedule_known = 1;
    on_schedule.delete();
    schedule_res = 0;
    schedule_admitted = 0;
    ch_last_time.delete();
    ch_groups.delete();
    ch_tag = -1;
    ch_group = 0;
    chlat_min = 0;
    chlat_max = 0;
    chlat_count = 0;
    ch_beat = 0;
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("ERROR: cycle %0d: %s", i_cycle, message);
    if (errors >= ERROR_LIMIT) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void add_expected(out_beat_t beat);
    expected.push_back(beat);
  endfunction

  function automatic void add_job(job_t job);
    jobs.push_back(job);
    tag_group_size[int'(job.tag)] = job.group_size;
    tag_re_count[int'(job.tag)]   = job.re_count;
    tag_antennas[int'(job.tag)]   = job.ant8 ? 8 : job.ant2 ? 2 : 4;
    tag_beats[int'(job.tag)]      = job.beats;
    rx_queue.push_back('{tag: int'(job.tag), ant8: job.ant8});
  endfunction

  // Flush: a beat held on the bus may still leave, then the open packet is closed once
  function automatic void flush_begin(bit held);
    flush_state  = FLUSH_WAIT;
    held_allowed = held;
    // A flush inside a job, a run or a silent drop leaves the RX input in a silent drop
    rx_drops.silent = rx_in_job || rx_half_held || rx_drops.run_beats > 0 || rx_drops.silent;
    rx_drops.run_beats = 0;
    rx_in_job    = 0;
    rx_half_held = 0;
    rx_queue.delete();
    lat_expected = -1;
    // The block clears its lag count in every flush cycle while a held beat may still be
    // refused, so the schedule is followed again from the next pass
    schedule_known = 0;
    lag = 0;
    while (expected.size() > (held ? 1 : 0)) void'(expected.pop_back());
  endfunction

  function automatic void flush_end();
    if (held_allowed) fail("the beat held on the LLR stream was not sent after the flush");
    if (flush_state == FLUSH_WAIT && packet_open)
      fail($sformatf("open packet of job tag %0d not closed after the flush", jobs[0].tag));
    flush_state = FLUSH_NONE;
    jobs.delete();
    expected.delete();
    packet_open = 0;
    next_re = 0;
    beat_index = 0;
  endfunction

  function automatic int key(int tag, int index);
    return tag * 65536 + index;
  endfunction

  // Refused beats in cycles first to last, both included and both already seen
  function automatic int refused_between(int first, int last);
    if (last >= refused_through.size()) last = refused_through.size() - 1;
    if (last < first || last < 0) return 0;
    return refused_through[last] - (first > 0 ? refused_through[first-1] : 0);
  endfunction

  // Once a cycle, from whichever edge process comes first: refused beats, the lag count they
  // add to, and the cycle in which each LLR beat was first presented
  function automatic void schedule_step();
    bit refused;
    if (schedule_cycle == i_cycle) return;
    schedule_cycle = i_cycle;
    refused = i_llr_tvalid === 1'b1 && i_llr_tready === 1'b0;
    if (refused) begin
      refused_count++;
      last_refused = i_cycle;
      lag++;
      if (lag > lag_max) lag_max = lag;
    end
    while (refused_through.size() < i_cycle) begin
      refused_through.push_back(refused_through.size() > 0 ? refused_through[$] : 0);
    end
    refused_through.push_back(refused_count);
    if (i_llr_tvalid === 1'b1) begin
      if (!llr_waiting) presented_at = i_cycle;
      llr_waiting = i_llr_tready !== 1'b1;
    end else begin
      llr_waiting = 0;
    end
  endfunction

  // Compare one beat with the next expected one. Returns the bytes that have a prior of their
  // own, none for an extra beat.
  function automatic logic [15:0] compare(logic [127:0] data, logic [15:0] keep, logic [26:0] user,
                                          logic last);
    out_beat_t exp;
    logic [127:0] mask;
    if (expected.size() == 0) begin
      fail($sformatf("extra LLR beat tdata=%h tkeep=%h tuser=%h tlast=%b", data, keep, user, last));
      return '0;
    end
    exp = expected.pop_front();
    for (int i = 0; i < 16; i++) mask[8*i+:8] = {8{exp.keep[i]}};
    // Case inequality, so that an unknown LLR never matches
    if ((data & mask) !== (exp.data & mask) || keep !== exp.keep || user !== exp.user ||
        last !== exp.last) begin
      fail($sformatf("LLR beat %0d differs (tag %0d, RE %0d)", beats_seen, user[7:0], user[23:8]));
      $display("  expected tdata=%h tkeep=%h tuser=%h tlast=%b", exp.data & mask, exp.keep,
               exp.user, exp.last);
      $display("  seen     tdata=%h tkeep=%h tuser=%h tlast=%b", data & mask, keep, user, last);
    end
    return exp.own_prior;
  endfunction

  function automatic bit has_handshake(int tag, int re);
    return rx_time.exists(key(tag, re)) && rx_time[key(tag, re)].size() > 0;
  endfunction

  // Latency of a finished group from its RE's handshake
  function automatic void check_latency(int tag, int re, int mode, bit error, int beats);
    int taken;
    int partner;
    int wanted;
    int seen;
    schedule_e admitted_on_schedule;
    if (fill_partner >= 0) begin
      if (key(tag, re) != fill_partner || !error || has_handshake(tag, re))
        fail($sformatf("SFBC even RE %0d of tag %0d left before its odd RE was taken", re - 1, tag
             ));
      fill_partner = -1;
    end
    if (held_start.exists(key(tag, re))) begin
      check_held_start(tag, re, error);
      return;
    end
    if (!rx_time.exists(key(tag, re)) || rx_time[key(tag, re)].size() == 0) begin
      if (!error) fail($sformatf("group of tag %0d RE %0d has no RX handshake", tag, re));
      return;
    end
    taken = rx_time[key(tag, re)].pop_front();
    admitted_on_schedule = SCHEDULE_OFF;
    if (on_schedule.exists(key(tag, re)) && on_schedule[key(tag, re)].size() > 0)
      admitted_on_schedule = on_schedule[key(tag, re)].pop_front();
    if (error || LAT < 0) return;
    if (lat_expected < 0 && !(schedule_known && admitted_on_schedule != SCHEDULE_OFF)) return;
    seen   = i_cycle - taken;
    wanted = LAT;
    if (mode == MODE_SFBC && re % 2 == 0) begin
      // The odd RE may be a fill RE, which has no handshake and leaves no gap rule, so the
      // even RE is judged when the odd RE's group comes
      if (!rx_time.exists(key(tag, re + 1)) || rx_time[key(tag, re+1)].size() == 0) begin
        fill_partner = key(tag, re + 1);
        return;
      end
      partner = rx_time[key(tag, re+1)][0];
      if (partner > taken + 3) begin
        wanted = partner + SFBC_GAP_LAT - taken;
        lat_gap_count++;
      end
    end

    // Under backpressure only an RE admitted on schedule with no refused beat up to its due
    // cycle is held to LAT
    if (lat_expected < 0) begin
      if (wanted != LAT || refused_between(taken, taken + LAT) > 0) return;
      if (admitted_on_schedule == SCHEDULE_AGAIN) schedule_res++;
      if (seen != LAT)
        fail($sformatf(
             "tag %0d RE %0d was admitted on schedule and left %0d cycles after it, expected %0d",
             tag,
             re,
             seen,
             LAT
             ));
    end else if (seen != wanted) begin
      fail($sformatf("latency of tag %0d RE %0d is %0d, expected %0d", tag, re, seen, wanted));
    end
    if (i_cycle - first_beat_cycle != beats - 1)
      fail($sformatf("%0d beats of tag %0d RE %0d not in consecutive cycles", beats, tag, re));
    if (lat_expected >= 0 && wanted == lat_expected) begin
      if (lat_count == 0 || seen < lat_min) lat_min = seen;
      if (lat_count == 0 || seen > lat_max) lat_max = seen;
      lat_count++;
    end
  endfunction

  // RE 0 admitted from the hold register has no handshake of its own. It leaves LAT after the
  // first cycle of a slot on the grid, at least two cycles after its start beat was taken.
  function automatic void check_held_start(int tag, int re, bit error);
    int slot;
    int taken;
    taken = held_start[key(tag, re)];
    held_start.delete(key(tag, re));
    if (error || LAT < 0 || lat_expected < 0) return;
    slot = i_cycle - LAT;
    if (slot < taken + 2 || (grid_phase >= 0 && slot % SLOT_CYCLES != grid_phase))
      fail($sformatf(
           "tag %0d RE %0d, admitted from the hold register after its start beat in cycle %0d, left in cycle %0d",
           tag,
           re,
           taken,
           i_cycle
           ));
  endfunction

  // Framing, clip and zero checks of one beat
  function automatic void frame(logic [127:0] data, logic [15:0] keep, logic [26:0] user,
                                logic last, logic [15:0] own_prior);
    job_t job;
    int tag;
    int re;
    bit eog;
    bit error;
    int beats;
    int earliest;
    logic signed [7:0] llr;
    tag = int'(user[7:0]);
    re = int'(user[23:8]);
    eog = user[24];
    error = user[25];
    if (jobs.size() == 0) begin
      fail($sformatf("LLR beat of tag %0d RE %0d with no job open", tag, re));
      return;
    end
    job   = jobs[0];
    beats = llr_beats(job.n_llr);
    if (tag != int'(job.tag)) fail($sformatf("beat carries tag %0d, job tag is %0d", tag, job.tag));
    if (re != next_re)
      fail($sformatf("beat of tag %0d carries RE %0d, expected RE %0d", tag, re, next_re));
    if (keep != llr_keep(job.n_llr, beat_index))
      fail($sformatf(
           "tag %0d RE %0d beat %0d: TKEEP %h, expected %h",
           tag,
           re,
           beat_index,
           keep,
           llr_keep(
               job.n_llr, beat_index
           )
           ));
    if (eog != (beat_index == beats - 1))
      fail($sformatf("tag %0d RE %0d beat %0d: end-of-group %b", tag, re, beat_index, eog));
    // A fill RE has no received vector and no channel, so every LLR is -1. An odd fill RE of
    // an SFBC job sends x2 as detected from its even partner, so it is left out.
    if (beat_index == 0)
      fill_group = error && !(job.mode == MODE_SFBC && re % 2 == 1) && !held_start.exists(
          key(tag, re)
      ) && !(rx_time.exists(
          key(tag, re)
      ) && rx_time[key(
          tag, re
      )].size() > 0);
    for (int i = 0; i < 16; i++) begin
      if (keep[i]) begin
        llr = data[8*i+:8];
        if (fill_group && llr != -1)
          fail($sformatf(
               "fill RE %0d of tag %0d: LLR %0d is %0d, expected -1",
               re,
               tag,
               16 * beat_index + i,
               llr
               ));
        // An extrinsic LLR is 0 when the channel says nothing about its bit, which only a bit
        // with a non-zero prior of its own can send
        if (llr == 0 && !(job.apr && own_prior[i]))
          fail($sformatf(
               "tag %0d RE %0d: LLR %0d is zero without a prior of its own",
               tag,
               re,
               16 * beat_index + i
               ));
        if (int'(llr) > job.clip || -int'(llr) > job.clip)
          fail($sformatf(
               "tag %0d RE %0d: LLR %0d is %0d, clip %0d",
               tag,
               re,
               16 * beat_index + i,
               llr,
               job.clip
               ));
      end
    end
    // A group is never presented ahead of its schedule, with or without backpressure
    if (beat_index == 0 && LAT >= 0 && !error && has_handshake(tag, re)) begin
      earliest = rx_time[key(tag, re)][0] + LAT - beats + 1;
      if (presented_at < earliest)
        fail($sformatf(
             "first of %0d beats of tag %0d RE %0d presented in cycle %0d, %0d cycles early",
             beats,
             tag,
             re,
             presented_at,
             earliest - presented_at
             ));
    end
    packet_open = 1;
    if (beat_index == 0) first_beat_cycle = i_cycle;
    if (eog || beat_index == beats - 1) begin
      groups_seen++;
      check_latency(tag, re, job.mode, error, beats);
      if (last && re != job.re_count - 1 && !error)
        fail($sformatf(
             "TLAST on tag %0d RE %0d before the job's last RE without the error flag", tag, re));
      if (!last && re >= job.re_count - 1)
        fail($sformatf("no TLAST on the last group of tag %0d (RE %0d)", tag, re));
      beat_index = 0;
      if (last || re >= job.re_count - 1) begin
        void'(jobs.pop_front());
        next_re = 0;
        packet_open = 0;
      end else begin
        next_re = re + 1;
      end
    end else begin
      if (last) fail($sformatf("TLAST inside the group of tag %0d RE %0d", tag, re));
      beat_index++;
    end
  endfunction

  // Closing beat after a flush
  function automatic void closing(logic [127:0] data, logic [15:0] keep, logic [26:0] user,
                                  logic last);
    if (flush_state != FLUSH_WAIT) begin
      fail($sformatf("beat with the flush flag outside a flush (tuser=%h)", user));
      return;
    end
    if (!packet_open) fail("closing beat for a packet that was not open");
    if (keep != 0) fail($sformatf("closing beat with TKEEP %h", keep));
    if (data !== '0) fail($sformatf("closing beat with TDATA %h", data));
    if (user[25:8] !== '0)
      fail($sformatf("closing beat with RE, end-of-group or error set: %h", user));
    if (!last) fail("closing beat without TLAST");
    if (jobs.size() > 0 && user[7:0] != jobs[0].tag)
      fail($sformatf("closing beat carries tag %0d, open job tag %0d", user[7:0], jobs[0].tag));
    flush_state = FLUSH_CLOSED;
    packet_open = 0;
    jobs.delete();
  endfunction

  // Output beats
  always @(posedge i_clk) begin
    logic [15:0] own_prior;
    schedule_step();
    if (i_llr_tvalid && i_llr_tready) begin
      last_beat_cycle = i_cycle;
      if (i_llr_tuser[26]) begin
        closing(i_llr_tdata, i_llr_tkeep, i_llr_tuser, i_llr_tlast);
      end else begin
        if (flush_state == FLUSH_CLOSED) fail("LLR beat after the closing beat of a flush");
        else if (flush_state == FLUSH_WAIT) begin
          if (!held_allowed) fail("LLR beat after the flush that was not on the bus before it");
          held_allowed = 0;
        end
        own_prior = compare(i_llr_tdata, i_llr_tkeep, i_llr_tuser, i_llr_tlast);
        frame(i_llr_tdata, i_llr_tkeep, i_llr_tuser, i_llr_tlast, own_prior);
      end
      beats_seen++;
    end
  end

  // RX admissions by tag and RE, their grid, and channel-group latency where an RE waited
  always @(posedge i_clk) begin
    bit admitted;
    schedule_step();
    admitted = 0;
    if (i_rx_tvalid && rx_valid_since < 0) rx_valid_since = i_cycle;
    if (i_rx_tvalid && i_rx_tready) begin
      admitted = 0;
      if (i_rx_tuser[0] && rx_queued(rx_queue, int'(i_rx_tuser[8:1]))) begin
        bit held;
        bit first_due;
        first_due = rx_in_job && !rx_half_held && tag_antennas[rx_tag] == 8;
        held = rx_start(rx_queue, rx_late_tags, int'(i_rx_tuser[8:1]), first_due);
        if (tag_antennas[int'(i_rx_tuser[8:1])] != antennas_last && antennas_last != 0 &&
            rx_handshakes.size() > groups_seen) begin
          antenna_change = 10 * antennas_last + tag_antennas[int'(i_rx_tuser[8:1])];
          antenna_changes++;
        end
        antennas_last = tag_antennas[int'(i_rx_tuser[8:1])];
        rx_tag = int'(i_rx_tuser[8:1]);
        rx_re = 0;
        rx_in_job = 1;
        rx_half_held = 0;
        rx_drop_start(rx_drops);
        if (tag_antennas[rx_tag] == 8) rx_first_half();
        else if (held) admit_held_start();
        else admitted = 1;
      end else if (i_rx_tuser[0] || !rx_in_job) begin
        // A start of no queued job ends the job in progress. It and every beat outside a job
        // are dropped, in a run that may end the oldest queued job or silently.
        rx_in_job = 0;
        rx_half_held = 0;
        rx_drop(rx_queue, rx_late_tags, rx_drops, i_rx_tuser[0], int'(i_rx_tuser[8:1]), i_rx_tlast,
                oldest_beats());
      end else if (rx_in_job && tag_antennas[rx_tag] != 8) begin
        rx_re++;
        admitted = rx_re < tag_re_count[rx_tag];
      end else if (rx_in_job && !rx_half_held) begin
        rx_re++;
        rx_first_half();
      end else if (rx_in_job) begin
        // The second beat carries the half flag, and its handshake admits the RE
        rx_half_held = 0;
        if (i_rx_tuser[1]) admitted = 1;
        else wrong_length(HALF_MISSING);
      end
      if (admitted) begin
        if (grid_phase >= 0 && i_cycle % 3 != grid_phase)
          fail($sformatf(
               "RX admission of tag %0d RE %0d at cycle phase %0d, the grid has phase %0d",
               rx_tag,
               rx_re,
               i_cycle % 3,
               grid_phase
               ));
        grid_phase = i_cycle % 3;
        admit_on_schedule(rx_tag, rx_re);
        rx_time[key(rx_tag, rx_re)].push_back(i_cycle);
        rx_handshakes.push_back(i_cycle);
        rx_handshake_tags.push_back(rx_tag);
        if (rx_handshakes.size() - groups_seen > outstanding_max)
          outstanding_max = rx_handshakes.size() - groups_seen;
        if (outstanding_max > OUTBUF_ENTRIES)
          fail($sformatf(
               "%0d REs admitted and not yet out, the output buffer holds %0d",
               outstanding_max,
               OUTBUF_ENTRIES
               ));
        if (tag_group_size[rx_tag] > 0 && rx_re % tag_group_size[rx_tag] == 0 &&
            ch_last_time.exists(
                key(rx_tag, rx_re / tag_group_size[rx_tag])
            )) begin
          int arrived;
          arrived = ch_last_time[key(rx_tag, rx_re/tag_group_size[rx_tag])];
          if (rx_valid_since <= arrived && rx_last_handshake < arrived) begin
            if (chlat_count == 0 || i_cycle - arrived < chlat_min) chlat_min = i_cycle - arrived;
            if (chlat_count == 0 || i_cycle - arrived > chlat_max) chlat_max = i_cycle - arrived;
            chlat_count++;
          end
        end
        rx_last_handshake = i_cycle;
        if (i_rx_tlast || rx_re == tag_re_count[rx_tag] - 1) begin
          rx_in_job = 0;
          rx_drops.silent = !i_rx_tlast;
        end
      end
      rx_valid_since = -1;
    end

    // Every slot takes the lag count down by its free beat cycles: 3 when empty, 3 - r when
    // it admits an RE of r beats. A fill RE's slot looks empty here, which only leaves our
    // count below the block's.
    if (grid_phase >= 0 && i_cycle % SLOT_CYCLES == grid_phase) begin
      int free_cycles;
      free_cycles = admitted ? SLOT_CYCLES - tag_beats[rx_tag] : SLOT_CYCLES;
      lag = lag > free_cycles ? lag - free_cycles : 0;
    end
    if (i_ch_tvalid && i_ch_tready) begin
      if (i_ch_tuser[0]) begin
        if (ch_beat > 0 && tag_antennas.exists(ch_tag) && tag_antennas[ch_tag] == 8) ch_short5++;
        ch_tag   = int'(i_ch_tuser[9:2]);
        ch_group = 0;
        ch_beat  = 0;
      end
      ch_beat++;
      if (i_ch_tlast && tag_antennas.exists(ch_tag) && tag_antennas[ch_tag] == 8) begin
        if (ch_beat < 5) ch_short5++;
        if (ch_beat > 5) ch_long5++;
      end
      if (i_ch_tlast) ch_beat = 0;
      if (i_ch_tlast) begin
        ch_last_time[key(ch_tag, ch_group)] = i_cycle;
        ch_groups.push_back(i_cycle);
        ch_group++;
      end
    end
  end

  // A start of a two- or four-antenna job taken into the hold register admits its RE 0 in a
  // later slot, so its latency and grid phase are checked when its group leaves
  function automatic void admit_held_start();
    held_start[key(rx_tag, 0)] = i_cycle;
    rx_handshakes.push_back(i_cycle);
    rx_handshake_tags.push_back(rx_tag);
    if (i_rx_tlast || tag_re_count[rx_tag] == 1) begin
      rx_in_job = 0;
      rx_drops.silent = !i_rx_tlast;
    end
  endfunction

  // RX beats of the oldest queued job, which a run must reach to end it
  function automatic int oldest_beats();
    if (rx_queue.size() == 0) return 0;
    return tag_re_count[rx_queue[0].tag] * (rx_queue[0].ant8 ? 2 : 1);
  endfunction

  // First beat of an eight-antenna RE, held by the block until the second comes
  function automatic void rx_first_half();
    if (i_rx_tuser[1] && !i_rx_tuser[0]) wrong_length(HALF_ON_FIRST);
    else if (i_rx_tlast) wrong_length(HALF_FIRST_LAST);
    else rx_half_held = 1;
  endfunction

  // The job ends with a fill RE, and its later beats are dropped silently through TLAST or up
  // to the next start
  function automatic void wrong_length(half_form_e form);
    half_forms[form]++;
    rx_in_job = 0;
    rx_half_held = 0;
    rx_drops.silent = !i_rx_tlast;
  endfunction

  // An admission long enough after the last refused beat must find the lag count at most 3 - r
  // for an RE of r beats, since the block's own count sees the same beats later
  function automatic void admit_on_schedule(int tag, int re);
    bit settled;
    int allowed;
    settled = last_refused < 0 || i_cycle - last_refused >= CATCH_UP_CYCLES;
    allowed = SLOT_CYCLES - tag_beats[tag];
    if (schedule_known && settled && lag > allowed)
      fail($sformatf(
           "tag %0d RE %0d of %0d beats admitted with the lag count at %0d, %0d cycles after the last refused beat",
           tag,
           re,
           tag_beats[tag],
           lag,
           i_cycle - last_refused
           ));
    if (!settled || lag > allowed) on_schedule[key(tag, re)].push_back(SCHEDULE_OFF);
    else if (last_refused < 0) on_schedule[key(tag, re)].push_back(SCHEDULE_FIRST);
    else on_schedule[key(tag, re)].push_back(SCHEDULE_AGAIN);
    if (schedule_known && settled && lag <= allowed && last_refused >= 0) schedule_admitted++;
  endfunction

  // End of a run: nothing missing, every job closed
  function automatic void check_end();
    if (expected.size() > 0)
      fail($sformatf(
           "%0d expected LLR beats never came (next tuser=%h)", expected.size(), expected[0].user));
    foreach (jobs[i]) fail($sformatf("job tag %0d never sent TLAST", jobs[i].tag));
    if (fill_partner >= 0) fail("an SFBC even RE left and its odd RE never came");
  endfunction

  // Handshake cycles of one job's REs, or of every RE
  function automatic void admissions(int tag, int jobs, ref int times[$]);
    times.delete();
    foreach (rx_handshakes[i]) begin
      if (tag < 0 || (rx_handshake_tags[i] >= tag && rx_handshake_tags[i] < tag + jobs))
        times.push_back(rx_handshakes[i]);
    end
  endfunction

  function automatic void report(bit lat, bit rate, bit chlat, bit qr, bit schedule);
    $display("MEASURE outstanding_max=%0d", outstanding_max);
    if (lat) begin
      if (lat_count == 0) fail("no latency measured");
      else begin
        if (LAT > LAT_LIMIT) fail($sformatf("latency %0d, limit %0d", LAT, LAT_LIMIT));
        $display("MEASURE lat=%0d", lat_max);
        $display("MEASURE lat_min=%0d", lat_min);
        $display("MEASURE lat_res=%0d", lat_count);
        $display("MEASURE lat_sfbc_gap_res=%0d", lat_gap_count);
      end
    end
    if (rate && rate_tag >= 0) begin
      int times[$];
      int n;
      real overall;
      admissions(rate_tag, rate_jobs, times);
      n = times.size();
      if (n < 8) fail($sformatf("too few REs of tag %02h to measure its admission rate", rate_tag));
      else begin
        // The jobs' REs against the slots they span, so full-rate jobs give exactly 3.000
        overall = real'(times[n-1] - times[0] + SLOT_CYCLES) / real'(n);
        $display("MEASURE rate_job=%02h", rate_tag);
        $display("MEASURE rate_jobs=%0d", rate_jobs);
        $display("MEASURE rate_job_cycles_per_re=%0.3f", overall);
        $display("MEASURE rate_job_res=%0d", n);
        if (overall > rate_limit)
          fail($sformatf(
               "admission rate of tag %02h %0.3f cycles per RE, limit %0.3f",
               rate_tag,
               overall,
               rate_limit
               ));
      end
    end else if (rate) begin
      int  n;
      int  first;
      real overall;
      real steady;
      n = rx_handshakes.size();
      if (n < 8) fail("too few REs to measure the admission rate");
      else begin
        first   = n / 4;
        overall = real'(rx_handshakes[n-1] - rx_handshakes[0]) / real'(n - 1);
        steady  = real'(rx_handshakes[n-1] - rx_handshakes[first]) / real'(n - 1 - first);
        $display("MEASURE rate_cycles_per_re=%0.3f", overall);
        $display("MEASURE rate_steady_cycles_per_re=%0.3f", steady);
        $display("MEASURE rate_res=%0d", n);
        if (steady > 3.0) fail($sformatf("admission rate %0.3f cycles per RE, target 3.0", steady));
      end
    end
    // Each refused beat may cost one admission slot, counted over the job of rate_tag or over
    // every RE, and REs admitted after the output caught up must have been checked against LAT
    if (schedule) begin
      int times[$];
      int n;
      int lost;
      int refused;
      admissions(rate_tag, rate_jobs, times);
      n = times.size();
      if (n < 8) fail("too few REs to measure the output schedule");
      else begin
        lost = (times[n-1] - times[0]) / SLOT_CYCLES + 1 - n;
        refused = refused_between(times[0], times[n-1]);
        $display("MEASURE schedule_group_beats=%0d", rate_tag >= 0 ? tag_beats[rate_tag] : 0);
        $display("MEASURE schedule_res=%0d", n);
        $display("MEASURE schedule_refused_beats=%0d", refused);
        $display("MEASURE schedule_lost_slots=%0d", lost);
        if (refused > 0) begin
          $display("MEASURE schedule_res_per_refused_beat=%0.3f", real'(n) / real'(refused));
          $display("MEASURE schedule_lost_slots_per_refused_beat=%0.3f",
                   real'(lost) / real'(refused));
        end
        $display("MEASURE schedule_lag_max=%0d", lag_max);
        $display("MEASURE schedule_res_after_refusal=%0d", schedule_admitted);
        $display("MEASURE schedule_res_checked=%0d", schedule_res);
        if (refused == 0) fail("no LLR beat was refused while REs were admitted");
        if (lost > refused)
          fail($sformatf("%0d refused beats cost %0d admission slots", refused, lost));
        if (schedule_admitted == 0) fail("no RE was admitted on schedule after a refused beat");
        if (schedule_res == 0)
          fail("no RE admitted on schedule after a refused beat was held to LAT");
      end
    end
    if (chlat) begin
      if (chlat_count == 0) fail("no channel-group latency observable");
      else begin
        $display("MEASURE chlat=%0d", chlat_max);
        $display("MEASURE chlat_min=%0d", chlat_min);
        $display("MEASURE chlat_groups=%0d", chlat_count);
        if (chlat_max > 200) fail($sformatf("channel-group latency %0d, limit 200", chlat_max));
      end
    end
    if (qr) begin
      int  n;
      real interval;
      n = ch_groups.size();
      if (n < 8) fail("too few channel groups to measure the QR rate");
      else begin
        interval = real'(ch_groups[n-1] - ch_groups[n/4]) / real'(n - 1 - n / 4);
        $display("MEASURE qr_cycles_per_group=%0.3f",
                 real'(ch_groups[n-1] - ch_groups[0]) / real'(n - 1));
        $display("MEASURE qr_steady_cycles_per_group=%0.3f", interval);
        $display("MEASURE qr_groups=%0d", n);
        if (interval > 18.0)
          fail($sformatf("QR takes a group every %0.3f cycles, target 18", interval));
      end
    end
  endfunction

endmodule
