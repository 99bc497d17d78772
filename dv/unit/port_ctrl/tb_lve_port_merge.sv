// Merge test of the OLT, ONU and 25G builds.
module tb_lve_port_merge;

  import lve_pkg::*;

  bit done[3];
  int passed[3];
  int failed[3];

  tb_lve_port_merge_bench #(
      .CFG  (LVE_CFG_SMOKE),
      .BUILD("OLT")
  ) u_olt (
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  tb_lve_port_merge_bench #(
      .CFG  (LVE_CFG_ONU),
      .BUILD("ONU")
  ) u_onu (
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  tb_lve_port_merge_bench #(
      .CFG  (LVE_CFG_25G),
      .BUILD("25G")
  ) u_25g (
      .done_o  (done[2]),
      .passed_o(passed[2]),
      .failed_o(failed[2])
  );

  initial begin
    wait (done[0] && done[1] && done[2]);
    $display("%0d passed, %0d failed", passed[0] + passed[1] + passed[2],
             failed[0] + failed[1] + failed[2]);
    if (failed[0] + failed[1] + failed[2] != 0) $fatal(1, "merge test failed");
    $finish;
  end

  initial begin
    #(10_000_000);
    $fatal(1, "time-out");
  end

endmodule
