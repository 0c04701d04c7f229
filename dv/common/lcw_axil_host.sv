// AXI4-Lite host: one queue per request channel, random gaps and random BREADY and RREADY.
// Requests are presented on the falling edge and handshakes and responses sampled on the rising
// edge, so that every caller sees the same cycle whatever its own process order. A rising edge
// with reset low drops every request and response in flight, but keeps requests queued in that
// same time step, so that a caller can queue a request for the first cycle after reset.
module lcw_axil_host #(
    parameter int ADDR_W = 12,
    parameter int DATA_W = 32
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    output logic                  o_awvalid,
    input  logic                  i_awready,
    output logic [    ADDR_W-1:0] o_awaddr,
    output logic                  o_wvalid,
    input  logic                  i_wready,
    output logic [    DATA_W-1:0] o_wdata,
    output logic [(DATA_W/8)-1:0] o_wstrb,
    input  logic                  i_bvalid,
    output logic                  o_bready,
    input  logic [           1:0] i_bresp,
    output logic                  o_arvalid,
    input  logic                  i_arready,
    output logic [    ADDR_W-1:0] o_araddr,
    input  logic                  i_rvalid,
    output logic                  o_rready,
    input  logic [    DATA_W-1:0] i_rdata,
    input  logic [           1:0] i_rresp
);

  localparam int STRB_W = DATA_W / 8;
  localparam int RANDOM_GAP = -1;
  localparam int GAP_LIMIT = 1000;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    int gap;
    time queued;
  } addr_request_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    int gap;
    time queued;
  } data_request_t;

  // Settings, which a caller may change at any time. They are set in their declarations, so
  // that a caller's own setting at time 0 wins.
  int valid_pct = 60;
  int bready_pct = 60;
  int rready_pct = 60;
  bit abort = 0;

  // Requests not yet presented, and the ones on the bus
  addr_request_t aw_queue[$];
  data_request_t w_queue[$];
  addr_request_t ar_queue[$];
  bit aw_taken;
  bit w_taken;
  bit ar_taken;

  // Requests by number, and their responses, in order; a dropped one reads back unknown
  int writes_issued;
  int reads_issued;
  int writes_done;
  int reads_done;
  int stray_responses;
  logic [1:0] write_resp[int];
  logic [DATA_W+1:0] read_resp[int];
  time write_queued[int];
  time read_queued[int];

  initial begin
    aw_taken = 0;
    w_taken = 0;
    ar_taken = 0;
    writes_issued = 0;
    reads_issued = 0;
    writes_done = 0;
    reads_done = 0;
    stray_responses = 0;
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

  // Cycles before a request is presented, drawn at valid_pct per cycle for a random gap
  function automatic int draw_gap(int gap);
    int cycles;
    if (gap != RANDOM_GAP) return gap;
    cycles = 0;
    while (cycles < GAP_LIMIT && $urandom_range(99) >= valid_pct) cycles++;
    return cycles;
  endfunction

  // Queue a write and a read; a gap of -1 is random. Both return the request's number.
  function automatic int write_nb(logic [ADDR_W-1:0] addr, logic [DATA_W-1:0] data,
                                  logic [STRB_W-1:0] strb, int addr_gap, int data_gap);
    aw_queue.push_back('{addr: addr, gap: draw_gap(addr_gap), queued: $time});
    w_queue.push_back('{data: data, strb: strb, gap: draw_gap(data_gap), queued: $time});
    write_queued[writes_issued] = $time;
    return writes_issued++;
  endfunction

  function automatic int read_nb(logic [ADDR_W-1:0] addr, int gap);
    ar_queue.push_back('{addr: addr, gap: draw_gap(gap), queued: $time});
    read_queued[reads_issued] = $time;
    return reads_issued++;
  endfunction

  task automatic wait_write(int id, output logic [1:0] resp);
    wait (writes_done > id);
    resp = write_resp[id];
  endtask

  task automatic wait_read(int id, output logic [DATA_W-1:0] data, output logic [1:0] resp);
    wait (reads_done > id);
    {resp, data} = read_resp[id];
  endtask

  // Blocking forms; now presents in the next cycle, else after a random gap
  task automatic write_strobe(logic [ADDR_W-1:0] addr, logic [DATA_W-1:0] data,
                              logic [STRB_W-1:0] strb, bit now, output logic [1:0] resp);
    int id;
    resp = 2'bxx;
    if (abort) return;
    id = write_nb(addr, data, strb, now ? 0 : RANDOM_GAP, now ? 0 : RANDOM_GAP);
    wait_write(id, resp);
  endtask

  task automatic write(logic [ADDR_W-1:0] addr, logic [DATA_W-1:0] data, output logic [1:0] resp);
    write_strobe(addr, data, '1, 0, resp);
  endtask

  task automatic read(logic [ADDR_W-1:0] addr, bit now, output logic [DATA_W-1:0] data,
                      output logic [1:0] resp);
    int id;
    data = 'x;
    resp = 2'bxx;
    if (abort) return;
    id = read_nb(addr, now ? 0 : RANDOM_GAP);
    wait_read(id, data, resp);
  endtask

  task automatic wait_idle();
    wait (writes_done == writes_issued && reads_done == reads_issued);
  endtask

  // Requests queued before the given time, and every answer they were waiting for, are dropped
  function automatic void drop_before(time limit);
    while (aw_queue.size() > 0 && aw_queue[0].queued < limit) void'(aw_queue.pop_front());
    while (w_queue.size() > 0 && w_queue[0].queued < limit) void'(w_queue.pop_front());
    while (ar_queue.size() > 0 && ar_queue[0].queued < limit) void'(ar_queue.pop_front());
    while (writes_done < writes_issued && write_queued[writes_done] < limit) begin
      write_resp[writes_done++] = 2'bxx;
    end
    while (reads_done < reads_issued && read_queued[reads_done] < limit) begin
      read_resp[reads_done++] = 'x;
    end
    aw_taken = 1'b1;
    w_taken  = 1'b1;
    ar_taken = 1'b1;
  endfunction

  // Drop everything at once, for a reset under traffic
  function automatic void drop();
    drop_before($time + 1);
  endfunction

  // Handshakes and responses
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_before($time);
    end else begin
      if (o_awvalid && i_awready) aw_taken = 1'b1;
      if (o_wvalid && i_wready) w_taken = 1'b1;
      if (o_arvalid && i_arready) ar_taken = 1'b1;
      if (i_bvalid && o_bready) begin
        if (writes_done < writes_issued) write_resp[writes_done++] = i_bresp;
        else stray_responses++;
      end
      if (i_rvalid && o_rready) begin
        if (reads_done < reads_issued) read_resp[reads_done++] = {i_rresp, i_rdata};
        else stray_responses++;
      end
    end
  end

  // Write address
  always @(negedge i_clk) begin
    if (aw_taken) begin
      o_awvalid = 1'b0;
      o_awaddr  = ADDR_W'($urandom);
      aw_taken  = 1'b0;
    end
    if (i_rst_n && !o_awvalid && aw_queue.size() > 0) begin
      if (aw_queue[0].gap > 0) begin
        aw_queue[0].gap--;
      end else begin
        o_awaddr  = aw_queue[0].addr;
        o_awvalid = 1'b1;
        void'(aw_queue.pop_front());
      end
    end
  end

  // Write data
  always @(negedge i_clk) begin
    if (w_taken) begin
      o_wvalid = 1'b0;
      o_wdata  = DATA_W'($urandom);
      w_taken  = 1'b0;
    end
    if (i_rst_n && !o_wvalid && w_queue.size() > 0) begin
      if (w_queue[0].gap > 0) begin
        w_queue[0].gap--;
      end else begin
        o_wdata  = w_queue[0].data;
        o_wstrb  = w_queue[0].strb;
        o_wvalid = 1'b1;
        void'(w_queue.pop_front());
      end
    end
  end

  // Read address
  always @(negedge i_clk) begin
    if (ar_taken) begin
      o_arvalid = 1'b0;
      o_araddr  = ADDR_W'($urandom);
      ar_taken  = 1'b0;
    end
    if (i_rst_n && !o_arvalid && ar_queue.size() > 0) begin
      if (ar_queue[0].gap > 0) begin
        ar_queue[0].gap--;
      end else begin
        o_araddr  = ar_queue[0].addr;
        o_arvalid = 1'b1;
        void'(ar_queue.pop_front());
      end
    end
  end

  // Response ready, random on every cycle
  always @(negedge i_clk) begin
    o_bready = $urandom_range(99) < bready_pct;
    o_rready = $urandom_range(99) < rready_pct;
  end

endmodule
