// Synchronous first-in first-out queue held in flops.
module lve_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 2,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  T                   data_i,
    output logic               full_o,
    input  logic               pop_i,
    output T                   data_o,
    output logic               empty_o,
    output logic [COUNT_W-1:0] count_o
);

  // data_o shows the head entry while empty_o is low. A push while full_o is
  // high is refused by assertion even when a pop comes in the same cycle.

  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  T                   mem_q       [DEPTH];
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               push;
  logic               pop;

  assign push = push_i && !full_o;
  assign pop  = pop_i && !empty_o;

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[write_ptr_q] <= data_i;
    end
  end

  // POINTERS AND COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LAST) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LAST) ? '0 : read_ptr_q + 1'b1;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // A depth that is not a power of two is read through an AND-OR tree, so
  // that no read can pass the end of the array.
  if (DEPTH == (1 << PTR_W)) begin : g_index_read
    assign data_o = mem_q[read_ptr_q];
  end else begin : g_select_read
    always_comb begin
      data_o = '0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        data_o = data_o | ({$bits(T){read_ptr_q == PTR_W'(entry)}} & mem_q[entry]);
      end
    end
  end
  assign full_o  = (count_q == COUNT_W'(DEPTH));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);

  no_underflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o);

  controls_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({push_i, pop_i}));

  count_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= DEPTH);

  pointers_agree_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(write_ptr_q) == (32'(read_ptr_q) + 32'(count_q)) % DEPTH);

  count_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q == $past(count_q) + COUNT_W'($past(push)) - COUNT_W'($past(pop)));

  // One entry at a time is followed from its push to its pop, so that order,
  // loss and duplication show up as a wrong head when it gets to the front.
  logic               watching_q;
  T                   watched_q;
  logic [COUNT_W-1:0] ahead_q;  // entries in front of the watched one

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      ahead_q    <= '0;
    end else if (!watching_q) begin
      if (push) begin
        watching_q <= 1'b1;
        watched_q  <= data_i;
        ahead_q    <= count_q - COUNT_W'(pop);
      end
    end else if (pop) begin
      if (ahead_q == '0) begin
        watching_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watching_q && ahead_q == '0 |-> !empty_o && data_o == watched_q);
`endif

endmodule
