// Simulation model of the ASAP7 fakeregfile_64x64 macro, one read and one write port.
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem[64];

  // Both ports sample at the rising edge, so a read of the word being
  // written returns the old word when rclk and wclk are the same clock.
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  enables_known_a :
  assert property (@(posedge wclk) !$isunknown({ren_in, wen_in}));

  read_known_a :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in));

  write_known_a :
  assert property (@(posedge wclk) wen_in |-> !$isunknown({waddr_in, wmask_in}));
`endif

endmodule
