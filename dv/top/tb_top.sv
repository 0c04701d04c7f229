// Longclaw-MIMO top-level testbench: case files, reset and flush scenarios, measurements
`define TB_TOP_STRING(x) `"x`"

module tb_top;
  import tb_top_pkg::*;

  localparam real CLOCK_PERIOD = 2.5;
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] ADDR_ERR_STATUS = 12'h018;
  localparam logic [11:0] ADDR_DONE_JOB = 12'h020;
  localparam logic [11:0] ADDR_DESC_CFG = 12'h040;
  localparam logic [11:0] ADDR_DESC_SIZE = 12'h044;
  localparam logic [11:0] ADDR_DESC_LLR = 12'h048;
  localparam logic [11:0] ADDR_COMMIT = 12'h070;
  localparam logic [11:0] ADDR_DESC_L_QAM1024 = 12'h080;
  localparam logic [11:0] ADDR_DESC_L_QAM1024_LAST = 12'h09C;
  localparam int CFG_APR = 28;
  localparam logic [31:0] ID_VALUE = 32'h4C43_5731;
  localparam logic [1:0] OKAY = 2'b00;
  localparam int IRQ_ERROR = 2;
  localparam int IRQ_FLUSH_DONE = 3;
  localparam int WAIT_LAT = LAT > 0 ? LAT : LAT_LIMIT;
  localparam int MODE_SU = 0;
  localparam int MODE_MU = 1;
  localparam int MODE_SFBC = 2;
  localparam int POLL_LIMIT = 20000;
  localparam int DRAIN_CYCLES = 300;
  // The hold_prior scenario holds the output after this many groups, and each of its waits is
  // long enough for a full output buffer of REs to be admitted behind it
  localparam int HOLD_AFTER_GROUPS = 8;
  localparam int HOLD_CYCLES = 400;
  // The flush_at scenario counts its offsets from the TLAST of this channel group of the first
  // job, late enough for the steady QR rate and for the first REs' groups to leave before the
  // flush, and drains for fewer cycles than the other flush scenarios, since it flushes often
  localparam int FLUSH_AT_GROUP = 24;
  localparam int FLUSH_AT_DRAIN = 64;
  localparam int QR_CYCLES = 18;

  // Clock, reset, test enable and cycle count
  logic clk;
  logic rst_n;
  logic test_en;
  int   cycle;
  int   deadline;
  int   errors;
  bit   host_busy;
  bit   host_stop;
  bit   poll_busy;
  bit   flush_held;
  int   write_cycle;
  int   first_present;
  logic llr_tvalid_q;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  initial begin
    cycle = 0;
    deadline = 0;
    errors = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (deadline > 0 && cycle > deadline) begin
      $display("ERROR: cycle %0d: watchdog, the run took longer than its cycle budget", cycle);
      $display("  RX %0d beats taken, %0d left; channel %0d taken, %0d left; %0d LLR beats out",
               u_rx.taken, u_rx.pending(), u_ch.taken, u_ch.pending(), u_score.beats_seen);
      $display("  priors %0d beats taken, %0d left", u_apr.taken, u_apr.pending());
      $display("  %0d LLR beats and %0d jobs still expected, register actions %s",
               u_score.expected.size(), u_score.jobs.size(), host_busy ? "running" : "done");
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog");
    end
  end

  // Ports of the block
  logic awvalid;
  logic awready;
  logic [11:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [11:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rx_tvalid;
  logic rx_tready;
  logic [127:0] rx_tdata;
  logic [8:0] rx_tuser;
  logic rx_tlast;
  logic ch_tvalid;
  logic ch_tready;
  logic [255:0] ch_tdata;
  logic [9:0] ch_tuser;
  logic ch_tlast;
  logic apr_tvalid;
  logic apr_tready;
  logic [127:0] apr_tdata;
  logic [8:0] apr_tuser;
  logic apr_tlast;
  logic llr_tvalid;
  logic llr_tready;
  logic [127:0] llr_tdata;
  logic [15:0] llr_tkeep;
  logic [26:0] llr_tuser;
  logic llr_tlast;
  logic irq;

  lcw_top_mimo u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_test_en       (test_en),
      .i_s_axil_awvalid(awvalid),
      .o_s_axil_awready(awready),
      .i_s_axil_awaddr (awaddr),
      .i_s_axil_wvalid (wvalid),
      .o_s_axil_wready (wready),
      .i_s_axil_wdata  (wdata),
      .i_s_axil_wstrb  (wstrb),
      .o_s_axil_bvalid (bvalid),
      .i_s_axil_bready (bready),
      .o_s_axil_bresp  (bresp),
      .i_s_axil_arvalid(arvalid),
      .o_s_axil_arready(arready),
      .i_s_axil_araddr (araddr),
      .o_s_axil_rvalid (rvalid),
      .i_s_axil_rready (rready),
      .o_s_axil_rdata  (rdata),
      .o_s_axil_rresp  (rresp),
      .i_rx_tvalid     (rx_tvalid),
      .o_rx_tready     (rx_tready),
      .i_rx_tdata      (rx_tdata),
      .i_rx_tuser      (rx_tuser),
      .i_rx_tlast      (rx_tlast),
      .i_ch_tvalid     (ch_tvalid),
      .o_ch_tready     (ch_tready),
      .i_ch_tdata      (ch_tdata),
      .i_ch_tuser      (ch_tuser),
      .i_ch_tlast      (ch_tlast),
      .i_apr_tvalid    (apr_tvalid),
      .o_apr_tready    (apr_tready),
      .i_apr_tdata     (apr_tdata),
      .i_apr_tuser     (apr_tuser),
      .i_apr_tlast     (apr_tlast),
      .o_llr_tvalid    (llr_tvalid),
      .i_llr_tready    (llr_tready),
      .o_llr_tdata     (llr_tdata),
      .o_llr_tkeep     (llr_tkeep),
      .o_llr_tuser     (llr_tuser),
      .o_llr_tlast     (llr_tlast),
      .o_irq           (irq)
  );

  // Bus-functional models
  lcw_axil_host u_host (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(awvalid),
      .i_awready(awready),
      .o_awaddr (awaddr),
      .o_wvalid (wvalid),
      .i_wready (wready),
      .o_wdata  (wdata),
      .o_wstrb  (wstrb),
      .i_bvalid (bvalid),
      .o_bready (bready),
      .i_bresp  (bresp),
      .o_arvalid(arvalid),
      .i_arready(arready),
      .o_araddr (araddr),
      .i_rvalid (rvalid),
      .o_rready (rready),
      .i_rdata  (rdata),
      .i_rresp  (rresp)
  );

  tb_top_source #(
      .DATA_W (128),
      .USER_W (9),
      .TAG_LSB(1)
  ) u_rx (
      .i_clk   (clk),
      .o_tvalid(rx_tvalid),
      .i_tready(rx_tready),
      .o_tdata (rx_tdata),
      .o_tuser (rx_tuser),
      .o_tlast (rx_tlast)
  );

  tb_top_source #(
      .DATA_W (256),
      .USER_W (10),
      .TAG_LSB(2)
  ) u_ch (
      .i_clk   (clk),
      .o_tvalid(ch_tvalid),
      .i_tready(ch_tready),
      .o_tdata (ch_tdata),
      .o_tuser (ch_tuser),
      .o_tlast (ch_tlast)
  );

  tb_top_sink u_sink (
      .i_clk   (clk),
      .i_tvalid(llr_tvalid),
      .o_tready(llr_tready)
  );

  // Checks
  tb_top_score u_score (
      .i_clk       (clk),
      .i_cycle     (cycle),
      .i_llr_tvalid(llr_tvalid),
      .i_llr_tready(llr_tready),
      .i_llr_tdata (llr_tdata),
      .i_llr_tkeep (llr_tkeep),
      .i_llr_tuser (llr_tuser),
      .i_llr_tlast (llr_tlast),
      .i_rx_tvalid (rx_tvalid),
      .i_rx_tready (rx_tready),
      .i_rx_tuser  (rx_tuser),
      .i_rx_tlast  (rx_tlast),
      .i_ch_tvalid (ch_tvalid),
      .i_ch_tready (ch_tready),
      .i_ch_tuser  (ch_tuser),
      .i_ch_tlast  (ch_tlast)
  );

  tb_top_protocol u_protocol (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_awvalid   (awvalid),
      .i_awready   (awready),
      .i_awaddr    (awaddr),
      .i_wvalid    (wvalid),
      .i_wready    (wready),
      .i_wdata     (wdata),
      .i_wstrb     (wstrb),
      .i_bvalid    (bvalid),
      .i_bready    (bready),
      .i_bresp     (bresp),
      .i_arvalid   (arvalid),
      .i_arready   (arready),
      .i_rvalid    (rvalid),
      .i_rready    (rready),
      .i_rdata     (rdata),
      .i_rresp     (rresp),
      .i_rx_tvalid (rx_tvalid),
      .i_rx_tready (rx_tready),
      .i_rx_tdata  (rx_tdata),
      .i_rx_tuser  (rx_tuser),
      .i_rx_tlast  (rx_tlast),
      .i_ch_tvalid (ch_tvalid),
      .i_ch_tready (ch_tready),
      .i_ch_tdata  (ch_tdata),
      .i_ch_tuser  (ch_tuser),
      .i_ch_tlast  (ch_tlast),
      .i_apr_tvalid(apr_tvalid),
      .i_apr_tready(apr_tready),
      .i_apr_tdata (apr_tdata),
      .i_apr_tuser (apr_tuser),
      .i_apr_tlast (apr_tlast),
      .i_llr_tvalid(llr_tvalid),
      .i_llr_tready(llr_tready),
      .i_llr_tdata (llr_tdata),
      .i_llr_tkeep (llr_tkeep),
      .i_llr_tuser (llr_tuser),
      .i_llr_tlast (llr_tlast),
      .i_irq       (irq)
  );

  // The same inputs with the test enable low, for the test enable's tests
