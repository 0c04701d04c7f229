// RAM and clock-gate wrappers in flop and macro builds
module tb_ram;

  localparam int CHECKS = 5;

  logic              clk;
  logic [CHECKS-1:0] done;
  int                checks[CHECKS];
  int                errors[CHECKS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Flop builds
  tb_ram_1r1w_check #(
      .DEPTH(16),
      .WIDTH(32)
  ) u_1r1w_flops (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_checks(checks[0]),
      .o_errors(errors[0])
  );

  tb_ram_1p_check #(
      .DEPTH(24),
      .WIDTH(40)
  ) u_1p_flops (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_checks(checks[1]),
      .o_errors(errors[1])
  );

  // Macro builds, one of them with partly used columns
  tb_ram_1r1w_check #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_1r1w_macro (
      .i_clk   (clk),
      .o_done  (done[2]),
      .o_checks(checks[2]),
      .o_errors(errors[2])
  );

  tb_ram_1p_check #(
      .DEPTH(40),
      .WIDTH(300)
  ) u_1p_macro (
      .i_clk   (clk),
      .o_done  (done[3]),
      .o_checks(checks[3]),
      .o_errors(errors[3])
  );

  tb_clock_gate_check u_clock_gate (
      .i_clk   (clk),
      .o_done  (done[4]),
      .o_checks(checks[4]),
      .o_errors(errors[4])
  );

  initial begin
    int total_errors;

    wait (&done);
    total_errors = 0;
    for (int check = 0; check < CHECKS; check++) begin
      total_errors += errors[check];
      if (checks[check] == 0) begin
        total_errors++;
        $display("check %0d compared nothing", check);
      end
    end
    if (total_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", total_errors);
      $fatal(1);
    end
  end

  initial begin
    #1ms;
    $display("TEST FAILED: time-out");
    $fatal(1);
  end

endmodule
