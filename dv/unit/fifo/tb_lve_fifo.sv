// Testbench for the flop FIFO at several depths.
module tb_lve_fifo;

  localparam int unsigned FIFOS = 4;
  localparam int unsigned PERIOD = 4;
  localparam int unsigned DEPTHS[FIFOS] = '{1, 2, 3, 8};

  logic clk;
  logic rst_n;
  logic [FIFOS-1:0] done;
  int errors[FIFOS];
  int pops[FIFOS];

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // Start high and fall at once, so that the simulators see an edge on the
  // asynchronous reset.
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(PERIOD / 4) rst_n = 1'b1;
  end

  // DEPTHS
  for (genvar i = 0; i < FIFOS; i++) begin : g_fifos
    lve_fifo_check #(
        .DEPTH(DEPTHS[i])
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .done_o  (done[i]),
        .errors_o(errors[i]),
        .pops_o  (pops[i])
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
    for (int i = 0; i < FIFOS; i++) begin
      if (errors[i] == 0 && pops[i] > 100) begin
        passed++;
      end else begin
        $display("depth %0d: %0d errors in %0d pops", DEPTHS[i], errors[i], pops[i]);
        failed++;
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "FIFO test failed");
    end
    $finish;
  end

  initial begin
    #(PERIOD * 100000);
    $fatal(1, "time-out");
  end

endmodule