`ifdef LCW_TWIN
  tb_top_twin u_twin (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cycle     (cycle),
      .i_awvalid   (awvalid),
      .i_awaddr    (awaddr),
      .i_wvalid    (wvalid),
      .i_wdata     (wdata),
      .i_wstrb     (wstrb),
      .i_bready    (bready),
      .i_arvalid   (arvalid),
      .i_araddr    (araddr),
      .i_rready    (rready),
      .i_rx_tvalid (rx_tvalid),
      .i_rx_tdata  (rx_tdata),
      .i_rx_tuser  (rx_tuser),
      .i_rx_tlast  (rx_tlast),
      .i_ch_tvalid (ch_tvalid),
      .i_ch_tdata  (ch_tdata),
      .i_ch_tuser  (ch_tuser),
      .i_ch_tlast  (ch_tlast),
      .i_apr_tvalid(apr_tvalid),
      .i_apr_tdata (apr_tdata),
      .i_apr_tuser (apr_tuser),
      .i_apr_tlast (apr_tlast),
      .i_llr_tready(llr_tready),
      .i_awready   (awready),
      .i_wready    (wready),
      .i_bvalid    (bvalid),
      .i_bresp     (bresp),
      .i_arready   (arready),
      .i_rvalid    (rvalid),
      .i_rdata     (rdata),
      .i_rresp     (rresp),
      .i_rx_tready (rx_tready),
      .i_ch_tready (ch_tready),
      .i_apr_tready(apr_tready),
      .i_llr_tvalid(llr_tvalid),
      .i_llr_tdata (llr_tdata),
      .i_llr_tkeep (llr_tkeep),
      .i_llr_tuser (llr_tuser),
      .i_llr_tlast (llr_tlast),
      .i_irq       (irq)
  );

`endif
  // Clock-gate enables against the gating rule
  int gate_cover_mode;
  logic [tb_top_gate_pkg::GROUP_N-1:0] gate_cover_open;
  logic [tb_top_gate_pkg::GROUP_N-1:0] gate_cover_closed;

`ifndef LCW_NETLIST
  tb_top_gates u_gates (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_test_en     (test_en),
      .i_cycle       (cycle),
      .i_rx_tvalid   (rx_tvalid),
      .i_rx_tready   (rx_tready),
      .i_rx_tuser    (rx_tuser),
      .i_rx_tlast    (rx_tlast),
      .i_qr_take     (u_dut.u_qr.i_grp_valid && u_dut.u_qr.o_grp_ready && !u_dut.flush),
      .i_qr_ant2     (u_dut.ctx[u_dut.u_qr.i_grp.ctx].ant2),
      .i_qr_ant8     (u_dut.ctx[u_dut.u_qr.i_grp.ctx].ant8),
      .i_qr_tag      (u_dut.ctx[u_dut.u_qr.i_grp.ctx].tag),
      .i_awvalid     (awvalid),
      .i_awready     (awready),
      .i_awaddr      (awaddr),
      .i_wvalid      (wvalid),
      .i_wready      (wready),
      .i_wdata       (wdata),
      .i_wstrb       (wstrb),
      .o_cover_mode  (gate_cover_mode),
      .o_cover_open  (gate_cover_open),
      .o_cover_closed(gate_cover_closed)
  );
`else
  // The netlist holds cells where lcw_clock_gate was, so the gating monitor stays out
  assign gate_cover_mode   = 0;
  assign gate_cover_open   = '0;
  assign gate_cover_closed = '0;
`endif

  // Scoreboard state for the cover points, taken between clock edges
  int cover_mode;
  int cover_rank;
  int cover_mod;
  bit cover_ant2;
  bit cover_ant8;
  bit cover_apr;
  int cover_antennas;
  int cover_beat_index;
  int cover_outstanding;
  int cover_pending;
  int cover_open_jobs;
  int cover_sfbc_gaps;
  bit cover_half_held;
  logic [2:0] cover_half_form;
  logic cover_ch_short5;
  logic cover_ch_long5;
  int cover_antenna_change;
  int half_forms_seen[3];
  int ch_short5_seen;
  int ch_long5_seen;
  int antenna_changes_seen;

  initial begin
    foreach (half_forms_seen[i]) half_forms_seen[i] = 0;
    ch_short5_seen = 0;
    ch_long5_seen = 0;
    antenna_changes_seen = 0;
  end

  always @(negedge clk) begin
    cover_mode = -1;
    cover_rank = 0;
    cover_mod = -1;
    cover_ant2 = 0;
    cover_ant8 = 0;
    cover_apr = 0;
    cover_antennas = 0;
    if (u_score.jobs.size() > 0) begin
      cover_mode = u_score.jobs[0].mode;
      cover_rank = u_score.jobs[0].rank;
      cover_mod = u_score.jobs[0].first_mod;
      cover_ant2 = u_score.jobs[0].ant2;
      cover_ant8 = u_score.jobs[0].ant8;
      cover_apr = u_score.jobs[0].apr;
      cover_antennas = cover_ant8 ? 8 : cover_ant2 ? 2 : 4;
    end
    cover_beat_index = u_score.beat_index;
    cover_outstanding = u_score.rx_handshakes.size() - u_score.groups_seen;
    cover_pending = u_score.expected.size();
    cover_open_jobs = u_score.jobs.size();
    cover_sfbc_gaps = u_score.lat_gap_count;
    cover_half_held = u_score.rx_half_held;

    // Input events of the last edge
    foreach (half_forms_seen[i]) begin
      cover_half_form[i] = u_score.half_forms[i] != half_forms_seen[i];
      half_forms_seen[i] = u_score.half_forms[i];
    end
    cover_ch_short5 = u_score.ch_short5 != ch_short5_seen;
    cover_ch_long5 = u_score.ch_long5 != ch_long5_seen;
    cover_antenna_change = u_score.antenna_changes != antenna_changes_seen ?
        u_score.antenna_change : 0;
    ch_short5_seen = u_score.ch_short5;
    ch_long5_seen = u_score.ch_long5;
    antenna_changes_seen = u_score.antenna_changes;
  end

  tb_top_cover u_cover (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_awvalid       (awvalid),
      .i_awready       (awready),
      .i_awaddr        (awaddr),
      .i_wvalid        (wvalid),
      .i_wready        (wready),
      .i_wdata         (wdata),
      .i_wstrb         (wstrb),
      .i_bvalid        (bvalid),
      .i_bready        (bready),
      .i_bresp         (bresp),
      .i_arvalid       (arvalid),
      .i_arready       (arready),
      .i_araddr        (araddr),
      .i_rvalid        (rvalid),
      .i_rready        (rready),
      .i_rdata         (rdata),
      .i_rx_tvalid     (rx_tvalid),
      .i_rx_tready     (rx_tready),
      .i_ch_tvalid     (ch_tvalid),
      .i_ch_tready     (ch_tready),
      .i_ch_tlast      (ch_tlast),
      .i_apr_tvalid    (apr_tvalid),
      .i_apr_tready    (apr_tready),
      .i_apr_tlast     (apr_tlast),
      .i_llr_tvalid    (llr_tvalid),
      .i_llr_tready    (llr_tready),
      .i_llr_tkeep     (llr_tkeep),
      .i_llr_tuser     (llr_tuser),
      .i_llr_tlast     (llr_tlast),
      .i_irq           (irq),
      .i_job_mode      (cover_mode),
      .i_job_rank      (cover_rank),
      .i_job_mod       (cover_mod),
      .i_job_ant2      (cover_ant2),
      .i_job_antennas  (cover_antennas),
      .i_job_apr       (cover_apr),
      .i_beat_index    (cover_beat_index),
      .i_outstanding   (cover_outstanding),
      .i_pending       (cover_pending),
      .i_open_jobs     (cover_open_jobs),
      .i_sfbc_gaps     (cover_sfbc_gaps),
      .i_half_held     (cover_half_held),
      .i_half_form     (cover_half_form),
      .i_ch_short5     (cover_ch_short5),
      .i_ch_long5      (cover_ch_long5),
      .i_antenna_change(cover_antenna_change),
      .i_gate_mode     (gate_cover_mode),
      .i_gate_open     (gate_cover_open),
      .i_gate_closed   (gate_cover_closed)
  );

  // Job at the output for the random regression's cover points
  int random_clip;
  int random_group_size;
  int random_re_count;
  bit random_flushing;
  logic [2:0] random_open_modes;

  always @(negedge clk) begin
    random_clip = 0;
    random_group_size = 0;
    random_re_count = 0;
    random_open_modes = '0;
    foreach (u_score.jobs[i]) random_open_modes[u_score.jobs[i].mode] = 1'b1;
    if (u_score.jobs.size() > 0) begin
      random_clip = u_score.jobs[0].clip;
      random_group_size = u_score.jobs[0].group_size;
      random_re_count = u_score.jobs[0].re_count;
    end
    random_flushing = int'(u_score.flush_state) != 0;
  end

  tb_top_random_cover u_random_cover (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_llr_tvalid    (llr_tvalid),
      .i_llr_tready    (llr_tready),
      .i_llr_tuser     (llr_tuser),
      .i_llr_tlast     (llr_tlast),
      .i_flushing      (random_flushing),
      .i_job_mode      (cover_mode),
      .i_job_rank      (cover_rank),
      .i_job_mod       (cover_mod),
      .i_job_ant2      (cover_ant2),
      .i_job_ant8      (cover_ant8),
      .i_job_clip      (random_clip),
      .i_job_group_size(random_group_size),
      .i_job_re_count  (random_re_count),
      .i_pending       (cover_pending),
      .i_job_apr       (cover_apr),
      .i_open_modes    (random_open_modes)
  );

  // Case files
  string case_dir;
  string case_name;
  string scenario;
  bit scenario_given;
  meta_t meta;
  reg_op_t ops[$];
  beat_t rx_beats[$];
  beat_t ch_beats[$];
  beat_t apr_beats[$];
  out_beat_t expected[$];
  int budget;

  // Descriptor registers as software last wrote them
  logic [31:0] shadow[logic [11:0]];

  // Tags whose starts wait for the descriptor to leave the shadow (meta gate_shadow)
  int shadow_tags[$];
  bit shadow_apr[$];

  // QR unit's takes, recorded for the flush_at scenario
  bit qr_watch;
  int qr_takes[$];

  function automatic void fail(string message);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, message);
  endfunction

  function automatic void finish();
    int total;
    total = errors + u_score.errors + u_protocol.errors;
`ifndef LCW_NETLIST
    total += u_gates.errors;
