// Top-level testbench types and case file readers
//
// Case files, in dv/tests/cases/top/<case>/. Blank lines and lines starting with # are
// skipped, any other line that does not parse fails the test, and hex has no 0x.
//   regs.txt      one action per line, in order:
//                   <addr> <data> <bresp>       write, WSTRB 0xF, BRESP 0 (OKAY) or 2 (SLVERR)
//                   wait_shadow                 poll STATUS until SHADOW_PENDING is 0
//                   read <addr> <data> <mask>   read, expect (RDATA & mask) == data and OKAY
//   rx.txt        <tdata> <tuser> <tlast> [<gate>] per RX beat
//   ch.txt        <tdata> <tuser> <tlast> [<gate>] per channel beat, where the optional
//                 decimal gate holds the beat back until that many commits were accepted
//   apr.txt       <tdata> <tuser> <tlast> [<gate>] per prior beat, optional (no beats)
//   expected.txt  <tdata> <tkeep> <tuser> <tlast> [<own>] per LLR beat, tdata outside TKEEP
//                 ignored, where the optional own marks the bytes of a job with priors whose
//                 LLR has a non-zero prior of its own (0 when absent)
//   meta.txt      key=value per line: rx_valid, ch_valid, llr_ready (percent per cycle, 100
//                 when absent), llr_stall (length of long TREADY stalls, 0 for none),
//                 llr_sparse (bursts of single TREADY-low cycles between quiet runs of at least
//                 this length, 0 for none), lat (must equal the package's LAT when given),
//                 measure (comma list of lat, rate, chlat, qr, schedule), budget (cycle
//                 watchdog), err_status (hex, ERR_STATUS after the run), scenario (used
//                 unless +lcw_scenario is given),
//                 gate_shadow (1: job starts wait until the descriptor has left the shadow),
//                 flush_ops, flush_rx, flush_ch, flush_delay (the first pass of the
//                 flush_random scenario, and flush_rx also the RX beats that flush_commit
//                 sends before its flush), done_job (hex, DONE_JOB after the run), idle
//                 (1: STATUS reads 0 after the run), llr_pattern (seed of a fixed pattern of
//                 single refused LLR beats from the first LLR beat on, 0 for none),
//                 llr_every (TREADY high in one cycle of this many, 0 for off), flush_apr
//                 (prior beats of the flush_random first pass), apr_cut (prior beats taken
//                 before the flush_prior and reset_prior scenarios act),
//                 apr_valid (percent, as rx_valid), apr_pause_at and apr_pause (the prior
//                 source presents nothing new for apr_pause cycles once apr_pause_at beats
//                 were taken), apr_evicted (prior jobs that leave the full prior queue, read
//                 by the model only).
//                 Other keys are reported and skipped.
package tb_top_pkg;

  localparam int BEAT_W = 256;
  localparam int USER_MAX_W = 10;
  localparam int SLOT_CYCLES = 3;
  localparam int LLR_BEAT_BYTES = 16;

  // The netlist run compiles no design package, so there the latency is unknown and every
  // check that needs it is off
`ifndef LCW_NETLIST
  localparam int LAT = lcw_pkg::LAT;
  localparam int LAT_LIMIT = lcw_pkg::LAT_LIMIT;
`else
  localparam int LAT = -1;
  localparam int LAT_LIMIT = 160;
