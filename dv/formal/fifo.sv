// Proof that every entry of lve_fifo leaves once, in the order it came.
module lve_fifo_formal_check #(
    parameter int unsigned DEPTH = 3,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       push_i,
    input logic [3:0] data_i,
    input logic       pop_i,
    input logic       watch_i  // follow the entry pushed in this cycle
);

  logic               full;
  logic               empty;
  logic [        3:0] data;
  logic [COUNT_W-1:0] count;

  lve_fifo #(
      .T    (logic [3:0]),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (data_i),
      .full_o (full),
      .pop_i  (pop_i),
      .data_o (data),
      .empty_o(empty),
      .count_o(count)
  );

  // ENVIRONMENT
  always_comb begin
    if (rst_ni) begin
      assume (!(push_i && full));
      assume (!(pop_i && empty));
    end
  end

  // MODEL
  logic [COUNT_W-1:0] held_q;  // entries pushed and not popped
  logic               watching_q;
  logic [        3:0] watched_q;
  logic [COUNT_W-1:0] ahead_q;  // entries in front of the watched one

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= '0;
      watching_q <= 1'b0;
      watched_q  <= '0;
      ahead_q    <= '0;
    end else begin
      held_q <= held_q + COUNT_W'(push_i) - COUNT_W'(pop_i);
      if (!watching_q) begin
        if (push_i && watch_i) begin
          watching_q <= 1'b1;
          watched_q  <= data_i;
          ahead_q    <= held_q - COUNT_W'(pop_i);
        end
      end else if (pop_i) begin
        if (ahead_q == '0) begin
          watching_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  count_a : assert property (@(posedge clk_i) !rst_ni || count == held_q);
  full_a : assert property (@(posedge clk_i) !rst_ni || full == (32'(held_q) == DEPTH));
  empty_a : assert property (@(posedge clk_i) !rst_ni || empty == (held_q == '0));
  in_order_a :
  assert property (@(posedge clk_i) !rst_ni || !watching_q || ahead_q != '0 || data == watched_q);

  // COVER
  watched_out_c : cover property (@(posedge clk_i) rst_ni && watching_q && ahead_q == '0 && pop_i
      && 32'(held_q) == DEPTH);

endmodule

module lve_fifo_formal (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [2:0] push_i,
    input logic [3:0] data_i [3],
    input logic [2:0] pop_i,
    input logic [2:0] watch_i
);

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // DEPTHS
  localparam int unsigned DEPTHS[3] = '{1, 3, 4};

  for (genvar i = 0; i < 3; i++) begin : g_depth
    lve_fifo_formal_check #(
        .DEPTH(DEPTHS[i])
    ) u_check (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (push_i[i]),
        .data_i (data_i[i]),
        .pop_i  (pop_i[i]),
        .watch_i(watch_i[i])
    );
  end

endmodule
