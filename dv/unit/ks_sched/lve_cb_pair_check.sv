// Pairing rate of one transmit CB generator in front of the scheduler.
module lve_cb_pair_check
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = LVE_CFG_25G
) (
    output logic done_o,
    output int   errors_o,
    output int   checks_o
);

  localparam lve_dir_e DIR = tx_dir(CFG.role);
  localparam int PERIOD = 4;
  localparam int FRAGMENTS = 3000;
  localparam int BLOCK_BYTES = 16;

  typedef struct {
    int          start;  // cycle of the first tick
    int          blocks;  // ticks sent
    int          length;  // descriptor length, bytes
    lve_action_e action;
    lve_err_e    err;
    int          record;
  } fragment_t;

  typedef struct {
    int record;
    int block;
    int pushed;
    int stamp;
    int extra;  // cycles the pairing may lose before this tick
    lve_action_e action;
  } tick_item_t;

  // DUT
  logic          clk;
  logic          rst_n;
  logic          tick_valid;
  lve_tick_t     tick;
  logic          dec_valid;
  lve_decision_t dec;
  logic          req_valid;
  lve_ks_req_t   req;
  logic          dec_pop;
  logic          cancel;

  lve_cb_gen #(
      .CFG(CFG),
      .DIR(DIR)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .tick_valid_i(tick_valid),
      .tick_i      (tick),
      .dec_valid_i (dec_valid),
      .dec_i       (dec),
      .req_valid_o (req_valid),
      .req_o       (req),
      .req_ready_i (1'b1),
      .dec_pop_o   (dec_pop),
      .cancel_o    (cancel)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // STIMULUS PLAN
  // A beat a cycle, a packet start at most every two cycles. Most fragments
  // are dropped or sent in clear, some encrypted, and a few are taken as
  // received with a header or descriptor error and bring more ticks than
  // their length gives.
  fragment_t plan[FRAGMENTS];

  function automatic void make_plan();
    int next = 4;
    for (int f = 0; f < FRAGMENTS; f++) begin
      int pick = $urandom_range(99);
      plan[f].record = f % (1 << REC_W);
      plan[f].blocks = $urandom_range(1, 12);
      plan[f].length = BLOCK_BYTES * (plan[f].blocks - 1) + $urandom_range(1, BLOCK_BYTES);
      plan[f].err = ERR_NONE;
      if (pick < 40) plan[f].action = ACT_DROP;
      else if (pick < 70) plan[f].action = ACT_CLEAR;
      else plan[f].action = ACT_CRYPT;
      if (pick >= 95) begin
        plan[f].action = ACT_DROP;
        plan[f].err = (pick % 2) ? ERR_HEADER : ERR_DESC;
        plan[f].length = BLOCK_BYTES * $urandom_range(1, plan[f].blocks);
      end else if (pick < 3) begin
        plan[f].err = ERR_FRAME;
      end
      plan[f].start = next;
      next += (plan[f].blocks < 2) ? 2 : plan[f].blocks;
    end
  endfunction

  // The pairing must take a tick in the cycle after it is queued, less one
  // cycle after each fragment taken as received, whose decision can leave
  // only when the next fragment's tick is at the head.
  tick_item_t expected[$];
  int cycle;
  int errors;
  int checks;
  int taken_last;

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR: CB pairing cycle %0d: %s", cycle, what);
  endtask

  // A cancel reports a tick taken in the cycle before, so it is checked
  // ahead of a request seen in the same cycle.
  task automatic take(int taken, bit crypt);
    tick_item_t head;
    int due;
    if (expected.size() == 0) begin
      fail("block taken with no tick queued");
      return;
    end
    head = expected.pop_front();
    due  = head.pushed + 1 + head.extra;
    if (taken_last + 1 + head.extra > due) due = taken_last + 1 + head.extra;
    if ((head.action == ACT_CRYPT) != crypt)
      fail($sformatf("record %0d block %0d: action", head.record, head.block));
    else if (taken > due)
      fail($sformatf("record %0d block %0d queued in %0d taken in %0d, due %0d", head.record,
                     head.block, head.pushed, taken, due));
    else if (crypt && req.deadline !== STAMP_W'(head.stamp + KS_DEADLINE_OFFSET))
      fail($sformatf("record %0d block %0d: deadline %0d", head.record, head.block, req.deadline));
    else checks++;
    taken_last = taken;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (cancel) take(cycle - 1, 1'b0);
      if (req_valid) take(cycle, 1'b1);
      cycle++;
    end
  end

  // DRIVER
  initial begin
    int f_tick;
    int block;
    int f_dec;
    done_o = 1'b0;
    errors = 0;
    checks = 0;
    cycle = 0;
    taken_last = -10;
    tick_valid = 1'b0;
    tick = '0;
    dec_valid = 1'b0;
    dec = '0;
    make_plan();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Decisions go in two cycles before their fragment's first tick, which
    // keeps the decision queue well inside its depth.
    f_tick = 0;
    block = 0;
    f_dec = 0;
    while (f_tick < FRAGMENTS) begin
      @(negedge clk);
      tick_valid = 1'b0;
      dec_valid  = 1'b0;
      if (f_dec < FRAGMENTS && plan[f_dec].start - 2 <= cycle) begin
        dec_valid        = 1'b1;
        dec              = '0;
        dec.record       = REC_W'(plan[f_dec].record);
        dec.action       = plan[f_dec].action;
        dec.err          = plan[f_dec].err;
        dec.desc.length  = LEN_W'(plan[f_dec].length);
        dec.fcnt         = FCNT_W'(f_dec);
        f_dec++;
      end
      if (plan[f_tick].start + block == cycle) begin
        tick_item_t item;
        tick_valid   = 1'b1;
        tick.record  = REC_W'(plan[f_tick].record);
        tick.block   = BLOCKS_W'(block);
        tick.stamp   = STAMP_W'(cycle);
        item.record  = plan[f_tick].record;
        item.block   = block;
        item.pushed  = cycle;
        item.stamp   = cycle;
        item.action  = plan[f_tick].action;
        item.extra   = (block == 0 && f_tick > 0 && plan[f_tick-1].err inside {ERR_HEADER, ERR_DESC});
        expected.push_back(item);
        block++;
        if (block == plan[f_tick].blocks) begin
          block = 0;
          f_tick++;
        end
      end
    end
    @(negedge clk);
    tick_valid = 1'b0;
    dec_valid  = 1'b0;
    repeat (40) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d ticks never taken", expected.size()));
    if (checks < 10000) fail($sformatf("only %0d blocks checked", checks));
    errors_o = errors;
    checks_o = checks;
    $display("CB pairing (%0d fragments): %0d passed, %0d failed", FRAGMENTS, checks, errors);
    done_o = 1'b1;
  end

endmodule
