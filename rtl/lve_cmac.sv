// AES-CMAC sequencer of the management crypto unit: commands, self-test and buffer clear.
module lve_cmac
  import lve_pkg::*;
#(
    parameter type req_t = lve_mc_req_t,
    parameter type rsp_t = lve_mc_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // COMMANDS
    input  logic req_valid_i,
    input  req_t req_i,
    output logic rsp_valid_o,
    output rsp_t rsp_o,
    output logic busy_o,
    output logic buf_locked_o,
    output logic selftest_done_o,
    output logic selftest_fail_o,

    // SESSION-KEY STORE
    output logic                            sk_req_valid_o,
    input  logic                            sk_req_ready_i,
    output lve_sk_op_e                      sk_req_op_o,
    output logic            [MC_PORT_W-1:0] sk_req_port_o,
    output logic            [    ONU_W-1:0] sk_req_onu_o,
    output logic            [    KEY_W-1:0] sk_req_key_o,
    output lve_ecc_inject_t                 sk_req_inject_o,
    input  logic                            sk_rsp_valid_i,
    input  lve_sk_status_e                  sk_rsp_status_i,
    input  logic            [    KEY_W-1:0] sk_rsp_key_i,
    output logic                            scrub_hold_o,

    // CORE
    output logic               core_start_o,
    output logic               core_clear_o,
    output logic [  KEY_W-1:0] core_key_o,
    output logic [BLOCK_W-1:0] core_block_o,
    input  logic               core_done_i,
    input  logic [BLOCK_W-1:0] core_result_i,

    // MESSAGE BUFFER
    output logic                  buf_req_o,
    output logic                  buf_we_o,
    output logic [ BUF_ROW_W-1:0] buf_addr_o,
    output logic [BUF_DATA_W-1:0] buf_wdata_o,
    input  logic [BUF_DATA_W-1:0] buf_rdata_i
);

  // SELF-TEST VECTORS
  // RFC 4493 examples 2 and 3, under one key so that they share L
  localparam logic [KEY_W-1:0] TEST_KEY = 128'h2b7e151628aed2a6abf7158809cf4f3c;
  localparam logic [BLOCK_W-1:0] TEST_BLOCK_1 = 128'h6bc1bee22e409f96e93d7e117393172a;
  localparam logic [BLOCK_W-1:0] TEST_BLOCK_2 = 128'hae2d8a571e03ac9c9eb76fac45af8e51;
  localparam logic [BLOCK_W-1:0] TEST_BLOCK_3 = 128'h30c81c46a35ce411_8000000000000000;
  localparam logic [BLOCK_W-1:0] TEST_TAG_16 = 128'h070a16b46b4d4144f79bdd9dd04a287c;
  localparam logic [BLOCK_W-1:0] TEST_TAG_40 = 128'hdfa66747de9ae63030ca32611497c827;

  localparam int unsigned BLOCK_BYTES = BLOCK_W / 8;
  localparam int unsigned ROW_BYTES = BUF_DATA_W / 8;
  localparam int unsigned MSG_BLOCKS = MSG_BYTES / BLOCK_BYTES;
  localparam int unsigned BLOCK_COUNT_W = $clog2(MSG_BLOCKS + 1);
  localparam int unsigned BYTE_COUNT_W = $clog2(BLOCK_BYTES + 1);

  // Doubling in GF(2^128), as for the CMAC subkeys
  function automatic logic [BLOCK_W-1:0] cmac_double(logic [BLOCK_W-1:0] value);
    return {value[BLOCK_W-2:0], 1'b0} ^ {{(BLOCK_W - 8) {1'b0}}, value[BLOCK_W-1] ? 8'h87 : 8'h00};
  endfunction

  // Bytes of a buffer row at block byte offset base, kept below count, 0x80 at count and zero
  // above it
  function automatic logic [BUF_DATA_W-1:0] pad_row(logic [BUF_DATA_W-1:0] row, int unsigned base,
                                                    logic [BYTE_COUNT_W-1:0] count);
    for (int unsigned index = 0; index < ROW_BYTES; index++) begin
      if (BYTE_COUNT_W'(base + index) < count) begin
        pad_row[BUF_DATA_W-8*(index+1)+:8] = row[BUF_DATA_W-8*(index+1)+:8];
      end else if (BYTE_COUNT_W'(base + index) == count) begin
        pad_row[BUF_DATA_W-8*(index+1)+:8] = 8'h80;
      end else begin
        pad_row[BUF_DATA_W-8*(index+1)+:8] = 8'h00;
      end
    end
  endfunction

  function automatic logic message_op(lve_mc_op_e op);
    return op == MC_MIC_GEN || op == MC_MIC_CHECK;
  endfunction

  typedef enum logic [3:0] {
    S_TEST_START,
    S_TEST_L,
    S_TEST_TAG_16,
    S_TEST_BLOCK_1,
    S_TEST_BLOCK_2,
    S_TEST_TAG_40,
    S_TEST_WAIT,
    S_IDLE,
    S_STORE,     // a store request waits for its response
    S_DRAIN,     // an aborted command's read waits to be taken
    S_LAUNCH,    // start L = AES(K, 0) under key_q
    S_SUBKEY,
    S_DERIVE,
    S_MIC_KEY,
    S_MESSAGE    // header and message blocks
  } state_e;

  typedef enum logic [1:0] {
    F_IDLE,
    F_HIGH,  // first row of a block read
    F_LOW    // second row read
  } fetch_e;

  // REGISTERS
  state_e state_q, state_d;
  req_t req_q, req_d;
  logic busy_q, busy_d;
  logic rsp_valid_q, rsp_valid_d;
  logic rsp_final_q, rsp_final_d;  // the response ends the busy time
  rsp_t rsp_q, rsp_d;

  logic [KEY_W-1:0] key_q, key_d;  // session key, then integrity key
  logic [BLOCK_W-1:0] subkey_q, subkey_d;  // L of the current key
  logic mic_keyed_q, mic_keyed_d;  // key_q holds the integrity key
  logic [BLOCK_COUNT_W-1:0] sent_q, sent_d;  // message blocks started
  logic core_idle_q, core_idle_d;  // result held, no block running

  logic sk_valid_q, sk_valid_d;
  logic sk_wait_q, sk_wait_d;
  logic sk_drop_q, sk_drop_d;  // the next response is an aborted read's
  lve_sk_op_e sk_op_q, sk_op_d;
  logic [MC_PORT_W-1:0] sk_port_q, sk_port_d;
  logic [ONU_W-1:0] sk_onu_q, sk_onu_d;

  fetch_e fetch_q, fetch_d;
  logic [BLOCK_COUNT_W-1:0] fetch_block_q, fetch_block_d;
  logic [BLOCK_W-1:0] message_q, message_d;  // next block, padded when last
  logic message_ready_q, message_ready_d;

  logic                 clearing_q;
  logic [BUF_ROW_W-1:0] clear_row_q;
  logic test_fail_q, test_fail_d;
  logic test_done_q, test_done_d;

  // SUBKEYS
  logic [BLOCK_W-1:0] subkey_1;
  logic [BLOCK_W-1:0] subkey_2;

  assign subkey_1 = cmac_double(subkey_q);
  assign subkey_2 = cmac_double(subkey_1);

  // MESSAGE GEOMETRY
  logic [BLOCK_COUNT_W-1:0] blocks;  // message blocks after the header
  logic [ BYTE_COUNT_W-1:0] last_bytes;  // bytes of the last message block, 1 to 16
  logic                     last_padded;
  logic [      BLOCK_W-1:0] header;

  assign blocks = BLOCK_COUNT_W'((req_q.length + MSG_LEN_W'(BLOCK_BYTES - 1)) >> 4);
  assign last_bytes = (req_q.length[3:0] == '0) ? BYTE_COUNT_W'(BLOCK_BYTES) :
                                                  BYTE_COUNT_W'(req_q.length[3:0]);
  assign last_padded = req_q.length[3:0] != '0;
  assign header = {7'b0, req_q.dir, 4'b0, req_q.length, 104'b0};

  // SEQUENCER
  logic                    accept;
  logic                    abort;
  logic                    wipe;  // clear every key, subkey and chaining register
  logic        [MIC_W-1:0] tag;  // most significant bytes of the CMAC
  logic                    mic_match;
  logic        [MIC_W-1:0] mic_out;
  lve_result_e             read_result;

  assign accept = req_valid_i && state_q == S_IDLE && test_done_q;
  assign abort = req_valid_i && req_i.op == MC_ZEROIZE && message_op(
      req_q.op
  ) && busy_q && state_q != S_IDLE;

  assign tag = core_result_i[BLOCK_W-1-:MIC_W];
  assign mic_out = req_q.mic8 ? tag : {tag[MIC_W-1-:MIC_W/2], {(MIC_W / 2) {1'b0}}};
  assign mic_match = req_q.mic8 ? tag == req_q.mic :
      mic_out[MIC_W-1-:MIC_W/2] == req_q.mic[MIC_W-1-:MIC_W/2];
  assign read_result = (sk_rsp_status_i == SK_EMPTY) ? RES_NO_SESSION : RES_SK_UNCORR;

  always_comb begin
    state_d      = state_q;
    req_d        = req_q;
    busy_d       = busy_q;
    rsp_valid_d  = 1'b0;
    rsp_final_d  = 1'b0;
    rsp_d        = '0;
    key_d        = key_q;
    subkey_d     = subkey_q;
    mic_keyed_d  = mic_keyed_q;
    sent_d       = sent_q;
    core_idle_d  = core_idle_q;
    sk_valid_d   = sk_valid_q && !sk_req_ready_i;
    sk_wait_d    = (sk_wait_q && !sk_rsp_valid_i) || (sk_valid_q && sk_req_ready_i);
    sk_op_d      = sk_op_q;
    sk_port_d    = sk_port_q;
    sk_onu_d     = sk_onu_q;
    sk_drop_d    = sk_drop_q && !sk_rsp_valid_i;
    test_fail_d  = test_fail_q;
    test_done_d  = test_done_q;
    wipe         = 1'b0;
    core_start_o = 1'b0;
    core_block_o = '0;

    if (rsp_valid_q && rsp_final_q) busy_d = 1'b0;

    unique case (state_q)
      // Self-test: L, example 2 with K1, then the three blocks of example 3 with K2
      S_TEST_START: begin
        core_start_o = 1'b1;
        state_d = S_TEST_L;
      end

      S_TEST_L: begin
        if (core_done_i) begin
          subkey_d = core_result_i;
          core_start_o = 1'b1;
          core_block_o = TEST_BLOCK_1 ^ cmac_double(core_result_i);
          state_d = S_TEST_TAG_16;
        end
      end

      S_TEST_TAG_16: begin
        if (core_done_i) begin
          if (core_result_i != TEST_TAG_16) test_fail_d = 1'b1;
          core_start_o = 1'b1;
          core_block_o = TEST_BLOCK_1;
          state_d = S_TEST_BLOCK_1;
        end
      end

      S_TEST_BLOCK_1: begin
        if (core_done_i) begin
          core_start_o = 1'b1;
          core_block_o = core_result_i ^ TEST_BLOCK_2;
          state_d = S_TEST_BLOCK_2;
        end
      end

      S_TEST_BLOCK_2: begin
        if (core_done_i) begin
          core_start_o = 1'b1;
          core_block_o = core_result_i ^ TEST_BLOCK_3 ^ subkey_2;
          state_d = S_TEST_TAG_40;
        end
      end

      S_TEST_TAG_40: begin
        if (core_done_i) begin
          if (core_result_i != TEST_TAG_40) test_fail_d = 1'b1;
          wipe = 1'b1;
          state_d = S_TEST_WAIT;
        end
      end

      S_TEST_WAIT: begin
        if (!clearing_q) begin
          test_done_d = 1'b1;
          state_d = S_IDLE;
        end
      end

      S_IDLE: begin
        if (accept) begin
          req_d = req_i;
          if (req_i.op != MC_SK_LOAD) req_d.key = '0;
          busy_d = 1'b1;
          sk_valid_d = 1'b1;
          sk_op_d = (req_i.op == MC_SK_LOAD) ? SK_OP_WRITE :
                    (req_i.op == MC_ZEROIZE) ? SK_OP_ZEROIZE : SK_OP_READ;
          sk_port_d = req_i.port;
          sk_onu_d = req_i.onu;
          state_d = S_STORE;
        end
      end

      S_STORE: begin
        if (sk_rsp_valid_i && !sk_drop_q) begin
          if (req_q.op == MC_SK_LOAD || req_q.op == MC_ZEROIZE) begin
            rsp_valid_d = 1'b1;
            rsp_d.result = RES_OK;
            wipe = 1'b1;
            state_d = S_IDLE;
          end else if (sk_rsp_status_i != SK_OK) begin
            rsp_valid_d = 1'b1;
            rsp_d.result = read_result;
            wipe = 1'b1;
            state_d = S_IDLE;
          end else begin
            key_d   = sk_rsp_key_i;
            state_d = S_LAUNCH;
          end
        end
      end

      S_DRAIN: begin
        if (sk_req_ready_i) begin
          sk_valid_d = 1'b1;
          sk_op_d = SK_OP_ZEROIZE;
          sk_port_d = req_q.port;
          sk_onu_d = req_q.onu;
          sk_drop_d = 1'b1;
          state_d = S_STORE;
        end
      end

      S_LAUNCH: begin
        core_start_o = 1'b1;
        state_d = S_SUBKEY;
      end

      // L is known, so K1 can enter the only block of a derivation or of the integrity key
      S_SUBKEY: begin
        if (core_done_i) begin
          subkey_d = core_result_i;
          core_start_o = 1'b1;
          if (req_q.op == MC_DERIVE) begin
            core_block_o = {LABEL_DATA_KEY, req_q.context_bytes} ^ cmac_double(core_result_i);
            state_d = S_DERIVE;
          end else if (!mic_keyed_q) begin
            core_block_o = {LABEL_MIC_KEY, {CONTEXT_W{1'b0}}} ^ cmac_double(core_result_i);
            state_d = S_MIC_KEY;
          end else begin
            core_block_o = header ^ ((blocks == '0) ? cmac_double(core_result_i) : '0);
            sent_d = '0;
            core_idle_d = 1'b0;
            state_d = S_MESSAGE;
          end
        end
      end

      S_DERIVE: begin
        if (core_done_i) begin
          rsp_valid_d = 1'b1;
          rsp_d.result = RES_OK;
          rsp_d.key = core_result_i;
          wipe = 1'b1;
          state_d = S_IDLE;
        end
      end

      S_MIC_KEY: begin
        if (core_done_i) begin
          key_d = core_result_i;
          mic_keyed_d = 1'b1;
          state_d = S_LAUNCH;
        end
      end

      // Each block chains on the result of the one before, whether that result has just come
      // or has waited for the buffer.
      S_MESSAGE: begin
        if (core_done_i && sent_q == blocks) begin
          rsp_valid_d = 1'b1;
          if (req_q.op == MC_MIC_GEN) begin
            rsp_d.result = RES_OK;
            rsp_d.mic = mic_out;
          end else begin
            rsp_d.result = mic_match ? RES_OK : RES_MIC_MISMATCH;
          end
          wipe = 1'b1;
          state_d = S_IDLE;
        end else if ((core_done_i || core_idle_q) && message_ready_q) begin
          core_start_o = 1'b1;
          core_block_o = core_result_i ^ message_q;
          if (sent_q == blocks - 1'b1) begin
            core_block_o ^= last_padded ? subkey_2 : subkey_1;
          end
          sent_d = sent_q + 1'b1;
          core_idle_d = 1'b0;
        end else if (core_done_i) begin
          core_idle_d = 1'b1;
        end
      end

      default: state_d = S_IDLE;
    endcase

    // A zeroize takes over from a message command at once. A read that the store has not yet
    // taken is left in place, and the zeroize queues behind it. The store answers the read
    // before it takes the zeroize, and that response is dropped.
    if (abort) begin
      rsp_valid_d = 1'b1;
      rsp_d = '0;
      rsp_d.result = RES_ABORTED;
      req_d = req_i;
      req_d.key = '0;
      busy_d = 1'b1;
      wipe = 1'b1;
      core_start_o = 1'b0;
      if (sk_valid_q && !sk_req_ready_i) begin
        state_d = S_DRAIN;
      end else begin
        sk_valid_d = 1'b1;
        sk_op_d = SK_OP_ZEROIZE;
        sk_port_d = req_i.port;
        sk_onu_d = req_i.onu;
        sk_drop_d = sk_valid_q || (sk_wait_q && !sk_rsp_valid_i);
        state_d = S_STORE;
      end
    end

    if (rsp_valid_d) begin
      rsp_d.op = req_q.op;
      rsp_final_d = !abort;
    end

    if (wipe) begin
      key_d = '0;
      subkey_d = '0;
      mic_keyed_d = 1'b0;
      sent_d = '0;
      core_idle_d = 1'b0;
      req_d.key = '0;
    end
  end

  assign core_clear_o = wipe;
  assign core_key_o   = test_done_q ? key_q : TEST_KEY;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= S_TEST_START;
      req_q       <= '0;
      busy_q      <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_final_q <= 1'b0;
      rsp_q       <= '0;
      key_q       <= '0;
      subkey_q    <= '0;
      mic_keyed_q <= 1'b0;
      sent_q      <= '0;
      core_idle_q <= 1'b0;
      sk_valid_q  <= 1'b0;
      sk_wait_q   <= 1'b0;
      sk_drop_q   <= 1'b0;
      sk_op_q     <= SK_OP_READ;
      sk_port_q   <= '0;
      sk_onu_q    <= '0;
      test_fail_q <= 1'b0;
      test_done_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      req_q       <= req_d;
      busy_q      <= busy_d;
      rsp_valid_q <= rsp_valid_d;
      rsp_final_q <= rsp_final_d;
      rsp_q       <= rsp_d;
      key_q       <= key_d;
      subkey_q    <= subkey_d;
      mic_keyed_q <= mic_keyed_d;
      sent_q      <= sent_d;
      core_idle_q <= core_idle_d;
      sk_valid_q  <= sk_valid_d;
      sk_wait_q   <= sk_wait_d;
      sk_drop_q   <= sk_drop_d;
      sk_op_q     <= sk_op_d;
      sk_port_q   <= sk_port_d;
      sk_onu_q    <= sk_onu_d;
      test_fail_q <= test_fail_d;
      test_done_q <= test_done_d;
    end
  end

  // MESSAGE FETCH
  // The two rows of the next block are read while the core works on the one before. The last
  // block is padded on its way into message_q, and a second row past the message is not read.
  logic fetch_want;
  logic fetch_low_needed;
  logic fetch_last;
  logic fetch_req;
  logic [BUF_ROW_W-1:0] fetch_row;
  logic [BYTE_COUNT_W-1:0] fetch_bytes;

  assign fetch_last = fetch_block_q == blocks - 1'b1;
  assign fetch_bytes = fetch_last ? last_bytes : BYTE_COUNT_W'(BLOCK_BYTES);
  assign fetch_low_needed = fetch_bytes > BYTE_COUNT_W'(ROW_BYTES);
  assign fetch_want = busy_q && message_op(
      req_q.op
  ) && state_q != S_IDLE && !message_ready_q && fetch_block_q < blocks;

  always_comb begin
    fetch_d         = fetch_q;
    fetch_block_d   = fetch_block_q;
    message_d       = message_q;
    message_ready_d = message_ready_q;
    fetch_req       = 1'b0;
    fetch_row       = BUF_ROW_W'({fetch_block_q, 1'b0});

    if (state_q == S_MESSAGE && core_start_o) message_ready_d = 1'b0;

    unique case (fetch_q)
      F_IDLE: begin
        if (fetch_want) begin
          fetch_req = 1'b1;
          fetch_d   = F_HIGH;
        end
      end

      F_HIGH: begin
        message_d[BLOCK_W-1-:BUF_DATA_W] = pad_row(buf_rdata_i, 0, fetch_bytes);
        if (fetch_low_needed) begin
          fetch_req = 1'b1;
          fetch_row = BUF_ROW_W'({fetch_block_q, 1'b1});
          fetch_d   = F_LOW;
        end else begin
          message_d[BUF_DATA_W-1:0] = pad_row('0, ROW_BYTES, fetch_bytes);
          message_ready_d = 1'b1;
          fetch_block_d = fetch_block_q + 1'b1;
          fetch_d = F_IDLE;
        end
      end

      F_LOW: begin
        message_d[BUF_DATA_W-1:0] = pad_row(buf_rdata_i, ROW_BYTES, fetch_bytes);
        message_ready_d = 1'b1;
        fetch_block_d = fetch_block_q + 1'b1;
        fetch_d = F_IDLE;
      end

      default: fetch_d = F_IDLE;
    endcase

    if (wipe) begin
      fetch_d         = F_IDLE;
      fetch_block_d   = '0;
      message_d       = '0;
      message_ready_d = 1'b0;
      fetch_req       = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q         <= F_IDLE;
      fetch_block_q   <= '0;
      message_q       <= '0;
      message_ready_q <= 1'b0;
    end else begin
      fetch_q         <= fetch_d;
      fetch_block_q   <= fetch_block_d;
      message_q       <= message_d;
      message_ready_q <= message_ready_d;
    end
  end

  // BUFFER CLEAR
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q  <= 1'b1;
      clear_row_q <= '0;
    end else if (clearing_q) begin
      clear_row_q <= clear_row_q + 1'b1;
      if (clear_row_q == BUF_ROW_W'(BUF_ROWS - 1)) clearing_q <= 1'b0;
    end
  end

  assign buf_req_o       = clearing_q || fetch_req;
  assign buf_we_o        = clearing_q;
  assign buf_addr_o      = clearing_q ? clear_row_q : fetch_row;
  assign buf_wdata_o     = '0;

  // OUTPUTS
  assign rsp_valid_o     = rsp_valid_q;
  assign rsp_o           = rsp_q;
  assign busy_o          = busy_q;
  assign buf_locked_o    = clearing_q || (busy_q && message_op(req_q.op));
  assign selftest_done_o = test_done_q;
  assign selftest_fail_o = test_done_q && test_fail_q;

  assign sk_req_valid_o  = sk_valid_q;
  assign sk_req_op_o     = sk_op_q;
  assign sk_req_port_o   = sk_port_q;
  assign sk_req_onu_o    = sk_onu_q;
  assign sk_req_key_o    = (sk_op_q == SK_OP_WRITE) ? req_q.key : '0;
  assign sk_req_inject_o = (sk_op_q == SK_OP_WRITE) ? req_q.inject : '0;
  assign scrub_hold_o    = busy_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  request_rule_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> accept || abort);

  keys_cleared_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == S_IDLE |-> key_q == '0 && subkey_q == '0 && message_q == '0 && req_q.key == '0);

  response_data_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !rsp_valid_q |-> rsp_q.key == '0 && rsp_q.mic == '0);

  store_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sk_valid_q && !sk_req_ready_i |=> sk_valid_q && $stable(
      {sk_op_q, sk_port_q, sk_onu_q}
  ));

  // The store takes a request only once the one before has been answered.
  store_one_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sk_valid_q && sk_req_ready_i && sk_wait_q |-> sk_rsp_valid_i);

  store_queue_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sk_valid_q && sk_wait_q |-> sk_drop_q);

  abort_response_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort |=> rsp_valid_o && rsp_o.result == RES_ABORTED);

  busy_response_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> busy_o);

  buffer_owner_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_req_o |-> buf_locked_o);

  // The buffer fetch of a block ends before the core does, so the wait for the buffer in
  // S_MESSAGE is never taken. It stays for a slower buffer.
  core_never_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !core_idle_q);
`endif

endmodule
