package lve_tb_mc_pkg;

  import lve_pkg::*;
  import lve_tb_pkg::*;
  import lve_tb_tests_pkg::*;

  import "DPI-C" function int lve_model_aes(input bit [127:0] key, input bit [127:0] block,
                                            output bit [127:0] cipher);
  import "DPI-C" function void lve_model_derive_key(input int unsigned session[4],
                                                    input int unsigned context_words[4],
                                                    output int unsigned key[4]);
  import "DPI-C" function void lve_model_mic_value(input int unsigned session[4], input int dir,
                                                   input int length,
                                                   input byte unsigned message[MSG_BYTES],
                                                   output int unsigned mic[2]);
  import "DPI-C" function void lve_model_mic_abort();
  import "DPI-C" function void lve_model_sk_flip(input int row, input int position);
  import "DPI-C" function void lve_model_sk_settle();
  import "DPI-C" function void lve_model_sk_counts(output int unsigned corrected_min,
                                                   output int unsigned corrected_max,
                                                   output int unsigned uncorrectable_min,
                                                   output int unsigned uncorrectable_max);
  import "DPI-C" function int lve_model_sk_last_ok(input int unsigned value);
  import "DPI-C" function int lve_model_mic_irq();

  localparam int IRQ_SK_CORRECTED = 1 << 14;
  localparam int IRQ_SK_POISONED = 1 << 15;
  localparam int IRQ_MIC_MISMATCH = 1 << 16;

  localparam int SK_CODE_W = 144;

  // Prot values other than secure privileged: normal secure, privileged non-secure and normal
  // non-secure.
  localparam logic [2:0] PROT_REFUSED[3] = '{3'b000, 3'b011, 3'b010};

  // SESSION-KEY STORE BACKDOOR
  // lve_tb_top inverts the masked stored positions of one row at the falling edge after a
  // request, and sets present when the build holds the store's hierarchy.
  class lve_sk_door;
    static bit                request;
    static int unsigned       row;
    static logic [191:0]      mask;
    static bit                present;
    static int unsigned       onus = 128;
  endclass

  // AES-CMAC
  // The testbench's own AES-CMAC on the model's AES, checked against the examples of RFC 4493.
  function automatic bit [127:0] aes(bit [127:0] key, bit [127:0] block);
    bit [127:0] cipher;
    if (lve_model_aes(key, block, cipher) != 0) lve_log::fail("AES of the model", "0", "error");
    return cipher;
  endfunction

  function automatic bit [127:0] double_block(bit [127:0] value);
    return {value[126:0], 1'b0} ^ (value[127] ? 128'h87 : 128'h0);
  endfunction

  function automatic bit [127:0] cmac(bit [127:0] key, bit [7:0] data[$]);
    bit [127:0] k1 = double_block(aes(key, '0));
    bit [127:0] k2 = double_block(k1);
    bit [127:0] state = '0;
    int blocks = data.size() == 0 ? 1 : (data.size() + 15) / 16;
    bit complete = data.size() != 0 && data.size() % 16 == 0;
    for (int index = 0; index < blocks; index++) begin
      bit [127:0] block = '0;
      for (int offset = 0; offset < 16; offset++) begin
        int at = 16 * index + offset;
        if (at < data.size()) block[127-8*offset-:8] = data[at];
        else if (at == data.size()) block[127-8*offset-:8] = 8'h80;
      end
      if (index == blocks - 1) block ^= complete ? k1 : k2;
      state = aes(key, state ^ block);
    end
    return state;
  endfunction

  function automatic void block_bytes(bit [127:0] block, ref bit [7:0] data[$]);
    for (int offset = 0; offset < 16; offset++) data.push_back(block[127-8*offset-:8]);
  endfunction

  function automatic void cmac_self_check();
    bit [127:0] key = 128'h2b7e151628aed2a6abf7158809cf4f3c;
    bit [511:0] text = {128'h6bc1bee22e409f96e93d7e117393172a, 128'hae2d8a571e03ac9c9eb76fac45af8e51,
                        128'h30c81c46a35ce411e5fbc1191a0a52ef, 128'hf69f2445df4f9b17ad2b417be66c3710};
    int lengths[4] = '{0, 16, 40, 64};
    bit [127:0] tags[4] = '{128'hbb1d6929e95937287fa37d129b756746,
                            128'h070a16b46b4d4144f79bdd9dd04a287c,
                            128'hdfa66747de9ae63030ca32611497c827,
                            128'h51f0bebf7e3b9d92fc49741779363cfe};
    foreach (lengths[example]) begin
      bit [7:0] data[$];
      for (int at = 0; at < lengths[example]; at++) data.push_back(text[511-8*at-:8]);
      lve_log::check_value($sformatf("testbench CMAC of RFC 4493 example %0d", example + 1),
                           tags[example][127:64], cmac(key, data) >> 64);
    end
  endfunction

  // Words in register order, word 0 holding bits 127:96
  function automatic void to_words(bit [127:0] value, output int unsigned words[4]);
    for (int word = 0; word < 4; word++) words[word] = value[127-32*word-:32];
  endfunction

  // Kd = CMAC(SK, 0x01 || C), from the model and checked against the testbench's own
  function automatic bit [127:0] derive_key(bit [127:0] session, bit [119:0] context_bytes);
    bit [7:0] data[$];
    bit [127:0] own, model;
    int unsigned session_words[4], context_words[4], key_words[4];
    block_bytes({LABEL_DATA_KEY, context_bytes}, data);
    own = cmac(session, data);
    to_words(session, session_words);
    to_words({8'h00, context_bytes}, context_words);
    lve_model_derive_key(session_words, context_words, key_words);
    model = {key_words[0], key_words[1], key_words[2], key_words[3]};
    lve_log::check_value("derived key of the model against the testbench's CMAC", own, model);
    return model;
  endfunction

  // MIC0 in [63:32], MIC1 in [31:0], zero for a 4-byte MIC. From the model, checked against the
  // testbench's own.
  function automatic bit [63:0] mic_value(bit [127:0] session, int dir, bit [7:0] message[$],
                                          bit mic8);
    bit [7:0] data[$];
    bit [127:0] integrity;
    bit [127:0] tag;
    bit [63:0] own, model;
    int unsigned session_words[4], mic_words[2];
    byte unsigned buffer[MSG_BYTES];
    block_bytes({LABEL_MIC_KEY, 120'h0}, data);
    integrity = cmac(session, data);
    data.delete();
    block_bytes({8'(dir), 16'(message.size()), 104'h0}, data);
    data = {data, message};
    tag = cmac(integrity, data);
    own = mic8 ? tag[127:64] : {tag[127:96], 32'h0};
    to_words(session, session_words);
    foreach (buffer[at]) buffer[at] = at < message.size() ? message[at] : 8'h00;
    mic_words = '{0, 0};
    lve_model_mic_value(session_words, dir, message.size(), buffer, mic_words);
    model = {mic_words[0], mic8 ? mic_words[1] : 32'h0};
    lve_log::check_value("MIC of the model against the testbench's CMAC", own, model);
    return model;
  endfunction

  function automatic void random_message(int length, ref bit [7:0] message[$]);
    message.delete();
    repeat (length) message.push_back(8'($urandom()));
  endfunction

  // SESSION-KEY SHADOW
  typedef enum int {
    SK_NONE,
    SK_VALID,
    SK_BAD
  } sk_state_e;

  class lve_mc_test extends lve_test;
    int                 onus;
    sk_state_e          sk_state[int];
    bit [127:0]         sk_key[int];
    int                 flips[int][2];  // flipped positions per half since the row's last write
    int unsigned        mic_fails;
    int unsigned        sk_corrected;
    int unsigned        sk_poisoned;
    bit                 scrub_on;
    int                 last_result;
    longint unsigned    last_cycles;
    bit [63:0]          last_mic;
    int                 message_length;   // MC_MSG as last written
    int                 message_format;   // 2 x MIC length + direction
    int                 sk_last_seen;

    function new(lve_env env);
      super.new(env);
      onus = lve_sk_door::onus;
    endfunction

    function int row_index(int port, int onu);
      return port * onus + onu;
    endfunction

    function bit argument_bad(int port, int onu, bit bcast);
      return port >= env.ports || bcast || onu >= onus;
    endfunction

    function sk_state_e state_of(int row);
      if (!sk_state.exists(row)) return SK_NONE;
      return sk_state[row];
    endfunction

    // A read of a valid row repairs or poisons it, as the command or the scrub that reads it
    // first would.
    function void sk_read(int row);
      if (state_of(row) != SK_VALID || !flips.exists(row)) return;
      if (flips[row][0] >= 2 || flips[row][1] >= 2) begin
        sk_state[row] = SK_BAD;
        sk_poisoned++;
      end else if (flips[row][0] + flips[row][1] > 0) begin
        sk_corrected++;
      end
      flips.delete(row);
    endfunction

    // ARGUMENTS
    task set_target(int port, int onu, bit bcast = 1'b0, int slot = 0);
      env.apb.write(MC_TARGET, (port & 7) | ((onu & 'h7F) << 8) | (int'(bcast) << 15) |
                               ((slot & 1) << 16));
    endtask

    task set_message(int length, int dir, bit mic8);
      env.apb.write(MC_MSG, (length & 'hFFF) | ((dir & 1) << 16) | (int'(mic8) << 20));
      message_length = length & 'hFFF;
      message_format = 2 * int'(mic8) + (dir & 1);
    endtask

    // MC_CTX0[31:24] is the label's place and ignores writes, so a random byte goes there.
    task set_context(bit [119:0] context_bytes);
      env.apb.write(MC_CTX0, {8'($urandom()), context_bytes[119:96]});
      for (int word = 1; word < 4; word++)
        env.apb.write(MC_CTX0 + 4 * word, context_bytes[127-32*word-:32]);
    endtask

    task write_message(bit [7:0] message[$]);
      for (int word = 0; word < (message.size() + 3) / 4; word++) begin
        bit [31:0] value;
        for (int lane = 0; lane < 4; lane++)
          value[31-8*lane-:8] = 4 * word + lane < message.size() ? message[4*word+lane] :
                                                                  8'($urandom());
        env.apb.write(MSG_BASE + 4 * word, value);
      end
    endtask

    // KEY0 to KEY3 whose bit is set in the mask
    task write_keys(bit [127:0] key, bit [3:0] mask = 4'hF);
      for (int word = 0; word < 4; word++)
        if (mask[word]) env.apb.write(reg_addr($sformatf("KEY%0d", word)), key[127-32*word-:32]);
    endtask

    // COMMANDS
    // CMD write, then CMD_STATUS until done. The port field is random, because opcodes 8 to 11
    // ignore it. The time runs from the CMD write's access phase to the read that shows done.
    task issue(int opcode, int port, output int result, output longint unsigned cycles);
      int status, value, polls;
      bit slverr;
      longint unsigned start;
      int cmd_port = opcode >= OP_SK_LOAD ? $urandom_range(7) : port;
      env.apb.access(1'b1, reg_addr("CMD"), lve_reg_cmd(opcode, cmd_port), value, slverr);
      start = lve_log::now();
      lve_log::check(!slverr, $sformatf("CMD write of opcode %0d", opcode), "accepted", "PSLVERR");
      polls = 0;
      do begin
        env.apb.read(reg_addr("CMD_STATUS"), status);
        polls++;
        if (polls > 4000) $fatal(1, "seed=%0d cycle=%0d opcode %0d never finished", lve_log::seed,
                                 lve_log::now(), opcode);
      end while (status & 1);
      cycles = lve_log::now() - start;
      result = (status >> 8) & 'h1F;
      env.coverage.result_cg.sample(result);
      if (result == int'(RES_NOT_SEEDED)) env.coverage.not_seeded(opcode);
      if (opcode >= OP_SK_LOAD) env.coverage.mc_command(opcode, message_length, message_format, result);
      lve_log::check((status & 2) != 0, $sformatf("CMD_STATUS.done of opcode %0d", opcode), "1",
                     $sformatf("0x%08h", status));
      env.command_done_seen = 1'b1;
      if (opcode >= OP_SK_LOAD) begin
        env.apb.read(MC_RESULT, value);
        lve_log::check_value($sformatf("MC_RESULT after opcode %0d", opcode), 'h100 | result, unsigned'(value));
      end
      last_cycles = cycles;
    endtask

    // The model runs a command of opcodes 8 to 11 on the arguments it has seen written. The
    // testbench's own prediction must agree with it.
    function int model_command(int opcode, int own, string what);
      int read_word;
      int expected = lve_model_command(opcode, 0, 0, 0, '0, 0, read_word);
      if (own >= 0)
        lve_log::check(expected == own, {"model and testbench on ", what}, $sformatf("%0d", own),
                       $sformatf("model %0d", expected));
      return expected;
    endfunction

    task expect_result(int opcode, int expected, int result, string what);
      last_result = result;
      lve_log::check(result == expected, what, $sformatf("result %0d", expected),
                     $sformatf("result %0d", result));
    endtask

    // Session-key load; write_mask names the key registers written before the CMD write.
    task sk_load(int port, int onu, bit [127:0] key, input bit bcast = 1'b0,
                 input bit [3:0] write_mask = 4'hF, input int must = -1);
      int expected, result;
      longint unsigned cycles;
      bit refused = env.unseeded();
      bit bad = argument_bad(port, onu, bcast) || write_mask != 4'hF;
      set_target(port, onu, bcast, $urandom_range(1));
      write_keys(key, write_mask);
      if (write_mask != 4'hF) env.coverage.mc_access_cg.sample(lve_coverage::ACCESS_KEYS_SK_LOAD);
      expected = model_command(OP_SK_LOAD, refused ? int'(RES_NOT_SEEDED) :
                                           bad ? int'(RES_BAD_ARG) : int'(RES_OK),
                               "a session-key load");
      issue(OP_SK_LOAD, port, result, cycles);
      expect_result(OP_SK_LOAD, expected, result,
                    $sformatf("session-key load of port %0d ONU %0d%s, keys %b", port, onu,
                              bcast ? " broadcast" : "", write_mask));
      if (must >= 0)
        lve_log::check(expected == must, "session-key load case reached", $sformatf("%0d", must),
                       $sformatf("%0d", expected));
      if (!bad && !refused) begin
        int row = row_index(port, onu);
        sk_state[row] = SK_VALID;
        sk_key[row] = key;
        flips.delete(row);
      end
    endtask

    // The result before the key load of Kd, from the shadow. A bad argument ends the command
    // at the CMD write, before the row is read, and not seeded ends a derive before that.
    function int session_result(int port, int onu, bit bcast, bit bad = 1'b0,
                                bit derive = 1'b0);
      int row = row_index(port, onu);
      if (derive && env.unseeded()) return int'(RES_NOT_SEEDED);
      if (bad || argument_bad(port, onu, bcast)) return int'(RES_BAD_ARG);
      sk_read(row);
      case (state_of(row))
        SK_NONE: return int'(RES_NO_SESSION);
        SK_BAD: return int'(RES_SK_UNCORR);
        default: return int'(RES_OK);
      endcase
    endfunction

    // Key derive. The model judges the key load of Kd, and the shadow the session key before
    // it. The port's traffic pauses around it as around every key load.
    task derive(int port, int onu, int slot, bit [119:0] context_bytes, output int result,
                input bit bcast = 1'b0, input int must = -1, input bit pause = 1'b1);
      int expected, own;
      longint unsigned cycles;
      set_target(port, onu, bcast, slot);
      set_context(context_bytes);
      if (pause) begin
        env.gate[port] = 1'b1;
        if (env.traffic_on) wait_cycles(20);
      end
      own = session_result(port, onu, bcast, 1'b0, 1'b1);
      if (own == int'(RES_OK)) void'(derive_key(sk_key[row_index(port, onu)], context_bytes));
      expected = model_command(OP_DERIVE, own == int'(RES_OK) ? -1 : own, "a derive");
      if (own == int'(RES_OK))
        lve_log::check(expected inside {int'(RES_OK), int'(RES_ZEROIZING), int'(RES_KEY_IN_USE),
                                        int'(RES_KEY_PENDING), int'(RES_KEY_GRACE)},
                       "model result of a derive with a session key", "a key load's result",
                       $sformatf("%0d", expected));
      issue(OP_DERIVE, port, result, cycles);
      env.gate[port] = 1'b0;
      expect_result(OP_DERIVE, expected, result,
                    $sformatf("derive of port %0d ONU %0d%s into slot %0d", port, onu,
                              bcast ? " broadcast" : "", slot));
      if (must >= 0)
        lve_log::check(expected == must, $sformatf("derive case %0d reached", must),
                       $sformatf("%0d", must), $sformatf("%0d", expected));
    endtask

    // MIC generate or check of a message already in the buffer. For a check, mic is written to
    // MIC0 and MIC1 first.
    task mic(bit check, int port, int onu, int dir, bit [7:0] message[$], bit mic8,
             bit [63:0] given, output int result, input int length = -1, input bit bcast = 1'b0,
             input int must = -1);
      int expected, own, value;
      int unsigned model_value;
      longint unsigned cycles;
      bit [63:0] expected_mic = '0;
      bit [63:0] previous;
      if (length < 0) length = message.size();
      set_target(port, onu, bcast, $urandom_range(1));
      set_message(length, dir, mic8);
      if (check) begin
        env.apb.write(MIC0, given[63:32]);
        env.apb.write(MIC1, given[31:0]);
      end
      env.apb.read(MIC0, value);
      previous[63:32] = value;
      env.apb.read(MIC1, value);
      previous[31:0] = value;
      own = session_result(port, onu, bcast, length > MSG_BYTES);
      if (own == int'(RES_OK)) begin
        bit [7:0] used[$];
        for (int at = 0; at < length; at++) used.push_back(at < message.size() ? message[at] : 8'h0);
        expected_mic = mic_value(sk_key[row_index(port, onu)], dir, used, mic8);
        if (check && (given[63:32] != expected_mic[63:32] ||
                      (mic8 && given[31:0] != expected_mic[31:0]))) begin
          own = int'(RES_MIC_MISMATCH);
          if (mic_fails != '1) mic_fails++;
        end
      end
      expected = model_command(check ? OP_MIC_CHECK : OP_MIC_GEN, own, "a MIC command");
      if (!check && expected == int'(RES_OK)) begin
        void'(lve_model_read(MIC0, model_value));
        lve_log::check_value("MIC0 of the model against the testbench", expected_mic[63:32],
                             model_value);
        void'(lve_model_read(MIC1, model_value));
        lve_log::check_value("MIC1 of the model against the testbench", expected_mic[31:0],
                             model_value);
      end
      issue(check ? OP_MIC_CHECK : OP_MIC_GEN, port, result, cycles);
      expect_result(check ? OP_MIC_CHECK : OP_MIC_GEN, expected, result,
                    $sformatf("MIC %s of port %0d ONU %0d, %0d bytes, dir %0d, %0d-byte MIC",
                              check ? "check" : "generate", port, onu, length, dir, mic8 ? 8 : 4));
      if (must >= 0)
        lve_log::check(expected == must, $sformatf("MIC case %0d reached", must),
                       $sformatf("%0d", must), $sformatf("%0d", expected));
      env.apb.read(MIC0, value);
      last_mic[63:32] = value;
      env.apb.read(MIC1, value);
      last_mic[31:0] = value;
      if (!check && result == int'(RES_OK) && expected == int'(RES_OK))
        lve_log::check_value($sformatf("MIC0:MIC1 of %0d bytes, dir %0d, %0d-byte MIC", length,
                                       dir, mic8 ? 8 : 4), expected_mic, last_mic);
      else
        lve_log::check_value("MIC0:MIC1 after a MIC check or a refused generate", previous, last_mic);
      env.apb.read(MIC_FAILS, value);
      void'(lve_model_read(MIC_FAILS, model_value));
      lve_log::check_value("MIC_FAILS", model_value, unsigned'(value));
      lve_log::check_value("MIC_FAILS of the model against the testbench", mic_fails, model_value);
    endtask

    // Generate, then check the same message with the MIC it gave.
    task mic_round(int port, int onu, int dir, bit [7:0] message[$], bit mic8);
      int result;
      write_message(message);
      mic(1'b0, port, onu, dir, message, mic8, '0, result, -1, 1'b0, int'(RES_OK));
      mic(1'b1, port, onu, dir, message, mic8, last_mic, result, -1, 1'b0, int'(RES_OK));
    endtask

    task zeroize(int port);
      int result;
      env.command(OP_ZEROIZE, port, 0, 0, '0, 0, result, lve_reg("RES_OK"));
      for (int onu = 0; onu < onus; onu++) begin
        sk_state.delete(row_index(port, onu));
        flips.delete(row_index(port, onu));
      end
    endtask

    // Slot A of every provisioned context again, after a zeroize.
    task reload(int port);
      int result;
      for (int onu = 0; onu < env.onus_used; onu++) env.key_load(port, onu, 0, random_key(), result);
      env.key_load(port, BCAST_CONTEXT, 0, random_key(), result);
    endtask

    // A context index of the build that carries no traffic, on the ONU build the one context
    function int quiet_onu();
      if (onus == 1) return 0;
      return $urandom_range(onus - 1, env.onus_used);
    endfunction

    // SESSION-KEY STORE PROTECTION
    task sk_flip(int row, int positions[$]);
      logic [191:0] mask = '0;
      if (!lve_sk_door::present)
        $fatal(1, "seed=%0d no session-key backdoor in this build", lve_log::seed);
      if (!flips.exists(row)) flips[row] = '{0, 0};
      foreach (positions[index]) begin
        mask[positions[index]] = ~mask[positions[index]];
        flips[row][positions[index] % 2]++;
      end
      @(posedge env.ctl.clk);
      lve_sk_door::row = row;
      lve_sk_door::mask = mask;
      lve_sk_door::request = 1'b1;
      @(negedge env.ctl.clk);
      @(posedge env.ctl.clk);
      lve_sk_door::request = 1'b0;
      foreach (positions[index]) lve_model_sk_flip(row, positions[index]);
    endtask

    function int sk_position(int half);
      return 2 * $urandom_range(SK_CODE_W / 2 - 1) + half;
    endfunction

    task ecc_control(bit enable, int interval);
      env.ecc_control(enable, interval);
      scrub_on = enable;
    endtask

    // Two more SK_PASSES, after which every valid row has been read.
    task sk_settle();
      int start, passes;
      longint unsigned rows = env.ports * onus;
      longint unsigned spacing = env.scrub_interval < 4 ? 4 : env.scrub_interval;
      longint unsigned limit = lve_log::now() + 3 * rows * spacing + 2000;
      env.apb.read(SK_PASSES, start);
      do begin
        wait_cycles(64);
        env.apb.read(SK_PASSES, passes);
      end while (32'(passes - start) < 2 && lve_log::now() < limit);
      lve_log::check(32'(passes - start) >= 2, "SK_PASSES at a settle point",
                     $sformatf("two more within %0d cycles", 3 * rows * spacing + 2000), "fewer");
      foreach (sk_state[row]) sk_read(row);
      lve_model_sk_settle();
    endtask

    // With no command in between, a pass takes exactly rows * max(N, 4) cycles. SK_PASSES is
    // polled about every 11 cycles, so each edge is seen up to 11 cycles late.
    task check_pass_time();
      int start, passes;
      longint unsigned rows = env.ports * onus;
      longint unsigned spacing = env.scrub_interval < 4 ? 4 : env.scrub_interval;
      longint unsigned expected = rows * spacing;
      longint unsigned limit = lve_log::now() + 3 * expected + 1000;
      longint unsigned edges[$];
      env.apb.read(SK_PASSES, start);
      while (edges.size() < 2 && lve_log::now() < limit) begin
        wait_cycles(8);
        env.apb.read(SK_PASSES, passes);
        if (passes != start) begin
          edges.push_back(lve_log::now());
          start = passes;
        end
      end
      lve_log::check(edges.size() == 2, "two SK_PASSES steps", $sformatf("within %0d cycles",
                                                                         3 * expected + 1000),
                     $sformatf("%0d", edges.size()));
      if (edges.size() == 2) begin
        longint unsigned measured = edges[1] - edges[0];
        lve_log::check(measured + 12 >= expected && measured <= expected + 12,
                       "session-key scrub pass", $sformatf("%0d cycles", expected),
                       $sformatf("%0d cycles", measured));
        lve_log::note($sformatf("session-key scrub pass of %0d rows: %0d cycles", rows, measured));
      end
    endtask

    // SK_LAST must name a counted row, with the halves and kind of its event.
    // The counts lie within the model's bounds, which are exact here, and equal the shadow's.
    task check_sk_counts(int row = -1, int halves = 0, bit uncorrectable = 1'b0, int source = -1);
      int value;
      int unsigned corrected_min, corrected_max, uncorrectable_min, uncorrectable_max;
      lve_model_sk_counts(corrected_min, corrected_max, uncorrectable_min, uncorrectable_max);
      env.apb.read(SK_CORR, value);
      lve_log::check(value >= corrected_min && value <= corrected_max, "SK_CORR",
                     $sformatf("%0d to %0d", corrected_min, corrected_max), $sformatf("%0d", value));
      lve_log::check_value("SK_CORR against the testbench", sk_corrected, unsigned'(value));
      env.apb.read(SK_UNCORR, value);
      lve_log::check(value >= uncorrectable_min && value <= uncorrectable_max, "SK_UNCORR",
                     $sformatf("%0d to %0d", uncorrectable_min, uncorrectable_max),
                     $sformatf("%0d", value));
      lve_log::check_value("SK_UNCORR against the testbench", sk_poisoned, unsigned'(value));
      env.apb.read(SK_LAST, value);
      lve_log::check(lve_model_sk_last_ok(value) != 0, "SK_LAST", "an event the model allows",
                     $sformatf("0x%08h", value));
      if (value[31] && value != sk_last_seen) env.coverage.sk_last(value);
      sk_last_seen = value;
      if (row < 0) return;
      lve_log::check_value("SK_LAST row", row, value & 'h3FF);
      lve_log::check_value("SK_LAST halves", halves, (value >> 10) & 3);
      lve_log::check_value("SK_LAST uncorrectable", uncorrectable, (value >> 12) & 1);
      lve_log::check_value("SK_LAST recorded", 1, (value >> 31) & 1);
      if (source >= 0) lve_log::check_value("SK_LAST source", source, (value >> 13) & 1);
    endtask

    // The bits of IRQ_STATUS that this feature sets, then cleared, so that the final check of
    // the interrupt state sees the fragment path alone.
    task check_irq(int must, int may = 0);
      int value, allowed;
      int bits = IRQ_SK_CORRECTED | IRQ_SK_POISONED | IRQ_MIC_MISMATCH;
      int model_must = lve_model_ecc_irq(allowed) & (IRQ_SK_CORRECTED | IRQ_SK_POISONED);
      if (lve_model_mic_irq()) model_must |= IRQ_MIC_MISMATCH;
      lve_log::check_value("IRQ_STATUS bits 14 to 16 of the model against the testbench", must,
                           model_must);
      env.apb.read(reg_addr("IRQ_STATUS"), value);
      lve_log::check((value & must) == must && (value & bits & ~(must | may)) == 0,
                     "IRQ_STATUS bits 14 to 16", $sformatf("0x%0h, at most 0x%0h", must, must | may),
                     $sformatf("0x%0h", value & bits));
      env.apb.write(reg_addr("IRQ_STATUS"), bits);
      env.apb.read(reg_addr("IRQ_STATUS"), value);
      lve_log::check_value("IRQ_STATUS bits 14 to 16 after clearing", 0, value & bits);
    endtask

    // A context with traffic: Kd into the slot DS is not using, an announced switch onto it, and
    // clean fragments under it.
    task switch_to_derived(int port, int onu);
      int result;
      int slot = 1 - ds_slot(port, onu);
      longint unsigned earlier = key_uses[port][onu][slot];
      longint unsigned frame;
      lock();
      derive(port, onu, slot, {$urandom(), $urandom(), $urandom(), $urandom()}, result,
             1'b0, int'(RES_OK));
      frame = env.next_switch_frame(port, 3);
      env.announce(port, onu, slot, frame, result);
      lve_log::check_value("announce onto a derived key", lve_reg("RES_OK"), result);
      unlock();
      expect_use(port, onu, slot, earlier, 12, "after a switch onto a derived key");
    endtask

    task traffic_up(pace_e pace = PACE_FULL);
      env.frame_cycles = 900;
      set_framers(pace, 1, 300, 10, 20);
      set_foreign(5);
      set_burst_gaps(100);
      set_sinks(SINK_RANDOM, 85);
      fork
        watch_keys();
      join_none
      env.start_traffic();
      wait_all_confirmed();
    endtask
  endclass

  // DERIVED KEYS
  class lve_test_mc_keys extends lve_mc_test;
    function new(lve_env env);
      super.new(env);
      cycles = 2000;
    endfunction

    task refusals(int port, int onu);
      int result;
      int active = ds_slot(port, onu);
      longint unsigned frame;
      lock();
      derive(port, onu, active, {$urandom(), $urandom(), $urandom(), $urandom()}, result, 1'b0,
             int'(RES_KEY_IN_USE));
      derive(port, onu, 1 - active, {$urandom(), $urandom(), $urandom(), $urandom()}, result, 1'b0,
             int'(RES_OK));
      frame = env.next_switch_frame(port, 3);
      env.announce(port, onu, 1 - active, frame, result);
      lve_log::check_value("announce onto a derived key", lve_reg("RES_OK"), result);
      derive(port, onu, 1 - active, {$urandom(), $urandom(), $urandom(), $urandom()}, result, 1'b0,
             int'(RES_KEY_PENDING));
      unlock();

      // both directions past the switch frame, and the receive grace window open
      wait_confirmed(port, env.tx_dir, frame);
      wait_confirmed(port, env.rx_dir, frame);
      lock();
      derive(port, onu, active, {$urandom(), $urandom(), $urandom(), $urandom()}, result, 1'b0,
             int'(RES_KEY_GRACE));
      unlock();
      wait_confirmed(port, env.rx_dir, frame + env.grace + 1);
      wait_confirmed(port, env.tx_dir, frame + env.grace + 1);
      lock();
      derive(port, onu, active, {$urandom(), $urandom(), $urandom(), $urandom()}, result, 1'b0,
             int'(RES_OK));
      unlock();
    endtask

    // A derive CMD write during a zeroize ends with PSLVERR, so the refusal zeroizing cannot
    // be reached through a derive. The ONU build's zeroize may end before the second write, and
    // then the derive runs and finds no session key.
    task during_zeroize(int port);
      int value, status, expected, read_word;
      bit slverr;
      lock();
      env.gate[port] = 1'b1;
      wait_cycles(20);
      set_target(port, 0, 1'b0, 1);
      expected = lve_model_command(OP_ZEROIZE, port, 0, 0, '0, 0, read_word);
      env.apb.access(1'b1, reg_addr("CMD"), lve_reg_cmd(OP_ZEROIZE, port), value, slverr);
      lve_log::check(!slverr, "zeroize CMD write", "OKAY", "PSLVERR");
      env.apb.access(1'b1, reg_addr("CMD"), lve_reg_cmd(OP_DERIVE, port), value, slverr);
      if (onus > 1 || slverr)
        lve_log::check(slverr, "derive CMD write during a zeroize", "PSLVERR", "OKAY");
      do env.apb.read(reg_addr("CMD_STATUS"), status); while (status & 1);
      if (slverr) lve_log::check_value("zeroize result", expected, (status >> 8) & 'h1F);
      else lve_log::check_value("derive after a short zeroize",
                                model_command(OP_DERIVE, int'(RES_NO_SESSION), "a derive"),
                                (status >> 8) & 'h1F);
      env.command_done_seen = 1'b1;
      for (int onu = 0; onu < onus; onu++) sk_state.delete(row_index(port, onu));
      env.gate[port] = 1'b0;
      reload(port);
      unlock();
    endtask

    virtual task body();
      int port, onu, quiet, result;
      cmac_self_check();
      bring_up($urandom_range(255));
      traffic_up();
      port = $urandom_range(env.ports - 1);
      onu = $urandom_range(env.onus_used - 1);

      // no session key, then one
      lock();
      derive(port, onu, 1, '1, result, 1'b0, int'(RES_NO_SESSION));
      for (int p = 0; p < env.ports; p++)
        for (int o = 0; o < env.onus_used; o++) sk_load(p, o, random_key());
      unlock();

      // the key load's refusals, and traffic across the switches
      refusals(port, onu);
      switch_to_derived((port + 1) % env.ports, env.onus_used - 1);

      // both slots of a context without traffic
      quiet = quiet_onu();
      lock();
      if (quiet >= env.onus_used) sk_load(port, quiet, random_key());
      derive(port, quiet, 0, '0, result);
      derive(port, quiet, 1, {$urandom(), $urandom(), $urandom(), $urandom()}, result);

      // bad arguments
      derive(port, 0, 0, '0, result, 1'b1, int'(RES_BAD_ARG));
      sk_load(port, 0, random_key(), 1'b1, 4'hF, int'(RES_BAD_ARG));
      if (onus == 1) begin
        derive(port, 1 + $urandom_range(126), 0, '0, result, 1'b0, int'(RES_BAD_ARG));
        sk_load(port, 1 + $urandom_range(126), random_key(), 1'b0, 4'hF, int'(RES_BAD_ARG));
      end
      if (env.ports < MAX_PORTS) begin
        derive(env.ports, 0, 0, '0, result, 1'b0, int'(RES_BAD_ARG));
        sk_load($urandom_range(MAX_PORTS - 1, env.ports), 0, random_key(), 1'b0, 4'hF,
                int'(RES_BAD_ARG));
      end
      unlock();

      during_zeroize(port);
      lock();
      derive(port, onu, 1 - ds_slot(port, onu), '1, result, 1'b0, int'(RES_NO_SESSION));
      unlock();
      wait_cycles(cycles);
      check_irq(0);
      finish();
    endtask
  endclass

  // MESSAGE INTEGRITY
  class lve_test_mc_mic extends lve_mc_test;
    function new(lve_env env);
      super.new(env);
    endfunction

    // One-bit changes of the message, MIC, direction and length, each a mismatch.
    task mismatches(int port, int onu);
      bit [7:0] message[$];
      bit [63:0] good;
      int result, at, length;
      bit mic8 = $urandom_range(1);
      int dir = $urandom_range(1);
      random_message($urandom_range(100, 20), message);
      length = message.size();
      write_message(message);
      mic(1'b0, port, onu, dir, message, mic8, '0, result);
      good = last_mic;

      at = $urandom_range(length - 1);
      message[at] ^= 8'h1 << $urandom_range(7);
      write_message(message);
      mic(1'b1, port, onu, dir, message, mic8, good, result, -1, 1'b0, int'(RES_MIC_MISMATCH));
      random_message(length, message);
      write_message(message);
      mic(1'b0, port, onu, dir, message, mic8, '0, result);
      good = last_mic;
      mic(1'b1, port, onu, dir, message, mic8, good ^ (64'h1 << $urandom_range(63, mic8 ? 0 : 32)),
          result, -1, 1'b0, int'(RES_MIC_MISMATCH));
      mic(1'b1, port, onu, 1 - dir, message, mic8, good, result, -1, 1'b0, int'(RES_MIC_MISMATCH));
      mic(1'b1, port, onu, dir, message, mic8, good, result, length ^ (length & -length), 1'b0,
          int'(RES_MIC_MISMATCH));
      // a 4-byte MIC leaves MIC1 out of the comparison
      if (!mic8)
        mic(1'b1, port, onu, dir, message, mic8, good ^ 64'h1, result, -1, 1'b0, int'(RES_OK));
      mic(1'b1, port, onu, dir, message, mic8, good, result, -1, 1'b0, int'(RES_OK));
    endtask

    // Buffer accesses and MIC0/MIC1 writes while a long MIC check runs end with PSLVERR and
    // leave the buffer and the MIC registers as they were.
    task busy_accesses(int port, int onu);
      bit [7:0] message[$];
      bit [63:0] given = {$urandom(), $urandom()};
      int value, status, word, expected_word, expected;
      bit slverr;
      random_message(MSG_BYTES, message);
      write_message(message);
      set_target(port, onu, 1'b0, 0);
      set_message(MSG_BYTES, 0, 1'b1);
      env.apb.write(MIC0, given[63:32]);
      env.apb.write(MIC1, given[31:0]);
      word = $urandom_range(MSG_WORDS - 1);
      expected_word = {message[4*word], message[4*word+1], message[4*word+2], message[4*word+3]};
      expected = model_command(OP_MIC_CHECK, int'(RES_MIC_MISMATCH), "a MIC check with a wrong MIC");
      mic_fails++;
      env.apb.access(1'b1, reg_addr("CMD"), lve_reg_cmd(OP_MIC_CHECK, 0), value, slverr);
      lve_log::check(!slverr, "MIC check CMD write", "accepted", "PSLVERR");
      env.coverage.mc_access_cg.sample(lve_coverage::ACCESS_BUFFER_BUSY);
      env.apb.access(1'b0, MSG_BASE + 4 * word, 0, value, slverr);
      lve_log::check(slverr && value == 0, "buffer read during a MIC command", "PSLVERR, 0",
                     $sformatf("%0d, 0x%08h", slverr, value));
      env.apb.access(1'b1, MSG_BASE + 4 * word, ~expected_word, value, slverr);
      lve_log::check(slverr, "buffer write during a MIC command", "PSLVERR", "OKAY");
      env.coverage.mc_access_cg.sample(lve_coverage::ACCESS_MIC_BUSY);
      env.apb.access(1'b1, MIC0, ~given[63:32], value, slverr);
      lve_log::check(slverr, "MIC0 write during a MIC command", "PSLVERR", "OKAY");
      env.apb.access(1'b1, MIC1, ~given[31:0], value, slverr);
      lve_log::check(slverr, "MIC1 write during a MIC command", "PSLVERR", "OKAY");
      env.apb.access(1'b1, reg_addr("CMD"), lve_reg_cmd(OP_MIC_GEN, 0), value, slverr);
      lve_log::check(slverr, "MIC generate CMD write during a MIC command", "PSLVERR", "OKAY");
      do env.apb.read(reg_addr("CMD_STATUS"), status); while (status & 1);
      env.command_done_seen = 1'b1;
      env.coverage.result_cg.sample((status >> 8) & 'h1F);
      env.coverage.mc_command(OP_MIC_CHECK, message_length, message_format, (status >> 8) & 'h1F);
      lve_log::check_value("MIC check with a wrong MIC", expected, (status >> 8) & 'h1F);
      env.apb.read(MSG_BASE + 4 * word, value);
      lve_log::check_value("buffer word after refused writes", unsigned'(expected_word), unsigned'(value));
      env.apb.read(MIC0, value);
      lve_log::check_value("MIC0 after a refused write", given[63:32], unsigned'(value));
      env.apb.read(MIC1, value);
      lve_log::check_value("MIC1 after a refused write", given[31:0], unsigned'(value));
      env.apb.read(MIC_FAILS, value);
      lve_log::check_value("MIC_FAILS", mic_fails, unsigned'(value));
    endtask

    virtual task body();
      int lengths[$] = '{0, 1, 15, 16, 17, 48, MSG_BYTES, $urandom_range(MSG_BYTES - 2, 49),
                         MSG_BYTES - 1};
      int port, onu, result;
      bit [7:0] message[$];
      cmac_self_check();
      bring_up($urandom_range(255));
      port = $urandom_range(env.ports - 1);
      onu = $urandom_range(onus - 1);

      // no session key, then a key
      mic(1'b0, port, onu, 0, message, 1'b0, '0, result, 0, 1'b0, int'(RES_NO_SESSION));
      sk_load(port, onu, random_key());

      // lengths, directions and MIC lengths
      foreach (lengths[index]) begin
        random_message(lengths[index], message);
        mic_round(port, onu, index % 2, message, index % 4 >= 2);
        if (lengths[index] == 48 || lengths[index] == 0) begin
          mic_round(port, onu, 1 - index % 2, message, index % 4 < 2);
        end
      end

      // a longer length than the buffer, and a broadcast context
      mic(1'b0, port, onu, 0, message, 1'b1, '0, result, MSG_BYTES + 1 + $urandom_range(2046),
          1'b0, int'(RES_BAD_ARG));
      mic(1'b1, port, 0, 1, message, 1'b1, '0, result, 16, 1'b1, int'(RES_BAD_ARG));

      mismatches(port, onu);
      check_irq(IRQ_MIC_MISMATCH);
      busy_accesses(port, onu);
      check_irq(IRQ_MIC_MISMATCH);
      finish();
    endtask
  endclass

  // ACCESS RULES
  class lve_test_mc_access extends lve_mc_test;
    function new(lve_env env);
      super.new(env);
    endfunction

    // One access that the rules refuse: the model must refuse it too, and the engine ends it with
    // PSLVERR and reads zero.
    task refused(bit write, int address, int data, logic [2:0] prot, string what);
      int value;
      int unsigned model_value;
      bit slverr;
      int model = lve_model_access(write, address, data, prot, model_value);
      lve_log::check_value({"model PSLVERR on ", what}, 1, model);
      if (prot[1] && address inside {[MC_TARGET:MIC1]})
        env.coverage.mc_access_cg.sample(write ? lve_coverage::ACCESS_ARGUMENT_WRITE :
                                                 lve_coverage::ACCESS_ARGUMENT_READ);
      if (prot[1] && write && address == reg_addr("CMD"))
        env.coverage.mc_access_cg.sample(data & 'hF);
      env.apb.access(write, address, data, value, slverr, prot);
      lve_log::check(slverr && value == 0, what, "PSLVERR, 0", $sformatf("%0d, 0x%08h", slverr,
                                                                         value));
    endtask

    // Every refused prot on every argument register, a buffer word and the key registers: a
    // write leaves the value, a read ends with PSLVERR and returns zero.
    task registers();
      int addresses[$];
      int value, kept;
      bit slverr;
      foreach (ARGUMENT_REGS[index]) addresses.push_back(ARGUMENT_REGS[index]);
      addresses.push_back(MSG_BASE + 4 * $urandom_range(MSG_WORDS - 1));
      addresses.push_back(MSG_BASE);
      addresses.push_back(MSG_BASE + 4 * (MSG_WORDS - 1));
      foreach (addresses[index]) begin
        env.apb.write(addresses[index], $urandom());
        env.apb.read(addresses[index], kept);
        foreach (PROT_REFUSED[prot]) begin
          refused(1'b1, addresses[index], ~kept, PROT_REFUSED[prot],
                  $sformatf("write of 0x%03h with PPROT %b", addresses[index], PROT_REFUSED[prot]));
          refused(1'b0, addresses[index], 0, PROT_REFUSED[prot],
                  $sformatf("read of 0x%03h with PPROT %b", addresses[index], PROT_REFUSED[prot]));
        end
        env.apb.read(addresses[index], value);
        lve_log::check_value($sformatf("0x%03h after refused writes", addresses[index]), unsigned'(kept), unsigned'(value));
      end
      for (int word = 0; word < 4; word++)
        foreach (PROT_REFUSED[prot])
          refused(1'b1, reg_addr($sformatf("KEY%0d", word)), $urandom(), PROT_REFUSED[prot],
                  $sformatf("KEY%0d write with PPROT %b", word, PROT_REFUSED[prot]));

      // the counters of the feature keep the rules of every other register
      foreach (PROT_REFUSED[prot])
        for (int address = MC_RESULT; address <= SK_PASSES; address += 4) begin
          int unsigned model_value;
          int model = lve_model_access(1'b0, address, 0, PROT_REFUSED[prot], model_value);
          lve_log::check(model != 1, $sformatf("model on a read of 0x%03h with PPROT %b", address,
                                               PROT_REFUSED[prot]), "OKAY", "PSLVERR");
          env.apb.access(1'b0, address, 0, value, slverr, PROT_REFUSED[prot]);
          lve_log::check(!slverr, $sformatf("read of 0x%03h with PPROT %b", address,
                                            PROT_REFUSED[prot]), "OKAY", "PSLVERR");
          if (model == 0)
            lve_log::check_value($sformatf("read of 0x%03h with PPROT %b", address,
                                           PROT_REFUSED[prot]), model_value, unsigned'(value));
        end
    endtask

    // Opcodes 5 to 11 with every refused prot: PSLVERR, CMD_STATUS and MC_RESULT as before.
    task opcodes(int port);
      int status_before, result_before, value;
      bit slverr;
      env.apb.read(reg_addr("CMD_STATUS"), status_before);
      env.apb.read(MC_RESULT, result_before);
      for (int opcode = 5; opcode <= 11; opcode++)
        foreach (PROT_REFUSED[prot]) begin
          refused(1'b1, reg_addr("CMD"), lve_reg_cmd(opcode, port), PROT_REFUSED[prot],
                  $sformatf("CMD write of opcode %0d with PPROT %b", opcode, PROT_REFUSED[prot]));
          env.apb.read(reg_addr("CMD_STATUS"), value);
          lve_log::check_value($sformatf("CMD_STATUS after a refused opcode %0d", opcode),
                               status_before, unsigned'(value));
        end
      env.apb.read(MC_RESULT, value);
      lve_log::check_value("MC_RESULT after refused CMD writes", result_before, unsigned'(value));
    endtask

    // Secure arguments, a refused rewrite of each, then the secure CMD write.
    task rewrites(int port, int onu);
      bit [7:0] message[$];
      int value, result, other;
      bit slverr;
      bit [63:0] good;
      int dir = $urandom_range(1);
      bit mic8 = $urandom_range(1);
      int length;

      random_message($urandom_range(200, 1), message);
      length = message.size();
      write_message(message);
      mic(1'b0, port, onu, dir, message, mic8, '0, result, -1, 1'b0, int'(RES_OK));
      good = last_mic;

      // every field of MC_TARGET and MC_MSG, one refused write each, before a generate
      set_target(port, onu, 1'b0, 0);
      set_message(length, dir, mic8);
      env.apb.write(MIC0, 0);
      env.apb.write(MIC1, 0);
      other = (port + 1) % MAX_PORTS;
      foreach (PROT_REFUSED[prot]) begin
        int words[$] = '{other | (onu << 8), port | (((onu + 1) & 'h7F) << 8),
                         port | (onu << 8) | (1 << 15), port | (onu << 8) | (1 << 16)};
        foreach (words[index]) begin
          env.apb.access(1'b1, MC_TARGET, words[index], value, slverr, PROT_REFUSED[prot]);
          lve_log::check(slverr, "refused MC_TARGET write", "PSLVERR", "OKAY");
        end
        words = '{(length ^ 1) | (dir << 16) | (int'(mic8) << 20),
                  length | ((1 - dir) << 16) | (int'(mic8) << 20),
                  length | (dir << 16) | ((1 - int'(mic8)) << 20)};
        foreach (words[index]) begin
          env.apb.access(1'b1, MC_MSG, words[index], value, slverr, PROT_REFUSED[prot]);
          lve_log::check(slverr, "refused MC_MSG write", "PSLVERR", "OKAY");
        end
      end
      issue(OP_MIC_GEN, port, result, last_cycles);
      lve_log::check_value("MIC generate after refused argument writes", int'(RES_OK), result);
      env.apb.read(MIC0, value);
      lve_log::check_value("MIC0 after refused argument writes", good[63:32], unsigned'(value));
      env.apb.read(MIC1, value);
      lve_log::check_value("MIC1 after refused argument writes", good[31:0], unsigned'(value));

      // MIC0 and MIC1 before a check
      env.apb.write(MIC0, good[63:32]);
      env.apb.write(MIC1, good[31:0]);
      foreach (PROT_REFUSED[prot]) begin
        env.apb.access(1'b1, MIC0, ~good[63:32], value, slverr, PROT_REFUSED[prot]);
        lve_log::check(slverr, "refused MIC0 write", "PSLVERR", "OKAY");
        env.apb.access(1'b1, MIC1, ~good[31:0], value, slverr, PROT_REFUSED[prot]);
        lve_log::check(slverr, "refused MIC1 write", "PSLVERR", "OKAY");
      end
      issue(OP_MIC_CHECK, port, result, last_cycles);
      lve_log::check_value("MIC check after refused MIC writes", int'(RES_OK), result);
    endtask

    // Slot and context words of a derive, rewritten with refused prots. The model holds Kd of
    // the secure arguments, so the traffic after the switch checks them. Slot A is in use, so a
    // slot that moved would end with in use.
    task derive_rewrites(int port, int onu);
      bit [119:0] context_bytes = {$urandom(), $urandom(), $urandom(), $urandom()};
      int slot = 1 - ds_slot(port, onu);
      int value, result, expected, read_word;
      bit slverr;
      longint unsigned frame;
      longint unsigned earlier = key_uses[port][onu][slot];
      lock();
      set_target(port, onu, 1'b0, slot);
      set_context(context_bytes);
      foreach (PROT_REFUSED[prot]) begin
        env.apb.access(1'b1, MC_TARGET, port | (onu << 8) | ((1 - slot) << 16), value, slverr,
                       PROT_REFUSED[prot]);
        lve_log::check(slverr, "refused MC_TARGET slot write", "PSLVERR", "OKAY");
        for (int word = 0; word < 4; word++) begin
          env.apb.access(1'b1, MC_CTX0 + 4 * word, $urandom(), value, slverr, PROT_REFUSED[prot]);
          lve_log::check(slverr, $sformatf("refused MC_CTX%0d write", word), "PSLVERR", "OKAY");
        end
      end
      env.gate[port] = 1'b1;
      wait_cycles(20);
      void'(derive_key(sk_key[row_index(port, onu)], context_bytes));
      expected = model_command(OP_DERIVE, -1, "a derive");
      issue(OP_DERIVE, port, result, last_cycles);
      env.gate[port] = 1'b0;
      lve_log::check_value("derive after refused argument writes", expected, result);
      lve_log::check_value("model result of that derive", int'(RES_OK), expected);
      frame = env.next_switch_frame(port, 3);
      env.announce(port, onu, slot, frame, result);
      unlock();
      expect_use(port, onu, slot, earlier, 12, "after a derive with refused argument writes");
    endtask

    // Key loads with a key register left out, and the registers cleared by every load.
    task unwritten_keys(int port, int onu);
      int result;
      longint unsigned cycles;
      bit [3:0] mask = 4'hF;
      mask[$urandom_range(3)] = 1'b0;
      lock();
      sk_load(port, onu, random_key(), 1'b0, mask, int'(RES_BAD_ARG));
      sk_load(port, onu, random_key(), 1'b0, 4'h0, int'(RES_BAD_ARG));

      // a key load whose keys are not all written is refused earlier the model sees it
      mask = 4'hF;
      mask[$urandom_range(3)] = 1'b0;
      env.apb.write(reg_addr("CMD_ENTRY"), lve_reg_entry(onu, 0, 0, 1 - ds_slot(port, onu)));
      write_keys(random_key(), mask);
      env.coverage.mc_access_cg.sample(lve_coverage::ACCESS_KEYS_KEY_LOAD);
      env.gate[port] = 1'b1;
      wait_cycles(20);
      issue(OP_KEY_LOAD, port, result, cycles);
      env.gate[port] = 1'b0;
      lve_log::check_value("key load with a key register unwritten", int'(RES_BAD_ARG), result);

      // a full load clears the registers, so a load straight after it is refused
      sk_load(port, onu, random_key());
      sk_load(port, onu, random_key(), 1'b0, 4'h0, int'(RES_BAD_ARG));
      unlock();
    endtask

    virtual task body();
      int port, onu;
      bring_up($urandom_range(255));
      traffic_up();
      port = $urandom_range(env.ports - 1);
      onu = $urandom_range(env.onus_used - 1);
      lock();
      sk_load(port, onu, random_key());
      registers();
      opcodes(port);
      unlock();
      lock();
      rewrites(port, onu);
      unlock();
      derive_rewrites(port, onu);
      unwritten_keys(port, onu);
      check_irq(0);
      finish();
    endtask
  endclass

  // ZEROIZE
  class lve_test_mc_zeroize extends lve_mc_test;
    function new(lve_env env);
      super.new(env);
      cycles = 2000;
    endfunction

    // A zeroize CMD write while a 2,048-byte MIC runs, after the given delay. The MIC ends with
    // aborted, the zeroize completes, and the zeroized port's session rows are empty after it.
    task abort_at(int mic_port, int zeroize_port, int onu, int delay, bit check);
      bit [7:0] message[$];
      bit [63:0] given = {$urandom(), $urandom()};
      int value, status, expected, read_word, result;
      bit slverr;
      random_message(MSG_BYTES, message);
      lock();
      write_message(message);
      set_target(mic_port, onu, 1'b0, 0);
      set_message(MSG_BYTES, $urandom_range(1), 1'b1);
      env.apb.write(MIC0, given[63:32]);
      env.apb.write(MIC1, given[31:0]);
      env.gate[zeroize_port] = 1'b1;
      wait_cycles(20);
      void'(model_command(check ? OP_MIC_CHECK : OP_MIC_GEN, -1, "a MIC command"));
      env.apb.access(1'b1, reg_addr("CMD"), lve_reg_cmd(check ? OP_MIC_CHECK : OP_MIC_GEN, 0), value,
                     slverr);
      lve_log::check(!slverr, "MIC CMD write", "accepted", "PSLVERR");
      wait_cycles(delay);
      lve_model_mic_abort();
      expected = lve_model_command(OP_ZEROIZE, zeroize_port, 0, 0, '0, 0, read_word);
      env.apb.access(1'b1, reg_addr("CMD"), lve_reg_cmd(OP_ZEROIZE, zeroize_port), value, slverr);
      if (!slverr) env.coverage.mc_access_cg.sample(lve_coverage::ACCESS_ZEROIZE_ABORT);
      lve_log::check(!slverr, $sformatf("zeroize CMD write %0d cycles into a MIC %s", delay,
                                        check ? "check" : "generate"), "accepted", "PSLVERR");
      do env.apb.read(reg_addr("CMD_STATUS"), status); while (status & 1);
      env.command_done_seen = 1'b1;
      env.gate[zeroize_port] = 1'b0;
      lve_log::check_value("zeroize result after an abort", expected, (status >> 8) & 'h1F);
      env.apb.read(MC_RESULT, value);
      lve_log::check_value("MC_RESULT after an abort", 'h100 | int'(RES_ABORTED), unsigned'(value));
      if (value[8]) begin
        env.coverage.result_cg.sample(value & 'h1F);
        env.coverage.mc_command(check ? OP_MIC_CHECK : OP_MIC_GEN, message_length, message_format,
                                value & 'h1F);
      end
      env.apb.read(MIC0, value);
      lve_log::check_value("MIC0 after an abort", given[63:32], unsigned'(value));
      env.apb.read(MIC1, value);
      lve_log::check_value("MIC1 after an abort", given[31:0], unsigned'(value));
      env.apb.read(MIC_FAILS, value);
      lve_log::check_value("MIC_FAILS after an abort", mic_fails, unsigned'(value));
      for (int row = 0; row < onus; row++) sk_state.delete(row_index(zeroize_port, row));
      reload(zeroize_port);
      mic(1'b0, zeroize_port, onu, 0, message, 1'b0, '0, result, 16, 1'b0, int'(RES_NO_SESSION));
      if (mic_port != zeroize_port) begin
        message = message[0:47];
        mic_round(mic_port, onu, 1, message, 1'b0);
      end
      unlock();
    endtask

    virtual task body();
      int port, onu, other, result;
      int delays[$];
      bit [7:0] message[$];
      longint unsigned span;
      bring_up($urandom_range(255));
      traffic_up();
      port = $urandom_range(env.ports - 1);
      onu = $urandom_range(env.onus_used - 1);

      // the time of a 2,048-byte MIC, so that every zeroize lands inside one
      lock();
      sk_load(port, onu, random_key());
      random_message(MSG_BYTES, message);
      write_message(message);
      mic(1'b0, port, onu, 1, message, 1'b1, '0, result, -1, 1'b0, int'(RES_OK));
      span = last_cycles;
      unlock();
      delays = '{1, 2, int'(span / 3), int'(span * 3 / 4)};

      // under traffic
      lock();
      for (int o = 0; o < env.onus_used; o++) sk_load(port, o, random_key());
      zeroize(port);
      reload(port);
      derive(port, onu, 1 - ds_slot(port, onu), '1, result, 1'b0, int'(RES_NO_SESSION));
      unlock();

      // during a MIC
      foreach (delays[index]) begin
        other = env.ports > 1 && index == 2 ? (port + 1) % env.ports : port;
        lock();
        sk_load(port, onu, random_key());
        if (other != port) sk_load(other, onu, random_key());
        unlock();
        abort_at(port, other, onu, delays[index], index % 2);
      end
      wait_cycles(cycles);
      check_irq(0);
      finish();
    endtask
  endclass

  // RESET IN MID-COMMAND
  class lve_test_mc_reset extends lve_mc_test;
    function new(lve_env env);
      super.new(env);
    endfunction

    // PREADY stays low while the reset's release passes the synchronizer, and a buffer access
    // ends with PSLVERR while the buffer is cleared.
    task first_access(int word);
      int value;
      bit slverr;
      bit ready_seen = 1'b0;
      env.coverage.mc_access_cg.sample(lve_coverage::ACCESS_BUFFER_CLEARING);
      fork
        env.apb.access(1'b0, MSG_BASE + 4 * word, 0, value, slverr);
        begin
          repeat (2) begin
            @(posedge env.ctl.clk);
            ready_seen |= env.apb_vif.pready;
          end
        end
      join
      lve_log::check(!ready_seen, "PREADY in the two cycles after the reset", "0", "1");
      lve_log::check(slverr && value == 0, "buffer read in the first cycle after the reset",
                     "PSLVERR, 0", $sformatf("%0d, 0x%08h", slverr, value));
      env.apb.access(1'b1, MSG_BASE + 4 * word, 32'h5A5A_A5A5, value, slverr);
      lve_log::check(slverr, "buffer write while the buffer is cleared", "PSLVERR", "OKAY");
      env.apb.read(MC_TARGET, value);
      lve_log::check_value("MC_TARGET after the reset", 0, unsigned'(value));
      env.apb.read(MC_RESULT, value);
      lve_log::check_value("MC_RESULT after the reset", 0, unsigned'(value));
    endtask

    task reset_during(int opcode, int delay, int rows[$]);
      bit [7:0] message[$];
      int value, word, result;
      bit slverr;
      random_message(MSG_BYTES, message);
      write_message(message);
      word = $urandom_range(MSG_WORDS - 1);
      set_target(rows[0] / onus, rows[0] % onus, 1'b0, 1);
      set_context({$urandom(), $urandom(), $urandom(), $urandom()});
      set_message(MSG_BYTES, 0, 1'b1);
      if (opcode == OP_SK_LOAD) write_keys(random_key());
      env.apb.access(1'b1, reg_addr("CMD"), lve_reg_cmd(opcode, 0), value, slverr);
      lve_log::check(!slverr, $sformatf("CMD write of opcode %0d", opcode), "accepted", "PSLVERR");
      wait_cycles(delay);
      env.reset($urandom_range(8, 2));
      sk_state.delete();
      mic_fails = 0;
      sk_corrected = 0;
      sk_poisoned = 0;
      first_access(word);
      env.wait_ready();
      env.configure(env.policy);
      env.apb.read(MSG_BASE + 4 * word, value);
      lve_log::check_value("buffer word after the reset", 0, unsigned'(value));
      check_sk_counts();
      env.apb.read(MIC_FAILS, value);
      lve_log::check_value("MIC_FAILS after the reset", 0, unsigned'(value));
      foreach (rows[index]) begin
        mic(1'b0, rows[index] / onus, rows[index] % onus, 0, message, 1'b0, '0, result, 0, 1'b0,
            int'(RES_NO_SESSION));
        derive(rows[index] / onus, rows[index] % onus, 1, '1, result, 1'b0, int'(RES_NO_SESSION));
      end
    endtask

    virtual task body();
      int rows[$];
      bring_up($urandom_range(255));
      for (int index = 0; index < 3; index++) begin
        int port = $urandom_range(env.ports - 1);
        int onu = $urandom_range(onus - 1);
        sk_load(port, onu, random_key());
        rows.push_back(row_index(port, onu));
      end
      reset_during(OP_DERIVE, $urandom_range(40, 2), rows);
      foreach (rows[index]) sk_load(rows[index] / onus, rows[index] % onus, random_key());
      reset_during(OP_MIC_GEN, $urandom_range(600, 2), rows);
      reset_during(OP_SK_LOAD, $urandom_range(8, 1), rows);
      for (int port = 0; port < env.ports; port++) env.provision(port);
      check_irq(0);
      finish();
    endtask
  endclass

  // SESSION-KEY STORE PROTECTION
  class lve_test_mc_ecc extends lve_mc_test;
    function new(lve_env env);
      super.new(env);
    endfunction

    task mic_on(int row, int must);
      bit [7:0] message[$];
      int result;
      random_message($urandom_range(64), message);
      write_message(message);
      mic(1'b0, row / onus, row % onus, $urandom_range(1), message, $urandom_range(1), '0, result,
          -1, 1'b0, must);
    endtask

    // One event of each source, kind and set of halves: one flip in each half named, or two for
    // a poisoning, read by a MIC with the scrub off or by the scrub alone.
    task sk_event(int row, bit scrub, bit uncorrectable, bit [1:0] halves);
      int positions[$];
      ecc_control(1'b0, 4);
      sk_load(row / onus, row % onus, random_key());
      for (int half = 0; half < 2; half++) begin
        int first, second;
        if (!halves[half]) continue;
        first = sk_position(half);
        positions.push_back(first);
        if (uncorrectable) begin
          do second = sk_position(half); while (second == first);
          positions.push_back(second);
        end
      end
      sk_flip(row, positions);
      if (scrub) begin
        ecc_control(1'b1, 4);
        sk_settle();
        ecc_control(1'b0, 4);
      end else begin
        mic_on(row, uncorrectable ? int'(RES_SK_UNCORR) : int'(RES_OK));
      end
      check_sk_counts(row, halves, uncorrectable, scrub);
    endtask

    // Distinct valid rows, spread over the store. Row 255, which a macro store keeps in
    // flops beside its zero row, is always one of them where the store has it.
    function void pick_rows(int count, ref int rows[$]);
      if (env.ports * onus > 255) rows.push_back(255);
      while (rows.size() < count) begin
        int row = $urandom_range(env.ports * onus - 1);
        if (!(row inside {rows})) rows.push_back(row);
      end
    endfunction

    virtual task body();
      int rows[$];
      int value, result;
      bit [63:0] good;
      bring_up($urandom_range(255));
      if (onus == 1) begin
        rows.push_back(0);
        rows.push_back(0);
        rows.push_back(0);
      end else begin
        pick_rows(3, rows);
      end

      // found by a command, with the scrub off
      ecc_control(1'b0, 4);
      sk_load(rows[0] / onus, rows[0] % onus, random_key());
      sk_flip(rows[0], '{sk_position(0)});
      mic_on(rows[0], int'(RES_OK));
      check_sk_counts(rows[0], 1, 1'b0, 0);
      check_irq(IRQ_SK_CORRECTED);
      mic_on(rows[0], int'(RES_OK));
      check_sk_counts(rows[0], 1, 1'b0, 0);

      begin
        int first = sk_position(1);
        int second;
        do second = sk_position(1); while (second == first);
        sk_load(rows[1] / onus, rows[1] % onus, random_key());
        sk_flip(rows[1], '{first, second});
      end
      mic_on(rows[1], int'(RES_SK_UNCORR));
      check_sk_counts(rows[1], 2, 1'b1, 0);
      derive(rows[1] / onus, rows[1] % onus, 1, '1, result, 1'b0, int'(RES_SK_UNCORR));
      mic_on(rows[1], int'(RES_SK_UNCORR));
      check_sk_counts(rows[1], 2, 1'b1, 0);
      check_irq(IRQ_SK_POISONED);

      // a load clears the poisoning
      sk_load(rows[1] / onus, rows[1] % onus, random_key());
      mic_on(rows[1], int'(RES_OK));

      // found by the scrub
      sk_load(rows[2] / onus, rows[2] % onus, random_key());
      sk_flip(rows[2], '{sk_position(0), sk_position(1)});
      ecc_control(1'b1, 4);
      sk_settle();
      check_sk_counts(rows[2], 3, 1'b0, 1);
      check_pass_time();
      mic_on(rows[2], int'(RES_OK));
      begin
        int first = sk_position(0);
        int second;
        do second = sk_position(0); while (second == first);
        sk_flip(rows[2], '{first, second});
      end
      sk_settle();
      check_sk_counts(rows[2], 1, 1'b1, 1);
      mic_on(rows[2], int'(RES_SK_UNCORR));
      check_sk_counts();
      check_irq(IRQ_SK_CORRECTED | IRQ_SK_POISONED);

      // a session-key load armed by ECC_INJECT[28], one flip then two in a half
      ecc_control(1'b0, 4);
      for (int round = 0; round < 2; round++) begin
        int port = rows[0] / onus;
        int first = sk_position(round);
        int second;
        int word;
        bit [7:0] message[$];
        do second = sk_position(round); while (second == first);
        word = lve_reg_ecc_inject(first, second, 1'b1, round, port) | (1 << 28);
        env.apb.write(reg_addr("ECC_INJECT"), word);
        sk_load(port, rows[0] % onus, random_key());
        env.apb.read(reg_addr("ECC_INJECT"), value);
        lve_log::check_value("ECC_INJECT.armed after an armed session-key load", 0, value >> 31);
        // the model does not know bit 28, so it is told the port is disarmed
        env.apb.write(reg_addr("ECC_INJECT"), 0);
        begin
          int row = rows[0];
          flips[row] = '{0, 0};
          flips[row][round] = round ? 2 : 1;
        end
        mic_on(rows[0], round ? int'(RES_SK_UNCORR) : int'(RES_OK));
        check_sk_counts(rows[0], round ? 2 : 1, round, 0);
      end

      // every source, kind and set of halves
      for (int scrub = 0; scrub < 2; scrub++)
        for (int uncorrectable = 0; uncorrectable < 2; uncorrectable++)
          for (int halves = 1; halves <= 3; halves++) sk_event(rows[2], scrub, uncorrectable, halves);
      check_irq(IRQ_SK_CORRECTED | IRQ_SK_POISONED);
      env.ecc_control(1'b1, SCRUB_INTERVAL_RESET);
      finish();
    endtask
  endclass

  // TIMING
  class lve_test_mc_timing extends lve_mc_test;
    longint unsigned worst[string];

    function new(lve_env env);
      super.new(env);
    endfunction

    function void record(string what, longint unsigned cycles, longint unsigned limit);
      if (!worst.exists(what) || cycles > worst[what]) worst[what] = cycles;
      lve_log::check(cycles <= limit, $sformatf("%s time", what), $sformatf("at most %0d cycles",
                                                                             limit),
                     $sformatf("%0d cycles", cycles));
      lve_log::note($sformatf("%s: %0d cycles (limit %0d)", what, cycles, limit));
    endfunction

    // A key load and a derive of the same slot, then MICs of 48 and 2,048 bytes. A scrub step
    // at the CMD write may add 4 cycles, and the poll of CMD_STATUS 2 more.
    task measure(string load_name);
      int port = $urandom_range(env.ports - 1);
      int onu = $urandom_range(env.onus_used - 1);
      int result, read_word, expected;
      bit [127:0] key;
      longint unsigned load_cycles;
      bit [7:0] message[$];
      int lengths[4] = '{48, MSG_BYTES, 48, MSG_BYTES};
      int slot;
      for (int round = 0; round < 2; round++) begin
        lock();
        slot = 1 - ds_slot(port, onu);
        key = random_key();
        env.command_arguments(OP_KEY_LOAD, 0, lve_reg_entry(onu, 0, 0, slot), key, 0);
        expected = lve_model_command(OP_KEY_LOAD, port, 0, lve_reg_entry(onu, 0, 0, slot), key, 0,
                                     read_word);
        issue(OP_KEY_LOAD, port, result, load_cycles);
        lve_log::check_value("key load for timing", expected, result);
        derive(port, onu, slot, {$urandom(), $urandom(), $urandom(), $urandom()}, result, 1'b0,
               int'(RES_OK), 1'b0);
        unlock();
        record({"key derive less key load, ", load_name}, last_cycles > load_cycles ?
               last_cycles - load_cycles : 0, 60 + 4 + 2);
        lve_log::note($sformatf("key load %0d cycles, key derive %0d cycles", load_cycles,
                                last_cycles));
      end
      foreach (sk_state[row]) begin
        port = row / onus;
        onu = row % onus;
        break;
      end
      foreach (lengths[index]) begin
        lock();
        random_message(lengths[index], message);
        write_message(message);
        for (int check = 0; check < 2; check++) begin
          mic(check, port, onu, index % 2, message, index < 2, last_mic, result, -1, 1'b0,
              int'(RES_OK));
          record($sformatf("MIC %s of %0d bytes, %s", check ? "check" : "generate",
                           lengths[index], load_name), last_cycles,
                 120 + 24 * ((lengths[index] + 15) / 16) + 4 + 2);
        end
        unlock();
      end
    endtask

    virtual task body();
      bring_up($urandom_range(255));
      for (int port = 0; port < env.ports; port++)
        for (int onu = 0; onu < env.onus_used; onu++) sk_load(port, onu, random_key());
      measure("fragment path idle");
      env.frame_cycles = 900;
      set_framers(PACE_FULL, 1, 300, 30, 10);
      set_sinks(SINK_READY, 100);
      fork
        watch_keys();
      join_none
      env.start_traffic();
      wait_all_confirmed();
      measure("fragment path at full load");
      foreach (worst[what]) lve_log::note($sformatf("worst %s: %0d cycles", what, worst[what]));
      check_irq(0);
      finish();
    endtask
  endclass

  function automatic lve_test lve_mc_test_factory(string name, lve_env env);
    lve_test_mc_keys    mc_keys;
    lve_test_mc_mic     mc_mic;
    lve_test_mc_access  mc_access;
    lve_test_mc_zeroize mc_zeroize;
    lve_test_mc_reset   mc_reset;
    lve_test_mc_ecc     mc_ecc;
    lve_test_mc_timing  mc_timing;
    case (name)
      "mc_keys": begin
        mc_keys = new(env);
        return mc_keys;
      end
      "mc_mic": begin
        mc_mic = new(env);
        return mc_mic;
      end
      "mc_access": begin
        mc_access = new(env);
        return mc_access;
      end
      "mc_zeroize": begin
        mc_zeroize = new(env);
        return mc_zeroize;
      end
      "mc_reset": begin
        mc_reset = new(env);
        return mc_reset;
      end
      "mc_ecc": begin
        mc_ecc = new(env);
        return mc_ecc;
      end
      "mc_timing": begin
        mc_timing = new(env);
        return mc_timing;
      end
      default: return null;
    endcase
  endfunction

endpackage
