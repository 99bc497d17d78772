// Testbench of the keystream scheduler in the OLT and ONU roles and at 25 Gb/s, and of the CB generator pairing in front of it.
module tb_lve_ks_sched;

  import lve_pkg::*;

  localparam int UNITS = 4;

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

  lve_ks_sched_check #(
      .CFG(LVE_CFG_25G)
  ) u_25g (
      .done_o  (done[2]),
      .errors_o(errors[2]),
      .checks_o(checks[2])
  );

  // CB GENERATOR
  lve_cb_pair_check #(
      .CFG(LVE_CFG_25G)
  ) u_pairing (
      .done_o  (done[3]),
      .errors_o(errors[3]),
      .checks_o(checks[3])
  );

  // SUMMARY
  initial begin
    int passed;
    int failed;
    wait (&done);
    passed = 0;
    failed = 0;
    for (int unit = 0; unit < UNITS; unit++) begin
      passed += checks[unit];
      failed += errors[unit];
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "scheduler test failed");
    $finish;
  end

endmodule
