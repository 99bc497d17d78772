// Random pushes and pops into one FIFO depth against a queue model.
module lve_fifo_check #(
    parameter  int unsigned DEPTH   = 2,
    parameter  int unsigned CYCLES  = 4000,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o,
    output int   pops_o
);

  typedef struct packed {
    logic [3:0]  tag;
    logic [35:0] payload;
  } entry_t;

  logic                 push;
  entry_t               push_data;
  logic                 full;
  logic                 pop;
  entry_t               pop_data;
  logic                 empty;
  logic   [COUNT_W-1:0] count;

  lve_fifo #(
      .T    (entry_t),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (push_data),
      .full_o (full),
      .pop_i  (pop),
      .data_o (pop_data),
      .empty_o(empty),
      .count_o(count)
  );

  // MODEL
  entry_t model        [$];
  int     cycle;
  int     push_percent;

  task automatic report(string what);
    $display("lve_fifo depth %0d: cycle %0d %s", DEPTH, cycle, what);
    errors_o <= errors_o + 1;
  endtask

  // STIMULUS AND CHECK
  // The push rate changes every 256 cycles so that runs reach both full and empty.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push <= 1'b0;
      pop  <= 1'b0;
      model.delete();
      cycle    <= 0;
      done_o   <= 1'b0;
      errors_o <= 0;
      pops_o   <= 0;
    end else if (!done_o) begin
      if (32'(count) != model.size())
        report($sformatf("count %0d, model %0d", count, model.size()));
      if (full != (model.size() == DEPTH)) report("full flag");
      if (empty != (model.size() == 0)) report("empty flag");

      if (pop) begin
        if (pop_data !== model[0]) report($sformatf("popped %h, expected %h", pop_data, model[0]));
        void'(model.pop_front());
        pops_o <= pops_o + 1;
      end
      if (push) begin
        model.push_back(push_data);
      end

      if (cycle % 256 == 0) begin
        push_percent = $urandom_range(90, 10);
      end
      cycle <= cycle + 1;
      push <= (cycle < CYCLES) && (model.size() < DEPTH) && ($urandom_range(99) < push_percent);
      pop <= (cycle < CYCLES) && (model.size() > 0) && ($urandom_range(99) < 50);
      push_data <= entry_t'({$urandom(), $urandom()});
      done_o <= cycle > CYCLES;
    end
  end

endmodule
