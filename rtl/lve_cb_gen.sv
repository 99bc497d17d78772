// Counter-block generator pairing block ticks with fragment decisions.
module lve_cb_gen #(
    parameter lve_pkg::lve_cfg_t CFG = lve_pkg::LVE_CFG_DEFAULT,
    parameter lve_pkg::lve_dir_e DIR = lve_pkg::DIR_DS,
    parameter type tick_t = lve_pkg::lve_tick_t,
    parameter type dec_t = lve_pkg::lve_decision_t,
    parameter type req_t = lve_pkg::lve_ks_req_t
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  tick_valid_i,
    input  tick_t tick_i,
    input  logic  dec_valid_i,
    input  dec_t  dec_i,
    output logic  req_valid_o,
    output req_t  req_o,
    input  logic  req_ready_i,
    output logic  dec_pop_o,
    output logic  cancel_o
);

  import lve_pkg::*;

  localparam int unsigned RING_DEPTH = cfg_ring_depth(CFG, DIR);
  localparam int unsigned DECISIONS = cfg_decisions(CFG, DIR);
  localparam logic [RING_W-1:0] LAST_SLOT = RING_W'(RING_DEPTH - 1);

  // Only the fields that build a request are queued. The key has a queue
  // of its own beside the rest, because 24 whole decisions would pass the
  // largest memory that synthesis keeps in flops (4,096 bits).
  typedef struct packed {
    logic [REC_W-1:0]      record;
    lve_action_e           action;
    logic                  bounded;  // the intake ended it by its length
    logic [BLOCKS_W-1:0]   last_block;
    logic [FCNT_W-1:0]     fcnt;
    logic [CB_INDEX_W-1:0] index0;
  } pending_t;

  // TICK QUEUE
  tick_t tick_head;
  logic tick_empty;
  logic tick_full;
  logic tick_pop;
  logic [$clog2(RING_DEPTH+1)-1:0] tick_count;

  lve_fifo #(
      .T    (tick_t),
      .DEPTH(RING_DEPTH)
  ) u_ticks (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (tick_valid_i),
      .data_i (tick_i),
      .full_o (tick_full),
      .pop_i  (tick_pop),
      .data_o (tick_head),
      .empty_o(tick_empty),
      .count_o(tick_count)
  );

  // DECISION QUEUE
  pending_t                           dec_in;
  pending_t                           dec_head;
  logic     [            KEY_W-1:0]   key_head;
  logic                               key_full;
  logic                               key_empty;
  logic     [$clog2(DECISIONS+1)-1:0] key_count;
  logic                               dec_empty;
  logic                               dec_full;
  logic                               dec_pop;
  logic     [$clog2(DECISIONS+1)-1:0] dec_count;

  // The class is the combine unit's business, and the counts serve checks.
  logic                               unused_fields;
  assign unused_fields = ^{dec_i.desc, tick_count, dec_count, key_full, key_empty,
                           key_count};

  always_comb begin
    dec_in.record     = dec_i.record;
    dec_in.action     = dec_i.action;
    dec_in.bounded    = !(dec_i.err inside {ERR_HEADER, ERR_DESC});
    dec_in.last_block = BLOCKS_W'((dec_i.desc.length - LEN_W'(1)) >> 4);
    dec_in.fcnt       = dec_i.fcnt;
    dec_in.index0     = dec_i.index0;
  end

  lve_fifo #(
      .T    (pending_t),
      .DEPTH(DECISIONS)
  ) u_decisions (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (dec_valid_i),
      .data_i (dec_in),
      .full_o (dec_full),
      .pop_i  (dec_pop),
      .data_o (dec_head),
      .empty_o(dec_empty),
      .count_o(dec_count)
  );

  lve_fifo #(
      .T    (logic [KEY_W-1:0]),
      .DEPTH(DECISIONS)
  ) u_keys (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (dec_valid_i),
      .data_i (dec_i.key),
      .full_o (key_full),
      .pop_i  (dec_pop),
      .data_o (key_head),
      .empty_o(key_empty),
      .count_o(key_count)
  );

  // PAIRING
  // A decision leaves with its fragment's last tick, which the intake marks
  // when the beat ends the fragment. With 8-byte beats that beat may be odd
  // and send no tick, so a fragment that the intake bounds by its length
  // (every one but a header or descriptor error) also ends at its last block
  // by length. A fragment whose end sent no tick (such an odd beat, or a
  // receive fragment cut for room) lets its decision go in a cycle of its
  // own, once a tick of another record is at the head. The beats without a
  // tick leave room for that cycle.
  logic              both_ready;
  logic              same_record;
  logic              take;
  logic              request;
  logic              last_block;
  logic              stale;
  logic [RING_W-1:0] slot_q;

  assign both_ready  = !tick_empty && !dec_empty;
  assign same_record = (tick_head.record == dec_head.record);
  assign stale       = both_ready && !same_record;
  assign request     = both_ready && same_record && (dec_head.action == ACT_CRYPT);
  assign take        = both_ready && same_record && (req_ready_i || dec_head.action != ACT_CRYPT);
  assign last_block  = tick_head.last || ((dec_head.action == ACT_CRYPT || dec_head.bounded) &&
      (tick_head.block == dec_head.last_block));

  assign tick_pop    = take;
  assign dec_pop     = stale || (take && last_block);

  // REQUEST
  // The request is offered straight from the queue heads, so that a block
  // reaches the scheduler in the cycle its tick and decision meet.
  assign req_valid_o = request;

  always_comb begin
    req_o = '0;
    req_o.key = key_head;
    req_o.cb = counter_block(DIR, dec_head.fcnt, dec_head.index0 + CB_INDEX_W'(tick_head.block));
    req_o.slot = slot_q;
    req_o.deadline = tick_head.stamp + STAMP_W'(KS_DEADLINE_OFFSET);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q    <= '0;
      cancel_o  <= 1'b0;
      dec_pop_o <= 1'b0;
    end else begin
      if (request && req_ready_i) begin
        slot_q <= (slot_q == LAST_SLOT) ? '0 : slot_q + 1'b1;
      end
      cancel_o  <= take && !request;
      dec_pop_o <= dec_pop;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  tick_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_valid_i |-> !tick_full);

  decision_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_valid_i |-> !dec_full);

  request_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o && !req_ready_i |=> req_valid_o && (req_o == $past(
      req_o
  )));

  keys_in_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_count == dec_count);

  pop_has_decision_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_pop |-> !dec_empty);

  request_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_o |-> !$isunknown(req_o));

  slot_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(slot_q) < RING_DEPTH);

  // No tick of a fragment follows its last block.
  logic [REC_W-1:0] ended_record_q;
  logic ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q <= 1'b0;
    end else begin
      ended_q <= take && last_block;
    end
  end

  always_ff @(posedge clk_i) begin
    ended_record_q <= dec_head.record;
  end

  nothing_after_last_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ended_q && !tick_empty |-> tick_head.record != ended_record_q);

  // A transmit beat of 16 bytes always ticks, so its fragment's end reaches
  // the pairing and no decision waits for another record.
  if (dir_is_tx(CFG.role, DIR) && CFG.beat_bytes == BLOCK_W / 8) begin : g_block_beats
    every_end_ticked_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !stale);
  end

  // Both roles put the line direction into the counter block, so that DS and
  // US never share a keystream block under one key.
  line_direction_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o |-> req_o.cb[BLOCK_W-1] == DIR);
`endif

endmodule
