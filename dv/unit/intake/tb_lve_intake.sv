// Testbench for the fragment intake in both directions of the OLT, ONU and 25G builds.
module tb_lve_intake;

  import lve_pkg::*;

  localparam int unsigned PERIOD = 10;
  localparam int unsigned TIMEOUT_CYCLES = 400000;

  logic       clk;
  logic       rst_n;
  logic [5:0] done;
  int         passed[6];
  int         failed[6];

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
      .CFG(LVE_CFG_DEFAULT),
      .DIR(DIR_DS)
  ) u_olt_ds (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  tb_lve_intake_env #(
      .CFG(LVE_CFG_DEFAULT),
      .DIR(DIR_US)
  ) u_olt_us (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  tb_lve_intake_env #(
      .CFG(LVE_CFG_ONU),
      .DIR(DIR_DS)
  ) u_onu_ds (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[2]),
      .passed_o(passed[2]),
      .failed_o(failed[2])
  );

  tb_lve_intake_env #(
      .CFG(LVE_CFG_ONU),
      .DIR(DIR_US)
  ) u_onu_us (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[3]),
      .passed_o(passed[3]),
      .failed_o(failed[3])
  );

  tb_lve_intake_env #(
      .CFG(LVE_CFG_25G),
      .DIR(DIR_DS)
  ) u_25g_ds (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[4]),
      .passed_o(passed[4]),
      .failed_o(failed[4])
  );

  tb_lve_intake_env #(
      .CFG(LVE_CFG_25G),
      .DIR(DIR_US)
  ) u_25g_us (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[5]),
      .passed_o(passed[5]),
      .failed_o(failed[5])
  );

  // SUMMARY
  initial begin
    wait (&done);
    @(posedge clk);
    $display("%0d passed, %0d failed", passed.sum(), failed.sum());
    if (failed.sum() != 0) begin
      $fatal(1, "intake test failed");
    end
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "time-out");
  end

endmodule
