// Second block with the test enable low, on the same inputs, compared cycle by cycle
module tb_top_twin (
    input logic         i_clk,
    input logic         i_rst_n,
    input int           i_cycle,
    // Inputs of both blocks
    input logic         i_awvalid,
    input logic [ 11:0] i_awaddr,
    input logic         i_wvalid,
    input logic [ 31:0] i_wdata,
    input logic [  3:0] i_wstrb,
    input logic         i_bready,
    input logic         i_arvalid,
    input logic [ 11:0] i_araddr,
    input logic         i_rready,
    input logic         i_rx_tvalid,
    input logic [127:0] i_rx_tdata,
    input logic [  8:0] i_rx_tuser,
    input logic         i_rx_tlast,
    input logic         i_ch_tvalid,
    input logic [255:0] i_ch_tdata,
    input logic [  9:0] i_ch_tuser,
    input logic         i_ch_tlast,
    input logic         i_apr_tvalid,
    input logic [127:0] i_apr_tdata,
    input logic [  8:0] i_apr_tuser,
    input logic         i_apr_tlast,
    input logic         i_llr_tready,
    // Outputs of the block under test
    input logic         i_awready,
    input logic         i_wready,
    input logic         i_bvalid,
    input logic [  1:0] i_bresp,
    input logic         i_arready,
    input logic         i_rvalid,
    input logic [ 31:0] i_rdata,
    input logic [  1:0] i_rresp,
    input logic         i_rx_tready,
    input logic         i_ch_tready,
    input logic         i_apr_tready,
    input logic         i_llr_tvalid,
    input logic [127:0] i_llr_tdata,
    input logic [ 15:0] i_llr_tkeep,
    input logic [ 26:0] i_llr_tuser,
    input logic         i_llr_tlast,
    input logic         i_irq
);

  localparam int ERROR_LIMIT = 20;

  int errors;
  int compared;
  int first_cycle;
  bit started;

  logic awready;
  logic wready;
  logic bvalid;
  logic [1:0] bresp;
  logic arready;
  logic rvalid;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rx_tready;
  logic ch_tready;
  logic apr_tready;
  logic llr_tvalid;
  logic [127:0] llr_tdata;
  logic [15:0] llr_tkeep;
  logic [26:0] llr_tuser;
  logic llr_tlast;
  logic irq;

  lcw_top_mimo u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_test_en       (1'b0),
      .i_s_axil_awvalid(i_awvalid),
      .o_s_axil_awready(awready),
      .i_s_axil_awaddr (i_awaddr),
      .i_s_axil_wvalid (i_wvalid),
      .o_s_axil_wready (wready),
      .i_s_axil_wdata  (i_wdata),
      .i_s_axil_wstrb  (i_wstrb),
      .o_s_axil_bvalid (bvalid),
      .i_s_axil_bready (i_bready),
      .o_s_axil_bresp  (bresp),
      .i_s_axil_arvalid(i_arvalid),
      .o_s_axil_arready(arready),
      .i_s_axil_araddr (i_araddr),
      .o_s_axil_rvalid (rvalid),
      .i_s_axil_rready (i_rready),
      .o_s_axil_rdata  (rdata),
      .o_s_axil_rresp  (rresp),
      .i_rx_tvalid     (i_rx_tvalid),
      .o_rx_tready     (rx_tready),
      .i_rx_tdata      (i_rx_tdata),
      .i_rx_tuser      (i_rx_tuser),
      .i_rx_tlast      (i_rx_tlast),
      .i_ch_tvalid     (i_ch_tvalid),
      .o_ch_tready     (ch_tready),
      .i_ch_tdata      (i_ch_tdata),
      .i_ch_tuser      (i_ch_tuser),
      .i_ch_tlast      (i_ch_tlast),
      .i_apr_tvalid    (i_apr_tvalid),
      .o_apr_tready    (apr_tready),
      .i_apr_tdata     (i_apr_tdata),
      .i_apr_tuser     (i_apr_tuser),
      .i_apr_tlast     (i_apr_tlast),
      .o_llr_tvalid    (llr_tvalid),
      .i_llr_tready    (i_llr_tready),
      .o_llr_tdata     (llr_tdata),
      .o_llr_tkeep     (llr_tkeep),
      .o_llr_tuser     (llr_tuser),
      .o_llr_tlast     (llr_tlast),
      .o_irq           (irq)
  );

  function automatic void differ(string name, logic [127:0] seen, logic [127:0] expected);
    errors++;
    if (first_cycle < 0) first_cycle = i_cycle;
    if (errors <= ERROR_LIMIT)
      $display(
          "ERROR: cycle %0d: twin: %s is %h, %h with the test enable low",
          i_cycle,
          name,
          seen,
          expected
      );
  endfunction

  // Compared between the edges from the first reset edge on. A payload counts only with its
  // valid high, because registers without reset start from different values in each block.
  always @(posedge i_clk) started <= 1'b1;

  always @(negedge i_clk) begin
    if (started) begin
      compared++;
      if (i_awready !== awready) differ("o_s_axil_awready", 128'(i_awready), 128'(awready));
      if (i_wready !== wready) differ("o_s_axil_wready", 128'(i_wready), 128'(wready));
      if (i_arready !== arready) differ("o_s_axil_arready", 128'(i_arready), 128'(arready));
      if (i_bvalid !== bvalid) differ("o_s_axil_bvalid", 128'(i_bvalid), 128'(bvalid));
      if (i_rvalid !== rvalid) differ("o_s_axil_rvalid", 128'(i_rvalid), 128'(rvalid));
      if (i_rx_tready !== rx_tready) differ("o_rx_tready", 128'(i_rx_tready), 128'(rx_tready));
      if (i_ch_tready !== ch_tready) differ("o_ch_tready", 128'(i_ch_tready), 128'(ch_tready));
      if (i_apr_tready !== apr_tready) differ("o_apr_tready", 128'(i_apr_tready), 128'(apr_tready));
      if (i_llr_tvalid !== llr_tvalid) differ("o_llr_tvalid", 128'(i_llr_tvalid), 128'(llr_tvalid));
      if (i_irq !== irq) differ("o_irq", 128'(i_irq), 128'(irq));

      if (i_bvalid === 1'b1 && i_bresp !== bresp)
        differ("o_s_axil_bresp", 128'(i_bresp), 128'(bresp));
      if (i_rvalid === 1'b1 && i_rdata !== rdata)
        differ("o_s_axil_rdata", 128'(i_rdata), 128'(rdata));
      if (i_rvalid === 1'b1 && i_rresp !== rresp)
        differ("o_s_axil_rresp", 128'(i_rresp), 128'(rresp));
      if (i_llr_tvalid === 1'b1) begin
        if (i_llr_tdata !== llr_tdata) differ("o_llr_tdata", i_llr_tdata, llr_tdata);
        if (i_llr_tkeep !== llr_tkeep) differ("o_llr_tkeep", 128'(i_llr_tkeep), 128'(llr_tkeep));
        if (i_llr_tuser !== llr_tuser) differ("o_llr_tuser", 128'(i_llr_tuser), 128'(llr_tuser));
        if (i_llr_tlast !== llr_tlast) differ("o_llr_tlast", 128'(i_llr_tlast), 128'(llr_tlast));
      end
    end
  end

  function automatic void report();
    $display("MEASURE twin_cycles=%0d", compared);
    if (compared == 0) begin
      errors++;
      $display("ERROR: twin: no cycle compared");
    end
    if (errors > 0)
      $display("ERROR: twin: %0d differences, the first at cycle %0d", errors, first_cycle);
  endfunction

  initial begin
    errors = 0;
    compared = 0;
    first_cycle = -1;
  end

endmodule
