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
    int fragment;
    int record;
    int block;
    int pushed;
    int stamp;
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
  // A beat a cycle, a packet start at most every two cycles, and the last
  // tick of every fragment marked, as a transmit intake of 16-byte beats
  // sends them. Most fragments are dropped or sent in clear, some encrypted,
  // and some are taken as received with a header or descriptor error, whose
  // length says nothing of their ticks. Every 100th fragment begins a run of
  // twelve such two-beat fragments followed by an encrypted one.
  localparam int RUN_PERIOD = 100;
  localparam int RUN_ERRORS = 12;

  fragment_t plan[FRAGMENTS];

  function automatic void make_plan();
    int next = 4;
    for (int f = 0; f < FRAGMENTS; f++) begin
      int pick = $urandom_range(99);
      int in_run = f % RUN_PERIOD;
      plan[f].record = f % (1 << REC_W);
      plan[f].blocks = $urandom_range(1, 12);
      plan[f].length = BLOCK_BYTES * (plan[f].blocks - 1) + $urandom_range(1, BLOCK_BYTES);
      plan[f].err = ERR_NONE;
      if (pick < 40) plan[f].action = ACT_DROP;
      else if (pick < 70) plan[f].action = ACT_CLEAR;
      else plan[f].action = ACT_CRYPT;
      if (pick >= 90) begin
        plan[f].action = ACT_DROP;
        plan[f].err = (pick % 2) ? ERR_HEADER : ERR_DESC;
        plan[f].length = $urandom_range(1, 16 * BLOCK_BYTES);
      end else if (pick < 3) begin
        plan[f].err = ERR_FRAME;
      end
      if (in_run < RUN_ERRORS) begin
        plan[f].blocks = 2;
        plan[f].length = 2 * BLOCK_BYTES;
        plan[f].action = ACT_DROP;
        plan[f].err = (f % 2) ? ERR_HEADER : ERR_DESC;
      end else if (in_run == RUN_ERRORS) begin
        plan[f].blocks = 4;
        plan[f].length = 4 * BLOCK_BYTES;
        plan[f].action = ACT_CRYPT;
        plan[f].err = ERR_NONE;
      end
      plan[f].start = next;
      next += (plan[f].blocks < 2) ? 2 : plan[f].blocks;
    end
  endfunction

  // The pairing must take every tick in the cycle after it is queued.
  tick_item_t expected[$];
  int cycle;
  int errors;
  int checks;
  int run_checks;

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
    due  = head.pushed + 1;
    if ((head.action == ACT_CRYPT) != crypt)
      fail($sformatf("record %0d block %0d: action", head.record, head.block));
    else if (taken > due)
      fail($sformatf("record %0d block %0d queued in %0d taken in %0d, due %0d", head.record,
                     head.block, head.pushed, taken, due));
    else if (crypt && req.deadline !== STAMP_W'(head.stamp + KS_DEADLINE_OFFSET))
      fail($sformatf("record %0d block %0d: deadline %0d", head.record, head.block, req.deadline));
    else begin
      checks++;
      if (head.fragment % RUN_PERIOD == RUN_ERRORS && head.block == 0) run_checks++;
    end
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
    run_checks = 0;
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
        tick.last    = (block == plan[f_tick].blocks - 1);
        item.fragment = f_tick;
        item.record  = plan[f_tick].record;
        item.block   = block;
        item.pushed  = cycle;
        item.stamp   = cycle;
        item.action  = plan[f_tick].action;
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
    if (run_checks != FRAGMENTS / RUN_PERIOD)
      fail($sformatf("%0d of %0d blocks after a run of errors in time", run_checks,
                     FRAGMENTS / RUN_PERIOD));
    errors_o = errors;
    checks_o = checks;
    $display("CB pairing (%0d fragments): %0d passed, %0d failed", FRAGMENTS, checks, errors);
    done_o = 1'b1;
  end

endmodule
