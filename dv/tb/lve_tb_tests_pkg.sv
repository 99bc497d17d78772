package lve_tb_tests_pkg;

  import lve_pkg::*;
  import lve_tb_pkg::*;

  class lve_test;
    lve_env          env;
    longint unsigned cycles = 8000;
    longint unsigned cycle_limit = 400000;
    longint unsigned stall_limit = 20000;
    bit              apb_lock;
    longint unsigned key_uses[MAX_PORTS][BCAST_CONTEXT+1][2];  // clean output fragments per slot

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
      env.policy = bits & lve_reg("RX_POLICY_MASK");
      env.apb.write(reg_addr("RX_POLICY"), env.policy);
      env.apb.read(reg_addr("RX_POLICY"), value);
      lve_log::check_value("RX_POLICY read back", env.policy, 32'(value));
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
        env.framers[pd].pace = env.framers[pd].transmit ? pace : PACE_LINE;
        env.framers[pd].min_length = min_length;
        env.framers[pd].max_length = max_length;
        env.framers[pd].long_percent = long_percent;
        env.framers[pd].clear_percent = clear_percent;
      end
    endfunction

    // Idle gaps before the bursts of a transmit direction, so that a burst starts from an
    // empty engine.
    function void set_burst_gaps(int cycles);
      for (int pd = 0; pd < 2 * env.ports; pd++)
        if (env.framers[pd].transmit && env.framers[pd].bursts)
          env.framers[pd].burst_gap_max = cycles;
    endfunction

    // The receive direction of an ONU also carries the fragments of other ONUs.
    function void set_foreign(int percent);
      for (int pd = 0; pd < 2 * env.ports; pd++)
        if (!env.framers[pd].transmit && !env.framers[pd].bursts)
          env.framers[pd].foreign_percent = percent;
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

    // KEY STORE PROTECTION
    function int row_of(int context_index, int slot);
      return lve_reg_ecc_row(context_index % 128, context_index == BCAST_CONTEXT, slot);
    endfunction

    function int ds_slot(int port, int context_index);
      int ds_active, us_active, record, target, ds_taken, us_taken;
      longint unsigned frame, window_end;
      void'(lve_model_context(port, context_index, ds_active, us_active, record, target, ds_taken,
                              us_taken, frame, window_end));
      return ds_active;
    endfunction

    // A stored position of the half: even positions belong to half 0.
    function int position_in(int half);
      return 2 * $urandom_range(ECC_CODE_W / 2 - 1) + half;
    endfunction

    // Two distinct positions of the half, or one in each half when half is 2.
    function void pair_in(int half, output int first, output int second);
      if (half == 2) begin
        first = position_in(0);
        second = position_in(1);
      end else begin
        first = position_in(half);
        do second = position_in(half); while (second == first);
      end
    endfunction

    function bit row_clean(int port, int row);
      int flips0, flips1, valid, poisoned;
      void'(lve_model_key_row(port, row, flips0, flips1, valid, poisoned));
      return flips0 == 0 && flips1 == 0;
    endfunction

    function bit row_valid(int port, int row);
      int flips0, flips1, valid, poisoned;
      void'(lve_model_key_row(port, row, flips0, flips1, valid, poisoned));
      return valid != 0;
    endfunction

    // Flips go only into rows that hold none since their last write or settle point, so that no
    // repair of the row can be under way. With hold set the port's traffic stops for 20 cycles
    // first, so that no fragment is decided in the window where its order against the flip is
    // free.
    task flip(int port, int row, int positions[$], bit hold = 1'b1);
      if (!row_clean(port, row))
        $fatal(1, "seed=%0d flip into row %0d of port %0d, which already holds one", lve_log::seed,
               row, port);
      if (!row_valid(port, row)) env.coverage.ecc_case(lve_coverage::CASE_INVALID_ROW);
      if (hold) begin
        env.gate[port] = 1'b1;
        wait_cycles(20);
      end
      env.key_flip(port, row, positions);
      if (hold) env.gate[port] = 1'b0;
    endtask

    task flip_one(int port, int row, int half, bit hold = 1'b1);
      int positions[$];
      positions.push_back(position_in(half));
      flip(port, row, positions, hold);
    endtask

    task flip_two(int port, int row, int half, bit hold = 1'b1);
      int positions[$];
      int first, second;
      pair_in(half, first, second);
      positions.push_back(first);
      positions.push_back(second);
      flip(port, row, positions, hold);
    endtask

    // A key load with injection armed for its port. An accepted load disarms the port, and a
    // refused one leaves it armed.
    task inject_load(int port, int context_index, int slot, int position_a, int position_b,
                     bit flip_a, bit flip_b, output int result, input int expect_result = -1);
      logic [ECC_CODE_W-1:0] mask = '0;
      bit armed;
      bit ok;
      env.ecc_arm(port, position_a, position_b, flip_a, flip_b);
      env.command(lve_reg("OP_KEY_LOAD"), port, 0,
                  lve_reg_entry(context_index % 128, context_index == BCAST_CONTEXT, 0, slot),
                  random_key(), 0, result, expect_result);
      ok = result == lve_reg("RES_OK");
      env.ecc_armed(armed);
      lve_log::check(armed == !ok, $sformatf("ECC_INJECT.armed after a key load with result %0d",
                                             result), ok ? "0" : "1", $sformatf("%0d", armed));
      if (!ok) begin
        env.coverage.ecc_case(lve_coverage::CASE_INJECT_REFUSED);
        return;
      end
      if (flip_a && position_a < ECC_CODE_W) mask[position_a] = 1'b1;
      if (flip_b && position_b < ECC_CODE_W) mask[position_b] = 1'b1;
      if (mask == '0) env.coverage.ecc_case(lve_coverage::CASE_INJECT_NOTHING);
      if (flip_a && flip_b && position_a == position_b && position_a < ECC_CODE_W)
        env.coverage.ecc_case(lve_coverage::CASE_INJECT_SAME);
      env.coverage.ecc_flips(lve_coverage::ECC_INJECTED, mask, context_index == BCAST_CONTEXT);
    endtask

    function bit row_poisoned(int port, int row);
      int flips0, flips1, valid, poisoned;
      void'(lve_model_key_row(port, row, flips0, flips1, valid, poisoned));
      return poisoned != 0;
    endfunction

    // At a settle point the model must hold the slot as poisoned.
    function void expect_poisoned(int port, int row, int code);
      int flips0, flips1, valid, poisoned;
      void'(lve_model_key_row(port, row, flips0, flips1, valid, poisoned));
      lve_log::check(poisoned != 0, $sformatf("port %0d row %0d at a settle point", port, row),
                     "poisoned", "not poisoned");
      if (poisoned) env.coverage.ecc_case(code);
    endfunction

    // Clean output fragments are counted per context and key slot, from TUSER at the outputs.
    task watch_keys();
      bit in_packet[PD_COUNT];
      bit is_mark[PD_COUNT];
      logic [63:0] first_user[PD_COUNT];
      forever begin
        @(posedge env.ctl.clk);
        if (!env.live) continue;
        for (int port = 0; port < env.ports; port++) begin
          for (int dir = 0; dir < 2; dir++) begin
            int pd = 2 * port + dir;
            virtual lve_stream_if out = env.out_vif(dir);
            bit taken = out.tvalid[port] && out.tready[port];
            logic [KEEP_W-1:0] keep = out.tkeep[port];
            bit last = out.tlast[port];
            logic [63:0] user = out.tuser[port];
            if (!taken) continue;
            if (!in_packet[pd]) begin
              first_user[pd] = user;
              is_mark[pd] = keep == 0 && last;
            end
            in_packet[pd] = !last;
            if (last && !is_mark[pd]) key_used(port, first_user[pd], user);
          end
        end
      end
    endtask

    function void key_used(int port, logic [63:0] first, logic [63:0] last);
      lve_desc_t desc = first;
      shadow_entry_t entry;
      if (last[61] || desc.key_index == 2'd0 || desc.key_index == 2'd3) return;
      if (!env.shadow[port].exists(int'(desc.port_id))) return;
      entry = env.shadow[port][int'(desc.port_id)];
      key_uses[port][entry.bcast ? BCAST_CONTEXT : entry.onu][int'(desc.key_index) - 1]++;
    endfunction

    // Waits, for up to the given number of frames, until the slot's count of clean fragments has
    // grown past the earlier one.
    task expect_use(int port, int context_index, int slot, longint unsigned earlier, int frames,
                    string what);
      longint unsigned stop = lve_log::now() + frames * env.frame_cycles;
      while (key_uses[port][context_index][slot] <= earlier && lve_log::now() < stop)
        wait_cycles(16);
      lve_log::check(key_uses[port][context_index][slot] > earlier,
                     $sformatf("port %0d context %0d slot %0d %s", port, context_index, slot, what),
                     "clean fragments under the loaded key", "none");
    endtask

    // Repairs forced by single flips in rows that the traffic reads, a few at a time with a
    // settle point after each group, until the given cycle. A single flip leaves every output
    // as it was, so the traffic is not held.
    task force_repairs(longint unsigned stop, int group = 4, int spacing = 400);
      while (lve_log::now() + group * spacing < stop) begin
        repeat (group) begin
          int port = $urandom_range(env.ports - 1);
          int context_index = $urandom_range(env.onus_used);
          int row;
          if (context_index == env.onus_used) context_index = BCAST_CONTEXT;
          row = row_of(context_index, ds_slot(port, context_index));
          if (row_clean(port, row) && row_valid(port, row))
            flip_one(port, row, $urandom_range(1), 1'b0);
          wait_cycles(spacing);
        end
        lock();
        env.ecc_settle();
        unlock();
      end
    endtask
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
      set_foreign(10);
      set_burst_gaps(200);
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
      set_foreign(10);
      set_burst_gaps(300);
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

    // The scrubber runs at its shortest interval and single flips force repairs, neither of
    // which may move a beat. Transmit bursts follow idle gaps, so that each starts from an
    // empty engine.
    virtual task body();
      bring_up(0);
      env.ecc_control(1'b1, 1);
      set_framers(PACE_FULL, 1, 300, 5, 20);
      set_foreign(10);
      set_burst_gaps(200);
      set_sinks(SINK_READY, 100);
      env.start_traffic();
      if (env.backdoor) force_repairs(lve_log::now() + cycles);
      else wait_cycles(cycles);
      finish();
      lve_log::check(env.scoreboard.latency_beats > 1000, "latency sample", "over 1000 beats",
                     $sformatf("%0d", env.scoreboard.latency_beats));
      for (int dir = 0; dir < 2; dir++)
        lve_log::check(env.scoreboard.latency_dir_beats[dir] > 200,
                       $sformatf("latency sample on %s", dir ? "US" : "DS"), "over 200 beats",
                       $sformatf("%0d", env.scoreboard.latency_dir_beats[dir]));
      lve_log::check_value("held beats without backpressure", 0, env.scoreboard.held_beats);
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
      lve_log::check(env.scoreboard.held_beats > 1000, "held transmit beats", "over 1000",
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
          if (env.framers[pd].transmit && (kind == FAULT_KEY_INDEX_3 || kind == FAULT_EMPTY_SLOT))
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
      expect_command(op_announce, 0, 0,
                     env.onu ? lve_reg_entry(0, 1, 0, 1) : lve_reg_entry(100, 0, 0, 1),
                     env.next_switch_frame(0, 3), lve_reg("RES_EMPTY"),
                     "announce onto an empty slot");
      switch_frame = env.next_switch_frame(0, 2);
      expect_command(op_announce, 0, 0, slot_b, switch_frame, ok, "announce B");
      expect_command(op_load, 0, 0, slot_b, 0, lve_reg("RES_PENDING"), "key load into pending B");
      expect_command(op_announce, 0, 0, slot_a, switch_frame, lve_reg("RES_ACTIVE"),
                     "announce onto active A");

      // DS ahead of US: half taken. The receive grace window then opens on either line.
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
      expect_command(lve_reg("OP_INSERT"), 0, port_id, lve_reg_entry(env.onus_used - 1, 0, 1, 0),
                     0, lve_reg("RES_DUPLICATE"), "duplicate insert");
      expect_command(lve_reg("OP_DELETE"), 0, absent, 0, 0, lve_reg("RES_MISSING"), "delete absent");
      expect_command(lve_reg("OP_MODIFY"), 0, absent, 0, 0, lve_reg("RES_MISSING"), "modify absent");
      expect_command(lve_reg("OP_READ"), 0, absent, 0, 0, lve_reg("RES_MISSING"), "read absent");
      expect_command(lve_reg("OP_READ"), 0, port_id, 0, 0, lve_reg("RES_OK"), "read present");
      expect_command(12, 0, port_id, 0, 0, lve_reg("RES_BAD_ARGUMENT"), "unknown opcode");
      if (env.ports < MAX_PORTS)
        expect_command(lve_reg("OP_READ"), env.ports, port_id, 0, 0, lve_reg("RES_BAD_ARGUMENT"),
                       "port above CONFIG.ports");

      // the ONU build holds ONU 0 and the broadcast context only
      if (env.onu) begin
        expect_command(lve_reg("OP_INSERT"), 0, absent, lve_reg_entry(1, 0, 1, 0), 0,
                       lve_reg("RES_BAD_ARGUMENT"), "insert for ONU 1");
        expect_command(lve_reg("OP_KEY_LOAD"), 0, 0, lve_reg_entry(2, 0, 0, 1), 0,
                       lve_reg("RES_BAD_ARGUMENT"), "key load for ONU 2");
        expect_command(lve_reg("OP_ANNOUNCE"), 0, 0, lve_reg_entry(100, 0, 0, 1),
                       env.next_switch_frame(0, 3), lve_reg("RES_BAD_ARGUMENT"),
                       "announce for ONU 100");
        expect_command(lve_reg("OP_MODIFY"), 0, port_id, lve_reg_entry(127, 0, 1, 0), 0,
                       lve_reg("RES_BAD_ARGUMENT"), "modify to ONU 127");
      end
    endtask

    task apb_phase();
      int value, previous;
      bit slverr;
      env.apb.access(1'b0, 12'h7FC, 0, value, slverr);
      lve_log::check(slverr, "read of an unmapped address", "PSLVERR", "OKAY");
      env.apb.access(1'b0, 12'h1C8, 0, value, slverr);
      lve_log::check(slverr, "read of the first unmapped address", "PSLVERR", "OKAY");
      env.apb.access(1'b0, SEED0, 0, value, slverr);
      if (env.masked)
        lve_log::check(!slverr && value == 0, "read of SEED0", "OKAY, 0",
                       $sformatf("%0d, 0x%08h", slverr, value));
      else
        lve_log::check(slverr, "read of SEED0, unmapped in an unmasked build", "PSLVERR", "OKAY");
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
      set_foreign(5);
      set_burst_gaps(100);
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

    // A receive beat in the first cycle is ignored, one in the sixth is dropped under init. The
    // transmit beat waits for TREADY, which stays low until the engine is ready.
    task early_traffic();
      virtual lve_stream_if tx_in = env.in_vif(env.tx_dir);
      virtual lve_stream_if rx_in = env.in_vif(env.rx_dir);
      lve_desc_t desc = '0;
      desc.port_id = 16'h0123;
      desc.length = 14'd8;
      tx_in.tvalid[0] <= 1'b1;
      tx_in.tdata[0]  <= '0;
      tx_in.tkeep[0]  <= KEEP_W'(8'hFF);
      tx_in.tlast[0]  <= 1'b1;
      tx_in.tuser[0]  <= desc;
      for (int step = 0; step < 6; step++) begin
        rx_in.tvalid[0] <= step == 0 || step == 5;
        rx_in.tdata[0]  <= noise(8);
        rx_in.tkeep[0]  <= KEEP_W'(8'hFF);
        rx_in.tlast[0]  <= 1'b1;
        rx_in.tuser[0]  <= desc;
        @(posedge env.ctl.clk);
        if (step < 3)
          lve_log::check(!tx_in.tready[0], "transmit TREADY right after reset", "0", "1");
      end
      rx_in.tvalid[0] <= 1'b0;
      while (!tx_in.tready[0]) @(posedge env.ctl.clk);
      tx_in.tvalid[0] <= 1'b0;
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
      set_foreign(10);
      set_burst_gaps(100);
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
      lve_model_counter(0, env.rx_dir, lve_reg("CLASS_INIT"), init_frags, init_bytes);
      lve_log::check_value("receive fragments counted under init", 1, init_frags);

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

    // A transmit direction with bursts leaves idle words between its bursts, and now and then
    // replaces a burst by a stretch of one-beat bursts at a packet every two cycles.
    virtual task body();
      env.frame_length = '{12288, 12288};
      bring_up(0);
      set_framers(PACE_LINE, 16, 16, 0, 0);
      for (int pd = 0; pd < 2 * env.ports; pd++) begin
        env.framers[pd].back_to_back = 1'b1;
        env.framers[pd].whole_words = 1'b1;
        if (env.framers[pd].transmit) env.framers[pd].idle_percent = 0;
        if (env.framers[pd].transmit && env.framers[pd].bursts) begin
          env.framers[pd].gap_words_max = 24;
          env.framers[pd].stretch_percent = 10;
        end
      end
      set_sinks(SINK_READY, 100);
      env.ecc_control(1'b1, 1);
      env.scoreboard.metering = 1'b1;
      env.start_traffic();
      fork
        snapshot_after_first_frames();
      join_none
      stop_cycle = lve_log::now() + cycles;
      if (env.beat_bytes == 16) begin
        fork
          stretches(stop_cycle);
        join_none
      end
      if (env.backdoor) force_repairs(stop_cycle, 8, 500);
      while (lve_log::now() < stop_cycle) wait_cycles(1);
      env.scoreboard.metering = 1'b0;
      stop_cycle = lve_log::now();
      snapshot(1);
      finish();
      report_pipelines();
      report_line();
      if (env.beat_bytes == 16) report_stretches();
    endtask

    // 16-BYTE BEATS
    // Stretches of three kinds: after an idle gap every transmit input starts a long fragment
    // at a beat a cycle, every receive input carries 8-byte fragments at the densest spacing
    // of its contract, or long fragments whose tails are realigned.
    int stretch_kinds[3];

    task stretches(longint unsigned stop);
      while (lve_log::now() + 6000 < stop) begin
        int kind = $urandom_range(2);
        wait_cycles($urandom_range(3000, 1000));
        for (int pd = 0; pd < 2 * env.ports; pd++) begin
          lve_framer framer = env.framers[pd];
          if (framer.transmit && kind == 0) framer.stall = 1'b1;
          if (!framer.transmit && kind == 1) begin
            framer.min_length = 8;
            framer.max_length = 8;
            framer.dense = 1'b1;
          end
          if (!framer.transmit && kind == 2) begin
            framer.min_length = 600;
            framer.max_length = 1500;
            framer.tail_percent = 100;
          end
        end
        if (kind == 0) begin
          wait_cycles(200);
          for (int pd = env.tx_dir; pd < 2 * env.ports; pd += 2) begin
            env.framers[pd].surge_length = 8 * $urandom_range(512, 128);
            env.framers[pd].stall = 1'b0;
          end
        end else begin
          wait_cycles(2500);
          for (int pd = env.rx_dir; pd < 2 * env.ports; pd += 2) begin
            env.framers[pd].min_length = 16;
            env.framers[pd].max_length = 16;
            env.framers[pd].dense = 1'b0;
            env.framers[pd].tail_percent = lve_framer::TAIL_PERCENT;
          end
        end
        stretch_kinds[kind]++;
      end
    endtask

    function void report_stretches();
      lve_log::note($sformatf("stretches: %0d transmit surges after an idle gap, %0d of dense 8-byte receive fragments, %0d of realigned tails",
                              stretch_kinds[0], stretch_kinds[1], stretch_kinds[2]));
      if (cycles >= 100000)
        foreach (stretch_kinds[kind])
          lve_log::check(stretch_kinds[kind] > 0, $sformatf("stretches of kind %0d", kind), "some",
                         "none");
    endfunction

    // Share of the line rate of line bytes over a window, the 8-byte line in words
    function real line_share(longint unsigned bytes, longint unsigned window);
      if (window == 0) return 0.0;
      if (env.beat_bytes == 16)
        return 100.0 * 64.0 * bytes / (real'(lve_framer::LINE_RATE) * window);
      return 100.0 * (bytes / 8) * lve_framer::LINE_WORD / (10000.0 * window);
    endfunction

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
        real rate = env.beat_bytes == 16 ? line_share(env.scoreboard.meter_line[pd], window) :
                                           line_share(8 * words, window);
        real carried = line_share(env.scoreboard.meter_out_line[pd],
                                  env.scoreboard.meter_out_last[pd] - env.scoreboard.meter_out_from[pd]);
        longint unsigned bytes, deadline_frags, contract_frags;
        string drops = "";

        for (int cls = 1; cls < 16; cls++)
          if (env.scoreboard.dropped_by_class[pd][cls] != 0)
            drops = {drops, $sformatf(" %0d in class %0d", env.scoreboard.dropped_by_class[pd][cls], cls)};
        lve_log::note($sformatf("%s: %0d beats offered in %0d cycles, %0.1f%% of line rate",
                                name, beats, window, rate));
        lve_log::note($sformatf("%s: output carries %0.1f%% of line rate", name, carried));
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

        if (dir == env.rx_dir) begin
          env.read_counter(port, dir, contract, contract_frags, bytes);
          lve_log::check_value($sformatf("%s contract fragments", name), 0, contract_frags);
          lve_log::check_value($sformatf("%s beats out and dropped", name),
                               env.scoreboard.input_beats[pd],
                               env.scoreboard.output_beats[pd] + env.scoreboard.dropped_beats[pd]);
          lve_log::check(env.scoreboard.meter_from[pd] != 0 && rate >= 95.0,
                         $sformatf("%s offered rate after the first frame", name),
                         "at least 95% of line rate", $sformatf("%0.1f%%", rate));
        end else begin
          if (env.beat_bytes == 16)
            lve_log::check(carried >= 95.0, $sformatf("%s output rate after the first frame", name),
                           "at least 95% of line rate", $sformatf("%0.1f%%", carried));
          lve_log::note($sformatf("%s: TREADY low in %0d cycles, %0d of them with TVALID", name,
                                  env.scoreboard.ready_low[port], env.scoreboard.ready_stalls[port]));
          if (env.framers[pd].stretch_percent > 0) begin
            lve_log::check(env.framers[pd].stretches > 0,
                           $sformatf("%s stretches of one-beat bursts", name), "some", "none");
            lve_log::note($sformatf("%s: %0d stretches of one-beat bursts", name,
                                    env.framers[pd].stretches));
          end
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
      set_foreign(5);
      set_burst_gaps(100);
      set_sinks(SINK_RANDOM, 85);
      env.start_traffic();
      wait_all_confirmed();
      while (injected < faults) begin
        int pd = $urandom_range(2 * env.ports - 1);
        lve_framer framer = env.framers[pd];
        fault_e kind = KINDS[$urandom_range($size(KINDS) - 1)];
        if (framer.transmit && kind == FAULT_KEY_INDEX_3) kind = FAULT_HEADER;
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
      virtual lve_stream_if tx_in;
      forever begin
        @(posedge env.ctl.clk);
        tx_in = env.in_vif(env.tx_dir);
        for (int port = 0; port < env.ports; port++)
          if (env.live && tx_in.tvalid[port] && !tx_in.tready[port]) stalls++;
      end
    endtask

    virtual task body();
      longint unsigned deadline, contract;
      bring_up(0);
      set_framers(PACE_FULL, 1, 8, 0, 50);
      for (int pd = env.tx_dir; pd < 2 * env.ports; pd += 2) env.framers[pd].idle_percent = 0;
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
      lve_log::check(env.scoreboard.held_beats > 1000, "held transmit beats", "over 1000",
                     $sformatf("%0d", env.scoreboard.held_beats));
      lve_log::check(stalls > 0, "transmit input stalled by full records", "some cycles", "none");
      lve_log::note($sformatf("%0d transmit input cycles stalled, %0d held beats", stalls,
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
        int onu = index % env.onus_used;
        env.command(lve_reg("OP_INSERT"), 0, port_id, lve_reg_entry(onu, 0, 1, 0), '0, 0, result,
                    lve_reg("RES_OK"));
        env.shadow[0][port_id] = '{onu, 1'b0, 1'b1};
        spare.push_back(port_id);
      end

      set_framers(PACE_FULL, 1, 300, 5, 30);
      env.framers[env.tx_dir].idle_percent = 0;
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
                         lve_reg_entry(env.onu ? 0 : $urandom_range(127), 0, $urandom_range(1), 0),
                         '0, 0, result,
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
      virtual lve_stream_if tx_in;
      forever begin
        @(posedge env.ctl.clk);
        tx_in = env.in_vif(env.tx_dir);
        if (counting && tx_in.tvalid[0]) begin
          offered++;
          if (tx_in.tready[0]) accepted++;
          else stalls++;
        end
      end
    endtask

    virtual task body();
      env.frame_cycles = 2100;
      env.frame_length[env.tx_dir] = env.beat_bytes == 16 ? 65536 : 16384;
      env.frame_length[env.rx_dir] = 2048;
      bring_up(0);
      set_framers(PACE_FULL, 1024, 1024, 0, 0);
      env.framers[env.tx_dir].idle_percent = 0;
      env.framers[env.tx_dir].bcast_percent = 0;
      env.framers[env.tx_dir].max_window = 16384;
      set_sinks(SINK_READY, 100);
      fork
        monitor();
      join_none
      env.start_traffic(64'b1 << env.tx_dir);
      wait_confirmed(0, env.tx_dir, env.frame_base[0] + 1);
      counting = 1'b1;
      wait_cycles(cycles);
      counting = 1'b0;
      finish();

      lve_log::check_value("transmit input cycles with TVALID and no TREADY", 0, stalls);
      lve_log::check(offered > cycles * 9 / 10, "transmit beats offered", $sformatf("over %0d", cycles * 9 / 10),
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
      int pd = env.rx_dir;
      bring_up(0);
      set_framers(PACE_FULL, 1, 300, 10, 20);
      set_sinks(SINK_RANDOM, 85);

      // The receive direction of port 0 sends a beat every cycle once its frames are confirmed,
      // so that no flagged fragment is cut. Its marks follow an idle gap, so that they find room.
      env.scoreboard.loose[pd] = 1'b1;
      env.ctl.line_exempt[0] = 1'b1;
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

      lve_log::check(env.scoreboard.loose_contract[pd] > 0, "port 0 receive contract fragments",
                     "some", "none");
      lve_log::check(env.scoreboard.loose_passed[pd] > 0, "port 0 receive fragments passed",
                     "some", "none");
      lve_log::note($sformatf("port 0 receive: %0d fragments passed, %0d dropped or cut, %0d of %0d bytes out",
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
      set_foreign(5);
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

    // Faults go to the receive direction of the even ports only, so the odd ports carry clean
    // traffic.
    function bit faulted(int pd);
      return pd % 2 == env.rx_dir && (pd / 2) % 2 == 0;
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
      string where = $sformatf("port %0d %s %s, class %0d", pd / 2, pd % 2 ? "US" : "DS", what,
                               cls);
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
      set_foreign(10);
      set_burst_gaps(100);
      set_sinks(SINK_RANDOM, 80);
      env.start_traffic();
      wait_all_confirmed();

      // An ONU flags other ONUs' fragments in the second phase, so that both outcomes occur.
      phase(1'b1);
      set_policy(env.onu ? others & ~(1 << int'(ERR_PORT_ID)) : others);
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
    localparam int READ_STASH = 1 << 18;  // CMD_READ: entry is in the stash

    int              capacity;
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
      capacity = CLS_WAYS * 2 * env.cls_rows + env.stash;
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
          if (!env.live || !vif.tvalid[port] || (dir == env.tx_dir && !vif.tready[port])) continue;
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
      while (env.shadow[port].size() < capacity && inserts < insert_limit) begin
        insert_new(result);
        if (result == lve_reg("RES_FULL") && full_results == 1)
          lve_log::note($sformatf("first full result after %0d entries", env.shadow[port].size()));
      end
      lve_log::check_value($sformatf("port %0d entries after %0d inserts", port, inserts), capacity,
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
      lve_log::check_value("entries in the stash of the full classifier", env.stash,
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
      int other_owner = 0;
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
        other_owner += framer.other_owner_bursts;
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
      if (env.onu)
        lve_log::check(other_owner > 0, "bursts of another ONU on transmit", "some", "none");
      if (env.framers[1].transmit)
        lve_log::check(dropped > 0 && flagged == 0, "burst errors on transmit", "all dropped",
                       $sformatf("%0d flagged, %0d dropped", flagged, dropped));
      else
        lve_log::check(flagged > 0 && dropped > 0, "burst errors flagged and dropped",
                       "some of each", $sformatf("%0d flagged, %0d dropped", flagged, dropped));
      lve_log::note($sformatf("bursts: %0d clean, %0d none open, %0d early, %0d late, %0d truncated, %0d foreign, %0d overlapping, %0d past the frame",
                              kinds[0], kinds[1], kinds[2], kinds[3], kinds[4], kinds[5], kinds[6],
                              kinds[7]));
      lve_log::note($sformatf("burst errors: %0d flagged, %0d dropped, %0d broadcast, %0d unknown port IDs, %0d cuts followed by another ONU, %0d reopened after an overlap",
                              flagged, dropped, broadcast, unknown, cut_then_other, reopened));
    endtask

    // A fragment before the first burst mark is rare at this fault rate, so one confirmed
    // frame of every port opens with one under each policy.
    function void open_with_no_burst();
      for (int port = 0; port < env.ports; port++) env.framers[2*port+1].none_open_frames = 1;
    endfunction

    function void check_opened(string half);
      int left = 0;
      for (int port = 0; port < env.ports; port++) left += env.framers[2*port+1].none_open_frames;
      lve_log::check(left == 0, $sformatf("US frames opened with no burst in the %s half", half),
                     "none left", $sformatf("%0d left", left));
    endfunction

    virtual task body();
      int burst_bit = 1 << int'(ERR_BURST);
      bit drop_first = $urandom_range(1);
      int policy = $urandom_range(255) & ~burst_bit;
      bring_up(drop_first ? policy | burst_bit : policy);
      set_framers(PACE_FULL, 1, 300, 5, 20);
      for (int port = 0; port < env.ports; port++) env.framers[2*port+1].burst_fault_percent = 60;
      set_foreign(10);
      set_burst_gaps(150);
      set_sinks(SINK_RANDOM, 85);
      open_with_no_burst();
      env.start_traffic();
      wait_cycles(cycles / 2);
      pause();
      check_opened("first");
      set_policy(env.policy ^ burst_bit);
      open_with_no_burst();
      resume();
      wait_cycles(cycles / 2);
      finish();
      check_opened("second");
      check_intent();
    endtask
  endclass

  // KEY STORE FLIPS UNDER TRAFFIC
  class lve_test_ecc_flips extends lve_test;
    int rounds = 2;
    int key_bit;
    longint unsigned key_errors[$];  // US fragments in class key, per round

    function new(lve_env env);
      super.new(env);
      cycles = 4000;
      key_bit = 1 << lve_reg("CLASS_KEY");
      void'($value$plusargs("ROUNDS=%d", rounds));
      cycle_limit = 64'd200_000 + 64'd100_000 * rounds;
    endfunction

    function longint unsigned us_key_errors();
      longint unsigned total = 0;
      for (int port = 0; port < env.ports; port++) begin
        longint unsigned frags, bytes;
        lve_model_counter(port, 1, lve_reg("CLASS_KEY"), frags, bytes);
        total += frags;
      end
      return total;
    endfunction

    // One round of flips on one port. The ONU roles come from a shuffle per port: single flips
    // in the active row of onus[0], a split pair and then a poisoning in onus[1], a poisoning in
    // onus[2] in the first round, and injected loads into slot B of onus[3] to onus[5]. Halves
    // swap from round to round and on odd ports, so that port 0 alone meets every kind in its
    // first two rounds.
    task round(int port, int number, int onus[$]);
      int h = (port + number) % 2;
      int bcast_idle = 1 - ds_slot(port, BCAST_CONTEXT);
      int invalid = row_of(127 - number, 1);
      int result, first, second;
      bit armed;
      if (number % 2 == 0) begin
        flip_one(port, row_of(onus[0], ds_slot(port, onus[0])), h);
        flip_one(port, row_of(BCAST_CONTEXT, ds_slot(port, BCAST_CONTEXT)), 1 - h);
        if (number == 0) begin
          flip_two(port, row_of(onus[1], ds_slot(port, onus[1])), 2);
          flip_two(port, row_of(onus[2], ds_slot(port, onus[2])), h);
        end
        flip_two(port, invalid, 1 - h, 1'b0);
        inject_load(port, onus[3], 1, position_in(1 - h), 0, 1'b1, 1'b0, result,
                    lve_reg("RES_OK"));
        pair_in(h, first, second);
        inject_load(port, BCAST_CONTEXT, bcast_idle, first, second, 1'b1, 1'b1, result,
                    lve_reg("RES_OK"));
        inject_load(port, onus[4], 1, position_in(0), position_in(1), 1'b1, 1'b1, result,
                    lve_reg("RES_OK"));
        first = position_in(h);
        inject_load(port, onus[5], 1, first, first, 1'b1, 1'b1, result, lve_reg("RES_OK"));
      end else begin
        flip_one(port, row_of(onus[0], ds_slot(port, onus[0])), h);
        flip_two(port, row_of(BCAST_CONTEXT, ds_slot(port, BCAST_CONTEXT)), 2);
        if (number == 1) flip_two(port, row_of(onus[1], ds_slot(port, onus[1])), h);
        flip_one(port, invalid, 1 - h, 1'b0);
        pair_in(h, first, second);
        inject_load(port, onus[3], 1, first, second, 1'b1, 1'b1, result, lve_reg("RES_OK"));
        inject_load(port, BCAST_CONTEXT, bcast_idle, 0, position_in(h), 1'b0, 1'b1, result,
                    lve_reg("RES_OK"));
        inject_load(port, onus[4], 1, $urandom_range(255, ECC_CODE_W),
                    $urandom_range(255, ECC_CODE_W), 1'b1, 1'b1, result, lve_reg("RES_OK"));

        // a refused load keeps the port armed for the next one
        pair_in(1 - h, first, second);
        inject_load(port, onus[0], ds_slot(port, onus[0]), first, second, 1'b1, 1'b1, result,
                    lve_reg("RES_IN_USE"));
        env.key_load(port, onus[5], 1, random_key(), result);
        lve_log::check_value("key load after a refused one", lve_reg("RES_OK"), result);
        env.ecc_armed(armed);
        lve_log::check(!armed, "ECC_INJECT.armed after the accepted load", "0", "1");
        env.coverage.ecc_flips(lve_coverage::ECC_INJECTED,
                               (ECC_CODE_W'(1) << first) | (ECC_CODE_W'(1) << second), 1'b0);
      end
    endtask

    // The rounds above need six ONUs and a row of an ONU without keys, so a build with one
    // context takes the injected rounds below.
    function bit shuffled_rounds();
      return env.backdoor && env.onus_used >= 6;
    endfunction

    // Rounds for one context, with the flips into the idle slots through ECC_INJECT. An even
    // round loads the idle slots of ONU 0 and of the broadcast context with one flip each and
    // switches to them, so that traffic and the scrubber read corrected keys. An odd round loads
    // the idle slot of ONU 0 with two flips in one half, which the scrubber poisons, then loads
    // it clean. With a backdoor the active rows take single flips first, and in an odd round
    // the broadcast row a split pair.
    task injected_round(int port, int number);
      int h = (port + number) % 2;
      int contexts[2] = '{0, BCAST_CONTEXT};
      longint unsigned frame;
      int result, first, second;
      if (env.backdoor) begin
        int bcast_row = row_of(BCAST_CONTEXT, ds_slot(port, BCAST_CONTEXT));
        flip_one(port, row_of(0, ds_slot(port, 0)), h);
        if (number % 2 == 0) flip_one(port, bcast_row, 1 - h);
        else flip_two(port, bcast_row, 2);
      end

      frame = env.next_switch_frame(port, 2);
      if (number % 2 == 0) begin
        foreach (contexts[index]) begin
          int slot = 1 - ds_slot(port, contexts[index]);
          inject_load(port, contexts[index], slot, position_in(index == 0 ? h : 1 - h), 0, 1'b1,
                      1'b0, result, lve_reg("RES_OK"));
          env.command(lve_reg("OP_ANNOUNCE"), port, 0,
                      lve_reg_entry(0, contexts[index] == BCAST_CONTEXT, 0, slot), '0, frame,
                      result, lve_reg("RES_OK"));
        end
        wait_confirmed(port, 0, frame + env.grace + 1);
        wait_confirmed(port, 1, frame + env.grace + 1);
      end else begin
        int slot = 1 - ds_slot(port, 0);
        pair_in(h, first, second);
        inject_load(port, 0, slot, first, second, 1'b1, 1'b1, result, lve_reg("RES_OK"));
        env.ecc_settle(64'(1) << port);
        expect_poisoned(port, row_of(0, slot), lve_coverage::CASE_POISONED_IDLE);
        env.command(lve_reg("OP_KEY_LOAD"), port, 0, lve_reg_entry(0, 0, 0, slot), random_key(),
                    0, result, lve_reg("RES_OK"));
      end
    endtask

    // Slots that the round left with two flips in a half are poisoned at the settle point.
    function void check_poisoned(int port, int number, int onus[$]);
      int bcast_idle = 1 - ds_slot(port, BCAST_CONTEXT);
      if (number == 0)
        expect_poisoned(port, row_of(onus[2], ds_slot(port, onus[2])),
                        lve_coverage::CASE_POISONED_ACTIVE);
      if (number == 1) begin
        expect_poisoned(port, row_of(onus[1], ds_slot(port, onus[1])),
                        lve_coverage::CASE_POISONED_ACTIVE);
        expect_poisoned(port, row_of(onus[3], 1), lve_coverage::CASE_POISONED_IDLE);
        expect_poisoned(port, row_of(onus[5], 1), lve_coverage::CASE_POISONED_IDLE);
      end
      if (number % 2 == 0) begin
        expect_poisoned(port, row_of(BCAST_CONTEXT, bcast_idle), lve_coverage::CASE_POISONED_IDLE);
        if (row_poisoned(port, row_of(BCAST_CONTEXT, bcast_idle)))
          env.coverage.ecc_case(lve_coverage::CASE_POISONED_BROADCAST);
      end
    endfunction

    virtual task body();
      int onus[MAX_PORTS][$];
      bit dropped[$];
      bit drop_first = $urandom_range(1);
      int policy = $urandom_range(255) & ~key_bit;
      env.frame_cycles = 900;
      bring_up(drop_first ? policy | key_bit : policy);
      env.ecc_control(1'b1, $urandom_range(24, 4));
      set_framers(PACE_FULL, 1, 300, 5, 20);
      for (int pd = 0; pd < 2 * env.ports; pd += 2) env.framers[pd].bcast_percent = 10;
      set_foreign(5);
      set_sinks(SINK_RANDOM, 80);
      for (int port = 0; port < env.ports; port++) begin
        for (int onu = 0; onu < env.onus_used; onu++) onus[port].push_back(onu);
        onus[port].shuffle();
      end
      env.start_traffic();
      wait_all_confirmed();

      for (int number = 0; number < rounds; number++) begin
        longint unsigned errors_before = us_key_errors();
        if (number > 0) begin
          pause();
          set_policy(env.policy ^ key_bit);
          resume();
        end
        dropped.push_back((env.policy & key_bit) != 0);
        for (int port = 0; port < env.ports; port++)
          if (shuffled_rounds()) round(port, number, onus[port]);
          else injected_round(port, number);
        wait_cycles(cycles / 2);
        env.ecc_settle();
        if (shuffled_rounds())
          for (int port = 0; port < env.ports; port++) check_poisoned(port, number, onus[port]);

        // the interrupt bits must come back with the next round's events
        env.apb.write(reg_addr("IRQ_STATUS"), lve_reg("IRQ_ECC_CORRECTED") |
                                              lve_reg("IRQ_ECC_POISONED"));
        wait_cycles(cycles / 2);
        key_errors.push_back(us_key_errors() - errors_before);
      end
      finish();

      // the poisoned active slots meet both settings of the key class
      if (shuffled_rounds()) foreach (key_errors[number]) begin
        string setting = dropped[number] ? "dropped" : "flagged";
        lve_log::check(key_errors[number] > 0,
                       $sformatf("US key errors in round %0d, %s", number, setting), "some",
                       "none");
        lve_log::note($sformatf("round %0d: %0d US key errors, %s", number, key_errors[number],
                                setting));
      end
    endtask
  endclass

  // POISONED SLOTS
  class lve_test_ecc_poison extends lve_test;
    int onu[MAX_PORTS];

    function new(lve_env env);
      super.new(env);
      cycles = 3000;
      cycle_limit = 64'd600_000;
    endfunction

    function longint unsigned key_errors(int port);
      longint unsigned total = 0;
      for (int dir = 0; dir < 2; dir++) begin
        longint unsigned frags, bytes;
        lve_model_counter(port, dir, lve_reg("CLASS_KEY"), frags, bytes);
        total += frags;
      end
      return total;
    endfunction

    task expect_command(int opcode, int port, int context_index, int slot, longint unsigned frame,
                        int expected, output int result);
      env.command(opcode, port, 0,
                  lve_reg_entry(context_index % 128, context_index == BCAST_CONTEXT, 0, slot),
                  random_key(), frame, result, expected);
    endtask

    // K1: the active slot of one ONU and the broadcast slot of every port are poisoned. A load
    // into either is refused as in use, a load of the other slot and a switch recover it, and
    // after the grace window the old slot takes a load again.
    task active_phase();
      int contexts[2];
      int old_slot[MAX_PORTS][2];
      longint unsigned frame[MAX_PORTS];
      longint unsigned earlier[MAX_PORTS][2];
      int result;

      for (int port = 0; port < env.ports; port++) begin
        onu[port] = $urandom_range(env.onus_used - 1);
        contexts = '{onu[port], BCAST_CONTEXT};
        foreach (contexts[index]) begin
          old_slot[port][index] = ds_slot(port, contexts[index]);
          flip_two(port, row_of(contexts[index], old_slot[port][index]), (port + index) % 2);
        end
      end
      env.ecc_settle();

      for (int port = 0; port < env.ports; port++) begin
        contexts = '{onu[port], BCAST_CONTEXT};
        expect_poisoned(port, row_of(onu[port], old_slot[port][0]),
                        lve_coverage::CASE_POISONED_ACTIVE);
        expect_poisoned(port, row_of(BCAST_CONTEXT, old_slot[port][1]),
                        lve_coverage::CASE_POISONED_BROADCAST);
        frame[port] = env.next_switch_frame(port, 2);
        foreach (contexts[index]) begin
          int slot = old_slot[port][index];
          expect_command(lve_reg("OP_KEY_LOAD"), port, contexts[index], slot, 0,
                         lve_reg("RES_IN_USE"), result);
          if (result == lve_reg("RES_IN_USE")) env.coverage.ecc_case(lve_coverage::CASE_LOAD_IN_USE);
          expect_command(lve_reg("OP_KEY_LOAD"), port, contexts[index], 1 - slot, 0,
                         lve_reg("RES_OK"), result);
          expect_command(lve_reg("OP_ANNOUNCE"), port, contexts[index], 1 - slot, frame[port],
                         lve_reg("RES_OK"), result);
          earlier[port][index] = key_uses[port][contexts[index]][1 - slot];
        end
      end

      // key errors stop once both directions run on the new slot
      for (int port = 0; port < env.ports; port++) begin
        longint unsigned errors;
        wait_confirmed(port, 0, frame[port] + 1);
        wait_confirmed(port, 1, frame[port] + 1);
        contexts = '{onu[port], BCAST_CONTEXT};
        foreach (contexts[index])
          expect_use(port, contexts[index], 1 - old_slot[port][index], earlier[port][index], 20,
                     "after the switch away from a poisoned slot");
        errors = key_errors(port);
        wait_cycles(2 * env.frame_cycles);
        lve_log::check_value($sformatf("port %0d key errors after the switch", port), errors,
                             key_errors(port));
      end

      for (int port = 0; port < env.ports; port++) begin
        wait_confirmed(port, 0, frame[port] + env.grace + 1);
        wait_confirmed(port, 1, frame[port] + env.grace + 1);
        contexts = '{onu[port], BCAST_CONTEXT};
        foreach (contexts[index]) begin
          int flips0, flips1, valid, poisoned;
          int row = row_of(contexts[index], old_slot[port][index]);
          expect_command(lve_reg("OP_KEY_LOAD"), port, contexts[index], old_slot[port][index], 0,
                         lve_reg("RES_OK"), result);
          void'(lve_model_key_row(port, row, flips0, flips1, valid, poisoned));
          lve_log::check(valid && !poisoned, $sformatf("port %0d row %0d after a load", port, row),
                         "valid, not poisoned", $sformatf("valid %0d poisoned %0d", valid, poisoned));
        end
      end
    endtask

    // K2: a switch target is poisoned before its frame. The port's frames are held, so that F
    // cannot pass before the settle point. An announcement onto the target is then refused as
    // empty, a load into it is accepted, and the switch at F carries traffic under that key.
    task target_phase();
      int target_onu[MAX_PORTS];
      int slot[MAX_PORTS];
      longint unsigned frame[MAX_PORTS];
      longint unsigned earlier[MAX_PORTS];
      int result;

      // With one context the target is the ONU poisoned above, whose old slot took a load after
      // grace.
      for (int port = 0; port < env.ports; port++) begin
        do target_onu[port] = $urandom_range(env.onus_used - 1);
        while (target_onu[port] == onu[port] && env.onus_used > 1);
        slot[port] = 1 - ds_slot(port, target_onu[port]);
        frame[port] = env.next_switch_frame(port, 3);
        expect_command(lve_reg("OP_KEY_LOAD"), port, target_onu[port], slot[port], 0,
                       lve_reg("RES_OK"), result);
        expect_command(lve_reg("OP_ANNOUNCE"), port, target_onu[port], slot[port], frame[port],
                       lve_reg("RES_OK"), result);
        env.framers[2*port].hold = 1'b1;
        env.framers[2*port+1].hold = 1'b1;
        flip_two(port, row_of(target_onu[port], slot[port]), port % 2, 1'b0);
      end
      env.ecc_settle();

      for (int port = 0; port < env.ports; port++) begin
        expect_poisoned(port, row_of(target_onu[port], slot[port]),
                        lve_coverage::CASE_POISONED_TARGET);
        expect_command(lve_reg("OP_ANNOUNCE"), port, target_onu[port], slot[port], frame[port],
                       lve_reg("RES_EMPTY"), result);
        if (result == lve_reg("RES_EMPTY")) env.coverage.ecc_case(lve_coverage::CASE_ANNOUNCE_EMPTY);
        expect_command(lve_reg("OP_KEY_LOAD"), port, target_onu[port], slot[port], 0,
                       lve_reg("RES_OK"), result);
        if (result == lve_reg("RES_OK")) env.coverage.ecc_case(lve_coverage::CASE_LOAD_TARGET);
        earlier[port] = key_uses[port][target_onu[port]][slot[port]];
        env.framers[2*port].hold = 1'b0;
        env.framers[2*port+1].hold = 1'b0;
      end

      for (int port = 0; port < env.ports; port++) begin
        wait_confirmed(port, 0, frame[port] + 1);
        wait_confirmed(port, 1, frame[port] + 1);
        expect_use(port, target_onu[port], slot[port], earlier[port], 20,
                   "after a switch onto a reloaded target");
      end
    endtask

    virtual task body();
      env.frame_cycles = 700;
      bring_up($urandom_range(255));
      env.ecc_control(1'b1, $urandom_range(12, 4));
      set_framers(PACE_FULL, 1, 300, 5, 20);
      for (int pd = 0; pd < 2 * env.ports; pd += 2) env.framers[pd].bcast_percent = 15;
      set_foreign(5);
      set_sinks(SINK_RANDOM, 85);
      fork
        watch_keys();
      join_none
      env.start_traffic();
      wait_all_confirmed();
      active_phase();
      target_phase();
      wait_cycles(cycles);
      env.ecc_settle();
      finish();
    endtask
  endclass

  // ZEROIZE AND THE KEY STORE
  class lve_test_ecc_zeroize extends lve_test;
    bit              reloaded[MAX_PORTS];
    longint unsigned uses[MAX_PORTS];  // ONU 0 slot A at the last reload

    function new(lve_env env);
      super.new(env);
      cycles = 3000;
      cycle_limit = 64'd600_000;
    endfunction

    task zeroize(int port);
      int result;
      env.command(lve_reg("OP_ZEROIZE"), port, 0, 0, '0, 0, result, lve_reg("RES_OK"));
    endtask

    // Slot A of every context again, after a zeroize.
    task reload(int port);
      int result;
      for (int onu = 0; onu < env.onus_used; onu++) begin
        env.key_load(port, onu, 0, random_key(), result);
        lve_log::check_value($sformatf("port %0d ONU %0d reload", port, onu), lve_reg("RES_OK"),
                             result);
      end
      env.key_load(port, BCAST_CONTEXT, 0, random_key(), result);
      lve_log::check_value($sformatf("port %0d broadcast reload", port), lve_reg("RES_OK"), result);
      reloaded[port] = 1'b1;
      uses[port] = key_uses[port][0][0];
    endtask

    task wait_pass(int port, longint unsigned limit, output longint unsigned seen);
      int start, passes;
      env.apb.read(lve_reg_scrub_passes(port), start);
      do begin
        wait_cycles(4);
        env.apb.read(lve_reg_scrub_passes(port), passes);
      end while (passes == start && lve_log::now() < limit);
      seen = lve_log::now();
    endtask

    // Single flips and an injected one just ahead of a zeroize, which comes late in a scrub
    // pass. The scrubber must start again from row 0 after the sweep, so its next pass ends no
    // sooner than 257 * N cycles after the sweep.
    task during_pass();
      int port = $urandom_range(env.ports - 1);
      int interval = env.scrub_interval;
      longint unsigned pass_cycles = ECC_ROWS * interval;
      longint unsigned limit, seen, done;
      bit errors = 1'b0;
      int result;

      limit = lve_log::now() + 3 * ECC_ROWS * (interval + 128);
      wait_pass(port, limit, seen);
      wait_cycles(pass_cycles * 3 / 4);
      for (int onu = 0; onu < env.onus_used; onu++)
        flip_one(port, row_of(onu, ds_slot(port, onu)), onu % 2);
      flip_one(port, row_of(BCAST_CONTEXT, ds_slot(port, BCAST_CONTEXT)), 1);
      inject_load(port, 0, 1, position_in(0), 0, 1'b1, 1'b0, result, lve_reg("RES_OK"));
      for (int row = 0; row < ECC_ROWS; row++) errors |= !row_clean(port, row);
      if (errors) env.coverage.ecc_case(lve_coverage::CASE_ZEROIZE_ERRORS);

      zeroize(port);
      done = lve_log::now();
      wait_pass(port, done + 3 * ECC_ROWS * (interval + 128), seen);
      lve_log::check(seen - done >= (ECC_ROWS - 1) * interval - 8,
                     $sformatf("port %0d first scrub pass after a zeroize", port),
                     $sformatf("at least %0d cycles", (ECC_ROWS - 1) * interval - 8),
                     $sformatf("%0d cycles", seen - done));
      reload(port);
    endtask

    // Injection armed for a port, then a zeroize of it: the port is disarmed and its next load
    // writes a clean row. Two flips in a half would poison that slot.
    task armed_port();
      int port = $urandom_range(env.ports - 1);
      int first, second;
      bit armed;
      pair_in($urandom_range(1), first, second);
      env.ecc_arm(port, first, second, 1'b1, 1'b1);
      env.ecc_armed(armed);
      lve_log::check(armed, "ECC_INJECT.armed after arming", "1", "0");
      zeroize(port);
      env.coverage.ecc_case(lve_coverage::CASE_ZEROIZE_ARMED);
      env.ecc_armed(armed);
      lve_log::check(!armed, $sformatf("ECC_INJECT.armed after a zeroize of port %0d", port), "0",
                     "1");
      reload(port);
      lve_log::check(row_clean(port, row_of(0, 0)), "model row of the first load after the zeroize",
                     "clean", "flipped");
    endtask

    // A zeroize of another port leaves the injection armed for the next load of its own.
    task other_port();
      int port = $urandom_range(env.ports - 1);
      int other = (port + 1 + $urandom_range(env.ports - 2)) % env.ports;
      int position = position_in(1);
      bit armed;
      int result;
      env.ecc_arm(other, position, 0, 1'b1, 1'b0);
      zeroize(port);
      env.ecc_armed(armed);
      lve_log::check(armed, $sformatf("ECC_INJECT.armed for port %0d after a zeroize of port %0d",
                                      other, port), "1", "0");
      reload(port);
      env.ecc_armed(armed);
      lve_log::check(armed, "ECC_INJECT.armed after loads of another port", "1", "0");
      env.key_load(other, 1, 1, random_key(), result);
      lve_log::check_value($sformatf("port %0d load with injection armed", other),
                           lve_reg("RES_OK"), result);
      env.ecc_armed(armed);
      lve_log::check(!armed, "ECC_INJECT.armed after the load", "0", "1");
      env.coverage.ecc_flips(lve_coverage::ECC_INJECTED, ECC_CODE_W'(1) << position, 1'b0);
    endtask

    virtual task body();
      env.frame_cycles = 900;
      bring_up($urandom_range(255));
      env.ecc_control(1'b1, 16);
      set_framers(PACE_FULL, 1, 300, 5, 20);
      set_sinks(SINK_RANDOM, 85);
      fork
        watch_keys();
      join_none
      env.start_traffic();
      wait_all_confirmed();
      during_pass();
      armed_port();
      if (env.ports > 1) other_port();
      wait_cycles(cycles);
      env.ecc_settle();
      for (int port = 0; port < env.ports; port++)
        if (reloaded[port]) expect_use(port, 0, 0, uses[port], 20, "after a zeroize and reload");
      finish();
    endtask
  endclass

  // A REPAIR RACING A KEY LOAD
  class lve_test_ecc_repair extends lve_test;
    localparam int FIRST_ONU = 32;
    localparam int INTERVAL = 32;

    int trials = 16;
    int raced;   // loads after the corrected scrub read of their row
    int ahead;   // loads before it

    function new(lve_env env);
      super.new(env);
      cycles = 2000;
      cycle_limit = 64'd600_000;
    endfunction

    // The scrubber reads row 2n (slot A of ONU n, valid, no traffic) one row ahead of row 2n + 1,
    // the row raced. The load of slot B is written at a swept delay after the corrected read of
    // row 2n appears in ECC_LAST, so that it lands before the scrub read of its row, between
    // that read and its repair, and after the repair.
    task race(int onu, int trial);
      int entry = lve_reg_entry(onu, 0, 0, 1);
      int lead = row_of(onu, 0);
      int row = row_of(onu, 1);
      int delay = INTERVAL - 24 + (11 * trial) % 37;
      logic [127:0] key = random_key();
      longint unsigned limit = lve_log::now() + 3 * ECC_ROWS * (INTERVAL + 128);
      int result;

      env.command_arguments(lve_reg("OP_KEY_LOAD"), 0, entry, key, 0);
      flip_one(0, lead, $urandom_range(1), 1'b0);
      flip_one(0, row, $urandom_range(1), 1'b0);
      do env.ecc_read_last(0);
      while (lve_reg_ecc_last_row(env.ecc_last_word[0]) != lead && lve_log::now() < limit);
      lve_log::check(lve_reg_ecc_last_row(env.ecc_last_word[0]) == lead,
                     $sformatf("scrub read of row %0d", lead), "seen in ECC_LAST", "not seen");
      wait_cycles(delay);
      env.command_start(lve_reg("OP_KEY_LOAD"), 0, 0, entry, key, 0, result, lve_reg("RES_OK"));
      env.ecc_read_last(0);
      if (lve_reg_ecc_last_row(env.ecc_last_word[0]) == row) begin
        raced++;
        env.coverage.ecc_case(lve_coverage::CASE_REPAIR_RACE);
      end else begin
        ahead++;
      end
    endtask

    // Each raced slot B gets a port ID and a switch, and must carry clean traffic.
    task use_raced_keys();
      longint unsigned frame = env.next_switch_frame(0, 3);
      longint unsigned earlier[$];
      int result;
      for (int index = 0; index < trials; index++) begin
        int onu = FIRST_ONU + index;
        env.announce(0, onu, 1, frame, result);
        lve_log::check_value($sformatf("announce of raced ONU %0d", onu), lve_reg("RES_OK"), result);
        env.insert(0, env.unknown_pid(0), onu, 1'b0, 1'b1);
        earlier.push_back(key_uses[0][onu][1]);
      end
      env.onus_used = FIRST_ONU + trials;
      wait_confirmed(0, 0, frame + 1);
      wait_confirmed(0, 1, frame + 1);
      for (int index = 0; index < trials; index++)
        expect_use(0, FIRST_ONU + index, 1, earlier[index], 40, "after a load that raced a repair");
    endtask

    virtual task body();
      int result;
      env.frame_cycles = 900;
      bring_up(0);
      env.ecc_control(1'b1, INTERVAL);
      for (int index = 0; index < trials; index++)
        for (int slot = 0; slot < 2; slot++) begin
          env.key_load(0, FIRST_ONU + index, slot, random_key(), result);
          lve_log::check_value("key load of a raced ONU", lve_reg("RES_OK"), result);
        end
      set_framers(PACE_FULL, 1, 300, 5, 20);
      set_sinks(SINK_RANDOM, 85);
      fork
        watch_keys();
      join_none
      env.start_traffic();
      wait_all_confirmed();

      // rows six apart, so that the next pair is flipped before the scrubber reaches it
      for (int trial = 0; trial < trials; trial++)
        race(FIRST_ONU + (3 * trial) % trials, trial);
      use_raced_keys();
      wait_cycles(cycles);
      env.ecc_settle();
      finish();
      lve_log::check(raced > 0, "loads right behind the corrected read of their row", "some",
                     "none");
      lve_log::note($sformatf("%0d loads after the scrub read of their row, %0d ahead of it",
                              raced, ahead));
    endtask
  endclass

  // KEY LOADS INTO IDLE LANES
  class lve_test_ecc_idle_load extends lve_test;
    int loads;
    int checked;

    function new(lve_env env);
      super.new(env);
      cycles = 24000;
    endfunction

    // The load goes in while the port's lanes are held, so the merge cycle behind its write is
    // idle and a scrub read is due. Its key must carry the context's traffic after the switch.
    task switch_checked(int port, int context_index);
      int slot = 1 - ds_slot(port, context_index);
      longint unsigned frame = env.next_switch_frame(port, 2);
      longint unsigned earlier;
      int load_result, announce_result = -1;
      lock();
      env.key_load(port, context_index, slot, random_key(), load_result);
      earlier = key_uses[port][context_index][slot];
      if (load_result == lve_reg("RES_OK"))
        env.announce(port, context_index, slot, frame, announce_result);
      unlock();
      if (load_result != lve_reg("RES_OK") || announce_result != lve_reg("RES_OK")) return;
      loads++;
      wait_confirmed(port, 0, frame);
      expect_use(port, context_index, slot, earlier, 12, "after a load with the scrubber due");
      checked++;
    endtask

    task switch_rounds(int port, int rounds, int spacing);
      repeat (rounds) begin
        for (int onu = 0; onu <= env.onus_used; onu++) begin
          automatic int context_index = onu == env.onus_used ? BCAST_CONTEXT : onu;
          wait_cycles($urandom_range(spacing, spacing / 2));
          fork
            switch_checked(port, context_index);
          join_none
        end
      end
    endtask

    virtual task body();
      env.frame_cycles = 900;
      bring_up(0);
      env.ecc_control(1'b1, 1);
      set_framers(PACE_FULL, 1, 200, 5, 20);
      for (int pd = 0; pd < 2 * env.ports; pd++) begin
        env.framers[pd].idle_percent = 30;
        if (pd % 2 == 0) env.framers[pd].bcast_percent = 15;
      end
      set_sinks(SINK_READY, 100);
      fork
        watch_keys();
      join_none
      env.start_traffic();
      wait_all_confirmed();
      for (int port = 0; port < env.ports; port++) begin
        automatic int p = port;
        fork
          switch_rounds(p, 2, int'(cycles / 2) / (env.onus_used + 1));
        join_none
      end

      // an interval of 0 acts as 1
      wait_cycles(cycles / 2);
      lock();
      env.ecc_control(1'b1, 0);
      unlock();
      wait_cycles(cycles / 2);
      while (checked < loads) wait_cycles(16);
      lock();
      env.ecc_settle();
      unlock();
      finish();
      lve_log::check(loads >= env.ports * (env.onus_used + 1), "loads followed by a switch",
                     $sformatf("at least %0d", env.ports * (env.onus_used + 1)),
                     $sformatf("%0d", loads));
      lve_log::note($sformatf("%0d key loads with the scrubber at interval 1, each key used", loads));
    endtask
  endclass

  // SCRUB RATE AT FULL LOAD
  class lve_test_ecc_scrub_rate extends lve_test;
    function new(lve_env env);
      super.new(env);
      cycles = 2000;
      cycle_limit = 64'd1_000_000;
    endfunction

    // Every port's SCRUB_PASSES is polled in turn. The time between two increments is one
    // whole pass, which must take at least 257 * max(N, 7) cycles and, with no repair, at
    // most 258 * (max(N, 7) + 80). A poll round's length is allowed on either side.
    task measure(int interval);
      int last[MAX_PORTS];
      int increments[MAX_PORTS];
      longint unsigned seen[MAX_PORTS][$];
      longint unsigned spacing = (interval < 7) ? 7 : interval;
      longint unsigned bound = ECC_ROWS * (spacing + 80);
      longint unsigned shortest = (ECC_ROWS - 1) * spacing;
      longint unsigned limit, sweep = 0;
      bit waiting;

      env.ecc_control(1'b1, interval);
      for (int port = 0; port < env.ports; port++)
        env.apb.read(lve_reg_scrub_passes(port), last[port]);
      limit = lve_log::now() + 4 * bound + 2000;
      do begin
        longint unsigned start = lve_log::now();
        waiting = 1'b0;
        for (int port = 0; port < env.ports; port++) begin
          int passes;
          env.apb.read(lve_reg_scrub_passes(port), passes);
          if (passes != last[port]) begin
            lve_log::check_value($sformatf("port %0d SCRUB_PASSES step", port), 1,
                                 32'(passes - last[port]));
            seen[port].push_back(lve_log::now());
            last[port] = passes;
          end
          if (seen[port].size() < 3) waiting = 1'b1;
        end
        if (lve_log::now() - start > sweep) sweep = lve_log::now() - start;
      end while (waiting && lve_log::now() < limit);

      for (int port = 0; port < env.ports; port++) begin
        lve_log::check(seen[port].size() >= 3,
                       $sformatf("port %0d scrub passes at interval %0d", port, interval),
                       "two whole passes", $sformatf("%0d increments", seen[port].size()));
        for (int index = 1; index < seen[port].size(); index++) begin
          longint unsigned pass = seen[port][index] - seen[port][index-1];
          lve_log::check(pass + sweep >= shortest && pass <= bound + sweep,
                         $sformatf("port %0d scrub pass at interval %0d under full load", port,
                                   interval),
                         $sformatf("%0d to %0d cycles", shortest, bound),
                         $sformatf("%0d cycles", pass));
          if (port == 0)
            lve_log::note($sformatf("port 0 scrub pass at interval %0d: %0d cycles", interval,
                                    pass));
        end
      end
    endtask

    virtual task body();
      longint unsigned deadline;
      env.frame_length = '{12288, 12288};
      bring_up(0);
      set_framers(PACE_LINE, 16, 16, 0, 0);
      for (int pd = 0; pd < 2 * env.ports; pd++) env.framers[pd].back_to_back = 1'b1;
      set_sinks(SINK_READY, 100);
      env.start_traffic();
      wait_all_confirmed();
      measure(16);
      measure(1);
      wait_cycles(cycles);
      finish();
      class_total(lve_reg("CLASS_DEADLINE"), deadline);
      lve_log::check_value("deadline fragments", 0, deadline);
    endtask
  endclass

  // BROADCAST REKEYS IN A ROW
  class lve_test_bcast_rekeys extends lve_test;
    int rekeys = 3;

    function new(lve_env env);
      super.new(env);
      cycles = 2000;
    endfunction

    // Each rekey loads the broadcast slot that DS does not use and switches to it. The next one
    // loads the slot just retired once the receive grace window has closed, so every result is
    // ok. Broadcast traffic runs on DS only, so the US half of each switch is taken by US frame
    // marks when the next command is judged.
    task rekey(int port, int number);
      int slot = 1 - ds_slot(port, BCAST_CONTEXT);
      int entry = lve_reg_entry(0, 1, 0, slot);
      longint unsigned frame = env.next_switch_frame(port, 2);
      longint unsigned earlier = key_uses[port][BCAST_CONTEXT][slot];
      int result;
      lock();
      env.command(lve_reg("OP_KEY_LOAD"), port, 0, entry, random_key(), 0, result,
                  lve_reg("RES_OK"));
      lve_log::check_value($sformatf("port %0d broadcast rekey %0d load", port, number),
                           lve_reg("RES_OK"), result);
      env.command(lve_reg("OP_ANNOUNCE"), port, 0, entry, '0, frame, result, lve_reg("RES_OK"));
      lve_log::check_value($sformatf("port %0d broadcast rekey %0d announce", port, number),
                           lve_reg("RES_OK"), result);
      unlock();
      wait_confirmed(port, 0, frame + 1);
      expect_use(port, BCAST_CONTEXT, slot, earlier, 20,
                 $sformatf("after broadcast rekey %0d", number));
      wait_confirmed(port, 0, frame + env.grace + 1);
      wait_confirmed(port, 1, frame + env.grace + 1);
    endtask

    virtual task body();
      env.frame_cycles = 700;
      bring_up($urandom_range(255));
      set_framers(PACE_FULL, 1, 200, 5, 20);
      for (int pd = 0; pd < 2 * env.ports; pd += 2) env.framers[pd].bcast_percent = 25;
      set_foreign(5);
      set_burst_gaps(100);
      set_sinks(SINK_RANDOM, 85);
      fork
        watch_keys();
      join_none
      env.start_traffic();
      wait_all_confirmed();
      for (int number = 1; number <= rekeys; number++)
        for (int port = 0; port < env.ports; port++) rekey(port, number);
      wait_cycles(cycles);
      finish();
    endtask
  endclass

  // FRAMES OF THE LONGEST LENGTH
  class lve_test_max_frame extends lve_test;
    longint unsigned earlier[PD_COUNT][16];
    int              frames = 2;  // clean frames at the limits

    function new(lve_env env);
      super.new(env);
      cycle_limit = 64'd2_000_000;
    endfunction

    function void snapshot();
      for (int pd = 0; pd < 2 * env.ports; pd++)
        for (int cls = 0; cls < lve_reg("CLASSES"); cls++) begin
          longint unsigned bytes;
          lve_model_counter(pd / 2, pd % 2, cls, earlier[pd][cls], bytes);
        end
    endfunction

    function longint unsigned grown(int pd, int cls);
      longint unsigned frags, bytes;
      lve_model_counter(pd / 2, pd % 2, cls, frags, bytes);
      return frags - earlier[pd][cls];
    endfunction

    // Frames started by every framer, counted from now. A replay steps the count back, so the
    // starts themselves are counted.
    task wait_frames(int frames);
      longint unsigned last[PD_COUNT];
      int started[PD_COUNT];
      bit waiting;
      for (int pd = 0; pd < 2 * env.ports; pd++) last[pd] = env.framers[pd].frame_count;
      do begin
        wait_cycles(1);
        waiting = 1'b0;
        for (int pd = 0; pd < 2 * env.ports; pd++) begin
          if (env.framers[pd].frame_count != last[pd]) started[pd]++;
          last[pd] = env.framers[pd].frame_count;
          waiting |= started[pd] < frames;
        end
      end while (waiting);
    endtask

    virtual task body();
      int reuse = lve_reg("CLASS_REUSE");
      int descriptor = lve_reg("CLASS_DESCRIPTOR");
      int sent[PD_COUNT];
      env.frame_length = '{MAX_FRAME_LEN, MAX_FRAME_LEN};
      env.frame_cycles = env.beat_bytes == 16 ? 3500 : 8000;
      bring_up(0);
      set_framers(PACE_FULL, 1, 300, 0, 20);
      for (int pd = 0; pd < 2 * env.ports; pd++) begin
        env.framers[pd].limit_frames = 1'b1;
        env.framers[pd].idle_percent = 0;
      end
      set_sinks(SINK_RANDOM, 85);
      env.start_traffic();
      wait_all_confirmed();
      wait_frames(1);

      // every fragment at the limits passes
      lve_log::note("clean frames at the limits");
      snapshot();
      for (int pd = 0; pd < 2 * env.ports; pd++) sent[pd] = env.framers[pd].limit_fragments;
      wait_frames(frames);
      for (int pd = 0; pd < 2 * env.ports; pd++) begin
        string name = $sformatf("port %0d %s", pd / 2, pd % 2 ? "US" : "DS");
        lve_log::check(env.framers[pd].limit_fragments > sent[pd],
                       {name, " 8-byte fragments at offset 524,272"}, "some", "none");
        lve_log::check(grown(pd, 0) >= 4 * frames, {name, " clean fragments at the limits"},
                       $sformatf("at least %0d", 4 * frames), $sformatf("%0d", grown(pd, 0)));
        for (int cls = 1; cls < lve_reg("CLASSES"); cls++)
          lve_log::check_value($sformatf("%s fragments in class %0d at the limits", name, cls), 0,
                               grown(pd, cls));
      end

      // a replay of the last frames, whose marks stand at index 65,535, is refused
      lve_log::note("replay");
      snapshot();
      for (int pd = 0; pd < 2 * env.ports; pd++) env.framers[pd].faults.push_back(FAULT_RESTART);
      wait_frames(3);
      for (int pd = 0; pd < 2 * env.ports; pd++)
        lve_log::check(grown(pd, reuse) > 0,
                       $sformatf("port %0d %s replayed frames", pd / 2, pd % 2 ? "US" : "DS"),
                       "reuse errors", "none");

      // an offset past the end of the longest frame
      lve_log::note("offset past the frame");
      snapshot();
      for (int pd = 0; pd < 2 * env.ports; pd++) begin
        env.framers[pd].probes = 1'b0;
        env.framers[pd].faults.push_back(FAULT_DESC_FRAME);
      end
      wait_frames(2);
      for (int pd = 0; pd < 2 * env.ports; pd++)
        lve_log::check(grown(pd, descriptor) > 0,
                       $sformatf("port %0d %s fragment past the frame", pd / 2, pd % 2 ? "US" : "DS"),
                       "descriptor errors", "none");
      finish();
    endtask
  endclass

  // DENSE RECEIVE FRAGMENTS
  // Every receive input carries 8-byte fragments back to back at the densest spacing its line
  // contract allows, beside transmit traffic, and no fragment may break the contract.
  class lve_test_rx_dense extends lve_test;
    function new(lve_env env);
      super.new(env);
      cycles = 12000;
    endfunction

    virtual task body();
      int contract = lve_reg("CLASS_CONTRACT");
      int deadline = lve_reg("CLASS_DEADLINE");
      env.frame_length = '{16384, 16384};
      env.frame_cycles = 4000;
      bring_up(0);
      set_framers(PACE_FULL, 8, 8, 0, 10);
      for (int pd = 0; pd < 2 * env.ports; pd++) begin
        lve_framer framer = env.framers[pd];
        if (framer.transmit) begin
          framer.min_length = 16;
          framer.max_length = 400;
          framer.idle_percent = 0;
        end else begin
          framer.back_to_back = 1'b1;
          framer.dense = 1'b1;
          framer.bcast_percent = 0;
        end
      end
      set_sinks(SINK_READY, 100);
      env.scoreboard.metering = 1'b1;
      env.start_traffic();
      wait_cycles(cycles);
      env.scoreboard.metering = 1'b0;
      finish();
      for (int port = 0; port < env.ports; port++) begin
        int pd = 2 * port + env.rx_dir;
        string name = $sformatf("port %0d %s", port, pd % 2 ? "US" : "DS");
        longint unsigned frags, bytes;
        longint unsigned window = env.scoreboard.meter_last[pd] - env.scoreboard.meter_from[pd];
        longint unsigned fragments = env.scoreboard.meter_fragments[pd];
        env.read_counter(port, env.rx_dir, contract, frags, bytes);
        lve_log::check_value({name, " contract fragments"}, 0, frags);
        env.read_counter(port, env.rx_dir, deadline, frags, bytes);
        lve_log::check_value({name, " deadline fragments"}, 0, frags);
        lve_log::check(fragments > 100, {name, " 8-byte fragments after the first frame"},
                       "over 100", $sformatf("%0d", fragments));
        lve_log::note($sformatf("%s: %0d fragments in %0d cycles, one every %0.2f cycles", name,
                                fragments, window, fragments ? real'(window) / fragments : 0.0));
      end
    endtask
  endclass

  // MERGE PROBE
  // The top-level testbench fills these from every port's merge.
  class lve_merge_probe;
    static bit present;
    static int tx_wait_max;
    static int rx_wait_max;
    static int tx_pops;
    static int aged_pops;  // transmit ops merged while a receive op waited
    static int aged_wait_min = 1 << 30;
  endclass

  // WORST MERGE SEQUENCE
  // Port 0 transmits short encrypted fragments at a beat a cycle, so that a transmit op arrives
  // every 2 cycles, while its receive input carries 8-byte fragments at the densest legal
  // spacing. Single flips in slot A of every context force repairs, and key loads of slot B
  // follow each other as fast as the bus allows, so that a repair, an aged key load with its
  // bubble and receive ops meet a waiting transmit op.
  class lve_test_merge_worst extends lve_test;
    bit reach;  // the stated waits must be reached, not only kept
    int commands_issued;
    int settlements;
    int contexts;
    bit flipping;
    bit flip_busy;

    function new(lve_env env);
      super.new(env);
      cycles = 16000;
    endfunction

    // Key loads of slot B follow each other as fast as the bus allows, with no pause of the
    // traffic. Slot B of the context is never announced, so it is neither active, pending nor
    // in grace, and CMD_ENTRY keeps it from one load to the next. Flips go in while flipping is
    // set, and a settle point follows two scrub passes after it is cleared.
    task key_loads(longint unsigned stop);
      int result, start_passes, passes;
      bit settling = 1'b0;
      longint unsigned phase_start = lve_log::now();
      int entry = lve_reg_entry(env.onus_used - 1, 0, 0, 1);
      lock();
      env.apb.write(reg_addr("CMD_ENTRY"), entry);
      unlock();
      flipping = env.backdoor;
      while (lve_log::now() < stop) begin
        logic [127:0] key = random_key();
        lock();
        for (int word = 0; word < 4; word++)
          env.apb.write(reg_addr($sformatf("KEY%0d", word)), lve_reg_key_word(key, word));
        env.command_start(lve_reg("OP_KEY_LOAD"), 0, 0, entry, key, 0, result, lve_reg("RES_OK"));
        commands_issued++;

        // two more scrub passes after the last flip, then the model's repairs
        if (flipping && lve_log::now() - phase_start > 3000) begin
          flipping = 1'b0;
          while (flip_busy) @(posedge env.ctl.clk);
          settling = 1'b1;
          env.apb.read(lve_reg_scrub_passes(0), start_passes);
        end else if (settling) begin
          env.apb.read(lve_reg_scrub_passes(0), passes);
          env.ecc_read_last(0);
          if (32'(passes - start_passes) >= 2) begin
            lve_model_ecc_settle(0);
            env.ecc_check_counts(0);
            env.ecc_check_irq();
            settlements++;
            settling = 1'b0;
            flipping = 1'b1;
            phase_start = lve_log::now();
          end
        end
        unlock();
      end
      flipping = 1'b0;
      while (flip_busy) @(posedge env.ctl.clk);
      lock();
      if (env.backdoor) env.ecc_settle(64'b1);
      unlock();
    endtask

    // Flips in slot A at random times, apart from the key loads, so that a repair is as likely
    // in the cycle before a CMD write as in any other. Contexts with traffic come first in
    // each round, because a fragment finds their flips at once, and the scrub finds the others.
    task flips(longint unsigned stop);
      int order[$];
      while (lve_log::now() < stop) begin
        wait_cycles($urandom_range(80, 20));
        if (!flipping) continue;
        if (order.size() == 0) begin
          int quiet[$];
          for (int context_index = 0; context_index < env.onus_used; context_index++)
            order.push_back(context_index);
          order.push_back(BCAST_CONTEXT);
          order.shuffle();
          for (int context_index = env.onus_used; context_index < contexts; context_index++)
            quiet.push_back(context_index);
          quiet.shuffle();
          order = {order, quiet};
        end
        flip_busy = 1'b1;
        while (order.size() != 0) begin
          int row = row_of(order.pop_front(), 0);
          if (row_clean(0, row) && row_valid(0, row)) begin
            flip_one(0, row, $urandom_range(1), 1'b0);
            break;
          end
        end
        flip_busy = 1'b0;
      end
    endtask

    virtual task body();
      int result;
      longint unsigned stop, deadline, contract;
      lve_framer tx = env.framers[env.tx_dir];
      lve_framer rx = env.framers[env.rx_dir];
      env.frame_length = '{65536, 65536};
      env.frame_cycles = 3000;
      bring_up(0);
      contexts = env.onu ? 1 : 128;
      for (int context_index = env.onus_used; context_index < contexts; context_index++)
        env.key_load(0, context_index, 0, random_key(), result);
      env.ecc_control(1'b1, 1);
      set_framers(PACE_FULL, 1, 300, 5, 20);
      tx.min_length = 2 * env.beat_bytes;
      tx.max_length = 2 * env.beat_bytes;
      tx.long_percent = 0;
      tx.clear_percent = 0;
      tx.bcast_percent = 0;
      tx.idle_percent = 0;
      tx.max_window = 16384;
      rx.min_length = 8;
      rx.max_length = 8;
      rx.back_to_back = 1'b1;
      rx.dense = 1'b1;
      set_sinks(SINK_READY, 100);
      env.start_traffic();
      wait_all_confirmed();
      stop = lve_log::now() + cycles;
      fork
        key_loads(stop);
        if (env.backdoor) flips(stop);
      join
      finish();
      class_total(lve_reg("CLASS_DEADLINE"), deadline);
      class_total(lve_reg("CLASS_CONTRACT"), contract);
      lve_log::check_value("deadline fragments", 0, deadline);
      lve_log::check_value("contract fragments", 0, contract);
      lve_log::check(commands_issued > 50, "key loads to port 0 under traffic", "over 50",
                     $sformatf("%0d", commands_issued));
      lve_log::note($sformatf("%0d key loads to port 0, %0d settle points, %0d held transmit beats", commands_issued, settlements,
                              env.scoreboard.held_beats));
      merge_waits();
    endtask

    // The worst merge waits of the rate contract, 5 and 2 cycles at 10G and 7 and 3 at 25G,
    // are never passed. A transmit op goes ahead of receive only after a wait of more than 5
    // cycles, which the 10G contract never allows. merge_reach also requires the stated
    // transmit wait and, at 25G, an op ahead by age to be reached.
    function void merge_waits();
      bit wide = lve_log::beat_bytes == 16;
      int tx_bound = wide ? 7 : 5;
      int rx_bound = wide ? 3 : 2;
      lve_log::note($sformatf(
          "merge: %0d transmit ops, largest wait transmit %0d receive %0d, %0d ahead by age",
          lve_merge_probe::tx_pops, lve_merge_probe::tx_wait_max, lve_merge_probe::rx_wait_max,
          lve_merge_probe::aged_pops));
      lve_log::check(lve_merge_probe::present, "merge probe", "present", "absent");
      lve_log::check(lve_merge_probe::tx_wait_max <= tx_bound, "largest transmit merge wait",
                     $sformatf("at most %0d", tx_bound), $sformatf("%0d", lve_merge_probe::tx_wait_max));
      lve_log::check(lve_merge_probe::rx_wait_max <= rx_bound, "largest receive merge wait",
                     $sformatf("at most %0d", rx_bound), $sformatf("%0d", lve_merge_probe::rx_wait_max));
      if (reach) begin
        lve_log::check_value("largest transmit merge wait reached", tx_bound,
                             lve_merge_probe::tx_wait_max);
        if (wide)
          lve_log::check(lve_merge_probe::aged_pops > 0, "transmit ops ahead of receive by age",
                         "at least 1", "0");
      end
      if (wide) begin
        if (lve_merge_probe::aged_pops > 0)
          lve_log::check(lve_merge_probe::aged_wait_min > 5, "wait of a transmit op ahead by age",
                         "over 5", $sformatf("%0d", lve_merge_probe::aged_wait_min));
      end else begin
        lve_log::check_value("transmit ops ahead of receive by age", 0, lve_merge_probe::aged_pops);
      end
    endfunction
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
    lve_test_ecc_flips    ecc_flips;
    lve_test_ecc_poison   ecc_poison;
    lve_test_ecc_zeroize  ecc_zeroize;
    lve_test_ecc_repair   ecc_repair;
    lve_test_ecc_idle_load ecc_idle_load;
    lve_test_ecc_scrub_rate ecc_scrub_rate;
    lve_test_bcast_rekeys bcast_rekeys;
    lve_test_max_frame    max_frame;
    lve_test_rx_dense     rx_dense;
    lve_test_merge_worst  merge_worst;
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
      "ecc_flips": begin
        ecc_flips = new(env);
        return ecc_flips;
      end
      "ecc_poison": begin
        ecc_poison = new(env);
        return ecc_poison;
      end
      "ecc_zeroize": begin
        ecc_zeroize = new(env);
        return ecc_zeroize;
      end
      "ecc_repair": begin
        ecc_repair = new(env);
        return ecc_repair;
      end
      "ecc_idle_load": begin
        ecc_idle_load = new(env);
        return ecc_idle_load;
      end
      "ecc_scrub_rate": begin
        ecc_scrub_rate = new(env);
        return ecc_scrub_rate;
      end
      "bcast_rekeys": begin
        bcast_rekeys = new(env);
        return bcast_rekeys;
      end
      "max_frame": begin
        max_frame = new(env);
        return max_frame;
      end
      "rx_dense": begin
        rx_dense = new(env);
        return rx_dense;
      end
      "merge_worst": begin
        merge_worst = new(env);
        return merge_worst;
      end
      "merge_reach": begin
        merge_worst = new(env);
        merge_worst.reach = 1'b1;
        return merge_worst;
      end
      default: return null;
    endcase
  endfunction

endpackage
