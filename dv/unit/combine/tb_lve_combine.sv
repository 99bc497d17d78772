// Testbench of the combine units of both directions in the OLT, ONU and 25G OLT builds.
module tb_lve_combine;

  import lve_pkg::*;

  localparam int PERIOD = 4;
  localparam int UNITS = 6;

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
  // Unit u is direction u % 2 of the OLT (u < 2), the ONU (u < 4) or the
  // 25G OLT.
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_units
    lve_combine_check #(
        .CFG((unit < 2) ? LVE_CFG_DEFAULT : (unit < 4) ? LVE_CFG_ONU : LVE_CFG_25G),
        .DIR(lve_dir_e'(unit % 2))
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .done_o  (done[unit]),
        .errors_o(errors[unit]),
        .checks_o(checks[unit])
    );
  end

  // SUMMARY
  initial begin
    int passed;
    int failed;
    wait (&done);
    @(posedge clk);
    passed = 0;
    failed = 0;
    for (int unit = 0; unit < UNITS; unit++) begin
      passed += checks[unit];
      failed += errors[unit];
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "combine test failed");
    $finish;
  end

endmodule
