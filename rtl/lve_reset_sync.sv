// Reset synchronizer: asynchronous assertion, release after two clock edges.
module lve_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  localparam int unsigned STAGES = 2;

  logic [STAGES-1:0] stages_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stages_q <= '0;
    end else begin
      stages_q <= {stages_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = stages_q[STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  held_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni [* 2] |-> !rst_no);

  release_delay_a :
  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(rst_ni, 1) && $past(rst_ni, 2));
`endif

endmodule
