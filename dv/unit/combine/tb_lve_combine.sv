// Testbench of the DS and US combine units.
module tb_lve_combine;

  localparam int PERIOD = 4;
  localparam int UNITS = 2;

  logic             clk;
  logic             rst_n;
  logic [UNITS-1:0] done;
  int               errors[UNITS];
  int               checks[UNITS];

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(PERIOD / 4) rst_n = 1'b1;
  end

  // UNITS
  lve_combine_check #(
      .DIR(lve_pkg::DIR_DS)
  ) u_downstream (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[0]),
      .errors_o(errors[0]),
      .checks_o(checks[0])
  );

  lve_combine_check #(
      .DIR(lve_pkg::DIR_US)
  ) u_upstream (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[1]),
      .errors_o(errors[1]),
      .checks_o(checks[1])
  );

  // SUMMARY
  initial begin
    int passed;
    int failed;
    wait (&done);
    @(posedge clk);
    passed = checks[0] + checks[1];
    failed = errors[0] + errors[1];
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "combine test failed");
    $finish;
  end

endmodule
