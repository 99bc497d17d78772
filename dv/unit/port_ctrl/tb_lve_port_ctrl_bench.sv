// Port control pipeline of one build against a transaction model of the key rules.
module tb_lve_port_ctrl_bench
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = LVE_CFG_SMOKE
) (
    output bit done_o,
    output int passed_o,
    output int failed_o
);

  localparam int unsigned PERIOD = 4;
  localparam int TX = int'(tx_dir(CFG.role));
  localparam int RX = int'(rx_dir(CFG.role));
  localparam string BUILD = (CFG.role == ROLE_ONU) ? "ONU" : "OLT";
  localparam int unsigned CONTEXTS = CFG.onus + 1;
  localparam int unsigned BCAST = CFG.onus;
  // Op push to decision: the lane's register, a merge wait of up to 5 cycles
  // at the contract's rates and 7 pipeline stages. Cases that run both lanes
  // faster than the contract back up the queues. For them the test keeps the
  // earlier bound of 14 and adds the check stage and the 3 cycles that a
  // repair's empty slots can add to a wait.
  localparam int unsigned CONTRACT_DECISION_DELAY = 13;
  localparam int unsigned MAX_DECISION_DELAY = 18;
  localparam int unsigned INDEX_LIMIT = 1 << HW_INDEX_W;
  localparam int ANY = -1;

  logic clk;
  logic rst_n;
  int passed;
  int failed;
  longint unsigned cycle;

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(PERIOD / 4) rst_n = 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // DUT
  logic ds_op_valid;
  lve_op_t ds_op;
  logic ds_op_pop;
  logic us_op_valid;
  lve_op_t us_op;
  logic us_op_pop;
  logic cmd_valid;
  lve_cmd_t cmd;
  logic cmd_ready;
  logic rsp_valid;
  lve_cmd_rsp_t rsp;
  logic [NUM_CLASSES-1:0] rx_policy;
  logic ds_dec_valid;
  lve_decision_t ds_dec;
  logic us_dec_valid;
  lve_decision_t us_dec;
  logic init_done;
  logic zeroizing;
  lve_scrub_cfg_t scrub_cfg;
  lve_ecc_inject_t inject;
  logic inject_done;
  logic ecc_valid;
  lve_ecc_ev_t ecc;
  logic scrub_pass;

  lve_port_ctrl #(
      .CFG(CFG)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .ds_op_valid_i (ds_op_valid),
      .ds_op_i       (ds_op),
      .ds_op_pop_o   (ds_op_pop),
      .us_op_valid_i (us_op_valid),
      .us_op_i       (us_op),
      .us_op_pop_o   (us_op_pop),
      .cmd_valid_i   (cmd_valid),
      .cmd_i         (cmd),
      .cmd_ready_o   (cmd_ready),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .rx_policy_i   (rx_policy),
      .ds_dec_valid_o(ds_dec_valid),
      .ds_dec_o      (ds_dec),
      .us_dec_valid_o(us_dec_valid),
      .us_dec_o      (us_dec),
      .init_done_o   (init_done),
      .zeroizing_o   (zeroizing),
      .scrub_cfg_i   (scrub_cfg),
      .inject_i      (inject),
      .inject_done_o (inject_done),
      .ecc_valid_o   (ecc_valid),
      .ecc_o         (ecc),
      .scrub_pass_o  (scrub_pass)
  );

  // CHECK COUNTING
  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s: %s", BUILD, what);
    end
  endfunction

  // MODEL STATE
  // Active slots and taken bits by line direction, DS first.
  typedef struct {
    bit active[2];
    bit switch_valid;
    bit target;
    logic [FCNT_W-1:0] first;
    logic [FCNT_W-1:0] last;
    bit taken[2];
  } context_t;

  // A cleared mark of (0, 0) admits every use.
  typedef struct {
    logic [FCNT_W-1:0] frame;
    int index;
  } mark_t;

  lve_cls_entry_t table_m[int];
  context_t context_m[CONTEXTS];
  bit valid_m[CONTEXTS][2];
  bit fresh_m[CONTEXTS][2];
  logic [KEY_W-1:0] key_m[CONTEXTS][2];
  mark_t mark_m[CONTEXTS][2][2];  // context, slot, direction
  bit count_valid_m[2];
  logic [FCNT_W-1:0] count_m[2];
  bit zeroizing_m;

  // Stored flips per key row. The logical copy changes in merge order and
  // decides fragments; the stored copy changes when the row is written and
  // decides the outcome of each read.
  // Rows keep the numbering of the largest build, so the arrays cover every
  // row number and a build uses only its own.
  localparam int unsigned KEY_ROWS = 2 * CFG.onus;
  localparam int unsigned ROW_COUNT = ECC_BCAST_ROW + 2;
  localparam logic [ECC_CODE_W-1:0] HALF0 = {(ECC_CODE_W / 2) {2'b01}};

  typedef logic [ECC_CODE_W-1:0] code_t;

  bit poisoned_m[CONTEXTS][2];
  code_t logical_flips_m[ROW_COUNT];
  code_t stored_flips_m[ROW_COUNT];

  function automatic int row_of(int c, int s);
    return c == BCAST ? ECC_BCAST_ROW + s : 2 * c + s;
  endfunction

  function automatic lve_ecc_state_e outcome(code_t flips);
    int h0;
    int h1;
    h0 = $countones(flips & HALF0);
    h1 = $countones(flips & ~HALF0);
    if (h0 >= 2 || h1 >= 2) begin
      return ECC_UNCORRECTABLE;
    end
    return (h0 + h1 != 0) ? ECC_CORRECTED : ECC_CLEAN;
  endfunction

  function automatic logic [1:0] flipped_halves(code_t flips);
    return {(flips & ~HALF0) != '0, (flips & HALF0) != '0};
  endfunction

  function automatic code_t mask_of(lve_ecc_inject_t x);
    code_t mask;
    mask = '0;
    if (x.flip[0] && int'(x.pos_a) < ECC_CODE_W) mask[x.pos_a] = 1'b1;
    if (x.flip[1] && int'(x.pos_b) < ECC_CODE_W) mask[x.pos_b] = 1'b1;
    return mask;
  endfunction

  function automatic void poison_m(int c, int s);
    valid_m[c][s] = 0;
    fresh_m[c][s] = 0;
    poisoned_m[c][s] = 1;
  endfunction

  function automatic void clear_keys();
    for (int r = 0; r < ROW_COUNT; r++) begin
      logical_flips_m[r] = '0;
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      context_m[c] = '{default: 0};
      for (int s = 0; s < 2; s++) begin
        valid_m[c][s] = 0;
        fresh_m[c][s] = 0;
        poisoned_m[c][s] = 0;
        for (int d = 0; d < 2; d++) begin
          mark_m[c][s][d] = '{default: 0};
        end
      end
    end
  endfunction

  // The transmit direction's old slot loses its fresh bit when it takes.
  function automatic void take(int c, int d);
    if (!context_m[c].switch_valid || context_m[c].taken[d]) begin
      return;
    end
    if (d == TX) begin
      fresh_m[c][context_m[c].active[d]] = 0;
    end
    context_m[c].active[d] = context_m[c].target;
    context_m[c].taken[d]  = 1;
  endfunction

  function automatic void lazy_take(int c);
    for (int d = 0; d < 2; d++) begin
      if (count_valid_m[d] && count_m[d] >= context_m[c].first) begin
        take(c, d);
      end
    end
  endfunction

  function automatic bit grace_open(int c);
    return context_m[c].switch_valid && context_m[c].taken[RX] && count_valid_m[RX]
        && context_m[c].first <= count_m[RX] && count_m[RX] <= context_m[c].last;
  endfunction

  // MODEL OF ONE FRAGMENT OR MARK
  function automatic lve_decision_t model_op(int d, lve_op_t op);
    lve_decision_t dec;
    lve_err_e err;
    lve_cls_entry_t entry;
    bit hit;
    bit keyed;
    int c;
    int s;
    int n;
    int i;
    mark_t high_water;
    logic [FCNT_W-1:0] f;

    if (op.confirmed) begin
      count_valid_m[d] = 1;
      count_m[d] = op.fcnt;
    end
    dec = '0;
    if (op.kind != OP_FRAG) begin
      return dec;
    end

    f = op.fcnt;
    hit = table_m.exists(int'(op.desc.port_id));
    entry = hit ? table_m[int'(op.desc.port_id)] : '0;
    c = entry.bcast ? BCAST : int'(entry.onu);
    err = ERR_NONE;
    keyed = 0;
    s = 0;
    if (op.err != ERR_NONE) begin
      err = op.err;
    end else if (!hit) begin
      err = ERR_PORT_ID;
    end else if (d == 1 && (entry.bcast || entry.onu != op.burst_onu)) begin
      err = ERR_BURST;
    end

    if (err == ERR_NONE && op.confirmed && !zeroizing_m && f >= context_m[c].first) begin
      take(c, d);
    end

    dec.desc = op.desc;
    if (d == TX) begin
      s = context_m[c].active[TX];
      dec.desc.key_index = (hit && entry.encrypt) ? 2'(s + 1) : 2'd0;
      if (err == ERR_NONE && entry.encrypt) begin
        if (zeroizing_m || !valid_m[c][s]) begin
          err = ERR_KEY;
        end else begin
          keyed = 1;
        end
      end
    end else if (err == ERR_NONE) begin
      case (op.desc.key_index)
        2'd0: if (entry.encrypt) err = ERR_KEY;
        2'd3: err = ERR_KEY;
        default: begin
          s = op.desc.key_index - 1;
          if (zeroizing_m || !valid_m[c][s]) begin
            err = ERR_KEY;
          end else if (s != context_m[c].active[RX] && !(context_m[c].switch_valid
                       && context_m[c].taken[RX] && context_m[c].first <= f
                       && f <= context_m[c].last)) begin
            err = ERR_KEY;
          end else begin
            keyed = 1;
          end
        end
      endcase
    end

    // An uncorrectable row poisons its slot and the fragment is a key error,
    // whether this fragment or an earlier scrub read finds it.
    if (keyed && outcome(logical_flips_m[row_of(c, s)]) == ECC_UNCORRECTABLE) begin
      keyed = 0;
      err   = ERR_KEY;
      poison_m(c, s);
    end

    if (keyed) begin
      n = (int'(op.desc.length) + 15) / 16;
      i = int'(op.desc.offset) / 8;
      high_water = mark_m[c][s][d];
      if (f < high_water.frame || (f == high_water.frame && i < high_water.index)) begin
        err = ERR_REUSE;
      end else begin
        check(i + n < int'(INDEX_LIMIT), $sformatf(
              "scenario: next free index %0d lies past every frame", i + n));
        mark_m[c][s][d] = '{frame: f, index: i + n};
      end
    end

    dec.record = op.record;
    dec.err = err;
    dec.fcnt = op.fcnt;
    dec.index0 = CB_INDEX_W'(op.desc.offset / 8);
    if (err == ERR_NONE) begin
      dec.action = keyed ? ACT_CRYPT : ACT_CLEAR;
      dec.key = keyed ? key_m[c][s] : '0;
    end else if (d == TX || int'(err) > int'(ERR_REUSE) || rx_policy[err]) begin
      dec.action = ACT_DROP;
    end else begin
      dec.action = ACT_CLEAR;
    end
    return dec;
  endfunction

  // MODEL OF ONE COMMAND
  function automatic lve_cmd_rsp_t model_cmd(lve_cmd_t x);
    lve_cmd_rsp_t r;
    int c;
    int d;
    bit t;
    r = '0;
    c = x.bcast ? BCAST : int'(x.onu);
    case (x.op)
      CMD_CLS_INSERT: begin
        if (table_m.exists(int'(x.port_id))) begin
          r.result = RES_CLS_DUP;
        end else begin
          table_m[int'(x.port_id)] = '{1'b1, x.port_id, x.onu, x.bcast, x.encrypt};
        end
      end
      CMD_CLS_DELETE, CMD_CLS_MODIFY, CMD_CLS_READ: begin
        if (!table_m.exists(int'(x.port_id))) begin
          r.result = RES_CLS_MISSING;
        end else if (x.op == CMD_CLS_DELETE) begin
          table_m.delete(int'(x.port_id));
        end else if (x.op == CMD_CLS_MODIFY) begin
          table_m[int'(x.port_id)] = '{1'b1, x.port_id, x.onu, x.bcast, x.encrypt};
        end else begin
          r.entry = table_m[int'(x.port_id)];
        end
      end
      CMD_KEY_LOAD: begin
        if (zeroizing_m) begin
          r.result = RES_ZEROIZING;
          return r;
        end
        lazy_take(c);
        t = x.slot;
        if ((valid_m[c][t] || poisoned_m[c][t])
            && (t == context_m[c].active[0] || t == context_m[c].active[1])) begin
          r.result = RES_KEY_IN_USE;
        end else if (context_m[c].switch_valid && context_m[c].target == t
                     && !(context_m[c].taken[0] && context_m[c].taken[1])
                     && !(poisoned_m[c][t] && !context_m[c].taken[0]
                          && !context_m[c].taken[1])) begin
          r.result = RES_KEY_PENDING;
        end else if (grace_open(c) && t != context_m[c].active[RX]) begin
          r.result = RES_KEY_GRACE;
        end else begin
          key_m[c][t] = x.key;
          poisoned_m[c][t] = 0;
          logical_flips_m[row_of(c, t)] = inject.armed ? mask_of(inject) : '0;
          valid_m[c][t] = 1;
          fresh_m[c][t] = 1;
          for (d = 0; d < 2; d++) begin
            mark_m[c][t][d] = '{default: 0};
          end
        end
      end
      CMD_ANNOUNCE: begin
        if (zeroizing_m) begin
          r.result = RES_ZEROIZING;
          return r;
        end
        lazy_take(c);
        t = x.slot;
        if ((count_valid_m[0] && x.frame <= count_m[0])
            || (count_valid_m[1] && x.frame <= count_m[1])) begin
          r.result = RES_SW_PAST;
        end else if (context_m[c].switch_valid
                     && context_m[c].taken[0] != context_m[c].taken[1]) begin
          r.result = RES_SW_HALF;
        end else if (grace_open(c)) begin
          r.result = RES_SW_GRACE;
        end else if (t == context_m[c].active[0] || t == context_m[c].active[1]) begin
          r.result = RES_SW_ACTIVE;
        end else if (!valid_m[c][t]) begin
          r.result = RES_SW_EMPTY;
        end else if (!fresh_m[c][t]) begin
          r.result = RES_SW_STALE;
        end else begin
          context_m[c].switch_valid = 1;
          context_m[c].target = t;
          context_m[c].first = x.frame;
          context_m[c].last = x.frame + FCNT_W'(x.grace);
          context_m[c].taken[0] = 0;
          context_m[c].taken[1] = 0;
        end
      end
      CMD_ZEROIZE: begin
        clear_keys();
        zeroizing_m = 1;
      end
      default: r.result = RES_BAD_ARG;
    endcase
    return r;
  endfunction

  // SCOREBOARD
  typedef struct {
    lve_op_t op;
    longint unsigned pushed;
    int want_err;
    int want_action;
  } sent_t;

  typedef struct {
    lve_decision_t dec;
    longint unsigned pushed;
    bit is_frag;
  } expect_t;

  int ds_want_err;
  int ds_want_action;
  int us_want_err;
  int us_want_action;
  sent_t in_queue[2][$];
  expect_t dec_queue[2][$];
  lve_cmd_rsp_t rsp_queue[$];
  lve_cmd_t cmd_now;
  int want_result;
  int decisions_seen;
  int decision_delay_max;

  function automatic string dir_name(int d);
    return d == 0 ? "DS" : "US";
  endfunction

  task automatic compare_decision(int d, lve_decision_t got);
    expect_t want;
    string   tag;
    if (dec_queue[d].size() == 0) begin
      check(0, $sformatf("%s decision with none expected", dir_name(d)));
      return;
    end
    want = dec_queue[d].pop_front();
    decisions_seen++;
    tag = $sformatf("%s record %0d", dir_name(d), want.dec.record);
    check(got.record == want.dec.record, {tag, ": record"});
    check(got.action == want.dec.action, $sformatf(
          "%s: action %0d, model %0d", tag, got.action, want.dec.action));
    check(got.err == want.dec.err, $sformatf("%s: class %0d, model %0d", tag, got.err, want.dec.err
          ));
    check(got.desc == want.dec.desc, $sformatf(
          "%s: descriptor %h, model %h", tag, got.desc, want.dec.desc));
    check(got.fcnt == want.dec.fcnt && got.index0 == want.dec.index0, {tag, ": counter"});
    if (want.dec.action == ACT_CRYPT) begin
      check(got.key == want.dec.key, {tag, ": key"});
    end
    check(cycle - want.pushed <= MAX_DECISION_DELAY, $sformatf(
          "%s: decision %0d cycles after the push", tag, cycle - want.pushed));
    if (int'(cycle - want.pushed) > decision_delay_max) begin
      decision_delay_max = int'(cycle - want.pushed);
    end
  endtask

  // Ops and commands are modelled in the order they leave the merge, which
  // the pops and cmd_ready show.
  always @(posedge clk) begin
    sent_t s;
    lve_decision_t dec;
    lve_cmd_rsp_t r;
    if (rst_n) begin
      for (int d = 0; d < 2; d++) begin
        if (d == 0 ? ds_op_pop : us_op_pop) begin
          s   = in_queue[d].pop_front();
          dec = model_op(d, s.op);
          if (s.op.kind == OP_FRAG) begin
            dec_queue[d].push_back('{dec, s.pushed, 1});
            if (s.want_err != ANY) begin
              check(int'(dec.err) == s.want_err, $sformatf(
                    "%s record %0d (port ID %h, frame %0d, offset %0d): model class %0d, scenario %0d",
                    dir_name(
                        d
                    ),
                    s.op.record,
                    s.op.desc.port_id,
                    s.op.fcnt,
                    s.op.desc.offset,
                    dec.err,
                    s.want_err
                    ));
            end
            if (s.want_action != ANY) begin
              check(int'(dec.action) == s.want_action, $sformatf(
                    "%s record %0d: model action %0d, scenario %0d",
                    dir_name(
                        d
                    ),
                    s.op.record,
                    dec.action,
                    s.want_action
                    ));
            end
          end
        end
      end
      if (ds_op_valid) begin
        in_queue[0].push_back('{ds_op, cycle, ds_want_err, ds_want_action});
      end
      if (us_op_valid) begin
        in_queue[1].push_back('{us_op, cycle, us_want_err, us_want_action});
      end
      if (cmd_valid && cmd_ready) begin
        r = model_cmd(cmd);
        rsp_queue.push_back(r);
        if (want_result != ANY) begin
          check(int'(r.result) == want_result, $sformatf(
                "command %0d: model result %0d, scenario %0d", cmd.op, r.result, want_result));
        end
      end
      if (ds_dec_valid) begin
        compare_decision(0, ds_dec);
      end
      if (us_dec_valid) begin
        compare_decision(1, us_dec);
      end
      if (rsp_valid) begin
        if (rsp_queue.size() == 0) begin
          check(0, "response with none expected");
        end else begin
          r = rsp_queue.pop_front();
          check(rsp.result == r.result, $sformatf("response %0d, model %0d", rsp.result, r.result));
          if (r.result == RES_OK && cmd_now.op == CMD_CLS_READ) begin
            check(rsp.entry == r.entry, "read entry");
          end
          if (cmd_now.op == CMD_ZEROIZE) begin
            zeroizing_m = 0;
          end
        end
      end
    end
  end

  // COMMAND AGE
  // A command goes ahead of queued ops only after CMD_WAIT cycles in the
  // merge, and from then on no op is popped before it. The value repeats the
  // merge's own constant.
  localparam int unsigned CMD_WAIT = 8;
  int cmd_waited;
  int ops_queued;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_waited <= 0;
      ops_queued <= 0;
    end else begin
      if (cmd_valid && cmd_ready && ops_queued != 0) begin
        check(cmd_waited >= CMD_WAIT, $sformatf(
              "command taken after %0d cycles ahead of %0d queued ops", cmd_waited, ops_queued));
      end
      if (cmd_valid && cmd_waited >= CMD_WAIT) begin
        check(!ds_op_pop && !us_op_pop, $sformatf(
              "op popped ahead of a command that waited %0d cycles", cmd_waited));
      end
      cmd_waited <= (cmd_valid && !cmd_ready) ? cmd_waited + 1 : 0;
      ops_queued <= ops_queued + int'(ds_op_valid) + int'(us_op_valid) - int'(ds_op_pop)
          - int'(us_op_pop);
    end
  end

  // OP DRIVERS
  // Each lane starts at most one op every two cycles and never has more ops
  // queued than the pipeline gave credits for. Receive follows the line,
  // which carries a word every 3.41 cycles, so a fragment (header and one
  // word) takes 7 cycles and a mark 4.
  localparam int unsigned RX_FRAG_GAP = 7;
  localparam int unsigned RX_MARK_GAP = 4;

  bit rx_full_rate;  // receive also starts an op every two cycles
  bit tx_every_cycle;  // transmit offers an op in every cycle it has a credit

  typedef struct {
    lve_op_t op;
    int want_err;
    int want_action;
  } plan_t;

  plan_t plan[2][$];
  int credits[2];
  logic [REC_W-1:0] record_next[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      credits[0] <= CFG.op_queue_depth;
      credits[1] <= CFG.op_queue_depth;
    end else begin
      credits[0] <= credits[0] + int'(ds_op_pop) - int'(ds_op_valid);
      credits[1] <= credits[1] + int'(us_op_pop) - int'(us_op_valid);
    end
  end

  function automatic void set_lane(int d, bit valid, plan_t p);
    if (d == 0) begin
      ds_op_valid = valid;
      if (valid) begin
        ds_op = p.op;
        ds_want_err = p.want_err;
        ds_want_action = p.want_action;
      end
    end else begin
      us_op_valid = valid;
      if (valid) begin
        us_op = p.op;
        us_want_err = p.want_err;
        us_want_action = p.want_action;
      end
    end
  endfunction

  task automatic drive_lane(int d);
    plan_t p;
    p = '{'0, ANY, ANY};
    set_lane(d, 1'b1, p);
    set_lane(d, 1'b0, p);
    forever begin
      @(negedge clk);
      set_lane(d, 1'b0, p);
      if (d == RX && !rx_full_rate && plan[d].size() != 0 && credits[d] == 0) begin
        check(0, "receive op at the line's rate found its queue full");
      end
      if (plan[d].size() != 0 && credits[d] > 0) begin
        p = plan[d].pop_front();
        set_lane(d, 1'b1, p);
        if (!(d == TX && tx_every_cycle)) begin
          @(negedge clk);
          set_lane(d, 1'b0, p);
          if (d == RX && !rx_full_rate) begin
            repeat ((p.op.kind == OP_FRAG) ? RX_FRAG_GAP - 2 : RX_MARK_GAP - 2) @(negedge clk);
          end
        end
      end
    end
  endtask

  initial begin
    fork
      drive_lane(0);
      drive_lane(1);
    join_none
  end

  // STIMULUS HELPERS
  function automatic void mark(int d, longint unsigned fcnt, bit confirmed = 1,
                               lve_op_kind_e kind = OP_FRAME);
    plan_t p;
    p.op = '0;
    p.op.kind = kind;
    p.op.fcnt = FCNT_W'(fcnt);
    p.op.confirmed = confirmed;
    p.want_err = ANY;
    p.want_action = ANY;
    plan[d].push_back(p);
  endfunction

  function automatic void frag(int d, int port_id, longint unsigned fcnt, int offset, int length,
                               int key_index = 0, int onu = 0, lve_err_e intake_err = ERR_NONE,
                               int want_err = ANY, int want_action = ANY);
    plan_t p;
    p.op = '0;
    p.op.kind = OP_FRAG;
    p.op.record = record_next[d];
    record_next[d] = record_next[d] + 1'b1;
    p.op.desc.port_id = PORT_ID_W'(port_id);
    p.op.desc.length = LEN_W'(length);
    p.op.desc.offset = OFFSET_W'(offset);
    p.op.desc.key_index = 2'(key_index);
    p.op.desc.fcnt_low = FCNT_LOW_W'(fcnt);
    p.op.fcnt = FCNT_W'(fcnt);
    p.op.confirmed = (intake_err != ERR_FRAME);
    p.op.burst_valid = (d == 1 && intake_err != ERR_BURST);
    p.op.burst_onu = ONU_W'(onu);
    p.op.err = intake_err;
    p.want_err = want_err;
    p.want_action = want_action;
    plan[d].push_back(p);
  endfunction

  // An op counts from its plan entry to its decision. The driver's valid
  // covers the cycle in which the op moves from the plan to the lane.
  task automatic drain();
    do begin
      @(posedge clk);
    end while (plan[0].size() != 0 || plan[1].size() != 0 || ds_op_valid || us_op_valid ||
               in_queue[0].size() != 0 || in_queue[1].size() != 0 || dec_queue[0].size() != 0 ||
               dec_queue[1].size() != 0);
    repeat (2) @(posedge clk);
  endtask

  task automatic command(lve_cmd_op_e op, int want, int onu = 0, bit bcast = 0, bit slot = 0,
                         longint unsigned frame = 0, int grace = 1, int port_id = 0,
                         bit encrypt = 1, logic [KEY_W-1:0] key = '0);
    int waited;
    @(negedge clk);
    cmd = '0;
    cmd.op = op;
    cmd.onu = ONU_W'(onu);
    cmd.bcast = bcast;
    cmd.slot = slot;
    cmd.frame = FCNT_W'(frame);
    cmd.grace = GRACE_W'(grace);
    cmd.port_id = PORT_ID_W'(port_id);
    cmd.encrypt = encrypt;
    cmd.key = key;
    cmd_now = cmd;
    want_result = want;
    cmd_valid = 1'b1;
    if (op == CMD_ZEROIZE) begin
      inject.armed = 1'b0;
    end
    do begin
      @(posedge clk);
    end while (!cmd_ready);
    @(negedge clk);
    cmd_valid = 1'b0;
    waited = 0;
    while (!rsp_valid) begin
      @(posedge clk);
      waited++;
      if (waited > 1000) begin
        check(0, "no response");
        break;
      end
    end
    @(negedge clk);
  endtask

  function automatic logic [KEY_W-1:0] key_of(int onu, int slot, int generation = 0);
    return {32'(onu), 32'(slot), 32'(generation), 32'h4b455953};
  endfunction

  task automatic load(int onu, bit slot, int want = RES_OK, bit bcast = 0, int generation = 0);
    command(CMD_KEY_LOAD, want, onu, bcast, slot, 0, 1, 0, 1, key_of(
            bcast ? 999 : onu, slot, generation));
  endtask

  task automatic announce(int onu, bit slot, longint unsigned frame, int grace, int want,
                          bit bcast = 0);
    command(CMD_ANNOUNCE, want, onu, bcast, slot, frame, grace);
  endtask

  task automatic insert(int port_id, int onu, bit bcast, bit encrypt, int want = RES_OK);
    command(CMD_CLS_INSERT, want, onu, bcast, 0, 0, 1, port_id, encrypt);
  endtask

  task automatic frames(longint unsigned fcnt);
    mark(0, fcnt);
    mark(1, fcnt);
  endtask

  // SCENARIOS
  localparam int PID_ONU1 = 'h1001;
  localparam int PID_ONU2 = 'h1002;
  localparam int PID_CLEAR = 'h1003;
  localparam int PID_ONU4 = 'h1004;
  localparam int PID_BCAST = 'h0fff;
  localparam int PID_ONU5 = 'h1005;
  localparam int PID_ONU6 = 'h1006;
  localparam int PID_ONU7 = 'h1007;
  localparam int PID_ONU8 = 'h1008;
  localparam int PID_ONU9 = 'h1009;
  localparam int PID_ONU10 = 'h100a;
  localparam int PID_UNKNOWN = 'h2222;

  task automatic provision();
    insert(PID_ONU1, 1, 0, 1);
    insert(PID_ONU2, 2, 0, 1);
    insert(PID_CLEAR, 3, 0, 0);
    insert(PID_ONU4, 4, 0, 1);
    insert(PID_BCAST, 0, 1, 1);
    insert(PID_ONU5, 5, 0, 1);
    insert(PID_ONU6, 6, 0, 1);
    insert(PID_ONU7, 7, 0, 1);
    insert(PID_ONU8, 8, 0, 1);
    insert(PID_ONU9, 9, 0, 1);
    insert(PID_ONU10, 10, 0, 1);
    insert(PID_ONU1, 9, 0, 1, RES_CLS_DUP);
    command(CMD_CLS_READ, RES_OK, 0, 0, 0, 0, 1, PID_ONU2);
    command(CMD_CLS_DELETE, RES_CLS_MISSING, 0, 0, 0, 0, 1, PID_UNKNOWN);
    command(CMD_CLS_MODIFY, RES_OK, 6, 0, 0, 0, 1, PID_ONU6, 0);
    command(CMD_CLS_MODIFY, RES_OK, 6, 0, 0, 0, 1, PID_ONU6, 1);
    load(1, 0);
    load(2, 0);
    load(4, 0);
    load(5, 0);
    load(6, 0);
    load(0, 0, RES_OK, 1);
  endtask

  task automatic basic_fragments();
    frames(100);
    frag(0, PID_ONU1, 100, 0, 100, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(1, PID_ONU1, 100, 0, 100, 1, 1, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(0, PID_CLEAR, 100, 0, 64, 0, 0, ERR_NONE, ERR_NONE, ACT_CLEAR);
    frag(1, PID_CLEAR, 100, 0, 64, 0, 3, ERR_NONE, ERR_NONE, ACT_CLEAR);
    frag(0, PID_UNKNOWN, 100, 200, 8, 0, 0, ERR_NONE, ERR_PORT_ID, ACT_DROP);
    frag(1, PID_UNKNOWN, 100, 200, 8, 1, 1, ERR_NONE, ERR_PORT_ID, ACT_CLEAR);
    frag(1, PID_ONU2, 100, 0, 48, 1, 1, ERR_NONE, ERR_BURST, ACT_DROP);
    frag(1, PID_BCAST, 100, 64, 48, 1, 0, ERR_NONE, ERR_BURST, ACT_DROP);
    frag(1, PID_ONU2, 100, 0, 48, 0, 2, ERR_NONE, ERR_KEY, ACT_CLEAR);
    frag(1, PID_ONU2, 100, 0, 48, 3, 2, ERR_NONE, ERR_KEY, ACT_CLEAR);
    frag(1, PID_ONU2, 100, 0, 48, 2, 2, ERR_NONE, ERR_KEY, ACT_CLEAR);
    frag(0, PID_ONU2, 100, 0, 16, 0, 0, ERR_HEADER, ERR_HEADER, ACT_DROP);
    frag(1, PID_ONU2, 100, 0, 16, 1, 2, ERR_DESC, ERR_DESC, ACT_CLEAR);
    frag(1, PID_ONU2, 100, 8, 16, 1, 2, ERR_FRAME, ERR_FRAME, ACT_DROP);
    frag(0, PID_BCAST, 100, 0, 400, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(0, PID_ONU2, 100, 0, 16, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(1, PID_ONU2, 100, 16, 32, 1, 2, ERR_NONE, ERR_NONE, ACT_CRYPT);
    drain();
  endtask

  task automatic reuse_and_carry();
    // A repeated frame reuses counter blocks.
    frag(0, PID_ONU1, 100, 0, 100, 0, 0, ERR_NONE, ERR_REUSE, ACT_DROP);
    frag(1, PID_ONU1, 100, 48, 16, 1, 1, ERR_NONE, ERR_REUSE, ACT_CLEAR);
    frag(0, PID_ONU1, 100, 112, 16, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(0, PID_ONU1, 100, 104, 16, 0, 0, ERR_NONE, ERR_REUSE, ACT_DROP);
    // The last fragments of a 524,280-byte frame leave the next free index at
    // 65,535, and a replay of that frame is refused.
    frag(1, PID_ONU1, 100, 524176, 96, 1, 1, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(1, PID_ONU1, 100, 524272, 8, 1, 1, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(1, PID_ONU1, 100, 524272, 8, 1, 1, ERR_NONE, ERR_REUSE, ACT_CLEAR);
    frag(1, PID_ONU1, 100, 0, 8, 1, 1, ERR_NONE, ERR_REUSE, ACT_CLEAR);
    frag(0, PID_ONU1, 100, 524264, 16, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(0, PID_ONU1, 100, 524264, 16, 0, 0, ERR_NONE, ERR_REUSE, ACT_DROP);
    frag(0, PID_ONU1, 100, 128, 16, 0, 0, ERR_NONE, ERR_REUSE, ACT_DROP);
    mark(1, 101);
    frag(1, PID_ONU1, 101, 0, 8, 1, 1, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(0, PID_ONU1, 99, 0, 8, 0, 0, ERR_NONE, ERR_REUSE, ACT_DROP);
    mark(0, 101);
    drain();

    // A freshly loaded slot has the cleared mark (0, 0), which admits a first
    // use at frame 0 and index 0.
    insert(pid_of(120), 120, 0, 1);
    load(120, 0);
    frames(0);
    frag(0, pid_of(120), 0, 0, 16, 0, 120, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(1, pid_of(120), 0, 0, 8, 1, 120, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(0, pid_of(120), 0, 0, 16, 0, 120, ERR_NONE, ERR_REUSE, ACT_DROP);
    frag(1, pid_of(120), 0, 0, 8, 1, 120, ERR_NONE, ERR_REUSE, ACT_CLEAR);
    frag(1, pid_of(120), 0, 8, 8, 1, 120, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frames(101);
    drain();
  endtask

  task automatic switch_and_grace();
    load(1, 1);
    announce(1, 1, 101, 2, RES_SW_PAST);
    announce(1, 1, 105, 10, RES_OK);
    load(1, 1, RES_KEY_PENDING);
    frames(102);
    frag(0, PID_ONU1, 102, 0, 32, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(1, PID_ONU1, 102, 0, 32, 2, 1, ERR_NONE, ERR_KEY, ACT_CLEAR);
    frag(1, PID_ONU1, 102, 8, 32, 1, 1, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frames(105);
    // Both directions take at their first fragment of frame F.
    frag(0, PID_ONU1, 105, 0, 32, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(0, PID_ONU1, 105, 16, 32, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(1, PID_ONU1, 105, 0, 32, 2, 1, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(1, PID_ONU1, 105, 8, 32, 1, 1, ERR_NONE, ERR_NONE, ACT_CRYPT);
    drain();
    load(1, 1, RES_KEY_IN_USE);
    load(1, 0, RES_KEY_GRACE);
    announce(1, 0, 300, 1, RES_SW_GRACE);
    frames(106);
    frag(1, PID_ONU1, 106, 0, 16, 1, 1, ERR_NONE, ERR_NONE, ACT_CRYPT);
    // A restart to a lower count closes the window, so the old slot can load.
    mark(1, 50);
    frag(1, PID_ONU1, 50, 0, 16, 1, 1, ERR_NONE, ERR_KEY, ACT_CLEAR);
    frag(1, PID_ONU1, 50, 0, 16, 2, 1, ERR_NONE, ERR_REUSE, ACT_CLEAR);
    drain();
    load(1, 0, RES_OK, 0, 1);
    frames(116);
    frag(0, PID_ONU1, 116, 0, 16, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(1, PID_ONU1, 116, 0, 16, 2, 1, ERR_NONE, ERR_NONE, ACT_CRYPT);
    drain();
  endtask

  task automatic refusals();
    // half: DS has taken, US has not reached F
    load(2, 1);
    announce(2, 1, 120, 1, RES_OK);
    mark(0, 120);
    frag(0, PID_ONU2, 120, 0, 16, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    drain();
    announce(2, 0, 130, 1, RES_SW_HALF);
    // grace, then stale once the window has closed
    mark(1, 120);
    drain();
    announce(2, 0, 130, 1, RES_SW_GRACE);
    mark(1, 122);
    drain();
    announce(2, 0, 130, 1, RES_SW_STALE);
    announce(2, 1, 130, 1, RES_SW_ACTIVE);
    announce(4, 1, 130, 1, RES_SW_EMPTY);
    // pending and a replaced announcement
    load(4, 1);
    announce(4, 1, 500, 1, RES_OK);
    load(4, 1, RES_KEY_PENDING);
    announce(4, 1, 140, 1, RES_OK);
    load(4, 0, RES_KEY_IN_USE);
  endtask

  task automatic broadcast_lazy_take();
    // DS takes the broadcast switch by a fragment, US only by its count.
    load(0, 1, RES_OK, 1);
    announce(0, 1, 150, 2, RES_OK, 1);
    frames(150);
    frag(0, PID_BCAST, 150, 0, 64, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    drain();
    announce(0, 0, 160, 1, RES_SW_GRACE, 1);
    frames(153);
    drain();
    announce(0, 0, 160, 1, RES_SW_STALE, 1);
    load(0, 0, RES_OK, 1, 1);
    announce(0, 0, 160, 1, RES_OK, 1);
    frames(160);
    frag(0, PID_BCAST, 160, 0, 64, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    drain();
    // The key load takes the US side by its count, which opens the window.
    load(0, 1, RES_KEY_GRACE, 1, 2);
  endtask

  task automatic zeroize();
    frames(170);
    drain();
    fork
      command(CMD_ZEROIZE, RES_OK);
      begin
        repeat (20) @(negedge clk);
        frag(0, PID_ONU1, 170, 0, 16, 0, 0, ERR_NONE, ERR_KEY, ACT_DROP);
        frag(1, PID_CLEAR, 170, 0, 16, 0, 3, ERR_NONE, ERR_NONE, ACT_CLEAR);
        frag(1, PID_ONU1, 170, 0, 16, 2, 1, ERR_NONE, ERR_KEY, ACT_CLEAR);
        frag(0, PID_CLEAR, 170, 0, 16, 0, 0, ERR_NONE, ERR_NONE, ACT_CLEAR);
      end
    join
    drain();
    frag(0, PID_ONU1, 170, 0, 16, 0, 0, ERR_NONE, ERR_KEY, ACT_DROP);
    drain();
    load(1, 0, RES_OK, 0, 3);
    load(1, 1, RES_OK, 0, 3);
    frag(0, PID_ONU1, 170, 0, 16, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(1, PID_ONU1, 170, 0, 16, 1, 1, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(1, PID_ONU1, 170, 0, 16, 2, 1, ERR_NONE, ERR_KEY, ACT_CLEAR);
    drain();
  endtask

  // Back-to-back traffic on a few contexts checks forwarding between ops.
  task automatic random_traffic(int ops);
    int onus[4] = '{1, 2, 4, 5};
    int pids[4] = '{PID_ONU1, PID_ONU2, PID_ONU4, PID_ONU5};
    longint unsigned frame[2];
    int offset[2][4];
    int pick;
    int d;
    frame[0] = 220;
    frame[1] = 220;
    frames(220);
    for (int k = 0; k < ops; k++) begin
      d = $urandom_range(1);
      pick = $urandom_range(3);
      if ($urandom_range(19) == 0) begin
        frame[d]++;
        mark(d, frame[d]);
        for (int j = 0; j < 4; j++) offset[d][j] = 0;
      end else begin
        if ($urandom_range(5) == 0) begin
          offset[d][pick] = $urandom_range(64) * 8;
        end
        frag(d, pids[pick], frame[d], offset[d][pick], $urandom_range(80, 1),
             (d == 1) ? $urandom_range(2, 1) : 0, onus[pick]);
        offset[d][pick] += 8 * $urandom_range(12);
      end
      if ($urandom_range(49) == 0) begin
        drain();
        if ($urandom_range(1) == 0) begin
          load(onus[pick], 1'($urandom_range(1)), ANY, 0, k);
        end else begin
          announce(onus[pick], 1'($urandom_range(1)), frame[0] + $urandom_range(4), $urandom_range(3
                   ), ANY);
        end
      end
    end
    drain();
  endtask

  // A context that sends no fragment in a direction takes by its count.
  task automatic dark_contexts();
    load(5, 0, RES_OK, 0, 1);
    load(6, 0, RES_OK, 0, 1);
    load(5, 1, RES_OK, 0, 1);
    announce(5, 1, 200, 1, RES_OK);
    load(6, 1, RES_OK, 0, 1);
    announce(6, 1, 200, 1, RES_OK);
    frames(200);
    frag(1, PID_ONU6, 200, 0, 16, 2, 6, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frames(202);
    drain();
    announce(5, 0, 210, 1, RES_SW_STALE);
    announce(6, 0, 210, 1, RES_SW_STALE);
    load(5, 0, RES_OK, 0, 2);
    load(6, 0, RES_OK, 0, 2);
    frames(203);
    frag(0, PID_ONU5, 203, 0, 16, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(0, PID_ONU6, 203, 0, 16, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    drain();
  endtask

  // Takes of both directions one or two cycles apart must both stick. Each
  // context then restarts below F, where only the kept takes free slot A.
  task automatic forwarding_hazards();
    int pids[3] = '{PID_ONU7, PID_ONU8, PID_ONU9};
    int gaps[3] = '{0, 1, 2};
    for (int j = 0; j < 3; j++) begin
      load(7 + j, 0, RES_OK, 0, 4);
      load(7 + j, 1, RES_OK, 0, 4);
      announce(7 + j, 1, 205, 0, RES_OK);
    end
    frames(205);
    drain();
    for (int j = 0; j < 3; j++) begin
      frag(0, pids[j], 205, 0, 16, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
      repeat (gaps[j]) @(negedge clk);
      frag(1, pids[j], 205, 0, 16, 2, 7 + j, ERR_NONE, ERR_NONE, ACT_CRYPT);
      drain();
    end
    frames(190);
    drain();
    for (int j = 0; j < 3; j++) begin
      load(7 + j, 0, RES_OK, 0, 5);
    end
  endtask

  // Commands land between back-to-back ops of the same contexts, so takes,
  // announcements, key loads and marks meet in the pipeline.
  task automatic busy_commands(int ops);
    int pids[2] = '{PID_ONU5, PID_ONU6};
    int onus[2] = '{5, 6};
    longint unsigned frame = 400;
    int offset[2][2];
    bit done = 0;
    int pick;
    frames(frame);
    fork
      begin
        for (int k = 0; k < ops; k++) begin
          while (plan[0].size() > 2 || plan[1].size() > 2) begin
            @(negedge clk);
          end
          if ($urandom_range(9) == 0) begin
            frame++;
            frames(frame);
            offset = '{default: 0};
          end
          for (int d = 0; d < 2; d++) begin
            pick = $urandom_range(1);
            frag(d, pids[pick], frame, offset[d][pick], $urandom_range(48, 1),
                 (d == 1) ? $urandom_range(2, 1) : 0, onus[pick]);
            if ($urandom_range(3) != 0) begin
              offset[d][pick] += 8 * $urandom_range(8);
            end
          end
        end
        done = 1;
      end
      begin
        while (!done) begin
          pick = $urandom_range(1);
          if ($urandom_range(2) == 0) begin
            load(onus[pick], 1'($urandom_range(1)), ANY, 0, $urandom_range(1000));
          end else begin
            announce(onus[pick], 1'($urandom_range(1)), frame + $urandom_range(2, 1),
                     $urandom_range(2), ANY);
          end
          repeat ($urandom_range(6)) @(negedge clk);
        end
      end
    join
    drain();
  endtask

  // Commands arrive while both lanes are full, so they wait in the merge.
  task automatic commands_under_load();
    load(10, 0, RES_OK, 0, 6);
    frames(1000);
    for (int k = 0; k < 40; k++) begin
      frag(0, PID_CLEAR, 1000, 8 * k, 8, 0, 0);
      frag(1, PID_CLEAR, 1000, 8 * k, 8, 0, 3);
    end
    // Repeated fragments of one slot follow each other once the queues
    // have backed up, and the second of each pair reuses the first's blocks.
    for (int k = 0; k < 8; k++) begin
      frag(0, PID_ONU10, 1000, 16 * k, 16, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
      frag(0, PID_ONU10, 1000, 16 * k, 16, 0, 0, ERR_NONE, ERR_REUSE, ACT_DROP);
      frag(1, PID_ONU10, 1000, 16 * k, 16, 1, 10, ERR_NONE, ERR_NONE, ACT_CRYPT);
      frag(1, PID_ONU10, 1000, 16 * k, 16, 1, 10, ERR_NONE, ERR_REUSE, ACT_CLEAR);
    end
    repeat (4) @(negedge clk);
    command(CMD_CLS_READ, RES_OK, 0, 0, 0, 0, 1, PID_ONU1);
    load(5, 1, ANY, 0, 7);
    drain();
  endtask

  // Broadcast fragments of one slot follow each other from backed-up
  // queues, so the second sees the first's mark only by forwarding.
  task automatic broadcast_reuse();
    load(0, 0, RES_OK, 1, 8);
    load(0, 1, RES_OK, 1, 8);
    frames(1010);
    for (int k = 0; k < 40; k++) begin
      frag(0, PID_CLEAR, 1010, 8 * k, 8, 0, 0);
      frag(1, PID_CLEAR, 1010, 8 * k, 8, 0, 3);
    end
    for (int k = 0; k < 8; k++) begin
      frag(0, PID_BCAST, 1010, 16 * k, 16, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
      frag(0, PID_BCAST, 1010, 16 * k, 16, 0, 0, ERR_NONE, ERR_REUSE, ACT_DROP);
    end
    drain();
  endtask

  // Both lanes start an op every two cycles, so one queue always holds an op
  // and the command gets in only by its age.
  task automatic commands_at_full_rate();
    rx_full_rate = 1;
    frames(1020);
    for (int k = 0; k < 40; k++) begin
      frag(0, PID_CLEAR, 1020, 8 * k, 8, 0, 0);
      frag(1, PID_CLEAR, 1020, 8 * k, 8, 0, 3);
    end
    repeat (12) @(negedge clk);
    command(CMD_CLS_READ, RES_OK, 0, 0, 0, 0, 1, PID_ONU2);
    drain();
    rx_full_rate = 0;
  endtask

  // Pop cycles show how far apart two ops reach the context read.
  longint unsigned popped[2];

  always @(posedge clk) begin
    if (ds_op_pop) popped[0] <= cycle;
    if (us_op_pop) popped[1] <= cycle;
  end

  // One direction takes at F = 2 and the other direction's fragment of the
  // same ONU follows it by 1 to 4 cycles, so it sees the take by forwarding
  // or, at 4, from the context RAM. The US fragment names slot A inside the
  // grace window, which leaves slot B unmarked on US. Both counts then restart
  // below F, and each direction must keep slot B.
  task automatic takes_then_restart();
    int onu;
    int pid;
    int lead;
    int spacing;
    frames(1);
    drain();
    for (int order = 0; order < 2; order++) begin
      for (int gap = 0; gap < 4; gap++) begin
        onu  = 11 + 4 * order + gap;
        pid  = 'h1000 + onu;
        lead = order == 0 ? 0 : 1;
        insert(pid, onu, 0, 1);
        load(onu, 0, RES_OK, 0, 9);
        load(onu, 1, RES_OK, 0, 9);
        announce(onu, 1, 2, 1, RES_OK);
        frames(2);
        drain();

        // takes one to four cycles apart
        @(posedge clk);
        frag(lead, pid, 2, 0, 16, lead, onu, ERR_NONE, ERR_NONE, ACT_CRYPT);
        repeat (gap + 1) @(posedge clk);
        frag(1 - lead, pid, 2, 0, 16, 1 - lead, onu, ERR_NONE, ERR_NONE, ACT_CRYPT);
        drain();
        spacing = int'(popped[1-lead] - popped[lead]);
        check(spacing == gap + 1, $sformatf(
              "ONU %0d: %s fragment %0d cycles after the %s take, planned %0d",
              onu,
              dir_name(
                  1 - lead
              ),
              spacing,
              dir_name(
                  lead
              ),
              gap + 1
              ));

        // restart below F
        frames(0);
        frames(1);
        frag(0, pid, 1, 0, 16, 0, 0, ERR_NONE, ERR_REUSE, ACT_DROP);
        frag(1, pid, 1, 0, 16, 2, onu, ERR_NONE, ERR_NONE, ACT_CRYPT);
        drain();
        check(context_m[onu].active[0] && context_m[onu].active[1], $sformatf(
              "ONU %0d: model left slot B after the restart", onu));
      end
    end
  endtask

  // PORT MOVE MONITOR
  // The monitor keeps its own copy of the lanes and tags every fragment of
  // the moved port ID by whether it left the merge after the modify, then
  // checks the key and class that the rules give for that side.
  typedef struct {
    bit after;
    int burst_onu;
  } move_tag_t;

  localparam int MOVE_GENERATION = 11;

  bit move_watch;
  bit move_taken;
  bit move_answered;
  int move_pid;
  int move_from;
  int move_to;
  int move_ahead;  // popped before the modify, no decision yet
  int move_queued;  // in the lanes as the modify leaves the merge
  int move_trailing;  // popped after the modify, before its response
  int move_last;  // lane of the fragment just before the modify
  int move_next;  // lane of the fragment just after it
  longint unsigned move_cycle;
  int move_seen[2][3];  // direction, before / after in the old burst / after in the new burst
  lve_op_t lane_copy[2][$];
  move_tag_t move_tag[2][int];

  task automatic check_move(int d, lve_decision_t got);
    move_tag_t tag;
    int owner;
    bit burst_err;
    string what;
    tag = move_tag[d][int'(got.record)];
    move_tag[d].delete(int'(got.record));
    owner = tag.after ? move_to : move_from;
    burst_err = (d == 1 && tag.burst_onu != owner);
    move_seen[d][tag.after?(burst_err?1 : 2) : 0]++;
    what = $sformatf(
        "port move, %s record %0d %s the modify",
        dir_name(
            d
        ),
        got.record,
        tag.after ? "after" : "before"
    );
    if (burst_err) begin
      check(got.err == ERR_BURST && got.action == (rx_policy[ERR_BURST] ? ACT_DROP : ACT_CLEAR),
            $sformatf(
            "%s: class %0d action %0d, rules give a burst error", what, got.err, got.action));
    end else begin
      check(got.err == ERR_NONE && got.action == ACT_CRYPT, $sformatf(
            "%s: class %0d action %0d, rules give crypt", what, got.err, got.action));
      check(got.key == key_of(owner, 0, MOVE_GENERATION), $sformatf(
            "%s: key %h, rules give ONU %0d key %h",
            what,
            got.key,
            owner,
            key_of(
                owner, 0, MOVE_GENERATION
            )
            ));
    end
  endtask

  always @(posedge clk) begin
    lve_op_t op;
    if (rst_n) begin
      if (move_taken && rsp_valid) begin
        move_answered = 1;
      end

      // decisions
      if (ds_dec_valid && move_tag[0].exists(int'(ds_dec.record))) begin
        check_move(0, ds_dec);
      end
      if (us_dec_valid && move_tag[1].exists(int'(us_dec.record))) begin
        check_move(1, us_dec);
      end

      // lane copies
      for (int d = 0; d < 2; d++) begin
        if (d == 0 ? ds_op_pop : us_op_pop) begin
          op = lane_copy[d].pop_front();
          if (move_watch && op.kind == OP_FRAG && int'(op.desc.port_id) == move_pid) begin
            move_tag[d][int'(op.record)] = '{move_taken, int'(op.burst_onu)};
            if (!move_taken) begin
              move_last = d;
            end else if (move_trailing == 0) begin
              move_next = d;
            end
            if (move_taken && !move_answered) begin
              move_trailing++;
            end
          end
        end
      end
      if (ds_op_valid) begin
        lane_copy[0].push_back(ds_op);
      end
      if (us_op_valid) begin
        lane_copy[1].push_back(us_op);
      end

      // the modify leaves the merge
      if (move_watch && cmd_valid && cmd_ready && cmd.op == CMD_CLS_MODIFY
          && int'(cmd.port_id) == move_pid) begin
        move_taken  = 1;
        move_cycle  = cycle;
        move_ahead  = move_tag[0].num() + move_tag[1].num();
        move_queued = lane_copy[0].size() + lane_copy[1].size();
      end
    end
  end

  // A port ID moves between two keyed ONUs while both lanes carry its
  // fragments back to back. The modify is offered a few cycles apart in each
  // round, so the fragments next to it in the merge change. US stays in the
  // old owner's burst until well after the response and then opens a burst
  // of the new owner.
  task automatic port_move(int spacing, int from, int to);
    longint unsigned frame;
    int offset[2];
    bit moved;
    bit new_burst;
    bit stop;
    frame = 1100 + spacing;
    frames(frame);
    drain();
    move_from = from;
    move_to = to;
    move_taken = 0;
    move_answered = 0;
    move_ahead = 0;
    move_queued = 0;
    move_trailing = 0;
    move_seen = '{default: 0};
    move_watch = 1;
    offset = '{0, 0};
    moved = 0;
    new_burst = 0;
    stop = 0;
    rx_full_rate = 1;

    fork
      while (!stop) begin
        for (int d = 0; d < 2; d++) begin
          if (plan[d].size() < 2) begin
            frag(d, move_pid, frame, offset[d], 8, d, new_burst ? to : from);
            offset[d] += 8;
          end
        end
        @(negedge clk);
      end
      begin
        repeat (6 + spacing) @(negedge clk);
        command(CMD_CLS_MODIFY, RES_OK, to, 0, 0, 0, 1, move_pid, 1);
        moved = 1;
        repeat (12) @(negedge clk);
        new_burst = 1;
        repeat (16) @(negedge clk);
        stop = 1;
      end
    join
    drain();
    rx_full_rate = 0;
    move_watch   = 0;

    $display("port move %0d: ONU %0d to %0d at cycle %0d between %s and %s", spacing, from, to,
             move_cycle, dir_name(move_last), dir_name(move_next));
    $display("port move %0d: %0d ahead, %0d queued, %0d trailing", spacing, move_ahead,
             move_queued, move_trailing);
    $display(
        "port move %0d: DS %0d before, %0d after; US %0d before, %0d in the old burst, %0d in the new",
        spacing, move_seen[0][0], move_seen[0][2], move_seen[1][0], move_seen[1][1],
        move_seen[1][2]);
    check(moved && move_taken && move_answered, "port move: modify not seen");
    check(move_ahead >= 3 && move_trailing >= 3, $sformatf(
          "port move %0d: %0d fragments ahead and %0d trailing, at least 3 needed",
          spacing,
          move_ahead,
          move_trailing
          ));
    check(
        move_seen[0][0] != 0 && move_seen[0][2] != 0 && move_seen[1][0] != 0
          && move_seen[1][1] != 0 && move_seen[1][2] != 0,
        $sformatf("port move %0d: a side of the modify carried no fragment", spacing));
  endtask

  task automatic port_moves();
    move_pid = 'h1200;
    insert(move_pid, 20, 0, 1);
    load(20, 0, RES_OK, 0, MOVE_GENERATION);
    load(21, 0, RES_OK, 0, MOVE_GENERATION);
    for (int spacing = 0; spacing < 4; spacing++) begin
      if (spacing % 2 == 0) begin
        port_move(spacing, 20, 21);
      end else begin
        port_move(spacing, 21, 20);
      end
    end
  endtask

  // KEY ROW BACKDOOR
  // Flips are placed from the negative edge, when no write of the row is
  // under way.
  // The key columns of the ONU build's two unicast rows are flops, and those
  // of the OLT's 256 rows one macro.
  if (KEY_ROWS * KEY_W <= 4096) begin : g_key_columns
    function automatic logic [KEY_W-1:0] get(int row);
      return dut.u_key_store.u_key_ram.g_flops.mem_q[row];
    endfunction

    function automatic void put(int row, logic [KEY_W-1:0] value);
      dut.u_key_store.u_key_ram.g_flops.mem_q[row] = value;
    endfunction
  end else begin : g_key_columns
    function automatic logic [KEY_W-1:0] get(int row);
      return dut.u_key_store.u_key_ram.g_macros.g_rows[0].g_columns[0].g_256x128.u_macro.mem[row];
    endfunction

    function automatic void put(int row, logic [KEY_W-1:0] value);
      dut.u_key_store.u_key_ram.g_macros.g_rows[0].g_columns[0].g_256x128.u_macro.mem[row] = value;
    endfunction
  end

  function automatic code_t stored_row(int row);
    if (row >= int'(ECC_BCAST_ROW)) begin
      return dut.u_key_store.bcast_code_q[row-ECC_BCAST_ROW];
    end
    return {dut.u_key_store.u_check_ram.g_flops.mem_q[row], g_key_columns.get(row)};
  endfunction

  task automatic flip(int row, int position);
    code_t value;
    value = stored_row(row);
    value[position] = ~value[position];
    if (row >= int'(ECC_BCAST_ROW)) begin
      dut.u_key_store.bcast_code_q[row-ECC_BCAST_ROW] = value;
    end else if (position >= KEY_W) begin
      dut.u_key_store.u_check_ram.g_flops.mem_q[row] = value[ECC_CODE_W-1:KEY_W];
    end else begin
      g_key_columns.put(row, value[KEY_W-1:0]);
    end
    logical_flips_m[row][position] = ~logical_flips_m[row][position];
    stored_flips_m[row][position]  = ~stored_flips_m[row][position];
  endtask

  // Slot bits of the key store, by context and slot.
  function automatic bit store_poisoned(int c, int s);
    return c == BCAST ? dut.u_key_store.bcast_poisoned_q[s] : dut.u_key_store.poisoned_q[2*c+s];
  endfunction

  function automatic bit store_valid(int c, int s);
    return c == BCAST ? dut.u_key_store.bcast_valid_q[s] : dut.u_key_store.valid_q[2*c+s];
  endfunction

  // The OLT cases name ONUs that the ONU build lacks. Both builds elaborate
  // them, so they read the model through these functions, because a constant
  // index past the end of an array does not elaborate.
  function automatic bit model_poisoned(int c, int s);
    return poisoned_m[c][s];
  endfunction

  function automatic bit model_valid(int c, int s);
    return valid_m[c][s];
  endfunction

  function automatic bit model_active(int c, int dir);
    return context_m[c].active[dir];
  endfunction

  // READ OUTCOMES AND EVENTS
  // Every read of a row is matched with the event output three cycles later:
  // a corrected read of a valid slot by a fragment or the scrubber, and the
  // first uncorrectable read of a valid slot, must each give one event.
  typedef struct {
    longint unsigned cycle;
    int row;
    lve_ecc_src_e src;
    lve_ecc_state_e state;
    logic [1:0] halves;
    bit counted;
  } read_t;

  read_t reads[$];
  bit rows_used[int];  // rows written by a load or read
  longint unsigned poisoned_at[ROW_COUNT];
  int corrected_events;
  int uncorrectable_events;
  int repair_writes;
  int scrub_passes;
  int scrub_reads;
  int row_corrected[ROW_COUNT];

  typedef struct {
    longint unsigned cycle;
    int row;
  } scrub_take_t;

  scrub_take_t scrub_log[$];

  // A pass runs from a take of row 0 through every row of the build in
  // order, the unicast rows and then the two broadcast rows.
  localparam int unsigned PASS_ROWS = KEY_ROWS + 2;

  function automatic int pass_row(int k);
    return k < int'(KEY_ROWS) ? k : int'(ECC_BCAST_ROW) + k - int'(KEY_ROWS);
  endfunction

  function automatic bit full_pass(int first);
    if (first + PASS_ROWS > scrub_log.size()) begin
      return 0;
    end
    for (int k = 0; k < PASS_ROWS; k++) begin
      if (scrub_log[first+k].row != pass_row(k)) begin
        return 0;
      end
    end
    return 1;
  endfunction

  always @(posedge clk) begin
    read_t rd;
    bit slot_valid;
    int row;
    if (!rst_n) begin
      for (int r = 0; r < ROW_COUNT; r++) begin
        stored_flips_m[r] = '0;
        poisoned_at[r] = 0;
      end
    end else begin
      // events of the reads three cycles back
      while (reads.size() != 0 && reads[0].cycle + 3 < cycle) begin
        void'(reads.pop_front());
      end
      if (reads.size() != 0 && reads[0].cycle + 3 == cycle) begin
        rd = reads.pop_front();
        check(ecc_valid == rd.counted, $sformatf(
              "row %0d read at cycle %0d (source %0d, outcome %0d): event %0d, expected %0d",
              rd.row,
              rd.cycle,
              rd.src,
              rd.state,
              ecc_valid,
              rd.counted
              ));
        if (ecc_valid && rd.counted) begin
          check(
              int'(ecc.row) == rd.row && ecc.src == rd.src && ecc.halves == rd.halves
                && ecc.uncorrectable == (rd.state == ECC_UNCORRECTABLE),
              $sformatf(
              "row %0d event: row %0d source %0d halves %b uncorrectable %0d",
              rd.row,
              ecc.row,
              ecc.src,
              ecc.halves,
              ecc.uncorrectable
              ));
        end
      end else begin
        check(!ecc_valid, $sformatf("event for row %0d with no read", ecc.row));
      end
      if (ecc_valid) begin
        row = int'(ecc.row);
        if (ecc.uncorrectable) begin
          uncorrectable_events++;
          // A scrub read can poison a slot that no fragment has read.
          if (outcome(logical_flips_m[row]) == ECC_UNCORRECTABLE) begin
            poison_m(row >= int'(ECC_BCAST_ROW) ? BCAST : row / 2, row % 2);
          end
        end else begin
          corrected_events++;
          row_corrected[row]++;
        end
      end

      // writes
      if (dut.u_key_store.write_q) begin
        stored_flips_m[dut.u_key_store.write_row_q] = inject.armed ? mask_of(inject) : '0;
      end
      if (dut.u_key_store.repair_write) begin
        row = int'(dut.u_key_store.decide_q.row);
        check(outcome(stored_flips_m[row]) == ECC_CORRECTED, $sformatf(
              "repair of row %0d, which holds no correctable flip", row));
        stored_flips_m[row]  = '0;
        logical_flips_m[row] = '0;
        repair_writes++;
      end
      if (dut.sweep_q) begin
        stored_flips_m[dut.sweep_row_q] = '0;
        if (dut.sweep_row_q == '0) begin
          stored_flips_m[ECC_BCAST_ROW]   = '0;
          stored_flips_m[ECC_BCAST_ROW+1] = '0;
        end
      end

      // reads
      if (dut.u_key_store.write_q) begin
        rows_used[int'(dut.u_key_store.write_row_q)] = 1;
      end
      if (dut.u_key_store.read_i) begin
        rows_used[int'(dut.u_key_store.read_row)] = 1;
        rd.cycle = cycle;
        rd.row = int'(dut.u_key_store.read_row);
        rd.src = dut.u_key_store.read_src_i;
        rd.state = outcome(stored_flips_m[rd.row]);
        rd.halves = flipped_halves(stored_flips_m[rd.row]);
        slot_valid = dut.u_key_store.slot_valid_o[dut.u_key_store.read_slot_i];
        rd.counted = 0;
        if (slot_valid && rd.state == ECC_CORRECTED && rd.src != ECC_SRC_REPAIR) begin
          rd.counted = 1;
        end
        if (slot_valid && rd.state == ECC_UNCORRECTABLE) begin
          rd.counted = poisoned_at[rd.row] == 0 || cycle - poisoned_at[rd.row] > 2;
          if (rd.counted) begin
            poisoned_at[rd.row] = cycle;
          end
        end
        reads.push_back(rd);
      end

      if (scrub_pass) begin
        scrub_passes++;
      end
      if (dut.merge_scrub) begin
        scrub_reads++;
        scrub_log.push_back('{cycle, int'(dut.scrub_row)});
      end
    end
  end

  // INJECTION
  // The register block disarms the port after a pulse, and at the CMD write
  // of a zeroize, which the command task models.
  int inject_dones;

  always @(posedge clk) begin
    if (rst_n && inject_done) begin
      check(inject.armed, "injection done while not armed");
      inject.armed <= 1'b0;
      inject_dones++;
    end
  end

  // ZEROIZE TIMING AND MARK WRITES
  // From the merge to the answer a zeroize may take the sweep and 6 cycles,
  // which leaves 2 of the 8 that the CMD write allows for the register block.
  localparam int ZEROIZE_SLACK = 6;
  longint unsigned zeroize_taken;
  int zeroize_cycles;
  longint unsigned pop_cycles[2][$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (cmd_valid && cmd_ready && cmd.op == CMD_ZEROIZE) begin
        zeroize_taken = cycle;
      end
      if (rsp_valid && cmd_now.op == CMD_ZEROIZE) begin
        zeroize_cycles = int'(cycle - zeroize_taken);
      end
      if (ds_op_pop) pop_cycles[0].push_back(cycle);
      if (us_op_pop) pop_cycles[1].push_back(cycle);
    end
  end

  // Each direction's marks take one write a cycle, and no read is in flight
  // while the sweep clears them.
  for (genvar d = 0; d < 2; d++) begin : g_marks
    always @(posedge clk) begin
      if (rst_n) begin
        if (!$onehot0({dut.g_guard[d].u_guard.update_i, dut.g_guard[d].u_guard.clear_i,
                       dut.g_guard[d].u_guard.sweep_i})) begin
          check(0, $sformatf("%s marks: two writes in one cycle", dir_name(d)));
        end
        if (dut.g_guard[d].u_guard.sweep_i && dut.g_guard[d].u_guard.read_q) begin
          check(0, $sformatf("%s marks: read in flight during the sweep", dir_name(d)));
        end
      end
    end
  end

  // MERGE WAITS
  // A scrub read or repair counts as waiting while the scrubber offers it.
  // Receive goes first, so a transmit op leaves the merge only when no
  // receive op is queued.
  longint unsigned pushes[2][$];
  int wait_max[2];
  int maintenance_wait;
  int maintenance_wait_max;
  int transmit_held;  // cycles a transmit op waited behind a receive op

  always @(posedge clk) begin
    bit pop[2];
    if (!rst_n) begin
      maintenance_wait <= 0;
    end else begin
      pop = '{ds_op_pop, us_op_pop};
      if (pop[TX]) begin
        check(pushes[RX].size() == 0, $sformatf(
              "transmit op merged ahead of %0d queued receive ops", pushes[RX].size()));
      end
      if (pushes[TX].size() != 0 && pushes[RX].size() != 0 && pop[RX]) begin
        transmit_held++;
      end
      for (int d = 0; d < 2; d++) begin
        if (pop[d]) wait_max[d] = max(wait_max[d], int'(cycle - pushes[d].pop_front()) - 1);
      end
      if (ds_op_valid) pushes[0].push_back(cycle);
      if (us_op_valid) pushes[1].push_back(cycle);
      if ((dut.scrub_valid || dut.repair_valid) && !dut.merge_scrub && !dut.merge_repair) begin
        maintenance_wait <= maintenance_wait + 1;
        maintenance_wait_max = max(maintenance_wait_max, maintenance_wait + 1);
      end else begin
        maintenance_wait <= 0;
      end
    end
  end

  function automatic int max(int a, int b);
    return a > b ? a : b;
  endfunction

  task automatic reset_waits();
    wait_max = '{0, 0};
    maintenance_wait_max = 0;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
    @(negedge clk);
  endtask

  // Waits at most `limit` cycles for an event of the row and kind.
  task automatic wait_event(int row, bit uncorrectable, lve_ecc_src_e src, int limit, string what);
    int waited;
    waited = 0;
    while (!(ecc_valid && int'(ecc.row) == row && ecc.uncorrectable == uncorrectable
             && ecc.src == src) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, $sformatf("%s: no event for row %0d within %0d cycles", what, row, limit
          ));
    @(negedge clk);
  endtask

  task automatic scrub(bit enable, int interval = SCRUB_INTERVAL_RESET);
    @(negedge clk);
    scrub_cfg.enable   = enable;
    scrub_cfg.interval = SCRUB_INTERVAL_W'(interval);
  endtask

  task automatic arm(int pos_a, int pos_b, bit flip_a, bit flip_b);
    @(negedge clk);
    inject.armed = 1'b1;
    inject.pos_a = ECC_POS_W'(pos_a);
    inject.pos_b = ECC_POS_W'(pos_b);
    inject.flip  = {flip_b, flip_a};
  endtask

  function automatic int pid_of(int onu);
    return 'h1300 + onu;
  endfunction

  task automatic keyed_onu(int onu, int generation);
    insert(pid_of(onu), onu, 0, 1);
    load(onu, 0, RES_OK, 0, generation);
  endtask

  // One DS and one US fragment of the ONU in frame f, each from a new offset.
  int ecc_offset;

  task automatic traffic(int onu, longint unsigned f, int tx_want = ANY, int rx_want = ANY,
                         int rx_slot = -1);
    frag(TX, pid_of(onu), f, ecc_offset, 16, 0, onu, ERR_NONE, tx_want);
    frag(RX, pid_of(onu), f, ecc_offset, 16,
         (rx_slot < 0 ? int'(context_m[onu].active[RX]) : rx_slot) + 1, onu, ERR_NONE, rx_want);
    ecc_offset += 16;
  endtask

  // SINGLE AND DOUBLE FLIPS
  // Each flip is read by fragments, counted and repaired, in the key RAM
  // columns, the check columns and the broadcast flops of both halves.
  task automatic ecc_flips();
    int positions[8] = '{10, 77, 130, 143, 4, 9, 128, 131};
    longint unsigned f;
    int row;
    int count_then;
    code_t clean;
    scrub(0);
    f = 2000;
    frames(f);
    ecc_offset = 0;
    keyed_onu(30, 20);
    drain();
    row = row_of(30, 0);
    for (int k = 0; k < 6; k++) begin
      clean = stored_row(row);
      count_then = row_corrected[row];
      if (k < 4) begin
        flip(row, positions[k]);
      end else begin
        // one flip in each half
        flip(row, positions[2*k-4]);
        flip(row, positions[2*k-3]);
      end
      traffic(30, f, ERR_NONE, ERR_NONE);
      drain();
      wait_cycles(8);
      check(stored_row(row) == clean, $sformatf("row %0d not repaired after flip set %0d", row, k));
      check(row_corrected[row] - count_then >= 1 && row_corrected[row] - count_then <= 2, $sformatf(
            "row %0d: %0d corrected events for two reads", row, row_corrected[row] - count_then));
    end

    // broadcast rows, both halves
    row = row_of(BCAST, int'(context_m[BCAST].active[0]));
    for (int k = 0; k < 2; k++) begin
      clean = stored_row(row);
      flip(row, k == 0 ? 3 : 140);
      frag(0, PID_BCAST, f, ecc_offset, 16, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
      ecc_offset += 16;
      drain();
      wait_cycles(8);
      check(stored_row(row) == clean, $sformatf("broadcast row %0d not repaired", row));
    end
  endtask

  // A poisoned active slot is refused as in use and recovered by a switch.
  task automatic ecc_poisoning();
    longint unsigned f;
    int row;
    int count_then;
    f = 2010;
    frames(f);
    keyed_onu(31, 22);
    keyed_onu(32, 22);
    drain();

    // two flips in half 0 of the key columns
    row = row_of(31, 0);
    count_then = uncorrectable_events;
    flip(row, 20);
    flip(row, 22);
    traffic(31, f, ERR_KEY, ERR_KEY);
    traffic(31, f, ERR_KEY, ERR_KEY);
    drain();
    check(
        uncorrectable_events - count_then == 1, $sformatf(
        "ONU 31: %0d uncorrectable events for one poisoned slot", uncorrectable_events - count_then
        ));
    check(model_poisoned(31, 0) && store_poisoned(31, 0) && !store_valid(31, 0),
          "ONU 31 slot A not poisoned");
    load(31, 0, RES_KEY_IN_USE, 0, 23);
    announce(31, 0, f + 10, 1, RES_SW_ACTIVE);

    // recovery: load slot B and switch to it
    load(31, 1, RES_OK, 0, 23);
    announce(31, 1, f + 2, 0, RES_OK);
    frames(f + 2);
    traffic(31, f + 2, ERR_NONE, ERR_NONE, 1);
    frames(f + 4);
    drain();
    load(31, 0, RES_OK, 0, 24);

    // two flips in half 1 of the check columns, with US dropping key errors
    rx_policy[ERR_KEY] = 1'b1;
    row = row_of(32, 0);
    flip(row, 129);
    flip(row, 131);
    traffic(32, f + 4, ERR_KEY, ERR_KEY);
    drain();
    rx_policy[ERR_KEY] = 1'b0;
    load(32, 0, RES_KEY_IN_USE, 0, 23);

    // two flips in different halves are corrected
    row = row_of(31, 1);
    flip(row, 100);
    flip(row, 101);
    traffic(31, f + 4, ERR_NONE, ERR_NONE);
    drain();
    wait_cycles(8);
    check(outcome(stored_flips_m[row]) == ECC_CLEAN, "ONU 31 slot B not repaired");

    // broadcast slot B, two flips in half 1
    load(0, 1, ANY, 1, 25);
    row = row_of(BCAST, 1);
    flip(row, 1);
    flip(row, 3);
    scrub(1, 1);
    wait_event(row, 1, ECC_SRC_SCRUB, 5000, "broadcast slot B");
    scrub(0);
    check(poisoned_m[BCAST][1] && store_poisoned(BCAST, 1), "broadcast B not poisoned");
    announce(0, 1, f + 20, 1, RES_SW_EMPTY, 1);
  endtask

  // A poisoned switch target is reloaded before F and carries the switch.
  task automatic ecc_poisoned_target();
    longint unsigned f;
    int row;
    f = 2030;
    frames(f);
    keyed_onu(33, 26);
    keyed_onu(34, 26);
    load(33, 1, RES_OK, 0, 26);
    load(34, 1, RES_OK, 0, 26);
    announce(33, 1, f + 5, 1, RES_OK);
    drain();
    load(33, 1, RES_KEY_PENDING, 0, 27);

    row = row_of(33, 1);
    flip(row, 60);
    flip(row, 62);
    row = row_of(34, 1);
    flip(row, 61);
    flip(row, 63);
    scrub(1, 1);
    wait_event(row_of(33, 1), 1, ECC_SRC_SCRUB, 5000, "ONU 33 slot B");
    wait_event(row_of(34, 1), 1, ECC_SRC_SCRUB, 5000, "ONU 34 slot B");
    scrub(0);
    announce(34, 1, f + 5, 1, RES_SW_EMPTY);
    load(33, 1, RES_OK, 0, 28);
    frames(f + 5);
    traffic(33, f + 5, ERR_NONE, ERR_NONE, 1);
    drain();
    check(model_active(33, 0) && model_active(33, 1), "ONU 33 did not switch to slot B");
  endtask

  // A load that follows a corrected scrub read of its row cancels the repair,
  // so the flip injected into the new row stays until it is read. The load
  // enters right behind the scrub read, while the repair waits behind full
  // lanes, and three cycles behind the scrub read, so that the repair is
  // requested as the load reaches its check.
  task automatic ecc_repair_race();
    longint unsigned f;
    int row;
    int count_then;
    f = 2040;
    frames(f);
    drain();
    for (int variant = 0; variant < 3; variant++) begin
      keyed_onu(35 + variant, 29);
      load(35 + variant, 1, RES_OK, 0, 29);
      drain();
      row = row_of(35 + variant, 1);
      flip(row, 70 + variant);
      arm(40 + variant, 0, 1, 0);
      count_then = repair_writes;
      scrub(1, 1);
      do begin
        @(posedge clk);
      end while (!(dut.merge_scrub && int'(dut.scrub_row) == row));
      if (variant == 0) begin
        fork
          load(35, 1, RES_OK, 0, 30);
          begin
            @(negedge clk);
            scrub_cfg.enable = 1'b0;
          end
        join
      end else if (variant == 2) begin
        @(negedge clk);
        scrub_cfg.enable = 1'b0;
        @(negedge clk);
        load(37, 1, RES_OK, 0, 30);
      end else begin
        @(negedge clk);
        scrub_cfg.enable = 1'b0;
        rx_full_rate = 1;
        for (int k = 0; k < 12; k++) begin
          frag(0, PID_CLEAR, f, 8 * k, 8, 0, 0);
          frag(1, PID_CLEAR, f, 8 * k, 8, 0, 3);
        end
        repeat (3) @(negedge clk);
        load(36, 1, RES_OK, 0, 30);
      end
      drain();
      rx_full_rate = 0;
      check(repair_writes == count_then, $sformatf(
            "variant %0d: the repair was not cancelled", variant));
      check(outcome(stored_flips_m[row]) == ECC_CORRECTED, $sformatf(
            "variant %0d: injected flip lost", variant));
      scrub(1, 1);
      wait_event(row, 0, ECC_SRC_SCRUB, 5000, "injected flip");
      scrub(0);
      drain();
      wait_cycles(8);
      check(outcome(stored_flips_m[row]) == ECC_CLEAN, "injected flip not repaired");
    end
  endtask

  // A repair that finds its row clean writes nothing, and one that finds a
  // second flip in the half poisons the slot. The repair waits behind full
  // lanes while the row changes under it.
  task automatic ecc_repair_outcomes();
    longint unsigned f;
    int row;
    int count_then;
    f = 2045;
    frames(f);
    keyed_onu(38, 29);
    keyed_onu(39, 29);
    drain();
    for (int onu = 38; onu < 40; onu++) begin
      row = row_of(onu, 0);
      flip(row, 10);
      rx_full_rate = 1;
      for (int k = 0; k < 40; k++) begin
        if (k == 2) begin
          frag(0, pid_of(onu), f, 0, 16, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
        end
        frag(0, PID_CLEAR, f, 8 * k, 8, 0, 0);
        frag(1, PID_CLEAR, f, 8 * k, 8, 0, 3);
      end
      count_then = repair_writes;
      wait_event(row, 0, ECC_SRC_FRAG, 200, "read ahead of the repair");
      check(dut.u_scrub.state_q == 2'd2, "repair not waiting");
      flip(row, onu == 38 ? 12 : 10);
      drain();
      rx_full_rate = 0;
      wait_cycles(16);
      check(repair_writes == count_then, $sformatf("ONU %0d: repair wrote its row", onu));
      if (onu == 38) begin
        check(model_poisoned(38, 0) && store_poisoned(38, 0),
              "repair of an uncorrectable row did not poison the slot");
      end else begin
        check(model_valid(39, 0) && outcome(stored_flips_m[row]) == ECC_CLEAN,
              "repair of a clean row changed the slot");
      end
    end
  endtask

  // Key loads into idle lanes with a scrub read due every cycle. Every
  // load's key must be used by the fragments behind it.
  task automatic ecc_load_bubbles();
    longint unsigned f;
    int count_then;
    f = 2050;
    frames(f);
    drain();
    count_then = uncorrectable_events;
    scrub(1, 1);
    for (int onu = 40; onu < 60; onu++) begin
      insert(pid_of(onu), onu, 0, 1);
      load(onu, 0, RES_OK, 0, 31);
      traffic(onu, f, ERR_NONE, ERR_NONE);
    end
    drain();
    scrub(0);
    check(uncorrectable_events == count_then, "uncorrectable reads behind key loads");
  endtask

  // Repairs of rows that fragments read, back to back with fragments of
  // other slots, must poison nothing.
  task automatic ecc_repairs_under_traffic();
    longint unsigned f;
    int count_then;
    int passes_then;
    f = 2060;
    frames(f);
    drain();
    count_then = uncorrectable_events;
    reset_waits();
    scrub(1, 1);
    for (int round = 0; round < 6; round++) begin
      for (int onu = 40; onu < 50; onu++) begin
        if (outcome(stored_flips_m[row_of(onu, 0)]) == ECC_CLEAN) begin
          flip(row_of(onu, 0), $urandom_range(ECC_CODE_W - 1));
        end
      end
      for (int k = 0; k < 40; k++) begin
        traffic(40 + $urandom_range(19), f, ERR_NONE, ERR_NONE);
        frag(0, PID_CLEAR, f, 8 * k, 8, 0, 0, ERR_NONE, ERR_NONE, ACT_CLEAR);
      end
      drain();
    end
    passes_then = scrub_passes;
    while (scrub_passes < passes_then + 2) @(negedge clk);
    scrub(0);
    check(uncorrectable_events == count_then, "false poisoning under repairs");
    for (int onu = 40; onu < 50; onu++) begin
      check(outcome(stored_flips_m[row_of(onu, 0)]) == ECC_CLEAN, $sformatf(
            "ONU %0d: flip left after two passes", onu));
    end
    $display("repairs under traffic: %0d repairs, merge waits DS %0d US %0d, maintenance %0d",
             repair_writes, wait_max[0], wait_max[1], maintenance_wait_max);
  endtask

  // SCRUB PASSES
  // With idle lanes a pass of 258 rows takes 258 N cycles for N of 7 and up.
  // A scrub read holds the repair slot until it has been checked, 7 cycles,
  // so a smaller N gives 7 cycles a row.
  task automatic ecc_scrub_timing();
    int intervals[3] = '{1, 9, 20};
    int first;
    int passes;
    longint unsigned length;
    int expected;
    drain();
    foreach (intervals[i]) begin
      scrub(1, intervals[i]);
      scrub_log.delete();
      passes = scrub_passes;
      // skip the pass under way, then time two whole ones
      while (scrub_passes < passes + 3) @(negedge clk);
      first = 0;
      while (first < scrub_log.size() && scrub_log[first].row != 0) first++;
      expected = 258 * (intervals[i] < 7 ? 7 : intervals[i]);
      check(full_pass(first) && full_pass(first + 258), $sformatf(
            "scrub interval %0d: takes out of row order", intervals[i]));
      if (full_pass(first) && full_pass(first + 258)) begin
        length = scrub_log[first+258].cycle - scrub_log[first].cycle;
        $display("scrub interval %0d: pass of 258 reads in %0d cycles", intervals[i], length);
        check(length == expected, $sformatf(
              "scrub interval %0d: pass of %0d cycles, expected %0d", intervals[i], length, expected
              ));
      end
    end
    scrub(0);
  endtask

  // A zeroize while a repair waits behind full lanes drops it, and the next
  // pass starts at row 0 once the sweep has ended.
  task automatic ecc_zeroize_in_pass();
    int row;
    int count_then;
    int reads;
    int passes;
    longint unsigned f;
    f = 2070;
    frames(f);
    drain();
    scrub(1, 1);
    while (dut.scrub_row < 100) @(negedge clk);
    row = int'(dut.scrub_row) + 3;
    while (!valid_m[row/2][row%2]) row++;
    flip(row, 5);
    do begin
      @(posedge clk);
    end while (!(dut.merge_scrub && int'(dut.scrub_row) == row));
    @(negedge clk);
    rx_full_rate = 1;
    for (int k = 0; k < 12; k++) begin
      frag(0, PID_CLEAR, f, 8 * k, 8, 0, 0);
      frag(1, PID_CLEAR, f, 8 * k, 8, 0, 3);
    end
    repeat (4) @(negedge clk);
    count_then = repair_writes;
    fork
      command(CMD_ZEROIZE, RES_OK);
      begin
        bit pending;
        pending = 0;
        while (!zeroizing) begin
          pending |= dut.u_scrub.state_q == 2'd2;
          @(negedge clk);
        end
        check(pending, "no repair was pending before the zeroize");
        check(!dut.repair_valid && !dut.scrub_valid, "scrubber active in the sweep");
        reads = scrub_reads;
        while (zeroizing) @(negedge clk);
        check(scrub_reads == reads, "scrub reads during the sweep");
        scrub_log.delete();
        passes = scrub_passes;
        while (scrub_passes == passes) @(negedge clk);
        check(full_pass(0), $sformatf(
              "first pass after the sweep: %0d takes from row %0d",
              scrub_log.size(),
              scrub_log.size() ? scrub_log[0].row : -1
              ));
      end
    join
    drain();
    rx_full_rate = 0;
    scrub(0);
    check(repair_writes == count_then, "a repair was written after the zeroize");
    check(outcome(stored_flips_m[row]) == ECC_CLEAN, "sweep left a flip");
  endtask

  // Injection on a key load: one flip, one flip named twice, a position past
  // the row, a double flip, a refused load that stays armed and a zeroize
  // that disarms.
  task automatic ecc_injection();
    longint unsigned f;
    int row;
    int dones;
    f = 2080;
    frames(f);
    keyed_onu(61, 32);
    keyed_onu(62, 32);
    keyed_onu(63, 32);
    keyed_onu(64, 32);
    drain();
    dones = inject_dones;

    arm(5, 0, 1, 0);
    load(61, 1, RES_OK, 0, 33);
    announce(61, 1, f + 2, 0, RES_OK);
    arm(7, 7, 1, 1);
    load(62, 1, RES_OK, 0, 33);
    announce(62, 1, f + 2, 0, RES_OK);
    arm(200, 201, 1, 1);
    load(63, 1, RES_OK, 0, 33);
    announce(63, 1, f + 2, 0, RES_OK);
    arm(2, 4, 1, 1);
    load(64, 1, RES_OK, 0, 33);
    announce(64, 1, f + 2, 0, RES_OK);
    check(inject_dones - dones == 4, $sformatf(
          "%0d injections done for 4 loads", inject_dones - dones));
    check(outcome(stored_flips_m[row_of(61, 1)]) == ECC_CORRECTED && outcome(
          stored_flips_m[row_of(62, 1)]) == ECC_CORRECTED && outcome(stored_flips_m[row_of(63, 1)]
          ) == ECC_CLEAN && outcome(stored_flips_m[row_of(64, 1)]) == ECC_UNCORRECTABLE,
          "injected rows");
    frames(f + 2);
    traffic(61, f + 2, ERR_NONE, ERR_NONE, 1);
    traffic(62, f + 2, ERR_NONE, ERR_NONE, 1);
    traffic(63, f + 2, ERR_NONE, ERR_NONE, 1);
    traffic(64, f + 2, ERR_KEY, ERR_KEY, 1);
    drain();

    arm(9, 0, 1, 0);
    load(61, 1, RES_KEY_IN_USE, 0, 34);
    check(inject.armed, "a refused load disarmed the injection");
    dones = inject_dones;
    command(CMD_ZEROIZE, RES_OK);
    check(inject_dones == dones, "the port used the injection on a zeroize");
    check(zeroize_cycles <= int'(2 * CFG.onus) + ZEROIZE_SLACK, $sformatf(
          "zeroize answered %0d cycles after it was taken", zeroize_cycles));
    rearm_after_zeroize();
  endtask

  // A setting written 1 to 4 cycles after a zeroize is issued, while the
  // zeroize is still on its way to the key store, stays armed for the next load.
  task automatic rearm_after_zeroize();
    int dones;
    for (int delay = 1; delay <= 4; delay++) begin
      arm(9, 0, 1, 0);
      dones = inject_dones;
      fork
        command(CMD_ZEROIZE, RES_OK);
        begin
          wait (cmd_valid);
          repeat (delay) @(negedge clk);
          inject.armed = 1'b1;
          inject.pos_a = ECC_POS_W'(20 + delay);
          inject.flip  = 2'b01;
        end
      join
      check(inject.armed && inject_dones == dones, $sformatf(
            "setting written in cycle %0d of the zeroize dropped", delay));
      dones = inject_dones;
      load(61, 0, RES_OK, 0, 40 + delay);
      check(!inject.armed && inject_dones == dones + 1, $sformatf(
            "load after the zeroize, setting of cycle %0d: not injected", delay));
      frames(2090 + 2 * delay);
      frag(TX, pid_of(61), 2090 + 2 * delay, 0, 16, 0, 61, ERR_NONE, ERR_NONE, ACT_CRYPT);
      wait_event(row_of(61, 0), 0, ECC_SRC_FRAG, 40, $sformatf(
                 "read of the load after the zeroize, setting of cycle %0d", delay));
      drain();
    end
    command(CMD_ZEROIZE, RES_OK);
  endtask

  // ZEROIZE BEHIND A KEYED FRAGMENT
  // Two 8-byte fragments of the context two cycles apart on one lane and a
  // zeroize merged among them, for each direction and command delay. The
  // fragment just ahead of the zeroize makes its mark update in the first
  // cycle of the key sweep.
  task automatic zeroize_among_fragments(int onu, int pid, longint unsigned f, int generation);
    bit gap_seen[2][int];
    command(CMD_ZEROIZE, RES_OK);
    rx_full_rate = 1;
    for (int d = 0; d < 2; d++) begin
      for (int delay = 0; delay < 6; delay++) begin
        load(onu, 0, RES_OK, 0, generation);
        frames(f);
        drain();
        pop_cycles[0].delete();
        pop_cycles[1].delete();
        fork
          begin
            frag(d, pid, f, 0, 8, d == RX ? 1 : 0, onu);
            frag(d, pid, f, 16, 8, d == RX ? 1 : 0, onu);
          end
          begin
            repeat (delay) @(negedge clk);
            command(CMD_ZEROIZE, RES_OK);
          end
        join
        drain();
        foreach (pop_cycles[d][i]) begin
          gap_seen[d][int'(zeroize_taken) - int'(pop_cycles[d][i])] = 1;
        end
        f += 2;
      end
      check(gap_seen[d].exists(1) && gap_seen[d].exists(-1), $sformatf(
            "%s: no zeroize merged right behind and right ahead of a fragment", dir_name(d)));
    end
    rx_full_rate = 0;
  endtask

  // MERGE WAIT BOUND
  // Traffic at the contract's rates on both lanes, fragments that keep
  // finding single flips, and the scrubber at interval 1. A key load is
  // merged now and then. The waits are measured from the cycle an op could
  // first leave its queue.
  task automatic ecc_merge_waits();
    longint unsigned f;
    int delay_then;
    f = 2090;
    frames(f);
    for (int onu = 70; onu < 78; onu++) begin
      insert(pid_of(onu), onu, 0, 1);
      load(onu, 0, RES_OK, 0, 35);
    end
    drain();
    ecc_offset = 0;
    reset_waits();
    delay_then = decision_delay_max;
    decision_delay_max = 0;
    scrub(1, 1);
    for (int k = 0; k < 400; k++) begin
      if (k % 8 == 0 && outcome(stored_flips_m[row_of(70+(k/8)%8, 0)]) == ECC_CLEAN) begin
        flip(row_of(70 + (k / 8) % 8, 0), $urandom_range(ECC_CODE_W - 1));
      end
      traffic(70 + $urandom_range(7), f, ERR_NONE, ERR_NONE);
      frag(0, PID_CLEAR, f, 8 * k, 8, 0, 0, ERR_NONE, ERR_NONE, ACT_CLEAR);
      if (k % 50 == 25) begin
        load(78 + k / 50, 0, RES_OK, 0, 36);
      end
      while (plan[0].size() > 2) @(negedge clk);
    end
    drain();
    scrub(0);
    $display("merge waits at the contract's rates: DS %0d, US %0d, scrub read or repair %0d",
             wait_max[0], wait_max[1], maintenance_wait_max);
    $display("decisions at the contract's rates: at most %0d cycles after the push",
             decision_delay_max);
    check(decision_delay_max <= CONTRACT_DECISION_DELAY, $sformatf(
          "decision %0d cycles after the push at the contract's rates", decision_delay_max));
    decision_delay_max = max(decision_delay_max, delay_then);
    check(wait_max[TX] <= 5 && wait_max[RX] <= 2, $sformatf(
          "merge wait transmit %0d receive %0d, bound 5 and 2", wait_max[TX], wait_max[RX]));
    check(maintenance_wait_max <= 64, $sformatf(
          "scrub read or repair waited %0d cycles", maintenance_wait_max));
  endtask

  // BROADCAST REKEYS
  // Three switches of the broadcast context in a row. DS takes by its
  // fragments and US only by its frame count before the next command, which
  // must leave every load and announcement free to go ahead. On the OLT the
  // DS fragments take the active slot, on the ONU they name it.
  task automatic broadcast_rekeys(longint unsigned first_frame);
    longint unsigned f;
    int target;
    f = first_frame;
    frames(f);
    drain();
    for (int round = 0; round < 3; round++) begin
      target = 1 - int'(context_m[BCAST].active[0]);
      load(0, 1'(target), RES_OK, 1, 40 + round);
      announce(round, 1'(target), f + 2, 1, RES_OK, 1);
      frames(f + 2);
      if (TX == int'(DIR_DS)) begin
        frag(0, PID_BCAST, f + 2, 0, 32, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
      end else begin
        frag(0, PID_BCAST, f + 2, 0, 32, target + 1, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
        frag(0, PID_BCAST, f + 2, 32, 16, 2 - target, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
      end
      frag(1, PID_BCAST, f + 2, 0, 16, target + 1, 0, ERR_NONE, ERR_BURST, ANY);
      frames(f + 4);
      drain();
      f += 4;
    end
    // the US half of the last switch is taken by the next command
    load(0, 1 - target, RES_OK, 1, 43);
    check(context_m[BCAST].active[0] == 1'(target) && context_m[BCAST].active[1] == 1'(target),
          $sformatf("%s broadcast context not on slot %0d after three rekeys", BUILD, target));
  endtask

  // ONU BUILD
  // Port IDs of the ONU's own context and of the broadcast context.
  localparam int PID_OWN = 'h0301;
  localparam int PID_OWN_CLEAR = 'h0302;

  // Only ONU 0 and the broadcast bit address a context.
  task automatic onu_provision();
    insert(PID_OWN, 0, 0, 1);
    insert(PID_OWN_CLEAR, 0, 0, 0);
    insert(PID_BCAST, 0, 1, 1);
    command(CMD_CLS_READ, RES_CLS_MISSING, 0, 0, 0, 0, 1, PID_ONU1);
    command(CMD_CLS_READ, RES_OK, 0, 0, 0, 0, 1, PID_OWN);
    load(0, 0);
    load(9, 0, RES_OK, 1);
    announce(5, 0, 10, 1, RES_SW_ACTIVE, 1);
  endtask

  // US transmits under the active slot whatever key index the builder gave,
  // and drops every faulty fragment. DS receives by key index and flags or
  // drops by the policy.
  task automatic onu_roles();
    frames(10);
    frag(1, PID_OWN, 10, 0, 64, 3, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(1, PID_OWN_CLEAR, 10, 64, 16, 2, 0, ERR_NONE, ERR_NONE, ACT_CLEAR);
    frag(1, PID_BCAST, 10, 80, 16, 1, 0, ERR_NONE, ERR_BURST, ACT_DROP);
    frag(1, PID_OWN, 10, 96, 16, 0, 1, ERR_NONE, ERR_BURST, ACT_DROP);
    frag(1, PID_UNKNOWN, 10, 112, 16, 0, 0, ERR_NONE, ERR_PORT_ID, ACT_DROP);
    frag(1, PID_OWN, 10, 128, 16, 0, 0, ERR_HEADER, ERR_HEADER, ACT_DROP);
    frag(1, PID_OWN, 10, 16, 16, 0, 0, ERR_NONE, ERR_REUSE, ACT_DROP);
    frag(0, PID_OWN, 10, 0, 64, 1, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(0, PID_OWN, 10, 64, 16, 2, 0, ERR_NONE, ERR_KEY, ACT_CLEAR);
    frag(0, PID_OWN, 10, 64, 16, 0, 0, ERR_NONE, ERR_KEY, ACT_CLEAR);
    frag(0, PID_OWN, 10, 64, 16, 3, 0, ERR_NONE, ERR_KEY, ACT_CLEAR);
    frag(0, PID_OWN_CLEAR, 10, 0, 16, 0, 0, ERR_NONE, ERR_NONE, ACT_CLEAR);
    frag(0, PID_BCAST, 10, 0, 64, 1, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(0, PID_BCAST, 10, 64, 16, 2, 0, ERR_NONE, ERR_KEY, ACT_CLEAR);
    frag(0, PID_UNKNOWN, 10, 0, 16, 1, 0, ERR_NONE, ERR_PORT_ID, ACT_DROP);
    frag(0, PID_OWN, 10, 8, 16, 1, 0, ERR_NONE, ERR_REUSE, ACT_CLEAR);
    frag(0, PID_OWN, 10, 8, 16, 1, 0, ERR_FRAME, ERR_FRAME, ACT_DROP);
    drain();
  endtask

  // US takes the switch by its own fragment and retires slot A's fresh bit;
  // DS keeps accepting slot A inside the grace window, which the DS count
  // holds open for loads and announcements.
  task automatic onu_switch_and_grace();
    load(0, 1, RES_OK, 0, 1);
    announce(0, 1, 20, 2, RES_OK);
    frames(15);
    frag(1, PID_OWN, 15, 0, 16, 2, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(0, PID_OWN, 15, 0, 16, 2, 0, ERR_NONE, ERR_KEY, ACT_CLEAR);
    frames(20);
    frag(1, PID_OWN, 20, 0, 16, 1, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(0, PID_OWN, 20, 0, 16, 2, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(0, PID_OWN, 20, 16, 16, 1, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    drain();
    load(0, 0, RES_KEY_GRACE);
    announce(0, 0, 40, 1, RES_SW_GRACE);
    frames(22);
    frag(0, PID_OWN, 22, 0, 16, 1, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frames(23);
    frag(0, PID_OWN, 23, 0, 16, 1, 0, ERR_NONE, ERR_KEY, ACT_CLEAR);
    frag(0, PID_OWN, 23, 0, 16, 2, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(1, PID_OWN, 23, 0, 16, 1, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    drain();
    announce(0, 0, 40, 1, RES_SW_STALE);
    load(0, 0, RES_OK, 0, 2);
    announce(0, 0, 30, 1, RES_OK);
    frames(30);
    frag(1, PID_OWN, 30, 0, 16, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(0, PID_OWN, 30, 0, 16, 1, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frames(32);
    drain();
  endtask

  // The transmit lane offers an op in every cycle, burst marks and one-beat
  // fragments alternating, while receive fragments arrive at the line's
  // rate. No receive op may wait behind a transmit op, and with no command
  // in the way none waits at all.
  task automatic receive_first(longint unsigned f, int ops, bit with_loads);
    int held_then;
    held_then = transmit_held;
    frames(f);
    drain();
    reset_waits();
    scrub(0);
    tx_every_cycle = 1;
    fork
      for (int k = 0; k < 2 * ops; k++) begin
        if (k % 2 == 0) begin
          mark(TX, f, 1, (TX == int'(DIR_US)) ? OP_BURST : OP_FRAME);
        end else begin
          frag(TX, clear_pid(), f, 8 * k, 8, 0, own_onu(), ERR_NONE, ERR_NONE, ACT_CLEAR);
        end
        while (plan[TX].size() > 2) @(negedge clk);
      end
      for (int k = 0; k < ops / 4; k++) begin
        frag(RX, clear_pid(), f, 8 * k, 8, 0, own_onu(), ERR_NONE, ERR_NONE, ACT_CLEAR);
        while (plan[RX].size() > 1) @(negedge clk);
      end
      if (with_loads) begin
        repeat (40) @(negedge clk);
        load(own_onu(), 1'(1 - int'(context_m[own_onu()].active[TX])), ANY, 0, 50);
      end
    join
    drain();
    tx_every_cycle = 0;
    $display("%s receive first%s: transmit held %0d times, merge waits transmit %0d receive %0d",
             BUILD, with_loads ? " with a key load" : "", transmit_held - held_then, wait_max[TX],
             wait_max[RX]);
    check(transmit_held - held_then >= ops / 8, $sformatf(
          "%s: transmit op waited behind receive only %0d times", BUILD, transmit_held - held_then
          ));
    check(wait_max[RX] <= (with_loads ? 2 : 0), $sformatf(
          "%s: receive op waited %0d cycles behind a busy transmit lane", BUILD, wait_max[RX]));
  endtask

  // A clear port ID of the build and its ONU
  function automatic int own_onu();
    return CFG.role == ROLE_ONU ? 0 : 3;
  endfunction

  function automatic int clear_pid();
    return CFG.role == ROLE_ONU ? PID_OWN_CLEAR : PID_CLEAR;
  endfunction

  // Merge waits at the contract's rates with burst marks on the transmit
  // lane, repairs forced by flips in every row and a key load now and then.
  task automatic onu_merge_waits();
    longint unsigned f;
    int delay_then;
    int rows[4] = '{0, 1, 256, 257};
    int tx_offset;
    f = 70;
    frames(f);
    drain();
    reset_waits();
    delay_then = decision_delay_max;
    decision_delay_max = 0;
    scrub(1, 1);
    ecc_offset = 0;
    tx_offset  = 0;
    for (int k = 0; k < 300; k++) begin
      if (k % 10 == 0 && outcome(stored_flips_m[rows[(k/10)%4]]) == ECC_CLEAN) begin
        flip(rows[(k/10)%4], $urandom_range(ECC_CODE_W - 1));
      end
      mark(TX, f, 1, OP_BURST);
      for (int j = 0; j < 2; j++) begin
        frag(TX, PID_OWN, f, tx_offset, 8, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
        tx_offset += 8;
      end
      frag(RX, (k % 2) ? PID_OWN : PID_BCAST, f, ecc_offset, 8,
           int'(context_m[(k%2)?0 : BCAST].active[RX]) + 1, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
      ecc_offset += 8;
      if (k % 60 == 30) begin
        load(0, 1'(1 - int'(context_m[0].active[TX])), RES_OK, 0, 60 + k);
      end
      while (plan[TX].size() > 3 || plan[RX].size() > 1) @(negedge clk);
    end
    drain();
    scrub(0);
    $display(
        "%s merge waits at the contract's rates: transmit %0d, receive %0d, scrub read or repair %0d",
        BUILD, wait_max[TX], wait_max[RX], maintenance_wait_max);
    $display("%s decisions at the contract's rates: at most %0d cycles after the push", BUILD,
             decision_delay_max);
    check(decision_delay_max <= CONTRACT_DECISION_DELAY, $sformatf(
          "decision %0d cycles after the push at the contract's rates", decision_delay_max));
    decision_delay_max = max(decision_delay_max, delay_then);
    check(wait_max[TX] <= 5 && wait_max[RX] <= 2, $sformatf(
          "merge wait transmit %0d receive %0d, bound 5 and 2", wait_max[TX], wait_max[RX]));
  endtask

  // The scrubber walks the four rows of the build, and single flips in each
  // are corrected on use and repaired.
  task automatic onu_scrub_and_rows();
    int rows[4] = '{0, 1, 256, 257};
    int first;
    int passes;
    longint unsigned f;
    f = 80;
    frames(f);
    drain();
    foreach (rows[i]) begin
      flip(rows[i], 7 + 37 * i);
    end
    scrub_log.delete();
    passes = scrub_passes;
    scrub(1, 1);
    while (scrub_passes < passes + 3) @(negedge clk);
    scrub(0);
    drain();
    wait_cycles(8);
    first = 0;
    while (first < scrub_log.size() && scrub_log[first].row != 0) first++;
    check(full_pass(first) && full_pass(first + PASS_ROWS), $sformatf(
          "scrub takes not in the order 0, 1, 256, 257: %0d takes from row %0d",
          scrub_log.size(),
          scrub_log.size() ? scrub_log[0].row : -1
          ));
    foreach (rows[i]) begin
      check(outcome(stored_flips_m[rows[i]]) == ECC_CLEAN, $sformatf(
            "row %0d not repaired by the scrubber", rows[i]));
    end
    frag(1, PID_OWN, f, 0, 16, 0, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(0, PID_OWN, f, 0, 16, int'(context_m[0].active[RX]) + 1, 0, ERR_NONE, ERR_NONE, ACT_CRYPT);
    frag(0, PID_BCAST, f, 0, 16, int'(context_m[BCAST].active[RX]) + 1, 0, ERR_NONE, ERR_NONE,
         ACT_CRYPT);
    drain();
  endtask

  // Loads and reads touched exactly the rows the model gives the build.
  task automatic check_rows_used();
    int want[$];
    want = '{row_of(0, 0), row_of(0, 1), row_of(BCAST, 0), row_of(BCAST, 1)};
    foreach (want[i]) begin
      check(rows_used.exists(want[i]), $sformatf("key row %0d never used", want[i]));
    end
    foreach (rows_used[row]) begin
      bit known;
      known = 0;
      foreach (want[i]) known |= (row == want[i]);
      check(known, $sformatf("key row %0d used, the build has no such row", row));
    end
  endtask

  // MAIN
  initial begin
    passed = 0;
    failed = 0;
    done_o = 0;
    cycle = 0;
    decisions_seen = 0;
    decision_delay_max = 0;
    record_next[0] = '0;
    record_next[1] = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    want_result = ANY;
    zeroizing_m = 0;
    rx_full_rate = 0;
    tx_every_cycle = 0;
    transmit_held = 0;
    move_watch = 0;
    corrected_events = 0;
    uncorrectable_events = 0;
    repair_writes = 0;
    scrub_passes = 0;
    scrub_reads = 0;
    inject_dones = 0;
    row_corrected = '{default: 0};
    reset_waits();
    count_valid_m = '{0, 0};
    clear_keys();
    scrub_cfg = '{enable: 1'b1, interval: SCRUB_INTERVAL_W'(SCRUB_INTERVAL_RESET)};
    inject = '0;
    rx_policy = '0;
    rx_policy[ERR_BURST] = 1'b1;
    rx_policy[ERR_FRAME] = 1'b1;
    rx_policy[ERR_REUSE] = 1'b0;
    // an ONU drops the fragments of other ONUs
    rx_policy[ERR_PORT_ID] = CFG.role == ROLE_ONU;
    @(posedge rst_n);
    begin
      automatic int waited = 0;
      while (!init_done && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      check(init_done, "initialization did not finish");
      check(waited >= int'(KEY_ROWS) && waited >= int'(CFG.cls_rows),
            "initialization ended before the sweep");
    end
    if (CFG.role == ROLE_OLT) begin
      provision();
      basic_fragments();
      reuse_and_carry();
      switch_and_grace();
      refusals();
      broadcast_lazy_take();
      zeroize();
      dark_contexts();
      forwarding_hazards();
      random_traffic(1500);
      busy_commands(3000);
      commands_under_load();
      broadcast_reuse();
      commands_at_full_rate();
      takes_then_restart();
      port_moves();
      ecc_flips();
      ecc_poisoning();
      ecc_poisoned_target();
      ecc_repair_race();
      ecc_repair_outcomes();
      ecc_load_bubbles();
      ecc_repairs_under_traffic();
      ecc_scrub_timing();
      ecc_zeroize_in_pass();
      ecc_injection();
      ecc_merge_waits();
      receive_first(2900, 120, 0);
      receive_first(2901, 120, 1);
      broadcast_rekeys(3000);
      zeroize_among_fragments(1, PID_ONU1, 3100, 50);
    end else begin
      onu_provision();
      onu_roles();
      onu_switch_and_grace();
      receive_first(40, 200, 0);
      receive_first(41, 200, 1);
      broadcast_rekeys(50);
      onu_merge_waits();
      onu_scrub_and_rows();
      check_rows_used();
      zeroize_among_fragments(0, PID_OWN, 3100, 50);
    end
    drain();
    check(rsp_queue.size() == 0, "responses missing");
    check(decisions_seen > (CFG.role == ROLE_OLT ? 1000 : 500), $sformatf(
          "only %0d decisions", decisions_seen));
    $display("%s: %0d decisions, at most %0d cycles after the push", BUILD, decisions_seen,
             decision_delay_max);
    done_o = 1;
  end

  assign passed_o = passed;
  assign failed_o = failed;

endmodule
