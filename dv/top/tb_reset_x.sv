// Start from unknown registers, leave reset with a request on every port, and check the control
// outputs on every cycle
module tb_reset_x;

  localparam real CLOCK_PERIOD = 2.5;
  localparam int RUN_CYCLES = 600;
  localparam int LLR_READY_PCT = 70;
  localparam int CH_BEATS = 3;
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] ADDR_ERR_STATUS = 12'h018;
  localparam logic [11:0] ADDR_COMMIT = 12'h070;
  localparam logic [31:0] ID_VALUE = 32'h4C43_5731;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [3:0] IRQ_ALL = 4'hF;
  localparam logic [3:0] IRQ_JOB_DONE_FREE = 4'h3;

  // The reset descriptor is a rank-1 QPSK job of one RE and tag 0, so it gives one beat
  localparam logic [15:0] LLR_KEEP = 16'h0003;
  localparam logic [26:0] LLR_USER = 27'h100_0000;

  logic clk;
  logic rst_n;
  logic test_en;
  int   cycle;
  int   errors;
  int   reset_cycles;
  bit   running;
  bit   reset_edge;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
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

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR: cycle %0d: %s", cycle, message);
  endfunction

  // Outputs, sampled between clock edges from the first reset edge on. After an edge that saw
  // reset low, which covers the cycle after reset ends, every port is closed.
  int llr_beats;
  int irq_cycles;
  bit apr_taken;

  localparam int OUTPUTS = 11;
  int unknown_in_reset[OUTPUTS];
  int unknown_after[OUTPUTS];
  int first_unknown[OUTPUTS];

  function automatic string output_name(int index);
    case (index)
      0: return "o_s_axil_awready";
      1: return "o_s_axil_wready";
      2: return "o_s_axil_arready";
      3: return "o_s_axil_bvalid";
      4: return "o_s_axil_rvalid";
      5: return "o_rx_tready";
      6: return "o_ch_tready";
      7: return "o_llr_tvalid";
      8: return "o_llr_tlast";
      9: return "o_irq";
      default: return "o_apr_tready";
    endcase
  endfunction

  always @(negedge clk) begin
    logic [OUTPUTS-1:0] control;
    if (running) begin
      control = {
        apr_tready,
        irq,
        llr_tlast,
        llr_tvalid,
        ch_tready,
        rx_tready,
        rvalid,
        bvalid,
        arready,
        wready,
        awready
      };
      for (int i = 0; i < OUTPUTS; i++) begin
        if ($isunknown(control[i])) begin
          if (unknown_in_reset[i] + unknown_after[i] == 0) first_unknown[i] = cycle;
          if (reset_edge) unknown_in_reset[i]++;
          else unknown_after[i]++;
        end
      end
      if (bvalid === 1'b1 && $isunknown(bresp)) fail("BRESP unknown");
      if (rvalid === 1'b1 && $isunknown({rresp, rdata})) fail("read response unknown");
      if (llr_tvalid === 1'b1 && $isunknown({llr_tkeep, llr_tuser, llr_tdata[15:0]}))
        fail("LLR beat unknown");

      // Closed ports and quiet outputs while in reset and in the cycle after it
      if (reset_edge &&
          (awready !== 1'b0 || wready !== 1'b0 || arready !== 1'b0 || rx_tready !== 1'b0 ||
           ch_tready !== 1'b0 || apr_tready !== 1'b0 || llr_tvalid !== 1'b0 || irq !== 1'b0 ||
           bvalid !== 1'b0 || rvalid !== 1'b0))
        fail("port open or output high in reset or in the cycle after it");
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    reset_edge <= !rst_n;
    if (rst_n && llr_tvalid === 1'b1 && llr_tready) begin
      llr_beats++;
      if (llr_tkeep !== LLR_KEEP || llr_tuser !== LLR_USER || llr_tlast !== 1'b1)
        fail($sformatf(
             "LLR beat TKEEP %h TUSER %h TLAST %b, expected %h %h 1",
             llr_tkeep,
             llr_tuser,
             llr_tlast,
             LLR_KEEP,
             LLR_USER
             ));
    end
    if (rst_n && irq === 1'b1) irq_cycles++;
  end

  // One RE of job 0 with its start and TLAST, held until taken
  task automatic send_re();
    @(negedge clk);
    rx_tdata  = {$urandom, $urandom, $urandom, $urandom};
    rx_tuser  = 9'h001;
    rx_tlast  = 1'b1;
    rx_tvalid = 1'b1;
    do @(posedge clk); while (rx_tready !== 1'b1);
    @(negedge clk);
    rx_tvalid = 1'b0;
  endtask

  // One channel group of job 0 with its start and end flags, beat by beat
  task automatic send_group();
    for (int beat = 0; beat < CH_BEATS; beat++) begin
      @(negedge clk);
      ch_tdata = '0;
      if (beat < CH_BEATS - 1) ch_tdata[127:0] = {$urandom, $urandom, $urandom, $urandom};
      else ch_tdata[21:0] = {6'd0, 16'h4000};
      ch_tuser  = {8'h00, 1'b1, beat == 0};
      ch_tlast  = beat == CH_BEATS - 1;
      ch_tvalid = 1'b1;
      do @(posedge clk); while (ch_tready !== 1'b1);
    end
    @(negedge clk);
    ch_tvalid = 1'b0;
  endtask

  // A prior beat without a start, which the job without priors leaves to be dropped silently
  task automatic send_stray_prior();
    @(negedge clk);
    apr_tdata  = {$urandom, $urandom, $urandom, $urandom};
    apr_tuser  = 9'h000;
    apr_tlast  = 1'b1;
    apr_tvalid = 1'b1;
    do @(posedge clk); while (apr_tready !== 1'b1);
    @(negedge clk);
    apr_tvalid = 1'b0;
    apr_taken  = 1;
  endtask

  task automatic expect_write(logic [11:0] addr, logic [31:0] data, bit now, string what);
    logic [1:0] resp;
    u_host.write_strobe(addr, data, 4'hF, now, resp);
    if (resp !== OKAY) fail($sformatf("%s: BRESP %b", what, resp));
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] mask, logic [31:0] value, bit now,
                             string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    u_host.read(addr, now, data, resp);
    if (resp !== OKAY || (data & mask) !== value)
      fail($sformatf("%s: read %h RRESP %b, expected %h under %h", what, data, resp, value, mask));
  endtask

  initial begin
    int test_en_value;
    rst_n   = 1'b0;
    test_en = 1'b0;
    if ($value$plusargs("lcw_test_en=%d", test_en_value)) test_en = test_en_value != 0;
    cycle = 0;
    errors = 0;
    running = 0;
    reset_edge = 1;
    llr_beats = 0;
    irq_cycles = 0;
    rx_tvalid = 1'b0;
    rx_tdata = '0;
    rx_tuser = '0;
    rx_tlast = 1'b0;
    ch_tvalid = 1'b0;
    ch_tdata = '0;
    ch_tuser = '0;
    ch_tlast = 1'b0;
    apr_tvalid = 1'b0;
    apr_tdata = '0;
    apr_tuser = '0;
    apr_tlast = 1'b0;
    apr_taken = 0;
    llr_tready = 1'b0;
    reset_cycles = $urandom_range(2, 4);
    $display("reset for %0d cycles, then %0d cycles checked, test enable %b", reset_cycles,
             RUN_CYCLES, test_en);

    // Outputs are checked from the first reset edge on
    @(posedge clk);
    running = 1;
    repeat (reset_cycles - 1) @(posedge clk);

    // Reset ends at this edge, and every port has a request in the next cycle
    rst_n <= 1'b1;
    fork
      expect_write(ADDR_COMMIT, 32'h1, 1, "commit in the first cycle after reset");
      expect_read(ADDR_ID, '1, ID_VALUE, 1, "ID in the first cycle after reset");
      send_re();
      send_group();
      send_stray_prior();
      begin
        @(negedge clk);
        llr_tready = 1'b1;
        @(negedge clk);
        while (running) begin
          llr_tready = $urandom_range(99) < LLR_READY_PCT;
          @(negedge clk);
        end
      end
      begin
        @(posedge clk);
        if (!(awvalid && wvalid && arvalid && rx_tvalid && ch_tvalid && apr_tvalid && llr_tready))
          fail("a port had no request in the first cycle after reset");
      end
      begin
        wait (u_host.writes_done > 0);
        expect_write(ADDR_IRQ_ENABLE, {28'h0, IRQ_ALL}, 0, "IRQ_ENABLE");
      end
      begin
        repeat (RUN_CYCLES) @(posedge clk);
        @(negedge clk);
        running = 0;
      end
    join_any
    wait (!running);

    // One job done, without errors, and the interrupt seen
    expect_read(ADDR_IRQ_STATUS, {28'h0, IRQ_ALL}, {28'h0, IRQ_JOB_DONE_FREE}, 0, "IRQ_STATUS");
    expect_read(ADDR_ERR_STATUS, '1, '0, 0, "ERR_STATUS");
    for (int i = 0; i < OUTPUTS; i++) begin
      if (unknown_in_reset[i] + unknown_after[i] > 0)
        fail($sformatf(
             "%s unknown on %0d cycles in reset and %0d after it, first at cycle %0d",
             output_name(
                 i
             ),
             unknown_in_reset[i],
             unknown_after[i],
             first_unknown[i]
             ));
    end
    if (!apr_taken) fail("the prior beat was never taken");
    if (llr_beats != 1) fail($sformatf("%0d LLR beats, expected 1", llr_beats));
    if (irq_cycles == 0) fail("o_irq never rose");
    if (u_host.stray_responses != 0) fail("response with no request");
    if (errors == 0) begin
      $display("TEST PASSED: outputs known for %0d cycles after a reset of %0d", RUN_CYCLES,
               reset_cycles);
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "test failed");
    end
  end

endmodule
