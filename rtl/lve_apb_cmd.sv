// Command checks, issue and completion behind the CMD register, with the KEY and SEED words.
module lve_apb_cmd
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = LVE_CFG_DEFAULT,
    parameter type mc_req_t = lve_mc_req_t,
    parameter type mc_rsp_t = lve_mc_rsp_t,
    localparam int unsigned PORT_SEL_W = 3
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic            [           31:0] pwdata_i,
    input  logic            [            1:0] key_index_i,     // KEY0 to KEY3
    input  logic                              secure_i,
    input  logic                              write_ok_i,
    input  logic                              cmd_hit_i,
    input  logic                              key_hit_i,
    input  logic                              ready_i,
    input  logic                              selftest_done_i,
    input  logic                              seeded_i,
    input  logic                              seed_write_i,    // a SEED write that takes effect
    input  logic            [            1:0] seed_index_i,    // SEED0 to SEED3
    output logic                              seed_refused_o,  // a SEED3 write would be refused
    output logic                              seed_take_o,
    output logic            [     SEED_W-1:0] seed_o,
    input  logic            [  PORT_ID_W-1:0] arg_port_id_i,
    input  logic            [      ONU_W-1:0] arg_onu_i,
    input  logic                              arg_bcast_i,
    input  logic                              arg_encrypt_i,
    input  logic                              arg_slot_i,
    input  logic            [     FCNT_W-1:0] arg_frame_i,
    input  logic            [    GRACE_W-1:0] grace_i,
    input  logic            [  MC_PORT_W-1:0] mc_port_i,
    input  logic            [      ONU_W-1:0] mc_onu_i,
    input  logic                              mc_bcast_i,
    input  logic                              mc_slot_i,
    input  logic            [  MSG_LEN_W-1:0] mc_length_i,
    input  logic                              inject_write_i,
    input  logic                              inject_session_i,
    input  logic            [  CFG.ports-1:0] inject_armed_i,
    input  logic            [            1:0] inject_flip_i,
    input  logic            [  ECC_POS_W-1:0] inject_pos_b_i,
    input  logic            [  ECC_POS_W-1:0] inject_pos_a_i,
    output lve_ecc_inject_t                   session_inject_o,
    output logic            [  CFG.ports-1:0] disarm_o,        // clears the port's ECC_INJECT[31]
    output logic                              refused_o,       // the CMD write is refused
    output logic                              msg_busy_o,      // a MIC command runs
    output logic                              busy_o,
    output logic                              done_o,
    output lve_result_e                       result_o,
    output logic            [           31:0] read_word_o,
    output logic                              ended_o,         // CMD_DONE interrupt
    output logic            [  CFG.ports-1:0] cmd_valid_o,
    output lve_cmd_t                          cmd_o,
    input  logic            [  CFG.ports-1:0] cmd_ready_i,
    input  logic            [  CFG.ports-1:0] rsp_valid_i,
    input  lve_cmd_rsp_t                      rsp_i          [CFG.ports],
    output logic                              mc_start_o,
    output lve_cmd_op_e                       start_op_o,
    output logic            [  MC_PORT_W-1:0] start_port_o,
    output logic            [      KEY_W-1:0] key_o,
    output logic                              mic_load_o,
    output logic                              mic_fail_o,
    output logic                              mc_result_valid_o,
    output lve_result_e                       mc_result_o,
    input  logic                              mc_req_valid_i,
    input  mc_req_t                           mc_req_i,
    input  logic                              mc_rsp_valid_i,
    input  mc_rsp_t                           mc_rsp_i,
    input  logic                              mc_busy_i
);

  localparam int unsigned KEY_WORDS = KEY_W / 32;
  localparam logic [1:0] SEED_LAST = 2'(SEED_WORDS - 1);

  // STATE
  logic [31:0] key_q[KEY_WORDS];
  logic [KEY_WORDS-1:0] key_written_q;
  logic [CFG.ports-1:0] cmd_valid_q;
  lve_cmd_t cmd_q;
  logic [PORT_SEL_W-1:0] cmd_port_q;
  lve_cmd_op_e cmd_op_q;  // as written to CMD
  logic cmd_busy_q;
  logic cmd_done_q;
  lve_result_e cmd_result_q;
  lve_result_e part_result_q;  // first result that was not ok, of the answers so far
  logic port_wait_q;  // a port owes the running command its answer
  logic unit_wait_q;  // the management unit owes it
  logic [31:0] read_word_q;
  logic session_inject_used_q;  // the running session-key load took the arming

  // COMMAND DECODE
  lve_cmd_op_e start_op;
  logic start_mc;  // opcodes 8 to 11, arguments from the MC registers
  logic start_message;
  logic start_takes_key;
  logic [PORT_SEL_W-1:0] start_port;
  logic start_names_onu;
  logic start_bad;
  logic start_unseeded;
  logic start_ends;  // the command ends at its CMD write
  lve_result_e start_result;
  logic start_secure_only;
  logic start_abort;  // a zeroize that ends the running MIC command
  logic msg_busy;
  logic cmd_refused;
  logic mic_load;
  logic mic_fail;
  logic mic_fail_q;
  logic mc_start;  // the CMD write sends the unit a request
  lve_ecc_inject_t session_inject;
  logic [KEY_W-1:0] key_words;

  assign start_op = lve_cmd_op_e'(pwdata_i[3:0]);
  assign start_message = (start_op == CMD_MIC_GEN) || (start_op == CMD_MIC_CHECK);
  assign start_mc = (start_op == CMD_SK_LOAD) || (start_op == CMD_DERIVE) || start_message;
  assign start_takes_key = (start_op == CMD_KEY_LOAD) || (start_op == CMD_SK_LOAD);
  assign start_port = start_mc ? PORT_SEL_W'(mc_port_i) : pwdata_i[10:8];
  assign start_names_onu = (start_op == CMD_CLS_INSERT) || (start_op == CMD_CLS_MODIFY)
                         || (start_op == CMD_KEY_LOAD) || (start_op == CMD_ANNOUNCE);

  // A build with fewer ONUs than the field can name refuses the others. The
  // broadcast context keeps its own address, the broadcast bit, and has no session key.
  assign start_bad = (32'(start_port) >= CFG.ports) || (start_op == CMD_NOP)
                   || (32'(start_op) > 32'(CMD_MIC_CHECK))
                   || (start_names_onu && !arg_bcast_i && (32'(arg_onu_i) >= CFG.onus))
                   || (start_mc && (mc_bcast_i || (32'(mc_onu_i) >= CFG.onus)))
                   || (start_message && (32'(mc_length_i) > MSG_BYTES))
                   || (start_takes_key && (key_written_q != '1));

  // Not seeded is judged ahead of every other result, so no secret key enters a pipeline or
  // the core while the masks are still those of the fixed start state.
  assign start_unseeded = CFG.masked && !seeded_i
                        && ((start_op == CMD_KEY_LOAD) || (start_op == CMD_SK_LOAD)
                            || (start_op == CMD_DERIVE));
  assign start_ends = start_bad || start_unseeded;
  assign start_result = start_unseeded ? RES_NOT_SEEDED : RES_BAD_ARG;

  assign start_secure_only = (32'(start_op) >= 32'(CMD_KEY_LOAD))
                           && (32'(start_op) <= 32'(CMD_MIC_CHECK));
  assign msg_busy = cmd_busy_q && ((cmd_op_q == CMD_MIC_GEN) || (cmd_op_q == CMD_MIC_CHECK));

  // A zeroize that would end with bad argument cannot abort, so it is refused like any
  // other CMD write while busy.
  assign start_abort = msg_busy && (start_op == CMD_ZEROIZE) && !start_bad;
  assign cmd_refused = !ready_i || (cmd_busy_q && !start_abort) || (start_secure_only && !secure_i);

  // COMMAND FLOW
  logic cmd_start;
  logic port_rsp;
  logic unit_rsp;  // the unit's answer to the running command
  logic unit_rsp_aborted;  // a MIC command ended by an accepted zeroize
  logic derive_load;
  logic cmd_end;
  logic cmd_mc;
  logic key_clear;
  lve_result_e end_result;
  lve_cmd_rsp_t rsp_selected;

  assign cmd_start = write_ok_i && cmd_hit_i;
  assign mc_start  = cmd_start && !start_ends && (32'(start_op) >= 32'(CMD_ZEROIZE));
  assign key_words = {key_q[0], key_q[1], key_q[2], key_q[3]};

  always_comb begin
    rsp_selected = '0;
    for (int port = 0; port < int'(CFG.ports); port++) begin
      if (cmd_port_q == PORT_SEL_W'(port)) begin
        rsp_selected = rsp_selected | rsp_i[port];
      end
    end
  end

  assign port_rsp = port_wait_q && ((rsp_valid_i & (CFG.ports'(1) << cmd_port_q)) != '0);

  // A MIC answer that meets or follows an accepted zeroize is taken as aborted, whatever it
  // carries, so MIC0, MIC1 and MIC_FAILS stay as they were.
  assign unit_rsp_aborted = mc_rsp_valid_i
                          && ((mc_rsp_i.op == MC_MIC_GEN) || (mc_rsp_i.op == MC_MIC_CHECK))
                          && ((cmd_op_q == CMD_ZEROIZE) || (cmd_start && start_abort));
  assign unit_rsp = unit_wait_q && mc_rsp_valid_i && !unit_rsp_aborted;
  assign derive_load = unit_rsp && (cmd_op_q == CMD_DERIVE) && (mc_rsp_i.result == RES_OK);

  // The first answer that is not ok gives the result, the port's ahead of the unit's.
  always_comb begin
    end_result = part_result_q;
    if (port_rsp && (end_result == RES_OK)) end_result = rsp_selected.result;
    if (unit_rsp && (end_result == RES_OK)) end_result = mc_rsp_i.result;
  end

  assign cmd_end = (port_rsp || unit_rsp) && (port_rsp || !port_wait_q)
                 && (unit_rsp || !unit_wait_q) && !derive_load;
  assign cmd_mc = (32'(cmd_op_q) >= 32'(CMD_SK_LOAD)) && (32'(cmd_op_q) <= 32'(CMD_MIC_CHECK));

  assign mic_load = unit_rsp && (cmd_op_q == CMD_MIC_GEN) && (mc_rsp_i.result == RES_OK);
  assign mic_fail = unit_rsp && (cmd_op_q == CMD_MIC_CHECK)
                  && (mc_rsp_i.result == RES_MIC_MISMATCH);
  assign mc_result_valid_o = (cmd_end && cmd_mc) || (cmd_start && start_ends && start_mc)
                           || unit_rsp_aborted;
  assign mc_result_o = unit_rsp_aborted ? RES_ABORTED
                     : (cmd_start && start_ends) ? start_result : end_result;

  // The key words are wiped when a key load or session-key load ends, whatever its result,
  // and the wipe wins over a key write in the same cycle. The key load of a derive leaves
  // them, because its key never passed through them.
  assign key_clear = (cmd_end && ((cmd_op_q == CMD_KEY_LOAD) || (cmd_op_q == CMD_SK_LOAD)))
                   || (cmd_start && start_ends && start_takes_key);

  // SESSION ARMING OF THE START PORT
  always_comb begin
    session_inject = '{
        armed: 1'b0,
        flip: inject_flip_i,
        pos_b: inject_pos_b_i,
        pos_a: inject_pos_a_i
    };
    for (int port = 0; port < int'(CFG.ports); port++) begin
      if (start_port == PORT_SEL_W'(port)) begin
        session_inject.armed = inject_armed_i[port] && inject_session_i;
      end
    end
  end

  // COMMAND STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q      <= '0;
      cmd_q            <= '0;
      cmd_port_q       <= '0;
      cmd_op_q         <= CMD_NOP;
      cmd_busy_q       <= 1'b0;
      cmd_done_q       <= 1'b0;
      cmd_result_q     <= RES_OK;
      part_result_q    <= RES_OK;
      port_wait_q      <= 1'b0;
      unit_wait_q      <= 1'b0;
      read_word_q      <= '0;
    end else begin
      cmd_valid_q <= cmd_valid_q & ~cmd_ready_i;

      if (port_rsp) port_wait_q <= 1'b0;
      if (unit_rsp) unit_wait_q <= 1'b0;
      if (port_rsp || unit_rsp) part_result_q <= end_result;

      // Derive: the unit's key goes to the port as a key load of the target slot.
      if (derive_load) begin
        port_wait_q <= 1'b1;
        cmd_valid_q <= CFG.ports'(1) << cmd_port_q;
        cmd_q.key   <= mc_rsp_i.key;
      end

      if (cmd_end) begin
        cmd_busy_q   <= 1'b0;
        cmd_done_q   <= 1'b1;
        cmd_result_q <= end_result;
        cmd_q.key    <= '0;
        if (cmd_op_q == CMD_CLS_READ) begin
          read_word_q <= {
            rsp_selected.row,
            5'd0,
            rsp_selected.in_stash,
            rsp_selected.way,
            5'd0,
            rsp_selected.entry.valid,
            rsp_selected.entry.encrypt,
            rsp_selected.entry.bcast,
            1'b0,
            rsp_selected.entry.onu
          };
        end
      end

      if (cmd_start) begin
        cmd_done_q    <= 1'b0;
        cmd_op_q      <= start_op;
        cmd_port_q    <= start_port;
        part_result_q <= RES_OK;
        if (start_ends) begin
          cmd_done_q   <= 1'b1;
          cmd_result_q <= start_result;
        end else begin
          cmd_busy_q       <= 1'b1;
          port_wait_q      <= 32'(start_op) <= 32'(CMD_ZEROIZE);
          unit_wait_q      <= 32'(start_op) >= 32'(CMD_ZEROIZE);
          if (32'(start_op) <= 32'(CMD_ZEROIZE)) begin
            cmd_valid_q <= CFG.ports'(1) << start_port;
          end
          cmd_q.op      <= (start_op == CMD_DERIVE) ? CMD_KEY_LOAD : start_op;
          cmd_q.port_id <= arg_port_id_i;
          cmd_q.onu     <= start_mc ? mc_onu_i : arg_onu_i;
          cmd_q.bcast   <= !start_mc && arg_bcast_i;
          cmd_q.encrypt <= arg_encrypt_i;
          cmd_q.slot    <= start_mc ? mc_slot_i : arg_slot_i;
          cmd_q.key     <= (start_op == CMD_KEY_LOAD) ? key_words : '0;
          cmd_q.frame   <= arg_frame_i;
          cmd_q.grace   <= grace_i;
        end
      end
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o       = cmd_q;

  // SESSION-KEY INJECTION
  // The arming is spent when the load that took it ends, unless ECC_INJECT was written since.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      session_inject_used_q <= 1'b0;
    end else if (inject_write_i) begin
      session_inject_used_q <= 1'b0;
    end else if (cmd_start && !start_ends && (start_op == CMD_SK_LOAD)) begin
      session_inject_used_q <= session_inject.armed;
    end
  end

  // An accepted zeroize disarms its port at the CMD write, for a key load as for a
  // session-key load, so a later ECC_INJECT write stays armed.
  always_comb begin
    disarm_o = '0;
    if (cmd_end && (cmd_op_q == CMD_SK_LOAD) && session_inject_used_q) begin
      disarm_o = CFG.ports'(1) << cmd_port_q;
    end
    if (cmd_start && !start_bad && (start_op == CMD_ZEROIZE)) begin
      disarm_o = disarm_o | (CFG.ports'(1) << start_port);
    end
  end

  // KEY WORDS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_written_q <= '0;
      for (int word = 0; word < int'(KEY_WORDS); word++) begin
        key_q[word] <= '0;
      end
    end else if (key_clear) begin
      key_written_q <= '0;
      for (int word = 0; word < int'(KEY_WORDS); word++) begin
        key_q[word] <= '0;
      end
    end else if (write_ok_i && key_hit_i) begin
      key_q[key_index_i]         <= pwdata_i;
      key_written_q[key_index_i] <= 1'b1;
    end
  end

  // SEED WORDS
  // The last word is kept like the others, so that the take and the seed leave from registers
  // a cycle after its write. The words clear in that cycle, and no access phase can fall in it.
  logic [SEED_WORDS-1:0] seed_written_q;

  if (CFG.masked) begin : g_seed
    logic [31:0] seed_q[SEED_WORDS];
    logic seed_take_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seed_take_q    <= 1'b0;
        seed_written_q <= '0;
        for (int word = 0; word < int'(SEED_WORDS); word++) begin
          seed_q[word] <= '0;
        end
      end else begin
        seed_take_q <= seed_write_i && (seed_index_i == SEED_LAST);
        if (seed_take_q) begin
          seed_written_q <= '0;
          for (int word = 0; word < int'(SEED_WORDS); word++) begin
            seed_q[word] <= '0;
          end
        end else if (seed_write_i) begin
          seed_q[seed_index_i]         <= pwdata_i;
          seed_written_q[seed_index_i] <= 1'b1;
        end
      end
    end

    for (genvar word = 0; word < SEED_WORDS; word++) begin : g_word
      assign seed_o[SEED_W-1-32*word-:32] = seed_q[word];
    end

    assign seed_take_o = seed_take_q;
  end else begin : g_no_seed
    assign seed_written_q = '0;
    assign seed_take_o    = 1'b0;
    assign seed_o         = '0;

    logic unused_seed;
    assign unused_seed = ^{seed_write_i, seed_index_i};
  end

  assign seed_refused_o = (seed_index_i == SEED_LAST) && (seed_written_q[SEED_WORDS-2:0] != '1);

  // Only the opcodes and the key are read here, and the request only by the assertions.
  logic unused_fields;
  assign unused_fields = ^{mc_req_i, mc_rsp_i.mic};

  // OUTPUTS
  assign session_inject_o = session_inject;
  assign refused_o        = cmd_refused;
  assign msg_busy_o       = msg_busy;
  assign busy_o           = cmd_busy_q;
  assign done_o           = cmd_done_q;
  assign result_o         = cmd_result_q;
  // A mismatch is counted and raised a cycle late. It depends on a zeroize CMD write in its own
  // cycle, and the saturating count behind it did not fit that cycle in the 25G build.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mic_fail_q <= 1'b0;
    end else begin
      mic_fail_q <= mic_fail;
    end
  end

  assign read_word_o      = read_word_q;
  assign ended_o          = cmd_end || (cmd_start && start_ends);
  assign mc_start_o       = mc_start;
  assign start_op_o       = start_op;
  assign start_port_o     = MC_PORT_W'(start_port);
  assign key_o            = key_words;
  assign mic_load_o       = mic_load;
  assign mic_fail_o       = mic_fail_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  cmd_one_port_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cmd_valid_q));

  cmd_valid_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cmd_valid_q != '0) |-> cmd_busy_q);

  cmd_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((cmd_valid_q & ~cmd_ready_i) != '0) |=> (cmd_valid_q == $past(
      cmd_valid_q
  )) && (cmd_q == $past(
      cmd_q
  )));

  rsp_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rsp_valid_i != '0) |-> port_wait_q && (rsp_valid_i == (CFG.ports'(1) << cmd_port_q)));

  busy_or_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cmd_busy_q && cmd_done_q));

  unit_rsp_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mc_rsp_valid_i |-> unit_wait_q);

  mc_request_allowed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mc_req_valid_i |-> selftest_done_i && cmd_busy_q && unit_wait_q
      && (!mc_busy_i || ((mc_req_i.op == MC_ZEROIZE) && (cmd_op_q == CMD_ZEROIZE))));

  busy_write_only_abort_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_start && cmd_busy_q |-> (start_op == CMD_ZEROIZE) && msg_busy && secure_i);

  abort_answered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_start && start_abort |-> ##[0:4] mc_rsp_valid_i
      && ((mc_rsp_i.op == MC_MIC_GEN) || (mc_rsp_i.op == MC_MIC_CHECK)));

  aborted_leaves_mic_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    unit_rsp_aborted |-> !mic_load && !mic_fail);

  // The derived key lives only in the command register, and only while its load is out.
  command_key_private_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cmd_q.key != '0) |-> cmd_busy_q && port_wait_q && (cmd_q.op == CMD_KEY_LOAD));

  derive_key_unread_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mc_rsp_valid_i && (mc_rsp_i.op == MC_DERIVE) && !(write_ok_i && key_hit_i)
    |=> $stable(key_words) && $stable(read_word_q)
      && $stable(key_written_q));

  key_cleared_at_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_end |=> cmd_q.key == '0);

  if (CFG.masked) begin : g_seed_checks
    unseeded_no_effect_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_start && start_unseeded |-> !mc_start && (key_clear == start_takes_key)
        ##1 (cmd_valid_q == '0) && !cmd_busy_q && cmd_done_q && (cmd_result_q == RES_NOT_SEEDED));
  end else begin : g_unmasked_checks
    never_unseeded_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cmd_result_q != RES_NOT_SEEDED) && !start_unseeded);
  end

  seed_take_complete_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seed_take_o |-> $past(seed_write_i && (seed_index_i == SEED_LAST)
      && (seed_written_q == SEED_WORDS'(2 ** (SEED_WORDS - 1) - 1))));

  seed_take_one_cycle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seed_take_o |=> !seed_take_o);

  seed_cleared_after_take_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seed_take_o |=> (seed_o == '0) && (seed_written_q == '0));

  seed_no_write_in_take_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seed_take_o |-> !seed_write_i);

  seed_refused_not_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seed_write_i |-> !seed_refused_o);

  seed_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !seed_write_i && !seed_take_o |=> $stable(seed_o) && $stable(seed_written_q) && !seed_take_o);

  key_words_cleared_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_clear |=> (key_words == '0) && (key_written_q == '0));
`endif

endmodule
