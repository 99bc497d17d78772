// Statistics of one build against a model of its counters.
module tb_lve_err_stats_bench
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = LVE_CFG_DEFAULT
) (
    output bit done_o,
    output int passed_o,
    output int failed_o
);

  localparam string BUILD = (CFG.beat_bytes == 16) ? "25G build" : "default build";
  localparam int NPD = 2 * CFG.ports;
  localparam int CLS_W = $bits(lve_err_e);
  localparam int PERIOD = 4;
  localparam int HISTORY = 16;  // cycles of events kept for the delayed checks
  localparam int MAX_LATENCY = 4;
  // Width of each byte field of an event, and its largest value
  localparam int BYTES_W = ($bits(lve_stat_ev_t) - $bits(lve_err_e) - 1) / 2;
  localparam int MAX_BYTES = (1 << BYTES_W) - 1;
  localparam int MAX_MESSAGES = 20;

  // Four maximal events a cycle on class none need this many cycles to carry
  // the byte counters past bit 32.
  localparam int WIDE_CYCLES = int'((longint'(1) << 32) / (4 * MAX_BYTES)) + 100;

  // Fragments of 16,384 bytes or more, up to the longest frame
  localparam int LONG_CUT = 16384;
  localparam int LONG_MIN = 16800;
  localparam int LONG_MAX = 33600;
  localparam int LONGEST = 524280;

  typedef enum int {
    PHASE_MIXED,
    PHASE_DENSE,
    PHASE_SPARSE,
    PHASE_PAIRED,
    PHASE_WIDE,
    PHASE_IDLE,
    PHASE_SWEEP,
    PHASE_SCRIPT
  } phase_e;

  // DUT
  logic                                    clk;
  logic                                    rst_n;
  logic         [        NPD-1:0]          intake_valid;
  lve_stat_ev_t                            intake_ev      [NPD];
  logic         [        NPD-1:0]          combine_valid;
  lve_stat_ev_t                            combine_ev     [NPD];
  logic                                    snap;
  lve_pd_t                                 snap_pd;
  logic         [      CLS_W-1:0]          snap_cls;
  logic         [     STAT_W-1:0]          snap_frags;
  logic         [     STAT_W-1:0]          snap_bytes;
  logic         [NUM_CLASSES-1:1]          counted;

  lve_err_stats #(
      .CFG(CFG)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .intake_valid_i (intake_valid),
      .intake_ev_i    (intake_ev),
      .combine_valid_i(combine_valid),
      .combine_ev_i   (combine_ev),
      .snap_i         (snap),
      .snap_pd_i      (snap_pd),
      .snap_cls_i     (snap_cls),
      .snap_frags_o   (snap_frags),
      .snap_bytes_o   (snap_bytes),
      .counted_o      (counted)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // GATED CLOCKS
  // The clock of a counter pair ticks once in each cycle in which an event
  // changes either counter, and the snapshot clock once for each snapshot.
  int gated_ticks    [NPD] [NUM_CLASSES];
  int ticks_base     [NPD] [NUM_CLASSES];
  int ticks_due      [NPD] [NUM_CLASSES];
  int snap_ticks;
  int snap_ticks_base;
  int snap_ticks_due;

  for (genvar pd = 0; pd < NPD; pd++) begin : g_ticks
    for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
      int ticks = 0;

      always @(posedge dut.g_port_dir[pd].g_class[cls].counter_clk) ticks++;

      assign gated_ticks[pd][cls] = ticks;
    end
  end

  initial snap_ticks = 0;
  always @(posedge dut.snap_clk) snap_ticks++;

  // MODEL
  // Counters as a snapshot taken now must show them, and the increments of
  // the recent cycles that it cannot show yet.
  longint                        frags_seen     [NPD] [NUM_CLASSES];
  longint                        bytes_seen     [NPD] [NUM_CLASSES];
  longint                        frags_delta    [HISTORY] [NPD] [NUM_CLASSES];
  longint                        bytes_delta    [HISTORY] [NPD] [NUM_CLASSES];
  logic   [NUM_CLASSES-1:1]      counted_due    [HISTORY];
  bit                            snap_due       [HISTORY];
  longint                        snap_frags_due [HISTORY];
  longint                        snap_bytes_due [HISTORY];
  longint                        shown_frags;
  longint                        shown_bytes;

  int     cycle;
  int     event_latency;
  int     read_latency;
  int     counted_latency;
  int     sweep_index;
  int     passed;
  int     failed;

  // Stimulus that the checks rely on
  int     intake_sent_events;
  int     paired_cycles;
  int     racing_snaps;
  int     snaps_checked;
  int     pulses_expected;
  int     scripted_races;

  // Scripted cycles
  localparam int SCRIPT_CYCLES = 128;

  logic         [NPD-1:0] script_intake_valid [SCRIPT_CYCLES];
  lve_stat_ev_t           script_intake_ev    [SCRIPT_CYCLES] [NPD];
  logic         [NPD-1:0] script_combine_valid[SCRIPT_CYCLES];
  lve_stat_ev_t           script_combine_ev   [SCRIPT_CYCLES] [NPD];
  bit                     script_snap         [SCRIPT_CYCLES];
  int                     script_snap_pd      [SCRIPT_CYCLES];
  int                     script_snap_cls     [SCRIPT_CYCLES];
  bit                     script_expect       [SCRIPT_CYCLES];
  longint                 script_frags        [SCRIPT_CYCLES];
  longint                 script_bytes        [SCRIPT_CYCLES];
  string                  script_what         [SCRIPT_CYCLES];
  int                     script_length;
  int                     script_index;

  function automatic int slot_of(int at);
    return ((at % HISTORY) + HISTORY) % HISTORY;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_MESSAGES) $error("%s, cycle %0d: %s", BUILD, cycle, what);
    end
  endtask

  task automatic clear_inputs();
    intake_valid = '0;
    combine_valid = '0;
    for (int pd = 0; pd < NPD; pd++) begin
      intake_ev[pd]  = '0;
      combine_ev[pd] = '0;
    end
    snap = 1'b0;
    snap_pd = '0;
    snap_cls = '0;
  endtask

  // The gates open in reset and once more in the first cycle after it, so
  // that the counters clear without a falling edge of the reset.
  task automatic apply_reset();
    int released_ticks[NPD][NUM_CLASSES];
    int released_snap_ticks;

    rst_n = 1'b0;
    clear_inputs();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    released_ticks = gated_ticks;
    released_snap_ticks = snap_ticks;
    @(negedge clk);
    for (int pd = 0; pd < NPD; pd++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        check(gated_ticks[pd][cls] - released_ticks[pd][cls] == 1, $sformatf(
              "pd %0d class %0d: counter clock ticked %0d times after reset", pd, cls,
              gated_ticks[pd][cls] - released_ticks[pd][cls]));
      end
    end
    check(snap_ticks - released_snap_ticks == 1, $sformatf(
          "snapshot clock ticked %0d times after reset", snap_ticks - released_snap_ticks));
  endtask

  task automatic clear_model();
    for (int pd = 0; pd < NPD; pd++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        frags_seen[pd][cls] = 0;
        bytes_seen[pd][cls] = 0;
        ticks_base[pd][cls] = gated_ticks[pd][cls];
        ticks_due[pd][cls] = 0;
      end
    end
    snap_ticks_base = snap_ticks;
    snap_ticks_due = 0;
    for (int slot = 0; slot < HISTORY; slot++) begin
      for (int pd = 0; pd < NPD; pd++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          frags_delta[slot][pd][cls] = 0;
          bytes_delta[slot][pd][cls] = 0;
        end
      end
      counted_due[slot] = '0;
      snap_due[slot] = 1'b0;
    end
    shown_frags = 0;
    shown_bytes = 0;
  endtask

  // Frag goes to the fragments of the class, sent bytes to the bytes of class
  // none and dropped bytes to the bytes of the class.
  task automatic count_event(int slot, int pd, lve_stat_ev_t ev);
    int cls = int'(ev.cls);
    frags_delta[slot][pd][cls] += longint'(ev.frag);
    bytes_delta[slot][pd][int'(ERR_NONE)] += longint'(ev.sent_bytes);
    bytes_delta[slot][pd][cls] += longint'(ev.drop_bytes);
    if (cls != int'(ERR_NONE) && (ev.frag || ev.drop_bytes != 0)) counted_due[slot][cls] = 1'b1;
  endtask

  // STIMULUS
  function automatic logic [BYTES_W-1:0] random_length(int zero_percent);
    int pick = $urandom_range(99);
    if (pick < zero_percent) return '0;
    if (pick < zero_percent + 10) return BYTES_W'(MAX_BYTES);
    return BYTES_W'($urandom_range(MAX_BYTES, 1));
  endfunction

  function automatic lve_stat_ev_t random_event();
    lve_stat_ev_t ev;
    ev.cls = ($urandom_range(99) < 30) ? ERR_NONE : lve_err_e'($urandom_range(NUM_CLASSES - 1, 1));
    ev.frag = 1'($urandom_range(1));
    ev.sent_bytes = random_length(30);
    ev.drop_bytes = random_length(40);
    return ev;
  endfunction

  function automatic lve_stat_ev_t widest_event();
    lve_stat_ev_t ev;
    ev.cls = ERR_NONE;
    ev.frag = 1'b1;
    ev.sent_bytes = BYTES_W'(MAX_BYTES);
    ev.drop_bytes = BYTES_W'(MAX_BYTES);
    return ev;
  endfunction

  task automatic drive_events(phase_e phase, int slot);
    int percent;
    clear_inputs();
    case (phase)
      PHASE_MIXED: percent = 40;
      PHASE_DENSE: percent = 90;
      PHASE_SPARSE: percent = 5;
      PHASE_PAIRED: percent = 100;
      PHASE_WIDE: percent = 100;
      default: percent = 0;
    endcase

    for (int pd = 0; pd < NPD; pd++) begin
      if (phase == PHASE_SCRIPT) begin
        intake_ev[pd]  = script_intake_ev[script_index][pd];
        combine_ev[pd] = script_combine_ev[script_index][pd];
      end else if (phase == PHASE_WIDE) begin
        intake_ev[pd]  = widest_event();
        combine_ev[pd] = widest_event();
      end else begin
        intake_ev[pd]  = random_event();
        combine_ev[pd] = random_event();
      end
      if (phase == PHASE_SCRIPT) begin
        intake_valid[pd]  = script_intake_valid[script_index][pd];
        combine_valid[pd] = script_combine_valid[script_index][pd];
      end else if (phase == PHASE_PAIRED) begin
        if ($urandom_range(1) == 1) combine_ev[pd].cls = intake_ev[pd].cls;
        intake_valid[pd]  = 1'($urandom_range(1));
        combine_valid[pd] = intake_valid[pd];
      end else begin
        intake_valid[pd]  = $urandom_range(99) < percent;
        combine_valid[pd] = $urandom_range(99) < percent;
      end

      if (intake_valid[pd]) begin
        count_event(slot, pd, intake_ev[pd]);
        if (intake_ev[pd].sent_bytes != 0) intake_sent_events++;
      end
      if (combine_valid[pd]) count_event(slot, pd, combine_ev[pd]);
      if (intake_valid[pd] && combine_valid[pd]) paired_cycles++;
    end
  endtask

  task automatic drive_snapshot(phase_e phase);
    int pd;
    int cls;
    int racing;
    if (phase == PHASE_SWEEP) begin
      snap = sweep_index < NPD * NUM_CLASSES;
      pd = sweep_index / NUM_CLASSES;
      cls = sweep_index % NUM_CLASSES;
      sweep_index++;
    end else if (phase == PHASE_SCRIPT) begin
      snap = script_snap[script_index];
      pd = script_snap_pd[script_index];
      cls = script_snap_cls[script_index];
    end else begin
      snap = $urandom_range(99) < 40;
      pd = $urandom_range(NPD - 1);
      cls = (phase == PHASE_WIDE && $urandom_range(1) == 1) ? 0 : $urandom_range(NUM_CLASSES - 1);
    end
    snap_pd  = lve_pd_t'(pd);
    snap_cls = CLS_W'(cls);
    if (!snap) return;
    snap_ticks_due++;

    snap_due[slot_of(cycle + read_latency)] = 1'b1;
    snap_frags_due[slot_of(cycle + read_latency)] = frags_seen[pd][cls];
    snap_bytes_due[slot_of(cycle + read_latency)] = bytes_seen[pd][cls];

    // The counter takes the events of the next visible cycle at the end of
    // this one, so this snapshot must not show them.
    racing = slot_of(cycle - event_latency + 1);
    if (frags_delta[racing][pd][cls] != 0 || bytes_delta[racing][pd][cls] != 0) begin
      racing_snaps++;
      if (phase == PHASE_SCRIPT) scripted_races++;
    end
  endtask

  // ONE CYCLE
  task automatic step(phase_e phase);
    int slot = slot_of(cycle);
    int seen = slot_of(cycle - event_latency);

    for (int pd = 0; pd < NPD; pd++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        frags_seen[pd][cls] += frags_delta[seen][pd][cls];
        bytes_seen[pd][cls] += bytes_delta[seen][pd][cls];
        if (frags_delta[seen][pd][cls] != 0 || bytes_delta[seen][pd][cls] != 0) ticks_due[pd][cls]++;
      end
    end

    // Outputs
    check(counted == counted_due[slot_of(cycle - counted_latency)], $sformatf(
          "counted %b, expected %b", counted, counted_due[slot_of(cycle - counted_latency)]));
    if (counted_due[slot_of(cycle - counted_latency)] != 0) pulses_expected++;
    if (snap_due[slot]) begin
      shown_frags = snap_frags_due[slot];
      shown_bytes = snap_bytes_due[slot];
      snap_due[slot] = 1'b0;
      snaps_checked++;
    end
    check(snap_frags == STAT_W'(shown_frags), $sformatf(
          "snapshot fragments %0d, expected %0d", snap_frags, shown_frags));
    check(snap_bytes == STAT_W'(shown_bytes), $sformatf(
          "snapshot bytes %0d, expected %0d", snap_bytes, shown_bytes));

    // Inputs
    for (int pd = 0; pd < NPD; pd++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        frags_delta[slot][pd][cls] = 0;
        bytes_delta[slot][pd][cls] = 0;
      end
    end
    counted_due[slot] = '0;
    drive_events(phase, slot);
    drive_snapshot(phase);

    @(negedge clk);
    cycle++;
  endtask

  // LATENCIES
  // The rules fix no latency, so one isolated event measures them, and every
  // later check holds the design to the same values.
  task automatic measure();
    lve_stat_ev_t ev;
    logic [NUM_CLASSES-1:1] key_only;
    int pd;

    pd = $urandom_range(NPD - 1);
    ev = '{cls: ERR_KEY, frag: 1'b1, sent_bytes: '0, drop_bytes: BYTES_W'(5)};
    read_latency = -1;
    event_latency = -1;
    counted_latency = -1;
    key_only = '0;
    key_only[ERR_KEY] = 1'b1;

    // Read latency, from a snapshot long after one event
    intake_valid[pd] = 1'b1;
    intake_ev[pd] = ev;
    @(negedge clk);
    clear_inputs();
    repeat (12) @(negedge clk);
    snap = 1'b1;
    snap_pd = lve_pd_t'(pd);
    snap_cls = CLS_W'(ERR_KEY);
    for (int wait_cycles = 1; wait_cycles <= MAX_LATENCY; wait_cycles++) begin
      @(negedge clk);
      snap = 1'b0;
      if (read_latency < 0 && snap_frags == 1 && snap_bytes == 5) read_latency = wait_cycles;
    end
    check(read_latency > 0, $sformatf("no snapshot within %0d cycles", MAX_LATENCY));
    if (read_latency < 0) return;

    // Event and pulse latency, from a snapshot in every cycle after a second event
    combine_valid[pd] = 1'b1;
    combine_ev[pd] = ev;
    snap = 1'b1;
    for (int age = 1; age <= MAX_LATENCY + read_latency; age++) begin
      @(negedge clk);
      combine_valid[pd] = 1'b0;
      if (age >= read_latency && event_latency < 0 && snap_frags == 2)
        event_latency = age - read_latency;
      if (counted != '0) begin
        check(counted_latency < 0 && counted == key_only,
              $sformatf("counted %b after one event of class key", counted));
        counted_latency = age;
      end
    end
    check(event_latency >= 1, $sformatf("event to snapshot latency %0d", event_latency));
    check(counted_latency > 0, "no counted pulse");
    $display("%s: latency: event to snapshot %0d, snapshot to output %0d, event to pulse %0d",
             BUILD, event_latency, read_latency, counted_latency);
  endtask

  // SAME-CYCLE CASES
  // Two events of a port-direction in one cycle are both counted, whether
  // they share a class or not, and a snapshot in the cycle in which a counter
  // takes an event holds the value before it. Each case snapshots one counter
  // that it touches in every cycle from the event until the event shows, so
  // the per-cycle checks of step() see the snapshot in the cycle of the
  // update. The totals at the end are worked out from the rules by hand.
  // The cases are written as a table of cycles and run as the first phase.
  function automatic int script_add();
    int at = script_length;
    script_intake_valid[at] = '0;
    script_combine_valid[at] = '0;
    for (int pd = 0; pd < NPD; pd++) begin
      script_intake_ev[at][pd]  = '0;
      script_combine_ev[at][pd] = '0;
    end
    script_snap[at] = 1'b0;
    script_snap_pd[at] = 0;
    script_snap_cls[at] = 0;
    script_expect[at] = 1'b0;
    script_length++;
    return at;
  endfunction

  function automatic lve_stat_ev_t stat_event(lve_err_e cls, bit frag, int sent, int dropped);
    stat_event = '{
        cls: cls,
        frag: frag,
        sent_bytes: BYTES_W'(sent),
        drop_bytes: BYTES_W'(dropped)
    };
  endfunction

  function automatic void script_watch(int at, int pd, int cls);
    for (int age = 0; age <= event_latency + read_latency; age++) begin
      int now = (age == 0) ? at : script_add();
      script_snap[now] = 1'b1;
      script_snap_pd[now] = pd;
      script_snap_cls[now] = cls;
    end
    void'(script_add());
  endfunction

  function automatic void script_pair(int pd, lve_stat_ev_t first, lve_stat_ev_t second,
                                      int watch_cls);
    int at = script_add();
    script_intake_valid[at][pd] = 1'b1;
    script_intake_ev[at][pd] = first;
    script_combine_valid[at][pd] = 1'b1;
    script_combine_ev[at][pd] = second;
    script_watch(at, pd, watch_cls);
  endfunction

  function automatic void script_combine(int pd, lve_stat_ev_t ev, int watch_cls);
    int at = script_add();
    script_combine_valid[at][pd] = 1'b1;
    script_combine_ev[at][pd] = ev;
    script_watch(at, pd, watch_cls);
  endfunction

  function automatic void script_expect_counter(int pd, int cls, longint frags, longint bytes,
                                                string what);
    int at = script_add();
    script_snap[at] = 1'b1;
    script_snap_pd[at] = pd;
    script_snap_cls[at] = cls;
    for (int wait_cycles = 1; wait_cycles < read_latency; wait_cycles++) at = script_add();
    script_expect[at] = 1'b1;
    script_frags[at] = frags;
    script_bytes[at] = bytes;
    script_what[at] = $sformatf("%s: pd %0d class %0d", what, pd, cls);
  endfunction

  // Port-directions of the cases, spread over those of the build
  localparam int PD_WIDE = 0;
  localparam int PD_STEP = NPD / 5;
  localparam int PD_SHARED = PD_STEP;
  localparam int PD_TWO = 2 * PD_STEP;
  localparam int PD_NONE = 3 * PD_STEP;
  localparam int PD_APART = 4 * PD_STEP;
  localparam int PD_RUN = NPD - 1;
  localparam int PD_BESIDE = NPD - 2;
  localparam int PD_LONG = NPD - 3;

  function automatic void build_same_cycle_cases();
    lve_err_e first_class;
    lve_err_e second_class;
    int at;
    int header_dropped;
    int desc_sent;

    script_length = 0;
    first_class   = lve_err_e'($urandom_range(NUM_CLASSES - 1, 1));
    second_class  = lve_err_e'((int'(first_class) % (NUM_CLASSES - 1)) + 1);

    // One class from both sources, watched on that class and on class none
    for (int pass = 0; pass < 2; pass++) begin
      script_pair(PD_SHARED, stat_event(first_class, 1'b1, 100, 7),
                  stat_event(first_class, 1'b1, 200, 9),
                  (pass == 0) ? int'(first_class) : int'(ERR_NONE));
    end

    // Two classes, watched on each and on class none
    for (int pass = 0; pass < 3; pass++) begin
      script_pair(
          PD_TWO, stat_event(first_class, 1'b1, 50, 11), stat_event(second_class, 1'b1, 60, 13),
          (pass == 0) ? int'(first_class) : (pass == 1) ? int'(second_class) : int'(ERR_NONE));
    end

    // Both of class none
    script_pair(PD_NONE, stat_event(ERR_NONE, 1'b1, 70, 0), stat_event(ERR_NONE, 1'b1, 80, 0),
                int'(ERR_NONE));

    // One class, the fragment from one source and the bytes from the other
    script_pair(PD_APART, stat_event(first_class, 1'b0, 0, 5),
                stat_event(first_class, 1'b1, 0, 0), int'(first_class));

    // A whole beat of the build's width dropped at intake beside the largest
    // count an event carries, so that the class's sum passes BYTES_W bits
    script_pair(PD_WIDE, stat_event(first_class, 1'b1, 0, CFG.beat_bytes),
                stat_event(first_class, 1'b1, 0, MAX_BYTES), int'(first_class));

    // Long fragments at combine: a length fault of 16,384 bytes sent, then
    // the same fragment dropped as a frame error, a header error dropped and
    // a descriptor error flagged, each taken up to its TLAST, and the
    // longest frame dropped beside a beat and flagged
    header_dropped = $urandom_range(LONG_MAX, LONG_MIN);
    desc_sent = $urandom_range(LONG_MAX, LONG_MIN);
    script_combine(PD_LONG, stat_event(ERR_LENGTH, 1'b1, LONG_CUT, 0), int'(ERR_NONE));
    script_combine(PD_LONG, stat_event(ERR_FRAME, 1'b1, 0, LONG_CUT), int'(ERR_FRAME));
    script_pair(PD_LONG, stat_event(ERR_LENGTH, 1'b0, 0, CFG.beat_bytes),
                stat_event(ERR_HEADER, 1'b1, 0, header_dropped), int'(ERR_HEADER));
    script_combine(PD_LONG, stat_event(ERR_DESC, 1'b1, desc_sent, 0), int'(ERR_NONE));
    script_pair(PD_LONG, stat_event(ERR_DESC, 1'b0, 0, CFG.beat_bytes),
                stat_event(ERR_DESC, 1'b1, 0, LONGEST), int'(ERR_DESC));
    script_combine(PD_LONG, stat_event(ERR_HEADER, 1'b1, LONGEST, 0), int'(ERR_NONE));

    // The same counter in two cycles running, and a pair on another
    // port-direction in the second
    at = script_add();
    script_intake_valid[at][PD_RUN] = 1'b1;
    script_intake_ev[at][PD_RUN] = stat_event(first_class, 1'b1, 0, 3);
    script_snap[at] = 1'b1;
    script_snap_pd[at] = PD_RUN;
    script_snap_cls[at] = int'(first_class);
    at = script_add();
    script_combine_valid[at][PD_RUN] = 1'b1;
    script_combine_ev[at][PD_RUN] = stat_event(first_class, 1'b1, 0, 4);
    script_intake_valid[at][PD_BESIDE] = 1'b1;
    script_intake_ev[at][PD_BESIDE] = stat_event(first_class, 1'b1, 0, 1);
    script_combine_valid[at][PD_BESIDE] = 1'b1;
    script_combine_ev[at][PD_BESIDE] = stat_event(first_class, 1'b1, 0, 2);
    script_watch(at, PD_RUN, int'(first_class));

    script_expect_counter(PD_SHARED, int'(first_class), 4, 32, "one class from both sources");
    script_expect_counter(PD_SHARED, int'(ERR_NONE), 0, 600, "one class from both sources");
    script_expect_counter(PD_TWO, int'(first_class), 3, 33, "two classes");
    script_expect_counter(PD_TWO, int'(second_class), 3, 39, "two classes");
    script_expect_counter(PD_TWO, int'(ERR_NONE), 0, 330, "two classes");
    script_expect_counter(PD_NONE, int'(ERR_NONE), 2, 150, "both of class none");
    script_expect_counter(PD_APART, int'(first_class), 1, 5, "fragment and bytes apart");
    script_expect_counter(PD_APART, int'(ERR_NONE), 0, 0, "fragment and bytes apart");
    script_expect_counter(PD_RUN, int'(first_class), 2, 7, "two cycles running");
    script_expect_counter(PD_BESIDE, int'(first_class), 2, 3, "pair beside them");
    script_expect_counter(PD_WIDE, int'(first_class), 2, CFG.beat_bytes + MAX_BYTES,
                          "a beat beside the largest count");
    script_expect_counter(PD_LONG, int'(ERR_NONE), 0, LONG_CUT + desc_sent + LONGEST,
                          "long fragments");
    script_expect_counter(PD_LONG, int'(ERR_LENGTH), 1, CFG.beat_bytes, "long fragments");
    script_expect_counter(PD_LONG, int'(ERR_FRAME), 1, LONG_CUT, "long fragments");
    script_expect_counter(PD_LONG, int'(ERR_HEADER), 2, header_dropped, "long fragments");
    script_expect_counter(PD_LONG, int'(ERR_DESC), 2, LONGEST + CFG.beat_bytes,
                          "long fragments");
  endfunction

  task automatic check_script_cycle(int at);
    if (script_expect[at]) begin
      check(snap_frags == STAT_W'(script_frags[at]), $sformatf(
            "%s shows %0d fragments, expected %0d", script_what[at], snap_frags, script_frags[at]));
      check(snap_bytes == STAT_W'(script_bytes[at]), $sformatf(
            "%s shows %0d bytes, expected %0d", script_what[at], snap_bytes, script_bytes[at]));
    end
  endtask

  // SEQUENCE
  // Every phase runs through the one call of step() below, because Verilator
  // copies a task with delays, and all that it calls, at each call. The
  // scripted cases come first and run for the length of their table, and the
  // random phases start from a new reset.
  localparam int PHASES = 9;
  localparam phase_e PHASE_ORDER[PHASES] = '{
      PHASE_SCRIPT,
      PHASE_MIXED,
      PHASE_PAIRED,
      PHASE_SPARSE,
      PHASE_DENSE,
      PHASE_WIDE,
      PHASE_MIXED,
      PHASE_IDLE,
      PHASE_SWEEP
  };
  localparam int PHASE_CYCLES[PHASES] = '{
      0, 3000, 2000, 2000, 2000, WIDE_CYCLES, 1000, HISTORY, NPD * NUM_CLASSES + HISTORY
  };

  initial begin
    passed = 0;
    failed = 0;
    intake_sent_events = 0;
    paired_cycles = 0;
    racing_snaps = 0;
    snaps_checked = 0;
    pulses_expected = 0;
    scripted_races = 0;
    sweep_index = 0;
    script_length = 0;
    script_index = 0;
    rst_n = 1'b1;
    clear_inputs();
    #1;

    apply_reset();
    measure();

    if (event_latency >= 1 && read_latency >= 1 && counted_latency >= 1) begin
      for (int index = 0; index < PHASES; index++) begin
        phase_e phase;
        int cycles;

        phase  = PHASE_ORDER[index];
        cycles = PHASE_CYCLES[index];
        if (index < 2) begin
          apply_reset();
          clear_model();
          cycle = HISTORY;
        end
        if (phase == PHASE_SCRIPT) begin
          build_same_cycle_cases();
          cycles = script_length;
        end
        for (int at = 0; at < cycles; at++) begin
          if (phase == PHASE_SCRIPT) script_index = at;
          step(phase);
          if (phase == PHASE_SCRIPT) check_script_cycle(at);
        end
        if (phase == PHASE_SCRIPT) begin
          check(scripted_races >= 9, $sformatf(
                "only %0d scripted snapshots in the cycle of an update", scripted_races));
        end
      end

      check(intake_sent_events > 1000, $sformatf(
            "only %0d intake events with sent bytes", intake_sent_events));
      check(paired_cycles > 1000, $sformatf("only %0d paired events", paired_cycles));
      check(racing_snaps > 100, $sformatf("only %0d snapshots beside an update", racing_snaps));
      check(pulses_expected > 1000, $sformatf("only %0d counted pulses", pulses_expected));
      check(bytes_seen[0][int'(ERR_NONE)] > (longint'(1) << 32), "byte counter stayed below 2^32");

      for (int pd = 0; pd < NPD; pd++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          check(gated_ticks[pd][cls] - ticks_base[pd][cls] == ticks_due[pd][cls], $sformatf(
                "pd %0d class %0d: counter clock ticked %0d times for %0d updates", pd, cls,
                gated_ticks[pd][cls] - ticks_base[pd][cls], ticks_due[pd][cls]));
        end
      end
      check(snap_ticks - snap_ticks_base == snap_ticks_due, $sformatf(
            "snapshot clock ticked %0d times for %0d snapshots", snap_ticks - snap_ticks_base,
            snap_ticks_due));
    end

    $display("%s: %0d snapshots, %0d beside an update, %0d paired events, %0d counted pulses",
             BUILD, snaps_checked, racing_snaps, paired_cycles, pulses_expected);
    done_o = 1;
  end

  assign passed_o = passed;
  assign failed_o = failed;

endmodule
