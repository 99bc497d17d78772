// Testbench of the keystream scheduler in the OLT and ONU roles.
module tb_lve_ks_sched;

  import lve_pkg::*;

  localparam int UNITS = 2;

  logic [UNITS-1:0] done;
  int               errors[UNITS];
  int               checks[UNITS];

  // SCHEDULERS
  lve_ks_sched_check #(
      .CFG(LVE_CFG_DEFAULT)
  ) u_olt (
      .done_o  (done[0]),
      .errors_o(errors[0]),
      .checks_o(checks[0])
  );

  lve_ks_sched_check #(
      .CFG(LVE_CFG_ONU)
  ) u_onu (
      .done_o  (done[1]),
      .errors_o(errors[1]),
      .checks_o(checks[1])
  );

  // SUMMARY
  initial begin
    int passed;
    int failed;
    wait (&done);
    passed = checks[0] + checks[1];
    failed = errors[0] + errors[1];
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "scheduler test failed");
    $finish;
  end

endmodule
