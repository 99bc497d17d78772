// Clock gate, the integrated cell of the library in synthesis and a latch with an AND in simulation.
module lve_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,  // scan enable, tie low without scan
    output logic clk_o
);

`ifdef SYNTHESIS
  // The x2 cell drives 92 fF, which covers the 96 flops of a counter pair
  // with their wiring. The clock tree buffers larger loads after the gate.
  ICGx2_ASAP7_75t_R u_cell (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  logic enable_latched;

  // The latch is transparent while the clock is low, so the enable that the
  // rising edge sees stays put until the clock falls again.
  always_latch begin
    if (!clk_i) enable_latched = en_i || test_en_i;
  end

  assign clk_o = clk_i && enable_latched;
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  // An unknown enable would give an unknown edge on the gated clock.
  enable_known_a :
  assert property (@(posedge clk_i) !$isunknown(en_i || test_en_i));
`endif

endmodule
