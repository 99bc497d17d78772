// Delay line, keystream ring and output stage of one port-direction.
module lve_combine #(
    parameter lve_pkg::lve_cfg_t CFG = lve_pkg::LVE_CFG_DEFAULT,
    parameter lve_pkg::lve_dir_e DIR = lve_pkg::DIR_DS,
    parameter type beat_t = lve_pkg::lve_beat_t,
    parameter type dec_t = lve_pkg::lve_decision_t,
    parameter type stat_t = lve_pkg::lve_stat_ev_t
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                [lve_pkg::STAMP_W-1:0] stamp_i,
    input  logic                                       beat_valid_i,
    input  beat_t                                      beat_i,
    input  logic                                       dec_valid_i,
    input  dec_t                                       dec_i,
    input  logic                                       ks_valid_i,
    input  logic                [ lve_pkg::RING_W-1:0] ks_slot_i,
    input  logic                [lve_pkg::BLOCK_W-1:0] ks_i,
    input  logic                                       discard_valid_i,
    input  logic                [ lve_pkg::RING_W-1:0] discard_slot_i,
    output logic                                       m_tvalid_o,
    input  logic                                       m_tready_i,
    output logic                [ lve_pkg::DATA_W-1:0] m_tdata_o,
    output logic                [ lve_pkg::KEEP_W-1:0] m_tkeep_o,
    output logic                                       m_tlast_o,
    output lve_pkg::lve_tuser_t                        m_tuser_o,
    output logic                                       fifo_pop_o,
    output logic                                       record_free_o,
    output logic                                       ring_free_o,
    output logic                                       stat_valid_o,
    output stat_t                                      stat_o
);

  import lve_pkg::*;

  localparam bit TRANSMIT = dir_is_tx(CFG.role, DIR);
  localparam int unsigned FIFO_DEPTH = cfg_fifo_depth(CFG, DIR);
  localparam int unsigned RING_DEPTH = cfg_ring_depth(CFG, DIR);
  localparam int unsigned RECORDS = cfg_records(CFG, DIR);
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned RING_PTR_W = $clog2(RING_DEPTH);
  localparam int unsigned RING_COUNT_W = $clog2(RING_DEPTH + 1);
  localparam int unsigned RECORD_PTR_W = $clog2(RECORDS);
  localparam int unsigned LANES = CFG.beat_bytes;
  localparam int unsigned PAYLOAD_W = 8 * LANES;
  localparam bit HALF_BLOCKS = PAYLOAD_W < BLOCK_W;  // a block spans an even and an odd beat
  localparam int unsigned ENTRY_W = PAYLOAD_W + LANES + 6 + REC_W;

  // The read stage and the output register take two of the cycles inside.
  localparam int unsigned RELEASE_DELAY = CFG.latency - INTAKE_BEAT_DELAY - 2;

  typedef struct packed {
    lve_action_e            action;
    lve_err_e               err;
    logic [DESC_HEAD_W-1:0] desc;
  } record_t;

  localparam int unsigned RECORD_W = $bits(record_t);
  localparam logic [FIFO_PTR_W-1:0] FIFO_LAST = FIFO_PTR_W'(FIFO_DEPTH - 1);
  localparam logic [RING_PTR_W-1:0] RING_LAST = RING_PTR_W'(RING_DEPTH - 1);

  // Fragment byte sums hold the longest frame
  if (MAX_FRAME_LEN >= 2 ** FRAG_BYTES_W) begin : g_bad_bytes
    $error("lve_combine: MAX_FRAME_LEN does not fit FRAG_BYTES_W");
  end

  logic tready;
  logic unused_inputs;

  // A receive output is never stalled, so its TREADY is ignored here.
  assign tready = TRANSMIT ? m_tready_i : 1'b1;
  assign unused_inputs = ^{stamp_i, dec_i.key, dec_i.fcnt, dec_i.index0, dec_i.desc, m_tready_i};

  // DELAY FIFO
  // An entry holds only the lanes of the build's beat. Every build keeps the
  // odd flag, which at 25G takes a spare bit of the last macro column and
  // reads as 0, because a block never spans two beats there.
  logic [  FIFO_PTR_W-1:0] write_ptr_q;
  logic [  FIFO_PTR_W-1:0] read_ptr_q;
  logic [FIFO_COUNT_W-1:0] fifo_count_q;
  logic [     ENTRY_W-1:0] entry_in;
  logic [     ENTRY_W-1:0] held_bits;
  logic                    held_odd;
  logic                    pop;
  beat_t                   beat;
  logic                    unused_lanes;

  assign entry_in = {
    beat_i.data[PAYLOAD_W-1:0],
    beat_i.keep[LANES-1:0],
    beat_i.first,
    beat_i.last,
    beat_i.mark,
    beat_i.len_err,
    beat_i.contract,
    beat_i.record,
    beat_i.odd
  };

  always_comb begin
    beat = '0;
    {beat.data[PAYLOAD_W-1:0], beat.keep[LANES-1:0], beat.first, beat.last, beat.mark,
     beat.len_err, beat.contract, beat.record, held_odd} = held_bits;
    beat.odd = HALF_BLOCKS && held_odd;
  end

  // The pad bit keeps the shift inside the operand where the beat fills the lanes.
  assign unused_lanes = ^{{1'b0, beat_i.data} >> PAYLOAD_W, {1'b0, beat_i.keep} >> LANES};

  lve_ram_1r1w #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_delay (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (pop),
      .rd_addr_i(read_ptr_q),
      .rd_data_o(held_bits),
      .wr_en_i  (beat_valid_i),
      .wr_addr_i(write_ptr_q),
      .wr_data_i(entry_in)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      fifo_count_q <= '0;
    end else begin
      if (beat_valid_i) begin
        write_ptr_q <= (write_ptr_q == FIFO_LAST) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == FIFO_LAST) ? '0 : read_ptr_q + 1'b1;
      end
      if (beat_valid_i && !pop) begin
        fifo_count_q <= fifo_count_q + 1'b1;
      end else if (pop && !beat_valid_i) begin
        fifo_count_q <= fifo_count_q - 1'b1;
      end
    end
  end

  // Each entry keeps its record and whether it opens a fragment beside the
  // RAM, so that the record read can start in the cycle of the FIFO read.
  logic [  FIFO_DEPTH-1:0] opens_q;
  logic [RECORD_PTR_W-1:0] owner_q [FIFO_DEPTH];

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      opens_q[write_ptr_q] <= beat_i.first && !beat_i.mark;
      owner_q[write_ptr_q] <= RECORD_PTR_W'(beat_i.record);
    end
  end

  // RELEASE TIMING
  // A write in cycle w is read in w + RELEASE_DELAY. Entries held back by
  // the sink stay due in a count, so a stall of any length keeps them.
  logic [RELEASE_DELAY-1:0] arrivals_q;
  logic [ FIFO_COUNT_W-1:0] overdue_q;
  logic                     due;
  logic                     s1_ready;

  assign due = (overdue_q != '0) || arrivals_q[RELEASE_DELAY-1];
  assign pop = due && s1_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrivals_q <= '0;
      overdue_q  <= '0;
    end else begin
      arrivals_q <= {arrivals_q[RELEASE_DELAY-2:0], beat_valid_i};
      overdue_q  <= overdue_q + FIFO_COUNT_W'(arrivals_q[RELEASE_DELAY-1]) - FIFO_COUNT_W'(pop);
    end
  end

  // RECORDS
  record_t                    record_in;
  logic    [    RECORD_W-1:0] record_bits;
  logic    [     RECORDS-1:0] record_live_q;
  logic                       opens_head;
  logic    [RECORD_PTR_W-1:0] owner_head;
  logic                       frag_end;
  logic    [RECORD_PTR_W-1:0] frag_owner;

  assign record_in.action = dec_i.action;
  assign record_in.err = dec_i.err;
  assign record_in.desc = dec_i.desc[DESC_HEAD_W-1:0];

  // The head is read by constant index, because a receive FIFO of 24 entries
  // has a pointer that could address past the end.
  always_comb begin
    opens_head = 1'b0;
    owner_head = '0;
    for (int entry = 0; entry < FIFO_DEPTH; entry++) begin
      if (read_ptr_q == FIFO_PTR_W'(entry)) begin
        opens_head = opens_q[entry];
        owner_head = owner_q[entry];
      end
    end
  end

  lve_ram_1r1w #(
      .DEPTH(RECORDS),
      .WIDTH(RECORD_W)
  ) u_records (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (pop && opens_head),
      .rd_addr_i(owner_head),
      .rd_data_o(record_bits),
      .wr_en_i  (dec_valid_i),
      .wr_addr_i(RECORD_PTR_W'(dec_i.record)),
      .wr_data_i(record_in)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_live_q <= '0;
    end else begin
      if (frag_end) begin
        record_live_q[frag_owner] <= 1'b0;
      end
      if (dec_valid_i) begin
        record_live_q[RECORD_PTR_W'(dec_i.record)] <= 1'b1;
      end
    end
  end

  // KEYSTREAM RING
  logic [  RING_DEPTH-1:0] arrived_q;
  logic [  RING_DEPTH-1:0] discarded_q;
  logic [  RING_PTR_W-1:0] consume_ptr_q;
  logic [  RING_PTR_W-1:0] consume_next_q;
  logic [  RING_PTR_W-1:0] free_ptr_q;
  logic [RING_COUNT_W-1:0] passed_q;
  logic                    consume;
  logic                    free;
  logic [  RING_PTR_W-1:0] ks_index;
  logic [  RING_PTR_W-1:0] discard_index;
  logic [  RING_PTR_W-1:0] ring_read_ptr;
  logic [     BLOCK_W-1:0] ring_word;

  assign ks_index = RING_PTR_W'(ks_slot_i);
  assign discard_index = RING_PTR_W'(discard_slot_i);
  // The flags are read by constant index, because a ring of 24 slots has
  // pointers that could address past the end.
  logic free_done;
  logic head_arrived;

  always_comb begin
    free_done    = 1'b0;
    head_arrived = 1'b0;
    for (int slot = 0; slot < RING_DEPTH; slot++) begin
      if (free_ptr_q == RING_PTR_W'(slot)) begin
        free_done = arrived_q[slot] || discarded_q[slot];
      end
      if (consume_ptr_q == RING_PTR_W'(slot)) begin
        head_arrived = arrived_q[slot];
      end
    end
  end

  assign free = (passed_q != '0) && free_done;

  // The ring is read with the FIFO, at the slot the popped beat will find
  // at the head, which is the next one when the beat in the read stage
  // consumes.
  assign ring_read_ptr = consume ? consume_next_q : consume_ptr_q;

  lve_ram_1r1w #(
      .DEPTH(RING_DEPTH),
      .WIDTH(BLOCK_W)
  ) u_ring (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (pop),
      .rd_addr_i(ring_read_ptr),
      .rd_data_o(ring_word),
      .wr_en_i  (ks_valid_i),
      .wr_addr_i(ks_index),
      .wr_data_i(ks_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q      <= '0;
      discarded_q    <= '0;
      consume_ptr_q  <= '0;
      consume_next_q <= RING_PTR_W'(1);
      free_ptr_q     <= '0;
      passed_q       <= '0;
    end else begin
      if (free) begin
        arrived_q[free_ptr_q]   <= 1'b0;
        discarded_q[free_ptr_q] <= 1'b0;
        free_ptr_q              <= (free_ptr_q == RING_LAST) ? '0 : free_ptr_q + 1'b1;
      end
      if (ks_valid_i) begin
        arrived_q[ks_index] <= 1'b1;
      end
      if (discard_valid_i) begin
        discarded_q[discard_index] <= 1'b1;
      end
      if (consume) begin
        consume_ptr_q  <= consume_next_q;
        consume_next_q <= (consume_next_q == RING_LAST) ? '0 : consume_next_q + 1'b1;
      end
      passed_q <= passed_q + RING_COUNT_W'(consume) - RING_COUNT_W'(free);
    end
  end

  // RING BYPASS
  // The RAM returns the old word for a slot written in the cycle of the read,
  // and a beat held in the read stage may see its block arrive after the
  // read. Either block is caught here from the write port.
  logic               catch_block;
  logic               caught_q;
  logic [BLOCK_W-1:0] caught_block_q;
  logic [BLOCK_W-1:0] ks_block;

  assign catch_block = ks_valid_i && (consume ? (ks_index == consume_next_q) :
                                                (ks_index == consume_ptr_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      caught_q <= 1'b0;
    end else if (catch_block) begin
      caught_q <= 1'b1;
    end else if (pop) begin
      caught_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (catch_block) begin
      caught_block_q <= ks_i;
    end
  end

  assign ks_block = caught_q ? caught_block_q : ring_word;

  // READ STAGE
  record_t record;
  logic    s1_valid_q;
  logic    s1_advance;
  logic    s2_ready;

  assign record = record_t'(record_bits);

  // Fragment in progress
  logic        [       REC_W-1:0] frag_record_q;
  lve_action_e                    frag_action_q;
  lve_err_e                       frag_class_q;
  logic        [ DESC_HEAD_W-1:0] frag_desc_q;
  logic                           frag_discard_q;
  logic        [FRAG_BYTES_W-1:0] sent_q;
  logic        [FRAG_BYTES_W-1:0] dropped_q;

  logic                           fragment;
  logic                           opens;
  lve_action_e                    action;
  lve_err_e                       class_now;
  lve_err_e                       class_next;
  logic        [ DESC_HEAD_W-1:0] desc_head;
  logic                           discarding;
  logic        [FRAG_BYTES_W-1:0] sent_before;
  logic        [FRAG_BYTES_W-1:0] dropped_before;
  logic        [FRAG_BYTES_W-1:0] sent_after;
  logic        [FRAG_BYTES_W-1:0] dropped_after;
  logic        [FRAG_BYTES_W-1:0] sent_next;
  logic        [FRAG_BYTES_W-1:0] dropped_next;
  logic        [FRAG_BYTES_W-1:0] kept_bytes;
  logic                           ending;
  logic                           block_start;
  logic                           hit;
  logic                           miss;
  logic                           emit;
  logic                           emit_null;
  logic                           emit_data;
  logic        [   PAYLOAD_W-1:0] ks_bytes;
  logic        [   PAYLOAD_W-1:0] ks_lanes;
  logic        [   PAYLOAD_W-1:0] keep_mask;
  lve_desc_t                      desc_out;

  assign fragment       = !beat.mark;
  assign opens          = fragment && beat.first;
  assign action         = opens ? record.action : frag_action_q;
  assign class_now      = opens ? record.err : frag_class_q;
  assign desc_head      = opens ? record.desc : frag_desc_q;
  assign discarding     = opens ? 1'b0 : frag_discard_q;
  assign sent_before    = opens ? '0 : sent_q;
  assign dropped_before = opens ? '0 : dropped_q;
  assign ending         = beat.last || beat.len_err || beat.contract;
  assign kept_bytes     = FRAG_BYTES_W'($countones(beat.keep[LANES-1:0]));

  assign block_start    = fragment && (action == ACT_CRYPT) && !beat.odd && !beat.contract;
  assign hit            = head_arrived;
  assign miss           = block_start && !hit && !discarding;

  // An odd beat takes the low half of the block its even beat consumed.
  if (HALF_BLOCKS) begin : g_half_keystream
    logic [PAYLOAD_W-1:0] ks_low_q;

    always_ff @(posedge clk_i) begin
      if (consume) begin
        ks_low_q <= ks_block[PAYLOAD_W-1:0];
      end
    end

    assign ks_bytes = beat.odd ? ks_low_q : ks_block[BLOCK_W-1-:PAYLOAD_W];
  end else begin : g_block_keystream
    assign ks_bytes = ks_block;
  end

  // Keystream byte 0 sits in the top byte and goes to lane 0.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      ks_lanes[8*lane+:8]  = ks_bytes[PAYLOAD_W-8-8*lane+:8];
      keep_mask[8*lane+:8] = {8{beat.keep[lane]}};
    end
  end

  // OUTCOME
  always_comb begin
    emit_null  = 1'b0;
    emit_data  = 1'b0;
    class_next = class_now;
    if (!fragment) begin
      emit_data = 1'b0;
    end else if (discarding || action == ACT_DROP) begin
      emit_data = 1'b0;
    end else if (beat.contract) begin
      emit_null  = 1'b1;
      class_next = (class_now == ERR_NONE) ? ERR_CONTRACT : class_now;
    end else if (miss) begin
      emit_null  = !opens;
      class_next = ERR_DEADLINE;
    end else begin
      emit_data = 1'b1;
      if (beat.len_err && class_now == ERR_NONE) begin
        class_next = ERR_LENGTH;
      end
    end
  end

  assign emit = !fragment || emit_null || emit_data;

  // Both sums are formed first and emit_data only selects, because it comes
  // late from the record and ring reads.
  assign sent_after = sent_before + kept_bytes;
  assign dropped_after = dropped_before + kept_bytes;
  assign sent_next = emit_data ? sent_after : sent_before;
  assign dropped_next = emit_data ? dropped_before : dropped_after;

  assign frag_end = s1_advance && fragment && ending;
  assign frag_owner = RECORD_PTR_W'(beat.record);
  assign consume = s1_advance && block_start;

  always_comb begin
    desc_out           = lve_desc_t'(TUSER_W'(desc_head));
    desc_out.err       = 1'b0;
    desc_out.err_class = ERR_NONE;
    if (emit_null || ending) begin
      desc_out.err       = (class_next != ERR_NONE);
      desc_out.err_class = class_next;
    end
  end

  // PIPELINE CONTROL
  assign s2_ready   = !m_tvalid_o || tready;
  assign s1_advance = s1_valid_q && (!emit || s2_ready);
  assign s1_ready   = !s1_valid_q || s1_advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q     <= 1'b0;
      frag_discard_q <= 1'b0;
      frag_action_q  <= ACT_CLEAR;
      frag_class_q   <= ERR_NONE;
      sent_q         <= '0;
      dropped_q      <= '0;
    end else begin
      if (pop) begin
        s1_valid_q <= 1'b1;
      end else if (s1_advance) begin
        s1_valid_q <= 1'b0;
      end
      if (s1_advance && fragment) begin
        frag_action_q  <= action;
        frag_class_q   <= class_next;
        frag_discard_q <= discarding || miss;
        sent_q         <= sent_next;
        dropped_q      <= dropped_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_advance && opens) begin
      frag_record_q <= beat.record;
      frag_desc_q   <= record.desc;
    end
  end

  // OUTPUT REGISTER
  logic [PAYLOAD_W-1:0] out_data_q;
  logic [    LANES-1:0] out_keep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_tvalid_o <= 1'b0;
      m_tlast_o  <= 1'b0;
    end else if (s1_advance && emit) begin
      m_tvalid_o <= 1'b1;
      m_tlast_o  <= !fragment || emit_null || beat.last || beat.len_err;
    end else if (tready) begin
      m_tvalid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_advance && emit) begin
      if (!fragment) begin
        out_data_q     <= '0;
        out_keep_q     <= '0;
        m_tuser_o.bits <= TUSER_W'(beat.data);
      end else if (emit_null) begin
        out_data_q     <= '0;
        out_keep_q     <= '0;
        m_tuser_o.desc <= desc_out;
      end else begin
        out_data_q     <= (beat.data[PAYLOAD_W-1:0] ^ ((action == ACT_CRYPT) ? ks_lanes : '0))
            & keep_mask;
        out_keep_q     <= beat.keep[LANES-1:0];
        m_tuser_o.desc <= desc_out;
      end
    end
  end

  assign m_tdata_o = DATA_W'(out_data_q);
  assign m_tkeep_o = KEEP_W'(out_keep_q);

  // CREDITS AND EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_pop_o    <= 1'b0;
      record_free_o <= 1'b0;
      ring_free_o   <= 1'b0;
      stat_valid_o  <= 1'b0;
    end else begin
      fifo_pop_o    <= pop;
      record_free_o <= frag_end;
      ring_free_o   <= free;
      stat_valid_o  <= frag_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frag_end) begin
      stat_o.cls        <= class_next;
      stat_o.frag       <= 1'b1;
      stat_o.sent_bytes <= sent_next;
      stat_o.drop_bytes <= dropped_next;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  fifo_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i |-> 32'(fifo_count_q) < FIFO_DEPTH);

  fifo_underflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> fifo_count_q != '0);

  due_in_fifo_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overdue_q <= fifo_count_q);

  if (TRANSMIT) begin : g_transmit_checks
    // Transmit fails closed, so a faulty fragment must come decided as a
    // drop. Contract cuts and discarded blocks belong to receive only.
    error_dropped_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_valid_i && dec_i.err != ERR_NONE |-> dec_i.action == ACT_DROP);

    no_contract_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> !beat_i.contract);

    no_discard_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !discard_valid_i);
  end else begin : g_receive_checks
    never_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) overdue_q == '0);
  end

  output_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_tvalid_o && !tready |=> m_tvalid_o && ({m_tdata_o, m_tkeep_o, m_tlast_o, m_tuser_o} == $past(
      {m_tdata_o, m_tkeep_o, m_tlast_o, m_tuser_o}
  )));

  decision_present_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop && opens_head |-> record_live_q[owner_head]);

  same_fragment_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && fragment && !beat.first |-> beat.record == frag_record_q);

  ring_write_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ks_valid_i |-> 32'(ks_slot_i) < RING_DEPTH && !arrived_q[ks_index] && !discarded_q[ks_index]);

  ring_discard_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    discard_valid_i |-> 32'(discard_slot_i) < RING_DEPTH
    && !arrived_q[discard_index] && !discarded_q[discard_index]);

  one_ring_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ks_valid_i && discard_valid_i |-> ks_slot_i != discard_slot_i);

  ring_overrun_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) consume |-> 32'(passed_q) < RING_DEPTH);

  output_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_tvalid_o |-> !$isunknown(
      {m_tdata_o, m_tkeep_o, m_tlast_o, m_tuser_o}
  ));

  pointers_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(read_ptr_q) < FIFO_DEPTH && 32'(write_ptr_q) < FIFO_DEPTH);

  ring_pointers_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(consume_ptr_q) < RING_DEPTH && 32'(free_ptr_q) < RING_DEPTH
    && consume_next_q == ((consume_ptr_q == RING_LAST) ? '0 : consume_ptr_q + 1'b1));

  // A copy of the ring in flops with a plain read shows that the RAM read and
  // the bypass give a consumed slot its block.
  logic [BLOCK_W-1:0] ring_copy_q[RING_DEPTH];

  always_ff @(posedge clk_i) begin
    if (ks_valid_i) begin
      ring_copy_q[ks_index] <= ks_i;
    end
  end

  block_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && block_start && hit |-> ks_block == ring_copy_q[consume_ptr_q]);

  // Lanes past the build's beat carry nothing, and only a block of two beats
  // has an odd one.
  beat_lanes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i |-> (32'(beat_i.keep) >> LANES) == 0 && (HALF_BLOCKS || !beat_i.odd));
`endif

endmodule
