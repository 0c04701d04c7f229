// Counter-hypothesis unit against the reference model's cases
module tb_chyp;

  import lcw_pkg::*;

  localparam int LANES_W = $bits(lcw_lane_t) * SLOT_N;
  localparam int CASE_FILES = 3;
  localparam string CASE_NAME[CASE_FILES] = '{"r3", "ties", "random"};

  typedef struct {
    lcw_desc_t desc;
    lcw_sb_t sb;
    lcw_apr_t apr;
    logic [LANES_W-1:0] lanes;
    lcw_soft_t result;
    string name;
    int line;
  } re_case_t;

  typedef struct {
    longint   due;
    re_case_t re;
  } expect_t;

  logic clk;
  logic rst_n;
  lcw_desc_t [CTX_N-1:0] ctx;
  lcw_slot_t tap;
  lcw_sb_t sb;
  lcw_apr_t apr;
  lcw_lane_t [LANE_N-1:0] lane;
  lcw_sb_t sb_out;
  lcw_apr_t apr_out;
  lcw_soft_t soft_out;
  logic test_en;

  lcw_chyp u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_test_en(test_en),
      .i_ctx    (ctx),
      .i_tap    (tap),
      .i_sb     (sb),
      .i_apr    (apr),
      .i_lane   (lane),
      .o_sb     (sb_out),
      .o_apr    (apr_out),
      .o_soft   (soft_out)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  re_case_t cases[$];
  expect_t expected[$];
  longint cycle;
  int checks;
  int errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Case files
  task automatic load_cases(string dir);
    int fd;
    int count;
    int line;
    string text;
    re_case_t re;
    for (int file = 0; file < CASE_FILES; file++) begin
      fd = $fopen($sformatf("%s/%s.txt", dir, CASE_NAME[file]), "r");
      if (fd == 0) begin
        $display("TEST FAILED: no case file %s/%s.txt", dir, CASE_NAME[file]);
        $fatal(1);
      end
      line = 0;
      while ($fgets(
          text, fd
      ) > 0) begin
        if (text.len() <= 1 || text.getc(0) == "#") begin
          continue;
        end
        count = $sscanf(text, "%h %h %h %h %h", re.desc, re.sb, re.apr, re.lanes, re.result);
        if (count != 5) begin
          $display("TEST FAILED: %s line %0d does not parse", CASE_NAME[file], line + 1);
          $fatal(1);
        end
        line++;
        re.name = CASE_NAME[file];
        re.line = line;
        cases.push_back(re);
      end
      $fclose(fd);
      if (line == 0) begin
        $display("TEST FAILED: %s has no cases", CASE_NAME[file]);
        $fatal(1);
      end
      $display("%s: %0d cases", CASE_NAME[file], line);
    end
  endtask

  // One RE: tap, sideband and phase 0 now, phases 1 and 2 in the next cycles
  task automatic drive_re(re_case_t re, int slot);
    lcw_lane_t [SLOT_N-1:0] all;
    all = re.lanes;
    ctx[slot] = re.desc;
    tap = '0;
    tap.valid = 1'b1;
    tap.ctx = CTX_W'(slot);
    tap.re_index = RE_W'(re.line);
    sb = re.sb;
    // A job without priors must ignore whatever the prior input carries
    apr = (re.desc.apr || $urandom_range(1) == 0) ? re.apr : random_apr();
    expected.push_back('{due: cycle + longint'(LAT_CHYP), re: re});
    for (int phase = 0; phase < PHASE_N; phase++) begin
      for (int l = 0; l < LANE_N; l++) begin
        lane[l] = all[LANE_N*phase+l];
      end
      if (phase > 0) begin
        tap = '0;
        tap.ctx = CTX_W'($urandom());
        sb = random_sb();
        apr = random_apr();
      end
      @(negedge clk);
    end
  endtask

  task automatic idle_slot();
    tap = '0;
    tap.ctx = CTX_W'($urandom());
    sb = random_sb();
    apr = random_apr();
    for (int phase = 0; phase < PHASE_N; phase++) begin
      for (int l = 0; l < LANE_N; l++) begin
        lane[l] = random_lane();
      end
      @(negedge clk);
    end
  endtask

  function automatic lcw_sb_t random_sb();
    logic [$bits(lcw_sb_t)-1:0] bits;
    for (int b = 0; b < $bits(lcw_sb_t); b++) begin
      bits[b] = 1'($urandom());
    end
    return bits;
  endfunction

  function automatic lcw_apr_t random_apr();
    logic [$bits(lcw_apr_t)-1:0] bits;
    for (int b = 0; b < $bits(lcw_apr_t); b++) begin
      bits[b] = 1'($urandom());
    end
    return bits;
  endfunction

  function automatic lcw_lane_t random_lane();
    logic [$bits(lcw_lane_t)-1:0] bits;
    for (int b = 0; b < $bits(lcw_lane_t); b++) begin
      bits[b] = 1'($urandom());
    end
    return bits;
  endfunction

  // Gray label c_i of a PAM value, for the intent check of the directed case
  function automatic bit label_bit(lcw_mod_e mod, int value, int i);
    int half;
    int magnitude;
    if (i == 0) begin
      return value < 0;
    end
    magnitude = (value < 0) ? -value : value;
    for (int level = 1; level <= i; level++) begin
      half = 1 << (int'(mod) + 1 - level);
      if (level == i) begin
        return magnitude > half;
      end
      magnitude = (magnitude > half) ? magnitude - half : half - magnitude;
    end
    return 0;
  endfunction

  // The R3 case must decide on a flip path, so some decided bit differs from M
  task automatic check_flip_decision(re_case_t re);
    lcw_lane_t [SLOT_N-1:0] all;
    int best;
    int differs;
    all  = re.lanes;
    best = -1;
    for (int slot = 0; slot < SLOT_N; slot++) begin
      if (all[slot].valid && (best < 0 || all[slot].metric < all[best].metric)) begin
        best = slot;
      end
    end
    differs = 0;
    for (int k = 0; k < POS_N; k++) begin
      for (int b = 0; b < BIT_N; b++) begin
        if (re.result.valid[k][b] && re.result.dec[k][b] != label_bit(
                re.sb.mods[k], int'(all[best].sym[k][b%2]), b / 2
            )) begin
          differs++;
        end
      end
    end
    if (best < 0 || differs == 0) begin
      $display("TEST FAILED: %s line %0d decides on the list minimum", re.name, re.line);
      $fatal(1);
    end
  endtask

  // Output check, every sent bit and the sideband fields read downstream
  function automatic lcw_sb_t kept(lcw_sb_t full);
    lcw_sb_t result;
    result = '0;
    result.z[1:0] = full.z[1:0];
    result.r_diag[1:0] = full.r_diag[1:0];
    result.r_off[off_index(0, 1)] = full.r_off[off_index(0, 1)];
    result.layer = full.layer;
    result.mods = full.mods;
    result.gsh = full.gsh;
    result.pshift = full.pshift;
    result.nvi_m = full.nvi_m;
    result.nvi_e = full.nvi_e;
    return result;
  endfunction

  task automatic check_output(expect_t exp);
    int bad;
    bad = 0;
    checks++;
    if (soft_out.valid !== exp.re.result.valid) begin
      bad++;
      $display("%s line %0d: valid %h, expected %h", exp.re.name, exp.re.line, soft_out.valid,
               exp.re.result.valid);
    end
    for (int k = 0; k < POS_N; k++) begin
      for (int b = 0; b < BIT_N; b++) begin
        if (exp.re.result.valid[k][b] &&
            (soft_out.dec[k][b] !== exp.re.result.dec[k][b] ||
             soft_out.delta[k][b] !== exp.re.result.delta[k][b])) begin
          bad++;
          $display("%s line %0d: position %0d bit %0d dec %b delta %0d, expected %b %0d",
                   exp.re.name, exp.re.line, k, b, soft_out.dec[k][b], soft_out.delta[k][b],
                   exp.re.result.dec[k][b], exp.re.result.delta[k][b]);
        end
      end
    end
    if (sb_out !== kept(exp.re.sb)) begin
      bad++;
      $display("%s line %0d: sideband differs", exp.re.name, exp.re.line);
    end
    if (apr_out !== (exp.re.desc.apr ? exp.re.apr : '0)) begin
      bad++;
      $display("%s line %0d: priors differ", exp.re.name, exp.re.line);
    end
    if (bad != 0) begin
      errors++;
    end
  endtask

  always @(negedge clk) begin
    if (expected.size() != 0 && expected[0].due == cycle) begin
      check_output(expected.pop_front());
    end
  end

  // Traffic
  task automatic run_cases(int first, int last, int gap_percent);
    int slot;
    slot = 0;
    for (int index = first; index < last; index++) begin
      while ($urandom_range(
          99
      ) < gap_percent) begin
        idle_slot();
      end
      drive_re(cases[index], slot);
      slot = (slot + 1) % CTX_N;
    end
  endtask

  task automatic drain();
    repeat (LAT_CHYP / PHASE_N + 2) begin
      idle_slot();
    end
  endtask

  initial begin
    string dir;
    int half;

    cycle = 0;
    checks = 0;
    errors = 0;
    rst_n = 1'b0;
    ctx = '0;
    tap = '0;
    sb = '0;
    apr = '0;
    lane = '0;
    test_en = 1'b0;
    if (!$value$plusargs("cases=%s", dir)) begin
      dir = "dv/tests/cases/chyp";
    end
    load_cases(dir);
    foreach (cases[index]) begin
      if (cases[index].name == "r3") begin
        check_flip_decision(cases[index]);
      end
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Every RE back to back, then again with gaps
    run_cases(0, cases.size(), 0);
    drain();
    run_cases(0, cases.size(), 30);
    drain();

    // Reset in the middle of traffic drops the REs in flight
    half = cases.size() / 2;
    run_cases(0, half, 10);
    repeat (7) @(negedge clk);
    rst_n = 1'b0;
    tap   = '0;
    expected.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_cases(half, cases.size(), 10);
    drain();

    // The test enable opens every clock gate and changes no result
    test_en = 1'b1;
    run_cases(0, cases.size(), 10);
    drain();
    test_en = 1'b0;

    if (expected.size() != 0) begin
      errors++;
      $display("%0d REs never checked", expected.size());
    end
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: %0d REs", checks);
      $finish;
    end else begin
      $display("TEST FAILED: %0d of %0d REs wrong", errors, checks);
      $fatal(1);
    end
  end

  initial begin
    #50ms;
    $display("TEST FAILED: time-out");
    $fatal(1);
  end

`ifndef SYNTHESIS
  rank2 :
  cover property (@(posedge clk) rst_n && tap.valid && ctx[tap.ctx].rank_m1 == 2'd1);
  rank3 :
  cover property (@(posedge clk) rst_n && tap.valid && ctx[tap.ctx].rank_m1 == 2'd2);
  rank4 :
  cover property (@(posedge clk) rst_n && tap.valid && ctx[tap.ctx].rank_m1 == 2'd3);
  qam256_on_top :
  cover property (@(posedge clk) rst_n && tap.valid && sb.mods[0] == MOD_QAM256);
  qam1024_on_top :
  cover property (@(posedge clk) rst_n && tap.valid &&
      sb.mods[ctx[tap.ctx].rank_m1] == MOD_QAM1024);
  prior_job :
  cover property (@(posedge clk) rst_n && tap.valid && ctx[tap.ctx].apr);
  prior_job_test_en :
  cover property (@(posedge clk) rst_n && tap.valid && ctx[tap.ctx].apr && test_en);
  qam1024_below :
  cover property (@(posedge clk) rst_n && tap.valid && ctx[tap.ctx].rank_m1 != 2'd0 &&
      sb.mods[0] == MOD_QAM1024);
`endif

endmodule