`endif
`ifdef LCW_TWIN
    total += u_twin.errors;
`endif
    if (total == 0) begin
      $display("TEST PASSED: %s %s, %0d LLR beats", case_dir, scenario, u_score.beats_seen);
      $finish;
    end else begin
      $display("TEST FAILED: %s %s, %0d errors", case_dir, scenario, total);
      $fatal(1, "test failed");
    end
  endfunction

  // Random input valid (+lcw_valid=PCT) and output ready (+lcw_ready=PCT) in place of the
  // case's own. The case's latency and rate figures hold only at its own timing, so they are
  // not measured then.
  function automatic void override_timing();
    int percent;
    bit changed;
    changed = 0;
    if ($value$plusargs("lcw_valid=%d", percent)) begin
      meta.rx_valid = percent;
      meta.ch_valid = percent;
      meta.apr_valid = percent;
      changed = 1;
    end
    if ($value$plusargs("lcw_ready=%d", percent)) begin
      meta.llr_ready = percent;
      meta.llr_stall = 0;
      meta.llr_sparse = 0;
      meta.llr_pattern = 0;
      meta.llr_every = 0;
      changed = 1;
    end
    if (!changed) return;
    if (!(meta.rx_valid inside {[1 : 100]}) || !(meta.llr_ready inside {[1 : 100]})) begin
      $display("TEST FAILED: +lcw_valid and +lcw_ready take 1 to 100");
      $fatal(1, "timing plusargs");
    end
    meta.measure_lat = 0;
    meta.measure_rate = 0;
    meta.measure_chlat = 0;
    meta.measure_qr = 0;
    meta.measure_schedule = 0;
    $display("timing: RX valid %0d%%, channel valid %0d%%, prior valid %0d%%, LLR ready %0d%%",
             meta.rx_valid, meta.ch_valid, meta.apr_valid, meta.llr_ready);
  endfunction

  function automatic void load_case();
    string error;
    error = "";
    if (!read_meta(
            {case_dir, "/meta.txt"}, meta, error
        ) || !read_regs(
            {case_dir, "/regs.txt"}, ops, error
        ) || !read_beats(
            {case_dir, "/rx.txt"}, rx_beats, error
        ) || !read_beats(
            {case_dir, "/ch.txt"}, ch_beats, error
        ) || !read_optional_beats(
            {case_dir, "/apr.txt"}, apr_beats, error
        ) || !read_expected(
            {case_dir, "/expected.txt"}, expected, error
        )) begin
      $display("TEST FAILED: %s", error);
      $fatal(1, "case files");
    end
    override_timing();
    if (LAT > LAT_LIMIT) fail($sformatf("the package's LAT is %0d, the limit %0d", LAT, LAT_LIMIT));
    budget = meta.budget > 0 ? meta.budget :
        20000 + 60 * (rx_beats.size() + ch_beats.size() + apr_beats.size() + expected.size());
    if (meta.budget == 0 && (meta.llr_stall > 0 || meta.llr_ready < 50)) budget = 4 * budget;
    if (meta.llr_sparse > 0 && (meta.llr_ready != 100 || meta.llr_stall != 0))
      fail("meta.txt combines llr_sparse with llr_ready or llr_stall");
    if (meta.llr_pattern != 0 && (meta.llr_ready != 100 || meta.llr_stall != 0 ||
                                  meta.llr_sparse != 0))
      fail("meta.txt combines llr_pattern with another LLR ready setting");
    if (meta.llr_every != 0 && (meta.llr_ready != 100 || meta.llr_stall != 0 ||
                                meta.llr_sparse != 0 || meta.llr_pattern != 0))
      fail("meta.txt combines llr_every with another LLR ready setting");
    $display("case %s: %0d register actions, %0d RX beats, %0d channel beats, %0d prior beats,",
             case_dir, ops.size(), rx_beats.size(), ch_beats.size(), apr_beats.size());
    $display("  %0d LLR beats", expected.size());
  endfunction

  function automatic void reset_shadow();
    shadow.delete();
    shadow[ADDR_DESC_CFG]  = 32'h0;
    shadow[ADDR_DESC_SIZE] = 32'h0001_0001;
    shadow[ADDR_DESC_LLR]  = 32'h007F_0100;
  endfunction

  // The job that an accepted commit starts
  function automatic job_t committed_job();
    job_t job;
    logic [31:0] cfg;
    int rank;
    cfg = shadow[ADDR_DESC_CFG];
    rank = int'(cfg[3:2]) + 1;
    job.tag = cfg[15:8];
    job.mode = int'(cfg[1:0]);
    job.re_count = int'(shadow[ADDR_DESC_SIZE][15:0]);
    job.group_size = int'(shadow[ADDR_DESC_SIZE][23:16]);
    job.clip = int'(shadow[ADDR_DESC_LLR][22:16]);
    job.rank = rank;
    job.ant2 = cfg[4];
    job.ant8 = cfg[5];
    job.apr = cfg[CFG_APR];
    job.first_mod = layer_mod(cfg, job.mode == MODE_MU ? int'(cfg[7:6]) : 0);
    if (job.mode == MODE_SU) begin
      job.n_llr = 0;
      for (int l = 0; l < rank; l++) job.n_llr += mod_bits(layer_mod(cfg, l));
    end else begin
      job.n_llr = mod_bits(job.first_mod);
    end
    job.beats = llr_beats(job.n_llr);
    return job;
  endfunction

  // Descriptor registers whose writes the shadow copy follows
  function automatic bit is_desc_addr(logic [11:0] addr);
    return (addr >= ADDR_DESC_CFG && addr < ADDR_COMMIT) ||
        (addr >= ADDR_DESC_L_QAM1024 && addr <= ADDR_DESC_L_QAM1024_LAST);
  endfunction

  // COMMIT write that the case expects to be accepted, and its handshakes so far
  bit          commit_armed;
  bit          commit_queued;
  job_t        commit_job;
  bit          commit_aw;
  bit          commit_w;
  logic [11:0] commit_addr;
  logic [31:0] commit_data;
  logic [ 3:0] commit_strb;

  // A committed job enters the queues of both inputs and opens a job at the output
  function automatic void queue_job(job_t job);
    u_score.add_job(job);
`ifndef LCW_NETLIST
    u_gates.add_job(int'(job.tag), job.ant8);
`endif
  endfunction

  // Arm the queueing of a COMMIT write that the case expects to be accepted. The block can
  // take the job's start as soon as the descriptor is copied, which comes before the write
  // response when BREADY is low, so the job is queued at the write's last handshake.
  function automatic void commit_arm(logic [11:0] addr, logic [31:0] data, logic [1:0] want);
    commit_armed  = !u_host.abort && addr == ADDR_COMMIT && data[0] && want === OKAY;
    commit_queued = 0;
    if (commit_armed) commit_job = committed_job();
  endfunction

  // An accepted commit lets the job's first beats go
  function automatic void commit_seen();
    job_t job;
    job = committed_job();
    if (!commit_queued) queue_job(job);
    commit_armed  = 0;
    commit_queued = 0;
    if (meta.gate_shadow) begin
      shadow_tags.push_back(int'(job.tag));
      shadow_apr.push_back(job.apr);
    end else begin
      allow_starts(int'(job.tag), job.apr);
    end
  endfunction

  // Only jobs with priors are framed on the prior stream
  function automatic void allow_starts(int tag, bit apr);
    u_rx.allow_start(tag);
    u_ch.allow_start(tag);
    if (apr) u_apr.allow_start(tag);
    else u_apr.count_commit();
  endfunction

  // SHADOW_PENDING read back clear: the committed jobs are queued at the inputs
  function automatic void release_starts();
    foreach (shadow_tags[i]) allow_starts(shadow_tags[i], shadow_apr[i]);
    shadow_tags.delete();
    shadow_apr.delete();
  endfunction

  // Tags that regs.txt commits, and how often
  function automatic void find_committed_tags();
    logic [31:0] cfg;
    cfg = 32'h0;
    u_rx.gated.delete();
    u_ch.gated.delete();
    u_apr.gated.delete();
    foreach (ops[i]) begin
      if (ops[i].kind == OP_WRITE && ops[i].resp == OKAY) begin
        if (ops[i].addr == ADDR_DESC_CFG) cfg = ops[i].data;
        if (ops[i].addr == ADDR_COMMIT && ops[i].data[0]) begin
          u_rx.gated[int'(cfg[15:8])] = u_rx.gated.exists(int'(cfg[15:8])) ?
              u_rx.gated[int'(cfg[15:8])] + 1 : 1;
          u_ch.gated[int'(cfg[15:8])] = u_ch.gated.exists(int'(cfg[15:8])) ?
              u_ch.gated[int'(cfg[15:8])] + 1 : 1;
          if (cfg[CFG_APR])
            u_apr.gated[int'(cfg[15:8])] = u_apr.gated.exists(
                int'(cfg[15:8])
            ) ? u_apr.gated[int'(cfg[15:8])] + 1 : 1;
        end
      end
    end
  endfunction

  // Register actions of regs.txt
  task automatic host_write(logic [11:0] addr, logic [31:0] data, logic [1:0] want, int line);
    logic [1:0] resp;
    commit_arm(addr, data, want);
    u_host.write(addr, data, resp);
    if (u_host.abort) begin
      commit_armed = 0;
      return;
    end
    if (resp !== want)
      fail($sformatf(
           "regs.txt:%0d: write %h to %h got BRESP %0d, expected %0d", line, data, addr, resp, want
           ));
    if (resp === OKAY && is_desc_addr(addr)) shadow[addr] = data;
    if (resp === OKAY && addr == ADDR_COMMIT && data[0]) commit_seen();
  endtask

  task automatic host_read(logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    u_host.read(addr, 0, data, resp);
    if (!u_host.abort && resp !== OKAY) fail($sformatf("read of %h got RRESP %0d", addr, resp));
  endtask

  task automatic wait_status_clear(int bit_index, string what);
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      host_read(ADDR_STATUS, status);
      polls++;
    end while (status[bit_index] !== 1'b0 && polls < POLL_LIMIT && !u_host.abort);
    if (polls >= POLL_LIMIT) fail($sformatf("%s never cleared", what));
  endtask

  task automatic wait_flush_done();
    logic [31:0] ctrl;
    int polls;
    polls = 0;
    do begin
      host_read(ADDR_CTRL, ctrl);
      polls++;
    end while (ctrl[0] !== 1'b0 && polls < POLL_LIMIT);
    if (polls >= POLL_LIMIT) fail("CTRL.FLUSH never cleared");
  endtask

  task automatic run_ops(int first, int stop = -1);
    logic [31:0] data;
    host_busy = 1;
    if (stop < 0 || stop > ops.size()) stop = ops.size();
    for (int i = first; i < stop && !host_stop; i++) begin
      case (ops[i].kind)
        OP_WRITE: host_write(ops[i].addr, ops[i].data, ops[i].resp, ops[i].line);
        OP_WAIT_SHADOW: begin
          wait_status_clear(0, "SHADOW_PENDING");
          if (!u_host.abort) release_starts();
        end
        default: begin
          host_read(ops[i].addr, data);
          if (!u_host.abort && (data & ops[i].mask) !== ops[i].data)
            fail($sformatf(
                 "regs.txt:%0d: read %h gave %h, expected %h under %h",
                 ops[i].line,
                 ops[i].addr,
                 data,
                 ops[i].data,
                 ops[i].mask
                 ));
        end
      endcase
    end
    host_busy = 0;
  endtask

  // Stimulus and expectations of one pass over the case, set between clock edges. The RX
  // beats lead_first to lead_first + lead_count - 1 go ahead of the case, for the rest of an
  // RE cut by a reset.
  task automatic load_traffic(int lead_first = 0, int lead_count = 0, int apr_lead_first = 0,
                              int apr_lead_count = 0);
    @(negedge clk);
    u_rx.clear();
    u_ch.clear();
    u_apr.clear();
    shadow_tags.delete();
    shadow_apr.delete();
    for (int i = lead_first; i < lead_first + lead_count; i++) u_rx.push(rx_beats[i]);
    foreach (rx_beats[i]) u_rx.push(rx_beats[i]);
    foreach (ch_beats[i]) u_ch.push(ch_beats[i]);
    for (int i = apr_lead_first; i < apr_lead_first + apr_lead_count; i++) u_apr.push(apr_beats[i]);
    foreach (apr_beats[i]) u_apr.push(apr_beats[i]);
    foreach (expected[i]) u_score.add_expected(expected[i]);
`ifndef LCW_NETLIST
    u_gates.load_pass(case_dir);
`endif
    u_rx.valid_pct  = meta.rx_valid;
    u_ch.valid_pct  = meta.ch_valid;
    u_apr.valid_pct = meta.apr_valid;
    if (meta.apr_pause > 0) u_apr.pause(meta.apr_pause_at, meta.apr_pause);
    u_sink.ready_pct = meta.llr_ready;
    u_sink.stall_len = meta.llr_stall;
    u_sink.sparse_quiet = meta.llr_sparse;
    u_sink.pattern_restart(meta.llr_pattern);
    u_sink.every = meta.llr_every;
    u_sink.hold = 0;
    u_score.lat_expected = meta.llr_ready == 100 && meta.llr_stall == 0 && meta.llr_sparse == 0 &&
        meta.llr_pattern == 0 && meta.llr_every == 0 ? LAT : -1;
    if (meta.measure_lat && meta.llr_ready == 100 && meta.llr_stall == 0 && meta.llr_sparse == 0 &&
        meta.llr_pattern == 0 && meta.llr_every == 0 && LAT < 0)
      fail("meta.txt asks for a latency measurement, and this build has no LAT");
    else if (meta.measure_lat && u_score.lat_expected < 0)
      fail("meta.txt asks for a latency measurement under backpressure");
    if (meta.measure_schedule && LAT < 0)
      fail("meta.txt asks for the output schedule, and this build has no LAT");
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Every expected beat out, every job closed, both inputs drained
  task automatic wait_done();
    while (u_score.expected.size() > 0 || u_score.jobs.size() > 0 || u_rx.pending() > 0 ||
           u_ch.pending() > 0 || u_apr.pending() > 0 || host_busy)
      @(posedge clk);
    u_sink.ready_pct = 100;
    u_sink.stall_len = 0;
    u_sink.sparse_quiet = 0;
    u_sink.every = 0;
    u_sink.pattern_restart(0);
    wait_cycles(DRAIN_CYCLES);
  endtask

  task automatic clear_status();
    logic [1:0] resp;
    u_host.write(ADDR_ERR_STATUS, 32'hFFFF_FFFF, resp);
    if (resp !== OKAY) fail($sformatf("ERR_STATUS clear got BRESP %0d", resp));
    u_host.write(ADDR_IRQ_STATUS, 32'hFFFF_FFFF, resp);
    if (resp !== OKAY) fail($sformatf("IRQ_STATUS clear got BRESP %0d", resp));
  endtask

  // Start a pass over the case, registers and streams together
  task automatic start_pass();
    deadline = cycle + budget;
    load_traffic();
    fork
      run_ops(0);
    join_none
  endtask

  // One full pass, checked bit-exact
  task automatic run_case();
    start_pass();
    wait_done();
    u_score.check_end();
  endtask

  task automatic final_checks();
    logic [31:0] data;
    logic [31:0] errors_seen;
    logic [ 1:0] resp;
    host_read(ADDR_ID, data);
    if (data !== ID_VALUE) fail($sformatf("ID reads %h", data));
    host_read(ADDR_ERR_STATUS, errors_seen);
    if (meta.check_err && errors_seen !== meta.err_status)
      fail($sformatf("ERR_STATUS reads %h, expected %h", errors_seen, meta.err_status));
    if (meta.check_done) begin
      host_read(ADDR_DONE_JOB, data);
      if (data !== meta.done_job)
        fail($sformatf("DONE_JOB reads %h, expected %h", data, meta.done_job));
    end
    if (meta.idle) begin
      host_read(ADDR_STATUS, data);
      if (data !== 32'h0) fail($sformatf("STATUS reads %h after the run, expected 0", data));
    end

    // ERROR is raised with every error bit, and o_irq follows it once enabled
    host_read(ADDR_IRQ_STATUS, data);
    if (data[IRQ_ERROR] !== (errors_seen != 0))
      fail($sformatf("IRQ_STATUS %h with ERR_STATUS %h", data, errors_seen));
    if (irq !== 1'b0) fail("o_irq high with IRQ_ENABLE clear");
    u_host.write(ADDR_IRQ_ENABLE, 32'h1 << IRQ_ERROR, resp);
    if (resp !== OKAY) fail($sformatf("IRQ_ENABLE write got BRESP %0d", resp));
    wait_cycles(2);
    if (irq !== data[IRQ_ERROR]) fail($sformatf("o_irq is %b with ERROR enabled", irq));
    deadline = 0;
  endtask

  // First write after reset, done in the first cycle, and followed like any other
  task automatic first_write(output int consumed);
    logic [1:0] resp;
    consumed = 0;
    if (ops.size() > 0 && ops[0].kind == OP_WRITE) begin
      commit_arm(ops[0].addr, ops[0].data, ops[0].resp);
      u_host.write_strobe(ops[0].addr, ops[0].data, 4'hF, 1, resp);
      if (resp !== ops[0].resp)
        fail($sformatf("first write after reset got BRESP %0d, expected %0d", resp, ops[0].resp));
      if (resp === OKAY && is_desc_addr(ops[0].addr)) shadow[ops[0].addr] = ops[0].data;
      if (resp === OKAY && ops[0].addr == ADDR_COMMIT && ops[0].data[0]) commit_seen();
      consumed = 1;
    end else begin
      u_host.write_strobe(ADDR_IRQ_ENABLE, 32'h0, 4'hF, 1, resp);
      if (resp !== OKAY) fail("first write after reset refused");
    end
  endtask

  // Reset under traffic, then requests on every port in the first cycle after it. With half
  // set the reset comes while the block holds the first beat of an eight-antenna RE, and the
  // rest of that job's beats go first after the reset, to be dropped. With prior set it comes
  // after meta's apr_cut prior beats, inside a group, and the rest of that job's prior beats
  // go first after the reset.
  task automatic scenario_reset(bit half = 0, bit prior = 0);
    logic [31:0] id;
    logic [1:0] resp;
    int consumed;
    int stop;
    int job_end;
    int apr_stop;
    int apr_end;
    stop = 0;
    job_end = 0;
    apr_stop = 0;
    apr_end = 0;
    if (prior) begin
      start_first_job();
      apr_end  = u_apr.limit;
      apr_stop = meta.apr_cut;
      if (apr_stop <= 0 || apr_stop >= apr_end) fail("meta apr_cut is not inside the first job");
      u_apr.limit = apr_stop;
    end else if (half) begin
      start_first_job();
      job_end = u_rx.limit;
      stop = half_stop();
      u_rx.limit = stop;
    end else begin
      start_pass();
    end

    // STATUS reads keep the register port busy when the reset comes
    fork
      begin
        logic [31:0] status;
        poll_busy = 1;
        wait (!host_busy);
        while (!host_stop) host_read(ADDR_STATUS, status);
        poll_busy = 0;
      end
    join_none
    if (half) wait (u_rx.taken >= stop);
    else if (prior) wait (u_apr.taken >= apr_stop);
    else wait (u_score.beats_seen >= expected.size() / 4);
    wait_cycles($urandom_range(30));
    $display("reset at cycle %0d after %0d RX beats and %0d LLR beats%s", cycle, u_rx.taken,
             u_score.beats_seen, u_score.rx_half_held ? ", the first half of an RE held" : "");
    if (half && !u_score.rx_half_held) fail("no half RE held when the reset came");

    // Inputs keep the beats they present through the reset
    @(negedge clk);
    rst_n = 1'b0;
    host_stop = 1;
    u_host.abort = 1;
    u_rx.keep_presented();
    u_ch.keep_presented();
    u_apr.keep_presented();
    @(posedge clk);
    u_host.drop();
    wait (!host_busy && !poll_busy);
    wait_cycles(4 + $urandom_range(12));
    u_host.abort = 0;
    host_stop = 0;
    u_score.restart();
    u_score.grid_phase = -1;
    u_score.rx_late_tags.delete();
    reset_shadow();
    load_traffic(stop, job_end - stop, apr_stop, apr_end - apr_stop);
    u_rx.present_now();
    u_ch.present_now();
    if (apr_beats.size() > 0) u_apr.present_now();
    u_sink.ready_pct = 100;
    u_sink.stall_len = 0;
    u_sink.sparse_quiet = 0;
    u_sink.every = 0;

    // Reset ends at this edge, and every port has a request in the next cycle
    @(posedge clk);
    rst_n <= 1'b1;
    deadline = cycle + budget;
    fork
      begin
        @(posedge clk);
        if (!(awvalid && wvalid && arvalid && rx_tvalid && ch_tvalid && llr_tready &&
              (apr_tvalid || apr_beats.size() == 0)))
          fail($sformatf(
               "requests in the first cycle after reset: AW %b W %b AR %b RX %b CH %b APR %b LLR %b",
               awvalid,
               wvalid,
               arvalid,
               rx_tvalid,
               ch_tvalid,
               apr_tvalid,
               llr_tready
               ));
      end
      first_write(consumed);
      begin
        u_host.read(ADDR_ID, 1, id, resp);
        if (id !== ID_VALUE || resp !== OKAY)
          fail($sformatf("first read after reset: ID %h RRESP %0d", id, resp));
      end
    join
    u_sink.ready_pct = meta.llr_ready;
    u_sink.stall_len = meta.llr_stall;
    u_sink.sparse_quiet = meta.llr_sparse;
    u_sink.every = meta.llr_every;
    fork
      run_ops(consumed);
    join_none
    wait_done();
    u_score.check_end();
  endtask

  // Flush with the output stalled, then the case again from its start. The FLUSH write goes
  // out after a random gap, or is taken in cycle flush_write when that is given.
  // With rx_rest given, the RX input sends its beats up to that count after the flush in place
  // of dropping them, so that they meet the input as it drops up to the next start. With
  // silent set, ERR_STATUS must still read errors_before once those beats are dropped.
  task automatic flush_and_rerun(int ch_rest, int flush_write = -1, int rx_rest = -1,
                                 bit silent = 0, logic [31:0] errors_before = '0,
                                 int apr_rest = -1);
    logic [1:0] resp;
    int id;
    @(negedge clk);
    u_sink.hold = 1;
    wait_cycles(4);
    if (flush_write < 0) begin
      u_host.write(ADDR_CTRL, 32'h1, resp);
    end else begin
      // Queued right after the edge that ends the cycle before, so it is presented and taken
      // in flush_write
      if (cycle >= flush_write) fail($sformatf("cycle %0d is past the flush write", flush_write));
      while (cycle < flush_write - 1) @(posedge clk);
      id = u_host.write_nb(ADDR_CTRL, 32'h1, '1, 0, 0);
      u_host.wait_write(id, resp);
      if (write_cycle != flush_write)
        fail($sformatf("FLUSH write taken in cycle %0d, not %0d", write_cycle, flush_write));
    end
    if (resp !== OKAY) fail($sformatf("flush write got BRESP %0d", resp));
    flush_settle(ch_rest, rx_rest, silent, errors_before, apr_rest, DRAIN_CYCLES);

    $display("good pass after the flush from cycle %0d", cycle);
    u_score.restart();
    run_case();
  endtask

  // After the FLUSH write: the beat on the bus leaves, the open packet is closed and the input
  // beats the flush cut are dropped, drain cycles later the status is cleared
  task automatic flush_settle(int ch_rest, int rx_rest, bit silent, logic [31:0] errors_before,
                              int apr_rest, int drain);
    logic [31:0] ctrl;

    // The block may present a beat up to the flush's first cycle, after the hold began, and
    // such a beat stays. The flush presents nothing new, so the bus now shows what may leave.
    @(negedge clk);
    flush_held = llr_tvalid && !llr_tuser[26];
    $display("flush at cycle %0d, LLR beat %s, %0d LLR beats so far", write_cycle + 1,
             flush_held ? "held" : "not presented", u_score.beats_seen);
    u_score.flush_begin(flush_held);
    wait_flush_done();
    host_read(ADDR_IRQ_STATUS, ctrl);
    if (ctrl[IRQ_FLUSH_DONE] !== 1'b1) fail("FLUSH_DONE not set after the flush");

    // Held input beats and the rest of a cut channel packet are dropped
    @(negedge clk);
    if (rx_rest < 0) u_rx.keep_presented();
    else u_rx.truncate(rx_rest);
    u_ch.limit = ch_rest;
    if (apr_rest < 0) u_apr.keep_presented();
    else u_apr.limit = apr_rest;
    u_sink.hold = 0;
    u_sink.ready_pct = 100;
    u_sink.stall_len = 0;
    u_sink.sparse_quiet = 0;
    u_sink.every = 0;
    u_sink.pattern_restart(0);
    // A prior beat kept through the flush is dropped by the block, like the rest of its job
    while (u_rx.pending() > 0 || u_ch.taken < ch_rest || (u_apr.pending() > 0 && apr_rest < 0) ||
           (apr_rest >= 0 && u_apr.taken < apr_rest))
      @(posedge clk);
    wait_cycles(drain);
    u_score.flush_end();
    @(negedge clk);
    u_ch.clear();
    u_apr.clear();

    // Dropping after a flush is silent
    if (silent) begin
      host_read(ADDR_ERR_STATUS, ctrl);
      if (ctrl !== errors_before)
        fail($sformatf(
             "ERR_STATUS reads %h after the beats dropped behind the flush, %h before the flush",
             ctrl,
             errors_before
             ));
    end
    clear_status();
  endtask

  // Beats of the first job of a stream, up to the next job start
  function automatic int first_job_beats(ref beat_t beats[$]);
    for (int i = 1; i < beats.size(); i++) begin
      if (beats[i].user[0]) return i;
    end
    return beats.size();
  endfunction

  // Before a flush both inputs stay inside the first job, so that no later job start waits
  // on the bus through the flush and cuts into the pass after it
  task automatic start_first_job();
    start_pass();
    u_rx.limit  = first_job_beats(rx_beats);
    u_ch.limit  = first_job_beats(ch_beats);
    u_apr.limit = first_job_beats(apr_beats);
  endtask

  // Output stalled inside a group, on the beat that +lcw_flush_beat names (1 when absent)
  task automatic scenario_flush_output();
    int held_beat;
    logic [31:0] err_status;
    if (!$value$plusargs("lcw_flush_beat=%d", held_beat)) held_beat = 1;
    if (held_beat < 1) fail("+lcw_flush_beat takes a beat after the first");
    start_first_job();

    // A job of shorter groups never shows the beat, so the test could not do what it says
    wait (u_score.jobs.size() > 0);
    if (llr_beats(u_score.jobs[0].n_llr) <= held_beat) begin
      fail($sformatf(
           "the first job's groups end before beat %0d, so it is never on the bus", held_beat));
      finish();
    end

    // Hold the output right after the edge that took the beat before it
    do
      @(negedge clk);
    while (!(u_score.last_beat_cycle == cycle - 1 && u_score.beat_index == held_beat) &&
           u_score.expected.size() > 2);
    u_sink.hold = 1;
    wait_cycles(2);
    if (!(llr_tvalid && u_score.beat_index == held_beat))
      fail($sformatf("beat %0d of a group not held on the LLR stream", held_beat));
    wait (!host_busy);
    host_read(ADDR_ERR_STATUS, err_status);
    @(negedge clk);
    u_ch.keep_presented();
    u_apr.keep_presented();
    flush_and_rerun(u_ch.limit, -1, -1, 1, err_status);
  endtask

  // TVALID low inside a job: RX stops halfway and the output drains. An odd count leaves
  // an SFBC job's even RE waiting for its partner.
  task automatic scenario_flush_gap();
    int stop;
    logic [31:0] err_status;
    start_first_job();
    stop = u_rx.limit / 2 | 1;
    if (stop >= u_rx.limit) stop = u_rx.limit - 1;
    u_rx.limit = stop;
    wait (u_rx.taken >= stop);
    wait (!host_busy);
    wait_cycles(2 * WAIT_LAT + 200);
    if (!u_score.packet_open) fail("no packet open before the flush");
    host_read(ADDR_ERR_STATUS, err_status);
    @(negedge clk);
    u_ch.keep_presented();
    u_apr.keep_presented();
    flush_and_rerun(u_ch.limit, -1, -1, 1, err_status);
  endtask

  // An odd beat count inside the first job, which must be an eight-antenna job, so that the
  // last beat taken is the first half of an RE
  function automatic int half_stop();
    int job_beats;
    job_beats = first_job_beats(rx_beats);
    if (job_beats < 4 || !rx_beats[1].user[1] || rx_beats[1].user[0])
      fail("the case's first job is not an eight-antenna job of two REs or more");
    return job_beats / 4 * 2 + 1;
  endfunction

  // Register actions up to the first accepted commit and the wait after it. Later jobs would
  // hold every context with no data to end them.
  function automatic int first_commit_ops();
    foreach (ops[i]) begin
      if (ops[i].kind == OP_WRITE && ops[i].resp == OKAY && ops[i].addr == ADDR_COMMIT &&
          ops[i].data[0])
        return i + 1 < ops.size() && ops[i+1].kind == OP_WAIT_SHADOW ? i + 2 : i + 1;
    end
    return ops.size();
  endfunction

  // RX stops after the first beat of an RE, and the output drains. After the flush the
  // second beat and the rest of the job come, and are dropped without an error.
  task automatic scenario_flush_half();
    int stop;
    int job_end;
    logic [31:0] err_status;
    deadline = cycle + budget;
    load_traffic();
    u_rx.limit  = first_job_beats(rx_beats);
    u_ch.limit  = first_job_beats(ch_beats);
    u_apr.limit = first_job_beats(apr_beats);
    fork
      run_ops(0, first_commit_ops());
    join_none
    job_end = u_rx.limit;
    stop = half_stop();
    u_rx.limit = stop;
    wait (u_rx.taken >= stop);
    wait (!host_busy);
    wait_cycles(2 * WAIT_LAT + 200);
    if (!u_score.rx_half_held) fail("no half RE held before the flush");
    host_read(ADDR_ERR_STATUS, err_status);
    @(negedge clk);
    u_ch.keep_presented();
    u_apr.keep_presented();
    flush_and_rerun(u_ch.limit, -1, job_end, 1, err_status);
  endtask

  // The prior stream stops inside a group after meta's apr_cut beats, so its RE waits. After
  // the flush the rest of the job's prior beats come and are dropped without an error.
  task automatic scenario_flush_prior();
    int job_end;
    logic [31:0] err_status;
    start_first_job();
    job_end = u_apr.limit;
    if (meta.apr_cut <= 0 || meta.apr_cut >= job_end)
      fail("meta apr_cut is not inside the first job");
    u_apr.limit = meta.apr_cut;
    wait (u_apr.taken >= meta.apr_cut);
    wait (!host_busy);
    wait_cycles(2 * WAIT_LAT + 200);
    host_read(ADDR_ERR_STATUS, err_status);
    @(negedge clk);
    u_ch.keep_presented();
    flush_and_rerun(u_ch.limit, -1, -1, 1, err_status, job_end);
  endtask

  // TREADY held low while the first job's groups leave and the prior stream waits at the start
  // of its first job, until the groups in flight are in the output buffer and the RX input
  // stops. The prior stream then resumes with TREADY still low, and TREADY is released only
  // after the prior input has stopped taking beats, so nothing but the held output stops it.
  task automatic scenario_hold_prior();
    int apr_end;
    int rx_taken;
    int apr_taken;
    start_pass();
    apr_end = u_apr.limit;
    u_apr.limit = 0;
    if (apr_end == 0) fail("hold_prior needs a case with priors");

    // Latency is checked as under any backpressure, for the REs admitted on schedule
    u_score.lat_expected = -1;

    // Hold once a few groups are out, and let the groups in flight reach the buffer
    wait (u_score.groups_seen >= HOLD_AFTER_GROUPS);
    @(negedge clk);
    u_sink.hold = 1;
    wait_cycles(HOLD_CYCLES);
    rx_taken = u_rx.taken;
    wait_cycles(HOLD_CYCLES);
    $display("hold_prior: TREADY low from cycle %0d, %0d REs taken and %0d groups out",
             cycle - 2 * HOLD_CYCLES, u_score.rx_handshakes.size(), u_score.groups_seen);
    if (u_rx.taken != rx_taken || u_rx.pending() == 0)
      fail("the RX input did not stop under the held output");
    if (u_apr.taken != 0) fail("prior beats taken while the prior stream was stalled");

    // Priors resume behind the full buffer and stop again once the prior input is full
    @(negedge clk);
    u_apr.limit = apr_end;
    wait_cycles(HOLD_CYCLES);
    apr_taken = u_apr.taken;
    wait_cycles(HOLD_CYCLES);
    $display("hold_prior: %0d of %0d prior beats taken with TREADY low", u_apr.taken, apr_end);
    if (u_apr.taken != apr_taken || u_apr.taken == 0 || u_apr.pending() == 0)
      fail("the prior input did not take beats and then wait under the held output");

    @(negedge clk);
    u_sink.hold = 0;
    wait_done();
    u_score.check_end();
  endtask

  // Channel stops after the first beat of a packet
  task automatic scenario_flush_channel();
    int cut;
    logic [31:0] err_status;
    start_first_job();
    cut = 3 * (u_ch.limit / 6) + 1;
    u_ch.limit = cut;
    wait (u_ch.taken >= cut);
    wait (!host_busy);
    wait_cycles(2 * WAIT_LAT + 200);
    host_read(ADDR_ERR_STATUS, err_status);
    @(negedge clk);
    u_apr.keep_presented();
    flush_and_rerun(cut + 2, -1, -1, 1, err_status);
  endtask

  // A first pass over the jobs of the case before meta's flush_ops, with the inputs cut at
  // flush_rx and flush_ch beats, a flush after flush_delay cycles, then the whole case
  task automatic scenario_flush_random();
    deadline = cycle + budget;
    load_traffic();
    u_rx.limit  = meta.flush_rx;
    u_ch.limit  = meta.flush_ch;
    u_apr.limit = meta.flush_apr;
    host_busy   = 1;
    fork
      run_ops(0, meta.flush_ops);
    join_none
    wait_cycles(meta.flush_delay);
    wait (!host_busy);

    // A start held on an input through the flush would open a job in the next pass
    @(negedge clk);
    while (u_rx.start_presented() || u_ch.start_presented() || u_apr.start_presented())
      @(negedge clk);
    u_rx.keep_presented();
    u_ch.keep_presented();
    u_apr.keep_presented();
    $display("flush_random: %0d RX and %0d channel beats taken, %0d LLR beats out", u_rx.taken,
             u_ch.taken, u_score.beats_seen);
    flush_and_rerun(u_ch.limit);
  endtask

  // The first job's commit, its channel beats and meta's flush_rx RX beats, a flush once the
  // output has drained, then the later commits. Only once they are copied does the RX stream
  // go on, so that what is left of the first job meets a queued job. The first job's groups
  // after the flush are never sent.
  task automatic scenario_flush_commit();
    logic [1:0] resp;
    int lat;
    int first_tag;
    if (meta.flush_rx <= 0) fail("flush_commit needs meta flush_rx");
    deadline = cycle + budget;
    load_traffic();
    first_tag  = int'(expected[0].user[7:0]);
    u_rx.limit = meta.flush_rx;
    u_ch.limit = first_job_beats(ch_beats);
    fork
      run_ops(0, first_commit_ops());
    join_none
    wait (u_rx.taken >= u_rx.limit && u_ch.taken >= u_ch.limit);
    wait (!host_busy);
    wait_cycles(2 * WAIT_LAT + 200);

    // Flush, and the closing beat of the first job's packet when it is open
    lat = u_score.lat_expected;
    u_host.write(ADDR_CTRL, 32'h1, resp);
    if (resp !== OKAY) fail($sformatf("flush write got BRESP %0d", resp));
    @(negedge clk);
    u_score.flush_begin(llr_tvalid && !llr_tuser[26]);
    wait_flush_done();
    wait_cycles(DRAIN_CYCLES);
    u_score.flush_end();
    foreach (expected[i])
      if (int'(expected[i].user[7:0]) != first_tag) u_score.add_expected(expected[i]);
    u_score.lat_expected = lat;
`ifndef LCW_NETLIST
    u_gates.forget_job(first_tag);
`endif

    run_ops(first_commit_ops());
    wait_status_clear(0, "SHADOW_PENDING");
    $display("flush_commit: later jobs copied at cycle %0d, %0d RX beats of %0d sent", cycle,
             u_rx.taken, rx_beats.size());
    @(negedge clk);
    u_rx.limit = rx_beats.size();
    u_ch.limit = ch_beats.size();
    wait_done();
    u_score.check_end();
  endtask

  // Flush timed against the first LLR beat: its write is taken edge_offset cycles after the cycle
  // in which that beat is first presented. A beat presented up to the flush's first cycle stays
  // and leaves after the flush, and one due later is dropped with its group.
  task automatic scenario_flush_edge();
    int edge_offset;
    int present;
    bit pair;
    if (!$value$plusargs("lcw_flush_edge=%d", edge_offset))
      fail("flush_edge needs +lcw_flush_edge");
    start_first_job();
    @(negedge clk);
    u_sink.hold   = 1;
    first_present = -1;

    // The first group ends LAT cycles after its RE, or LAT - 3 after the odd RE of an SFBC pair,
    // and its first beat comes as many cycles earlier as the group has beats after it
    wait (u_score.jobs.size() > 0);
    pair = u_score.jobs[0].mode == MODE_SFBC && u_score.jobs[0].re_count > 1;
    wait (u_score.rx_handshakes.size() >= (pair ? 2 : 1));
    present = u_score.rx_handshakes[0] + LAT;
    if (pair && u_score.rx_handshakes[1] + SFBC_GAP_LAT > present)
      present = u_score.rx_handshakes[1] + SFBC_GAP_LAT;
    present -= llr_beats(u_score.jobs[0].n_llr) - 1;
    wait (!host_busy);
    u_ch.keep_presented();
    u_apr.keep_presented();
    flush_and_rerun(u_ch.limit, present + edge_offset);

    if (edge_offset >= -1) begin
      if (first_present != present)
        fail($sformatf("first LLR beat presented in cycle %0d, not %0d", first_present, present));
      if (!flush_held) fail("the beat presented before the flush's second cycle was not held");
    end else if (flush_held) begin
      fail("a beat due after the flush's first cycle was held");
    end
  endtask

  // Flush timed against the channel stream: the FLUSH write is taken flush_at cycles after the
  // TLAST handshake of the first job's channel group flush_group, counted from 1, then again
  // at each later offset up to flush_count offsets, each in a pass of its own that runs up to
  // its flush and is checked up to there. A last pass runs the whole case.
  task automatic scenario_flush_at();
    int first_offset;
    int offsets;
    int group;
    real interval;
    real interval_max;
    bit phases[int];
    int phase;
    if (!$value$plusargs("lcw_flush_at=%d", first_offset)) first_offset = 0;
    if (!$value$plusargs("lcw_flush_count=%d", offsets)) offsets = 1;
    if (!$value$plusargs("lcw_flush_group=%d", group)) group = FLUSH_AT_GROUP;
    if (first_offset < 1 || offsets < 1 || group < 8) begin
      fail("flush_at needs offsets from 1 on, a count of 1 or more and a group from 8 on");
      finish();
    end
    if (meta.err_status != 0) fail("flush_at needs a case without input errors");
    interval_max = 0.0;
    qr_watch = 1;
    for (int offset = first_offset; offset < first_offset + offsets; offset++) begin
      flush_at_group(group, offset, interval, phase);
      if (interval > interval_max) interval_max = interval;
      if (phase >= 0) phases[phase%QR_CYCLES] = 1;
      u_score.restart();
    end
    qr_watch = 0;
    $display("MEASURE flush_at_offsets=%0d..%0d", first_offset, first_offset + offsets - 1);
    $display("MEASURE flush_at_qr_steady_max=%0.3f", interval_max);
`ifndef LCW_NETLIST
    $display("MEASURE flush_at_qr_phases=%0d", phases.num());
`endif
    $display("good pass after the last flush from cycle %0d", cycle);
    run_case();
  endtask

  function automatic string relative_cycle(int at, int write);
    return at < write ? $sformatf("W-%0d", write - at) : $sformatf("W+%0d", at - write);
  endfunction

  // One pass up to the TLAST handshake of the given channel group in cycle H, the FLUSH write
  // taken in H + offset, and the channel groups' steady interval in the pass before it. Phase
  // is the flush's first cycle less the QR unit's last take up to it, or -1 when not seen.
  task automatic flush_at_group(int group, int offset, output real interval, output int phase);
    int taken;
    int reference;
    int target;
    int id;
    int first;
    string takes;
    logic [1:0] resp;
    start_first_job();
    qr_takes.delete();
    taken = 0;
    while (taken < group) begin
      @(posedge clk);
      if (ch_tvalid && ch_tready && ch_tlast) taken++;
    end

    // Queued right after the edge that ends the cycle before the write's, as in flush_and_rerun
    reference = cycle;
    target = reference + offset;
    if (host_busy) fail("register actions still running at the reference channel group");
    u_sink.hold = 1;
    while (cycle < target - 1) @(posedge clk);
    id = u_host.write_nb(ADDR_CTRL, 32'h1, '1, 0, 0);

    // The sources drop whatever they have not presented by the flush's first cycle
    while (cycle < target + 1) @(negedge clk);
    u_rx.keep_presented();
    u_ch.keep_presented();
    u_apr.keep_presented();
    u_host.wait_write(id, resp);
    if (write_cycle != target)
      fail($sformatf("FLUSH write taken in cycle %0d, not %0d", write_cycle, target));
    if (resp !== OKAY) fail($sformatf("flush write got BRESP %0d", resp));
    if (u_score.beats_seen == 0)
      fail($sformatf("no LLR beat left before the flush at offset %0d", offset));

    // The pass's groups from the first quarter on, as the QR rate measurement takes them
    first = group / 4;
    interval = real'(u_score.ch_groups[group-1] - u_score.ch_groups[first]) /
        real'(group - 1 - first);
    if (interval > real'(QR_CYCLES))
      fail($sformatf(
           "channel groups every %0.3f cycles before the flush at offset %0d, target %0d",
           interval,
           offset,
           QR_CYCLES
           ));

    // The QR unit's takes are internal, so they are only printed, to show which offset meets one
    takes = "";
    phase = -1;
    foreach (qr_takes[i]) begin
      if (qr_takes[i] <= target + 1) phase = target + 1 - qr_takes[i];
      if (qr_takes[i] >= target - QR_CYCLES && qr_takes[i] <= target + 9)
        takes = {takes, " ", relative_cycle(qr_takes[i], target)};
    end
    $display("flush_at %0d: group %0d TLAST in cycle %0d, FLUSH write W in %0d, channel %s,",
             offset, group, reference, target,
             u_score.ch_beat > 0 ? "inside a packet" : "between packets");
    $display("  steady %0.3f cycles per group, QR takes at%s, last take %0d before the flush",
             interval, takes.len() > 0 ? takes : " none seen", phase);
    flush_settle(u_ch.limit, -1, 1, 32'h0, -1, FLUSH_AT_DRAIN);
  endtask

  initial begin
    int test_en_value;
    rst_n   = 1'b0;
    test_en = 1'b0;
    if ($value$plusargs("lcw_test_en=%d", test_en_value)) test_en = test_en_value != 0;
    if (test_en) $display("test enable high from before reset to the end");
    host_busy = 0;
    host_stop = 0;
    poll_busy = 0;
    // Case and scenario from plusargs, else from the test's file list
    case_dir  = "";
    scenario  = "plain";
`ifdef LCW_CASE
    case_dir = {"dv/tests/cases/top/", `TB_TOP_STRING(`LCW_CASE)};
