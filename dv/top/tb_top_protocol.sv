// Handshake rules of the five ports, through reset and flush
module tb_top_protocol (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_awvalid,
    input logic         i_awready,
    input logic [ 11:0] i_awaddr,
    input logic         i_wvalid,
    input logic         i_wready,
    input logic [ 31:0] i_wdata,
    input logic [  3:0] i_wstrb,
    input logic         i_bvalid,
    input logic         i_bready,
    input logic [  1:0] i_bresp,
    input logic         i_arvalid,
    input logic         i_arready,
    input logic         i_rvalid,
    input logic         i_rready,
    input logic [ 31:0] i_rdata,
    input logic [  1:0] i_rresp,
    input logic         i_rx_tvalid,
    input logic         i_rx_tready,
    input logic [127:0] i_rx_tdata,
    input logic [  8:0] i_rx_tuser,
    input logic         i_rx_tlast,
    input logic         i_ch_tvalid,
    input logic         i_ch_tready,
    input logic [255:0] i_ch_tdata,
    input logic [  9:0] i_ch_tuser,
    input logic         i_ch_tlast,
    input logic         i_apr_tvalid,
    input logic         i_apr_tready,
    input logic [127:0] i_apr_tdata,
    input logic [  8:0] i_apr_tuser,
    input logic         i_apr_tlast,
    input logic         i_llr_tvalid,
    input logic         i_llr_tready,
    input logic [127:0] i_llr_tdata,
    input logic [ 15:0] i_llr_tkeep,
    input logic [ 26:0] i_llr_tuser,
    input logic         i_llr_tlast,
    input logic         i_irq
);

  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam int FLUSH_LEN = 8;

  int errors;
  bit started;
  logic rst_n_q;
  logic [11:0] write_addr[$];
  logic [31:0] write_data[$];
  int writes_open;
  int reads_open;
  int flush_age;

  initial begin
    errors = 0;
    started = 0;
    rst_n_q = 1'b0;
    writes_open = 0;
    reads_open = 0;
    flush_age = -1;
  end

  logic aw_hs;
  logic w_hs;
  logic ar_hs;
  logic b_hs;
  logic r_hs;
  logic rx_hs;
  logic ch_hs;
  logic apr_hs;
  assign aw_hs  = i_awvalid && i_awready;
  assign w_hs   = i_wvalid && i_wready;
  assign ar_hs  = i_arvalid && i_arready;
  assign b_hs   = i_bvalid && i_bready;
  assign r_hs   = i_rvalid && i_rready;
  assign rx_hs  = i_rx_tvalid && i_rx_tready;
  assign ch_hs  = i_ch_tvalid && i_ch_tready;
  assign apr_hs = i_apr_tvalid && i_apr_tready;

  function automatic void fail(string message);
    errors++;
    $display("ERROR: %t: %s", $time, message);
  endfunction

  // Reset, response counts and the flush window
  always @(posedge i_clk) begin
    if (started && !rst_n_q) begin
      if (aw_hs || w_hs || ar_hs || rx_hs || ch_hs || apr_hs)
        fail("a port accepted a transfer in reset or in the cycle after it");
      if (i_llr_tvalid || i_irq || i_bvalid || i_rvalid)
        fail("an output is active in reset or in the cycle after it");
    end
    if (!i_rst_n) begin
      write_addr.delete();
      write_data.delete();
      writes_open = 0;
      reads_open  = 0;
      flush_age   = -1;
    end else begin
      if (b_hs) begin
        if (writes_open == 0) fail("write response without a write");
        else writes_open--;
      end
      if (r_hs) begin
        if (reads_open == 0) fail("read data without a read");
        else reads_open--;
      end
      if (flush_age >= 0) flush_age++;
      if (flush_age >= 1 && flush_age <= FLUSH_LEN) begin
        if (aw_hs || w_hs || ar_hs || rx_hs || ch_hs || apr_hs)
          fail($sformatf("a port accepted a transfer %0d cycles into a flush", flush_age));
      end
      if (aw_hs) write_addr.push_back(i_awaddr);
      if (w_hs) write_data.push_back(i_wstrb[0] ? i_wdata : 32'h0);
      if (ar_hs) reads_open++;
      while (write_addr.size() > 0 && write_data.size() > 0) begin
        if (write_addr[0] == ADDR_CTRL && write_data[0][0] && (flush_age < 0 || flush_age > FLUSH_LEN))
          flush_age = 0;
        void'(write_addr.pop_front());
        void'(write_data.pop_front());
        writes_open++;
      end
    end
    rst_n_q <= i_rst_n;
    started = 1;
  end

`ifndef SYNTHESIS
  // A presented beat or request holds until taken
  rx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_rx_tvalid && !i_rx_tready |=> i_rx_tvalid && $stable(
      {i_rx_tdata, i_rx_tuser, i_rx_tlast}
  ))
  else fail("RX beat changed before it was taken");

  ch_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_ch_tvalid && !i_ch_tready |=> i_ch_tvalid && $stable(
      {i_ch_tdata, i_ch_tuser, i_ch_tlast}
  ))
  else fail("channel beat changed before it was taken");

  apr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_apr_tvalid && !i_apr_tready |=> i_apr_tvalid && $stable(
      {i_apr_tdata, i_apr_tuser, i_apr_tlast}
  ))
  else fail("prior beat changed before it was taken");

  llr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_llr_tvalid && !i_llr_tready |=> i_llr_tvalid &&
      $stable(
      {i_llr_tdata, i_llr_tkeep, i_llr_tuser, i_llr_tlast}
  ))
  else fail("LLR beat changed or dropped before it was taken");

  aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_awvalid && !i_awready |=> i_awvalid && $stable(
      i_awaddr
  ))
  else fail("write address changed before it was taken");

  w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_wvalid && !i_wready |=> i_wvalid && $stable(
      {i_wdata, i_wstrb}
  ))
  else fail("write data changed before it was taken");

  b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_bvalid && !i_bready |=> i_bvalid && $stable(
      i_bresp
  ))
  else fail("write response changed or dropped before it was taken");

  r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_rvalid && !i_rready |=> i_rvalid && $stable(
      {i_rdata, i_rresp}
  ))
  else fail("read data changed or dropped before it was taken");

  // Input rates: the channel input takes at most one beat every two cycles, and the RX input,
  // which takes an eight-antenna RE's first beat outside the admission cycle, at most two
  // beats in any three cycles
  ch_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ch_hs |=> !ch_hs)
  else fail("channel beats taken in two cycles in a row");

  rx_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_hs ##1 rx_hs |=> !rx_hs)
  else fail("RX beats taken in three cycles in a row");

  // Known values on every output
  outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        i_awready,
        i_wready,
        i_arready,
        i_bvalid,
        i_rvalid,
        i_rx_tready,
        i_ch_tready,
        i_llr_tvalid,
        i_irq
      }
  ))
  else fail("an output is unknown");

  llr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_llr_tvalid |-> !$isunknown(
      {i_llr_tkeep, i_llr_tuser, i_llr_tlast}
  ))
  else fail("an LLR beat is unknown");
`endif

endmodule
