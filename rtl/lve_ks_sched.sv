// Earliest-deadline scheduler of keystream requests onto the AES pipelines.
module lve_ks_sched #(
    parameter lve_pkg::lve_cfg_t CFG = lve_pkg::LVE_CFG_DEFAULT,
    parameter type req_t = lve_pkg::lve_ks_req_t,
    parameter type tag_t = lve_pkg::lve_ks_tag_t,
    localparam int unsigned NPD = 2 * CFG.ports,
    localparam int unsigned PIPES = CFG.pipelines
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [lve_pkg::STAMP_W-1:0] stamp_i,
    input  logic [             NPD-1:0] req_valid_i,
    input  req_t                        req_i          [  NPD],
    output logic [             NPD-1:0] req_ready_o,
    output logic [           PIPES-1:0] pipe_valid_o,
    output logic [  lve_pkg::KEY_W-1:0] pipe_key_o     [PIPES],
    output logic [lve_pkg::BLOCK_W-1:0] pipe_block_o   [PIPES],
    output tag_t                        pipe_tag_o     [PIPES],
    output logic [             NPD-1:0] discard_valid_o,
    output logic [ lve_pkg::RING_W-1:0] discard_slot_o [  NPD],
    input  logic [       CFG.ports-1:0] tx_tick_i,
    input  logic [       CFG.ports-1:0] tx_cancel_i,
    output logic [       CFG.ports-1:0] backlog_ok_o,  // per transmit port
    input  logic                        hold_i,
    output logic [ lve_pkg::STAT_W-1:0] issued_o       [PIPES],
    output logic [ lve_pkg::STAT_W-1:0] rx_discards_o
);

  import lve_pkg::*;

  // A granted request stays in its entry for one more cycle, so a queue of 2
  // takes two pushes in three cycles, enough for a block every two beats.
  // With a block in every beat the third entry lets a push and a grant meet
  // in every cycle.
  localparam int unsigned QUEUE_DEPTH = (CFG.beat_bytes > lve_pkg::WORD_BYTES) ? 3 : 2;
  localparam int unsigned ENTRY_W = $clog2(QUEUE_DEPTH);
  localparam logic [ENTRY_W-1:0] LAST_ENTRY = ENTRY_W'(QUEUE_DEPTH - 1);
  localparam int unsigned FILL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned RANK_W = $clog2(NPD + 1);
  localparam int unsigned PIPE_W = (PIPES > 1) ? $clog2(PIPES) : 1;
  localparam int unsigned PORT_W = (CFG.ports > 1) ? $clog2(CFG.ports) : 1;
  localparam int unsigned BACKLOG_W = $clog2(CFG.tx_backlog + 2 * CFG.ports + 1);
  localparam int unsigned TALLY_W = $clog2(NPD + 1);
  localparam lve_dir_e TX_DIR = tx_dir(CFG.role);
  localparam lve_dir_e RX_DIR = rx_dir(CFG.role);

  // REQUEST QUEUES
  logic [STAMP_W-1:0] next_stamp;
  logic [STAMP_W-1:0] head_slack  [NPD];  // the head's deadline less the next stamp
  req_t               chosen      [NPD];
  logic [ENTRY_W-1:0] write_ptr_q [NPD];
  logic [ENTRY_W-1:0] head_ptr_q  [NPD];
  logic [ FILL_W-1:0] pending_q   [NPD];
  logic [    NPD-1:0] push;
  logic [    NPD-1:0] picked;

  // Issued or discarded last cycle, still held in its entry.
  logic [    NPD-1:0] grant_q;
  logic [    NPD-1:0] discard_q;
  logic [ENTRY_W-1:0] chosen_ptr_q[NPD];
  logic [ PIPE_W-1:0] lane_q      [NPD];

  for (genvar pd = 0; pd < NPD; pd++) begin : g_queues
    logic in_flight;
    assign in_flight = grant_q[pd] || discard_q[pd];
    assign req_ready_o[pd] = (32'(pending_q[pd]) + 32'(in_flight)) < QUEUE_DEPTH;
    assign push[pd] = req_valid_i[pd] && req_ready_o[pd];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q[pd] <= '0;
        head_ptr_q[pd]  <= '0;
        pending_q[pd]   <= '0;
      end else begin
        if (push[pd]) begin
          write_ptr_q[pd] <= (write_ptr_q[pd] == LAST_ENTRY) ? '0 : write_ptr_q[pd] + 1'b1;
        end
        if (picked[pd]) begin
          head_ptr_q[pd] <= (head_ptr_q[pd] == LAST_ENTRY) ? '0 : head_ptr_q[pd] + 1'b1;
        end
        if (push[pd] != picked[pd]) begin
          pending_q[pd] <= push[pd] ? pending_q[pd] + 1'b1 : pending_q[pd] - 1'b1;
        end
      end
    end

    // Each queue is its own small array, so that synthesis keeps it in flops.
    req_t entries_q[QUEUE_DEPTH];

    always_ff @(posedge clk_i) begin
      if (push[pd]) begin
        entries_q[write_ptr_q[pd]] <= req_i[pd];
      end
    end

    // The slack of every entry is formed before the head is selected, so that the subtraction
    // is not in series with the head pointer's select.
    logic [STAMP_W-1:0] entry_slack[QUEUE_DEPTH];

    for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_slack
      assign entry_slack[entry] = entries_q[entry].deadline - next_stamp;
    end

    // A queue of 3 leaves one pointer value unused, so its reads select
    // among the entries alone and never index past the end.
    if ((QUEUE_DEPTH & (QUEUE_DEPTH - 1)) == 0) begin : g_indexed
      assign head_slack[pd] = entry_slack[head_ptr_q[pd]];
      assign chosen[pd]     = entries_q[chosen_ptr_q[pd]];
    end else begin : g_selected
      always_comb begin
        head_slack[pd] = entry_slack[0];
        chosen[pd]     = entries_q[0];
        for (int entry = 1; entry < QUEUE_DEPTH; entry++) begin
          if (head_ptr_q[pd] == ENTRY_W'(entry)) head_slack[pd] = entry_slack[entry];
          if (chosen_ptr_q[pd] == ENTRY_W'(entry)) chosen[pd] = entries_q[entry];
        end
      end
    end
  end

  // COMPARE AND RANK
  // A head is picked for the next cycle, so lateness is judged against
  // stamp + 1, the cycle in which it would enter a pipeline.
  logic [STAMP_W-1:0] slack      [NPD];
  logic [ PORT_W-1:0] rotated    [NPD];
  logic [    NPD-1:0] live;
  logic [    NPD-1:0] late;
  logic [    NPD-1:0] compete;
  logic [    NPD-1:0] drop;
  logic [    NPD-1:0] grant;
  logic [ RANK_W-1:0] rank       [NPD];
  logic [ PORT_W-1:0] rotation_q;

  assign next_stamp = stamp_i + 1'b1;

  for (genvar pd = 0; pd < NPD; pd++) begin : g_heads
    localparam int unsigned PORT = pd / 2;
    localparam bit RECEIVE = (pd % 2) == int'(RX_DIR);
    assign slack[pd] = head_slack[pd];
    assign rotated[pd] = PORT_W'(PORT) - rotation_q;
    assign live[pd] = (pending_q[pd] != '0);
    assign late[pd] = RECEIVE && slack[pd][STAMP_W-1];
    assign compete[pd] = live[pd] && !late[pd] && !hold_i;
    assign drop[pd] = live[pd] && late[pd];
  end

  // Heads are ordered by their signed slack against the next stamp. A
  // difference of two deadlines modulo 256 is no order once heads lie 128 or
  // more cycles apart, and two heads could then share a rank and a pipeline.
  // On equal slack the receive head goes first, because the line cannot wait.
  always_comb begin
    for (int i = 0; i < NPD; i++) begin
      rank[i] = '0;
      for (int j = 0; j < NPD; j++) begin
        logic ahead;
        if (slack[j] == slack[i]) begin
          if ((j % 2) != (i % 2)) begin
            ahead = (j % 2) == int'(RX_DIR);
          end else begin
            ahead = rotated[j] < rotated[i];
          end
        end else begin
          ahead = $signed(slack[j]) < $signed(slack[i]);
        end
        if (j != i && compete[j] && ahead) begin
          rank[i] = rank[i] + 1'b1;
        end
      end
      grant[i] = compete[i] && (32'(rank[i]) < PIPES);
    end
  end

  assign picked = grant | drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q    <= '0;
      discard_q  <= '0;
      rotation_q <= '0;
    end else begin
      grant_q    <= grant;
      discard_q  <= drop;
      rotation_q <= (32'(rotation_q) == CFG.ports - 1) ? '0 : rotation_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int pd = 0; pd < NPD; pd++) begin
      chosen_ptr_q[pd] <= head_ptr_q[pd];
      lane_q[pd]       <= PIPE_W'(rank[pd]);
    end
  end

  // SELECT
  for (genvar pd = 0; pd < NPD; pd++) begin : g_chosen
    assign discard_valid_o[pd] = discard_q[pd];
    assign discard_slot_o[pd]  = chosen[pd].slot;
  end

  always_comb begin
    for (int lane = 0; lane < PIPES; lane++) begin
      pipe_valid_o[lane] = 1'b0;
      pipe_key_o[lane]   = '0;
      pipe_block_o[lane] = '0;
      pipe_tag_o[lane]   = '0;
      for (int pd = 0; pd < NPD; pd++) begin
        if (grant_q[pd] && 32'(lane_q[pd]) == lane) begin
          pipe_valid_o[lane]    = 1'b1;
          pipe_key_o[lane]      = pipe_key_o[lane] | chosen[pd].key;
          pipe_block_o[lane]    = pipe_block_o[lane] | chosen[pd].cb;
          pipe_tag_o[lane].pd   = pipe_tag_o[lane].pd | PD_W'(pd);
          pipe_tag_o[lane].slot = pipe_tag_o[lane].slot | chosen[pd].slot;
        end
      end
    end
  end

  // TRANSMIT BACKLOG
  // One room serves every port. A 25G port that takes a beat a cycle alone
  // holds at most 19 blocks, well inside it.
  logic [BACKLOG_W-1:0] backlog_q;
  logic [BACKLOG_W-1:0] backlog_next;
  logic [  TALLY_W-1:0] tx_grants;

  always_comb begin
    tx_grants = '0;
    for (int port = 0; port < int'(CFG.ports); port++) begin
      tx_grants = tx_grants + TALLY_W'(grant_q[2*port+int'(TX_DIR)]);
    end
  end

  assign backlog_next = backlog_q + BACKLOG_W'($countones(
      tx_tick_i
  )) - BACKLOG_W'(tx_grants) - BACKLOG_W'($countones(
      tx_cancel_i
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_q    <= '0;
      backlog_ok_o <= '0;
    end else begin
      backlog_q    <= backlog_next;
      // Ticks reach us one cycle after their beats are admitted, so the room
      // kept covers two cycles of admissions on every port.
      backlog_ok_o <= {CFG.ports{(32'(backlog_next) + 2 * CFG.ports) <= CFG.tx_backlog}};
    end
  end

  // COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_discards_o <= '0;
      for (int lane = 0; lane < PIPES; lane++) begin
        issued_o[lane] <= '0;
      end
    end else begin
      rx_discards_o <= rx_discards_o + STAT_W'($countones(discard_q));
      for (int lane = 0; lane < PIPES; lane++) begin
        issued_o[lane] <= issued_o[lane] + STAT_W'(pipe_valid_o[lane]);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NPD-1:0] tx_mask;
  for (genvar pd = 0; pd < NPD; pd++) begin : g_tx_mask
    assign tx_mask[pd] = (pd % 2) == int'(TX_DIR);
  end

  grant_limit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(grant_q) <= PIPES);

  grant_or_discard_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_q & discard_q) == '0);

  no_tx_discard_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (discard_q & tx_mask) == '0);

  held_grants_nothing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(hold_i) |-> pipe_valid_o == '0);

  backlog_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(backlog_q) <= CFG.tx_backlog);

  backlog_underflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(backlog_q) + 32'($countones(
      tx_tick_i
  )) >= 32'(tx_grants) + 32'($countones(
      tx_cancel_i
  )));

  for (genvar pd = 0; pd < NPD; pd++) begin : g_queue_checks
    req_t offered;
    assign offered = req_i[pd];

    queue_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(pending_q[pd]) + 32'(grant_q[pd] || discard_q[pd]) <= QUEUE_DEPTH);

    // A held copy stands in for $past, which Verilator gets wrong on an
    // element of an unpacked port array.
    req_t offered_q;
    logic held_q;

    always_ff @(posedge clk_i) begin
      offered_q <= offered;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q <= 1'b0;
      end else begin
        held_q <= req_valid_i[pd] && !req_ready_o[pd];
      end
    end

    request_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q |-> req_valid_i[pd] && offered == offered_q);

    pick_live_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) picked[pd] |-> live[pd]);
  end

  for (genvar lane = 0; lane < PIPES; lane++) begin : g_lane_checks
    logic [NPD-1:0] sources;
    for (genvar pd = 0; pd < NPD; pd++) begin : g_sources
      assign sources[pd] = grant_q[pd] && (32'(lane_q[pd]) == lane);
    end

    one_source_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sources));
  end
`endif

endmodule