`endif
`ifdef LCW_SCENARIO
    scenario = `TB_TOP_STRING(`LCW_SCENARIO);
`endif
    if ($value$plusargs("lcw_case=%s", case_name)) case_dir = {"dv/tests/cases/top/", case_name};
    void'($value$plusargs("lcw_case_dir=%s", case_dir));
    scenario_given = $value$plusargs("lcw_scenario=%s", scenario);
    if (case_dir == "") begin
      $display("TEST FAILED: no case selected (LCW_CASE or +lcw_case=NAME)");
      $fatal(1, "no case");
    end
    load_case();
    if (!scenario_given && meta.scenario.len() > 0) scenario = meta.scenario;
    find_committed_tags();
    reset_shadow();
    wait_cycles(8 + $urandom_range(8));
    rst_n <= 1'b1;
    wait_cycles(2);
    case (scenario)
      "plain": run_case();
      "reset": scenario_reset();
      "reset_half": scenario_reset(1);
      "reset_prior": scenario_reset(0, 1);
      "flush_prior": scenario_flush_prior();
      "hold_prior": scenario_hold_prior();
      "flush_half": scenario_flush_half();
      "flush_output": scenario_flush_output();
      "flush_gap": scenario_flush_gap();
      "flush_channel": scenario_flush_channel();
      "flush_random": scenario_flush_random();
      "flush_edge": scenario_flush_edge();
      "flush_commit": scenario_flush_commit();
      "flush_at": scenario_flush_at();
      default: fail({"unknown scenario ", scenario});
    endcase
    u_score.rate_tag   = meta.rate_tag;
    u_score.rate_jobs  = meta.rate_jobs;
    u_score.rate_limit = meta.rate_limit;
    u_score.report(meta.measure_lat, meta.measure_rate, meta.measure_chlat, meta.measure_qr,
                   meta.measure_schedule);
`ifndef LCW_NETLIST
    u_gates.report();