`endif

  // An SFBC even RE whose odd RE came later leaves one slot short of LAT after the odd RE
  localparam int SFBC_GAP_LAT = LAT - SLOT_CYCLES;

  // Beats of a group of n LLRs, and TKEEP of its beat b
  function automatic int llr_beats(int n_llr);
    return (n_llr + LLR_BEAT_BYTES - 1) / LLR_BEAT_BYTES;
  endfunction

  function automatic logic [15:0] llr_keep(int n_llr, int beat);
    int bytes;
    bytes = n_llr - LLR_BEAT_BYTES * beat;
    if (bytes > LLR_BEAT_BYTES) bytes = LLR_BEAT_BYTES;
    if (bytes < 0) bytes = 0;
    return 16'((32'(1) << bytes) - 1);
  endfunction

  // Modulation code of a layer in DESC_CFG: MOD in [23:16], two bits a layer, and bit 2 in MODX
  function automatic int layer_mod(logic [31:0] cfg, int layer);
    return int'({cfg[24+layer], cfg[16+2*layer+:2]});
  endfunction

  function automatic int mod_bits(int mod);
    return 2 * (mod + 1);
  endfunction

  // One stream beat of a case file
  typedef struct {
    logic [BEAT_W-1:0] data;
    logic [USER_MAX_W-1:0] user;
    logic last;
    int gate;
  } beat_t;

  // One expected LLR beat
  typedef struct {
    logic [127:0] data;
    logic [15:0] keep;
    logic [26:0] user;
    logic last;
    logic [15:0] own_prior;
  } out_beat_t;

  typedef enum int {
    OP_WRITE,
    OP_WAIT_SHADOW,
    OP_READ
  } op_kind_e;

  // One line of regs.txt
  typedef struct {
    op_kind_e kind;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [1:0] resp;
    int line;
  } reg_op_t;

  // A committed job, as the output checks need it
  typedef struct {
    logic [7:0] tag;
    int mode;
    int n_llr;
    int rank;
    int first_mod;
    bit ant2;
    bit ant8;
    int beats;
    int re_count;
    int group_size;
    int clip;
    bit apr;
  } job_t;

  // A committed job whose data the RX input has not started
  typedef struct {
    int tag;
    bit ant8;
  } rx_job_t;

  function automatic bit rx_queued(rx_job_t queue[$], int tag);
    foreach (queue[i]) if (queue[i].tag == tag) return 1;
    return 0;
  endfunction

  // The late tags mark the jobs that the RX input passed without their own start (skipped or
  // ended by a run) and a job started by a start that skipped jobs. A start of no queued job
  // with a marked tag is a late start. A start of the oldest queued job clears every mark.
  // Reset clears the marks and a flush keeps them.
  //
  // Start of a queued job on the RX input. The jobs ahead of it leave the queue, and the result
  // is set when the beat goes into the hold register. With FIRST_DUE (an eight-antenna job in
  // progress and no first beat held) the beat is taken unseen at once. Any other start is judged
  // on the port, ends the job in progress and skips queued jobs one at a time until an
  // eight-antenna job is the oldest, whose first-beat ready then takes it. We therefore count it
  // as held whenever an eight-antenna job is queued ahead of the one it names.
  function automatic bit rx_start(ref rx_job_t queue[$], ref bit late_tags[int], input int tag,
                                  input bit first_due);
    rx_job_t job;
    bit held;
    bit skipped;
    held = first_due;
    skipped = 0;
    while (queue.size() > 0) begin
      job = queue.pop_front();
      if (job.tag == tag) break;
      late_tags[job.tag] = 1;
      skipped = 1;
      if (job.ant8) held = 1;
    end
    if (skipped) late_tags[tag] = 1;
    else late_tags.delete();
    return held;
  endfunction

  // Beats that the RX input drops outside a job: the beats of the run in progress and a silent
  // drop
  typedef struct {
    int run_beats;
    bit silent;
  } rx_drop_t;

  function automatic rx_drop_t rx_drop_idle();
    rx_drop_t state;
    state.run_beats = 0;
    state.silent = 0;
    return state;
  endfunction

  // A start ends a run, which ends no job then, and a silent drop
  function automatic void rx_drop_start(ref rx_drop_t state);
    state.run_beats = 0;
    state.silent = 0;
  endfunction

  // A beat outside a job that starts no queued job. A run whose TLAST completes the oldest
  // queued job's length in beats ends that job. A start with a marked tag is a late start, which
  // clears the mark, and a silent drop follows unless it has TLAST.
  function automatic void rx_drop(ref rx_job_t queue[$], ref bit late_tags[int],
                                  ref rx_drop_t state, input bit start, input int tag,
                                  input bit last, input int length);
    if (start) begin
      rx_drop_start(state);
      if (late_tags.exists(tag)) begin
        late_tags.delete(tag);
        state.silent = !last;
        return;
      end
    end else if (state.silent) begin
      state.silent = !last;
      return;
    end
    if (queue.size() == 0) return;
    state.run_beats++;
    if (last) begin
      if (state.run_beats == length) begin
        late_tags[queue[0].tag] = 1;
        void'(queue.pop_front());
      end
      state.run_beats = 0;
    end
  endfunction

  // Settings of meta.txt
  typedef struct {
    int rx_valid;
    int ch_valid;
    int llr_ready;
    int llr_stall;
    int llr_sparse;
    int lat;
    bit measure_lat;
    bit measure_rate;
    bit measure_chlat;
    bit measure_qr;
    bit measure_schedule;
    int rate_tag;
    int rate_jobs;
    real rate_limit;
    int budget;
    bit check_err;
    logic [31:0] err_status;
    string scenario;
    bit gate_shadow;
    int flush_ops;
    int flush_rx;
    int flush_ch;
    int flush_apr;
    int apr_cut;
    int flush_delay;
    bit check_done;
    logic [31:0] done_job;
    bit idle;
    int llr_pattern;
    int llr_every;
    int apr_valid;
    int apr_pause_at;
    int apr_pause;
  } meta_t;

  // A line holds nothing but white space and an optional comment
  function automatic bit is_blank(string line);
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") return 1;
      if (!is_space(line[i])) return 0;
    end
    return 1;
  endfunction

  function automatic bit is_space(byte c);
    // Tab, line feed and carriage return by code, as escapes differ between simulators
    return c == 8'd32 || c == 8'd9 || c == 8'd10 || c == 8'd13;
  endfunction

  // Tokens are split on blanks
  function automatic void split(string line, ref string words[$]);
    int start;
    words.delete();
    start = -1;
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || is_space(line[i])) begin
        if (start >= 0) words.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  function automatic bit is_hex(string word);
    if (word.len() == 0) return 0;
    for (int i = 0; i < word.len(); i++) begin
      if (!((word[i] >= "0" && word[i] <= "9") || (word[i] >= "a" && word[i] <= "f") ||
            (word[i] >= "A" && word[i] <= "F")))
        return 0;
    end
    return 1;
  endfunction

  function automatic bit is_dec(string word);
    if (word.len() == 0) return 0;
    for (int i = 0; i < word.len(); i++) begin
      if (word[i] < "0" || word[i] > "9") return 0;
    end
    return 1;
  endfunction

  // Stream beats: tdata tuser tlast per line
  function automatic bit read_beats(string path, ref beat_t beats[$], ref string error);
    int fd;
    int line_number;
    string line;
    string words[$];
    beat_t beat;
    beats.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error = {"cannot open ", path};
      return 0;
    end
    line_number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      line_number++;
      if (is_blank(line)) continue;
      split(line, words);
      if (!(words.size() == 3 || (words.size() == 4 && is_dec(
              words[3]
          ))) || !is_hex(
              words[0]
          ) || !is_hex(
              words[1]
          ) || !(words[2] == "0" || words[2] == "1")) begin
        error = $sformatf("%s:%0d: unparsed line", path, line_number);
        $fclose(fd);
        return 0;
      end
      beat.user = USER_MAX_W'(words[1].atohex());
      beat.last = words[2] == "1";
      beat.gate = words.size() == 4 ? words[3].atoi() : 0;
      if (words[0].len() > BEAT_W / 4) begin
        error = $sformatf("%s:%0d: data too wide", path, line_number);
        $fclose(fd);
        return 0;
      end
      void'($sscanf(words[0], "%h", beat.data));
      beats.push_back(beat);
    end
    $fclose(fd);
    return 1;
  endfunction

  // A file that a case may leave out reads as no beats
  function automatic bit read_optional_beats(string path, ref beat_t beats[$], ref string error);
    int fd;
    beats.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return 1;
    $fclose(fd);
    return read_beats(path, beats, error);
  endfunction

  // Expected LLR beats: tdata tkeep tuser tlast per line
  function automatic bit read_expected(string path, ref out_beat_t beats[$], ref string error);
    int fd;
    int line_number;
    string line;
    string words[$];
    out_beat_t beat;
    beats.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error = {"cannot open ", path};
      return 0;
    end
    line_number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      line_number++;
      if (is_blank(line)) continue;
      split(line, words);
      if (!(words.size() == 4 || (words.size() == 5 && is_hex(
              words[4]
          ) && words[4].len() <= 4)) || !is_hex(
              words[0]
          ) || !is_hex(
              words[1]
          ) || !is_hex(
              words[2]
          ) || words[0].len() > 32 || !(words[3] == "0" || words[3] == "1")) begin
        error = $sformatf("%s:%0d: unparsed line", path, line_number);
        $fclose(fd);
        return 0;
      end
      void'($sscanf(words[0], "%h", beat.data));
      void'($sscanf(words[1], "%h", beat.keep));
      void'($sscanf(words[2], "%h", beat.user));
      beat.last = words[3] == "1";
      beat.own_prior = words.size() == 5 ? 16'(words[4].atohex()) : '0;
      beats.push_back(beat);
    end
    $fclose(fd);
    return 1;
  endfunction

  // Register actions
  function automatic bit read_regs(string path, ref reg_op_t ops[$], ref string error);
    int fd;
    int line_number;
    string line;
    string words[$];
    reg_op_t op;
    ops.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error = {"cannot open ", path};
      return 0;
    end
    line_number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      line_number++;
      if (is_blank(line)) continue;
      split(line, words);
      op = '{kind: OP_WRITE, addr: '0, data: '0, mask: '1, resp: '0, line: line_number};
      if (words.size() == 1 && words[0] == "wait_shadow") begin
        op.kind = OP_WAIT_SHADOW;
      end else if (words.size() == 4 && words[0] == "read" && is_hex(
              words[1]
          ) && is_hex(
              words[2]
          ) && is_hex(
              words[3]
          )) begin
        op.kind = OP_READ;
        op.addr = 12'(words[1].atohex());
        op.data = 32'(words[2].atohex());
        op.mask = 32'(words[3].atohex());
      end else if (words.size() == 3 && is_hex(
              words[0]
          ) && is_hex(
              words[1]
          ) && (words[2] == "0" || words[2] == "2")) begin
        op.addr = 12'(words[0].atohex());
        op.data = 32'(words[1].atohex());
        op.resp = words[2] == "2" ? 2'b10 : 2'b00;
      end else begin
        error = $sformatf("%s:%0d: unparsed line", path, line_number);
        $fclose(fd);
        return 0;
      end
      ops.push_back(op);
    end
    $fclose(fd);
    return 1;
  endfunction

  // key=value settings; unknown keys are reported and skipped
  function automatic bit read_meta(string path, ref meta_t meta, ref string error);
    int fd;
    int line_number;
    int equals;
    string line;
    string words[$];
    string key;
    string value;
    meta = '{
        rx_valid: 100,
        ch_valid: 100,
        llr_ready: 100,
        llr_stall: 0,
        llr_sparse: 0,
        lat: -1,
        measure_lat: 0,
        measure_rate: 0,
        measure_chlat: 0,
        measure_qr: 0,
        measure_schedule: 0,
        rate_tag: -1,
        rate_jobs: 1,
        rate_limit: 3.0,
        budget: 0,
        check_err: 0,
        err_status: '0,
        scenario: "",
        gate_shadow: 0,
        flush_ops: 0,
        flush_rx: 0,
        flush_ch: 0,
        flush_apr: 0,
        apr_cut: 0,
        flush_delay: 0,
        check_done: 0,
        done_job: '0,
        idle: 0,
        llr_pattern: 0,
        llr_every: 0,
        apr_valid: 100,
        apr_pause_at: 0,
        apr_pause: 0
    };
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error = {"cannot open ", path};
      return 0;
    end
    line_number = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      line_number++;
      if (is_blank(line)) continue;
      // Free text may follow the first "=" of a key that is only reported
      equals = -1;
      for (int i = 0; i < line.len(); i++) begin
        if (line[i] == "=" && equals < 0) equals = i;
      end
      if (equals > 0) split(line.substr(0, equals - 1), words);
      if (equals <= 0 || words.size() != 1) begin
        error = $sformatf("%s:%0d: unparsed line", path, line_number);
        $fclose(fd);
        return 0;
      end
      key = words[0];
      split(line.substr(equals + 1, line.len() - 1), words);
      value = words.size() == 1 ? words[0] : "";
      if (key == "measure") begin
        int start;
        string item;
        start = 0;
        for (int i = 0; i <= value.len(); i++) begin
          if (i == value.len() || value[i] == ",") begin
            item  = i > start ? value.substr(start, i - 1) : "";
            start = i + 1;
            if (item == "lat") meta.measure_lat = 1;
            else if (item == "rate") meta.measure_rate = 1;
            else if (item == "chlat") meta.measure_chlat = 1;
            else if (item == "qr") meta.measure_qr = 1;
            else if (item == "schedule") meta.measure_schedule = 1;
            else if (item.len() > 0) begin
              error = $sformatf("%s:%0d: unknown measurement %s", path, line_number, item);
              $fclose(fd);
              return 0;
            end
          end
        end
      end else if (key == "err_status" && is_hex(value)) begin
        meta.check_err  = 1;
        meta.err_status = 32'(value.atohex());
      end else if (key == "rate_tag" && is_hex(value)) begin
        meta.rate_tag = value.atohex();
      end else if (key == "rate_jobs" && value.len() > 0) begin
        meta.rate_jobs = value.atoi();
        if (meta.rate_jobs < 1) begin
          error = $sformatf("%s:%0d: rate_jobs needs a value of 1 or more", path, line_number);
          $fclose(fd);
          return 0;
        end
      end else if (key == "rate_limit" && value.len() > 0) begin
        meta.rate_limit = value.atoreal();
        if (!(meta.rate_limit >= 3.0)) begin
          error = $sformatf("%s:%0d: rate_limit needs a value of 3.0 or more", path, line_number);
          $fclose(fd);
          return 0;
        end
      end else if (key == "done_job" && is_hex(value)) begin
        meta.check_done = 1;
        meta.done_job   = 32'(value.atohex());
      end else if (key == "scenario" && value.len() > 0) begin
        meta.scenario = value;
      end else if (key == "apr_evicted") begin
        // the model's prior framing only
      end else if (key == "rx_valid" || key == "ch_valid" || key == "llr_ready" ||
                   key == "llr_stall" || key == "llr_sparse" || key == "lat" || key == "budget" ||
                   key == "gate_shadow" || key == "flush_ops" || key == "flush_rx" ||
                   key == "flush_ch" || key == "flush_delay" || key == "idle" ||
                   key == "llr_pattern" || key == "llr_every" || key == "apr_valid" ||
                   key == "apr_pause_at" || key == "apr_pause" || key == "flush_apr" ||
                   key == "apr_cut") begin
        if (!is_dec(value)) begin
          error = $sformatf("%s:%0d: %s needs a decimal value", path, line_number, key);
          $fclose(fd);
          return 0;
        end
        case (key)
          "rx_valid": meta.rx_valid = value.atoi();
          "ch_valid": meta.ch_valid = value.atoi();
          "llr_ready": meta.llr_ready = value.atoi();
          "llr_stall": meta.llr_stall = value.atoi();
          "llr_sparse": meta.llr_sparse = value.atoi();
          "lat": meta.lat = value.atoi();
          "gate_shadow": meta.gate_shadow = value.atoi() != 0;
          "flush_ops": meta.flush_ops = value.atoi();
          "flush_rx": meta.flush_rx = value.atoi();
          "flush_ch": meta.flush_ch = value.atoi();
          "flush_delay": meta.flush_delay = value.atoi();
          "idle": meta.idle = value.atoi() != 0;
          "llr_pattern": meta.llr_pattern = value.atoi();
          "llr_every": meta.llr_every = value.atoi();
          "apr_valid": meta.apr_valid = value.atoi();
          "apr_pause_at": meta.apr_pause_at = value.atoi();
          "apr_pause": meta.apr_pause = value.atoi();
          "flush_apr": meta.flush_apr = value.atoi();
          "apr_cut": meta.apr_cut = value.atoi();
          default: meta.budget = value.atoi();
        endcase
      end else begin
        $display("meta: %s:%0d: key %s not used", path, line_number, key);
      end
    end
    $fclose(fd);
    if (meta.rx_valid > 100 || meta.ch_valid > 100 || meta.llr_ready > 100 ||
        meta.apr_valid > 100 || meta.apr_valid == 0 ||
        (meta.llr_ready == 0 && meta.llr_stall == 0)) begin
      error = {path, ": probability out of range"};
      return 0;
    end
    if (meta.lat >= 0 && LAT >= 0 && meta.lat != LAT) begin
      error = $sformatf("%s: the case expects latency %0d, the package's LAT is %0d", path,
                        meta.lat, LAT);
      return 0;
    end
    return 1;
  endfunction

endpackage
