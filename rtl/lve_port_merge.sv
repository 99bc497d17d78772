// Op queues of one port and the merge that feeds its control pipeline one op or command a cycle.
module lve_port_merge #(
    parameter lve_pkg::lve_cfg_t CFG = lve_pkg::LVE_CFG_DEFAULT
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 ds_op_valid_i,
    input  lve_pkg::lve_op_t     ds_op_i,
    output logic                 ds_op_pop_o,
    input  logic                 us_op_valid_i,
    input  lve_pkg::lve_op_t     us_op_i,
    output logic                 us_op_pop_o,
    input  logic                 cmd_valid_i,
    input  lve_pkg::lve_cmd_op_e cmd_op_i,
    output logic                 cmd_ready_o,
    input  logic                 open_i,          // pipeline takes an entry this cycle
    input  logic                 cmd_open_i,      // a command may enter
    input  logic                 repair_valid_i,  // a repair is pending
    input  logic                 scrub_valid_i,   // a scrub read is due
    output logic                 out_valid_o,
    output logic                 out_cmd_o,
    output logic                 out_repair_o,
    output logic                 out_scrub_o,
    output lve_pkg::lve_dir_e    out_dir_o,
    output lve_pkg::lve_op_t     out_op_o
);

  import lve_pkg::*;

  localparam int unsigned CMD_WAIT = 8;
  localparam int unsigned TX_WAIT = 5;  // merge wait beyond which transmit outranks receive
  localparam int unsigned FRESH = TX_WAIT + 1;  // ages that are not yet aged
  localparam int unsigned FRESH_W = $clog2(FRESH + 1);
  localparam int unsigned WAIT_W = $clog2(CMD_WAIT + 1);
  localparam int unsigned COUNT_W = $clog2(CFG.op_queue_depth + 1);
  localparam lve_dir_e RX = rx_dir(CFG.role);

  // OP QUEUES
  logic ds_full;
  logic ds_empty;
  logic us_full;
  logic us_empty;
  lve_op_t ds_head;
  lve_op_t us_head;
  logic [COUNT_W-1:0] ds_count;
  logic [COUNT_W-1:0] us_count;

  lve_fifo #(
      .T    (lve_op_t),
      .DEPTH(CFG.op_queue_depth)
  ) u_ds_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ds_op_valid_i),
      .data_i (ds_op_i),
      .full_o (ds_full),
      .pop_i  (ds_op_pop_o),
      .data_o (ds_head),
      .empty_o(ds_empty),
      .count_o(ds_count)
  );

  lve_fifo #(
      .T    (lve_op_t),
      .DEPTH(CFG.op_queue_depth)
  ) u_us_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (us_op_valid_i),
      .data_i (us_op_i),
      .full_o (us_full),
      .pop_i  (us_op_pop_o),
      .data_o (us_head),
      .empty_o(us_empty),
      .count_o(us_count)
  );

  // COMMAND AGE AND BUBBLES
  // A key load writes the key RAM one stage after the ops read it, and a
  // repair two stages after, so one and two empty slots follow them.
  logic [WAIT_W-1:0] wait_q;
  logic [1:0] bubble_q;
  logic urgent;
  logic open;
  logic idle;

  assign urgent = (wait_q == WAIT_W'(CMD_WAIT));
  assign open   = open_i && bubble_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q   <= '0;
      bubble_q <= '0;
    end else begin
      // A load or a repair enters only with no bubble open, and never both,
      // so the bubble takes one select. As a chain of three exclusive cases
      // it left an x default in the reference of the equivalence check.
      bubble_q <= (bubble_q != '0) ? bubble_q - 1'b1 :
          {out_repair_o, cmd_ready_o && (cmd_op_i == CMD_KEY_LOAD)};
      if (!cmd_valid_i || cmd_ready_o) begin
        wait_q <= '0;
      end else if (!urgent) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // ARBITRATION
  // Receive goes first, because the line paces it and it cannot be held
  // off, until the transmit head has waited more than TX_WAIT cycles. At 25G
  // transmit then goes first, because block 0 of a receive op keeps more
  // slack in the keystream scheduler. Under the 10G contract a transmit op
  // never waits that long. Repairs and scrub reads take only a slot that no
  // op or command wants, and never age.
  logic rx_empty;
  logic tx_empty;
  logic tx_aged;
  logic rx_pop;
  logic tx_pop;
  logic tx_push;
  logic [COUNT_W-1:0] tx_count;

  assign rx_empty     = (RX == DIR_US) ? us_empty : ds_empty;
  assign tx_empty     = (RX == DIR_US) ? ds_empty : us_empty;
  assign tx_push      = (RX == DIR_US) ? ds_op_valid_i : us_op_valid_i;
  assign tx_count     = (RX == DIR_US) ? ds_count : us_count;

  // TRANSMIT AGE
  // The lane holds its newest pushes, so its head has waited more than
  // TX_WAIT cycles exactly when the lane holds more ops than it took in the
  // last FRESH cycles. Unlike a push stamp this never wraps, however long the
  // merge stays closed.
  logic [FRESH-1:0] tx_pushes_q;  // transmit pushes of the last FRESH cycles
  logic [FRESH_W-1:0] tx_fresh_q;  // their number

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_pushes_q <= '0;
      tx_fresh_q  <= '0;
    end else begin
      tx_pushes_q <= {tx_pushes_q[FRESH-2:0], tx_push};
      tx_fresh_q  <= tx_fresh_q + FRESH_W'(tx_push) - FRESH_W'(tx_pushes_q[FRESH-1]);
    end
  end

  assign tx_aged      = 32'(tx_count) > 32'(tx_fresh_q);

  assign cmd_ready_o  = open && cmd_open_i && cmd_valid_i && (urgent || (us_empty && ds_empty));
  assign tx_pop       = open && !tx_empty && !cmd_ready_o && (rx_empty || tx_aged);
  assign rx_pop       = open && !rx_empty && !cmd_ready_o && !tx_pop;
  assign us_op_pop_o  = (RX == DIR_US) ? rx_pop : tx_pop;
  assign ds_op_pop_o  = (RX == DIR_US) ? tx_pop : rx_pop;

  assign idle         = bubble_q == '0 && us_empty && ds_empty && !cmd_valid_i;
  assign out_repair_o = idle && repair_valid_i;
  assign out_scrub_o  = idle && !repair_valid_i && scrub_valid_i;

  assign out_valid_o  = cmd_ready_o || us_op_pop_o || ds_op_pop_o || out_repair_o || out_scrub_o;
  assign out_cmd_o    = cmd_ready_o;
  assign out_dir_o    = us_op_pop_o ? DIR_US : DIR_DS;
  assign out_op_o     = us_op_pop_o ? us_head : ds_head;

  // ASSERTIONS
`ifndef SYNTHESIS
  ds_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ds_op_valid_i |-> !ds_full);

  us_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) us_op_valid_i |-> !us_full);

  one_winner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {cmd_ready_o, us_op_pop_o, ds_op_pop_o, out_repair_o, out_scrub_o}
  ));

  nothing_in_bubble_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bubble_q != '0 |-> !out_valid_o);

  two_after_repair_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_repair_o |=> !out_valid_o [* 2]);

  repair_waits_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) repair_valid_i && !idle);

  repair_behind_op_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    out_repair_o ##1 (ds_op_valid_i || us_op_valid_i));

  command_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_op_i
  ));

  receive_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_pop |-> rx_empty || tx_aged);

  receive_taken_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open && !rx_empty && !cmd_ready_o && !tx_aged |-> rx_pop);

  transmit_waits_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) open && !rx_empty && !tx_empty);

  aged_queued_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_aged |-> !tx_empty);

  aged_pop_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tx_pop && !rx_empty);

  queues_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(ds_count) <= CFG.op_queue_depth && 32'(us_count) <= CFG.op_queue_depth);
`endif

endmodule
