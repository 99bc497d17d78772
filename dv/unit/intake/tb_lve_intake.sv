// Testbench for the fragment intake in both directions.
module tb_lve_intake;

  import lve_pkg::*;

  localparam int unsigned PERIOD = 10;
  localparam int unsigned TIMEOUT_CYCLES = 200000;

  logic       clk;
  logic       rst_n;
  logic [1:0] done;
  int         passed[2];
  int         failed[2];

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

  // DIRECTIONS
  tb_lve_intake_env #(
      .DIR(DIR_DS)
  ) u_ds (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  tb_lve_intake_env #(
      .DIR(DIR_US)
  ) u_us (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  // SUMMARY
  initial begin
    wait (&done);
    @(posedge clk);
    $display("%0d passed, %0d failed", passed[0] + passed[1], failed[0] + failed[1]);
    if (failed[0] + failed[1] != 0) begin
      $fatal(1, "intake test failed");
    end
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "time-out");
  end

endmodule
