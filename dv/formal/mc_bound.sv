// Proof that every command of the CMAC sequencer ends within its cycle bound.

// BOUND CHECK
// Counts the cycles from a command's request, or from the zeroize that ends a
// message command, and requires busy to be low before the count passes the
// command's bound. A bound is the figure of the timing table, less the
// cycles that the register block takes from the CMD write to the request and
// from the response to CMD_STATUS, plus a scrub step of 4 cycles in front of
// the store request. The zeroize bound is for the session rows alone.
module lve_mc_bound_check
  import lve_pkg::*;
#(
    parameter int unsigned ONUS       = 128,  // ONUs of the build, for the zeroize
    parameter int unsigned REG_CYCLES = 4,
    parameter int unsigned SCRUB_CYCLES = 4,
    localparam int unsigned ELAPSED_W = 13
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 req_valid_i,
    input lve_mc_op_e           req_op_i,
    input logic [MSG_LEN_W-1:0] req_length_i,
    input logic                 busy_i
);

  function automatic int unsigned bound(lve_mc_op_e op, logic [MSG_LEN_W-1:0] length);
    unique case (op)
      MC_SK_LOAD: return 16 - REG_CYCLES + SCRUB_CYCLES;
      MC_DERIVE: return 60 - REG_CYCLES + SCRUB_CYCLES;
      MC_MIC_GEN, MC_MIC_CHECK:
      return 120 + 24 * ((32'(length) + 15) / 16) - REG_CYCLES + SCRUB_CYCLES;
      MC_ZEROIZE: return ONUS + 8 + SCRUB_CYCLES;
      default: return 0;
    endcase
  endfunction

  function automatic logic message_op(lve_mc_op_e op);
    return op == MC_MIC_GEN || op == MC_MIC_CHECK;
  endfunction

  // COMMAND IN THE UNIT
  logic                 start;
  lve_mc_op_e           op_q;
  logic [MSG_LEN_W-1:0] length_q;
  logic [ELAPSED_W-1:0] elapsed_q;

  assign start = req_valid_i && (!busy_i || (req_op_i == MC_ZEROIZE && message_op(op_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q          <= MC_SK_LOAD;
      length_q      <= '0;
      elapsed_q     <= '0;
    end else begin
      if (start) begin
        op_q      <= req_op_i;
        length_q  <= req_length_i;
        elapsed_q <= ELAPSED_W'(1);
      end else if (busy_i && elapsed_q != '1) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
    end
  end

  // PROPERTIES
  command_bound_a :
  assert property (@(posedge clk_i) !rst_ni || !busy_i || 32'(elapsed_q) <= bound(op_q, length_q));

endmodule

`ifdef FORMAL
// HARNESS
// The sequencer and the core as the unit connects them. The session-key
// store and the message buffer are left out, and their answers are free
// within the store's own timing.
module lve_mc_bound_formal
  import lve_pkg::*;
#(
    parameter int unsigned ONUS = 128
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  req_valid_i,
    input lve_mc_req_t           req_i,
    input logic                  sk_req_ready_i,
    input logic                  sk_rsp_valid_i,
    input lve_sk_status_e        sk_rsp_status_i,
    input logic [     KEY_W-1:0] sk_rsp_key_i,
    input logic [BUF_DATA_W-1:0] buf_rdata_i
);

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // UNITS
  logic                  rsp_valid;
  lve_mc_rsp_t           rsp;
  logic                  busy;
  logic                  buf_locked;
  logic                  selftest_done;
  logic                  selftest_fail;
  logic                  sk_req_valid;
  lve_sk_op_e            sk_req_op;
  logic [ MC_PORT_W-1:0] sk_req_port;
  logic [     ONU_W-1:0] sk_req_onu;
  logic [     KEY_W-1:0] sk_req_key;
  lve_ecc_inject_t       sk_req_inject;
  logic                  scrub_hold;
  logic                  core_start;
  logic                  core_clear;
  logic [     KEY_W-1:0] core_key;
  logic [   BLOCK_W-1:0] core_block;
  logic                  core_busy;
  logic                  core_done;
  logic [   BLOCK_W-1:0] core_result;
  logic                  buf_req;
  logic                  buf_we;
  logic [ BUF_ROW_W-1:0] buf_addr;
  logic [BUF_DATA_W-1:0] buf_wdata;

  lve_cmac u_cmac (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid_i),
      .req_i          (req_i),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .busy_o         (busy),
      .buf_locked_o   (buf_locked),
      .selftest_done_o(selftest_done),
      .selftest_fail_o(selftest_fail),
      .sk_req_valid_o (sk_req_valid),
      .sk_req_ready_i (sk_req_ready_i),
      .sk_req_op_o    (sk_req_op),
      .sk_req_port_o  (sk_req_port),
      .sk_req_onu_o   (sk_req_onu),
      .sk_req_key_o   (sk_req_key),
      .sk_req_inject_o(sk_req_inject),
      .sk_rsp_valid_i (sk_rsp_valid_i),
      .sk_rsp_status_i(sk_rsp_status_i),
      .sk_rsp_key_i   (sk_rsp_key_i),
      .scrub_hold_o   (scrub_hold),
      .core_start_o   (core_start),
      .core_clear_o   (core_clear),
      .core_key_o     (core_key),
      .core_block_o   (core_block),
      .core_done_i    (core_done),
      .core_result_i  (core_result),
      .buf_req_o      (buf_req),
      .buf_we_o       (buf_we),
      .buf_addr_o     (buf_addr),
      .buf_wdata_o    (buf_wdata),
      .buf_rdata_i    (buf_rdata_i)
  );

  lve_aes_core u_core (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (core_start),
      .key_i   (core_key),
      .block_i (core_block),
      .clear_i (core_clear),
      .busy_o  (core_busy),
      .done_o  (core_done),
      .result_o(core_result)
  );

  lve_mc_bound_check #(
      .ONUS(ONUS)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid_i),
      .req_op_i       (req_i.op),
      .req_length_i   (req_i.length),
      .busy_i         (busy)
  );

  // STORE
  // A scrub step that began before the command may hold the command's first
  // request for 3 cycles, and no step starts while the sequencer holds the
  // scrub.
  // The store answers a read within 4 cycles of taking it, a write within 3
  // and a zeroize within ONUS + 2, once per request and never in the cycle
  // after taking it.
  localparam int unsigned AGE_W = 9;

  logic             pending_q;
  lve_sk_op_e       pending_op_q;
  logic [AGE_W-1:0] age_q;
  logic [      2:0] wait_q;
  logic [      2:0] held_q;  // cycles the scrub has been held, up to 4
  logic             first_q;  // the command's first request is not yet taken
  int unsigned      answer_limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= 1'b0;
      pending_op_q <= SK_OP_READ;
      age_q        <= '0;
      wait_q       <= '0;
      held_q       <= '0;
      first_q      <= 1'b0;
    end else begin
      if (req_valid_i && !busy) begin
        first_q <= 1'b1;
      end else if (sk_req_valid && sk_req_ready_i) begin
        first_q <= 1'b0;
      end
      held_q <= !scrub_hold ? '0 : (held_q == 3'd4) ? held_q : held_q + 1'b1;
      wait_q <= (sk_req_valid && !sk_req_ready_i) ? wait_q + 1'b1 : '0;
      if (sk_req_valid && sk_req_ready_i) begin
        pending_q    <= 1'b1;
        pending_op_q <= sk_req_op;
        age_q        <= AGE_W'(1);
      end else if (sk_rsp_valid_i) begin
        pending_q <= 1'b0;
        age_q     <= '0;
      end else if (pending_q) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  always_comb begin
    unique case (pending_op_q)
      SK_OP_READ: answer_limit = 4;
      SK_OP_WRITE: answer_limit = 3;
      default: answer_limit = ONUS + 2;
    endcase
  end

  always_comb begin
    if (rst_ni) begin
      assume (!sk_rsp_valid_i || (pending_q && age_q >= AGE_W'(2)));
      assume (!sk_req_ready_i || !pending_q);
      assume (!pending_q || 32'(age_q) < answer_limit || sk_rsp_valid_i);
      assume (!sk_req_valid || pending_q || sk_req_ready_i || (first_q && held_q < 3'd3));
    end
  end

  // COMMANDS
  // The register block sends a command only when the unit is ready and idle,
  // or a zeroize while a message command runs, and refuses a message over
  // MSG_BYTES.
  logic message_running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      message_running_q <= 1'b0;
    end else if (req_valid_i) begin
      message_running_q <= req_i.op == MC_MIC_GEN || req_i.op == MC_MIC_CHECK;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!req_valid_i || selftest_done);
      assume (!req_valid_i || !busy || (req_i.op == MC_ZEROIZE && message_running_q));
      assume (!req_valid_i || 32'(req_i.op) <= 32'(MC_ZEROIZE));
      assume (!req_valid_i || 32'(req_i.length) <= MSG_BYTES);
    end
  end

  // INVARIANTS
  // Upper bounds of the cycle count in each state of the sequencer, in terms
  // of the cycles since the core last started and the store's progress.
  // They make the bound inductive, and k-induction proves them with it.
  localparam int unsigned CORE_CYCLES = 22;  // start to done
  localparam int unsigned BLOCK_BUDGET = 24;

  // The state codes of lve_cmac, in the order of its state type. A slip in
  // this list makes the invariants fail rather than pass.
  localparam logic [3:0] S_IDLE = 4'd7;
  localparam logic [3:0] S_STORE = 4'd8;
  localparam logic [3:0] S_DRAIN = 4'd9;
  localparam logic [3:0] S_LAUNCH = 4'd10;
  localparam logic [3:0] S_SUBKEY = 4'd11;
  localparam logic [3:0] S_DERIVE = 4'd12;
  localparam logic [3:0] S_MIC_KEY = 4'd13;
  localparam logic [3:0] S_MESSAGE = 4'd14;

  logic [3:0] state;

  assign state = 4'(u_cmac.state_q);

  logic [7:0] since_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_start_q <= '0;
    end else if (core_start) begin
      since_start_q <= 8'd1;
    end else if (since_start_q != '1) begin
      since_start_q <= since_start_q + 1'b1;
    end
  end

  logic [12:0] elapsed;
  logic        zeroize;
  logic        running;
  logic        waiting;  // the sequencer waits for the core

  assign elapsed = u_check.elapsed_q;
  assign zeroize = u_check.op_q == MC_ZEROIZE;
  assign running = u_core.running_q;
  assign waiting = state inside {S_SUBKEY, S_DERIVE, S_MIC_KEY};

  core_count_a :
  assert property (@(posedge clk_i) !rst_ni || !running
      || since_start_q == 8'(u_core.step_q) + 8'd1);
  core_done_a :
  assert property (@(posedge clk_i) !rst_ni || !u_core.done_q || since_start_q == 8'(CORE_CYCLES));
  core_step_a :
  assert property (@(posedge clk_i) !rst_ni || !running || u_core.step_q <= 5'd20);
  core_one_a :
  assert property (@(posedge clk_i) !rst_ni || !(running && u_core.done_q));

  busy_state_a :
  assert property (@(posedge clk_i) !rst_ni || !busy
      || (u_cmac.test_done_q && state >= S_IDLE && state <= S_MESSAGE));
  test_state_a :
  assert property (@(posedge clk_i) !rst_ni || u_cmac.test_done_q == (state >= S_IDLE)
      && state <= S_MESSAGE);

  test_store_a :
  assert property (@(posedge clk_i) !rst_ni || state >= S_IDLE
      || (!u_cmac.sk_valid_q && !u_cmac.sk_wait_q && !pending_q));
  test_end_a :
  assert property (@(posedge clk_i) !rst_ni || state != S_IDLE - 4'd1
      || (!running && !u_core.done_q));

  core_held_a :
  assert property (@(posedge clk_i) !rst_ni || !u_cmac.core_idle_q
      || (!running && !u_core.done_q));
  length_a :
  assert property (@(posedge clk_i) !rst_ni || 32'(u_check.length_q) <= MSG_BYTES);

  store_core_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || !(state inside {S_STORE, S_DRAIN, S_IDLE})
      || (!running && !u_core.done_q && !u_cmac.core_idle_q));
  store_age_a :
  assert property (@(posedge clk_i) !rst_ni || !pending_q || 32'(age_q) <= answer_limit);
  fetch_state_a :
  assert property (@(posedge clk_i) !rst_ni || 2'(u_cmac.fetch_q) != 2'd3);

  same_request_a :
  assert property (@(posedge clk_i) !rst_ni || !busy
      || (u_cmac.req_q.op == u_check.op_q && u_cmac.req_q.length == u_check.length_q));
  idle_end_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || state != S_IDLE
      || (u_cmac.rsp_valid_q && u_cmac.rsp_final_q));
  idle_free_a :
  assert property (@(posedge clk_i) !rst_ni || busy || !u_cmac.test_done_q
      || (state == S_IDLE && !u_cmac.sk_valid_q && !u_cmac.sk_wait_q && !pending_q
          && !running && !u_core.done_q));
  waiting_core_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || !waiting || running || u_core.done_q);
  launch_idle_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || state != S_LAUNCH
      || (!running && !u_core.done_q));
  store_wait_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || state != S_STORE
      || ((u_cmac.sk_valid_q || pending_q) && u_cmac.sk_wait_q == pending_q));
  drain_wait_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || state != S_DRAIN
      || (u_cmac.sk_valid_q && !pending_q && !u_cmac.sk_wait_q && !u_cmac.sk_drop_q));
  store_done_a :
  assert property (@(posedge clk_i) !rst_ni
      || (state inside {S_STORE, S_DRAIN})
      || (!u_cmac.sk_valid_q && !u_cmac.sk_wait_q && !u_cmac.sk_drop_q && !pending_q));
  held_range_a :
  assert property (@(posedge clk_i) !rst_ni || held_q <= 3'd4);
  held_busy_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || held_q == 3'd4
      || 13'(held_q) + 13'd1 >= elapsed);
  wait_count_a :
  assert property (@(posedge clk_i) !rst_ni || !u_cmac.sk_valid_q || pending_q || !first_q
      || wait_q <= held_q);
  first_a :
  assert property (@(posedge clk_i) !rst_ni || !first_q
      || (busy && u_cmac.sk_valid_q && !pending_q && elapsed <= 13'd1 + 13'(wait_q)));
  elapsed_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || elapsed != '0);
  message_running_a :
  assert property (@(posedge clk_i) !rst_ni || !busy
      || message_running_q == (u_check.op_q inside {MC_MIC_GEN, MC_MIC_CHECK}));

  // Store phases
  store_first_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || zeroize || state != S_STORE
      || (u_cmac.sk_valid_q ? !pending_q && elapsed <= 13'd1 + 13'(wait_q) :
          elapsed <= 13'd4 + 13'(age_q)));
  drain_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || state != S_DRAIN
      || (zeroize && u_cmac.sk_op_q == SK_OP_READ && elapsed <= 13'd1 + 13'(wait_q)));

  // A zeroize that ends a message command may queue behind the command's
  // read, whose response is then dropped.
  drop_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || state != S_STORE
      || u_cmac.sk_drop_q == (zeroize && pending_q && pending_op_q == SK_OP_READ));
  queued_a :
  assert property (@(posedge clk_i) !rst_ni || !(u_cmac.sk_valid_q && pending_q)
      || u_cmac.sk_drop_q);
  drop_queued_a :
  assert property (@(posedge clk_i) !rst_ni || !u_cmac.sk_drop_q
      || (u_cmac.sk_valid_q && u_cmac.sk_op_q == SK_OP_ZEROIZE && age_q >= AGE_W'(wait_q) + 1'b1));
  store_zeroize_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || !zeroize || state != S_STORE
      || (u_cmac.sk_valid_q ? elapsed <= 13'd5 + 13'(wait_q) && wait_q <= 3'd4
          && (wait_q <= 3'd3 || !pending_q) :
          pending_op_q == SK_OP_ZEROIZE && elapsed <= 13'd9 + 13'(age_q)));
  store_request_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || state != S_STORE
      || u_cmac.sk_op_q == (zeroize ? SK_OP_ZEROIZE :
                            (u_check.op_q == MC_SK_LOAD) ? SK_OP_WRITE : SK_OP_READ));
  store_op_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || state != S_STORE
      || u_cmac.sk_valid_q || pending_op_q == u_cmac.sk_op_q);
  op_state_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || !zeroize
      || state inside {S_STORE, S_DRAIN, S_IDLE});
  load_state_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || u_check.op_q != MC_SK_LOAD
      || state inside {S_STORE, S_IDLE});
  sent_zero_a :
  assert property (@(posedge clk_i) !rst_ni || state == S_MESSAGE || u_cmac.sent_q == '0);
  derive_state_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || u_check.op_q != MC_DERIVE
      || state inside {S_STORE, S_LAUNCH, S_SUBKEY, S_DERIVE, S_IDLE});
  message_state_a :
  assert property (@(posedge clk_i) !rst_ni || !busy
      || !(u_check.op_q inside {MC_MIC_GEN, MC_MIC_CHECK})
      || state inside {S_STORE, S_LAUNCH, S_SUBKEY, S_MIC_KEY, S_MESSAGE, S_IDLE});
  mic_keyed_a :
  assert property (@(posedge clk_i) !rst_ni || !u_cmac.mic_keyed_q
      || (busy && state inside {S_LAUNCH, S_SUBKEY, S_MESSAGE}));
  derive_key_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || u_check.op_q != MC_DERIVE
      || !u_cmac.mic_keyed_q);
  message_key_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || !(state inside {S_MIC_KEY,
      S_MESSAGE}) || (u_check.op_q inside {MC_MIC_GEN, MC_MIC_CHECK}));

  // Key phases
  launch_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || state != S_LAUNCH
      || elapsed <= (u_cmac.mic_keyed_q ? 13'd54 : 13'd9));
  subkey_a :
  assert property (@(posedge clk_i) !rst_ni || !busy || state != S_SUBKEY
      || elapsed <= (u_cmac.mic_keyed_q ? 13'd54 : 13'd9) + 13'(since_start_q));
  key_block_a :
  assert property (@(posedge clk_i) !rst_ni || !busy
      || !(state inside {S_DERIVE, S_MIC_KEY})
      || (!u_cmac.mic_keyed_q && elapsed <= 13'd31 + 13'(since_start_q)));

  // Message blocks
  logic message;

  assign message = busy && state == S_MESSAGE;

  message_a :
  assert property (@(posedge clk_i) !rst_ni || !message || (u_cmac.mic_keyed_q
      && elapsed <= 13'd76 + 13'(BLOCK_BUDGET) * 13'(u_cmac.sent_q) + 13'(since_start_q)));
  message_sent_a :
  assert property (@(posedge clk_i) !rst_ni || !message || u_cmac.sent_q <= u_cmac.blocks);
  message_gap_a :
  assert property (@(posedge clk_i) !rst_ni || !message || since_start_q <= 8'(CORE_CYCLES) + 8'd1);
  // The next block is fetched while the core runs, so it waits in its
  // register whenever the core is done.
  logic       message_command;
  logic [1:0] fetch;
  logic       ready;

  assign message_command = busy && (u_check.op_q inside {MC_MIC_GEN, MC_MIC_CHECK});
  assign fetch = 2'(u_cmac.fetch_q);
  assign ready = u_cmac.message_ready_q;

  fetch_count_a :
  assert property (@(posedge clk_i) !rst_ni || (fetch == 2'd0 ?
      9'(u_cmac.fetch_block_q) == 9'(u_cmac.sent_q) + 9'(ready) :
      u_cmac.fetch_block_q == u_cmac.sent_q && !ready));
  fetch_idle_a :
  assert property (@(posedge clk_i) !rst_ni || state > S_IDLE
      || (fetch == 2'd0 && !ready && u_cmac.fetch_block_q == '0));
  fetch_limit_a :
  assert property (@(posedge clk_i) !rst_ni
      || 9'(u_cmac.sent_q) + 9'(ready) <= 9'(u_cmac.blocks));
  fetch_first_a :
  assert property (@(posedge clk_i) !rst_ni || !message_command || state != S_STORE
      || u_cmac.blocks == '0 || ready || (fetch == 2'd0 && elapsed == 13'd1)
      || (fetch == 2'd1 && elapsed == 13'd2) || (fetch == 2'd2 && elapsed == 13'd3));
  fetch_keys_a :
  assert property (@(posedge clk_i) !rst_ni || !message_command
      || !(state inside {S_LAUNCH, S_SUBKEY, S_MIC_KEY}) || ready || u_cmac.blocks == '0);
  fetch_message_a :
  assert property (@(posedge clk_i) !rst_ni || !message || u_cmac.sent_q == u_cmac.blocks || ready
      || (fetch == 2'd0 && since_start_q == 8'd1) || (fetch == 2'd1 && since_start_q == 8'd2)
      || (fetch == 2'd2 && since_start_q == 8'd3));
  // The fetch always ends before the core, so the sequencer never waits for
  // the buffer.
  core_never_idle_a :
  assert property (@(posedge clk_i) !rst_ni || !u_cmac.core_idle_q);
  message_core_a :
  assert property (@(posedge clk_i) !rst_ni || !message || running || u_core.done_q
      || u_cmac.core_idle_q);

endmodule
`else
bind lve_mc_unit lve_mc_bound_check #(
    .ONUS(CFG.onus)
) u_bound_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_valid_i    (req_valid_i),
    .req_op_i       (req_i.op),
    .req_length_i   (req_i.length),
    .busy_i         (busy_o)
);
`endif
