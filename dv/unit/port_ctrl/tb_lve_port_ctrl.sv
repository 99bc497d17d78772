// Port control test of the OLT and ONU builds, each against its own model.
module tb_lve_port_ctrl;

  import lve_pkg::*;

  localparam int unsigned TIMEOUT = 1_200_000;

  bit olt_done;
  bit onu_done;
  int olt_passed;
  int olt_failed;
  int onu_passed;
  int onu_failed;

  tb_lve_port_ctrl_bench #(
      .CFG(LVE_CFG_SMOKE)
  ) u_olt (
      .done_o  (olt_done),
      .passed_o(olt_passed),
      .failed_o(olt_failed)
  );

  tb_lve_port_ctrl_bench #(
      .CFG(LVE_CFG_ONU)
  ) u_onu (
      .done_o  (onu_done),
      .passed_o(onu_passed),
      .failed_o(onu_failed)
  );

  initial begin
    wait (olt_done && onu_done);
    $display("OLT build: %0d passed, %0d failed", olt_passed, olt_failed);
    $display("ONU build: %0d passed, %0d failed", onu_passed, onu_failed);
    $display("%0d passed, %0d failed", olt_passed + onu_passed, olt_failed + onu_failed);
    if (olt_failed + onu_failed != 0) begin
      $fatal(1, "port control test failed");
    end
    $finish;
  end

  initial begin
    #(TIMEOUT);
    $fatal(1, "time-out, OLT done %0d, ONU done %0d", olt_done, onu_done);
  end

endmodule