`endif
`ifdef LCW_TWIN
    u_twin.report();
`endif
    final_checks();
    finish();
  end

`ifndef LCW_NETLIST
  // Flush edges between the packer and the controller
  flush_drops_write :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.flush |-> !u_dut.u_pack.wr_en)
  else fail("the packer wrote a group into the output buffer during a flush");

  flush_masks_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_dut.flush && u_dut.u_pack.o_grp_written |=> !u_dut.u_ctrl.o_job_done)
  else fail("a job retired on a write reported in a flush cycle");

  retire_before_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    !u_dut.flush && u_dut.u_pack.o_grp_written && u_dut.u_pack.o_grp_written_last |=>
      u_dut.u_ctrl.o_job_done)
  else fail("a job whose last group was written outside a flush did not retire");

  // Credits reload in every flush cycle, so the value of the last one counts
  int flush_credits;
  assign flush_credits = int'(u_dut.u_pack.o_buf_free) + int'(u_dut.u_pack.o_credit_return);

  flush_reloads_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_dut.flush |=> int'(u_dut.u_ctrl.credit_r) == $past(
      flush_credits
  ))
  else fail("credits after a flush cycle differ from the free entries and the return");
`endif

  // Prior source, placed after every older process so that their random seeds stay
  tb_top_source #(
      .DATA_W (128),
      .USER_W (9),
      .TAG_LSB(1)
  ) u_apr (
      .i_clk   (clk),
      .o_tvalid(apr_tvalid),
      .i_tready(apr_tready),
      .o_tdata (apr_tdata),
      .o_tuser (apr_tuser),
      .o_tlast (apr_tlast)
  );

  // Recorders of the flush scenarios. A new process or static initializer ahead of the others
  // changes their random seeds, so these stand last and their variables start without one.
  always @(posedge clk) begin
    if ((awvalid && awready) || (wvalid && wready)) write_cycle <= cycle;
    if (llr_tvalid && !llr_tvalid_q && first_present < 0) first_present <= cycle;
`ifndef LCW_NETLIST
    if (qr_watch && u_dut.u_qr.i_grp_valid && u_dut.u_qr.o_grp_ready) qr_takes.push_back(cycle);
`endif
    llr_tvalid_q <= llr_tvalid && rst_n;

    // Armed COMMIT queued at its last handshake
    if (!rst_n) begin
      commit_armed = 0;
      commit_aw = 0;
      commit_w = 0;
    end else begin
      if (awvalid && awready) begin
        commit_aw   = 1;
        commit_addr = awaddr;
      end
      if (wvalid && wready) begin
        commit_w    = 1;
        commit_data = wdata;
        commit_strb = wstrb;
      end
      if (commit_aw && commit_w) begin
        if (commit_armed && commit_addr[11:2] == ADDR_COMMIT[11:2] && commit_strb[0] &&
            commit_data[0]) begin
          queue_job(commit_job);
          commit_armed  = 0;
          commit_queued = 1;
        end
        commit_aw = 0;
        commit_w  = 0;
      end
    end
  end

endmodule
