// Statistics test of the default build and of the 25 Gb/s build.
module tb_lve_err_stats;

  import lve_pkg::*;

  bit default_done;
  bit wide_done;
  int default_passed;
  int default_failed;
  int wide_passed;
  int wide_failed;

  tb_lve_err_stats_bench #(
      .CFG(LVE_CFG_DEFAULT)
  ) u_default (
      .done_o  (default_done),
      .passed_o(default_passed),
      .failed_o(default_failed)
  );

  tb_lve_err_stats_bench #(
      .CFG(LVE_CFG_25G)
  ) u_25g (
      .done_o  (wide_done),
      .passed_o(wide_passed),
      .failed_o(wide_failed)
  );

  initial begin
    wait (default_done && wide_done);
    $display("default build: %0d passed, %0d failed", default_passed, default_failed);
    $display("25G build: %0d passed, %0d failed", wide_passed, wide_failed);
    $display("%0d passed, %0d failed", default_passed + wide_passed, default_failed + wide_failed);
    $finish;
  end

endmodule
