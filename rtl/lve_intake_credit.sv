// Credit counter of the intake, taken one at a time and returned by pulses.
module lve_intake_credit #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned RESERVE = 0,
    parameter  int unsigned RETURNS = 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + RETURNS + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               take_i,
    input  logic [RETURNS-1:0] return_i,
    output logic               room_o     // more than the reserve is left
);

  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] returned;

  always_comb begin
    returned = '0;
    for (int i = 0; i < RETURNS; i++) begin
      returned = returned + COUNT_W'(return_i[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= COUNT_W'(DEPTH);
    end else begin
      count_q <= count_q + returned - COUNT_W'(take_i);
    end
  end

  assign room_o = (count_q > COUNT_W'(RESERVE));

  // ASSERTIONS
`ifndef SYNTHESIS
  no_underflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> count_q != '0);

  no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count_q) + 32'(returned) - 32'(take_i) <= DEPTH);

  count_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= DEPTH);

  controls_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({take_i, return_i}));

  logic [COUNT_W-1:0] held_q;  // credits taken and not yet returned

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + COUNT_W'(take_i) - COUNT_W'($countones(return_i));
    end
  end

  counted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) + 32'(held_q) == DEPTH);
`endif

endmodule
