// AXI4-Lite host with random timing on every channel
module tb_top_host (
    input  logic        i_clk,
    output logic        o_awvalid,
    input  logic        i_awready,
    output logic [11:0] o_awaddr,
    output logic        o_wvalid,
    input  logic        i_wready,
    output logic [31:0] o_wdata,
    output logic [ 3:0] o_wstrb,
    input  logic        i_bvalid,
    output logic        o_bready,
    input  logic [ 1:0] i_bresp,
    output logic        o_arvalid,
    input  logic        i_arready,
    output logic [11:0] o_araddr,
    input  logic        i_rvalid,
    output logic        o_rready,
    input  logic [31:0] i_rdata,
    input  logic [ 1:0] i_rresp
);

  int valid_pct;
  bit abort;

  initial begin
    valid_pct = 60;
    abort = 0;
    o_awvalid = 1'b0;
    o_awaddr = '0;
    o_wvalid = 1'b0;
    o_wdata = '0;
    o_wstrb = '0;
    o_bready = 1'b0;
    o_arvalid = 1'b0;
    o_araddr = '0;
    o_rready = 1'b0;
  end

  // Random wait before a channel presents, none when now is set
  task automatic delay(bit now);
    if (!now) begin
      while ($urandom_range(99) >= valid_pct) @(posedge i_clk);
    end
  endtask

  // Each channel's handshake, given up on abort
  task automatic address_write(logic [11:0] addr, bit now);
    delay(now);
    o_awvalid <= 1'b1;
    o_awaddr  <= addr;
    do @(posedge i_clk); while (!(i_awready || abort));
    o_awvalid <= 1'b0;
    o_awaddr  <= 12'($urandom);
  endtask

  task automatic data_write(logic [31:0] data, logic [3:0] strb, bit now);
    delay(now);
    o_wvalid <= 1'b1;
    o_wdata  <= data;
    o_wstrb  <= strb;
    do @(posedge i_clk); while (!(i_wready || abort));
    o_wvalid <= 1'b0;
    o_wdata  <= $urandom;
  endtask

  task automatic write_strobe(logic [11:0] addr, logic [31:0] data, logic [3:0] strb, bit now,
                              output logic [1:0] resp);
    fork
      address_write(addr, now);
      data_write(data, strb, now);
    join
    resp = 2'bxx;
    if (abort) return;
    do begin
      o_bready <= $urandom_range(99) < valid_pct;
      @(posedge i_clk);
    end while (!(i_bvalid && o_bready) && !abort);
    resp = i_bresp;
    o_bready <= 1'b0;
  endtask

  task automatic write(logic [11:0] addr, logic [31:0] data, output logic [1:0] resp);
    write_strobe(addr, data, 4'hF, 0, resp);
  endtask

  task automatic read(logic [11:0] addr, bit now, output logic [31:0] data,
                      output logic [1:0] resp);
    delay(now);
    o_arvalid <= 1'b1;
    o_araddr  <= addr;
    do @(posedge i_clk); while (!(i_arready || abort));
    o_arvalid <= 1'b0;
    o_araddr  <= 12'($urandom);
    data = 'x;
    resp = 2'bxx;
    if (abort) return;
    do begin
      o_rready <= $urandom_range(99) < valid_pct;
      @(posedge i_clk);
    end while (!(i_rvalid && o_rready) && !abort);
    data = i_rdata;
    resp = i_rresp;
    o_rready <= 1'b0;
  endtask

  // Drop every channel at once, for a reset under traffic
  function automatic void drop();
    o_awvalid <= 1'b0;
    o_wvalid  <= 1'b0;
    o_bready  <= 1'b0;
    o_arvalid <= 1'b0;
    o_rready  <= 1'b0;
  endfunction

endmodule
