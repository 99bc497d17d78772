// Proof that lve_intake_credit counts every take and return and stays in range.
module lve_intake_credit_formal_check #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned RESERVE = 0,
    parameter  int unsigned RETURNS = 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + RETURNS + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               take_i,
    input logic [RETURNS-1:0] return_i
);

  logic room;

  lve_intake_credit #(
      .DEPTH  (DEPTH),
      .RESERVE(RESERVE),
      .RETURNS(RETURNS)
  ) u_credit (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .take_i  (take_i),
      .return_i(return_i),
      .room_o  (room)
  );

  // MODEL
  // Credits held downstream. Only DEPTH entries exist, and a return is for a
  // credit taken in an earlier cycle.
  logic [COUNT_W-1:0] held_q;
  logic [COUNT_W-1:0] returned;

  always_comb begin
    returned = '0;
    for (int i = 0; i < RETURNS; i++) begin
      returned = returned + COUNT_W'(return_i[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + COUNT_W'(take_i) - returned;
    end
  end

  // ENVIRONMENT
  always_comb begin
    if (rst_ni) begin
      assume (returned <= held_q);
      assume (!take_i || 32'(held_q) < DEPTH);
    end
  end

  // PROPERTIES
  logic [COUNT_W-1:0] count;

  assign count = u_credit.count_q;

  counted_a : assert property (@(posedge clk_i) !rst_ni || 32'(count) + 32'(held_q) == DEPTH);
  count_range_a : assert property (@(posedge clk_i) !rst_ni || 32'(count) <= DEPTH);
  room_a : assert property (@(posedge clk_i) !rst_ni || room == (32'(count) > RESERVE));

endmodule

module lve_intake_credit_formal (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [2:0] take_i,
    input logic       fifo_return_i,
    input logic       record_return_i,
    input logic [1:0] ring_return_i
);

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // COUNTERS
  // A receive FIFO with its reserve, a record pool and a ring with two returns.
  lve_intake_credit_formal_check #(
      .DEPTH  (3),
      .RESERVE(1),
      .RETURNS(1)
  ) u_fifo (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .take_i  (take_i[0]),
      .return_i(fifo_return_i)
  );

  lve_intake_credit_formal_check #(
      .DEPTH  (4),
      .RESERVE(0),
      .RETURNS(1)
  ) u_record (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .take_i  (take_i[1]),
      .return_i(record_return_i)
  );

  lve_intake_credit_formal_check #(
      .DEPTH  (4),
      .RESERVE(0),
      .RETURNS(2)
  ) u_ring (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .take_i  (take_i[2]),
      .return_i(ring_return_i)
  );

endmodule

module lve_intake_credit_formal_25g
  import lve_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic [4:0] take_i       [2],
    input logic [3:0] return_i     [2],
    input logic [1:0] ring_return_i[2]
);

  localparam lve_cfg_t CFG = LVE_CFG_25G;

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // COUNTERS
  // Every credit counter of a transmit and a receive intake of the 25 Gb/s
  // build, at that build's depths: FIFO, records, op queue, decisions and
  // ring, the last with a free and a cancel.
  for (genvar i = 0; i < 2; i++) begin : g_dir
    localparam lve_dir_e DIR = (i == 0) ? tx_dir(CFG.role) : rx_dir(CFG.role);
    localparam bit TX = dir_is_tx(CFG.role, DIR);

    lve_intake_credit_formal_check #(
        .DEPTH  (cfg_fifo_depth(CFG, DIR)),
        .RESERVE(TX ? 0 : 1),
        .RETURNS(1)
    ) u_fifo (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .take_i  (take_i[i][0]),
        .return_i(return_i[i][0])
    );

    lve_intake_credit_formal_check #(
        .DEPTH  (cfg_records(CFG, DIR)),
        .RESERVE(0),
        .RETURNS(1)
    ) u_record (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .take_i  (take_i[i][1]),
        .return_i(return_i[i][1])
    );

    lve_intake_credit_formal_check #(
        .DEPTH  (CFG.op_queue_depth),
        .RESERVE(0),
        .RETURNS(1)
    ) u_op (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .take_i  (take_i[i][2]),
        .return_i(return_i[i][2])
    );

    lve_intake_credit_formal_check #(
        .DEPTH  (cfg_decisions(CFG, DIR)),
        .RESERVE(0),
        .RETURNS(1)
    ) u_decision (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .take_i  (take_i[i][3]),
        .return_i(return_i[i][3])
    );

    lve_intake_credit_formal_check #(
        .DEPTH  (cfg_ring_depth(CFG, DIR)),
        .RESERVE(0),
        .RETURNS(2)
    ) u_ring (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .take_i  (take_i[i][4]),
        .return_i(ring_return_i[i])
    );
  end

endmodule
