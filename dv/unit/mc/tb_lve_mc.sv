// Unit testbench of the management crypto unit, checked against the C model.
module tb_lve_mc_bench
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = LVE_CFG_SMOKE
) ();

  import "DPI-C" function void mc_ref_message_byte(
    input int index,
    input int value
  );
  import "DPI-C" function int mc_ref_cmac(
    input bit [127:0] key,
    input int length,
    output bit [127:0] tag
  );
  import "DPI-C" function void mc_ref_derive(
    input  bit [127:0] session,
    input  bit [127:0] block,
    output bit [127:0] key
  );
  import "DPI-C" function int mc_ref_spec_derive(
    input  bit [127:0] session,
    input  bit [127:0] block,
    output bit [127:0] key
  );
  import "DPI-C" function int mc_ref_mic(
    input bit [127:0] session,
    input int dir,
    input int length,
    output bit [63:0] mic
  );
  import "DPI-C" function int mc_ref_spec_mic(
    input bit [127:0] session,
    input int dir,
    input int length,
    output bit [63:0] mic
  );

  localparam int PERIOD = 4;
  localparam int ROWS = CFG.ports * CFG.onus;
  localparam int CODE_W = 144;
  localparam bit FLOP_STORE = ROWS * CODE_W <= 4096;
  localparam int MACRO_DEPTH = 256;
  localparam int MACRO_ROWS = (ROWS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ZERO_ADDR = MACRO_DEPTH - 1;  // zero row of every macro row
  localparam int REGS_CYCLES = 2;  // register block, CMD write to request
  localparam int LOAD_BOUND = 16 - REGS_CYCLES;
  localparam int DERIVE_BOUND = 60 - REGS_CYCLES;
  localparam int ZEROIZE_BOUND = CFG.onus + 8 - REGS_CYCLES;
  localparam int SCRUB_HOLD = 4;
  localparam int ABORT_BOUND = 2;
  localparam int SELFTEST_BOUND = 400;
  localparam int COMMAND_TIMEOUT = 4000;
  localparam int MAX_CYCLES = 4000000;
  localparam int MAX_REPORTS = 40;
  localparam int LENGTHS[8] = '{0, 1, 15, 16, 17, 48, 2047, 2048};

  typedef struct {
    bit                valid;
    bit                poisoned;
    logic [KEY_W-1:0]  key;
    logic [CODE_W-1:0] flips;
  } row_t;

  typedef enum int {
    READ_EMPTY,
    READ_POISONED,
    READ_GOOD
  } read_e;

  typedef struct {
    lve_sk_ev_t ev;
    bit         any_source;
    bit         optional;
  } expected_event_t;

  typedef struct {
    int         cycle;
    lve_sk_ev_t ev;
  } seen_event_t;

  // DUT
  logic                            clk;
  logic                            rst_n;
  logic                            req_valid;
  lve_mc_req_t                     req;
  logic                            rsp_valid;
  lve_mc_rsp_t                     rsp;
  logic                            busy;
  logic                            buf_locked;
  logic                            buf_req;
  logic                            buf_we;
  logic           [ BUF_ROW_W-1:0] buf_addr;
  logic           [BUF_DATA_W-1:0] buf_wdata;
  logic           [BUF_DATA_W-1:0] buf_rdata;
  lve_scrub_cfg_t                  scrub_cfg;
  logic                            ecc_valid;
  lve_sk_ev_t                      ecc;
  logic                            scrub_pass;
  logic                            selftest_done;
  logic                            selftest_fail;
  lve_mask_rand_t                  mask_rand;

  lve_mc_unit #(
      .CFG  (CFG),
      .req_t(lve_mc_req_t),
      .rsp_t(lve_mc_rsp_t)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .mask_rand_i    (mask_rand),
      .req_valid_i    (req_valid),
      .req_i          (req),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .busy_o         (busy),
      .buf_locked_o   (buf_locked),
      .buf_req_i      (buf_req),
      .buf_we_i       (buf_we),
      .buf_addr_i     (buf_addr),
      .buf_wdata_i    (buf_wdata),
      .buf_rdata_o    (buf_rdata),
      .scrub_cfg_i    (scrub_cfg),
      .ecc_valid_o    (ecc_valid),
      .ecc_o          (ecc),
      .scrub_pass_o   (scrub_pass),
      .selftest_done_o(selftest_done),
      .selftest_fail_o(selftest_fail)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // MASKS
  // A masked build takes new bits every cycle, or zero with +MASKS=zero. An unmasked build
  // leaves them unused and takes zero.
  bit zero_masks;

  initial begin
    string source;
    if (!$value$plusargs("MASKS=%s", source)) source = "random";
    if (source != "random" && source != "zero") begin
      $fatal(1, "+MASKS=%s is neither random nor zero", source);
    end
    zero_masks = source == "zero" || !CFG.masked;
    if (CFG.masked) $display("masked core, %s masks", source);
  end

  always @(posedge clk) begin
    logic [MASK_RAND_W-1:0] bits;
    for (int word = 0; word < (MASK_RAND_W + 31) / 32; word++) begin
      bits = (bits << 32) | MASK_RAND_W'($urandom());
    end
    mask_rand <= zero_masks ? '0 : lve_mask_rand_t'(bits);
  end

  // CHECKS
  int passed;
  int failed;
  int event_kinds[2][2];  // source, uncorrectable

  function automatic void fail(string what);
    failed++;
    if (failed <= MAX_REPORTS) $display("ERROR: %s", what);
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else fail(what);
  endfunction

  task automatic finish_run();
    $display("events: %0d corrected and %0d poisoned by commands, %0d and %0d by the scrub",
             event_kinds[0][0], event_kinds[0][1], event_kinds[1][0], event_kinds[1][1]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "management crypto unit test failed");
    $finish;
  endtask

  // MONITOR
  // Cycle c ends at a rising edge. The monitor samples the outputs of cycle c
  // at that edge, and the tasks below drive and sample at the falling edge
  // inside cycle c, so both see the same values.
  int          cycle;
  int          pass_count;
  int          last_pass;
  int          event_count;
  int          scrub_off_cycles;
  int          busy_cycles;
  bit          done_seen;
  seen_event_t seen_events      [$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (ecc_valid) begin
        seen_events.push_back('{cycle: cycle, ev: ecc});
        event_count++;
        event_kinds[ecc.src][ecc.uncorrectable]++;
        if (ecc.src == SK_SRC_SCRUB) begin
          check(scrub_off_cycles <= 8, $sformatf(
                "cycle %0d: scrub event on row %0d with the scrub disabled", cycle, ecc.row));
          check(busy_cycles <= SCRUB_HOLD + 1, $sformatf(
                "cycle %0d: scrub event on row %0d during a command", cycle, ecc.row));
        end
      end
      if (scrub_pass) begin
        pass_count++;
        last_pass = cycle;
        check(scrub_off_cycles <= 8, $sformatf(
              "cycle %0d: scrub pass with the scrub disabled", cycle));
        check(busy_cycles <= SCRUB_HOLD + 1, $sformatf(
              "cycle %0d: scrub pass during a command", cycle));
      end
      if (done_seen) begin
        if (!selftest_done) fail($sformatf("cycle %0d: selftest_done_o fell", cycle));
      end
      done_seen = done_seen || selftest_done;
    end
    scrub_off_cycles = scrub_cfg.enable ? 0 : scrub_off_cycles + 1;
    busy_cycles = busy ? busy_cycles + 1 : 0;
    cycle++;
  end

  initial begin
    #(longint'(PERIOD) * MAX_CYCLES);
    fail($sformatf("run did not end within %0d cycles", MAX_CYCLES));
    finish_run();
  end

  // SESSION ROWS
  row_t                  rows           [     ROWS];
  expected_event_t       expected_events[        $];
  logic            [7:0] buffer_image   [MSG_BYTES];

  function automatic int half_count(logic [CODE_W-1:0] flips, int half);
    int count = 0;
    for (int position = half; position < CODE_W; position += 2) count += int'(flips[position]);
    return count;
  endfunction

  function automatic void expect_event(int row, bit uncorrectable, logic [1:0] halves,
                                       lve_sk_src_e src, bit any_source, bit optional);
    expected_event_t entry;
    entry.ev.src = src;
    entry.ev.uncorrectable = uncorrectable;
    entry.ev.halves = halves;
    entry.ev.row = SK_ROW_W'(row);
    entry.any_source = any_source;
    entry.optional = optional;
    expected_events.push_back(entry);
  endfunction

  // A read of the row by a command or the scrub, as the specification gives it
  function automatic read_e model_read(int row, lve_sk_src_e src, bit any_source);
    int ones[2];
    logic [1:0] halves;
    if (!rows[row].valid) return READ_EMPTY;
    if (rows[row].poisoned) return READ_POISONED;
    ones[0] = half_count(rows[row].flips, 0);
    ones[1] = half_count(rows[row].flips, 1);
    halves  = {ones[1] != 0, ones[0] != 0};
    if (halves == 2'b00) return READ_GOOD;
    if (ones[0] >= 2 || ones[1] >= 2) begin
      rows[row].poisoned = 1'b1;
      expect_event(row, 1'b1, halves, src, any_source, 1'b0);
      return READ_POISONED;
    end
    rows[row].flips = '0;
    expect_event(row, 1'b0, halves, src, any_source, 1'b0);
    return READ_GOOD;
  endfunction

  // Match the events seen with those expected, in any order, after a few
  // cycles for late ones.
  task automatic check_events(string what);
    bit matched[];
    repeat (6) @(negedge clk);
    matched = new[expected_events.size()];
    foreach (seen_events[index]) begin
      automatic seen_event_t seen = seen_events[index];
      automatic bit found = 1'b0;
      foreach (expected_events[slot]) begin
        automatic expected_event_t entry = expected_events[slot];
        if (!found && !matched[slot] && entry.ev.row == seen.ev.row
            && entry.ev.uncorrectable == seen.ev.uncorrectable
            && entry.ev.halves == seen.ev.halves
            && (entry.any_source || entry.ev.src == seen.ev.src)) begin
          matched[slot] = 1'b1;
          found = 1'b1;
        end
      end
      check(found, $sformatf(
            "%s: unexpected event in cycle %0d: row %0d, %s, halves %b, uncorrectable %0b",
            what,
            seen.cycle,
            seen.ev.row,
            seen.ev.src.name(),
            seen.ev.halves,
            seen.ev.uncorrectable
            ));
    end
    foreach (expected_events[slot]) begin
      automatic expected_event_t entry = expected_events[slot];
      if (!entry.optional) begin
        check(matched[slot], $sformatf(
              "%s: missing event: row %0d, %s, halves %b, uncorrectable %0b",
              what,
              entry.ev.row,
              entry.any_source ? "any source" : entry.ev.src.name(),
              entry.ev.halves,
              entry.ev.uncorrectable
              ));
      end
    end
    seen_events.delete();
    expected_events.delete();
  endtask

  // BACKDOOR
  // Flips go onto clean rows only, so that no pending write-back of the scrub
  // can overwrite them.

  // The wrapper keeps the rows at the zero address of a macro row in flops, named here as in
  // the flop store's backdoor.
  localparam int SPARE_ROWS = ROWS / MACRO_DEPTH;

  if (!FLOP_STORE && SPARE_ROWS > 0) begin : g_spare_door
    task automatic flip_spare(int index, logic [CODE_W-1:0] mask);
      for (int spare = 0; spare < SPARE_ROWS; spare++) begin
        if (spare == index) begin
          dut.u_sk_store.u_ram.g_macros.g_spare.mem_q[spare] =
              dut.u_sk_store.u_ram.g_macros.g_spare.mem_q[spare] ^ mask;
        end
      end
    endtask
  end else begin : g_spare_door
    task automatic flip_spare(int index, logic [CODE_W-1:0] mask);
      $fatal(1, "no session row sits at the zero address of a macro row");
    endtask
  end

  if (FLOP_STORE) begin : g_door
    // Each row is named by a constant index, because Verilator refused now and then to store
    // into the flop array at an index known only at run time.
    task automatic flip(int row, logic [CODE_W-1:0] mask);
      for (int index = 0; index < ROWS; index++) begin
        if (index == row) begin
          dut.u_sk_store.u_ram.g_flops.mem_q[index] =
              dut.u_sk_store.u_ram.g_flops.mem_q[index] ^ mask;
        end
      end
    endtask
  end else begin : g_door
    // Every macro row has a process of its own, which names its row by a constant, because a
    // hierarchical name inside a generate loop makes Verilator fail. The store has at most four
    // macro rows.
    int                door_row;
    logic [CODE_W-1:0] door_mask;
    bit                door_taken;
    event              door_open;

`define LVE_TB_DOOR_ROW(ROW) \
    if (MACRO_ROWS > ROW) begin : g_row_``ROW \
      always @(door_open) begin \
        if (door_row / MACRO_DEPTH == ROW && door_row % MACRO_DEPTH != ZERO_ADDR) begin \
          `LVE_TB_DOOR_FLIP(ROW, 0, door_mask[63:0]) \
          `LVE_TB_DOOR_FLIP(ROW, 1, door_mask[127:64]) \
          `LVE_TB_DOOR_FLIP(ROW, 2, 64'(door_mask[CODE_W-1:128])) \
          door_taken = 1'b1; \
        end \
      end \
    end
`define LVE_TB_DOOR_FLIP(ROW, COLUMN, BITS) \
    dut.u_sk_store.u_ram.g_macros.g_rows[ROW].g_columns[COLUMN].g_256x64.u_macro.mem[ \
        door_row % MACRO_DEPTH] = dut.u_sk_store.u_ram.g_macros.g_rows[ROW].g_columns[COLUMN] \
        .g_256x64.u_macro.mem[door_row % MACRO_DEPTH] ^ BITS;

    `LVE_TB_DOOR_ROW(0)
    `LVE_TB_DOOR_ROW(1)
    `LVE_TB_DOOR_ROW(2)
    `LVE_TB_DOOR_ROW(3)

`undef LVE_TB_DOOR_ROW
`undef LVE_TB_DOOR_FLIP

    initial if (MACRO_ROWS > 4) $fatal(1, "the backdoor reaches four macro rows, the store has %0d",
                                       MACRO_ROWS);

    task automatic flip(int row, logic [CODE_W-1:0] mask);
      if (row % MACRO_DEPTH == ZERO_ADDR) begin
        g_spare_door.flip_spare(row / MACRO_DEPTH, mask);
      end else begin
        door_row   = row;
        door_mask  = mask;
        door_taken = 1'b0;
        ->door_open;
        wait (door_taken);
      end
    endtask
  end

  // READ PORT
  // The store's RAM output and, in a macro build, the output of every macro, named by constant
  // indices as in the backdoor. Once a read is decoded no key may stay there.
  logic port_clear;
  int   port_held_cycles;

  if (FLOP_STORE) begin : g_port
    assign port_clear = dut.u_sk_store.u_ram.rdata_o === '0;
  end else begin : g_port
    logic [3:0] tiles_clear;

`define LVE_TB_PORT_ROW(ROW) \
    if (MACRO_ROWS > ROW) begin : g_port_``ROW \
      assign tiles_clear[ROW] = \
          dut.u_sk_store.u_ram.g_macros.g_rows[ROW].g_columns[0].g_256x64.u_macro.rd_out === '0 \
          && dut.u_sk_store.u_ram.g_macros.g_rows[ROW].g_columns[1].g_256x64.u_macro.rd_out === '0 \
          && dut.u_sk_store.u_ram.g_macros.g_rows[ROW].g_columns[2].g_256x64.u_macro.rd_out === '0; \
    end else begin : g_port_``ROW \
      assign tiles_clear[ROW] = 1'b1; \
    end

    `LVE_TB_PORT_ROW(0)
    `LVE_TB_PORT_ROW(1)
    `LVE_TB_PORT_ROW(2)
    `LVE_TB_PORT_ROW(3)

`undef LVE_TB_PORT_ROW

    assign port_clear = &tiles_clear && dut.u_sk_store.u_ram.rdata_o === '0;
  end

  // A row read is decoded in the next cycle, so the port may show it for one cycle. Out of
  // reset the macro outputs are unknown until the first idle cycles have cleared them.
  int since_reset;
  bit port_held_reported;  // one report for each stretch

  always @(posedge clk) begin
    since_reset = rst_n ? since_reset + 1 : 0;
    port_held_cycles = port_clear ? 0 : port_held_cycles + 1;
    if (port_held_cycles == 0) port_held_reported = 1'b0;
    if (since_reset > 4 && port_held_cycles > 1 && !port_held_reported) begin
      fail($sformatf("cycle %0d: the session-key RAM output has held a word for %0d cycles",
                     cycle, port_held_cycles));
      port_held_reported = 1'b1;
    end
  end

  task automatic check_port_clear(string what);
    check(port_clear, $sformatf("session-key RAM output not zero after %s", what));
  endtask

  task automatic place_flips(int row, logic [CODE_W-1:0] mask);
    g_door.flip(row, mask);
    rows[row].flips ^= mask;
  endtask

  function automatic int position_in_half(int half);
    return 2 * $urandom_range(CODE_W / 2 - 1) + half;
  endfunction

  function automatic logic [CODE_W-1:0] single_mask(int half);
    logic [CODE_W-1:0] mask = '0;
    mask[position_in_half(half)] = 1'b1;
    return mask;
  endfunction

  function automatic logic [CODE_W-1:0] double_mask(int half);
    logic [CODE_W-1:0] mask = '0;
    int first = position_in_half(half);
    int second;
    do second = position_in_half(half); while (second == first);
    mask[first]  = 1'b1;
    mask[second] = 1'b1;
    return mask;
  endfunction

  function automatic logic [CODE_W-1:0] inject_mask(lve_ecc_inject_t inject);
    logic [CODE_W-1:0] mask = '0;
    if (!inject.armed) return mask;
    if (inject.flip[0] && int'(inject.pos_a) < CODE_W) mask[inject.pos_a] = 1'b1;
    if (inject.flip[1] && int'(inject.pos_b) < CODE_W) mask[inject.pos_b] = 1'b1;
    return mask;
  endfunction

  // REFERENCE
  function automatic logic [KEY_W-1:0] random_key();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic logic [CONTEXT_W-1:0] random_context();
    return CONTEXT_W'({$urandom(), $urandom(), $urandom(), $urandom()});
  endfunction

  function automatic logic [KEY_W-1:0] model_derive(logic [KEY_W-1:0] session,
                                                    logic [CONTEXT_W-1:0] context_bytes);
    bit [KEY_W-1:0] key;
    bit [KEY_W-1:0] composed;
    mc_ref_derive(session, {8'h00, context_bytes}, key);
    check(mc_ref_spec_derive(session, {8'h00, context_bytes}, composed) == 0,
          "model CMAC refused a derivation block");
    check(key == composed, $sformatf(
          "model derive %h differs from CMAC(SK, 01 || C) %h", key, composed));
    return key;
  endfunction

  function automatic logic [MIC_W-1:0] model_mic(logic [KEY_W-1:0] session, lve_dir_e dir,
                                                 int length);
    bit [MIC_W-1:0] mic;
    bit [MIC_W-1:0] composed;
    for (int index = 0; index < length; index++)
    mc_ref_message_byte(index, int'(buffer_image[index]));
    check(mc_ref_mic(session, int'(dir), length, mic) == 0, "model refused a MIC");
    check(mc_ref_spec_mic(session, int'(dir), length, composed) == 0, "model CMAC refused a MIC");
    check(mic == composed, $sformatf("model MIC %h differs from CMAC(Ki, H || M) %h", mic, composed
          ));
    return mic;
  endfunction

  function automatic logic [MIC_W-1:0] mic_field(logic [MIC_W-1:0] mic, bit mic8);
    return mic8 ? mic : {mic[MIC_W-1:32], 32'h0};
  endfunction

  function automatic int mic_bound(int length);
    return 118 + 24 * ((length + 15) / 16);
  endfunction

  // The four AES-CMAC examples of RFC 4493, as a check of the model's CMAC
  localparam logic [KEY_W-1:0] RFC_KEY = 128'h2b7e151628aed2a6abf7158809cf4f3c;
  localparam logic [511:0] RFC_MESSAGE = {
    128'h6bc1bee22e409f96e93d7e117393172a,
    128'hae2d8a571e03ac9c9eb76fac45af8e51,
    128'h30c81c46a35ce411e5fbc1191a0a52ef,
    128'hf69f2445df4f9b17ad2b417be66c3710
  };
  localparam int RFC_LENGTHS[4] = '{0, 16, 40, 64};
  localparam logic [127:0] RFC_TAGS[4] = '{
      128'hbb1d6929e95937287fa37d129b756746,
      128'h070a16b46b4d4144f79bdd9dd04a287c,
      128'hdfa66747de9ae63030ca32611497c827,
      128'h51f0bebf7e3b9d92fc49741779363cfe
  };

  task automatic check_model();
    bit [127:0] tag;
    for (int index = 0; index < 64; index++) begin
      mc_ref_message_byte(index, int'(RFC_MESSAGE[511-8*index-:8]));
    end
    for (int example = 0; example < 4; example++) begin
      check(mc_ref_cmac(RFC_KEY, RFC_LENGTHS[example], tag) == 0, "model CMAC refused");
      check(tag == RFC_TAGS[example], $sformatf(
            "model CMAC of RFC 4493 example %0d: %h", example + 1, tag));
    end
  endtask

  // COMMANDS
  function automatic lve_mc_req_t junk_request();
    logic [383:0] bits;
    for (int word = 0; word < 12; word++) bits[32*word+:32] = $urandom();
    return lve_mc_req_t'(bits[$bits(lve_mc_req_t)-1:0]);
  endfunction

  function automatic lve_mc_req_t make_request(lve_mc_op_e op, int row);
    lve_mc_req_t request = junk_request();
    request.op = op;
    request.port = MC_PORT_W'(row / CFG.onus);
    request.onu = ONU_W'(row % CFG.onus);
    request.length = MSG_LEN_W'($urandom_range(MSG_BYTES));
    if (op == MC_SK_LOAD) request.inject.armed = 1'b0;
    return request;
  endfunction

  function automatic int hold_allowance();
    return (scrub_cfg.enable || scrub_off_cycles <= 8) ? SCRUB_HOLD : 0;
  endfunction

  int last_response_cycle;

  // Issue at the current falling edge once the unit is idle, and return at
  // the falling edge of the cycle after the response, with busy_o low.
  task automatic run_command(input lve_mc_req_t request, input int bound,
                             output lve_mc_rsp_t response, output int latency);
    int start;
    bit message;
    int waited = 0;
    while (busy || !selftest_done) begin
      @(negedge clk);
      if (++waited > COMMAND_TIMEOUT) begin
        fail("unit never became idle");
        finish_run();
      end
    end
    bound += hold_allowance();
    message = request.op inside {MC_MIC_GEN, MC_MIC_CHECK};
    start = cycle;
    req_valid = 1'b1;
    req = request;
    @(negedge clk);
    req_valid = 1'b0;
    req = junk_request();
    forever begin
      check(busy, $sformatf(
            "%s: busy_o low %0d cycles after the request", request.op.name(), cycle - start));
      if (message) begin
        check(buf_locked, $sformatf(
              "%s: buf_locked_o low %0d cycles after the request", request.op.name(), cycle - start
              ));
      end
      if (rsp_valid) break;
      if (cycle - start > COMMAND_TIMEOUT) begin
        fail($sformatf("%s: no response within %0d cycles", request.op.name(), COMMAND_TIMEOUT));
        finish_run();
      end
      @(negedge clk);
    end
    response = rsp;
    latency = cycle - start;
    last_response_cycle = cycle;
    check(response.op == request.op, $sformatf(
          "%s: response op %s", request.op.name(), response.op.name()));
    check(latency <= bound, $sformatf("%s: %0d cycles, bound %0d", request.op.name(), latency, bound
          ));
    @(negedge clk);
    check(!busy, $sformatf("%s: busy_o high in the cycle after the response", request.op.name()));
    check(!rsp_valid, $sformatf("%s: second response", request.op.name()));
  endtask

  task automatic sk_load(int row, logic [KEY_W-1:0] key, lve_ecc_inject_t inject,
                         output int latency);
    lve_mc_req_t request = make_request(MC_SK_LOAD, row);
    lve_mc_rsp_t response;
    request.key = key;
    request.inject = inject;
    run_command(request, LOAD_BOUND, response, latency);
    check(response.result == RES_OK, $sformatf("SK load of row %0d: %s", row, response.result.name()
          ));
    check(response.key == '0 && response.mic == '0, "SK load: key or MIC in the response");
    rows[row].valid = 1'b1;
    rows[row].poisoned = 1'b0;
    rows[row].key = key;
    rows[row].flips = inject_mask(inject);
  endtask

  task automatic load(int row);
    int latency;
    sk_load(row, random_key(), '0, latency);
  endtask

  task automatic zeroize(int port, output int latency);
    lve_mc_req_t request = make_request(MC_ZEROIZE, port * CFG.onus);
    lve_mc_rsp_t response;
    run_command(request, ZEROIZE_BOUND, response, latency);
    check(response.result == RES_OK, $sformatf(
          "zeroize of port %0d: %s", port, response.result.name()));
    check(response.key == '0 && response.mic == '0, "zeroize: key or MIC in the response");
    model_zeroize(port);
  endtask

  function automatic void model_zeroize(int port);
    for (int onu = 0; onu < CFG.onus; onu++) begin
      rows[port*CFG.onus+onu].valid = 1'b0;
      rows[port*CFG.onus+onu].poisoned = 1'b0;
      rows[port*CFG.onus+onu].flips = '0;
    end
  endfunction

  function automatic lve_result_e session_result(read_e outcome);
    case (outcome)
      READ_EMPTY: return RES_NO_SESSION;
      READ_POISONED: return RES_SK_UNCORR;
      default: return RES_OK;
    endcase
  endfunction

  task automatic derive(int row, output int latency);
    lve_mc_req_t request = make_request(MC_DERIVE, row);
    lve_mc_rsp_t response;
    logic [KEY_W-1:0] expected;
    read_e outcome;
    outcome = model_read(row, SK_SRC_COMMAND, scrub_cfg.enable);
    request.context_bytes = random_context();
    expected = outcome == READ_GOOD ? model_derive(rows[row].key, request.context_bytes) : '0;
    run_command(request, DERIVE_BOUND, response, latency);
    check(response.result == session_result(outcome), $sformatf(
          "derive on row %0d: %s, expected %s",
          row,
          response.result.name(),
          session_result(
              outcome
          ).name()
          ));
    check(response.key == expected, $sformatf(
          "derive on row %0d: key %h, expected %h", row, response.key, expected));
    check(response.mic == '0, "derive: MIC in the response");
  endtask

  // A MIC generate, or a check against the given MIC, of the message in the buffer
  task automatic mic_command(int row, lve_mc_op_e op, int length, lve_dir_e dir, bit mic8,
                             logic [MIC_W-1:0] given, output lve_result_e result,
                             output logic [MIC_W-1:0] mic, output int latency);
    lve_mc_req_t request = make_request(op, row);
    lve_mc_rsp_t response;
    logic [MIC_W-1:0] expected = '0;
    lve_result_e expected_result;
    read_e outcome;
    outcome = model_read(row, SK_SRC_COMMAND, scrub_cfg.enable);
    request.length = MSG_LEN_W'(length);
    request.dir = dir;
    request.mic8 = mic8;
    request.mic = given;
    expected_result = session_result(outcome);
    if (outcome == READ_GOOD) expected = mic_field(model_mic(rows[row].key, dir, length), mic8);
    if (outcome == READ_GOOD && op == MC_MIC_CHECK && mic_field(given, mic8) != expected) begin
      expected_result = RES_MIC_MISMATCH;
    end
    run_command(request, mic_bound(length), response, latency);
    result = response.result;
    mic = response.mic;
    check(response.result == expected_result, $sformatf(
          "%s on row %0d, %0d bytes, %s, %0d-byte MIC: %s, expected %s",
          op.name(),
          row,
          length,
          dir.name(),
          mic8 ? 8 : 4,
          response.result.name(),
          expected_result.name()
          ));
    if (op == MC_MIC_GEN && expected_result == RES_OK) begin
      check(response.mic == expected, $sformatf(
            "MIC of row %0d, %0d bytes, %s, %0d-byte MIC: %h, expected %h",
            row,
            length,
            dir.name(),
            mic8 ? 8 : 4,
            response.mic,
            expected
            ));
    end else begin
      check(response.mic == '0, $sformatf(
            "%s ending %s: MIC %h in the response", op.name(), response.result.name(), response.mic
            ));
    end
    check(response.key == '0, $sformatf("%s: key in the response", op.name()));
  endtask

  // BUFFER
  function automatic logic [BUF_DATA_W-1:0] image_row(int row);
    logic [BUF_DATA_W-1:0] word;
    for (int byte_index = 0; byte_index < 8; byte_index++) begin
      word[63-8*byte_index-:8] = buffer_image[8*row+byte_index];
    end
    return word;
  endfunction

  task automatic write_row(int row, logic [BUF_DATA_W-1:0] word);
    check(!buf_locked, $sformatf("buf_locked_o high at a buffer write in cycle %0d", cycle));
    buf_req = 1'b1;
    buf_we = 1'b1;
    buf_addr = BUF_ROW_W'(row);
    buf_wdata = word;
    for (int byte_index = 0; byte_index < 8; byte_index++) begin
      buffer_image[8*row+byte_index] = word[63-8*byte_index-:8];
    end
    @(negedge clk);
    buf_req = 1'b0;
    buf_we = 1'b0;
    buf_wdata = {$urandom(), $urandom()};
  endtask

  // A new message of the given length, and random bytes up to one row past it
  task automatic write_message(int length);
    int last = (length + 7) / 8 + 1;
    if (last > BUF_ROWS) last = BUF_ROWS;
    for (int row = 0; row < last; row++) write_row(row, {$urandom(), $urandom()});
  endtask

  task automatic check_buffer(string what);
    logic [BUF_DATA_W-1:0] last_word;
    for (int row = 0; row <= BUF_ROWS; row++) begin
      if (row > 0) begin
        check(
            buf_rdata == image_row(row - 1), $sformatf(
            "%s: buffer row %0d reads %h, expected %h", what, row - 1, buf_rdata, image_row(row - 1)
            ));
      end
      if (row < BUF_ROWS) begin
        check(!buf_locked, $sformatf("%s: buf_locked_o high at a buffer read", what));
        buf_req  = 1'b1;
        buf_we   = 1'b0;
        buf_addr = BUF_ROW_W'(row);
      end
      @(negedge clk);
      buf_req = 1'b0;
    end
    last_word = image_row(BUF_ROWS - 1);
    repeat (3) @(negedge clk);
    check(buf_rdata == last_word, $sformatf("%s: buf_rdata_o did not hold the last read", what));
  endtask

  // SCRUB
  task automatic set_scrub(bit enable, int interval);
    scrub_cfg.enable   = enable;
    scrub_cfg.interval = SCRUB_INTERVAL_W'(interval);
  endtask

  // Stop the scrub and wait until no step can be running.
  task automatic stop_scrub();
    scrub_cfg.enable = 1'b0;
    repeat (10) @(negedge clk);
  endtask

  function automatic int pass_period();
    int interval = int'(scrub_cfg.interval);
    if (interval < 4) interval = 4;
    return ROWS * interval;
  endfunction

  // Wait for the next pass, and return its cycle.
  task automatic wait_pass(output int at);
    int count = pass_count;
    int start = cycle;
    while (pass_count == count) begin
      @(negedge clk);
      if (cycle - start > 3 * pass_period() + 100) begin
        fail($sformatf("no scrub pass within %0d cycles", cycle - start));
        finish_run();
      end
    end
    at = last_pass;
  endtask

  // Wait for several passes with no command, and check the period between them.
  task automatic wait_passes(int count);
    int previous;
    int at;
    wait_pass(previous);
    for (int pass = 1; pass < count; pass++) begin
      wait_pass(at);
      check(at - previous == pass_period(), $sformatf(
            "scrub pass took %0d cycles, expected %0d (interval %0d)",
            at - previous,
            pass_period(),
            scrub_cfg.interval
            ));
      previous = at;
    end
  endtask

  // RESET
  task automatic reset_unit(bit expect_fail);
    int locked_cycles = 0;
    bit unlocked = 1'b0;
    int waited;
    rst_n = 1'b0;
    req_valid = 1'b0;
    buf_req = 1'b0;
    buf_we = 1'b0;
    repeat (3) @(negedge clk);
    done_seen = 1'b0;
    seen_events.delete();
    expected_events.delete();
    foreach (rows[row]) begin
      rows[row].valid = 1'b0;
      rows[row].poisoned = 1'b0;
      rows[row].flips = '0;
    end
    foreach (buffer_image[index]) buffer_image[index] = 8'h00;
    rst_n = 1'b1;

    // Cycle 0 is the one in which the reset is released.
    for (waited = 0; waited < SELFTEST_BOUND; waited++) begin
      if (waited > 0) @(negedge clk);
      if (!unlocked) begin
        if (buf_locked) locked_cycles++;
        else unlocked = 1'b1;
        if (waited == 1) check(buf_locked, "buf_locked_o low in the cycle after the reset");
      end else begin
        check(!buf_locked, $sformatf("buf_locked_o rose again %0d cycles out of reset", waited));
      end
      check(!busy, "busy_o high during the self-test");
      check(!rsp_valid && !ecc_valid, "response or event during the self-test");
      if (selftest_done) break;
      check(!selftest_fail, "selftest_fail_o without selftest_done_o");
    end
    $display("self-test done %0d cycles out of reset, buffer locked for %0d cycles", waited,
             locked_cycles);
    check(selftest_done, $sformatf("selftest_done_o low %0d cycles out of reset", SELFTEST_BOUND));
    check(!buf_locked, "buf_locked_o high at selftest_done_o");
    check(locked_cycles >= BUF_ROWS, $sformatf(
          "buffer locked for %0d cycles, too few to clear %0d rows", locked_cycles, BUF_ROWS));
    check(selftest_fail == expect_fail, $sformatf(
          "selftest_fail_o %0b at done, expected %0b", selftest_fail, expect_fail));
  endtask

  // CASES
  task automatic test_timing();
    int row = $urandom_range(ROWS - 1);
    int latency;
    lve_result_e result;
    logic [MIC_W-1:0] mic;
    stop_scrub();
    load(row);
    sk_load(row, random_key(), '0, latency);
    $display("latency: session-key load %0d cycles (bound %0d)", latency, LOAD_BOUND);
    derive(row, latency);
    $display("latency: derive %0d cycles (bound %0d, reported)", latency, DERIVE_BOUND);
    for (int index = 0; index < 8; index++) begin
      write_message(LENGTHS[index]);
      mic_command(row, MC_MIC_GEN, LENGTHS[index], lve_dir_e'($urandom_range(1)), 1'b1, '0, result,
                  mic, latency);
      $display("latency: MIC generate of %0d bytes %0d cycles (bound %0d)", LENGTHS[index],
               latency, mic_bound(LENGTHS[index]));
    end
    zeroize(row / CFG.onus, latency);
    $display("latency: zeroize %0d cycles (bound %0d)", latency, ZEROIZE_BOUND);
    check_events("timing");
  endtask

  // Every length, both directions and both MIC lengths, generate then check
  // back to back, with the scrub running.
  task automatic test_messages();
    int latency;
    lve_result_e result;
    logic [MIC_W-1:0] mic;
    logic [MIC_W-1:0] given;
    set_scrub(1'b1, $urandom_range(6));
    for (int index = 0; index < 8; index++) begin
      for (int dir = 0; dir < 2; dir++) begin
        for (int mic8 = 0; mic8 < 2; mic8++) begin
          automatic int row = $urandom_range(ROWS - 1);
          if (!rows[row].valid || $urandom_range(3) == 0) load(row);
          write_message(LENGTHS[index]);
          mic_command(row, MC_MIC_GEN, LENGTHS[index], lve_dir_e'(dir), mic8 != 0, {
                      $urandom(), $urandom()}, result, mic, latency);
          given = mic8 != 0 ? mic : {mic[MIC_W-1:32], $urandom()};
          mic_command(row, MC_MIC_CHECK, LENGTHS[index], lve_dir_e'(dir), mic8 != 0, given, result,
                      mic, latency);
          derive(row, latency);
        end
      end
    end
    check_events("messages");
  endtask

  // One wrong bit of the message or the MIC, the other direction, another length
  task automatic test_mismatch();
    int latency;
    lve_result_e result;
    logic [MIC_W-1:0] mic;
    logic [MIC_W-1:0] right;
    for (int trial = 0; trial < 8; trial++) begin
      automatic int row = $urandom_range(ROWS - 1);
      automatic int length = trial < 2 ? LENGTHS[$urandom_range(7)] : $urandom_range(MSG_BYTES);
      automatic bit mic8 = trial[0];
      automatic lve_dir_e dir = lve_dir_e'($urandom_range(1));
      automatic int other_length;
      automatic logic [MIC_W-1:0] expected;
      if (length == 0) length = 1;
      load(row);
      write_message(length);
      right = mic_field(model_mic(rows[row].key, dir, length), mic8);

      // Message bit
      begin
        automatic int position = $urandom_range(8 * length - 1);
        automatic int byte_index = position / 8;
        automatic logic [BUF_DATA_W-1:0] word;
        buffer_image[byte_index][position%8] ^= 1'b1;
        word = image_row(byte_index / 8);
        write_row(byte_index / 8, word);
        expected = mic_field(model_mic(rows[row].key, dir, length), mic8);
        check(expected != right, "one message bit left the model MIC unchanged");
        mic_command(row, MC_MIC_CHECK, length, dir, mic8, right, result, mic, latency);
        check(result == RES_MIC_MISMATCH, $sformatf("message bit %0d: %s", position, result.name()
              ));
        buffer_image[byte_index][position%8] ^= 1'b1;
        write_row(byte_index / 8, image_row(byte_index / 8));
      end

      // MIC bit
      begin
        automatic logic [MIC_W-1:0] wrong = right;
        wrong[mic8?$urandom_range(63) : $urandom_range(63, 32)] ^= 1'b1;
        mic_command(row, MC_MIC_CHECK, length, dir, mic8, wrong, result, mic, latency);
        check(result == RES_MIC_MISMATCH, $sformatf("MIC bit: %s", result.name()));
      end

      // Direction
      expected = mic_field(model_mic(rows[row].key, lve_dir_e'(!dir), length), mic8);
      check(expected != right, "the other direction left the model MIC unchanged");
      mic_command(row, MC_MIC_CHECK, length, lve_dir_e'(!dir), mic8, right, result, mic, latency);
      check(result == RES_MIC_MISMATCH, $sformatf("direction: %s", result.name()));

      // Length
      other_length = length == MSG_BYTES ? length - 1 : length + 1;
      expected = mic_field(model_mic(rows[row].key, dir, other_length), mic8);
      check(expected != right, "another length left the model MIC unchanged");
      mic_command(row, MC_MIC_CHECK, other_length, dir, mic8, right, result, mic, latency);
      check(result == RES_MIC_MISMATCH, $sformatf(
            "length %0d for %0d: %s", other_length, length, result.name()));

      // And the right one still matches
      mic_command(row, MC_MIC_CHECK, length, dir, mic8, right, result, mic, latency);
      check(result == RES_OK, $sformatf("right MIC after the mismatches: %s", result.name()));
    end
    check_events("mismatch");
  endtask

  // No session key, a poisoned row by injection, injected flips, and a run
  // of commands back to back.
  task automatic test_sessions();
    int latency;
    int row;
    lve_result_e result;
    logic [MIC_W-1:0] mic;
    stop_scrub();

    // No session
    if (ROWS == 1 || $urandom_range(1) == 0) zeroize($urandom_range(CFG.ports - 1), latency);
    row = $urandom_range(ROWS - 1);
    while (rows[row].valid) row = $urandom_range(ROWS - 1);
    write_message(17);
    derive(row, latency);
    mic_command(row, MC_MIC_GEN, 17, DIR_DS, 1'b1, '0, result, mic, latency);
    check(result == RES_NO_SESSION, $sformatf(
          "MIC generate without a session key: %s", result.name()));
    mic_command(row, MC_MIC_CHECK, 17, DIR_US, 1'b0, '0, result, mic, latency);
    check(result == RES_NO_SESSION, $sformatf("MIC check without a session key: %s", result.name()
          ));

    // Injected flips, each position rule
    for (int trial = 0; trial < 24; trial++) begin
      automatic lve_ecc_inject_t inject;
      row = $urandom_range(ROWS - 1);
      inject.armed = trial % 6 != 5;
      inject.flip = 2'($urandom_range(3));
      inject.pos_a = ECC_POS_W'($urandom_range(159));
      inject.pos_b = trial % 4 == 0 ? inject.pos_a : ECC_POS_W'($urandom_range(159));
      sk_load(row, random_key(), inject, latency);
      derive(row, latency);
      derive(row, latency);
      check_events(
          $sformatf(
          "injection %0d at %0d and %0d, flips %b", trial, inject.pos_a, inject.pos_b, inject.flip
          ));
    end

    // Poisoned row
    begin
      automatic lve_ecc_inject_t inject;
      automatic int half = $urandom_range(1);
      row = $urandom_range(ROWS - 1);
      inject.armed = 1'b1;
      inject.flip = 2'b11;
      inject.pos_a = ECC_POS_W'(position_in_half(half));
      do inject.pos_b = ECC_POS_W'(position_in_half(half)); while (inject.pos_b == inject.pos_a);
      sk_load(row, random_key(), inject, latency);
      write_message(48);
      mic_command(row, MC_MIC_GEN, 48, DIR_US, 1'b1, '0, result, mic, latency);
      check(result == RES_SK_UNCORR, $sformatf("MIC on an injected double flip: %s", result.name()
            ));
      derive(row, latency);
      mic_command(row, MC_MIC_CHECK, 48, DIR_US, 1'b1, '0, result, mic, latency);
      check(result == RES_SK_UNCORR, $sformatf("MIC check on a poisoned row: %s", result.name()));
      check_events("poisoned row");
      load(row);
      derive(row, latency);
    end

    // Back to back, each request in the cycle after busy_o falls
    for (int command = 0; command < 24; command++) begin
      automatic int previous = last_response_cycle;
      automatic int start = cycle;
      row = $urandom_range(ROWS - 1);
      case ($urandom_range(
          3
      ))
        0: load(row);
        1: derive(row, latency);
        2:
        mic_command(row, MC_MIC_GEN, 0, lve_dir_e'($urandom_range(1)), 1'($urandom_range(1)), '0,
                    result, mic, latency);
        default:
        mic_command(row, MC_MIC_CHECK, 0, lve_dir_e'($urandom_range(1)), 1'($urandom_range(1)), {
                    $urandom(), $urandom()}, result, mic, latency);
      endcase
      if (command > 0)
        check(start == previous + 1, $sformatf(
              "back-to-back request in cycle %0d, busy_o fell in cycle %0d", start, previous + 1));
    end
    check_events("sessions");
  endtask

  // Flips placed by the backdoor and found first by a command
  task automatic test_flips_command();
    int latency;
    lve_result_e result;
    logic [MIC_W-1:0] mic;
    stop_scrub();
    for (int trial = 0; trial < 16; trial++) begin
      automatic int row = $urandom_range(ROWS - 1);
      automatic int kind = trial % 4;
      automatic logic [CODE_W-1:0] mask;
      load(row);
      case (kind)
        0: mask = single_mask(0);
        1: mask = single_mask(1);
        2: mask = single_mask(0) | single_mask(1);
        default:
        mask = double_mask($urandom_range(1)) | ($urandom_range(1) != 0 ? single_mask(1) : '0);
      endcase
      if (kind == 3 && half_count(mask, 1) > 2) mask = double_mask(1);
      place_flips(row, mask);
      write_message(16);
      case ($urandom_range(
          2
      ))
        0: derive(row, latency);
        1: mic_command(row, MC_MIC_GEN, 16, DIR_DS, 1'b0, '0, result, mic, latency);
        default: mic_command(row, MC_MIC_CHECK, 16, DIR_US, 1'b1, '0, result, mic, latency);
      endcase
      derive(row, latency);
      mic_command(row, MC_MIC_GEN, 16, DIR_US, 1'b1, '0, result, mic, latency);
      check_events($sformatf("flips %0d found by a command", trial));
      if (kind == 3) begin
        if ($urandom_range(1) != 0) begin
          zeroize(row / CFG.onus, latency);
          derive(row, latency);
        end
        load(row);
        derive(row, latency);
        check_events($sformatf("flips %0d cleared", trial));
      end
    end
  endtask

  // Flips found first by the scrub, then commands on the same rows
  task automatic test_flips_scrub();
    int latency;
    int count = ROWS < 6 ? ROWS : 6;
    int chosen[$];
    lve_result_e result;
    logic [MIC_W-1:0] mic;
    stop_scrub();
    for (int trial = 0; trial < 3; trial++) begin
      chosen.delete();
      while (chosen.size() < count) begin
        automatic int row = $urandom_range(ROWS - 1);
        if (!(row inside {chosen})) chosen.push_back(row);
      end
      foreach (chosen[index]) load(chosen[index]);
      foreach (chosen[index]) begin
        case ((index + trial) % 3)
          0: place_flips(chosen[index], single_mask($urandom_range(1)));
          1: place_flips(chosen[index], single_mask(0) | single_mask(1));
          default: place_flips(chosen[index], double_mask($urandom_range(1)));
        endcase
        void'(model_read(chosen[index], SK_SRC_SCRUB, 1'b0));
      end
      set_scrub(1'b1, $urandom_range(7));
      wait_passes(3);
      check_events($sformatf("flips found by the scrub, interval %0d", scrub_cfg.interval));
      write_message(1);
      foreach (chosen[index]) begin
        derive(chosen[index], latency);
        mic_command(chosen[index], MC_MIC_GEN, 1, DIR_DS, 1'b1, '0, result, mic, latency);
      end
      check_events("commands after the scrub");
      foreach (chosen[index]) begin
        load(chosen[index]);
        derive(chosen[index], latency);
      end
      check_events("loads after the scrub");
      stop_scrub();
    end
  endtask

  // Flips placed by the backdoor in the first and last row and in a row of each later macro row,
  // each found by a derive
  task automatic test_backdoor_rows();
    int latency;
    int chosen[$];
    stop_scrub();
    chosen.push_back(0);
    for (int first = MACRO_DEPTH; first < ROWS; first += MACRO_DEPTH) begin
      automatic int last = first + MACRO_DEPTH < ROWS ? first + MACRO_DEPTH - 1 : ROWS - 1;
      chosen.push_back($urandom_range(last, first));
    end
    if (!(ROWS - 1 inside {chosen})) chosen.push_back(ROWS - 1);
    foreach (chosen[index]) begin
      load(chosen[index]);
      place_flips(chosen[index], single_mask(index % 2));
      derive(chosen[index], latency);
      load(chosen[index]);
      place_flips(chosen[index], double_mask(index % 2));
      derive(chosen[index], latency);
      check_events($sformatf("backdoor on row %0d", chosen[index]));
    end
  endtask

  // No key on the RAM output after a load, a derive, a MIC and a scrub step, with the scrub off
  // around the commands so that it reads nothing in between
  task automatic test_read_port();
    int row = $urandom_range(ROWS - 1);
    int latency;
    int pass_at;
    lve_result_e result;
    logic [MIC_W-1:0] mic;
    stop_scrub();
    load(row);
    check_port_clear("a session-key load");
    derive(row, latency);
    check_port_clear("a derive");
    mic_command(row, MC_MIC_GEN, 48, lve_dir_e'($urandom_range(1)), 1'b1, '0, result, mic,
                latency);
    check_port_clear("a MIC");
    set_scrub(1'b1, 0);
    wait_pass(pass_at);
    stop_scrub();
    check_port_clear("a scrub pass");
    check_events("read port");
  endtask

  // A request in each cycle around the scrub step that repairs a row
  task automatic test_scrub_step();
    int row = ROWS == 1 ? 0 : $urandom_range(ROWS - 1, ROWS / 2);
    int latency;
    int pass_at;
    int found_at[2];
    int offset;
    string source;
    stop_scrub();
    load(row);
    set_scrub(1'b1, $urandom_range(5));

    // Calibrate twice: flip just after a pass and see when the scrub
    // reports the repair.
    for (int round = 0; round < 2; round++) begin
      automatic int count = event_count;
      wait_pass(pass_at);
      @(negedge clk);
      place_flips(row, single_mask($urandom_range(1)));
      void'(model_read(row, SK_SRC_SCRUB, 1'b0));
      while (event_count == count) begin
        @(negedge clk);
        if (cycle - pass_at > 2 * pass_period() + 100) begin
          fail("the scrub never reported a flip");
          finish_run();
        end
      end
      found_at[round] = seen_events[$].cycle - pass_at;
      check_events("scrub step calibration");
    end
    check(
        found_at[0] == found_at[1], $sformatf(
        "scrub repair of row %0d at %0d and %0d cycles after a pass", row, found_at[0], found_at[1]
        ));
    $display("scrub repair of row %0d seen %0d cycles after a pass, interval %0d", row,
             found_at[0], scrub_cfg.interval);

    // Loads, zeroizes and derives on a single flip, then loads and derives on
    // a double flip that the step poisons instead of repairing.
    for (int trial = 0; trial < 5; trial++) begin
      automatic int op = trial % 3;
      automatic bit twice = trial >= 3;
      if (trial == 4) op = 2;
      for (offset = -6; offset <= 3; offset++) begin
        automatic int target;
        automatic logic [1:0] halves;
        if (!rows[row].valid || rows[row].poisoned) load(row);
        check_events("scrub step setup");
        wait_pass(pass_at);
        @(negedge clk);
        place_flips(row, twice ? double_mask($urandom_range(1)) : single_mask($urandom_range(1)));
        halves = {half_count(rows[row].flips, 1) != 0, half_count(rows[row].flips, 0) != 0};
        target = pass_at + found_at[0] + offset;
        while (cycle < target) @(negedge clk);
        case (op)
          0: begin
            expect_event(row, twice, halves, SK_SRC_SCRUB, 1'b0, 1'b1);
            sk_load(row, random_key(), '0, latency);
          end
          1: begin
            expect_event(row, twice, halves, SK_SRC_SCRUB, 1'b0, 1'b1);
            zeroize(row / CFG.onus, latency);
          end
          default: derive(row, latency);
        endcase
        source = "none";
        foreach (seen_events[index]) begin
          if (seen_events[index].ev.row == SK_ROW_W'(row))
            source = seen_events[index].ev.src.name();
        end
        $display(
            "scrub step: %s, %s flip, %0d cycles from the event: %0d cycles, found by %s",
            op == 0 ? "load" : op == 1 ? "zeroize" : "derive", twice ? "double" : "single", offset,
            latency, source);
        if (op != 2) derive(row, latency);
        check_events($sformatf(
                     "request %0d cycles from the scrub step, op %0d, %s flip",
                     offset,
                     op,
                     twice ? "double" : "single"
                     ));
      end
    end
  endtask

  // SCRUB INTERVAL CHANGES
  // A spacing that started before a change keeps the old interval, so the
  // passes after a change are whole passes of the old interval, at most one
  // mixed pass and then passes of the new one. The number of old spacings
  // bounds the delay from a pass's last visit to its pulse, and the bounds of
  // every trial must overlap.
  localparam int INTERVAL_PASSES = 5;
  localparam int MAX_PASS_DELAY = 64;

  int pass_delay_low;
  int pass_delay_high;

  function automatic int spacing(int interval);
    return interval < 4 ? 4 : interval;
  endfunction

  function automatic int random_interval();
    int high = 2048 / ROWS;
    if (high < 11 || $urandom_range(3) != 0) return $urandom_range(10);
    return $urandom_range(high, 11);
  endfunction

  // Change the interval in cycle `at`, and check the passes after the one in cycle `first`.
  task automatic interval_trial(int first, int at, int interval, string what);
    int old_spacing = spacing(int'(scrub_cfg.interval));
    int new_spacing = spacing(interval);
    int lengths[$];
    int old_counts[INTERVAL_PASSES];
    int old_total = 0;
    int previous = first;
    int seen = pass_count;
    bit ok = 1'b1;
    string found = "";

    // Passes before the change count as passes of the old interval.
    while (cycle < at) begin
      @(negedge clk);
      if (pass_count != seen) begin
        seen = pass_count;
        lengths.push_back(last_pass - previous);
        previous = last_pass;
      end
    end
    scrub_cfg.interval = SCRUB_INTERVAL_W'(interval);
    while (lengths.size() < INTERVAL_PASSES) begin
      @(negedge clk);
      if (pass_count != seen) begin
        seen = pass_count;
        lengths.push_back(last_pass - previous);
        previous = last_pass;
      end else if (cycle - previous > 2 * ROWS * (old_spacing + new_spacing) + 100) begin
        fail($sformatf("%s: no scrub pass within %0d cycles", what, cycle - previous));
        finish_run();
      end
    end

    // Old spacings in each pass
    foreach (old_counts[index]) begin
      automatic int extra = lengths[index] - ROWS * new_spacing;
      found = {found, $sformatf(" %0d", lengths[index])};
      if (old_spacing == new_spacing) begin
        old_counts[index] = 0;
        ok &= extra == 0;
      end else begin
        old_counts[index] = extra / (old_spacing - new_spacing);
        ok &= extra % (old_spacing - new_spacing) == 0 && old_counts[index] >= 0
            && old_counts[index] <= ROWS;
        ok &= index == 0 || old_counts[index] == 0 || old_counts[index-1] == ROWS;
      end
      old_total += old_counts[index];
    end
    ok &= old_counts[INTERVAL_PASSES-1] == 0;
    check(ok, $sformatf(
          "%s: spacing %0d to %0d in cycle %0d, %0d cycles after a pass, passes of%s cycles",
          what, old_spacing, new_spacing, at, at - first, found));

    // Delay from the last visit of a pass to its pulse
    if (ok && old_spacing != new_spacing) begin
      check(old_total > 0, $sformatf(
            "%s: the spacing in progress in cycle %0d took the new interval", what, at));
      if (old_total > 0) begin
        automatic int low = first + (old_total - 1) * old_spacing - at + 1;
        automatic int high = first + old_total * old_spacing - at;
        if (low > pass_delay_low) pass_delay_low = low;
        if (high < pass_delay_high) pass_delay_high = high;
        check(pass_delay_low <= pass_delay_high, $sformatf(
              "%s: spacing %0d to %0d in cycle %0d needs a pass delay of %0d to %0d cycles",
              what, old_spacing, new_spacing, at, low, high));
      end
    end
  endtask

  task automatic test_scrub_interval();
    pass_delay_low = 0;
    pass_delay_high = MAX_PASS_DELAY;
    stop_scrub();
    load($urandom_range(ROWS - 1));
    set_scrub(1'b1, 4);
    wait_passes(2);

    // Around the end of a pass, from the shortest spacing
    for (int offset = -3; offset <= 3; offset++) begin
      automatic int interval = offset % 2 == 0 ? 1024 / ROWS : random_interval();
      interval_trial(last_pass, last_pass + $urandom_range(pass_period(), 1), 4,
                     "back to the shortest spacing");
      interval_trial(last_pass, last_pass + pass_period() + offset, interval, $sformatf(
                     "%0d cycles from a pass", offset));
    end

    // At random moments
    for (int trial = 0; trial < 16; trial++) begin
      interval_trial(last_pass, last_pass + $urandom_range(2 * pass_period(), 1),
                     random_interval(), $sformatf("random change %0d", trial));
    end
    $display("scrub interval changes: pass delay %0d to %0d cycles", pass_delay_low,
             pass_delay_high);
    check_events("scrub interval changes");
  endtask

  // A zeroize aborting a MIC command at several points
  task automatic mic_abort(int row, lve_mc_op_e op, int length, int point);
    lve_mc_req_t request = make_request(op, row);
    lve_mc_req_t stop = make_request(MC_ZEROIZE, row);
    int start;
    int stop_at = -1;
    int aborted_at = -1;
    int zeroized_at = -1;
    int latency;
    void'(model_read(row, SK_SRC_COMMAND, scrub_cfg.enable));
    request.length = MSG_LEN_W'(length);
    request.mic8 = 1'($urandom_range(1));
    request.dir = lve_dir_e'($urandom_range(1));
    while (busy) @(negedge clk);
    start = cycle;
    req_valid = 1'b1;
    req = request;
    while (zeroized_at < 0) begin
      @(negedge clk);
      req_valid = 1'b0;
      req = junk_request();
      check(busy, $sformatf(
            "abort at %0d: busy_o low %0d cycles after the MIC request", point, cycle - start));
      if (rsp_valid) begin
        if (aborted_at < 0) begin
          aborted_at = cycle;
          check(stop_at >= 0, $sformatf("abort at %0d: the MIC ended before the zeroize", point));
          check(rsp.op == op && rsp.result == RES_ABORTED, $sformatf(
                "abort at %0d: first response %s %s", point, rsp.op.name(), rsp.result.name()));
          check(rsp.mic == '0 && rsp.key == '0, "aborted MIC: MIC or key in the response");
          check(cycle - stop_at <= ABORT_BOUND, $sformatf(
                "abort at %0d: aborted %0d cycles after the zeroize", point, cycle - stop_at));
        end else begin
          zeroized_at = cycle;
          check(rsp.op == MC_ZEROIZE && rsp.result == RES_OK, $sformatf(
                "abort at %0d: second response %s %s", point, rsp.op.name(), rsp.result.name()));
          check(cycle - stop_at <= ABORT_BOUND + ZEROIZE_BOUND, $sformatf(
                "abort at %0d: zeroize ended %0d cycles after its request", point, cycle - stop_at
                ));
        end
      end else if (aborted_at < 0 && stop_at < 0) begin
        check(buf_locked, "buf_locked_o low during a MIC command");
      end
      if (cycle - start == point) begin
        stop_at = cycle;
        req_valid = 1'b1;
        req = stop;
      end
      if (cycle - start > COMMAND_TIMEOUT) begin
        fail($sformatf("abort at %0d: no end", point));
        finish_run();
      end
    end
    last_response_cycle = zeroized_at;
    model_zeroize(row / CFG.onus);
    @(negedge clk);
    check(!busy, "busy_o high after the zeroize that aborted a MIC");
    for (int onu = 0; onu < CFG.onus && onu < 4; onu++) begin
      derive((row / CFG.onus) * CFG.onus + (onu == 0 ? row % CFG.onus : $urandom_range(CFG.onus - 1
             )), latency);
    end
  endtask

  task automatic test_abort();
    int latency;
    int full;
    lve_result_e result;
    logic [MIC_W-1:0] mic;
    int points[6];
    int row = $urandom_range(ROWS - 1);
    stop_scrub();
    load(row);
    write_message(MSG_BYTES);
    mic_command(row, MC_MIC_GEN, MSG_BYTES, DIR_DS, 1'b1, '0, result, mic, full);
    points = '{1, 6, full / 2, full - 20, full - 6, $urandom_range(full - 4, 1)};
    set_scrub(1'b1, $urandom_range(6));
    foreach (points[index]) begin
      row = $urandom_range(ROWS - 1);
      load(row);
      write_message(MSG_BYTES);
      mic_abort(row, index % 2 != 0 ? MC_MIC_CHECK : MC_MIC_GEN, MSG_BYTES, points[index]);
      load(row);
      mic_command(row, MC_MIC_GEN, MSG_BYTES, DIR_US, 1'b1, '0, result, mic, latency);
      check_events($sformatf("abort at %0d", points[index]));
    end
    stop_scrub();
    foreach (points[index]) begin
      automatic int length = $urandom_range(MSG_BYTES);
      automatic int bound;
      row = $urandom_range(ROWS - 1);
      load(row);
      write_message(length);
      mic_command(row, MC_MIC_CHECK, length, DIR_DS, 1'b0, '0, result, mic, latency);
      bound = latency - 2 > 1 ? latency - 2 : 1;
      load(row);
      mic_abort(row, MC_MIC_GEN, length, $urandom_range(bound, 1));
    end
    check_events("abort");
  endtask

  // A reset in the middle of a MIC, with the buffer full of other bytes
  task automatic test_reset();
    int row = $urandom_range(ROWS - 1);
    lve_mc_req_t request;
    int latency;
    stop_scrub();
    load(row);
    write_message(MSG_BYTES);
    request = make_request(MC_MIC_GEN, row);
    request.length = MSG_LEN_W'(MSG_BYTES);
    req_valid = 1'b1;
    req = request;
    @(negedge clk);
    req_valid = 1'b0;
    repeat ($urandom_range(2000, 1)) @(negedge clk);
    reset_unit(1'b0);
    check_buffer("buffer after a reset in mid-command");
    derive(row, latency);
    load(row);
    derive(row, latency);
    check_events("reset");

    // A reset in the middle of a session-key load leaves the row without a key.
    for (int point = 1; point <= 3; point++) begin
      row = $urandom_range(ROWS - 1);
      request = make_request(MC_SK_LOAD, row);
      request.key = random_key();
      request.inject.armed = 1'b0;
      req_valid = 1'b1;
      req = request;
      @(negedge clk);
      req_valid = 1'b0;
      repeat (point - 1) @(negedge clk);
      reset_unit(1'b0);
      derive(row, latency);
      check_events("reset during a load");
    end
  endtask

  // ASSERTIONS
  response_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rsp_valid |-> rsp.key == '0 && rsp.mic == '0)
  else fail($sformatf("cycle %0d: key %h or MIC %h outside a response", cycle, rsp.key, rsp.mic));

  outputs_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rsp_valid, busy, buf_locked, ecc_valid, scrub_pass, selftest_done}
  ))
  else fail($sformatf("cycle %0d: unknown control output", cycle));

  // SEQUENCE
  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 0;
    rst_n = 1'b0;
    passed = 0;
    failed = 0;
    cycle = 0;
    pass_count = 0;
    event_count = 0;
    last_response_cycle = -1;
    req_valid = 1'b0;
    req = '0;
    buf_req = 1'b0;
    buf_we = 1'b0;
    buf_addr = '0;
    buf_wdata = '0;
    set_scrub(1'b1, 0);
    $display("management crypto unit, %0d ports of %0d ONUs, %0d session rows in %s", CFG.ports,
             CFG.onus, ROWS, FLOP_STORE ? "flops" : "macros");

    @(negedge clk);
    if ($test$plusargs("K2FAULT")) begin
      // The copy with a wrong K2 must fail its own self-test.
      reset_unit(1'b1);
      finish_run();
    end
    reset_unit(1'b0);
    check_model();
    check_buffer("buffer out of reset");
    test_timing();
    test_messages();
    test_mismatch();
    test_sessions();
    test_flips_command();
    test_flips_scrub();
    test_backdoor_rows();
    test_read_port();
    test_scrub_step();
    test_scrub_interval();
    test_abort();
    test_reset();
    finish_run();
  end

endmodule

module tb_lve_mc_smoke;
  tb_lve_mc_bench #(.CFG(lve_pkg::LVE_CFG_SMOKE)) bench ();
endmodule

module tb_lve_mc_onu;
  tb_lve_mc_bench #(.CFG(lve_pkg::LVE_CFG_ONU)) bench ();
endmodule

module tb_lve_mc_25g;
  tb_lve_mc_bench #(.CFG(lve_pkg::LVE_CFG_25G)) bench ();
endmodule
