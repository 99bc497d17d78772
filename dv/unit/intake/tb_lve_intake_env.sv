// Intake of one direction with its driver, reference model, scoreboard and scenarios.
module tb_lve_intake_env
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = LVE_CFG_DEFAULT,
    parameter lve_dir_e DIR = DIR_DS
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   passed_o,
    output int   failed_o
);

  localparam bit TRANSMIT = dir_is_tx(CFG.role, DIR);
  localparam bit BURSTS = (DIR == DIR_US);
  localparam int FIFO_DEPTH = cfg_fifo_depth(CFG, DIR);
  localparam int RECORDS = cfg_records(CFG, DIR);
  localparam int DECISIONS = cfg_decisions(CFG, DIR);
  localparam int RING_DEPTH = cfg_ring_depth(CFG, DIR);
  localparam int OP_DEPTH = CFG.op_queue_depth;
  localparam int BEAT_DELAY = INTAKE_BEAT_DELAY;
  localparam int LANES = CFG.beat_bytes;
  localparam bit PAIRED = (LANES == 8);  // two beats to a keystream block
  localparam int BLOCK_BEATS = PAIRED ? 2 : 1;
  localparam string NAME = {
    (CFG.role == ROLE_ONU) ? "ONU " : "OLT ", BURSTS ? "US" : "DS", (LANES == 16) ? " 25G" : ""
  };

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic [63:0]       tuser;
  } in_beat_t;

  typedef struct {
    longint    due;
    lve_beat_t beat;
  } exp_beat_t;

  typedef struct {
    longint  earliest;
    longint  latest;
    lve_op_t op;
  } exp_op_t;

  typedef struct {
    longint    earliest;
    longint    latest;
    lve_tick_t tick;
  } exp_tick_t;

  typedef struct {
    longint       earliest;
    longint       latest;
    lve_stat_ev_t stat;
  } exp_stat_t;

  // DUT SIGNALS
  logic                           local_rst_n;
  logic                           dut_rst_n;
  logic                           s_tvalid;
  logic                           s_tready;
  logic         [     DATA_W-1:0] s_tdata;
  logic         [     KEEP_W-1:0] s_tkeep;
  logic                           s_tlast;
  lve_tuser_t                     s_tuser;
  logic                           ready;
  logic         [FRAME_LEN_W-1:0] frame_len;
  logic         [    STAMP_W-1:0] stamp = '0;
  logic                           op_valid;
  lve_op_t                        op;
  logic                           op_pop;
  logic                           beat_valid;
  lve_beat_t                      beat;
  logic                           tick_valid;
  lve_tick_t                      tick;
  logic                           fifo_pop;
  logic                           record_free;
  logic                           dec_pop;
  logic                           ring_cancel;
  logic                           ring_free;
  logic                           backlog_ok;
  logic                           stat_valid;
  lve_stat_ev_t                   stat;

  assign dut_rst_n = rst_ni && local_rst_n;

  lve_intake #(
      .CFG(CFG),
      .DIR(DIR)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (dut_rst_n),
      .s_tvalid_i   (s_tvalid),
      .s_tready_o   (s_tready),
      .s_tdata_i    (s_tdata),
      .s_tkeep_i    (s_tkeep),
      .s_tlast_i    (s_tlast),
      .s_tuser_i    (s_tuser),
      .ready_i      (ready),
      .frame_len_i  (frame_len),
      .stamp_i      (stamp),
      .op_valid_o   (op_valid),
      .op_o         (op),
      .op_pop_i     (op_pop),
      .beat_valid_o (beat_valid),
      .beat_o       (beat),
      .tick_valid_o (tick_valid),
      .tick_o       (tick),
      .fifo_pop_i   (fifo_pop),
      .record_free_i(record_free),
      .dec_pop_i    (dec_pop),
      .ring_cancel_i(ring_cancel),
      .ring_free_i  (ring_free),
      .backlog_ok_i (backlog_ok),
      .stat_valid_o (stat_valid),
      .stat_o       (stat)
  );

  // SCOREBOARD STATE
  longint              cycle = 0;
  int                  errors;
  int                  checks;
  exp_beat_t           exp_beats       [$];
  exp_op_t             exp_ops         [$];
  exp_tick_t           exp_ticks       [$];
  exp_stat_t           exp_stats       [$];
  lve_op_t             op_log          [$];
  lve_beat_t           beat_log        [$];
  lve_stat_ev_t        stat_log        [$];
  longint              accept_log      [$];
  int                  accepted_starts;
  int                  stall_cycles;

  // MODEL STATE
  // Tracker
  bit                  m_have_frame;
  logic         [47:0] m_cur;
  logic         [47:0] m_seq;
  bit                  m_confirmed;
  bit                  m_skip;
  int                  m_frame_len;
  int                  m_prev_end;
  bit                  m_burst_open;
  int                  m_burst_start;
  int                  m_burst_end;
  int                  m_burst_floor;
  int                  m_burst_onu;
  // Packet
  bit                  m_in_packet;
  bit                  m_dropping;
  lve_err_e            m_drop_class;
  bit                  m_as_received;
  int                  m_index;
  int                  m_beats;
  int                  m_length;
  int                  m_record;
  int                  m_next_record;
  // Credits
  int                  m_fifo;
  int                  m_records;
  int                  m_ops;
  int                  m_decisions;
  int                  m_ring;

  // RETURN STATE
  int                  owed_fifo;
  int                  owed_records;
  int                  owed_ops;
  int                  owed_decisions;
  int                  owed_ring;
  bit                  hold_fifo;
  bit                  hold_records;
  bit                  hold_ops;
  bit                  hold_decisions;
  bit                  hold_ring;
  int                  return_percent;

  // DRIVER STATE
  in_beat_t            tx              [$];
  int                  gap_max;
  int                  backlog_percent;

  // MODEL
  function automatic void model_reset();
    m_have_frame = 0;
    m_cur = '0;
    m_seq = '0;
    m_confirmed = 0;
    m_skip = 0;
    m_frame_len = MAX_FRAME_LEN;
    m_prev_end = 0;
    m_burst_open = 0;
    m_burst_start = 0;
    m_burst_end = 0;
    m_burst_floor = 0;
    m_burst_onu = 0;
    m_in_packet = 0;
    m_dropping = 0;
    m_drop_class = ERR_NONE;
    m_as_received = 0;
    m_index = 0;
    m_beats = 0;
    m_length = 0;
    m_record = 0;
    m_next_record = 0;
    m_fifo = FIFO_DEPTH;
    m_records = RECORDS;
    m_ops = OP_DEPTH;
    m_decisions = DECISIONS;
    m_ring = RING_DEPTH;
  endfunction

  function automatic bit model_ready(bit backlog);
    if (!ready) return 0;
    if (!m_in_packet) begin
      return m_fifo > 0 && m_records > 0 && m_ops > 0 && m_decisions > 0 && m_ring > 0 && backlog;
    end
    if (m_dropping) return 1;
    if (!opens_block(m_index)) return m_fifo > 0;
    return m_fifo > 0 && m_ring > 0 && backlog;
  endfunction

  // Beat k of a fragment holds bytes LANES * k on, and a keystream block
  // is 16 bytes, so a beat opens a block when its first byte is a multiple
  // of 16.
  function automatic bit opens_block(int index);
    return (index * LANES) % 16 == 0;
  endfunction

  function automatic logic [KEEP_W-1:0] keep_of(int bytes);
    logic [KEEP_W-1:0] keep = '0;
    for (int i = 0; i < bytes && i < LANES; i++) keep[i] = 1'b1;
    return keep;
  endfunction

  function automatic int bytes_of(logic [KEEP_W-1:0] keep);
    int bytes = 0;
    for (int i = 0; i < KEEP_W; i++) bytes += int'(keep[i]);
    return bytes;
  endfunction

  function automatic int beats_of(int length);
    return (length + LANES - 1) / LANES;
  endfunction

  function automatic void expect_beat(lve_beat_t b);
    exp_beat_t e;
    e.due  = cycle + longint'(BEAT_DELAY);
    e.beat = b;
    exp_beats.push_back(e);
  endfunction

  function automatic void expect_op(lve_op_t o);
    exp_op_t e;
    e.earliest = cycle + 1;
    e.latest = cycle + 2;
    e.op = o;
    exp_ops.push_back(e);
  endfunction

  function automatic void expect_tick(int record, int block, logic [STAMP_W-1:0] at, bit ends);
    exp_tick_t e;
    e.earliest = cycle + 1;
    e.latest = cycle + 2;
    e.tick.record = REC_W'(record);
    e.tick.block = BLOCKS_W'(block);
    e.tick.stamp = at;
    e.tick.last = ends;
    exp_ticks.push_back(e);
  endfunction

  function automatic void expect_stat(lve_err_e cls, bit frag, int bytes);
    exp_stat_t e;
    e.earliest = cycle + 1;
    e.latest = cycle + 2;
    e.stat.cls = cls;
    e.stat.frag = frag;
    e.stat.sent_bytes = '0;
    e.stat.drop_bytes = LEN_W'(bytes);
    exp_stats.push_back(e);
  endfunction

  // TUSER FIELDS
  // The bit positions are written out here rather than taken from the
  // package types, so that the field map itself is checked.
  function automatic int field(logic [63:0] bits, int low, int width);
    return int'((bits >> low) & ((64'd1 << width) - 1));
  endfunction

  function automatic int desc_length(logic [63:0] bits);
    return field(bits, 16, 14);
  endfunction

  function automatic int desc_offset(logic [63:0] bits);
    return field(bits, 30, 19);
  endfunction

  function automatic logic [3:0] desc_fcnt_low(logic [63:0] bits);
    return bits[56:53];
  endfunction

  // Frame mark per the confirmation rule
  function automatic lve_op_t model_frame_mark(logic [63:0] bits);
    logic [47:0] c = bits[47:0];
    lve_op_t o = '0;
    if (!m_have_frame) begin
      m_have_frame = 1;
      m_cur = c;
      m_seq = c + 48'd1;
      m_confirmed = 0;
      m_skip = 0;
    end else begin
      bit ok = (c == m_cur + 48'd1) || (c == m_seq);
      m_skip = !ok && (c == m_seq + 48'd1);
      m_seq = ok ? c + 48'd1 : m_seq + 48'd1;
      m_cur = c;
      m_confirmed = ok;
    end
    m_frame_len = int'(frame_len);
    m_prev_end = 0;
    m_burst_open = 0;
    m_burst_floor = 0;
    o.kind = OP_FRAME;
    o.desc = bits;
    o.fcnt = c;
    o.confirmed = m_confirmed;
    return o;
  endfunction

  function automatic lve_op_t model_burst_mark(logic [63:0] bits);
    int start = field(bits, 0, 19);
    int stop = start + field(bits, 19, 19);
    int onu = field(bits, 38, 7);
    bit good = m_have_frame && start >= m_burst_floor && stop <= m_frame_len;
    lve_op_t o = '0;
    o.kind = OP_BURST;
    o.desc = bits;
    o.fcnt = m_cur;
    o.confirmed = m_confirmed;
    o.burst_onu = ONU_W'(onu);
    if (BURSTS) begin
      o.burst_valid = good;
      m_burst_open  = good;
      if (good) begin
        m_burst_start = start;
        m_burst_end   = stop;
        m_burst_floor = stop;
        m_burst_onu   = onu;
      end
    end
    return o;
  endfunction

  // Fragment checks in order, with the tracker updates they cause
  function automatic lve_op_t model_fragment(logic [63:0] bits, int record);
    int offset = desc_offset(bits);
    int length = desc_length(bits);
    bit in_burst;
    lve_op_t o = '0;
    o.kind = OP_FRAG;
    o.record = REC_W'(record);
    o.desc = {7'd0, bits[56:0]};  // tail fields and reserved bits cleared
    o.err = ERR_NONE;
    in_burst = m_burst_open && offset >= m_burst_start && offset + length <= m_burst_end;
    if (bits[52]) begin
      o.err = ERR_HEADER;
    end else if (length == 0 || offset % 8 != 0 || offset < m_prev_end ||
                 offset + length > m_frame_len) begin
      o.err = ERR_DESC;
    end else begin
      m_prev_end = (offset + length + 7) / 8 * 8;
      if (m_have_frame && !m_confirmed && m_skip && desc_fcnt_low(bits) == m_cur[3:0]) begin
        m_confirmed = 1;
        m_skip = 0;
        m_seq = m_cur + 48'd1;
      end
      if (!m_have_frame || !m_confirmed || desc_fcnt_low(bits) != m_cur[3:0]) begin
        o.err = ERR_FRAME;
      end else if (BURSTS && !in_burst) begin
        o.err = ERR_BURST;
      end
    end
    o.fcnt = m_cur;
    o.confirmed = m_confirmed;
    o.burst_valid = BURSTS && in_burst;
    o.burst_onu = BURSTS ? ONU_W'(m_burst_onu) : '0;
    return o;
  endfunction

  // One kept beat of a fragment under the length rule
  function automatic void model_fragment_beat(in_beat_t b);
    lve_beat_t e = '0;
    bit ends;
    bit fault;
    if (m_as_received) begin
      ends  = b.last;
      fault = 0;
    end else if (m_index == m_beats - 1) begin
      ends  = 1;
      fault = !b.last || b.keep != keep_of(m_length - LANES * (m_beats - 1));
    end else begin
      ends  = b.last || b.keep != keep_of(LANES);
      fault = ends;
    end
    e.data = b.data;
    e.keep = b.keep;
    e.first = (m_index == 0);
    e.last = ends;
    e.len_err = fault;
    e.record = REC_W'(m_record);
    e.odd = !opens_block(m_index);
    expect_beat(e);
    m_fifo--;
    if (opens_block(m_index)) begin
      m_ring--;
      expect_tick(m_record, m_index * LANES / 16, stamp, ends);
    end
    m_index++;
    m_in_packet  = !b.last;
    m_dropping   = !b.last && ends;
    m_drop_class = ERR_LENGTH;
  endfunction

  function automatic void model_accept(in_beat_t b);
    lve_beat_t e = '0;
    if (!m_in_packet) begin
      accepted_starts++;
      if (b.keep == 0 && b.last) begin
        if (!TRANSMIT && (!ready || m_fifo < 2 || m_ops < 1)) return;
        m_fifo--;
        m_ops--;
        e.data  = DATA_W'(b.tuser);
        e.first = 1;
        e.last  = 1;
        e.mark  = 1;
        expect_beat(e);
        expect_op(b.tuser[63] ? model_burst_mark(b.tuser) : model_frame_mark(b.tuser));
        return;
      end
      if (!TRANSMIT && (!ready || m_fifo < 2 || m_records < 1 || m_ops < 1 || m_decisions < 1 ||
                 m_ring < 1)) begin
        m_drop_class = ready ? ERR_CONTRACT : ERR_INIT;
        expect_stat(m_drop_class, 1, bytes_of(b.keep));
        m_in_packet = !b.last;
        m_dropping  = !b.last;
        return;
      end
      m_records--;
      m_ops--;
      m_decisions--;
      m_record = m_next_record;
      m_next_record = (m_next_record + 1) % RECORDS;
      begin
        lve_op_t o = model_fragment(b.tuser, m_record);
        m_as_received = (o.err == ERR_HEADER || o.err == ERR_DESC);
        expect_op(o);
      end
      m_length = desc_length(b.tuser);
      m_beats  = beats_of(m_length);
      m_index  = 0;
      model_fragment_beat(b);
    end else if (m_dropping) begin
      if (bytes_of(b.keep) != 0) expect_stat(m_drop_class, 0, bytes_of(b.keep));
      m_in_packet = !b.last;
      m_dropping  = !b.last;
    end else if (!TRANSMIT && (m_fifo < 2 || (opens_block(m_index) && m_ring < 1))) begin
      e.last = 1;
      e.contract = 1;
      e.record = REC_W'(m_record);
      e.odd = !opens_block(m_index);
      expect_beat(e);
      m_fifo--;
      expect_stat(ERR_CONTRACT, 0, bytes_of(b.keep));
      m_in_packet  = !b.last;
      m_dropping   = !b.last;
      m_drop_class = ERR_CONTRACT;
    end else begin
      model_fragment_beat(b);
    end
  endfunction

  // SCOREBOARD
  function automatic void fail(string what);
    errors++;
    $error("%s cycle %0d: %s", NAME, cycle, what);
  endfunction

  task automatic compare_outputs();
    if (beat_valid) begin
      beat_log.push_back(beat);
      if (exp_beats.size() == 0 || exp_beats[0].due != cycle) begin
        fail($sformatf("unexpected beat %p", beat));
      end else begin
        checks++;
        if (beat !== exp_beats[0].beat) begin
          fail($sformatf("beat %p, expected %p", beat, exp_beats[0].beat));
        end
        void'(exp_beats.pop_front());
      end
    end
    if (exp_beats.size() > 0 && exp_beats[0].due <= cycle) begin
      fail($sformatf("missing beat %p", exp_beats[0].beat));
      void'(exp_beats.pop_front());
    end

    if (op_valid) begin
      op_log.push_back(op);
      if (exp_ops.size() == 0 || cycle < exp_ops[0].earliest || cycle > exp_ops[0].latest) begin
        fail($sformatf("unexpected op %p", op));
      end else begin
        checks++;
        if (op !== exp_ops[0].op) fail($sformatf("op %p, expected %p", op, exp_ops[0].op));
        void'(exp_ops.pop_front());
      end
    end
    if (exp_ops.size() > 0 && exp_ops[0].latest <= cycle) begin
      fail($sformatf("missing op %p", exp_ops[0].op));
      void'(exp_ops.pop_front());
    end

    if (tick_valid) begin
      if (exp_ticks.size() == 0 || cycle < exp_ticks[0].earliest || cycle > exp_ticks[0].latest)
      begin
        fail($sformatf("unexpected tick %p", tick));
      end else begin
        checks++;
        if (tick !== exp_ticks[0].tick) begin
          fail($sformatf("tick %p, expected %p", tick, exp_ticks[0].tick));
        end
        void'(exp_ticks.pop_front());
      end
    end
    if (exp_ticks.size() > 0 && exp_ticks[0].latest <= cycle) begin
      fail($sformatf("missing tick %p", exp_ticks[0].tick));
      void'(exp_ticks.pop_front());
    end

    if (stat_valid) begin
      stat_log.push_back(stat);
      if (exp_stats.size() == 0 || cycle < exp_stats[0].earliest || cycle > exp_stats[0].latest)
      begin
        fail($sformatf("unexpected stat event %p", stat));
      end else begin
        checks++;
        if (stat !== exp_stats[0].stat) begin
          fail($sformatf("stat event %p, expected %p", stat, exp_stats[0].stat));
        end
        void'(exp_stats.pop_front());
      end
    end
    if (exp_stats.size() > 0 && exp_stats[0].latest <= cycle) begin
      fail($sformatf("missing stat event %p", exp_stats[0].stat));
      void'(exp_stats.pop_front());
    end
  endtask

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (!dut_rst_n) begin
      model_reset();
      exp_beats.delete();
      exp_ops.delete();
      exp_ticks.delete();
      exp_stats.delete();
      if (!TRANSMIT && s_tready !== 1'b0) fail("receive s_tready_o high in reset");
    end else begin
      compare_outputs();
      checks++;
      if (TRANSMIT) begin
        if (s_tready !== model_ready(backlog_ok)) begin
          fail($sformatf("s_tready_o %b, expected %b", s_tready, model_ready(backlog_ok)));
        end
        if (s_tvalid && !s_tready) stall_cycles++;
      end else if (s_tready !== 1'b1) begin
        fail("receive s_tready_o low");
      end
      if (s_tvalid && s_tready) begin
        in_beat_t b;
        b.data  = s_tdata;
        b.keep  = s_tkeep;
        b.last  = s_tlast;
        b.tuser = s_tuser;
        accept_log.push_back(cycle);
        model_accept(b);
        if (m_fifo < 0 || m_records < 0 || m_ops < 0 || m_decisions < 0 || m_ring < 0) begin
          fail($sformatf(
               "credit overdrawn: FIFO %0d records %0d ops %0d decisions %0d ring %0d",
               m_fifo,
               m_records,
               m_ops,
               m_decisions,
               m_ring
               ));
        end
      end
      m_fifo += int'(fifo_pop);
      m_records += int'(record_free);
      m_ops += int'(op_pop);
      m_decisions += int'(dec_pop);
      m_ring += int'(ring_cancel) + int'(ring_free);
    end
  end

  // CREDIT RETURNS
  // The testbench stands in for the combine unit, port control and CB
  // generator, returning what it has seen taken after a random delay.
  always @(posedge clk_i) begin
    if (!dut_rst_n) begin
      owed_fifo <= 0;
      owed_records <= 0;
      owed_ops <= 0;
      owed_decisions <= 0;
      owed_ring <= 0;
    end else begin
      owed_fifo <= owed_fifo + int'(beat_valid) - int'(fifo_pop);
      owed_records <= owed_records + int'(beat_valid && beat.first && !beat.mark) -
          int'(record_free);
      owed_ops <= owed_ops + int'(op_valid) - int'(op_pop);
      owed_decisions <= owed_decisions + int'(op_valid && op.kind == OP_FRAG) - int'(dec_pop);
      owed_ring <= owed_ring + int'(tick_valid) - int'(ring_cancel) - int'(ring_free);
    end
  end

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  always @(negedge clk_i) begin
    stamp <= stamp + 1'b1;
    if (!dut_rst_n) begin
      fifo_pop <= 0;
      record_free <= 0;
      op_pop <= 0;
      dec_pop <= 0;
      ring_cancel <= 0;
      ring_free <= 0;
      backlog_ok <= 1;
    end else begin
      fifo_pop <= !hold_fifo && owed_fifo > 0 && chance(return_percent);
      record_free <= !hold_records && owed_records > 0 && chance(return_percent);
      op_pop <= !hold_ops && owed_ops > 0 && chance(return_percent);
      dec_pop <= !hold_decisions && owed_decisions > 0 && chance(return_percent);
      ring_cancel <= !hold_ring && owed_ring > 0 && chance(return_percent);
      ring_free <= !hold_ring && owed_ring > 1 && chance(return_percent / 2);
      backlog_ok <= chance(backlog_percent);
    end
  end

  // Holds some returns now and then, by time, so that a held transmit input
  // always resumes.
  bit random_holds = 0;

  always begin
    repeat (150) @(negedge clk_i);
    if (random_holds) begin
      hold_fifo = $urandom_range(1) == 1;
      hold_ring = $urandom_range(3) == 0;
      hold_ops  = $urandom_range(3) == 0;
      repeat (60) @(negedge clk_i);
      hold_fifo = 0;
      hold_ring = 0;
      hold_ops  = 0;
    end
  end

  // DRIVER
  function automatic logic [63:0] desc_bits(int length, int offset, int fcnt_low, bit hdr_err = 0,
                                            int port_id = 'h123);
    logic [63:0] bits = '0;
    bits[15:0]  = 16'(port_id);
    bits[29:16] = 14'(length);
    bits[48:30] = 19'(offset);
    bits[51:50] = 2'd1;  // key index
    bits[52]    = hdr_err;
    bits[56:53] = 4'(fcnt_low);
    return bits;
  endfunction

  function automatic logic [63:0] random_word();
    return {$urandom, $urandom};
  endfunction

  // Random bytes in the build's lanes, zero above them
  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] data = '0;
    for (int i = 0; i < LANES; i++) data[8*i+:8] = 8'($urandom);
    return data;
  endfunction

  // A fragment with beats that match its length, unless beats is given
  function automatic void add_frag(int length, int offset, int fcnt_low, bit hdr_err = 0,
                                   int beats = 0);
    int n = beats > 0 ? beats : beats_of(length);
    if (n == 0) n = 1;
    for (int i = 0; i < n; i++) begin
      in_beat_t b;
      b.data  = random_data();
      b.keep  = keep_of(LANES);
      b.last  = (i == n - 1);
      b.tuser = (i == 0) ? desc_bits(length, offset, fcnt_low, hdr_err) : random_word();
      if (i == n - 1 && length > LANES * (n - 1) && length < LANES * n)
        b.keep = keep_of(length - LANES * (n - 1));
      tx.push_back(b);
    end
  endfunction

  function automatic void add_frame_mark(logic [47:0] fcnt);
    in_beat_t b;
    b.data  = random_data();
    b.keep  = '0;
    b.last  = 1;
    b.tuser = {16'h0000, fcnt};
    tx.push_back(b);
  endfunction

  function automatic void add_burst_mark(int onu, int offset, int length);
    in_beat_t b;
    b.data = random_data();
    b.keep = '0;
    b.last = 1;
    b.tuser = '0;
    b.tuser[63] = 1'b1;
    b.tuser[18:0] = 19'(offset);
    b.tuser[37:19] = 19'(length);
    b.tuser[44:38] = 7'(onu);
    tx.push_back(b);
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk_i);
  endtask

  // Sends every queued beat. A one-beat packet is followed by an idle cycle,
  // so that packet starts stay two cycles apart.
  task automatic send();
    int in_packet_beats = 0;
    while (tx.size() > 0) begin
      in_beat_t b = tx.pop_front();
      @(negedge clk_i);
      s_tvalid = 1;
      s_tdata  = b.data;
      s_tkeep  = b.keep;
      s_tlast  = b.last;
      s_tuser  = b.tuser;
      forever begin
        #1;
        if (s_tready) break;
        @(negedge clk_i);
      end
      @(posedge clk_i);
      in_packet_beats++;
      if (b.last) begin
        if (in_packet_beats == 1) begin
          @(negedge clk_i);
          s_tvalid = 0;
        end
        in_packet_beats = 0;
      end
      if (gap_max > 0) begin
        int gap = $urandom_range(gap_max);
        if (gap > 0) begin
          @(negedge clk_i);
          s_tvalid = 0;
          idle(gap - 1);
        end
      end
    end
    @(negedge clk_i);
    s_tvalid = 0;
  endtask

  task automatic drain();
    int waited = 0;
    while ((exp_beats.size() > 0 || exp_ops.size() > 0 || exp_ticks.size() > 0 ||
            exp_stats.size() > 0) && waited < 20) begin
      @(negedge clk_i);
      waited++;
    end
    idle(4);
  endtask

  task automatic reset_dut();
    @(negedge clk_i);
    local_rst_n = 0;
    idle(3);
    local_rst_n = 1;
    idle(2);
  endtask

  // SCENARIO BOOKKEEPING
  int scenario_errors;
  int scenario_checks;
  string scenario;

  task automatic begin_scenario(string name);
    scenario = name;
    scenario_errors = errors;
    scenario_checks = checks;
    op_log.delete();
    beat_log.delete();
    stat_log.delete();
    accept_log.delete();
    accepted_starts = 0;
    stall_cycles = 0;
  endtask

  task automatic end_scenario();
    drain();
    if (errors == scenario_errors && checks > scenario_checks) begin
      passed_o++;
    end else begin
      failed_o++;
      $display("%s %s: %0d errors, %0d checks", NAME, scenario, errors - scenario_errors,
               checks - scenario_checks);
    end
  endtask

  function automatic void want(bit condition, string what);
    checks++;
    if (!condition) fail({scenario, ": ", what});
  endfunction

  function automatic void want_op(int i, lve_op_kind_e kind, lve_err_e err, bit confirmed,
                                  logic [47:0] fcnt);
    checks++;
    if (i >= op_log.size()) begin
      fail($sformatf("%s: op %0d never came", scenario, i));
    end else if (op_log[i].kind != kind || op_log[i].err != err ||
                 op_log[i].confirmed != confirmed || op_log[i].fcnt != fcnt) begin
      fail($sformatf(
           "%s: op %0d is %s %s confirmed %b fcnt %0d, wanted %s %s %b %0d",
           scenario,
           i,
           op_log[i].kind.name(),
           op_log[i].err.name(),
           op_log[i].confirmed,
           op_log[i].fcnt,
           kind.name(),
           err.name(),
           confirmed,
           fcnt
           ));
    end
  endfunction

  function automatic int count_beats(bit len_err, bit contract);
    int n = 0;
    foreach (beat_log[i]) begin
      if (beat_log[i].len_err == len_err && beat_log[i].contract == contract) n++;
    end
    return n;
  endfunction

  function automatic int count_stats(lve_err_e cls, bit frag);
    int n = 0;
    foreach (stat_log[i]) begin
      if (stat_log[i].cls == cls && stat_log[i].frag == frag) n++;
    end
    return n;
  endfunction

  function automatic int stat_bytes(lve_err_e cls);
    int n = 0;
    foreach (stat_log[i]) if (stat_log[i].cls == cls) n += int'(stat_log[i].drop_bytes);
    return n;
  endfunction

  // Opens a confirmed frame and, on US, one burst over the whole frame
  task automatic open_frame(logic [47:0] fcnt);
    add_frame_mark(fcnt - 1);
    add_frame_mark(fcnt);
    if (BURSTS) add_burst_mark(3, 0, int'(frame_len));
    send();
  endtask

  // SCENARIOS
  task automatic confirmation_cases();
    begin_scenario("confirmation");
    reset_dut();
    add_frag(16, 0, 0);  // before any frame
    add_frame_mark(100);  // first after reset
    add_frag(16, 0, 100);
    add_frame_mark(101);  // follows
    if (BURSTS) add_burst_mark(1, 0, 4096);
    add_frag(16, 0, 101);
    add_frag(16, 16, 6);  // wrong fcnt_low
    add_frame_mark(102);
    if (BURSTS) add_burst_mark(1, 0, 4096);
    add_frag(16, 0, 102);
    add_frame_mark(48'h7777);  // single corrupted mark
    add_frag(16, 0, 'h7777);
    add_frame_mark(104);  // old sequence resumes
    if (BURSTS) add_burst_mark(1, 0, 4096);
    add_frag(16, 0, 104);
    add_frame_mark(10);  // restart to a lower count
    add_frag(16, 0, 10);
    add_frame_mark(11);  // restart seen twice
    if (BURSTS) add_burst_mark(1, 0, 4096);
    add_frag(16, 0, 11);
    add_frame_mark(13);  // one lost mark
    if (BURSTS) add_burst_mark(1, 0, 4096);
    add_frag(16, 0, 12);  // disagrees, stays unconfirmed
    add_frag(16, 16, 13);  // agrees and confirms
    add_frag(16, 32, 13);
    add_frame_mark(14);
    add_frame_mark(16);  // lost again
    if (BURSTS) add_burst_mark(1, 0, 4096);
    add_frag(16, 0, 0, 1);  // header error does not confirm
    add_frag(16, 16, 0);
    send();
    reset_dut();
    add_frame_mark(500);  // first after reset again
    add_frag(16, 0, 500);
    add_frame_mark(501);
    if (BURSTS) add_burst_mark(1, 0, 4096);
    add_frag(16, 0, 501);
    send();
    drain();
    begin
      int i = 0;
      int k = BURSTS ? 1 : 0;
      want_op(i++, OP_FRAG, ERR_FRAME, 0, 0);
      want_op(i++, OP_FRAME, ERR_NONE, 0, 100);
      want_op(i++, OP_FRAG, ERR_FRAME, 0, 100);
      want_op(i++, OP_FRAME, ERR_NONE, 1, 101);
      i += k;
      want_op(i++, OP_FRAG, ERR_NONE, 1, 101);
      want_op(i++, OP_FRAG, ERR_FRAME, 1, 101);
      want_op(i++, OP_FRAME, ERR_NONE, 1, 102);
      i += k;
      want_op(i++, OP_FRAG, ERR_NONE, 1, 102);
      want_op(i++, OP_FRAME, ERR_NONE, 0, 48'h7777);
      want_op(i++, OP_FRAG, ERR_FRAME, 0, 48'h7777);
      want_op(i++, OP_FRAME, ERR_NONE, 1, 104);
      i += k;
      want_op(i++, OP_FRAG, ERR_NONE, 1, 104);
      want_op(i++, OP_FRAME, ERR_NONE, 0, 10);
      want_op(i++, OP_FRAG, ERR_FRAME, 0, 10);
      want_op(i++, OP_FRAME, ERR_NONE, 1, 11);
      i += k;
      want_op(i++, OP_FRAG, ERR_NONE, 1, 11);
      want_op(i++, OP_FRAME, ERR_NONE, 0, 13);
      i += k;
      want_op(i++, OP_FRAG, ERR_FRAME, 0, 13);
      want_op(i++, OP_FRAG, ERR_NONE, 1, 13);
      want_op(i++, OP_FRAG, ERR_NONE, 1, 13);
      want_op(i++, OP_FRAME, ERR_NONE, 1, 14);
      want_op(i++, OP_FRAME, ERR_NONE, 0, 16);
      i += k;
      want_op(i++, OP_FRAG, ERR_HEADER, 0, 16);
      want_op(i++, OP_FRAG, ERR_NONE, 1, 16);
      want_op(i++, OP_FRAME, ERR_NONE, 0, 500);
      want_op(i++, OP_FRAG, ERR_FRAME, 0, 500);
      want_op(i++, OP_FRAME, ERR_NONE, 1, 501);
      i += k;
      want_op(i++, OP_FRAG, ERR_NONE, 1, 501);
      want(op_log.size() == i, "op count");
    end
    end_scenario();
  endtask

  task automatic descriptor_cases();
    begin_scenario("descriptor");
    reset_dut();
    frame_len = 256;
    open_frame(20);
    add_frag(20, 0, 20, 1, 5);  // header error, beats as received
    add_frag(0, 0, 20);  // length 0
    add_frag(16, 4, 20);  // offset not a multiple of 8
    add_frag(20, 0, 20);  // good, previous end 24
    add_frag(8, 16, 20);  // below the previous end
    add_frag(8, 24, 20);  // good
    add_frag(16, 248, 20);  // past the frame length
    add_frag(8, 248, 20);  // ends exactly at the frame length
    send();
    add_frame_mark(21);  // resets the previous end
    if (BURSTS) add_burst_mark(3, 0, 256);
    add_frag(8, 0, 21);
    send();
    drain();
    begin
      int i = BURSTS ? 3 : 2;
      want_op(i++, OP_FRAG, ERR_HEADER, 1, 20);
      want_op(i++, OP_FRAG, ERR_DESC, 1, 20);
      want_op(i++, OP_FRAG, ERR_DESC, 1, 20);
      want_op(i++, OP_FRAG, ERR_NONE, 1, 20);
      want_op(i++, OP_FRAG, ERR_DESC, 1, 20);
      want_op(i++, OP_FRAG, ERR_NONE, 1, 20);
      want_op(i++, OP_FRAG, ERR_DESC, 1, 20);
      want_op(i++, OP_FRAG, ERR_NONE, 1, 20);
      want_op(i++, OP_FRAME, ERR_NONE, 1, 21);
      if (BURSTS) i++;
      want_op(i++, OP_FRAG, ERR_NONE, 1, 21);
      want(count_beats(1, 0) == 0, "no length error on as-received fragments");
    end
    frame_len = 4096;
    end_scenario();
  endtask

  task automatic burst_cases();
    begin_scenario("burst");
    reset_dut();
    frame_len = 1024;
    add_burst_mark(4, 0, 64);  // no frame open
    add_frame_mark(1);
    add_frame_mark(2);
    add_frag(8, 0, 2);  // no burst
    add_burst_mark(5, 8, 120);  // [8, 128)
    add_frag(56, 8, 2);
    add_frag(80, 64, 2);  // runs past the window
    add_burst_mark(6, 100, 100);  // overlaps
    add_frag(8, 144, 2);
    add_burst_mark(7, 128, 128);  // [128, 256)
    add_frag(32, 160, 2);
    add_burst_mark(8, 256, 256);  // used only in part
    add_frag(44, 256, 2);
    add_burst_mark(9, 512, 88);  // another ONU follows
    add_frag(8, 512, 2);
    add_burst_mark(10, 600, 500);  // past the frame length
    add_frag(8, 600, 2);
    add_frame_mark(3);  // closes the burst
    add_frag(8, 0, 3);
    add_burst_mark(11, 0, 8);
    add_frag(8, 8, 3);  // starts at the window end
    send();
    drain();
    begin
      int i = 0;
      want_op(i++, OP_BURST, ERR_NONE, 0, 0);
      want(!op_log[0].burst_valid, "burst without a frame is bad");
      i += 2;
      want_op(i++, OP_FRAG, ERR_BURST, 1, 2);
      want(op_log[i].burst_valid, "good burst");
      i++;
      want_op(i++, OP_FRAG, ERR_NONE, 1, 2);
      want(op_log[i-1].burst_onu == 5 && op_log[i-1].burst_valid, "owner 5");
      want_op(i++, OP_FRAG, ERR_BURST, 1, 2);
      want(!op_log[i].burst_valid, "overlapping burst is bad");
      i++;
      want_op(i++, OP_FRAG, ERR_BURST, 1, 2);
      i++;
      want_op(i++, OP_FRAG, ERR_NONE, 1, 2);
      want(op_log[i-1].burst_onu == 7, "owner 7");
      i++;
      want_op(i++, OP_FRAG, ERR_NONE, 1, 2);
      want(op_log[i].burst_valid, "next ONU's burst is good");
      i++;
      want_op(i++, OP_FRAG, ERR_NONE, 1, 2);
      want(op_log[i-1].burst_onu == 9, "owner 9");
      want(!op_log[i].burst_valid, "burst past the frame is bad");
      i++;
      want_op(i++, OP_FRAG, ERR_BURST, 1, 2);
      want_op(i++, OP_FRAME, ERR_NONE, 1, 3);
      want_op(i++, OP_FRAG, ERR_BURST, 1, 3);
      i++;
      want_op(i++, OP_FRAG, ERR_BURST, 1, 3);
    end
    frame_len = 4096;
    end_scenario();
  endtask

  task automatic ds_burst_mark_case();
    begin_scenario("DS burst mark");
    reset_dut();
    open_frame(40);
    add_frag(16, 0, 40);
    add_burst_mark(2, 64, 64);
    add_frag(16, 16, 40);
    send();
    drain();
    want_op(2, OP_FRAG, ERR_NONE, 1, 40);
    want_op(3, OP_BURST, ERR_NONE, 1, 40);
    want(!op_log[3].burst_valid, "DS burst mark has no effect");
    want_op(4, OP_FRAG, ERR_NONE, 1, 40);
    end_scenario();
  endtask

  task automatic length_cases();
    int dropped;
    int offset = 0;
    int odd_length = 2 * LANES + LANES / 2;  // three beats, the last one half full
    begin_scenario("length");
    reset_dut();
    open_frame(7);
    add_frag(5 * LANES, offset, 7, 0, 3);  // early TLAST
    offset += 5 * LANES;
    add_frag(5 * LANES, offset, 7);  // partial TKEEP on beat 1
    tx[tx.size()-4].keep = keep_of(4);
    offset += 5 * LANES;
    add_frag(5 * LANES, offset, 7);  // the top lane missing on beat 2
    tx[tx.size()-3].keep = keep_of(LANES - 1);
    offset += 5 * LANES;
    add_frag(odd_length, offset, 7, 0, 6);  // late TLAST, three extra beats
    offset += 3 * LANES;
    add_frag(odd_length, offset, 7);  // wrong TKEEP on the last beat
    tx[tx.size()-1].keep = keep_of(LANES);
    offset += 3 * LANES;
    add_frag(odd_length, offset, 7);  // right
    offset += 3 * LANES;
    add_frag(LANES, offset, 7, 0, 2);  // one beat expected, two sent
    offset += LANES;
    add_frag(odd_length, offset, 7, 1, 5);  // header error, taken as received
    send();
    drain();
    want(count_beats(1, 0) == 6, "six length faults");
    dropped = (3 + 2 + 3 + 1) * LANES;
    want(stat_bytes(ERR_LENGTH) == dropped, $sformatf(
         "length drop bytes %0d", stat_bytes(ERR_LENGTH)));
    want(count_stats(ERR_LENGTH, 1) == 0, "length drops count no fragment");
    end_scenario();
  endtask

  // Every last-beat size from one byte to a whole beat, alone and after two
  // whole beats, then last beats with a hole or one lane too many
  task automatic partial_beat_cases();
    int offset = 0;
    int faults = 0;
    int frags = 0;
    begin_scenario("partial last beats");
    reset_dut();
    open_frame(33);
    for (int bytes = 1; bytes <= LANES; bytes++) begin
      add_frag(bytes, offset, 33);
      offset += 8 * ((bytes + 7) / 8);
      add_frag(2 * LANES + bytes, offset, 33);
      offset += 8 * ((2 * LANES + bytes + 7) / 8);
      frags += 2;
    end
    for (int bytes = 2; bytes < LANES; bytes++) begin
      add_frag(LANES + bytes, offset, 33);
      tx[tx.size()-1].keep = keep_of(bytes) & ~KEEP_W'(2);
      offset += 8 * ((LANES + bytes + 7) / 8);
      add_frag(LANES + bytes, offset, 33);
      tx[tx.size()-1].keep = keep_of(bytes + 1);
      offset += 8 * ((LANES + bytes + 7) / 8);
      faults += 2;
      frags += 2;
    end
    send();
    drain();
    want(count_beats(1, 0) == faults, $sformatf(
         "%0d length faults, %0d wanted", count_beats(1, 0), faults));
    want(stat_bytes(ERR_LENGTH) == 0, "no bytes dropped");
    begin
      int seen = 0;
      foreach (op_log[i]) begin
        if (op_log[i].kind == OP_FRAG) begin
          seen++;
          want(op_log[i].err == ERR_NONE, $sformatf("op %0d is %s", i, op_log[i].err.name()));
        end
      end
      want(seen == frags, $sformatf("%0d of %0d fragment ops", seen, frags));
    end
    end_scenario();
  endtask

  // Frames of the longest length, with offsets and fragment ends at the field
  // limits. The first two fragments find the reset frame length.
  task automatic long_frame_cases();
    int top = MAX_FRAME_LEN;
    int last_offset = top - 8;  // the largest aligned offset inside the frame
    int offset_max = 2 ** OFFSET_W - 1;
    int near_top = last_offset - 8 * ((MAX_FRAG_LEN + 7) / 8);  // a longest fragment ends below
    begin_scenario("longest frame");
    reset_dut();
    add_frag(16, last_offset, 0);  // past the reset frame length
    add_frag(8, last_offset, 0);  // ends at it, no frame yet
    send();
    frame_len = FRAME_LEN_W'(top);
    open_frame(70);
    add_frag(MAX_FRAG_LEN, 0, 70);  // longest fragment
    add_frag(8, top, 70);  // starts at the frame end
    add_frag(MAX_FRAG_LEN, last_offset, 70);  // ends at 540,655
    add_frag(1, offset_max, 70);  // unaligned
    add_frag(MAX_FRAG_LEN, near_top, 70);
    add_frag(8, last_offset, 70);  // the last word of the frame
    add_frag(1, last_offset, 70);  // below the previous end
    if (BURSTS) begin
      add_frame_mark(71);
      add_burst_mark(4, last_offset, 16);  // past the frame end
      add_burst_mark(5, offset_max, offset_max);  // the largest fields
      add_burst_mark(6, 0, top);  // the whole frame
      add_frag(MAX_FRAG_LEN, near_top, 71);
      add_frag(8, last_offset, 71);
      add_burst_mark(7, top, 0);  // empty, at the frame end
    end
    send();
    drain();
    begin
      int i = 0;
      want_op(i++, OP_FRAG, ERR_DESC, 0, 0);
      want_op(i++, OP_FRAG, ERR_FRAME, 0, 0);
      i += BURSTS ? 3 : 2;
      want_op(i++, OP_FRAG, ERR_NONE, 1, 70);
      want_op(i++, OP_FRAG, ERR_DESC, 1, 70);
      want_op(i++, OP_FRAG, ERR_DESC, 1, 70);
      want_op(i++, OP_FRAG, ERR_DESC, 1, 70);
      want_op(i++, OP_FRAG, ERR_NONE, 1, 70);
      want_op(i++, OP_FRAG, ERR_NONE, 1, 70);
      want_op(i++, OP_FRAG, ERR_DESC, 1, 70);
      if (BURSTS) begin
        want_op(i++, OP_FRAME, ERR_NONE, 1, 71);
        want(!op_log[i++].burst_valid, "burst past the frame end is bad");
        want(!op_log[i++].burst_valid, "burst of the largest fields is bad");
        want(op_log[i++].burst_valid, "burst over the whole frame is good");
        want_op(i++, OP_FRAG, ERR_NONE, 1, 71);
        want_op(i++, OP_FRAG, ERR_NONE, 1, 71);
        want(op_log[i++].burst_valid, "empty burst at the frame end is good");
      end
      want(op_log.size() == i, "op count");
    end
    frame_len = 4096;
    end_scenario();
  endtask

  task automatic transmit_credit_case(string name, int which);
    begin_scenario({"transmit credits ", name});
    reset_dut();
    open_frame(9);
    hold_fifo = (which == 0);
    hold_records = (which == 1);
    hold_ops = (which == 2);
    hold_decisions = (which == 3);
    hold_ring = (which == 4);
    backlog_percent = (which == 5) ? 50 : 100;
    fork
      begin
        for (int f = 0; f < 70; f++) add_frag(24, 24 * f, 9);
        send();
      end
      begin
        idle(400);
        hold_fifo = 0;
        hold_records = 0;
        hold_ops = 0;
        hold_decisions = 0;
        hold_ring = 0;
      end
    join
    want(stall_cycles > 0, "the input was held");
    backlog_percent = 100;
    end_scenario();
  endtask

  // The FIFO keeps one entry for the terminator, so a fragment of six beats
  // more than the FIFO holds keeps FIFO_DEPTH - 1 of them. The ring case
  // keeps the beats of RING_DEPTH blocks.
  task automatic receive_contract_cases();
    int terminators;
    int fifo_beats = FIFO_DEPTH + 6;
    int ring_beats = (RING_DEPTH + 4) * BLOCK_BEATS;
    int dropped = (fifo_beats - (FIFO_DEPTH - 1)) * LANES + 16 +
        (ring_beats - RING_DEPTH * BLOCK_BEATS) * LANES + 16;
    begin_scenario("receive contract");
    reset_dut();
    open_frame(5);
    idle(10);
    hold_fifo = 1;
    add_frag(fifo_beats * LANES, 0, 5);  // more beats than FIFO entries
    add_frag(16, fifo_beats * LANES, 5);  // no room at its first beat
    add_frame_mark(6);  // no room, dropped silently
    send();
    idle(10);
    hold_fifo = 0;
    idle(RING_DEPTH + 40);
    hold_ring = 1;
    add_frame_mark(6);
    add_frame_mark(7);
    if (BURSTS) add_burst_mark(3, 0, 4096);
    add_frag(ring_beats * LANES, 0, 7);  // more blocks than ring slots
    add_frag(16, ring_beats * LANES, 7);
    send();
    idle(10);
    hold_ring = 0;
    idle(RING_DEPTH + 40);
    add_frag(16, ring_beats * LANES + 16, 7);
    send();
    drain();
    terminators = count_beats(0, 1);
    want(terminators == 2, $sformatf("%0d terminators", terminators));
    want(count_stats(ERR_CONTRACT, 1) == 2, "two fragments dropped whole");
    want(stat_bytes(ERR_CONTRACT) == dropped, $sformatf(
         "contract drop bytes %0d, %0d wanted", stat_bytes(ERR_CONTRACT), dropped));
    want(op_log[op_log.size()-1].err == ERR_NONE, "traffic resumes");
    end_scenario();
  endtask

  task automatic init_cases();
    begin_scenario("not ready");
    reset_dut();
    ready = 0;
    if (!TRANSMIT) begin
      add_frame_mark(1);
      add_frag(20, 0, 1);
      add_frag(8, 24, 1);
      send();
    end else begin
      fork
        begin
          add_frame_mark(1);
          send();
        end
        idle(30);
      join_any
    end
    idle(5);
    want(beat_log.size() == 0, "nothing taken before ready");
    if (!TRANSMIT) begin
      want(count_stats(ERR_INIT, 1) == 2 && stat_bytes(ERR_INIT) == 28, "init drops counted");
    end
    ready = 1;
    if (TRANSMIT) wait (tx.size() == 0 && !s_tvalid);
    drain();
    if (TRANSMIT) want(beat_log.size() == 1, "mark taken once ready");
    end_scenario();
  endtask

  // BURST-FRAMED TRANSMIT
  // Checks every fragment op from index first on: good, in a good burst of owner 0
  function automatic void want_good_burst_frags(int first, int frags);
    int seen = 0;
    for (int i = first; i < op_log.size(); i++) begin
      if (op_log[i].kind == OP_FRAG) begin
        seen++;
        want(op_log[i].err == ERR_NONE && op_log[i].burst_valid && op_log[i].burst_onu == 0,
             $sformatf(
             "fragment op %0d is %s, burst_valid %b, owner %0d",
             i,
             op_log[i].err.name(),
             op_log[i].burst_valid,
             op_log[i].burst_onu
             ));
      end else if (op_log[i].kind == OP_BURST) begin
        want(op_log[i].burst_valid, $sformatf("burst op %0d is good", i));
      end
    end
    want(seen == frags, $sformatf("%0d of %0d fragment ops", seen, frags));
  endfunction

  task automatic burst_backpressure_case();
    int first;
    begin_scenario("backpressure in a burst");
    reset_dut();
    add_frame_mark(29);
    add_frame_mark(30);
    add_burst_mark(0, 0, 2048);
    send();
    drain();
    first = op_log.size();
    fork
      begin
        for (int f = 0; f < 40; f++) add_frag(48, 48 * f, 30);
        send();
      end
      begin
        hold_ring = 1;
        idle(80);
        hold_ring = 0;
        hold_fifo = 1;
        idle(80);
        hold_fifo = 0;
        hold_ops  = 1;
        idle(80);
        hold_ops = 0;
        backlog_percent = 30;
      end
    join
    drain();
    backlog_percent = 100;
    want(stall_cycles > 0, "the input was held inside the burst");
    want_good_burst_frags(first, 40);
    end_scenario();
  endtask

  // Every beat of a burst that follows an idle gap is taken in the cycle it
  // is offered, and the fragment beats follow each other with no bubble.
  task automatic burst_after_gap_case();
    int first_accept;
    int first_op;
    int beats = 8 * beats_of(64);
    begin_scenario("burst after a gap");
    reset_dut();
    add_frame_mark(50);
    add_frame_mark(51);
    add_burst_mark(0, 0, 512);
    for (int f = 0; f < 4; f++) add_frag(64, 64 * f, 51);
    send();
    idle(60);
    want(stall_cycles == 0, "first burst at full rate");
    first_accept = accept_log.size();
    first_op = op_log.size();
    add_burst_mark(0, 1024, 1024);
    for (int f = 0; f < 8; f++) add_frag(64, 1024 + 64 * f, 51);
    send();
    drain();
    want(stall_cycles == 0, "no stall after the gap");
    want(accept_log.size() == first_accept + 1 + beats, "mark and every beat taken");
    if (accept_log.size() == first_accept + 1 + beats) begin
      want(accept_log[first_accept+1] - accept_log[first_accept] == 2,
           "first beat taken at the first packet start allowed after the mark");
      want(accept_log[first_accept+beats] - accept_log[first_accept+1] == longint'(beats) - 1,
           "one beat every cycle");
    end
    want_good_burst_frags(first_op, 8);
    end_scenario();
  endtask

  task automatic bursts_per_frame_case();
    begin_scenario("bursts per frame");
    reset_dut();
    frame_len = 2048;
    add_frame_mark(60);
    add_frame_mark(61);
    add_burst_mark(0, 0, 256);
    add_frag(64, 0, 61);
    add_frag(64, 64, 61);
    add_burst_mark(0, 512, 128);
    add_frag(128, 512, 61);
    add_frag(16, 704, 61);  // between bursts
    add_burst_mark(0, 1024, 64);
    add_frag(64, 1024, 61);
    add_burst_mark(0, 1088, 512);  // starts where the last one ended
    add_frag(40, 1088, 61);
    add_frag(8, 1600, 61);  // past its end
    add_frame_mark(62);
    add_frag(8, 0, 62);  // the frame mark closed the burst
    add_burst_mark(0, 0, 64);
    add_frag(56, 8, 62);
    send();
    drain();
    begin
      int i = 2;
      want_op(i, OP_BURST, ERR_NONE, 1, 61);
      want(op_log[i++].burst_valid, "first burst");
      want_op(i++, OP_FRAG, ERR_NONE, 1, 61);
      want_op(i++, OP_FRAG, ERR_NONE, 1, 61);
      want(op_log[i++].burst_valid, "second burst");
      want_op(i++, OP_FRAG, ERR_NONE, 1, 61);
      want_op(i++, OP_FRAG, ERR_BURST, 1, 61);
      want(op_log[i++].burst_valid, "third burst");
      want_op(i++, OP_FRAG, ERR_NONE, 1, 61);
      want(op_log[i++].burst_valid, "fourth burst");
      want_op(i++, OP_FRAG, ERR_NONE, 1, 61);
      want(op_log[i-1].burst_valid && op_log[i-1].burst_onu == 0, "owner 0");
      want_op(i++, OP_FRAG, ERR_BURST, 1, 61);
      want_op(i++, OP_FRAME, ERR_NONE, 1, 62);
      want_op(i++, OP_FRAG, ERR_BURST, 1, 62);
      want(op_log[i++].burst_valid, "burst of the next frame");
      want_op(i++, OP_FRAG, ERR_NONE, 1, 62);
      want(op_log.size() == i, "op count");
    end
    frame_len = 4096;
    end_scenario();
  endtask

  // Burst marks and one-beat fragments alternate, one packet every two
  // cycles, first with prompt returns and then with op returns held now and
  // then. Every packet must give its op, and a mark must wait for its credit.
  task automatic mark_alternation_case();
    int first;
    int packets = 0;
    begin_scenario("marks alternating with one-beat fragments");
    reset_dut();
    frame_len = 8192;
    add_frame_mark(80);
    add_frame_mark(81);
    send();
    drain();
    first = op_log.size();
    for (int p = 0; p < 100; p++) begin
      add_burst_mark(0, 16 * p, 8);
      add_frag(8, 16 * p, 81);
      packets += 2;
    end
    send();
    drain();
    want(stall_cycles == 0, "one packet every two cycles with prompt returns");
    if (accept_log.size() > 3) begin
      longint span = accept_log[accept_log.size()-1] - accept_log[2];
      want(span == 2 * (longint'(accept_log.size()) - 3), "a packet start every two cycles");
    end
    fork
      begin
        for (int p = 100; p < 300; p++) begin
          add_burst_mark(0, 16 * p, 8);
          add_frag(8, 16 * p, 81);
          packets += 2;
        end
        send();
      end
      begin
        for (int k = 0; k < 10; k++) begin
          idle(20);
          hold_ops = 1;
          idle(12);
          hold_ops = 0;
        end
      end
    join
    drain();
    want(stall_cycles > 0, "held op returns stall the marks");
    want(op_log.size() - first == packets, $sformatf(
         "%0d ops for %0d packets", op_log.size() - first, packets));
    want_good_burst_frags(first, packets / 2);
    frame_len = 4096;
    end_scenario();
  endtask

  // A transmit input with prompt returns takes one beat every cycle, and
  // one-beat packets one every two cycles.
  task automatic line_rate_case();
    int offset = 0;
    int beats = 0;
    int packets = 60;
    bit spaced;
    begin_scenario("line rate");
    reset_dut();
    frame_len = FRAME_LEN_W'(MAX_FRAME_LEN);
    open_frame(90);
    drain();
    accept_log.delete();
    stall_cycles = 0;
    for (int f = 0; f < packets; f++) begin
      int length = $urandom_range(LANES + 1, 12 * LANES);
      add_frag(length, offset, 90);
      beats += beats_of(length);
      offset += 8 * ((length + 7) / 8);
    end
    send();
    drain();
    want(stall_cycles == 0, $sformatf("%0d stall cycles", stall_cycles));
    want(accept_log.size() == beats && accept_log[beats-1] - accept_log[0] == longint'(beats) - 1,
         "one beat every cycle");
    accept_log.delete();
    for (int f = 0; f < packets; f++) begin
      add_frag($urandom_range(1, LANES), offset, 90);
      offset += 8 * ((LANES + 7) / 8);
    end
    send();
    drain();
    want(stall_cycles == 0, $sformatf("%0d stall cycles with one-beat packets", stall_cycles));
    spaced = accept_log.size() == packets &&
        accept_log[packets-1] - accept_log[0] == 2 * longint'(packets) - 2;
    want(spaced, "a packet start every two cycles");
    want(op_log[op_log.size()-1].err == ERR_NONE, "last fragment good");
    frame_len = 4096;
    end_scenario();
  endtask

  // Random packets with random faults, returns and backlog. The frame
  // positions run from base to base + 2,048, which is the frame length.
  task automatic random_traffic(int packets, int base = 0);
    logic [47:0] count = 48'd1000;
    int offset = base;
    begin_scenario(base == 0 ? "random" : "random near the frame end");
    reset_dut();
    gap_max = TRANSMIT ? 1 : 3;
    return_percent = 60;
    backlog_percent = 80;
    frame_len = FRAME_LEN_W'(base + 2048);
    random_holds = 1;
    add_frame_mark(count);
    for (int p = 0; p < packets; p++) begin
      int choice = $urandom_range(99);
      if (choice < 6 || offset > base + 1800) begin
        int r = $urandom_range(9);
        count = (r == 0) ? 48'({$urandom, $urandom}) : (r == 1) ? count + 48'd2 : count + 48'd1;
        add_frame_mark(count);
        offset = base;
        if (BURSTS) add_burst_mark($urandom_range(127), base, $urandom_range(1, 4) * 512);
      end else if (BURSTS && choice < 12) begin
        add_burst_mark($urandom_range(127), offset + 8 * $urandom_range(0, 3), 8 * $urandom_range(
                       0, 80));
      end else begin
        int length = $urandom_range(1, 20 * LANES);
        int fault = $urandom_range(99);
        int start = (fault < 5) ? base + 8 * $urandom_range(0, 255) : offset;
        int beats = 0;
        int first = tx.size();
        if (fault >= 5 && fault < 10) beats = $urandom_range(1, 24);
        add_frag(length, start, (fault == 10) ? $urandom_range(15) : int'(count[3:0]), fault == 11,
                 beats);
        if (fault >= 12 && fault < 16) begin
          tx[tx.size()-1].keep = KEEP_W'($urandom_range(2 ** LANES - 1));
        end
        if (fault == 16) tx[first].last = ($urandom_range(1) == 1);
        if (fault == 17 && tx.size() - first > 1) begin
          tx[first+$urandom_range(tx.size()-first-2)].keep =
              KEEP_W'($urandom_range(2 ** LANES - 1));
        end
        offset = start + (length + 7) / 8 * 8;
      end
      if (tx.size() > 40) send();
    end
    send();
    random_holds = 0;
    hold_fifo = 0;
    hold_ring = 0;
    hold_ops = 0;
    gap_max = 0;
    return_percent = 100;
    backlog_percent = 100;
    frame_len = 4096;
    end_scenario();
  endtask

  // SEQUENCE
  initial begin
    done_o = 0;
    passed_o = 0;
    failed_o = 0;
    errors = 0;
    checks = 0;
    local_rst_n = 1;
    s_tvalid = 0;
    s_tdata = '0;
    s_tkeep = '0;
    s_tlast = 0;
    s_tuser = '0;
    ready = 1;
    frame_len = 4096;
    hold_fifo = 0;
    hold_records = 0;
    hold_ops = 0;
    hold_decisions = 0;
    hold_ring = 0;
    return_percent = 100;
    backlog_percent = 100;
    gap_max = 0;
    wait (rst_ni);
    idle(2);

    confirmation_cases();
    descriptor_cases();
    length_cases();
    init_cases();
    if (BURSTS) begin
      burst_cases();
    end else begin
      ds_burst_mark_case();
    end
    if (TRANSMIT) begin
      transmit_credit_case("FIFO", 0);
      transmit_credit_case("records", 1);
      transmit_credit_case("op queue", 2);
      transmit_credit_case("decisions", 3);
      transmit_credit_case("ring", 4);
      transmit_credit_case("backlog", 5);
    end else begin
      receive_contract_cases();
    end
    if (TRANSMIT && BURSTS) begin
      burst_backpressure_case();
      burst_after_gap_case();
      bursts_per_frame_case();
      mark_alternation_case();
    end
    partial_beat_cases();
    long_frame_cases();
    if (TRANSMIT) line_rate_case();
    random_traffic(3000);
    random_traffic(1000, MAX_FRAME_LEN - 2048);
    done_o = 1;
  end

endmodule
