package lve_tb_tests_pkg;

  import lve_pkg::*;
  import lve_tb_pkg::*;

  class lve_test;
    lve_env          env;
    longint unsigned cycles = 8000;
    longint unsigned cycle_limit = 400000;
    longint unsigned stall_limit = 20000;
    bit              apb_lock;

    function new(lve_env env);
      this.env = env;
    endfunction

    virtual task body();
    endtask

    task wait_cycles(longint unsigned count);
      repeat (count) @(posedge env.ctl.clk);
    endtask

    task bring_up(int policy);
      env.reset();
      env.wait_ready();
      env.check_identity();
      env.configure(policy);
      for (int port = 0; port < env.ports; port++) env.provision(port);
    endtask

    task finish();
      env.stop_traffic();
      lock();
      env.final_checks();
      env.report_traffic();
      unlock();
    endtask

    task lock();
      while (apb_lock) @(posedge env.ctl.clk);
      apb_lock = 1'b1;
    endtask

    task unlock();
      apb_lock = 1'b0;
    endtask

    function bit busy();
      for (int pd = 0; pd < 2 * env.ports; pd++)
        if (env.coverage.in_packet[pd]) return 1'b1;
      return env.scoreboard.pending() > 0;
    endfunction

    // Every port stops at a packet boundary and its outputs drain, so that the counters are
    // whole and a policy write falls between fragments. A dropped US fragment leaves no
    // expected beat, so the open packets are waited for as well.
    task pause();
      int waited = 0;
      for (int port = 0; port < env.ports; port++) env.gate[port] = 1'b1;
      wait_cycles(32);
      while (busy() && waited < 20000) begin
        wait_cycles(1);
        waited++;
      end
      wait_cycles(env.latency + 16);
      lve_log::check(!busy(), "outputs drained at the pause", "no packet open or beat left",
                     $sformatf("%0d beats left", env.scoreboard.pending()));
    endtask

    task resume();
      for (int port = 0; port < env.ports; port++) env.gate[port] = 1'b0;
    endtask

    task set_policy(int bits);
      int value;
      env.policy = bits & lve_reg("US_POLICY_MASK");
      env.apb.write(reg_addr("US_POLICY"), env.policy);
      env.apb.read(reg_addr("US_POLICY"), value);
      lve_log::check_value("US_POLICY read back", env.policy, 32'(value));
    endtask

    // New key into the slot DS is not using, then a switch to it.
    task switch_context(int port, int context_index, int ahead);
      int ds_active, us_active, record, target, ds_taken, us_taken, result;
      longint unsigned frame, window_end;
      void'(lve_model_context(port, context_index, ds_active, us_active, record, target, ds_taken,
                              us_taken, frame, window_end));
      lock();
      env.key_load(port, context_index, 1 - ds_active, random_key(), result);
      env.announce(port, context_index, 1 - ds_active, env.next_switch_frame(port, ahead), result);
      unlock();
    endtask

    task switch_all(int port, int rounds, int spacing);
      repeat (rounds) begin
        for (int onu = 0; onu <= env.onus_used; onu++) begin
          wait_cycles($urandom_range(spacing, spacing / 4));
          if (!env.framers[2*port].running) return;
          switch_context(port, onu == env.onus_used ? BCAST_CONTEXT : onu, $urandom_range(3, 2));
        end
      end
    endtask

    task wait_confirmed(int port, int dir, longint unsigned frame);
      longint unsigned count;
      while (!lve_model_confirmed(port, dir, count) || count < frame) wait_cycles(16);
    endtask

    task wait_all_confirmed();
      for (int port = 0; port < env.ports; port++) begin
        wait_confirmed(port, 0, env.frame_base[port] + 1);
        wait_confirmed(port, 1, env.frame_base[port] + 1);
      end
    endtask

    function void set_framers(pace_e pace, int min_length, int max_length, int long_percent,
                              int clear_percent);
      for (int pd = 0; pd < 2 * env.ports; pd++) begin
        env.framers[pd].pace = pd % 2 ? PACE_LINE : pace;
        env.framers[pd].min_length = min_length;
        env.framers[pd].max_length = max_length;
        env.framers[pd].long_percent = long_percent;
        env.framers[pd].clear_percent = clear_percent;
      end
    endfunction

    function void set_sinks(sink_e mode, int ready_percent);
      for (int port = 0; port < env.ports; port++) begin
        env.sinks[port].mode = mode;
        env.sinks[port].ready_percent = ready_percent;
      end
    endfunction

    function void class_total(int cls, output longint unsigned frags);
      frags = 0;
      for (int port = 0; port < env.ports; port++)
        for (int dir = 0; dir < 2; dir++) begin
          longint unsigned count, bytes;
          lve_model_counter(port, dir, cls, count, bytes);
          frags += count;
        end
    endfunction
  endclass

  // SMOKE
  class lve_test_smoke extends lve_test;
    function new(lve_env env);
      super.new(env);
      cycles = 8000;
    endfunction

    virtual task body();
      bring_up(8'b0101_0100);
      set_framers(PACE_FULL, 1, 200, 5, 30);
      set_sinks(SINK_RANDOM, 80);
      env.start_traffic();
      wait_cycles(cycles);
      finish();
    endtask
  endclass

  // RANDOM
  class lve_test_random extends lve_test;
    function new(lve_env env);
      super.new(env);
      cycles = 30000;
    endfunction

    virtual task body();
      bring_up($urandom_range(255));
      set_framers(PACE_FULL, 1, 400, 5, 30);
      for (int pd = 0; pd < 2 * env.ports; pd++) begin
        env.framers[pd].long_length = 1400;
        env.framers[pd].max_window = 1400;
      end
      set_sinks(SINK_RANDOM, 75);
      env.start_traffic();
      for (int port = 0; port < env.ports; port++) begin
        automatic int p = port;
        fork
          switch_all(p, 2, int'(cycles / 4) / (env.onus_used + 1));
        join_none
      end
      wait_cycles(cycles);
      finish();
      check_switches_taken();
    endtask

    // Every port must have moved some contexts to their new key under traffic.
    function void check_switches_taken();
      for (int port = 0; port < env.ports; port++) begin
        int taken = 0;
        for (int context_index = 0; context_index <= BCAST_CONTEXT; context_index++) begin
          int ds_active, us_active, record, target, ds_taken, us_taken;
          longint unsigned frame, window_end;
          void'(lve_model_context(port, context_index, ds_active, us_active, record, target,
                                  ds_taken, us_taken, frame, window_end));
          if (record && ds_taken && us_taken) taken++;
        end
        lve_log::check(taken > 0, $sformatf("port %0d switches taken", port), "at least one",
                       "none");
        lve_log::note($sformatf("port %0d: %0d contexts switched in both directions", port, taken));
      end
    endfunction
  endclass

  // LATENCY
  class lve_test_latency extends lve_test;
    function new(lve_env env);
      super.new(env);
      cycles = 6000;
    endfunction

    virtual task body();
      bring_up(0);
      set_framers(PACE_FULL, 1, 300, 5, 20);
      set_sinks(SINK_READY, 100);
      env.start_traffic();
      wait_cycles(cycles);
      finish();
      lve_log::check(env.scoreboard.latency_beats > 1000, "latency sample", "over 1000 beats",
                     $sformatf("%0d", env.scoreboard.latency_beats));
      lve_log::check(env.scoreboard.latency_min == env.latency &&
                     env.scoreboard.latency_max == env.latency, "latency of unheld beats",
                     $sformatf("%0d", env.latency),
                     $sformatf("%0d to %0d", env.scoreboard.latency_min, env.scoreboard.latency_max));
      lve_log::note($sformatf("latency min %0d max %0d variation %0d over %0d beats",
                              env.scoreboard.latency_min, env.scoreboard.latency_max,
                              env.scoreboard.latency_max - env.scoreboard.latency_min,
                              env.scoreboard.latency_beats));
    endtask
  endclass

  // BACKPRESSURE
  class lve_test_backpressure extends lve_test;
    function new(lve_env env);
      super.new(env);
      cycles = 20000;
    endfunction

    virtual task body();
      longint unsigned deadline;
      bring_up(0);

      // long holds on encrypted traffic
      set_framers(PACE_FULL, 16, 256, 5, 0);
      for (int pd = 0; pd < 2 * env.ports; pd++) env.framers[pd].idle_percent = 0;
      for (int port = 0; port < env.ports; port++) begin
        env.sinks[port].mode = SINK_HOLD;
        env.sinks[port].hold_cycles = $urandom_range(600, 300);
        env.sinks[port].hold_every = 400;
      end
      env.start_traffic();
      wait_cycles(cycles / 2);

      // short clear and encrypted fragments against the record pool
      set_framers(PACE_FULL, 1, 8, 0, 50);
      wait_cycles(cycles / 2);

      // short holds
      set_framers(PACE_FULL, 1, 256, 5, 20);
      for (int port = 0; port < env.ports; port++) begin
        env.sinks[port].hold_cycles = $urandom_range(63, 8);
        env.sinks[port].hold_every = 100;
      end
      wait_cycles(cycles / 4);
      finish();

      class_total(lve_reg("CLASS_DEADLINE"), deadline);
      lve_log::check_value("deadline fragments", 0, deadline);
      lve_log::check(env.scoreboard.held_beats > 1000, "held DS beats", "over 1000",
                     $sformatf("%0d", env.scoreboard.held_beats));
    endtask
  endclass

  // ERRORS
  class lve_test_errors extends lve_test;
    localparam fault_e FAULTS[12] = '{
      FAULT_HEADER, FAULT_DESC_OFFSET, FAULT_DESC_LENGTH, FAULT_DESC_FRAME, FAULT_UNKNOWN_PID,
      FAULT_KEY_INDEX_3, FAULT_EMPTY_SLOT, FAULT_TLAST_EARLY, FAULT_TLAST_LATE, FAULT_KEEP,
      FAULT_MARK_CORRUPT, FAULT_MARK_LOST
    };

    function new(lve_env env);
      super.new(env);
      cycles = 12000;
    endfunction

    task expect_command(int opcode, int port, int port_id, int entry, longint unsigned frame,
                        int expected, string what);
      int result;
      env.command(opcode, port, port_id, entry, random_key(), frame, result, expected);
      lve_log::check(result == expected, what, $sformatf("result %0d", expected),
                     $sformatf("result %0d", result));
    endtask

    task faults_phase();
      for (int round = 0; round < $size(FAULTS); round++) begin
        for (int pd = 0; pd < 2 * env.ports; pd++) begin
          fault_e kind = FAULTS[(round + pd) % $size(FAULTS)];
          if (pd % 2 == 0 && (kind == FAULT_KEY_INDEX_3 || kind == FAULT_EMPTY_SLOT))
            kind = FAULT_TLAST_LATE;
          env.framers[pd].faults.push_back(kind);
        end
        wait_cycles(env.frame_cycles);
      end
      wait_cycles(2 * env.frame_cycles);
    endtask

    task restart_phase();
      longint unsigned reuse_before, reuse_after;
      env.wait_faults_done();
      class_total(lve_reg("CLASS_REUSE"), reuse_before);
      for (int pd = 0; pd < 2 * env.ports; pd++) env.framers[pd].faults.push_back(FAULT_RESTART);
      wait_cycles(3 * env.frame_cycles);
      class_total(lve_reg("CLASS_REUSE"), reuse_after);
      lve_log::check(reuse_after > reuse_before, "replayed frame counts", "reuse errors",
                     $sformatf("%0d", reuse_after - reuse_before));
    endtask

    // Refused announcements and key loads on ONU 0 of port 0.
    task switch_phase();
      int ok = lve_reg("RES_OK");
      int slot_a = lve_reg_entry(0, 0, 0, 0);
      int slot_b = lve_reg_entry(0, 0, 0, 1);
      int op_load = lve_reg("OP_KEY_LOAD");
      int op_announce = lve_reg("OP_ANNOUNCE");
      longint unsigned switch_frame, count;

      expect_command(op_load, 0, 0, slot_a, 0, lve_reg("RES_IN_USE"), "key load into active A");
      expect_command(op_load, 0, 0, slot_b, 0, ok, "key load B");
      void'(lve_model_confirmed(0, 0, count));
      expect_command(op_announce, 0, 0, slot_b, count, lve_reg("RES_PAST"), "announce in the past");
      expect_command(op_announce, 0, 0, lve_reg_entry(100, 0, 0, 1), env.next_switch_frame(0, 3),
                     lve_reg("RES_EMPTY"), "announce onto an empty slot");
      switch_frame = env.next_switch_frame(0, 2);
      expect_command(op_announce, 0, 0, slot_b, switch_frame, ok, "announce B");
      expect_command(op_load, 0, 0, slot_b, 0, lve_reg("RES_PENDING"), "key load into pending B");
      expect_command(op_announce, 0, 0, slot_a, switch_frame, lve_reg("RES_ACTIVE"),
                     "announce onto active A");

      // DS ahead of US: half taken
      env.framers[1].hold = 1'b1;
      wait_confirmed(0, 0, switch_frame);
      expect_command(op_announce, 0, 0, slot_a, env.next_switch_frame(0, 3), lve_reg("RES_HALF"),
                     "announce while half taken");
      env.framers[1].hold = 1'b0;

      // US grace window
      wait_confirmed(0, 1, switch_frame);
      expect_command(op_load, 0, 0, slot_a, 0, lve_reg("RES_KEY_GRACE"), "key load A in grace");
      expect_command(op_announce, 0, 0, slot_a, env.next_switch_frame(0, 3),
                     lve_reg("RES_SWITCH_GRACE"), "announce in grace");
      wait_confirmed(0, 1, switch_frame + env.grace + 1);
      wait_confirmed(0, 0, switch_frame + env.grace + 1);
      expect_command(op_announce, 0, 0, slot_a, env.next_switch_frame(0, 3), lve_reg("RES_STALE"),
                     "announce onto retired A");
      expect_command(op_announce, 0, 0, slot_b, env.next_switch_frame(0, 3), lve_reg("RES_ACTIVE"),
                     "announce onto active B");
      expect_command(op_load, 0, 0, slot_a, 0, ok, "key load A after grace");
      expect_command(op_announce, 0, 0, slot_a, env.next_switch_frame(0, 2), ok, "announce A");
    endtask

    task classifier_phase();
      int port_id = env.pid_list[0][0];
      int absent = env.unknown_pid(0);
      expect_command(lve_reg("OP_INSERT"), 0, port_id, lve_reg_entry(1, 0, 1, 0), 0,
                     lve_reg("RES_DUPLICATE"), "duplicate insert");
      expect_command(lve_reg("OP_DELETE"), 0, absent, 0, 0, lve_reg("RES_MISSING"), "delete absent");
      expect_command(lve_reg("OP_MODIFY"), 0, absent, 0, 0, lve_reg("RES_MISSING"), "modify absent");
      expect_command(lve_reg("OP_READ"), 0, absent, 0, 0, lve_reg("RES_MISSING"), "read absent");
      expect_command(lve_reg("OP_READ"), 0, port_id, 0, 0, lve_reg("RES_OK"), "read present");
      expect_command(9, 0, port_id, 0, 0, lve_reg("RES_BAD_ARGUMENT"), "unknown opcode");
      if (env.ports < MAX_PORTS)
        expect_command(lve_reg("OP_READ"), env.ports, port_id, 0, 0, lve_reg("RES_BAD_ARGUMENT"),
                       "port above CONFIG.ports");
    endtask

    task apb_phase();
      int value, previous;
      bit slverr;
      env.apb.access(1'b0, 12'hFFC, 0, value, slverr);
      lve_log::check(slverr, "read of an unmapped address", "PSLVERR", "OKAY");
      env.apb.access(1'b1, reg_addr("ID"), 32'h1234, value, slverr);
      lve_log::check(slverr, "write to ID", "PSLVERR", "OKAY");
      env.apb.read(reg_addr("GRACE"), previous);
      env.apb.access(1'b1, reg_addr("GRACE"), previous + 1, value, slverr, 3'b000, 4'b0011);
      lve_log::check(slverr, "write with partial PSTRB", "PSLVERR", "OKAY");
      env.apb.read(reg_addr("GRACE"), value);
      lve_log::check_value("GRACE after a refused write", previous, value);
      env.apb.access(1'b1, reg_addr("KEY0"), 32'h5555, value, slverr, 3'b000);
      lve_log::check(slverr, "KEY0 write without privilege", "PSLVERR", "OKAY");
      env.apb.access(1'b1, reg_addr("KEY1"), 32'h5555, value, slverr, 3'b011);
      lve_log::check(slverr, "KEY1 write in non-secure", "PSLVERR", "OKAY");
      env.apb.read(reg_addr("KEY0"), value);
      lve_log::check_value("read of write-only KEY0", 0, value);
      env.apb.read(reg_addr("CMD"), value);
      lve_log::check_value("read of write-only CMD", 0, value);
    endtask

    // Zeroize the last port, with a second CMD write while it runs.
    task zeroize_phase();
      int port = env.ports - 1;
      int expected, read_word, status, value, polls;
      bit slverr, busy_seen;
      env.wait_faults_done();
      env.gate[port] = 1'b1;
      wait_cycles(20);
      expected = lve_model_command(lve_reg("OP_ZEROIZE"), port, 0, 0, '0, 0, read_word);
      env.apb.access(1'b1, reg_addr("CMD"), lve_reg_cmd(lve_reg("OP_ZEROIZE"), port), value, slverr);
      lve_log::check(!slverr, "zeroize CMD write", "OKAY", "PSLVERR");
      env.apb.access(1'b1, reg_addr("CMD"), lve_reg_cmd(lve_reg("OP_READ"), port), value, slverr);
      lve_log::check(slverr, "CMD write while busy", "PSLVERR", "OKAY");
      polls = 0;
      do begin
        env.apb.read(reg_addr("STATUS"), status);
        busy_seen |= lve_reg_status_busy(status);
        env.apb.read(reg_addr("CMD_STATUS"), value);
        polls++;
        if (polls > 1000) $fatal(1, "seed=%0d zeroize never finished", lve_log::seed);
      end while (lve_reg_cmd_busy(value));
      lve_log::check(busy_seen, "STATUS.busy during zeroize", "1", "0");
      lve_log::check_value("zeroize result", expected, lve_reg_cmd_result(value));
      env.command_done_seen = 1'b1;
      env.gate[port] = 1'b0;
    endtask

    task irq_phase();
      int status;
      env.apb.read(reg_addr("IRQ_STATUS"), status);
      env.apb.write(reg_addr("IRQ_ENABLE"), lve_reg("IRQ_MASK"));
      wait_cycles(2);
      lve_log::check(env.apb_vif.irq == (status != 0), "irq_o with every source enabled",
                     $sformatf("%0d", status != 0), $sformatf("%0d", env.apb_vif.irq));
      env.apb.write(reg_addr("IRQ_STATUS"), lve_reg("IRQ_MASK"));
      env.apb.read(reg_addr("IRQ_STATUS"), status);
      lve_log::check_value("IRQ_STATUS after clearing", 0, status);
      wait_cycles(2);
      lve_log::check(env.apb_vif.irq == 1'b0, "irq_o after clearing", "0", "1");
    endtask

    virtual task body();
      env.frame_cycles = 900;
      bring_up(8'b0010_0100);
      set_framers(PACE_FULL, 1, 300, 25, 20);
      for (int pd = 0; pd < 2 * env.ports; pd++) env.framers[pd].max_window = 1400;
      set_sinks(SINK_RANDOM, 80);

      // length faults in the first frame, which is unconfirmed, so the fragments are dropped
      for (int pd = 0; pd < 2 * env.ports; pd++) begin
        env.framers[pd].probes = 1'b0;
        env.framers[pd].length_fault_min = 17;
        env.framers[pd].faults.push_back(FAULT_TLAST_LATE);
      end
      env.start_traffic();
      classifier_phase();
      apb_phase();
      wait_all_confirmed();
      for (int pd = 0; pd < 2 * env.ports; pd++) begin
        env.framers[pd].probes = 1'b1;
        env.framers[pd].length_fault_min = 512;
      end
      faults_phase();
      switch_phase();
      restart_phase();
      zeroize_phase();
      wait_cycles(2 * env.frame_cycles);
      finish();
      lve_log::check(env.scoreboard.probes_recovered > 0 && env.scoreboard.probes_missed == 0,
                     "recovery by the next fragment or frame", "every probe clean",
                     $sformatf("%0d recovered, %0d missed", env.scoreboard.probes_recovered,
                               env.scoreboard.probes_missed));
      irq_phase();
    endtask
  endclass

  // RESET
  class lve_test_reset extends lve_test;
    function new(lve_env env);
      super.new(env);
      cycles = 5000;
    endfunction

    // A US beat in the first cycle is ignored, one in the sixth is dropped under init. The DS
    // beat waits for TREADY, which stays low until the engine is ready.
    task early_traffic();
      lve_desc_t desc = '0;
      desc.port_id = 16'h0123;
      desc.length = 14'd8;
      env.ds_in.tvalid[0] <= 1'b1;
      env.ds_in.tdata[0]  <= '0;
      env.ds_in.tkeep[0]  <= 8'hFF;
      env.ds_in.tlast[0]  <= 1'b1;
      env.ds_in.tuser[0]  <= desc;
      for (int step = 0; step < 6; step++) begin
        env.us_in.tvalid[0] <= step == 0 || step == 5;
        env.us_in.tdata[0]  <= {$urandom(), $urandom()};
        env.us_in.tkeep[0]  <= 8'hFF;
        env.us_in.tlast[0]  <= 1'b1;
        env.us_in.tuser[0]  <= desc;
        @(posedge env.ctl.clk);
        if (step < 3)
          lve_log::check(!env.ds_in.tready[0], "DS TREADY right after reset", "0", "1");
      end
      env.us_in.tvalid[0] <= 1'b0;
      while (!env.ds_in.tready[0]) @(posedge env.ctl.clk);
      env.ds_in.tvalid[0] <= 1'b0;
    endtask

    task first_access();
      int value;
      bit slverr;
      env.apb.access(1'b0, reg_addr("ID"), 0, value, slverr);
      lve_log::check_value("ID in the first cycle after reset", lve_reg("ID_VALUE"), 32'(value));
      env.apb.access(1'b1, reg_addr("CMD"), lve_reg_cmd(lve_reg("OP_READ"), 0), value, slverr);
      lve_log::check(slverr, "CMD write before ready", "PSLVERR", "OKAY");
    endtask

    virtual task body();
      int old_pids[$];
      shadow_entry_t old_shadow[int];
      longint unsigned init_frags, init_bytes;

      bring_up(0);
      set_framers(PACE_FULL, 1, 300, 5, 30);
      set_sinks(SINK_RANDOM, 80);
      env.start_traffic();
      wait_cycles(cycles / 2 + $urandom_range(500));
      old_pids = env.pid_list[0];
      old_shadow = env.shadow[0];

      // reset in mid-traffic, then traffic and an access in the first cycle
      env.reset($urandom_range(12, 2));
      fork
        first_access();
        early_traffic();
      join
      env.wait_ready();
      lve_model_counter(0, 1, lve_reg("CLASS_INIT"), init_frags, init_bytes);
      lve_log::check_value("US fragments counted under init", 1, init_frags);

      // stale entries must not survive: the same port IDs come back inverted
      env.configure(0);
      foreach (old_pids[index]) begin
        shadow_entry_t entry = old_shadow[old_pids[index]];
        env.insert(0, old_pids[index], entry.onu, entry.bcast, entry.bcast || !entry.encrypt);
      end
      for (int onu = 0; onu < env.onus_used; onu++) begin
        int result;
        env.key_load(0, onu, 0, random_key(), result);
      end
      begin
        int result;
        env.key_load(0, BCAST_CONTEXT, 0, random_key(), result);
      end
      for (int port = 1; port < env.ports; port++) env.provision(port);
      env.start_traffic();
      wait_cycles(cycles / 2);
      finish();
    endtask
  endclass

  // LOAD
  class lve_test_load extends lve_test;
    longint unsigned snap_cycles[2];
    longint unsigned snap_blocks[2][MAX_PIPELINES];
    longint unsigned stop_cycle;

    function new(lve_env env);
      super.new(env);
      cycles = 20000;
      cycle_limit = 64'd4_000_000;
    endfunction

    task snapshot(int index);
      lock();
      env.apb.write(reg_addr("SNAP"), 1);
      env.apb.read_wide(reg_addr("SNAP_CYCLES_LO"), reg_addr("SNAP_CYCLES_HI"), snap_cycles[index]);
      for (int pipeline = 0; pipeline < MAX_PIPELINES; pipeline++)
        env.apb.read_wide(lve_reg_pipe_lo(pipeline), lve_reg_pipe_hi(pipeline),
                          snap_blocks[index][pipeline]);
      unlock();
    endtask

    // The first snapshot waits until every port-direction is past its first frame.
    task snapshot_after_first_frames();
      bit waiting;
      do begin
        wait_cycles(16);
        waiting = 1'b0;
        for (int pd = 0; pd < 2 * env.ports; pd++)
          waiting |= env.scoreboard.frame_marks_in[pd] < 2;
      end while (waiting && env.scoreboard.metering);
      snapshot(0);
    endtask

    virtual task body();
      env.frame_length = '{12288, 12288};
      bring_up(0);
      set_framers(PACE_LINE, 16, 16, 0, 0);
      for (int pd = 0; pd < 2 * env.ports; pd++) env.framers[pd].back_to_back = 1'b1;
      set_sinks(SINK_READY, 100);
      env.scoreboard.metering = 1'b1;
      env.start_traffic();
      fork
        snapshot_after_first_frames();
      join_none
      wait_cycles(cycles);
      env.scoreboard.metering = 1'b0;
      stop_cycle = lve_log::now();
      snapshot(1);
      finish();
      report_pipelines();
      report_line();
    endtask

    task report_pipelines();
      longint unsigned end_cycles, blocks, deadline, total_blocks = 0;
      longint unsigned window = snap_cycles[1] - snap_cycles[0];
      env.apb.write(reg_addr("SNAP"), 1);
      env.apb.read_wide(reg_addr("SNAP_CYCLES_LO"), reg_addr("SNAP_CYCLES_HI"), end_cycles);
      for (int pipeline = 0; pipeline < MAX_PIPELINES; pipeline++) begin
        env.apb.read_wide(lve_reg_pipe_lo(pipeline), lve_reg_pipe_hi(pipeline), blocks);
        if (pipeline >= env.pipelines) begin
          lve_log::check_value($sformatf("PIPE %0d of an absent pipeline", pipeline), 0, blocks);
        end else begin
          longint unsigned loaded = snap_blocks[1][pipeline] - snap_blocks[0][pipeline];
          lve_log::note($sformatf("pipeline %0d: %0d blocks in %0d cycles, occupancy %0d%%",
                                  pipeline, blocks, end_cycles, 100 * blocks / end_cycles));
          lve_log::note($sformatf("pipeline %0d under load: %0d blocks in %0d cycles, occupancy %0.1f%%",
                                  pipeline, loaded, window, window ? 100.0 * loaded / window : 0.0));
        end
        total_blocks += blocks;
      end
      lve_log::check(total_blocks >= longint'(lve_model_blocks()), "blocks issued",
                     $sformatf("at least %0d", lve_model_blocks()), $sformatf("%0d", total_blocks));
      lve_log::note($sformatf("%0d blocks issued, %0d needed by the traffic", total_blocks,
                              lve_model_blocks()));
      lve_log::note($sformatf("%0d keystream blocks recorded for rule 1, %0d sharing a first half",
                              env.scoreboard.keystream_recorded, env.scoreboard.keystream_spill.size()));
      lve_log::check_value("keystream blocks recorded for rule 1", lve_model_blocks(),
                           env.scoreboard.keystream_recorded);
      class_total(lve_reg("CLASS_DEADLINE"), deadline);
      lve_log::check_value("deadline misses", 0, deadline);
    endtask

    // The offered rate counts one line word per beat and one per fragment header, from the
    // second frame mark to the end of the run.
    task report_line();
      int deadline = lve_reg("CLASS_DEADLINE");
      int contract = lve_reg("CLASS_CONTRACT");
      for (int pd = 0; pd < 2 * env.ports; pd++) begin
        int port = pd / 2;
        int dir = pd % 2;
        string name = $sformatf("port %0d %s", port, dir ? "US" : "DS");
        longint unsigned window = stop_cycle - env.scoreboard.meter_from[pd];
        longint unsigned beats = env.scoreboard.meter_beats[pd];
        longint unsigned words = beats + env.scoreboard.meter_fragments[pd];
        real rate = window ? 100.0 * words * lve_framer::LINE_WORD / (10000.0 * window) : 0.0;
        longint unsigned bytes, deadline_frags, contract_frags;
        string drops = "";

        for (int cls = 1; cls < 16; cls++)
          if (env.scoreboard.dropped_by_class[pd][cls] != 0)
            drops = {drops, $sformatf(" %0d in class %0d", env.scoreboard.dropped_by_class[pd][cls], cls)};
        lve_log::note($sformatf("%s: %0d beats offered in %0d cycles, %0.1f%% of line rate",
                                name, beats, window, rate));
        lve_log::note($sformatf("%s: %0d fragments, %0d beats encrypted, %0d marks", name,
                                env.scoreboard.meter_fragments[pd], env.scoreboard.meter_crypt[pd],
                                env.scoreboard.meter_marks[pd]));
        lve_log::note($sformatf("%s: %0d beats in, %0d out, %0d dropped%s", name,
                                env.scoreboard.input_beats[pd], env.scoreboard.output_beats[pd],
                                env.scoreboard.dropped_beats[pd], drops));

        env.read_counter(port, dir, deadline, deadline_frags, bytes);
        lve_log::check_value($sformatf("%s deadline fragments", name), 0, deadline_frags);
        lve_log::check_value($sformatf("%s deadline bytes", name), 0, bytes);
        lve_log::check(env.scoreboard.meter_crypt[pd] == beats,
                       $sformatf("%s beats encrypted after the first frame", name),
                       $sformatf("%0d", beats), $sformatf("%0d", env.scoreboard.meter_crypt[pd]));

        if (dir == 1) begin
          env.read_counter(port, dir, contract, contract_frags, bytes);
          lve_log::check_value($sformatf("%s contract fragments", name), 0, contract_frags);
          lve_log::check_value($sformatf("%s beats out and dropped", name),
                               env.scoreboard.input_beats[pd],
                               env.scoreboard.output_beats[pd] + env.scoreboard.dropped_beats[pd]);
          lve_log::check(env.scoreboard.meter_from[pd] != 0 &&
                         100 * words * lve_framer::LINE_WORD >= 95 * 10000 * window,
                         $sformatf("%s offered rate after the first frame", name),
                         "at least 95% of line rate", $sformatf("%0.1f%%", rate));
        end else begin
          lve_log::note($sformatf("%s: TREADY low in %0d cycles, %0d of them with TVALID", name,
                                  env.scoreboard.ready_low[port], env.scoreboard.ready_stalls[port]));
        end
      end
    endtask
  endclass

  // RECOVERY CAMPAIGN
  class lve_test_recovery extends lve_test;
    int faults = 200;

    localparam fault_e KINDS[11] = '{
      FAULT_HEADER, FAULT_DESC_OFFSET, FAULT_DESC_LENGTH, FAULT_DESC_FRAME, FAULT_UNKNOWN_PID,
      FAULT_TLAST_EARLY, FAULT_TLAST_LATE, FAULT_KEEP, FAULT_MARK_CORRUPT, FAULT_MARK_LOST,
      FAULT_KEY_INDEX_3
    };

    function new(lve_env env);
      super.new(env);
      cycle_limit = 64'd20_000_000;
      lve_log::max_errors = 1000000;
      void'($value$plusargs("FAULTS=%d", faults));
    endfunction

    virtual task body();
      int injected = 0;
      int recovered, missed;
      env.frame_cycles = 600;
      env.scoreboard.campaign = 1'b1;
      bring_up(0);
      set_framers(PACE_FULL, 1, 200, 10, 20);
      set_sinks(SINK_RANDOM, 85);
      env.start_traffic();
      wait_all_confirmed();
      while (injected < faults) begin
        int pd = $urandom_range(2 * env.ports - 1);
        lve_framer framer = env.framers[pd];
        fault_e kind = KINDS[$urandom_range($size(KINDS) - 1)];
        if (pd % 2 == 0 && kind == FAULT_KEY_INDEX_3) kind = FAULT_HEADER;
        if (framer.faults.size() == 0 && !framer.probe_next_fragment && !framer.fault_in_frame) begin
          framer.faults.push_back(kind);
          injected++;
        end
        wait_cycles($urandom_range(40, 5));
      end
      wait_cycles(3 * env.frame_cycles);
      finish();
      recovered = env.scoreboard.probes_recovered;
      missed = env.scoreboard.probes_missed;
      lve_log::note($sformatf("recovery: %0d faults, %0d injected by the framers, %0d probes recovered, %0d missed",
                              injected, env.faults_injected, recovered, missed));
      lve_log::check(recovered + missed > 0 && 100 * recovered >= 99 * (recovered + missed),
                     "recovery rate", "at least 99 percent",
                     $sformatf("%0d of %0d", recovered, recovered + missed));
    endtask
  endclass

  // SHORT FRAGMENTS UNDER LONG BACKPRESSURE
  class lve_test_hold_short extends lve_test;
    longint unsigned stalls;

    function new(lve_env env);
      super.new(env);
      cycles = 12000;
    endfunction

    task count_stalls();
      forever begin
        @(posedge env.ctl.clk);
        for (int port = 0; port < env.ports; port++)
          if (env.live && env.ds_in.tvalid[port] && !env.ds_in.tready[port]) stalls++;
      end
    endtask

    virtual task body();
      longint unsigned deadline, contract;
      bring_up(0);
      set_framers(PACE_FULL, 1, 8, 0, 50);
      for (int pd = 0; pd < 2 * env.ports; pd += 2) env.framers[pd].idle_percent = 0;
      for (int port = 0; port < env.ports; port++) begin
        env.sinks[port].mode = SINK_HOLD;
        env.sinks[port].hold_cycles = $urandom_range(600, 300);
        env.sinks[port].hold_every = 300;
      end
      fork
        count_stalls();
      join_none
      env.start_traffic();
      wait_cycles(cycles);
      finish();

      class_total(lve_reg("CLASS_DEADLINE"), deadline);
      class_total(lve_reg("CLASS_CONTRACT"), contract);
      lve_log::check_value("deadline fragments", 0, deadline);
      lve_log::check_value("contract fragments", 0, contract);
      lve_log::check(env.scoreboard.held_beats > 1000, "held DS beats", "over 1000",
                     $sformatf("%0d", env.scoreboard.held_beats));
      lve_log::check(stalls > 0, "DS input stalled by full records", "some cycles", "none");
      lve_log::note($sformatf("%0d DS input cycles stalled, %0d held beats", stalls,
                              env.scoreboard.held_beats));
    endtask
  endclass

  // COMMANDS DURING FULL-RATE TRAFFIC
  class lve_test_commands extends lve_test;
    function new(lve_env env);
      super.new(env);
      cycles = 12000;
    endfunction

    virtual task body();
      int spare[$];
      int result, issued, refused;
      int read_op = lve_reg("OP_READ");
      int modify_op = lve_reg("OP_MODIFY");
      int load_op = lve_reg("OP_KEY_LOAD");
      longint unsigned stop;

      bring_up(0);

      // port IDs on port 0 that carry no traffic
      for (int index = 0; index < 8; index++) begin
        int port_id = env.unknown_pid(0);
        env.command(lve_reg("OP_INSERT"), 0, port_id, lve_reg_entry(index, 0, 1, 0), '0, 0, result,
                    lve_reg("RES_OK"));
        env.shadow[0][port_id] = '{index, 1'b0, 1'b1};
        spare.push_back(port_id);
      end

      set_framers(PACE_FULL, 1, 300, 5, 30);
      env.framers[0].idle_percent = 0;
      set_sinks(SINK_READY, 100);
      env.start_traffic(64'b11);
      wait_all_confirmed_port(0);

      // Nothing here changes an outcome, so the traffic is not paused around the commands.
      stop = lve_log::now() + cycles;
      while (lve_log::now() < stop) begin
        int port_id = spare[$urandom_range(spare.size() - 1)];
        case ($urandom_range(2))
          0: env.command(read_op, 0, port_id, 0, '0, 0, result, lve_reg("RES_OK"), 1'b0);
          1: env.command(modify_op, 0, port_id,
                         lve_reg_entry($urandom_range(127), 0, $urandom_range(1), 0), '0, 0, result,
                         lve_reg("RES_OK"), 1'b0);
          default: begin
            env.command(load_op, 0, 0, lve_reg_entry($urandom_range(env.onus_used - 1), 0, 0, 0),
                        random_key(), 0, result, lve_reg("RES_IN_USE"), 1'b0);
            refused++;
          end
        endcase
        issued++;
      end
      finish();
      lve_log::check(issued > 100, "commands during traffic", "over 100", $sformatf("%0d", issued));
      lve_log::note($sformatf("%0d commands during traffic, %0d refused key loads", issued, refused));
    endtask

    task wait_all_confirmed_port(int port);
      wait_confirmed(port, 0, env.frame_base[port] + 1);
      wait_confirmed(port, 1, env.frame_base[port] + 1);
    endtask
  endclass

  // DS THROUGHPUT
  class lve_test_throughput extends lve_test;
    longint unsigned stalls;
    longint unsigned accepted;
    longint unsigned offered;
    bit              counting;

    function new(lve_env env);
      super.new(env);
      cycles = 16000;
    endfunction

    task monitor();
      forever begin
        @(posedge env.ctl.clk);
        if (counting && env.ds_in.tvalid[0]) begin
          offered++;
          if (env.ds_in.tready[0]) accepted++;
          else stalls++;
        end
      end
    endtask

    virtual task body();
      env.frame_cycles = 2100;
      env.frame_length = '{16384, 2048};
      bring_up(0);
      set_framers(PACE_FULL, 1024, 1024, 0, 0);
      env.framers[0].idle_percent = 0;
      env.framers[0].bcast_percent = 0;
      set_sinks(SINK_READY, 100);
      fork
        monitor();
      join_none
      env.start_traffic(64'b1);
      wait_confirmed(0, 0, env.frame_base[0] + 1);
      counting = 1'b1;
      wait_cycles(cycles);
      counting = 1'b0;
      finish();

      lve_log::check_value("DS input cycles with TVALID and no TREADY", 0, stalls);
      lve_log::check(offered > cycles * 9 / 10, "DS beats offered", $sformatf("over %0d", cycles * 9 / 10),
                     $sformatf("%0d", offered));
      lve_log::check(env.scoreboard.held_beats == 0 && env.scoreboard.latency_min == env.latency &&
                     env.scoreboard.latency_max == env.latency, "latency with no backpressure",
                     $sformatf("%0d on every beat", env.latency),
                     $sformatf("%0d to %0d, %0d held", env.scoreboard.latency_min,
                               env.scoreboard.latency_max, env.scoreboard.held_beats));
      lve_log::note($sformatf("%0d beats accepted of %0d offered in %0d cycles", accepted, offered,
                              cycles));
    endtask
  endclass

  // US RATE CONTRACT
  class lve_test_contract extends lve_test;
    function new(lve_env env);
      super.new(env);
      cycles = 12000;
    endfunction

    virtual task body();
      int pd = 1;
      bring_up(0);
      set_framers(PACE_FULL, 1, 300, 10, 20);
      set_sinks(SINK_RANDOM, 85);

      // Port 0 US sends a beat every cycle once its frames are confirmed, so that no flagged
      // fragment is cut. Its marks follow an idle gap, so that they find room.
      env.scoreboard.loose[pd] = 1'b1;
      env.framers[pd].mark_gap = 64;
      env.framers[pd].min_length = 64;
      env.framers[pd].max_length = 400;
      env.framers[pd].max_window = 1200;
      env.start_traffic();
      wait_all_confirmed();
      env.framers[pd].pace = PACE_FULL;
      env.framers[pd].idle_percent = 0;
      wait_cycles(cycles);
      finish();

      lve_log::check(env.scoreboard.loose_contract[pd] > 0, "port 0 US contract fragments",
                     "some", "none");
      lve_log::check(env.scoreboard.loose_passed[pd] > 0, "port 0 US fragments passed", "some",
                     "none");
      lve_log::note($sformatf("port 0 US: %0d fragments passed, %0d dropped or cut, %0d of %0d bytes out",
                              env.scoreboard.loose_passed[pd], env.scoreboard.loose_contract[pd],
                              env.scoreboard.loose_bytes_out[pd], env.scoreboard.input_bytes[pd]));
    endtask
  endclass

  // LOST FRAME MARKS
  class lve_test_lost_mark extends lve_test;
    int rounds = 4;
    int losses_set;

    function new(lve_env env);
      super.new(env);
      cycles = 8000;
    endfunction

    task wait_frame_start(lve_framer framer);
      longint unsigned count = framer.frame_count;
      while (framer.frame_count == count) wait_cycles(1);
    endtask

    // A frame whose mark is lost keeps the fragment end of the frame before it, so its
    // fragments fail the descriptor check until one starts past that end. The frame before
    // the loss therefore carries only short fragments near offset 0, and the lost frame
    // fragments of at least 32 bytes, so that a later one reaches the frame check.
    task lose_mark(int pd);
      lve_framer framer = env.framers[pd];

      // short frames from the next frame start on
      wait_frame_start(framer);
      framer.fragments_per_frame = 1;
      framer.min_length = 1;
      framer.max_length = 8;
      framer.max_window = 64;

      // hold the frame after the first whole short frame until it is done
      wait_frame_start(framer);
      framer.hold = 1'b1;
      while (lve_log::now() < framer.next_frame + 8 || env.sent[pd].size() != 0 ||
             env.coverage.in_packet[pd])
        wait_cycles(1);

      framer.fragments_per_frame = 0;
      framer.min_length = 32;
      framer.max_length = 200;
      framer.max_window = 600;
      framer.faults.push_back(FAULT_MARK_LOST);
      framer.hold = 1'b0;
      losses_set++;
    endtask

    virtual task body();
      env.frame_cycles = 700;
      bring_up(8'b0000_1000);
      set_framers(PACE_FULL, 32, 200, 5, 20);
      set_sinks(SINK_RANDOM, 85);
      env.start_traffic();
      wait_all_confirmed();
      for (int round = 1; round <= rounds; round++) begin
        for (int pd = 0; pd < 2 * env.ports; pd++) begin
          automatic int index = pd;
          fork
            lose_mark(index);
          join_none
        end
        while (losses_set < round * 2 * env.ports) wait_cycles(1);
        wait_cycles(2 * env.frame_cycles);
      end
      env.wait_faults_done();
      wait_cycles(2 * env.frame_cycles);
      finish();
      lve_log::check(env.scoreboard.lost_frame_errors >= rounds * 2 * env.ports,
                     "frame errors after a lost mark",
                     $sformatf("at least %0d", rounds * 2 * env.ports),
                     $sformatf("%0d", env.scoreboard.lost_frame_errors));
      lve_log::check(env.scoreboard.probes_recovered > 0 && env.scoreboard.probes_missed == 0,
                     "clean from the next mark", "every probe clean",
                     $sformatf("%0d recovered, %0d missed", env.scoreboard.probes_recovered,
                               env.scoreboard.probes_missed));
      lve_log::note($sformatf("after lost marks: %0d frame errors, %0d descriptor errors",
                              env.scoreboard.lost_frame_errors,
                              env.scoreboard.lost_descriptor_errors));
    endtask
  endclass

  // US DROP POLICY
  class lve_test_us_drop extends lve_test;
    localparam int PHASE = 0;
    localparam int STEP = 1;

    int              rounds = 2;
    int              header;
    int              key;
    int              reuse;
    int              classes[3];
    longint unsigned start_frags[2][PD_COUNT][16];
    longint unsigned start_bytes[2][PD_COUNT][16];
    longint unsigned start_beats[2][PD_COUNT][16];

    function new(lve_env env);
      super.new(env);
      cycles = 3000;
      header = lve_reg("CLASS_HEADER");
      key = lve_reg("CLASS_KEY");
      reuse = lve_reg("CLASS_REUSE");
      classes = '{header, key, reuse};
    endfunction

    // Faults go to the US of the even ports only, so the odd ports carry clean traffic.
    function bit faulted(int pd);
      return pd % 2 == 1 && (pd / 2) % 2 == 0;
    endfunction

    function void snapshot(int which);
      for (int pd = 0; pd < 2 * env.ports; pd++)
        for (int cls = 0; cls < lve_reg("CLASSES"); cls++) begin
          lve_model_counter(pd / 2, pd % 2, cls, start_frags[which][pd][cls],
                            start_bytes[which][pd][cls]);
          start_beats[which][pd][cls] = env.scoreboard.dropped_by_class[pd][cls];
        end
    endfunction

    // Fragments and bytes the model counted, and beats it dropped, since a snapshot.
    function void delta(int which, int pd, int cls, output longint unsigned frags,
                        output longint unsigned bytes, output longint unsigned beats);
      longint unsigned now_frags, now_bytes;
      lve_model_counter(pd / 2, pd % 2, cls, now_frags, now_bytes);
      frags = now_frags - start_frags[which][pd][cls];
      bytes = now_bytes - start_bytes[which][pd][cls];
      beats = env.scoreboard.dropped_by_class[pd][cls] - start_beats[which][pd][cls];
    endfunction

    // A dropped fragment leaves all its bytes in its class, a flagged one none. A negative
    // count asks for at least one fragment.
    function void expect_outcome(int which, int pd, int cls, bit drop, string what,
                                 int count = -1);
      longint unsigned frags, bytes, beats;
      string where = $sformatf("port %0d US %s, class %0d", pd / 2, what, cls);
      delta(which, pd, cls, frags, bytes, beats);
      if (count >= 0) lve_log::check_value({where, " fragments"}, count, frags);
      else lve_log::check(frags > 0, {where, " fragments"}, "some", "none");
      if (drop) begin
        lve_log::check(bytes > 0, {where, " bytes dropped"}, "some", "none");
        lve_log::check(beats > 0, {where, " beats dropped"}, "some", "none");
      end else begin
        lve_log::check_value({where, " bytes dropped"}, 0, bytes);
        lve_log::check_value({where, " beats dropped"}, 0, beats);
      end
    endfunction

    function bit settled(int pd);
      lve_framer framer = env.framers[pd];
      return framer.faults.size() == 0 && framer.clear_index_faults == 0 &&
             !framer.probe_next_fragment;
    endfunction

    // One fault on every faulted US, and the class its fragment must be counted under.
    // FAULT_NONE stands for key index 0 on an encrypted port ID.
    task step(fault_e kind, int cls, bit drop, string what);
      snapshot(STEP);
      for (int pd = 0; pd < 2 * env.ports; pd++) begin
        if (!faulted(pd)) continue;
        if (kind == FAULT_NONE) env.framers[pd].clear_index_faults++;
        else env.framers[pd].faults.push_back(kind);
      end
      for (int pd = 0; pd < 2 * env.ports; pd++)
        while (faulted(pd) && !settled(pd)) wait_cycles(1);
      wait_cycles(4);
      for (int pd = 0; pd < 2 * env.ports; pd++)
        if (faulted(pd)) expect_outcome(STEP, pd, cls, drop, what, 1);
    endtask

    // The framer steps its count back by three, so the next two confirmed frames repeat
    // counts that the unchanged keys have already used.
    task restart(bit drop);
      env.wait_faults_done();
      snapshot(STEP);
      for (int pd = 0; pd < 2 * env.ports; pd++)
        if (faulted(pd)) env.framers[pd].faults.push_back(FAULT_RESTART);
      for (int pd = 0; pd < 2 * env.ports; pd++)
        while (faulted(pd) && env.framers[pd].faults.size() != 0) wait_cycles(1);
      wait_cycles(4 * env.frame_cycles);
      for (int pd = 0; pd < 2 * env.ports; pd++)
        if (faulted(pd)) expect_outcome(STEP, pd, reuse, drop, "replayed frame counts");
    endtask

    // The design's counters are compared with the model's mid-run, which also checks rule 3.
    task phase(bit drop);
      string name = drop ? "drop" : "flag";
      int irq_expected;
      snapshot(PHASE);
      for (int round = 0; round < rounds; round++) begin
        step(FAULT_HEADER, header, drop, "header error");
        step(FAULT_KEY_INDEX_3, key, drop, "key index 3");
        step(FAULT_EMPTY_SLOT, key, drop, "empty slot B");
        step(FAULT_NONE, key, drop, "key index 0 on an encrypted port ID");
      end
      restart(drop);
      pause();
      env.check_counters(irq_expected);

      for (int pd = 0; pd < 2 * env.ports; pd++) begin
        longint unsigned frags, bytes, beats;
        string where = $sformatf("%s phase, port %0d %s", name, pd / 2, pd % 2 ? "US" : "DS");
        string counts = "";
        delta(PHASE, pd, 0, frags, bytes, beats);
        lve_log::check(frags > 0, {where, " clean fragments"}, "some", "none");
        if (!faulted(pd)) begin
          foreach (classes[index]) begin
            delta(PHASE, pd, classes[index], frags, bytes, beats);
            lve_log::check_value($sformatf("%s class %0d fragments", where, classes[index]), 0,
                                 frags);
          end
          continue;
        end

        expect_outcome(PHASE, pd, header, drop, {name, " phase"}, rounds);
        expect_outcome(PHASE, pd, key, drop, {name, " phase"}, 3 * rounds);
        expect_outcome(PHASE, pd, reuse, drop, {name, " phase"});
        foreach (classes[index]) begin
          delta(PHASE, pd, classes[index], frags, bytes, beats);
          counts = {counts, $sformatf(", class %0d: %0d fragments %0d bytes", classes[index],
                                      frags, bytes)};
        end
        lve_log::note({where, counts});
      end
    endtask

    virtual task body();
      int concerned = (1 << header) | (1 << key) | (1 << reuse);
      int others = $urandom_range(255) & ~concerned;
      env.frame_cycles = 900;
      bring_up(others | concerned);
      set_framers(PACE_FULL, 1, 300, 5, 20);
      set_sinks(SINK_RANDOM, 80);
      env.start_traffic();
      wait_all_confirmed();

      phase(1'b1);
      set_policy(others);
      resume();
      phase(1'b0);
      resume();

      wait_cycles(cycles);
      finish();
      lve_log::check(env.scoreboard.probes_recovered > 0 && env.scoreboard.probes_missed == 0,
                     "clean fragment after each fault", "every probe clean",
                     $sformatf("%0d recovered, %0d missed", env.scoreboard.probes_recovered,
                               env.scoreboard.probes_missed));
    endtask
  endclass

  // FULL CLASSIFIER
  class lve_test_table_full extends lve_test;
    localparam int CAPACITY = CLS_WAYS * 2 * LVE_CFG_DEFAULT.cls_rows + LVE_CFG_DEFAULT.stash;
    localparam int READ_STASH = 1 << 18;  // CMD_READ: entry is in the stash

    int              port;
    bit              fill_member[int];
    bit              fill_seen[int];
    longint unsigned fill_fragments;
    int              full_results;
    int              inserts;
    int              insert_limit = 8000;
    int              deletes = 24;

    function new(lve_env env);
      super.new(env);
      cycles = 4000;
      cycle_limit = 64'd3_000_000;
    endfunction

    // Input fragments of the fill port that carry a port ID this test inserted.
    task watch();
      bit in_packet[2];
      virtual lve_stream_if vif;
      forever begin
        @(posedge env.ctl.clk);
        for (int dir = 0; dir < 2; dir++) begin
          if (dir == 0) vif = env.ds_in;
          else vif = env.us_in;
          if (!env.live || !vif.tvalid[port] || (dir == 0 && !vif.tready[port])) continue;
          if (!in_packet[dir] && vif.tkeep[port] != 0 &&
              fill_member.exists(int'(vif.tuser[port][15:0]))) begin
            fill_fragments++;
            fill_seen[int'(vif.tuser[port][15:0])] = 1'b1;
          end
          in_packet[dir] = !vif.tlast[port];
        end
      end
    endtask

    function void add(int port_id, int onu, bit bcast, bit encrypt);
      env.shadow[port][port_id] = '{onu, bcast, encrypt};
      env.pid_list[port].push_back(port_id);
      fill_member[port_id] = 1'b1;
    endfunction

    // Traffic is not paused: no fragment carries the new port ID before the insert is done.
    task insert(int port_id, int onu, bit bcast, bit encrypt, output int result,
                input int expect_result = -1);
      env.command(lve_reg("OP_INSERT"), port, port_id, lve_reg_entry(onu, bcast, encrypt, 0), '0,
                  0, result, expect_result, 1'b0);
      inserts++;
      if (result == lve_reg("RES_OK")) add(port_id, onu, bcast, encrypt);
      if (result == lve_reg("RES_FULL")) full_results++;
    endtask

    task insert_new(output int result, input int expect_result = -1);
      insert(env.unknown_pid(port), $urandom_range(env.onus_used - 1), $urandom_range(63) == 0,
             $urandom_range(99) < 80, result, expect_result);
    endtask

    task fill();
      int result;
      while (env.shadow[port].size() < CAPACITY && inserts < insert_limit) begin
        insert_new(result);
        if (result == lve_reg("RES_FULL") && full_results == 1)
          lve_log::note($sformatf("first full result after %0d entries", env.shadow[port].size()));
      end
      lve_log::check_value($sformatf("port %0d entries after %0d inserts", port, inserts), CAPACITY,
                           env.shadow[port].size());
    endtask

    function int pick_inserted();
      int port_ids[$];
      foreach (fill_member[port_id]) port_ids.push_back(port_id);
      return port_ids[$urandom_range(port_ids.size() - 1)];
    endfunction

    // Every entry read back against the model, which also gives its way, row or stash entry.
    task read_all(output int stash_ids[$]);
      int result, word;
      stash_ids.delete();
      foreach (env.pid_list[port][index]) begin
        int port_id = env.pid_list[port][index];
        env.command(lve_reg("OP_READ"), port, port_id, 0, '0, 0, result, lve_reg("RES_OK"), 1'b0);
        env.apb.read(reg_addr("CMD_READ"), word);
        if (word & READ_STASH) stash_ids.push_back(port_id);
      end
    endtask

    // The framers stop picking the port ID first. The command pauses the port, so that no
    // fragment meets it in the window where their order is free.
    task remove(int port_id);
      int result;
      foreach (env.pid_list[port][index])
        if (env.pid_list[port][index] == port_id) begin
          env.pid_list[port].delete(index);
          break;
        end
      env.shadow[port].delete(port_id);
      fill_member.delete(port_id);
      env.command(lve_reg("OP_DELETE"), port, port_id, 0, '0, 0, result, lve_reg("RES_OK"));
    endtask

    virtual task body();
      int stash_ids[$];
      int victims[$];
      shadow_entry_t victim_entries[$];
      int result, fulls_before;

      port = $urandom_range(env.ports - 1);
      bring_up(0);
      set_framers(PACE_FULL, 1, 200, 5, 20);
      set_sinks(SINK_RANDOM, 85);
      fork
        watch();
      join_none
      env.start_traffic();
      wait_all_confirmed();

      // fill, then refusals once every entry is taken
      fill();
      repeat (8) insert_new(result, lve_reg("RES_FULL"));
      read_all(stash_ids);
      lve_log::check_value("entries in the stash of the full classifier", LVE_CFG_DEFAULT.stash,
                           stash_ids.size());

      // delete stash and row entries
      for (int index = 0; index < 2 && index < stash_ids.size(); index++)
        victims.push_back(stash_ids[index]);
      while (victims.size() < deletes) begin
        int port_id = pick_inserted();
        bit chosen = 1'b0;
        foreach (victims[index]) chosen |= victims[index] == port_id;
        if (!chosen) victims.push_back(port_id);
      end
      foreach (victims[index]) begin
        victim_entries.push_back(env.shadow[port][victims[index]]);
        remove(victims[index]);
      end
      begin
        int missing;
        env.command(lve_reg("OP_READ"), port, victims[0], 0, '0, 0, missing,
                    lve_reg("RES_MISSING"), 1'b0);
      end

      // new port IDs until the table refuses again, then the deleted ones
      fulls_before = full_results;
      while (full_results < fulls_before + 8 && inserts < insert_limit) insert_new(result);
      foreach (victims[index])
        insert(victims[index], victim_entries[index].onu, victim_entries[index].bcast,
               victim_entries[index].encrypt, result);
      lve_log::check(full_results >= fulls_before + 8, "full results after the deletes",
                     "at least 8", $sformatf("%0d", full_results - fulls_before));
      read_all(stash_ids);

      wait_cycles(cycles);
      finish();
      lve_log::check(full_results > 0, "table-full results", "some", "none");
      lve_log::check(fill_seen.size() >= 100, "inserted port IDs carried by traffic on the fill port",
                     "at least 100", $sformatf("%0d", fill_seen.size()));
      lve_log::note($sformatf("port %0d: %0d inserts, %0d refused as full, %0d entries at the end",
                              port, inserts, full_results, env.shadow[port].size()));
      lve_log::note($sformatf("port %0d: %0d fragments on %0d inserted port IDs", port,
                              fill_fragments, fill_seen.size()));
    endtask
  endclass

  // BURST ERRORS
  class lve_test_bursts extends lve_test;
    localparam int KIND_COUNT = lve_framer::BURST_KINDS;

    function new(lve_env env);
      super.new(env);
      cycles = 20000;
    endfunction

    // The model's US counters must show every fragment in the class the framer sent it for.
    task check_intent();
      int kinds[KIND_COUNT];
      int cut_then_other = 0;
      int reopened = 0;
      int broadcast = 0;
      int unknown = 0;
      int flagged = 0;
      int dropped = 0;
      for (int port = 0; port < env.ports; port++) begin
        lve_framer framer = env.framers[2*port+1];
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          longint unsigned frags, bytes;
          lve_model_counter(port, 1, cls, frags, bytes);
          lve_log::check_value($sformatf("port %0d US class %0d fragments sent for it", port,
                                         cls), framer.intended_frags[cls], frags);
          lve_log::check_value($sformatf("port %0d US class %0d bytes sent for it", port, cls),
                               framer.intended_bytes[cls], bytes);
        end
        for (int kind = 0; kind < KIND_COUNT; kind++) kinds[kind] += framer.burst_kinds[kind];
        cut_then_other += framer.cut_then_other;
        reopened += framer.reopened;
        broadcast += framer.foreign_broadcast;
        unknown += framer.unknown_pids;
        flagged += framer.burst_flagged;
        dropped += framer.burst_dropped;
      end
      for (int kind = 0; kind < KIND_COUNT; kind++) begin
        lve_framer::burst_e name = lve_framer::burst_e'(kind);
        lve_log::check(kinds[kind] > 0, $sformatf("bursts of kind %s", name.name()), "some",
                       "none");
      end
      lve_log::check(cut_then_other > 0,
                     "truncated bursts followed by another ONU's clean fragment", "some", "none");
      lve_log::check(reopened > 0, "clean bursts from the end of a good window inside a bad one",
                     "some", "none");
      lve_log::check(broadcast > 0, "broadcast port IDs in a burst", "some", "none");
      lve_log::check(flagged > 0 && dropped > 0, "burst errors flagged and dropped", "some of each",
                     $sformatf("%0d flagged, %0d dropped", flagged, dropped));
      lve_log::note($sformatf("bursts: %0d clean, %0d none open, %0d early, %0d late, %0d truncated, %0d foreign, %0d overlapping, %0d past the frame",
                              kinds[0], kinds[1], kinds[2], kinds[3], kinds[4], kinds[5], kinds[6],
                              kinds[7]));
      lve_log::note($sformatf("burst errors: %0d flagged, %0d dropped, %0d broadcast, %0d unknown port IDs, %0d cuts followed by another ONU, %0d reopened after an overlap",
                              flagged, dropped, broadcast, unknown, cut_then_other, reopened));
    endtask

    virtual task body();
      int burst_bit = 1 << int'(ERR_BURST);
      bit drop_first = $urandom_range(1);
      int policy = $urandom_range(255) & ~burst_bit;
      bring_up(drop_first ? policy | burst_bit : policy);
      set_framers(PACE_FULL, 1, 300, 5, 20);
      for (int port = 0; port < env.ports; port++) env.framers[2*port+1].burst_fault_percent = 60;
      set_sinks(SINK_RANDOM, 85);
      env.start_traffic();
      wait_cycles(cycles / 2);
      pause();
      set_policy(env.policy ^ burst_bit);
      resume();
      wait_cycles(cycles / 2);
      finish();
      check_intent();
    endtask
  endclass

  function automatic lve_test lve_test_factory(string name, lve_env env);
    lve_test_smoke        smoke;
    lve_test_random       random;
    lve_test_latency      latency;
    lve_test_backpressure backpressure;
    lve_test_errors       errors;
    lve_test_reset        reset;
    lve_test_load         load;
    lve_test_recovery     recovery;
    lve_test_hold_short   hold_short;
    lve_test_commands     commands;
    lve_test_throughput   throughput;
    lve_test_contract     contract;
    lve_test_lost_mark    lost_mark;
    lve_test_us_drop      us_drop;
    lve_test_table_full   table_full;
    lve_test_bursts       bursts;
    case (name)
      "smoke": begin
        smoke = new(env);
        return smoke;
      end
      "random": begin
        random = new(env);
        return random;
      end
      "latency": begin
        latency = new(env);
        return latency;
      end
      "backpressure": begin
        backpressure = new(env);
        return backpressure;
      end
      "errors": begin
        errors = new(env);
        return errors;
      end
      "reset": begin
        reset = new(env);
        return reset;
      end
      "load": begin
        load = new(env);
        return load;
      end
      "recovery": begin
        recovery = new(env);
        return recovery;
      end
      "hold_short": begin
        hold_short = new(env);
        return hold_short;
      end
      "commands": begin
        commands = new(env);
        return commands;
      end
      "throughput": begin
        throughput = new(env);
        return throughput;
      end
      "contract": begin
        contract = new(env);
        return contract;
      end
      "lost_mark": begin
        lost_mark = new(env);
        return lost_mark;
      end
      "us_drop": begin
        us_drop = new(env);
        return us_drop;
      end
      "table_full": begin
        table_full = new(env);
        return table_full;
      end
      "bursts": begin
        bursts = new(env);
        return bursts;
      end
      default: return null;
    endcase
  endfunction

endpackage
