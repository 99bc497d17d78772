// Earliest-deadline model and stimulus for one keystream scheduler.
module lve_ks_sched_check
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = LVE_CFG_DEFAULT
) (
    output logic done_o,
    output int   errors_o,
    output int   checks_o
);

  localparam int PORTS = CFG.ports;
  localparam int NPD = 2 * PORTS;
  localparam int PIPES = CFG.pipelines;
  localparam int PERIOD = 4;
  localparam int OFFSET = KS_DEADLINE_OFFSET;
  localparam int TX = int'(tx_dir(CFG.role));
  localparam int RX = int'(rx_dir(CFG.role));
  localparam string NAME = (CFG.role == ROLE_ONU) ? "ONU" : (CFG.beat_bytes > 8) ? "25G" : "OLT";
  // Decisions reach the CB generator 10 cycles after a fragment's first beat
  // plus the merge wait, at most 7 for transmit and 3 for receive at 25G, and
  // it offers their blocks from the next cycle.
  localparam int TX_DECISION = 18;
  localparam int RX_DECISION = 14;
  // Receive window contract in 1/64 byte: 16 line bytes a block
  localparam int RX_CAP = 2423;
  localparam int RX_RATE = 375;
  localparam int RX_COST = 1024;
  localparam int SOLO_CYCLES = 2000;
  localparam int LINE_CYCLES = 6000;

  typedef enum int {
    PHASE_FEASIBLE,
    PHASE_TIES,
    PHASE_BOUNDARY,
    PHASE_OVERLOAD,
    PHASE_HOLD,
    PHASE_DRAIN,
    PHASE_LINE
  } phase_e;

  localparam int PHASES = 7;

  typedef struct {
    lve_ks_req_t req;
    int          created;
    int          ready_at;  // first cycle the CB generator may offer it
    int          accepted;
    bit          feasible;
    phase_e      phase;
  } item_t;

  // DUT
  logic                      clk;
  logic                      rst_n;
  logic        [STAMP_W-1:0] stamp;
  logic        [    NPD-1:0] req_valid;
  lve_ks_req_t               req           [  NPD];
  logic        [    NPD-1:0] req_ready;
  logic        [  PIPES-1:0] pipe_valid;
  logic        [  KEY_W-1:0] pipe_key      [PIPES];
  logic        [BLOCK_W-1:0] pipe_block    [PIPES];
  lve_ks_tag_t               pipe_tag      [PIPES];
  logic        [    NPD-1:0] discard_valid;
  logic        [ RING_W-1:0] discard_slot  [  NPD];
  logic        [  PORTS-1:0] tx_tick;
  logic        [  PORTS-1:0] tx_cancel;
  logic        [  PORTS-1:0] backlog_ok;
  logic                      hold;
  logic        [ STAT_W-1:0] issued        [PIPES];
  logic        [ STAT_W-1:0] rx_discards;

  lve_ks_sched #(
      .CFG(CFG)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .stamp_i        (stamp),
      .req_valid_i    (req_valid),
      .req_i          (req),
      .req_ready_o    (req_ready),
      .pipe_valid_o   (pipe_valid),
      .pipe_key_o     (pipe_key),
      .pipe_block_o   (pipe_block),
      .pipe_tag_o     (pipe_tag),
      .discard_valid_o(discard_valid),
      .discard_slot_o (discard_slot),
      .tx_tick_i      (tx_tick),
      .tx_cancel_i    (tx_cancel),
      .backlog_ok_o   (backlog_ok),
      .hold_i         (hold),
      .issued_o       (issued),
      .rx_discards_o  (rx_discards)
  );

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // MODEL STATE
  item_t  source        [   NPD] [$];
  item_t  queued        [   NPD] [$];
  int     cycle;
  int     errors        [PHASES];
  int     checks        [PHASES];
  int     pending_cancel[ PORTS];
  int     serial;
  int     backlog;
  int     tx_left       [ PORTS];  // beats left in the transmit fragment
  int     tx_decided    [ PORTS];  // its decision cycle
  int     tx_started    [ PORTS];
  int     rx_bucket     [ PORTS];
  int     line_misses;
  int     line_discards;
  int     line_tx_beats [ PORTS];
  int     solo_beats;
  longint lane_issued   [ PIPES];
  longint discards;
  longint grants_total;
  int     receive_first;
  phase_e phase;

  function automatic int max(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic bit is_rx(int pd);
    return (pd % 2) == RX;
  endfunction

  function automatic int tx_pd(int port);
    return 2 * port + TX;
  endfunction

  function automatic int rx_pd(int port);
    return 2 * port + RX;
  endfunction

  // Wrapping stamp comparison: a is strictly after b.
  function automatic bit later_than(int a, int b);
    logic [STAMP_W-1:0] difference;
    difference = STAMP_W'(a - b);
    return difference != 0 && !difference[STAMP_W-1];
  endfunction

  function automatic bit precedes(int pd_a, int pd_b);
    int deadline_a = queued[pd_a][0].req.deadline;
    int deadline_b = queued[pd_b][0].req.deadline;
    if (deadline_a != deadline_b) return later_than(deadline_b, deadline_a);
    return is_rx(pd_a) && !is_rx(pd_b);
  endfunction

  task automatic fail(string what);
    $display("%s cycle %0d phase %s: %s", NAME, cycle, phase.name(), what);
    errors[phase]++;
  endtask

  task automatic pass();
    checks[phase]++;
  endtask

  function automatic lve_ks_req_t make_request(int pd, int slack);
    lve_ks_req_t made;
    made.key = {$urandom(), $urandom(), $urandom(), $urandom()};
    made.cb = {$urandom(), $urandom(), $urandom(), $urandom()};
    made.slot = RING_W'(serial);
    made.deadline = STAMP_W'(cycle + slack);
    serial++;
    return made;
  endfunction

  task automatic create(int pd, int slack, bit feasible, int ready_at = 0);
    item_t item;
    item.req = make_request(pd, slack);
    item.created = cycle;
    item.ready_at = (ready_at > cycle) ? ready_at : cycle;
    item.accepted = -1;
    item.feasible = feasible;
    item.phase = phase;
    source[pd].push_back(item);
  endtask

  // CHECK ONE CYCLE
  // Outputs of cycle c come from the pick of cycle c - 1, which saw every
  // request accepted up to cycle c - 2 and the hold input of that cycle.
  task automatic check_outputs();
    bit head[NPD];
    bit granted[NPD];
    bit dropped[NPD];
    bit eligible[NPD];
    int lane_of[NPD];
    int eligible_count;
    int granted_count;

    for (int pd = 0; pd < NPD; pd++) begin
      head[pd] = queued[pd].size() > 0 && queued[pd][0].accepted <= cycle - 2;
      granted[pd] = 1'b0;
      dropped[pd] = discard_valid[pd];
    end

    for (int lane = 0; lane < PIPES; lane++) begin
      if (pipe_valid[lane]) begin
        int pd = int'(pipe_tag[lane].pd);
        lane_issued[lane]++;
        grants_total++;
        if (pd >= NPD || pipe_tag[lane].kat) begin
          fail($sformatf("lane %0d carries a bad tag %p", lane, pipe_tag[lane]));
          continue;
        end
        if (granted[pd]) fail($sformatf("pd %0d granted twice", pd));
        granted[pd] = 1'b1;
        lane_of[pd] = lane;
      end
    end

    eligible_count = 0;
    granted_count  = 0;
    for (int pd = 0; pd < NPD; pd++) begin
      bit late;
      if (!head[pd]) begin
        if (granted[pd] || dropped[pd]) fail($sformatf("pd %0d picked with no head", pd));
        eligible[pd] = 1'b0;
        continue;
      end
      late = is_rx(pd) && later_than(cycle, queued[pd][0].req.deadline);
      eligible[pd] = !late && !hold;
      if (eligible[pd]) eligible_count++;
      if (granted[pd]) granted_count++;
      if (late) begin
        if (dropped[pd]) pass();
        else fail($sformatf("late receive head of pd %0d not discarded", pd));
      end else if (dropped[pd]) begin
        fail($sformatf("pd %0d discarded on time (deadline %0d)", pd, queued[pd][0].req.deadline));
      end
      if (granted[pd] && !eligible[pd]) fail($sformatf("pd %0d granted while not eligible", pd));
      if (dropped[pd] && discard_slot[pd] != queued[pd][0].req.slot)
        fail($sformatf(
             "pd %0d discard slot %0d, expected %0d", pd, discard_slot[pd], queued[pd][0].req.slot
             ));
      if (granted[pd]) begin
        int lane = lane_of[pd];
        if (pipe_key[lane] !== queued[pd][0].req.key || pipe_block[lane] !== queued[pd][0].req.cb
            || pipe_tag[lane].slot !== queued[pd][0].req.slot)
          fail($sformatf("pd %0d lane %0d carries another request", pd, lane));
        else pass();
      end
    end

    // Work conserving and earliest deadline first
    if (granted_count != ((eligible_count < PIPES) ? eligible_count : PIPES))
      fail($sformatf("%0d grants for %0d eligible heads", granted_count, eligible_count));
    for (int pd = 0; pd < NPD; pd++) begin
      if (!granted[pd]) continue;
      for (int other = 0; other < NPD; other++) begin
        if (is_rx(
                pd
            ) && !is_rx(
                other
            ) && eligible[other] && !granted[other] &&
                queued[other][0].req.deadline == queued[pd][0].req.deadline)
          receive_first++;
        if (eligible[other] && !granted[other] && precedes(other, pd))
          fail($sformatf(
               "pd %0d (deadline %0d) granted ahead of pd %0d (deadline %0d)",
               pd,
               queued[pd][0].req.deadline,
               other,
               queued[other][0].req.deadline
               ));
      end
    end

    // Deadlines and retirement
    for (int pd = 0; pd < NPD; pd++) begin
      if (granted[pd] || dropped[pd]) begin
        item_t done = queued[pd].pop_front();
        if (granted[pd] && !is_rx(pd)) backlog--;
        if (dropped[pd]) discards++;
        if (dropped[pd] && done.phase == PHASE_LINE) line_discards++;
        if (done.feasible) begin
          if (dropped[pd]) fail($sformatf("feasible request of pd %0d discarded", pd));
          else if (later_than(cycle, done.req.deadline)) begin
            fail($sformatf("feasible request of pd %0d granted late", pd));
            if (done.phase == PHASE_LINE) line_misses++;
          end else pass();
        end
      end
    end
  endtask

  // BACKLOG CHECK
  // The flags must be exact: room for every port to admit twice more.
  task automatic check_backlog();
    logic [PORTS-1:0] expected = {PORTS{(backlog + 2 * PORTS) <= int'(CFG.tx_backlog)}};
    if (backlog < 0 || backlog > int'(CFG.tx_backlog)) fail($sformatf("backlog %0d", backlog));
    if (backlog_ok !== expected)
      fail($sformatf("backlog_ok %b with backlog %0d, expected %b", backlog_ok, backlog, expected));
    else pass();
  endtask

  task automatic admit(int port);
    tx_tick[port] = 1'b1;
    backlog++;
  endtask

  // STIMULUS
  // Every port-direction offers its oldest request. Transmit blocks are
  // admitted only while backlog_ok is high, as the intake does.
  task automatic drive(int step);
    int tx_percent;
    int rx_percent;
    int slack_low;
    int slack_high;
    bit feasible;

    case (phase)
      PHASE_FEASIBLE: begin
        tx_percent = 20;
        rx_percent = 12;
        slack_low  = OFFSET;
        slack_high = OFFSET;
        feasible   = 1'b1;
      end
      PHASE_OVERLOAD: begin
        tx_percent = 70;
        rx_percent = 60;
        slack_low  = 3;
        slack_high = OFFSET;
        feasible   = 1'b0;
      end
      PHASE_HOLD: begin
        tx_percent = 15;
        rx_percent = 15;
        slack_low  = 6;
        slack_high = OFFSET;
        feasible   = 1'b0;
      end
      default: begin
        tx_percent = 0;
        rx_percent = 0;
        slack_low  = OFFSET;
        slack_high = OFFSET;
        feasible   = 1'b1;
      end
    endcase

    for (int port = 0; port < PORTS; port++) begin
      if (pending_cancel[port] > 0 && $urandom_range(1) == 1) begin
        tx_cancel[port] = 1'b1;
        pending_cancel[port]--;
        backlog--;
      end
    end

    // All port-directions at once, with one deadline, every eight cycles
    if (phase == PHASE_TIES && cycle % 8 == 0) begin
      for (int pd = 0; pd < NPD; pd++) begin
        if (!is_rx(pd)) begin
          if (!backlog_ok[pd/2]) continue;
          admit(pd / 2);
        end
        create(pd, OFFSET, 1'b1);
      end
    end

    for (int port = 0; port < PORTS; port++) begin
      if (backlog_ok[port] && !tx_tick[port] && $urandom_range(99) < tx_percent) begin
        admit(port);
        if ($urandom_range(99) < 15) pending_cancel[port]++;
        else create(tx_pd(port), $urandom_range(slack_high, slack_low), feasible);
      end
      if ($urandom_range(99) < rx_percent)
        create(rx_pd(port), $urandom_range(slack_high, slack_low), feasible);
    end

    if (phase == PHASE_BOUNDARY && step % 8 == 0) boundary_step(step / 8);
    if (phase == PHASE_LINE) line_step(step);

    for (int pd = 0; pd < NPD; pd++) begin
      req_valid[pd] = source[pd].size() > 0 && source[pd][0].ready_at <= cycle;
      if (req_valid[pd]) req[pd] = source[pd][0].req;
      else req[pd] = lve_ks_req_t'({$urandom(), $urandom(), $urandom()});
      if (req_valid[pd] && req_ready[pd]) begin
        item_t item = source[pd].pop_front();
        item.accepted = cycle;
        queued[pd].push_back(item);
      end
    end
  endtask

  // Single requests at the edge of their deadline on an idle scheduler: a
  // request accepted in cycle a can enter a pipeline in a + 2 at the earliest.
  task automatic boundary_step(int step);
    int slack = step % 4;
    int pd = rx_pd((step / 4) % PORTS);
    if (step % 16 == 15) begin
      pd = tx_pd((step / 16) % PORTS);
      if (!backlog_ok[pd/2]) return;
      admit(pd / 2);
      create(pd, 1, 1'b0);
    end else begin
      create(pd, slack, slack >= 2);
    end
  endtask

  // LINE RATE
  // Transmit port 0 alone first, then every transmit port, offers a beat a
  // cycle, each a block, in fragments of up to 1,024 beats with a packet
  // start at most every two cycles. Its blocks are offered from the
  // fragment's decision on, so those admitted before it come back to back
  // with block 0's slack. Every receive port sends a block whenever its
  // window contract allows, and all of them start full together. Receive
  // blocks come with their decision at the worst receive merge wait. No
  // transmit block may miss.
  task automatic line_step(int step);
    bit solo = step < SOLO_CYCLES;
    for (int port = 0; port < PORTS; port++) begin
      if ((port == 0 || !solo) && backlog_ok[port]
          && (tx_left[port] > 0 || cycle - tx_started[port] >= 2)) begin
        if (tx_left[port] == 0) begin
          tx_left[port] = ($urandom_range(3) == 0) ? $urandom_range(4, 1)
                                                   : $urandom_range(1024, 1);
          tx_started[port] = cycle;
          tx_decided[port] = cycle + TX_DECISION;
        end
        tx_left[port]--;
        if (solo) solo_beats++;
        else line_tx_beats[port]++;
        admit(port);
        create(tx_pd(port), OFFSET, 1'b1, max(tx_decided[port], cycle + 2));
      end
      if (rx_bucket[port] >= RX_COST) begin
        rx_bucket[port] -= RX_COST;
        create(rx_pd(port), OFFSET, 1'b0, cycle + RX_DECISION);
      end
      rx_bucket[port] = (rx_bucket[port] + RX_RATE > RX_CAP) ? RX_CAP : rx_bucket[port] + RX_RATE;
    end
  endtask

  task automatic run_phase(phase_e which, int cycles);
    phase = which;
    for (int step = 0; step < cycles; step++) begin
      @(negedge clk);
      check_backlog();
      check_outputs();
      hold = (which == PHASE_HOLD) && (step % 200) >= 60 && (step % 200) < 110;
      stamp = STAMP_W'(cycle);
      tx_tick = '0;
      tx_cancel = '0;
      drive(step);
      cycle++;
    end
  endtask

  // SEQUENCE
  initial begin
    done_o = 1'b0;
    errors_o = 0;
    checks_o = 0;
    rst_n = 1'b1;
    hold = 1'b0;
    req_valid = '0;
    tx_tick = '0;
    tx_cancel = '0;
    stamp = '0;
    cycle = 0;
    serial = 0;
    backlog = 0;
    discards = 0;
    grants_total = 0;
    receive_first = 0;
    for (int lane = 0; lane < PIPES; lane++) lane_issued[lane] = 0;
    for (int i = 0; i < PHASES; i++) begin
      errors[i] = 0;
      checks[i] = 0;
    end
    for (int port = 0; port < PORTS; port++) begin
      pending_cancel[port] = 0;
      tx_left[port] = 0;
      tx_started[port] = -2;
      rx_bucket[port] = RX_CAP;
      line_tx_beats[port] = 0;
    end
    line_misses = 0;
    solo_beats = 0;
    line_discards = 0;
    for (int pd = 0; pd < NPD; pd++) req[pd] = '0;

    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    stamp = STAMP_W'(cycle);
    cycle++;
    @(negedge clk);
    stamp = STAMP_W'(cycle);
    cycle++;

    run_phase(PHASE_FEASIBLE, 4000);
    run_phase(PHASE_TIES, 800);
    run_phase(PHASE_BOUNDARY, 1200);
    run_phase(PHASE_OVERLOAD, 3000);
    run_phase(PHASE_DRAIN, 200);
    run_phase(PHASE_HOLD, 2000);
    run_phase(PHASE_DRAIN, 300);
    if (CFG.beat_bytes > 8) begin
      run_phase(PHASE_LINE, SOLO_CYCLES + LINE_CYCLES);
      run_phase(PHASE_DRAIN, 300);
    end

    // Totals against the scheduler's own counters
    phase = PHASE_DRAIN;
    for (int pd = 0; pd < NPD; pd++) begin
      if (source[pd].size() != 0 || queued[pd].size() != 0)
        fail($sformatf("pd %0d still holds %0d requests", pd, source[pd].size() + queued[pd].size()
             ));
    end
    for (int lane = 0; lane < PIPES; lane++) begin
      if (longint'(issued[lane]) != lane_issued[lane])
        fail($sformatf("issued[%0d] %0d, counted %0d", lane, issued[lane], lane_issued[lane]));
      else pass();
    end
    if (longint'(rx_discards) != discards)
      fail($sformatf("rx_discards %0d, counted %0d", rx_discards, discards));
    else pass();
    if (discards == 0) fail("overload caused no receive discard");
    if (receive_first == 0) fail("no tie between a receive and a transmit head was decided");
    if (grants_total < 2500 * PIPES) fail($sformatf("only %0d grants", grants_total));

    if (CFG.beat_bytes > 8) begin
      // A port alone takes a beat a cycle but for its first decision's wait,
      // and the line rate of a 25G port is 0.37 blocks a cycle.
      if (solo_beats < SOLO_CYCLES - 2 * TX_DECISION)
        fail($sformatf("transmit port 0 alone took %0d beats in %0d cycles", solo_beats,
                       SOLO_CYCLES));
      else pass();
      for (int port = 0; port < PORTS; port++) begin
        if (line_tx_beats[port] * 100 < 37 * LINE_CYCLES)
          fail($sformatf("transmit port %0d took %0d beats in %0d cycles", port,
                         line_tx_beats[port], LINE_CYCLES));
        else pass();
      end
      $display("%s at line rate: transmit port 0 alone took %0d beats in %0d cycles", NAME,
               solo_beats, SOLO_CYCLES);
      for (int port = 0; port < PORTS; port++) begin
        $display("%s at line rate: transmit port %0d took %0d beats in %0d cycles", NAME, port,
                 line_tx_beats[port], LINE_CYCLES);
      end
      $display("%s at line rate: %0d transmit misses, %0d receive discards", NAME, line_misses,
               line_discards);
    end

    for (int i = 0; i < PHASES; i++) begin
      automatic phase_e named = phase_e'(i);
      $display("%s %s: %0d checks, %0d errors", NAME, named.name(), checks[i], errors[i]);
      checks_o += checks[i];
      errors_o += errors[i];
    end
    $display("%s: %0d grants, %0d receive discards, %0d ties to receive", NAME, grants_total,
             discards, receive_first);
    done_o = 1'b1;
  end

endmodule
