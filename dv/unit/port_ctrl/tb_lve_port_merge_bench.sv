// Merge of one build against a cycle model that keeps every op's push cycle in full.
module tb_lve_port_merge_bench #(
    parameter lve_pkg::lve_cfg_t CFG = lve_pkg::LVE_CFG_SMOKE,
    parameter string BUILD = "OLT"
) (
    output bit done_o,
    output int passed_o,
    output int failed_o
);

  import lve_pkg::*;

  localparam int unsigned TX_WAIT = 5;
  localparam int unsigned CMD_WAIT = 8;
  localparam int unsigned DEPTH = CFG.op_queue_depth;
  localparam int unsigned RX = rx_dir(CFG.role) == DIR_US ? 1 : 0;
  localparam int unsigned TX = 1 - RX;
  localparam int unsigned CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic op_valid[2];
  lve_op_t op_in[2];
  logic cmd_valid;
  lve_cmd_op_e cmd_op;
  logic open;
  logic cmd_open;
  logic repair_valid;
  logic scrub_valid;
  logic ds_pop, us_pop, cmd_ready;
  logic out_valid, out_cmd, out_repair, out_scrub;
  lve_dir_e out_dir;
  lve_op_t out_op;

  lve_port_merge #(
      .CFG(CFG)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ds_op_valid_i (op_valid[0]),
      .ds_op_i       (op_in[0]),
      .ds_op_pop_o   (ds_pop),
      .us_op_valid_i (op_valid[1]),
      .us_op_i       (op_in[1]),
      .us_op_pop_o   (us_pop),
      .cmd_valid_i   (cmd_valid),
      .cmd_op_i      (cmd_op),
      .cmd_ready_o   (cmd_ready),
      .open_i        (open),
      .cmd_open_i    (cmd_open),
      .repair_valid_i(repair_valid),
      .scrub_valid_i (scrub_valid),
      .out_valid_o   (out_valid),
      .out_cmd_o     (out_cmd),
      .out_repair_o  (out_repair),
      .out_scrub_o   (out_scrub),
      .out_dir_o     (out_dir),
      .out_op_o      (out_op)
  );

  // MODEL STATE
  typedef struct {
    longint unsigned pushed;
    lve_op_t op;
  } queued_t;

  queued_t lane[2][$];
  int bubble;
  int cmd_wait;
  bit cmd_taken;
  longint unsigned cycle;

  // STATISTICS
  int passed;
  int failed;
  int aged_pops;
  int late_aged_pops;  // transmit heads that had waited 16 cycles or more
  int wait_max[2];

  function automatic void check(bit ok, string what, string expected, string seen);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("ERROR: %s cycle=%0d %s: expected %s, seen %s", BUILD, cycle, what, expected, seen);
      end
    end
  endfunction

  function automatic void check_count(string what, int expected, int seen);
    check(expected == seen, what, $sformatf("%0d", expected), $sformatf("%0d", seen));
  endfunction

  function automatic lve_op_t random_op();
    logic [$bits(lve_op_t)-1:0] bits;
    for (int word = 0; word < ($bits(lve_op_t) + 31) / 32; word++) begin
      bits = (bits << 32) | $bits(lve_op_t)'($urandom);
    end
    return lve_op_t'(bits);
  endfunction

  // STIMULUS SETTINGS
  int push_percent[2];
  int cmd_percent;
  int load_percent;
  int close_percent;
  int close_max;
  int close_left;
  int maintenance_percent;

  // ONE CYCLE
  // Inputs change after the falling edge, the outputs are compared with the
  // model before the rising edge, and the model then takes the edge.
  task automatic step();
    bit expect_cmd, expect_pop[2], expect_repair, expect_scrub, merge_open, urgent, idle;
    bit tx_aged;
    int tx_waited;

    @(negedge clk);
    if (cmd_taken) cmd_valid = 1'b0;
    if (directed) begin
      for (int d = 0; d < 2; d++) begin
        op_valid[d] = directed_code[d == TX ? 2 : 1];
        op_in[d] = random_op();
      end
      if (directed_code[4:3] != 0) begin
        cmd_valid = 1'b1;
        cmd_op = directed_code[4] ? CMD_KEY_LOAD : CMD_CLS_READ;
      end
      open = 1'b1;
      cmd_open = 1'b1;
      repair_valid = directed_code[0];
      scrub_valid = 1'b0;
    end else begin
      for (int d = 0; d < 2; d++) begin
        op_valid[d] = lane[d].size() < DEPTH && $urandom_range(99) < push_percent[d];
        op_in[d] = random_op();
      end
      if (!cmd_valid && $urandom_range(99) < cmd_percent) begin
        cmd_valid = 1'b1;
        cmd_op = $urandom_range(99) < load_percent ? CMD_KEY_LOAD :
            lve_cmd_op_e'($urandom_range(CMD_ZEROIZE, CMD_CLS_INSERT));
      end
      if (close_left > 0) begin
        close_left--;
        open = 1'b0;
      end else if ($urandom_range(999) < close_percent) begin
        close_left = $urandom_range(close_max, 1);
        open = 1'b0;
      end else begin
        open = 1'b1;
      end
      cmd_open = $urandom_range(9) != 0;
      repair_valid = $urandom_range(99) < maintenance_percent;
      scrub_valid = $urandom_range(99) < maintenance_percent;
    end
    #1;

    // expected outcome
    merge_open = open && bubble == 0;
    urgent = cmd_wait == CMD_WAIT;
    tx_waited = lane[TX].size() != 0 ? int'(cycle - lane[TX][0].pushed) - 1 : 0;
    tx_aged = lane[TX].size() != 0 && tx_waited > TX_WAIT;
    expect_cmd = merge_open && cmd_open && cmd_valid &&
        (urgent || (lane[0].size() == 0 && lane[1].size() == 0));
    expect_pop[TX] = merge_open && lane[TX].size() != 0 && !expect_cmd &&
        (lane[RX].size() == 0 || tx_aged);
    expect_pop[RX] = merge_open && lane[RX].size() != 0 && !expect_cmd && !expect_pop[TX];
    idle = bubble == 0 && lane[0].size() == 0 && lane[1].size() == 0 && !cmd_valid;
    expect_repair = idle && repair_valid;
    expect_scrub = idle && !repair_valid && scrub_valid;

    check(cmd_ready == expect_cmd, "command taken", $sformatf("%0d", expect_cmd),
          $sformatf("%0d", cmd_ready));
    check(ds_pop == expect_pop[0], "DS pop", $sformatf("%0d", expect_pop[0]), $sformatf("%0d", ds_pop));
    check(us_pop == expect_pop[1], "US pop", $sformatf("%0d", expect_pop[1]), $sformatf("%0d", us_pop));
    check(out_repair == expect_repair && out_scrub == expect_scrub, "repair and scrub",
          $sformatf("%0d %0d", expect_repair, expect_scrub), $sformatf("%0d %0d", out_repair, out_scrub));
    check(out_valid == (expect_cmd || expect_pop[0] || expect_pop[1] || expect_repair || expect_scrub),
          "output valid", "any winner", $sformatf("%0d", out_valid));
    for (int d = 0; d < 2; d++) begin
      if (expect_pop[d]) begin
        check(out_op == lane[d][0].op && out_dir == lve_dir_e'(d), "merged op",
              $sformatf("%s %h", d ? "US" : "DS", lane[d][0].op), $sformatf("%s %h", out_dir.name(), out_op));
      end
    end

    // model takes the edge
    if (expect_pop[TX] && lane[RX].size() != 0) begin
      aged_pops++;
      if (tx_waited >= 16) late_aged_pops++;
    end
    for (int d = 0; d < 2; d++) begin
      if (expect_pop[d]) begin
        wait_max[d] = int'(cycle - lane[d][0].pushed) - 1 > wait_max[d] ?
            int'(cycle - lane[d][0].pushed) - 1 : wait_max[d];
        void'(lane[d].pop_front());
      end
      if (op_valid[d]) lane[d].push_back('{cycle, op_in[d]});
    end
    if (expect_cmd && cmd_op == CMD_KEY_LOAD) bubble = 1;
    else if (expect_repair) bubble = 2;
    else if (bubble != 0) bubble--;
    if (!cmd_valid || expect_cmd) cmd_wait = 0;
    else if (!urgent) cmd_wait++;
    cmd_taken = expect_cmd;
    cycle++;
  endtask

  // WORST SEQUENCE OF THE CONTRACT
  // The merge search writes the shortest input sequence that reaches its
  // largest transmit wait, one cycle a line. Replayed from an empty merge, it
  // must give the wait that the design states for the build, 5 cycles under
  // the 10G contract and 7 under the 25G contract.
  bit directed;
  logic [7:0] directed_code;

  task automatic worst_sequence();
    logic [7:0] codes[256];
    int cycles = 0;
    int expected = CFG.beat_bytes > 8 ? 7 : 5;
    string path = CFG.beat_bytes > 8 ? "dv/unit/port_ctrl/merge_worst_25g.hex" :
        "dv/unit/port_ctrl/merge_worst_10g.hex";
    foreach (codes[index]) codes[index] = 8'hFF;
    $readmemh(path, codes);
    push_percent = '{0, 0};
    cmd_percent = 0;
    maintenance_percent = 0;
    close_percent = 0;
    close_left = 0;
    while (lane[0].size() != 0 || lane[1].size() != 0 || cmd_valid || bubble != 0) step();
    repeat (20) step();
    wait_max = '{0, 0};
    directed = 1'b1;
    while (cycles < 256 && codes[cycles] != 8'hFF) begin
      directed_code = codes[cycles++];
      step();
    end
    directed = 1'b0;
    repeat (20) step();
    $display("%s worst sequence of the contract: %0d cycles, merge waits transmit %0d receive %0d",
             BUILD, cycles, wait_max[TX], wait_max[RX]);
    check(cycles > 0, {"worst sequence from ", path}, "some cycles", "none");
    check_count("largest transmit merge wait of the worst sequence", expected, wait_max[TX]);
  endtask

  // A transmit op waits 17 cycles behind a closed merge, one more than the
  // span of a push stamp of 4 bits, and must still go ahead of the receive
  // ops that queued behind it.
  task automatic closed_wrap(int closed);
    push_percent = '{0, 0};
    cmd_percent = 0;
    maintenance_percent = 0;
    close_percent = 0;
    repeat (12) step();
    close_left = closed;
    push_percent[TX] = 100;
    step();
    push_percent[TX] = 0;
    repeat (closed - 4) step();
    push_percent[RX] = 100;
    repeat (2) step();
    push_percent[RX] = 0;
    repeat (12) step();
  endtask

  initial begin
    int wrap_before;
    for (int d = 0; d < 2; d++) begin
      op_valid[d] = 1'b0;
      op_in[d] = '0;
    end
    cmd_valid = 1'b0;
    cmd_op = CMD_NOP;
    open = 1'b0;
    cmd_open = 1'b1;
    repair_valid = 1'b0;
    scrub_valid = 1'b0;
    bubble = 0;
    cmd_wait = 0;
    cycle = 0;
    close_left = 0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    worst_sequence();
    for (int closed = 15; closed <= 40; closed++) closed_wrap(closed);
    wrap_before = late_aged_pops;
    check_count("transmit heads past 16 cycles ahead of receive", 24, late_aged_pops);

    // random traffic with long closures, commands, loads and maintenance
    push_percent = '{40, 40};
    cmd_percent = 5;
    load_percent = 40;
    close_percent = 20;
    close_max = 40;
    maintenance_percent = 30;
    repeat (CYCLES / 2) step();
    push_percent[RX] = 80;
    push_percent[TX] = 30;
    close_percent = 5;
    repeat (CYCLES / 2) step();

    $display("%s merge: %0d ahead by age, %0d of them after 16 cycles or more, waits DS %0d US %0d",
             BUILD, aged_pops, late_aged_pops, wait_max[0], wait_max[1]);
    check(late_aged_pops > wrap_before, "random transmit heads past 16 cycles ahead of receive",
          "at least 1", "0");
    passed_o = passed;
    failed_o = failed;
    done_o = 1'b1;
  end

endmodule
