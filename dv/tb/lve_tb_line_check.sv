module lve_tb_line_check #(
    parameter int unsigned LANES = 16,
    parameter longint      RATE  = 375,   // line bytes a cycle, in 64ths
    parameter longint      SLACK = 2048   // bytes a window may carry above the rate, in 64ths
) (
    input logic             clk,
    input logic             rst_n,
    input logic             exempt,
    input int unsigned      port,
    input logic             valid,
    input logic [LANES-1:0] keep,
    input logic             last
);

  logic   in_packet;
  logic   started;
  logic   start;
  int     bytes;
  longint excess;  // most bytes over the rate, in 64ths, of any window that ends here

  // LINE BYTES OF A BEAT
  always_comb begin
    int lanes;
    lanes = 0;
    for (int lane = 0; lane < LANES; lane++) lanes += int'(keep[lane]);
    start = valid && !in_packet;
    bytes = 0;
    if (valid) begin
      bytes = 8 * ((lanes + 7) / 8);
      if (start) bytes += (keep == '0 && last) ? 16 : 8;
    end
  end

  // WINDOW METER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
      started   <= 1'b0;
      excess    <= 0;
    end else begin
      if (valid) in_packet <= !last;
      started <= start;
      excess  <= 64 * bytes - RATE + (excess > 0 ? excess : 0);
    end
  end

  // ASSERTIONS
  assert property (@(posedge clk) disable iff (!rst_n || exempt) excess <= SLACK)
  else
    lve_tb_pkg::lve_log::fail($sformatf("port %0d receive input line bytes in a window", port),
                              $sformatf("at most 32 over the rate"),
                              $sformatf("%0.1f over", real'($sampled(excess)) / 64.0));

  assert property (@(posedge clk) disable iff (!rst_n || exempt) !(start && started))
  else
    lve_tb_pkg::lve_log::fail($sformatf("port %0d receive input packet starts", port),
                              "two cycles apart", "in consecutive cycles");

endmodule
