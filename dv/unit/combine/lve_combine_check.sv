// Random traffic and reference model for one combine unit.
module lve_combine_check #(
    parameter lve_pkg::lve_cfg_t CFG = lve_pkg::LVE_CFG_DEFAULT,
    parameter lve_pkg::lve_dir_e DIR = lve_pkg::DIR_DS,
    parameter int PACKETS = 3000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o,
    output int   checks_o
);

  import lve_pkg::*;

  localparam bit TRANSMIT = dir_is_tx(CFG.role, DIR);
  localparam string NAME = {
    (CFG.role == ROLE_ONU) ? "ONU " : "OLT ",
    (DIR == DIR_DS) ? "DS" : "US",
    (CFG.beat_bytes == 16) ? " 25G" : ""
  };
  localparam int LANES = CFG.beat_bytes;
  localparam bit HALF_BLOCKS = LANES < 16;
  localparam int FIFO_DEPTH = cfg_fifo_depth(CFG, DIR);
  localparam int RING_DEPTH = cfg_ring_depth(CFG, DIR);
  localparam int RECORDS = cfg_records(CFG, DIR);
  localparam int INSIDE = CFG.latency - INTAKE_BEAT_DELAY;
  // Last write cycle, after a beat's write, that its block reaches in time
  // when the sink does not stall. It is the cycle of the ring read.
  localparam int LAST_IN_TIME = INSIDE - 2;
  localparam int FIRST_LATE = INSIDE - 1;
  // Transmit sink holds fall in this window of cycles, and beats due in it or
  // shortly after are checked for order and content only.
  localparam int STALL_START = PACKETS * 5;
  localparam int STALL_STOP = PACKETS * 12;
  localparam int SETTLE = 300;
  // Before them the sink is held only for a few cycles at a time, each hold
  // keeping a beat in the read stage while its block arrives.
  localparam int HOLD_START = PACKETS * 3;
  localparam int HOLD_STOP = PACKETS * 4;
  // Packets of this range come back to back, all encrypted, with every block
  // delivered a fixed time after its beat.
  localparam int STEADY_FIRST = PACKETS / 10;
  localparam int STEADY_LAST = PACKETS / 10 + 60;
  // One packet of each long_kind_e takes 16,384 bytes or more, with every
  // block delivered in time. A transmit unit sends them after the stall
  // window, because a stall would keep the output behind for all their beats.
  localparam int LONG_KINDS = 4;
  // A descriptor of the longest length with a full last beat takes this many
  // bytes, and a fragment taken up to its TLAST takes up to LONG_MAX.
  localparam int LONG_CUT = 16384;
  localparam int LONG_MIN = 16800;
  localparam int LONG_MAX = 33600;

  typedef enum int {
    LONG_CUT_SENT,
    LONG_CUT_DROPPED,
    LONG_HEADER_DROPPED,
    LONG_DESC_FLAGGED
  } long_kind_e;

  typedef struct packed {
    logic [31:0]       due;
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic        last;
    lve_tuser_t  user;
  } expected_t;

  typedef struct {
    int                cycle;
    logic [RING_W-1:0] slot;
    logic [127:0]      block;
    bit                discard;
  } delivery_t;

  // Byte counts are kept whole here, so a count that the event cannot carry
  // shows as a mismatch.
  typedef struct {
    lve_err_e cls;
    int       sent;
    int       dropped;
    int       taken;    // input bytes of a long fragment, -1 for others
  } event_t;

  // DUT
  logic                        beat_valid;
  lve_beat_t                   beat;
  logic                        dec_valid;
  lve_decision_t               dec;
  logic                        ks_valid;
  logic          [ RING_W-1:0] ks_slot;
  logic          [BLOCK_W-1:0] ks;
  logic                        discard_valid;
  logic          [ RING_W-1:0] discard_slot;
  logic                        m_tvalid;
  logic                        m_tready;
  logic          [ DATA_W-1:0] m_tdata;
  logic          [ KEEP_W-1:0] m_tkeep;
  logic                        m_tlast;
  lve_tuser_t                  m_tuser;
  logic                        fifo_pop;
  logic                        record_free;
  logic                        ring_free;
  logic                        stat_valid;
  lve_stat_ev_t                stat;
  logic          [STAMP_W-1:0] stamp;

  lve_combine #(
      .CFG(CFG),
      .DIR(DIR)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stamp_i        (stamp),
      .beat_valid_i   (beat_valid),
      .beat_i         (beat),
      .dec_valid_i    (dec_valid),
      .dec_i          (dec),
      .ks_valid_i     (ks_valid),
      .ks_slot_i      (ks_slot),
      .ks_i           (ks),
      .discard_valid_i(discard_valid),
      .discard_slot_i (discard_slot),
      .m_tvalid_o     (m_tvalid),
      .m_tready_i     (m_tready),
      .m_tdata_o      (m_tdata),
      .m_tkeep_o      (m_tkeep),
      .m_tlast_o      (m_tlast),
      .m_tuser_o      (m_tuser),
      .fifo_pop_o     (fifo_pop),
      .record_free_o  (record_free),
      .ring_free_o    (ring_free),
      .stat_valid_o   (stat_valid),
      .stat_o         (stat)
  );

  // MODEL STATE
  lve_beat_t     planned        [$];
  expected_t     outputs        [$];
  event_t        stats          [$];
  lve_decision_t decisions      [$];
  int            decision_at    [$];
  delivery_t     deliveries     [int];
  delivery_t     discards       [int];
  int            cycle;
  int            fifo_credits;
  int            record_credits;
  int            ring_credits;
  int            next_record;
  int            next_slot;
  int            packets;
  int            stall_end;
  int            dec_last;
  int            kind_counts    [string];

  int            held;
  bit            hold_cycles    [int];
  int            last_data_write;
  int            last_hold;
  bit            steady;
  bit            last_widths    [int];
  int            run;
  int            longest_run;
  bit            long_frag;
  int            long_started;
  int            long_taken;
  int            long_checked;

  function automatic bit exact(int due);
    return !TRANSMIT || !(due inside {[HOLD_START : HOLD_STOP + SETTLE],
                                      [STALL_START : STALL_STOP + SETTLE]});
  endfunction

  task automatic fail(string what);
    $display("%s cycle %0d: %s", NAME, cycle, what);
    errors_o++;
  endtask

  function automatic logic [DATA_W-1:0] random_payload();
    logic [DATA_W-1:0] data = {$urandom(), $urandom(), $urandom(), $urandom()};
    return data & ((DATA_W'(1) << (8 * LANES)) - 1'b1);
  endfunction

  function automatic logic [KEEP_W-1:0] low_mask(int lanes);
    return KEEP_W'((1 << lanes) - 1);
  endfunction

  // Keystream byte j of a block is the j-th byte of its big-endian form.
  function automatic logic [DATA_W-1:0] apply_keystream(logic [DATA_W-1:0] data,
                                                        logic [127:0] block, bit odd);
    byte unsigned stream[16];
    logic [DATA_W-1:0] result;
    stream = {>>8{block}};
    result = data;
    for (int lane = 0; lane < LANES; lane++) begin
      result[lane*8+:8] = data[lane*8+:8] ^ stream[(odd?8 : 0)+lane];
    end
    return result;
  endfunction

  function automatic logic [DATA_W-1:0] zero_outside(logic [DATA_W-1:0] data,
                                                     logic [KEEP_W-1:0] keep);
    for (int lane = 0; lane < KEEP_W; lane++) begin
      if (!keep[lane]) data[lane*8+:8] = '0;
    end
    return data;
  endfunction

  function automatic lve_tuser_t user_of(lve_desc_t desc, bit tail, lve_err_e cls);
    lve_tuser_t user;
    user.desc = desc;
    user.desc.pad = '0;
    user.desc.err = tail && cls != ERR_NONE;
    user.desc.err_class = tail ? cls : ERR_NONE;
    return user;
  endfunction

  // Deliver a block in a free cycle of the window, or as close after it as
  // possible. The returned cycle decides whether the beat finds it.
  function automatic int place(int low, int high, logic [RING_W-1:0] slot, bit discard);
    delivery_t delivery;
    int        at;
    at = $urandom_range(high, low);
    while ((discard ? discards.exists(at) : deliveries.exists(at))) at++;
    delivery.cycle = at;
    delivery.slot = slot;
    delivery.block = {$urandom(), $urandom(), $urandom(), $urandom()};
    delivery.discard = discard;
    if (discard) discards[at] = delivery;
    else deliveries[at] = delivery;
    return at;
  endfunction

  // PACKET GENERATION
  // A packet's beats are made at once, and each beat's keystream and
  // expected outcome when it is written, as the intake would.
  lve_decision_t         frag_decision;
  lve_err_e              frag_class;
  int                    frag_sent;
  int                    frag_dropped;
  bit                    frag_cut;
  logic          [127:0] current_block;

  // Take the next record for the fragment of frag_decision and clear its sums
  function automatic void take_record();
    next_record = (next_record + 1) % RECORDS;
    record_credits--;
    frag_class = frag_decision.err;
    frag_sent = 0;
    frag_dropped = 0;
    frag_cut = 1'b0;
  endfunction

  // Payload beat of a fragment
  function automatic lve_beat_t payload_beat(int index, int beats, int length);
    lve_beat_t input_beat;
    input_beat = '0;
    input_beat.data = random_payload();
    input_beat.keep = (index == beats - 1 && length % LANES != 0) ?
        low_mask(length % LANES) : low_mask(LANES);
    input_beat.first = (index == 0);
    input_beat.record = REC_W'(frag_decision.record);
    input_beat.odd = HALF_BLOCKS && index % 2 == 1;
    return input_beat;
  endfunction

  function automatic bit long_due();
    return long_started < LONG_KINDS
        && (TRANSMIT ? cycle >= STALL_STOP + SETTLE : packets >= PACKETS / 2);
  endfunction

  // Length faults at the longest descriptor (TLAST on time with a full last
  // beat), and fragments with a header or descriptor error taken as received
  // up to their TLAST.
  task automatic new_long_packet(long_kind_e kind);
    int        length;
    int        beats;
    lve_desc_t desc;

    length = (kind inside {LONG_CUT_SENT, LONG_CUT_DROPPED}) ?
        LONG_CUT : $urandom_range(LONG_MAX, LONG_MIN);
    beats = (length + LANES - 1) / LANES;

    desc = lve_desc_t'({$urandom(), $urandom()});
    desc.pad = '0;
    desc.err = 1'b0;
    desc.err_class = ERR_NONE;
    desc.hdr_err = (kind == LONG_HEADER_DROPPED);
    if (kind inside {LONG_CUT_SENT, LONG_CUT_DROPPED}) desc.length = LEN_W'(LONG_CUT - 1);

    frag_decision = '0;
    frag_decision.record = REC_W'(next_record);
    frag_decision.desc = desc;
    frag_decision.key = {$urandom(), $urandom(), $urandom(), $urandom()};
    frag_decision.fcnt = {$urandom(), $urandom()};
    frag_decision.index0 = CB_INDEX_W'($urandom());
    case (kind)
      LONG_CUT_SENT: begin
        frag_decision.action = ACT_CRYPT;
        frag_decision.err = ERR_NONE;
      end
      LONG_CUT_DROPPED: begin
        frag_decision.action = ACT_DROP;
        frag_decision.err = ERR_FRAME;
      end
      LONG_HEADER_DROPPED: begin
        frag_decision.action = ACT_DROP;
        frag_decision.err = ERR_HEADER;
      end
      default: begin
        frag_decision.action = TRANSMIT ? ACT_DROP : ACT_CLEAR;
        frag_decision.err = ERR_DESC;
      end
    endcase
    take_record();
    long_frag = 1'b1;
    long_taken = length;
    kind_counts[kind.name()]++;

    for (int index = 0; index < beats; index++) begin
      lve_beat_t input_beat;
      input_beat = payload_beat(index, beats, length);
      if (index == beats - 1) begin
        input_beat.last = 1'b1;
        input_beat.len_err = (kind inside {LONG_CUT_SENT, LONG_CUT_DROPPED});
      end
      planned.push_back(input_beat);
    end
  endtask

  task automatic new_packet();
    int        length;
    int        beats;
    int        cut_at;
    int        kind;
    bit        contract;
    bit        length_fault;
    lve_desc_t desc;

    steady = packets >= STEADY_FIRST && packets < STEADY_LAST && cycle < HOLD_START - 4 * INSIDE;
    long_frag = 1'b0;
    if (long_due()) begin
      new_long_packet(long_kind_e'(long_started));
      long_started++;
      return;
    end
    if (!steady && $urandom_range(99) < 10) begin
      lve_beat_t mark;
      mark = '0;
      mark.data = {$urandom(), $urandom()};
      mark.data[62:48] = '0;
      mark.mark = 1'b1;
      mark.first = 1'b1;
      mark.last = 1'b1;
      planned.push_back(mark);
      kind_counts["mark"]++;
      return;
    end

    kind = $urandom_range(99);
    length = (kind < 70) ?
        $urandom_range(64, 1) : (kind < 95) ? $urandom_range(400, 65) : $urandom_range(1500, 401);
    beats = (length + LANES - 1) / LANES;
    cut_at = beats;
    length_fault = 1'b0;
    contract = 1'b0;
    kind = steady ? 99 : $urandom_range(99);
    if (kind < 10) begin
      length_fault = 1'b1;
      cut_at = $urandom_range(beats - 1, 0);
    end else if (kind < 14) begin
      length_fault = 1'b1;
      cut_at = beats - 1;
    end else if (!TRANSMIT && kind < 22 && beats > 1) begin
      contract = 1'b1;
      cut_at   = $urandom_range(beats - 1, 1);
    end

    desc = lve_desc_t'({$urandom(), $urandom()});
    desc.pad = '0;
    desc.err = 1'b0;
    desc.err_class = ERR_NONE;
    desc.length = LEN_W'(length);

    frag_decision = '0;
    frag_decision.record = REC_W'(next_record);
    frag_decision.desc = desc;
    frag_decision.key = {$urandom(), $urandom(), $urandom(), $urandom()};
    frag_decision.fcnt = {$urandom(), $urandom()};
    frag_decision.index0 = CB_INDEX_W'($urandom());
    kind = steady ? 0 : $urandom_range(99);
    if (kind < 55) begin
      frag_decision.action = ACT_CRYPT;
      frag_decision.err = ERR_NONE;
    end else if (kind < 80) begin
      frag_decision.action = ACT_CLEAR;
      frag_decision.err = (!TRANSMIT && $urandom_range(1) == 1) ? lve_err_e'($urandom_range(7, 1)) :
          ERR_NONE;
    end else begin
      frag_decision.action = ACT_DROP;
      frag_decision.err = lve_err_e'($urandom_range(7, 1));
    end
    take_record();

    for (int index = 0; index <= cut_at && index < beats; index++) begin
      lve_beat_t input_beat;
      input_beat = payload_beat(index, beats, length);
      if (contract && index == cut_at) begin
        input_beat.contract = 1'b1;
        input_beat.keep = '0;
        input_beat.last = 1'b1;
      end else if (length_fault && index == cut_at) begin
        input_beat.len_err = 1'b1;
        input_beat.last = 1'($urandom_range(1));
        if (index < beats - 1) input_beat.keep = low_mask($urandom_range(LANES, 1));
      end else if (index == beats - 1) begin
        input_beat.last = 1'b1;
      end
      planned.push_back(input_beat);
    end
  endtask

  function automatic bit needs_slot(lve_beat_t input_beat);
    return !input_beat.mark && frag_decision.action == ACT_CRYPT && !input_beat.odd
        && !input_beat.contract;
  endfunction

  // Misses are planned only where the sink never stalls, since a held beat
  // may still find a block that arrives late.
  task automatic write_beat(lve_beat_t input_beat);
    expected_t expected;
    bit        ending;
    int        bytes;
    bit        hit;

    expected = '0;
    expected.due = 32'(cycle + INSIDE);
    fifo_credits--;

    if (input_beat.mark) begin
      expected.data = '0;
      expected.keep = '0;
      expected.last = 1'b1;
      expected.user.bits = TUSER_W'(input_beat.data);
      outputs.push_back(expected);
      return;
    end

    if (input_beat.first) begin
      dec_last = (dec_last > cycle ? dec_last : cycle) + 1;
      decisions.push_back(frag_decision);
      decision_at.push_back(dec_last + $urandom_range(30));
    end

    ending = input_beat.last || input_beat.len_err || input_beat.contract;
    bytes = $countones(input_beat.keep);
    hit = 1'b1;
    if (needs_slot(input_beat)) begin
      int at;
      int choice;
      logic [RING_W-1:0] slot = RING_W'(next_slot);
      next_slot = (next_slot + 1) % RING_DEPTH;
      ring_credits--;
      choice = exact(cycle) && exact(cycle + 2 * INSIDE) ? $urandom_range(99) : 99;
      if (steady || long_frag) choice = 99;
      if (steady || long_frag) begin
        // One block a cycle, each written in the cycle its beat is read
        at  = place(cycle + LAST_IN_TIME, cycle + LAST_IN_TIME, slot, 1'b0);
        hit = (at <= cycle + LAST_IN_TIME);
        if (!hit) begin
          deliveries.delete(at);
          at = place(cycle + FIRST_LATE, cycle + FIRST_LATE + 60, slot, 1'b0);
        end else begin
          current_block = deliveries[at].block;
        end
      end else if (TRANSMIT && choice == 99 && !input_beat.first && !frag_cut
                   && last_data_write == cycle - 1 && cycle > HOLD_START
                   && cycle < HOLD_STOP - INSIDE && cycle > last_hold + 2 * INSIDE) begin
        // The block comes after the read, while the beat waits behind its
        // predecessor, which the sink holds from its due cycle on.
        at = place(cycle + FIRST_LATE, cycle + FIRST_LATE + 3, slot, 1'b0);
        for (int held_cycle = cycle + FIRST_LATE; held_cycle <= at; held_cycle++)
          hold_cycles[held_cycle] = 1'b1;
        last_hold = cycle;
        current_block = deliveries[at].block;
        kind_counts["block while held"]++;
      end else if (!TRANSMIT && choice < 3) begin
        at  = place(cycle + 1, cycle + 60, slot, 1'b1);
        hit = 1'b0;
        kind_counts["discarded block"]++;
      end else if (choice < 6) begin
        at  = place(cycle + FIRST_LATE, cycle + FIRST_LATE + 60, slot, 1'b0);
        hit = 1'b0;
        kind_counts["late block"]++;
      end else if (choice < 12) begin
        at  = place(cycle + LAST_IN_TIME, cycle + LAST_IN_TIME, slot, 1'b0);
        hit = (at <= cycle + LAST_IN_TIME);
        if (hit) begin
          current_block = deliveries[at].block;
          kind_counts["block in the read cycle"]++;
        end
      end else begin
        at  = place(cycle + 1, cycle + LAST_IN_TIME - 6, slot, 1'b0);
        hit = (at <= cycle + LAST_IN_TIME);
        if (!hit) begin
          deliveries.delete(at);
          at = place(cycle + FIRST_LATE, cycle + FIRST_LATE + 60, slot, 1'b0);
        end
        current_block = deliveries[at].block;
      end
    end

    if (frag_cut || frag_decision.action == ACT_DROP) begin
      frag_dropped += bytes;
    end else if (input_beat.contract) begin
      if (frag_class == ERR_NONE) frag_class = ERR_CONTRACT;
      expected.data = '0;
      expected.keep = '0;
      expected.last = 1'b1;
      expected.user = user_of(frag_decision.desc, 1'b1, frag_class);
      outputs.push_back(expected);
    end else if (!hit) begin
      frag_class = ERR_DEADLINE;
      frag_cut   = 1'b1;
      frag_dropped += bytes;
      if (!input_beat.first) begin
        expected.data = '0;
        expected.keep = '0;
        expected.last = 1'b1;
        expected.user = user_of(frag_decision.desc, 1'b1, frag_class);
        outputs.push_back(expected);
      end
    end else begin
      logic [DATA_W-1:0] data = input_beat.data;
      if (frag_decision.action == ACT_CRYPT)
        data = apply_keystream(data, current_block, input_beat.odd);
      if (input_beat.len_err && frag_class == ERR_NONE) frag_class = ERR_LENGTH;
      expected.data = zero_outside(data, input_beat.keep);
      expected.keep = input_beat.keep;
      expected.last = ending;
      expected.user = user_of(frag_decision.desc, ending, frag_class);
      outputs.push_back(expected);
      frag_sent += bytes;
      last_data_write = cycle;
      if (ending && !input_beat.len_err) last_widths[bytes] = 1'b1;
    end

    if (ending) begin
      event_t event_expected;
      event_expected.cls = frag_class;
      event_expected.sent = frag_sent;
      event_expected.dropped = frag_dropped;
      event_expected.taken = long_frag ? long_taken : -1;
      stats.push_back(event_expected);
      kind_counts[frag_class.name()]++;
      if (frag_decision.err != ERR_NONE)
        kind_counts[(frag_decision.action==ACT_DROP)?"dropped by decision" : "flagged"]++;
    end
  endtask

  // KEYSTREAM PRESENCE
  // An encrypted beat leaves only with its block in the ring. Slots are
  // tracked here from the ports, with pointers that wrap at the ring depth.
  bit [RING_DEPTH-1:0] present_q;
  int                  free_slot_q;
  int                  consume_slot_q;
  bit                  consumed_present_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q          <= '0;
      free_slot_q        <= 0;
      consume_slot_q     <= 0;
      consumed_present_q <= 1'b0;
    end else begin
      if (ring_free) begin
        present_q[free_slot_q] <= 1'b0;
        free_slot_q            <= (free_slot_q + 1) % RING_DEPTH;
      end
      if (ks_valid) present_q[int'(ks_slot)] <= 1'b1;
      if (dut.consume) begin
        consume_slot_q     <= (consume_slot_q + 1) % RING_DEPTH;
        consumed_present_q <= present_q[consume_slot_q];
      end
    end
  end

  crypt_keyed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dut.s1_advance && dut.emit_data && dut.action == ACT_CRYPT |->
      (dut.beat.odd ? consumed_present_q : present_q[consume_slot_q]));

  drop_silent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dut.s1_advance && dut.fragment && dut.action == ACT_DROP |-> !dut.emit);

  // STIMULUS AND CHECK
  initial begin
    done_o = 1'b0;
    errors_o = 0;
    checks_o = 0;
    beat_valid = 1'b0;
    beat = '0;
    dec_valid = 1'b0;
    dec = '0;
    ks_valid = 1'b0;
    ks_slot = '0;
    ks = '0;
    discard_valid = 1'b0;
    discard_slot = '0;
    m_tready = 1'b1;
    stamp = '0;
    cycle = 0;
    fifo_credits = FIFO_DEPTH;
    record_credits = RECORDS;
    ring_credits = RING_DEPTH;
    next_record = 0;
    next_slot = 0;
    packets = 0;
    stall_end = 0;
    dec_last = 0;
    held = 0;
    last_data_write = -10;
    last_hold = 0;
    steady = 1'b0;
    run = 0;
    longest_run = 0;
    long_frag = 1'b0;
    long_started = 0;
    long_taken = 0;
    long_checked = 0;

    @(posedge rst_ni);
    forever begin
      @(negedge clk_i);
      cycle++;
      stamp = STAMP_W'(cycle);

      // Credits returned in this cycle
      if (fifo_pop) fifo_credits++;
      if (record_free) record_credits++;
      if (ring_free) ring_credits++;

      // Sink readiness: long and short holds in the stall window, planned
      // ones in the hold window
      if (TRANSMIT) begin
        if (cycle >= STALL_START && cycle < STALL_STOP) begin
          if (cycle >= stall_end && $urandom_range(999) < 4)
            stall_end = cycle + $urandom_range(500, 200);
          m_tready = (cycle >= stall_end) && $urandom_range(99) < 80;
        end else begin
          m_tready = 1'b1;
        end
        if (hold_cycles.exists(cycle)) begin
          m_tready = 1'b0;
          hold_cycles.delete(cycle);
        end
      end else begin
        m_tready = 1'($urandom_range(1));
      end

      // Fail-closed transmit: a decided error class never leaves
      if (TRANSMIT && m_tvalid && m_tuser.desc.err
          && m_tuser.desc.err_class inside {[ERR_HEADER : ERR_REUSE]})
        fail($sformatf("transmit output with class %s", m_tuser.desc.err_class.name()));

      // Output beats
      if (m_tvalid && (m_tready || !TRANSMIT)) begin
        if (outputs.size() == 0) begin
          fail("output beat with none expected");
        end else begin
          automatic expected_t expected = outputs.pop_front();
          if (exact(int'(expected.due)) && cycle != expected.due) begin
            fail($sformatf("beat due at %0d left at %0d", expected.due, cycle));
          end else if (cycle < expected.due) begin
            fail($sformatf("beat due at %0d left early at %0d", expected.due, cycle));
          end else if (m_tdata !== expected.data || m_tkeep !== expected.keep
                       || m_tlast !== expected.last || m_tuser !== expected.user) begin
            fail($sformatf(
                 "beat due at %0d: got %h %h %b %h, expected %h %h %b %h",
                 expected.due,
                 m_tdata,
                 m_tkeep,
                 m_tlast,
                 m_tuser,
                 expected.data,
                 expected.keep,
                 expected.last,
                 expected.user
                 ));
          end else begin
            checks_o++;
            if (cycle > expected.due) held++;
          end
        end
      end else if (outputs.size() > 0 && outputs[0].due == cycle && exact(cycle)) begin
        fail($sformatf("no beat at its due cycle %0d", cycle));
        void'(outputs.pop_front());
      end

      // Statistics
      if (stat_valid) begin
        if (stats.size() == 0) begin
          fail("statistics event with none expected");
        end else begin
          automatic event_t expected = stats.pop_front();
          if (stat.cls !== expected.cls || stat.frag !== 1'b1
              || longint'(stat.sent_bytes) != expected.sent
              || longint'(stat.drop_bytes) != expected.dropped) begin
            fail($sformatf("statistics %s frag %b sent %0d dropped %0d, expected %s %0d %0d",
                           stat.cls.name(), stat.frag, stat.sent_bytes, stat.drop_bytes,
                           expected.cls.name(), expected.sent, expected.dropped));
          end else if (expected.taken >= 0
                       && expected.sent + expected.dropped != expected.taken) begin
            fail($sformatf("long fragment of %0d bytes expected as %0d sent and %0d dropped",
                           expected.taken, expected.sent, expected.dropped));
          end else begin
            checks_o++;
            if (expected.taken >= 0) long_checked++;
          end
        end
      end

      // Inputs of this cycle
      beat_valid = 1'b0;
      // A long packet starts with no block pending, so none of its blocks
      // is pushed late by another delivery.
      if (planned.size() == 0 && record_credits > 0
          && (long_due() ? deliveries.size() == 0 && discards.size() == 0 : packets < PACKETS)
          && (steady || $urandom_range(99) < 70)) begin
        new_packet();
        packets++;
      end
      if (planned.size() > 0 && fifo_credits > 0 && (!needs_slot(planned[0]) || ring_credits > 0)
          && (steady || $urandom_range(99) < 90)) begin
        beat_valid = 1'b1;
        beat = planned.pop_front();
        write_beat(beat);
      end

      dec_valid = 1'b0;
      if (decision_at.size() > 0 && decision_at[0] <= cycle) begin
        dec_valid = 1'b1;
        dec = decisions.pop_front();
        void'(decision_at.pop_front());
      end

      ks_valid = deliveries.exists(cycle);
      if (ks_valid) begin
        ks_slot = deliveries[cycle].slot;
        ks = deliveries[cycle].block;
        deliveries.delete(cycle);
      end
      discard_valid = discards.exists(cycle);
      if (discard_valid) begin
        discard_slot = discards[cycle].slot;
        discards.delete(cycle);
      end

      // Cycles in a row with a block written, a slot freed and a beat read
      run = (ks_valid && ring_free && fifo_pop) ? run + 1 : 0;
      if (run > longest_run) longest_run = run;

      if (packets >= PACKETS && long_started == LONG_KINDS && planned.size() == 0
          && outputs.size() == 0 && stats.size() == 0 && deliveries.size() == 0
          && discards.size() == 0) begin
        // Slots are freed in order, one a cycle, so a late block can hold
        // back a full ring until the end.
        repeat (RING_DEPTH + 8) begin
          @(negedge clk_i);
          beat_valid = 1'b0;
          dec_valid = 1'b0;
          ks_valid = 1'b0;
          discard_valid = 1'b0;
          if (fifo_pop) fifo_credits++;
          if (record_free) record_credits++;
          if (ring_free) ring_credits++;
          if (m_tvalid || stat_valid) fail("output after the last expected one");
        end
        break;
      end
      if (cycle > PACKETS * 400) begin
        fail($sformatf(
             "timeout with %0d beats and %0d events expected", outputs.size(), stats.size()));
        break;
      end
    end

    // Every credit back
    if (fifo_credits != FIFO_DEPTH)
      fail($sformatf("%0d FIFO credits of %0d", fifo_credits, FIFO_DEPTH));
    else checks_o++;
    if (record_credits != RECORDS)
      fail($sformatf("%0d record credits of %0d", record_credits, RECORDS));
    else checks_o++;
    if (ring_credits != RING_DEPTH)
      fail($sformatf("%0d ring credits of %0d", ring_credits, RING_DEPTH));
    else checks_o++;
    if (TRANSMIT && held < 1000) fail($sformatf("only %0d beats were held by the sink", held));
    if (TRANSMIT && !kind_counts.exists("block while held"))
      fail("no block arrived while its beat was held");
    if (!kind_counts.exists("block in the read cycle"))
      fail("no block arrived in the cycle of its ring read");
    if (TRANSMIT && !HALF_BLOCKS && longest_run < 32)
      fail($sformatf("a block a cycle was sustained for only %0d cycles", longest_run));
    for (int bytes = 1; bytes <= LANES; bytes++)
      if (!last_widths.exists(bytes)) fail($sformatf("no last beat of %0d bytes", bytes));
    $display("%s longest run of a block a cycle: %0d cycles", NAME, longest_run);
    if (!kind_counts.exists("ERR_DEADLINE")) fail("no fragment missed a keystream deadline");
    if (long_checked != LONG_KINDS)
      fail($sformatf("%0d of %0d long fragments counted", long_checked, LONG_KINDS));
    else checks_o++;
    if (!kind_counts.exists("dropped by decision")) fail("no faulty fragment was dropped");
    if (TRANSMIT == kind_counts.exists("flagged"))
      fail(TRANSMIT ? "a transmit fragment was flagged" : "no receive fragment was flagged");
    if (!TRANSMIT && !kind_counts.exists("ERR_CONTRACT"))
      fail("no receive fragment was cut for room");
    foreach (kind_counts[name]) $display("%s %s: %0d", NAME, name, kind_counts[name]);
    done_o = 1'b1;
  end

endmodule
