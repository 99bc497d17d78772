// Fragment intake of one port-direction: parsing, checks, length rule and credits.
module lve_intake
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = LVE_CFG_DEFAULT,
    parameter lve_dir_e DIR = DIR_DS
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           s_tvalid_i,
    output logic                           s_tready_o,
    input  logic         [     DATA_W-1:0] s_tdata_i,
    input  logic         [     KEEP_W-1:0] s_tkeep_i,
    input  logic                           s_tlast_i,
    input  lve_tuser_t                     s_tuser_i,
    input  logic                           ready_i,
    input  logic         [FRAME_LEN_W-1:0] frame_len_i,
    input  logic         [    STAMP_W-1:0] stamp_i,
    output logic                           op_valid_o,
    output lve_op_t                        op_o,
    input  logic                           op_pop_i,
    output logic                           beat_valid_o,
    output lve_beat_t                      beat_o,
    output logic                           tick_valid_o,
    output lve_tick_t                      tick_o,
    input  logic                           fifo_pop_i,
    input  logic                           record_free_i,
    input  logic                           dec_pop_i,
    input  logic                           ring_cancel_i,
    input  logic                           ring_free_i,
    input  logic                           backlog_ok_i,
    output logic                           stat_valid_o,
    output lve_stat_ev_t                   stat_o
);

  localparam bit TX = dir_is_tx(CFG.role, DIR);
  localparam int unsigned FIFO_DEPTH = cfg_fifo_depth(CFG, DIR);
  localparam int unsigned FIFO_RESERVE = TX ? 0 : 1;
  localparam int unsigned RECORDS = cfg_records(CFG, DIR);
  localparam int unsigned DECISIONS = cfg_decisions(CFG, DIR);
  localparam int unsigned RING_DEPTH = cfg_ring_depth(CFG, DIR);
  localparam int unsigned INDEX_W = BLOCKS_W + 1;
  localparam int unsigned LANES = CFG.beat_bytes;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned BEAT_DATA_W = 8 * LANES;
  localparam int unsigned WORD_W = $clog2(WORD_BYTES);
  // Beats are counted in 8-byte words. A 16-byte beat steps by two, so it
  // never sits on an odd word and opens a keystream block every time.
  localparam int unsigned WORDS = LANES / WORD_BYTES;
  localparam logic [REC_W-1:0] LAST_RECORD = REC_W'(RECORDS - 1);
  localparam logic [LEN_W-1:0] ONE_BEAT_BYTES = LEN_W'(LANES);

  // Beat registers of the build's own width. A build of 8-byte beats stores
  // no upper lanes.
  typedef struct packed {
    logic [BEAT_DATA_W-1:0] data;
    logic [LANES-1:0]       keep;
    logic                   first;
    logic                   last;
    logic                   mark;
    logic                   len_err;
    logic                   contract;
    logic [REC_W-1:0]       record;
    logic                   odd;
  } beat_t;

  if (LANES != WORD_BYTES && LANES != BLOCK_W / 8) begin : g_bad_lanes
    $error("lve_intake: beat_bytes must be 8 or 16");
  end

  // Offset + length stays below 2**FRAME_LEN_W, the width of every sum
  if ((2 ** OFFSET_W) - 1 + MAX_FRAG_LEN >= 2 ** FRAME_LEN_W) begin : g_bad_sum
    $error("lve_intake: offset + length does not fit FRAME_LEN_W");
  end

  // PACKET STATE
  logic                           in_packet_q;  // the next beat continues a packet
  logic                           drop_q;  // the rest of the packet is dropped
  logic                           drop_start_q;  // drop_q came from the length rule at the start
  logic                           dropping;
  lve_err_e                       drop_class_q;
  logic                           as_received_q;  // header or descriptor error, no length rule
  logic         [    INDEX_W-1:0] index_q;  // word index of the next beat
  logic         [    INDEX_W-1:0] last_index_q;  // word index of the last beat
  logic         [     LANE_W-1:0] tail_bytes_q;  // length modulo 8
  logic         [      REC_W-1:0] record_q;
  logic         [      REC_W-1:0] next_record_q;

  logic                           in_packet_d;
  logic                           drop_d;
  logic                           drop_start_d;
  lve_err_e                       drop_class_d;

  // CHECK STAGE
  logic                           s1_beat_valid_q;
  beat_t                          s1_beat_q;
  logic                           s1_as_received_q;  // start beat taken as received
  logic                           s1_tlast_q;
  beat_t                          s1_beat;
  logic                           s1_op_valid_q;
  lve_op_kind_e                   s1_kind_q;
  logic         [      REC_W-1:0] s1_record_q;
  lve_tuser_t                     s1_tuser_q;
  lve_err_e                       s1_err_q;
  logic         [FRAME_LEN_W-1:0] s1_frag_end_q;

  // OUTPUT STAGE
  logic                           beat_valid_q;
  beat_t                          beat_q;
  logic                           op_valid_q;
  lve_op_t                        op_q;
  logic                           tick_valid_q;
  lve_tick_t                      tick_q;
  logic                           stat_valid_q;
  lve_stat_ev_t                   stat_q;

  // CREDITS
  logic                           fifo_room;
  logic                           record_room;
  logic                           op_room;
  logic                           dec_room;
  logic                           ring_room;
  logic                           take_fifo;
  logic                           take_record;
  logic                           take_op;
  logic                           take_dec;
  logic                           take_ring;

  // INPUT STAGE
  logic         [BEAT_DATA_W-1:0] data;
  logic         [      LANES-1:0] keep;
  logic                           in_ready;
  logic                           accept;
  logic                           start;
  logic                           is_mark;
  logic         [FRAME_LEN_W-1:0] frame_len;
  logic         [FRAME_LEN_W-1:0] prev_end;
  logic         [FRAME_LEN_W-1:0] frag_start;
  logic         [FRAME_LEN_W-1:0] frag_end;
  logic         [  FRAME_LEN_W:0] end_carry;  // offset + length + ~frame_len
  logic                           desc_bad;
  lve_err_e                       intake_err;
  logic                           as_received;
  logic                           rule_off;  // the length rule is off for a continuing beat
  logic                           at_last;
  logic         [     LANE_W-1:0] tail_bytes;
  logic         [      LANES-1:0] last_keep;
  logic                           frag_last;
  logic                           len_err;
  logic         [      REC_W-1:0] record;
  logic         [      LEN_W-1:0] beat_bytes;
  logic                           start_room;
  logic                           beat_room;
  logic                           mark_room;

  logic                           beat_valid_d;
  beat_t                          beat_d;
  logic                           op_valid_d;
  lve_op_kind_e                   kind_d;
  logic                           tick_valid_d;
  lve_tick_t                      tick_d;
  logic                           stat_valid_d;
  lve_stat_ev_t                   stat_d;

  // TRACKER RESULTS
  logic                           frame_err;
  logic                           burst_err;
  logic         [     FCNT_W-1:0] track_fcnt;
  logic                           track_confirmed;
  logic                           track_burst_valid;
  logic         [      ONU_W-1:0] track_burst_onu;
  lve_op_t                        op_d;

  // HANDSHAKE
  // A transmit beat is taken only when every credit it could need has room,
  // judged from registered counts, so s_tready_o never depends on s_tvalid_i.
  // A mark therefore waits for the credits of a fragment start as well. The
  // receive TREADY is the reset itself and stays out of the accept logic, so
  // that the reset net drives no flop's data input.
  if (TX) begin : g_tx_ready
    assign start_room = fifo_room && record_room && op_room && dec_room && ring_room &&
        backlog_ok_i;
    assign beat_room = fifo_room && (index_q[0] || (ring_room && backlog_ok_i));
    assign mark_room = 1'b1;
    assign in_ready = ready_i && (in_packet_q ? (dropping || beat_room) : start_room);
    assign s_tready_o = in_ready;
  end else begin : g_rx_ready
    logic unused_backlog;
    assign unused_backlog = backlog_ok_i;
    assign start_room     = fifo_room && record_room && op_room && dec_room && ring_room;
    assign beat_room      = fifo_room && (index_q[0] || ring_room);
    assign mark_room      = fifo_room && op_room;
    assign in_ready       = 1'b1;
    assign s_tready_o     = rst_ni;
  end

  assign accept = s_tvalid_i && in_ready;
  assign start = accept && !in_packet_q;
  assign is_mark = (keep == '0) && s_tlast_i;

  // BEAT LANES
  // A build of 8-byte beats gets zero in the upper lanes and takes no logic
  // from them.
  assign data = s_tdata_i[BEAT_DATA_W-1:0];
  assign keep = s_tkeep_i[LANES-1:0];

  if (LANES < KEEP_W) begin : g_narrow
    logic unused_lanes;
    assign unused_lanes = ^{s_tdata_i[DATA_W-1:BEAT_DATA_W], s_tkeep_i[KEEP_W-1:LANES]};
  end

  // HEADER AND DESCRIPTOR CHECKS
  assign frag_start = FRAME_LEN_W'(s_tuser_i.desc.offset);
  assign frag_end = frag_start + FRAME_LEN_W'(s_tuser_i.desc.length);

  // Compare the end with the frame length in the carry of one three-input add
  // rather than through frag_end, because the add and compare in series
  // missed the clock. Offset + length reaches 540,670 at most, below
  // 2**FRAME_LEN_W, and the sum with ~frame_len is one bit wider, so the
  // carry is set exactly when offset + length > frame_len and nothing wraps.
  assign end_carry = {1'b0, frag_start} + (FRAME_LEN_W + 1)'(s_tuser_i.desc.length) +
      {1'b0, ~frame_len};
  assign desc_bad = (s_tuser_i.desc.length == '0) || (s_tuser_i.desc.offset[WORD_W-1:0] != '0) ||
      (frag_start < prev_end) || end_carry[FRAME_LEN_W];

  always_comb begin
    intake_err = ERR_NONE;
    if (s_tuser_i.desc.hdr_err) begin
      intake_err = ERR_HEADER;
    end else if (desc_bad) begin
      intake_err = ERR_DESC;
    end
  end

  // LENGTH RULE
  // A start beat is judged here as if the rule applied, and a header or
  // descriptor error takes the rule back a stage later, because the
  // descriptor check and the rule in series missed the clock.
  assign as_received = in_packet_q ? as_received_q : (s_tuser_i.desc.hdr_err || desc_bad);
  assign rule_off = in_packet_q && as_received_q;
  assign dropping = drop_q && !(drop_start_q && as_received_q);
  assign at_last = in_packet_q ? (index_q == last_index_q) : (s_tuser_i.desc.length <= ONE_BEAT_BYTES);
  assign tail_bytes = in_packet_q ? tail_bytes_q : s_tuser_i.desc.length[LANE_W-1:0];
  assign last_keep = (tail_bytes == '0) ? '1 : LANES'((LANES'(1) << tail_bytes) - 1'b1);

  always_comb begin
    frag_last = s_tlast_i;
    len_err   = 1'b0;
    if (!rule_off) begin
      if (at_last) begin
        frag_last = 1'b1;
        len_err   = !s_tlast_i || (keep != last_keep);
      end else begin
        frag_last = s_tlast_i || (keep != '1);
        len_err   = frag_last;
      end
    end
  end

  assign record = in_packet_q ? record_q : next_record_q;
  assign beat_bytes = LEN_W'($countones(keep));

  // BEAT DISPOSITION
  always_comb begin
    in_packet_d       = in_packet_q;
    drop_d            = drop_q;
    drop_start_d      = 1'b0;
    drop_class_d      = drop_class_q;
    beat_valid_d      = 1'b0;
    beat_d            = '0;
    op_valid_d        = 1'b0;
    kind_d            = OP_FRAG;
    tick_valid_d      = 1'b0;
    tick_d            = '0;
    stat_valid_d      = 1'b0;
    stat_d            = '0;
    take_fifo         = 1'b0;
    take_record       = 1'b0;
    take_op           = 1'b0;
    take_dec          = 1'b0;
    take_ring         = 1'b0;

    beat_d.data       = data;
    beat_d.keep       = keep;
    beat_d.first      = !in_packet_q;
    beat_d.last       = frag_last;
    beat_d.len_err    = len_err;
    beat_d.record     = record;
    beat_d.odd        = in_packet_q && index_q[0];

    tick_d.record     = record;
    tick_d.block      = in_packet_q ? BLOCKS_W'(index_q >> 1) : '0;
    tick_d.stamp      = stamp_i;
    tick_d.last       = frag_last;

    stat_d.drop_bytes = FRAG_BYTES_W'(beat_bytes);

    if (accept) begin
      if (!in_packet_q) begin
        // Packet start
        if (is_mark) begin
          if ((TX || ready_i) && mark_room) begin
            beat_valid_d = 1'b1;
            beat_d       = '0;
            beat_d.data  = BEAT_DATA_W'(s_tuser_i.bits);
            beat_d.first = 1'b1;
            beat_d.last  = 1'b1;
            beat_d.mark  = 1'b1;
            op_valid_d   = 1'b1;
            kind_d       = s_tuser_i.frame.kind == MARK_BURST ? OP_BURST : OP_FRAME;
            take_fifo    = 1'b1;
            take_op      = 1'b1;
          end
        end else if (!TX && (!ready_i || !start_room)) begin
          stat_valid_d = 1'b1;
          stat_d.cls   = ready_i ? ERR_CONTRACT : ERR_INIT;
          stat_d.frag  = 1'b1;
          in_packet_d  = !s_tlast_i;
          drop_d       = !s_tlast_i;
          drop_class_d = stat_d.cls;
        end else begin
          beat_valid_d = 1'b1;
          op_valid_d   = 1'b1;
          tick_valid_d = 1'b1;
          take_fifo    = 1'b1;
          take_record  = 1'b1;
          take_op      = 1'b1;
          take_dec     = 1'b1;
          take_ring    = 1'b1;
          in_packet_d  = !s_tlast_i;
          drop_d       = !s_tlast_i && frag_last;
          drop_start_d = 1'b1;
          drop_class_d = ERR_LENGTH;
        end
      end else if (dropping) begin
        stat_valid_d = (beat_bytes != '0);
        stat_d.cls   = drop_class_q;
        in_packet_d  = !s_tlast_i;
        drop_d       = !s_tlast_i;
      end else if (!TX && !beat_room) begin
        // Cut for room: the reserve entry takes a null terminator
        beat_valid_d    = 1'b1;
        beat_d.data     = '0;
        beat_d.keep     = '0;
        beat_d.last     = 1'b1;
        beat_d.len_err  = 1'b0;
        beat_d.contract = 1'b1;
        take_fifo       = 1'b1;
        stat_valid_d    = 1'b1;
        stat_d.cls      = ERR_CONTRACT;
        in_packet_d     = !s_tlast_i;
        drop_d          = !s_tlast_i;
        drop_class_d    = ERR_CONTRACT;
      end else begin
        beat_valid_d = 1'b1;
        tick_valid_d = !index_q[0];
        take_fifo    = 1'b1;
        take_ring    = !index_q[0];
        in_packet_d  = !s_tlast_i;
        drop_d       = !s_tlast_i && frag_last;
        drop_class_d = ERR_LENGTH;
      end
    end
  end

  // PACKET STATE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q   <= 1'b0;
      drop_q        <= 1'b0;
      drop_start_q  <= 1'b0;
      drop_class_q  <= ERR_NONE;
      as_received_q <= 1'b0;
      index_q       <= '0;
      last_index_q  <= '0;
      tail_bytes_q  <= '0;
      record_q      <= '0;
      next_record_q <= '0;
    end else if (accept) begin
      in_packet_q  <= in_packet_d;
      drop_q       <= drop_d;
      drop_start_q <= drop_start_d;
      drop_class_q <= drop_class_d;
      index_q      <= in_packet_q ? index_q + INDEX_W'(WORDS) : INDEX_W'(WORDS);
      if (take_record) begin
        as_received_q <= as_received;
        last_index_q  <= INDEX_W'((s_tuser_i.desc.length - 1'b1) >> WORD_W) & ~INDEX_W'(WORDS - 1);
        tail_bytes_q  <= tail_bytes;
        record_q      <= next_record_q;
        next_record_q <= (next_record_q == LAST_RECORD) ? '0 : next_record_q + 1'b1;
      end
    end
  end

  // CREDIT COUNTERS
  lve_intake_credit #(
      .DEPTH  (FIFO_DEPTH),
      .RESERVE(FIFO_RESERVE),
      .RETURNS(1)
  ) u_fifo_credit (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .take_i  (take_fifo),
      .return_i(fifo_pop_i),
      .room_o  (fifo_room)
  );

  lve_intake_credit #(
      .DEPTH  (RECORDS),
      .RESERVE(0),
      .RETURNS(1)
  ) u_record_credit (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .take_i  (take_record),
      .return_i(record_free_i),
      .room_o  (record_room)
  );

  lve_intake_credit #(
      .DEPTH  (CFG.op_queue_depth),
      .RESERVE(0),
      .RETURNS(1)
  ) u_op_credit (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .take_i  (take_op),
      .return_i(op_pop_i),
      .room_o  (op_room)
  );

  lve_intake_credit #(
      .DEPTH  (DECISIONS),
      .RESERVE(0),
      .RETURNS(1)
  ) u_dec_credit (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .take_i  (take_dec),
      .return_i(dec_pop_i),
      .room_o  (dec_room)
  );

  lve_intake_credit #(
      .DEPTH  (RING_DEPTH),
      .RESERVE(0),
      .RETURNS(2)
  ) u_ring_credit (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .take_i  (take_ring),
      .return_i({ring_cancel_i, ring_free_i}),
      .room_o  (ring_room)
  );

  // CHECK STAGE REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_beat_valid_q <= 1'b0;
      s1_op_valid_q   <= 1'b0;
      s1_kind_q       <= OP_FRAG;
      tick_valid_q    <= 1'b0;
      stat_valid_q    <= 1'b0;
    end else begin
      s1_beat_valid_q <= beat_valid_d;
      s1_op_valid_q   <= op_valid_d;
      s1_kind_q       <= kind_d;
      tick_valid_q    <= tick_valid_d;
      stat_valid_q    <= stat_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_beat_q        <= beat_d;
    s1_as_received_q <= !in_packet_q && as_received;
    s1_tlast_q       <= s_tlast_i;
    s1_record_q   <= next_record_q;
    s1_tuser_q    <= s_tuser_i;
    s1_err_q      <= intake_err;
    s1_frag_end_q <= frag_end;
    tick_q        <= tick_d;
    stat_q        <= stat_d;
  end

  // A start beat taken as received ends at its TLAST, with no length fault.
  always_comb begin
    s1_beat = s1_beat_q;
    if (s1_as_received_q && !s1_beat_q.mark) begin
      s1_beat.last    = s1_tlast_q;
      s1_beat.len_err = 1'b0;
    end
  end

  // The tick takes the same end, after its register, which keeps the
  // descriptor check out of the tick's input.
  always_comb begin
    tick_o = tick_q;
    if (s1_as_received_q) begin
      tick_o.last = s1_tlast_q;
    end
  end

  // FRAME TRACKER
  lve_frame_tracker #(
      .DIR(DIR)
  ) u_tracker (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_len_i  (frame_len_i),
      .frame_mark_i (s1_op_valid_q && (s1_kind_q == OP_FRAME)),
      .burst_mark_i (s1_op_valid_q && (s1_kind_q == OP_BURST)),
      .frag_i       (s1_op_valid_q && (s1_kind_q == OP_FRAG)),
      .frag_good_i  (s1_err_q == ERR_NONE),
      .tuser_i      (s1_tuser_q),
      .frag_end_i   (s1_frag_end_q),
      .frame_len_o  (frame_len),
      .prev_end_o   (prev_end),
      .frame_err_o  (frame_err),
      .burst_err_o  (burst_err),
      .fcnt_o       (track_fcnt),
      .confirmed_o  (track_confirmed),
      .burst_valid_o(track_burst_valid),
      .burst_onu_o  (track_burst_onu)
  );

  // OPERATION
  always_comb begin
    op_d             = '0;
    op_d.kind        = s1_kind_q;
    op_d.desc        = s1_tuser_q.desc;
    op_d.fcnt        = track_fcnt;
    op_d.confirmed   = track_confirmed;
    op_d.burst_valid = track_burst_valid;
    op_d.burst_onu   = track_burst_onu;
    op_d.err         = ERR_NONE;
    if (s1_kind_q == OP_FRAG) begin
      op_d.record         = s1_record_q;
      op_d.desc.pad       = '0;
      op_d.desc.err       = 1'b0;
      op_d.desc.err_class = ERR_NONE;
      if (s1_err_q != ERR_NONE) begin
        op_d.err = s1_err_q;
      end else if (frame_err) begin
        op_d.err = ERR_FRAME;
      end else if (burst_err) begin
        op_d.err = ERR_BURST;
      end
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      op_valid_q   <= 1'b0;
    end else begin
      beat_valid_q <= s1_beat_valid_q;
      op_valid_q   <= s1_op_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    beat_q <= s1_beat;
    op_q   <= op_d;
  end

  always_comb begin
    beat_o          = '0;
    beat_o.data     = DATA_W'(beat_q.data);
    beat_o.keep     = KEEP_W'(beat_q.keep);
    beat_o.first    = beat_q.first;
    beat_o.last     = beat_q.last;
    beat_o.mark     = beat_q.mark;
    beat_o.len_err  = beat_q.len_err;
    beat_o.contract = beat_q.contract;
    beat_o.record   = beat_q.record;
    beat_o.odd      = beat_q.odd;
  end

  assign beat_valid_o = beat_valid_q;
  assign op_valid_o   = op_valid_q;
  assign op_o         = op_q;
  assign tick_valid_o = tick_valid_q;
  assign stat_valid_o = stat_valid_q;
  assign stat_o       = stat_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  rate_contract_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |=> !start);

  beat_delay_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_d |-> ##2 beat_valid_o);

  beat_source_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_o |-> $past(
      accept && beat_valid_d, 2
  ));

  op_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid_o |-> $past(take_op, 2));

  op_per_take_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_op |-> ##2 op_valid_o);

  tick_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_valid_d |-> take_ring);

  // A tick for every kept payload beat that opens a block, every such beat
  // when a beat is a block
  tick_per_block_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tick_valid_d == (beat_valid_d && !beat_d.mark && !beat_d.contract && !beat_d.odd));

  if (WORDS > 1) begin : g_block_beat_assertions
    never_odd_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !index_q[0] && !beat_d.odd);
  end

  if (LANES < KEEP_W) begin : g_narrow_assertions
    upper_lanes_zero_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_tvalid_i |-> (s_tdata_i[DATA_W-1:BEAT_DATA_W] == '0) && (s_tkeep_i[KEEP_W-1:LANES] == '0));
  end

  keep_contiguous_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && !is_mark && !as_received && at_last && !len_err |->
      (keep != '0) && ((keep & LANES'(keep + 1'b1)) == '0));

  // The carry compare agrees with the plain one on 32 bits
  end_compare_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_tvalid_i && !in_packet_q |-> end_carry[FRAME_LEN_W] == (32'(s_tuser_i.desc.offset) +
      32'(s_tuser_i.desc.length) > 32'(frame_len)));

  inputs_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {s_tvalid_i, ready_i, op_pop_i, fifo_pop_i, record_free_i, dec_pop_i}
  ));

  // Bursts follow the line direction
  burst_on_us_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_valid_o && (DIR == DIR_DS) |-> !op_o.burst_valid && (op_o.err != ERR_BURST));

  if (TX) begin : g_tx_assertions
    backlog_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tick_valid_d |-> backlog_ok_i);

    held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_tvalid_i && !s_tready_o |=> s_tvalid_i && $stable(
        {s_tdata_i, s_tkeep_i, s_tlast_i}
    ));

    start_op_credit_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> take_op && op_room);

    mark_credit_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      start && is_mark |-> op_room && fifo_room && beat_valid_d && op_valid_d);

    not_ready_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !ready_i |-> !s_tready_o);

    length_drops_only_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      stat_valid_d |-> (stat_d.cls == ERR_LENGTH) && !stat_d.frag);
  end else begin : g_rx_assertions
    // TREADY is the reset itself, so the reset is sampled too, or the release
    // edge would see the TREADY of the cycle before.
    never_stalled_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni |-> s_tready_o && in_ready);

    start_dropped_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      start && !is_mark && !(ready_i && start_room) |->
        !beat_valid_d && !op_valid_d && stat_valid_d && stat_d.frag);

    mark_discarded_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      start && is_mark && !(ready_i && mark_room) |->
        !beat_valid_d && !op_valid_d && !stat_valid_d);
  end
`endif

endmodule
