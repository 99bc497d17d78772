package lve_tb_command_pkg;

  import lve_pkg::*;
  import lve_tb_pkg::*;
  import lve_tb_tests_pkg::*;
  import lve_tb_mc_pkg::*;

  import "DPI-C" function int unsigned lve_model_ecc_inject();

  // CMD_STATUS read back to back until the zeroize is done. Done must show within the sweep
  // length plus 8 cycles of the CMD write's access phase, and a read shows it at most two
  // cycles late.
  task automatic zeroize_done(lve_env env, longint unsigned written, int expected, string what);
    int status;
    int polls = 0;
    longint unsigned limit = env.onu ? 10 : 264;
    do begin
      env.apb.read(reg_addr("CMD_STATUS"), status);
      if (++polls > 2000) $fatal(1, "seed=%0d zeroize never finished", lve_log::seed);
    end while (lve_reg_cmd_busy(status));
    env.command_done_seen = 1'b1;
    lve_log::check(lve_reg_cmd_done(status) && lve_reg_cmd_result(status) == expected, what,
                   $sformatf("done, result %0d", expected), $sformatf("0x%08h", status));
    lve_log::check(lve_log::now() - written <= limit + 2, {what, " time"},
                   $sformatf("done within %0d cycles", limit),
                   $sformatf("seen after %0d", lve_log::now() - written));
  endtask

  // ZEROIZE AGAINST A KEYED FRAGMENT
  // One port carries single 8-byte fragments of one encrypted port ID, on DS, on US or on both
  // in the same cycle, and a zeroize CMD write of that port lands a few cycles before or after
  // them. The order of such a fragment and the command is free, so the test checks the port's
  // streams itself: each fragment either leaves encrypted under the key it was loaded with, or
  // is a key error, and its counters agree with what left.
  class lve_test_zeroize_race extends lve_test;
    localparam int FIRST_DELAY = -3;
    localparam int LAST_DELAY = 8;
    localparam int LEAD = 6;  // cycles from the reference edge to the beat

    int              port;
    int              port_id;
    int              onu;
    bit [127:0]      key;
    longint unsigned frame;
    observed_t       seen[2][$];
    int              crypted[2];
    int              refused[2];
    int              outcomes[int];

    function new(lve_env env);
      super.new(env);
      cycle_limit = 64'd300_000;
    endfunction

    // Output beats of the port that are not marks
    task monitor();
      forever begin
        @(posedge env.ctl.clk);
        for (int dir = 0; dir < 2; dir++) begin
          virtual lve_stream_if vif = env.out_vif(dir);
          if (vif.tvalid[port] && vif.tready[port] && vif.tkeep[port] != 0)
            seen[dir].push_back('{vif.tdata[port], vif.tkeep[port], vif.tlast[port],
                                  vif.tuser[port], lve_log::now()});
        end
      end
    endtask

    task drive(int dir, lve_packet packet, output longint unsigned accepted);
      lve_framer framer = env.framers[2*port+dir];
      framer.epoch = env.epoch;
      framer.drive_beat(packet, 0);
      accepted = lve_log::now();
    endtask

    // A frame mark on both lines and a burst of the ONU over the whole US frame
    task next_frame();
      longint unsigned accepted;
      lve_frame_mark_t mark = '0;
      frame++;
      mark.kind = MARK_FRAME;
      mark.fcnt = frame;
      for (int dir = 0; dir < 2; dir++) begin
        drive(dir, env.framers[2*port+dir].make_mark(mark), accepted);
        repeat (2) @(posedge env.ctl.clk);
      end
      drive(1, env.framers[2*port+1].burst_mark(0, env.frame_length[1], onu), accepted);
      repeat (4) @(posedge env.ctl.clk);
    endtask

    function logic [DATA_W-1:0] keystream(int dir, int offset);
      bit [127:0] block = {1'(dir), 55'd0, 48'(frame), 24'(offset / 8)};
      bit [127:0] stream = aes(key, block);
      logic [DATA_W-1:0] lanes = '0;
      for (int lane = 0; lane < 8; lane++) lanes[8*lane+:8] = stream[127-8*lane-:8];
      return lanes;
    endfunction

    function logic [DATA_W-1:0] kept(logic [DATA_W-1:0] data, logic [KEEP_W-1:0] keep);
      for (int lane = 0; lane < env.beat_bytes; lane++) if (!keep[lane]) data[8*lane+:8] = '0;
      return data;
    endfunction

    // Class none and class key of one line, fragments and bytes
    task counters(int dir, output longint unsigned values[4]);
      env.read_counter(port, dir, lve_reg("CLASS_NONE"), values[0], values[1]);
      env.read_counter(port, dir, lve_reg("CLASS_KEY"), values[2], values[3]);
    endtask

    // The fragment left encrypted, was flagged as a key error, or was dropped as one.
    task judge(int dir, lve_packet packet, longint unsigned accepted, int delay,
               longint unsigned earlier[4]);
      lve_desc_t desc = packet.user;
      lve_desc_t crypt_user = desc;
      lve_desc_t flag_user = desc;
      logic [DATA_W-1:0] crypt_data = kept(packet.data[0] ^ keystream(dir, int'(desc.offset)),
                                           packet.keep[0]);
      logic [DATA_W-1:0] flag_data = kept(packet.data[0], packet.keep[0]);
      bit transmit = dir == env.tx_dir;
      bit drops = transmit || env.policy[int'(ERR_KEY)];
      longint unsigned later[4], grown[4], want[4];
      string where = $sformatf("port %0d %s fragment at %0d, zeroize written %0d cycles after it",
                               port, dir ? "US" : "DS", accepted, delay);
      int outcome;  // 1 encrypted, 2 key error
      crypt_user.key_index = 2'd1;
      flag_user.err = 1'b1;
      flag_user.err_class = ERR_KEY;

      if (seen[dir].size() > 1)
        lve_log::fail({where, " output"}, "at most one beat", $sformatf("%0d", seen[dir].size()));
      if (seen[dir].size() == 0) begin
        lve_log::check(drops, {where, " output"}, "the beat, encrypted or flagged", "no beat");
        outcome = 2;
      end else begin
        observed_t beat = seen[dir].pop_front();
        bit as_crypt = beat.data == crypt_data && beat.user == 64'(crypt_user);
        bit as_flag = !drops && beat.data == flag_data && beat.user == 64'(flag_user);
        lve_log::check(beat.keep == packet.keep[0] && beat.last && (as_crypt || as_flag),
                       {where, " output"},
                       $sformatf("%s%s",
                                 lve_log::beat(crypt_data, packet.keep[0], 1'b1, crypt_user),
                                 drops ? " or none" :
                                 {" or ", lve_log::beat(flag_data, packet.keep[0], 1'b1,
                                                        flag_user)}),
                       lve_log::beat(beat.data, beat.keep, beat.last, beat.user));
        lve_log::check_value({where, " output cycle"}, accepted + env.latency, beat.cycle);
        outcome = as_crypt ? 1 : 2;
      end
      seen[dir].delete();

      // Class none counts every byte sent, flagged ones included.
      counters(dir, later);
      foreach (grown[index]) grown[index] = later[index] - earlier[index];
      if (outcome == 1) want = '{1, 8, 0, 0};
      else if (drops) want = '{0, 0, 1, 8};
      else want = '{0, 8, 1, 0};
      lve_log::check(grown[0] == want[0] && grown[1] == want[1] && grown[2] == want[2] &&
                     grown[3] == want[3], {where, " counters"},
                     $sformatf("none %0d/%0d, key %0d/%0d", want[0], want[1], want[2], want[3]),
                     $sformatf("none %0d/%0d, key %0d/%0d", grown[0], grown[1], grown[2],
                               grown[3]));
      if (outcome == 1) crypted[dir]++;
      else refused[dir]++;
      outcomes[delay] |= outcome << (2 * dir);
    endtask

    // Fragments on the lines in the mask, accepted in cycle t, and the zeroize CMD write with
    // its access phase in cycle t + delay. A beat driven after edge R + LEAD is taken at the
    // next edge, and an access begun after edge R + b has its access phase two edges later.
    task race(bit [1:0] lines, int delay);
      lve_packet packets[2];
      longint unsigned accepted[2], earlier[2][4];
      longint unsigned written;
      int expected, read_word, value, result;
      bit slverr;

      next_frame();
      for (int dir = 0; dir < 2; dir++) begin
        int offset = 8 * $urandom_range(env.frame_length[dir] / 8 - 1);
        if (!lines[dir]) continue;
        counters(dir, earlier[dir]);
        packets[dir] = env.framers[2*port+dir].make_fragment(port_id, offset, 8, frame,
                                                              dir == env.rx_dir ? 1 : 0);
      end
      expected = lve_model_command(OP_ZEROIZE, port, 0, 0, '0, 0, read_word);

      @(posedge env.ctl.clk);
      fork
        if (lines[0]) begin
          repeat (LEAD) @(posedge env.ctl.clk);
          drive(0, packets[0], accepted[0]);
        end
        if (lines[1]) begin
          repeat (LEAD) @(posedge env.ctl.clk);
          drive(1, packets[1], accepted[1]);
        end
        begin
          repeat (LEAD + delay - 1) @(posedge env.ctl.clk);
          env.apb.access(1'b1, reg_addr("CMD"), lve_reg_cmd(OP_ZEROIZE, port), value, slverr);
          written = lve_log::now();
        end
      join
      lve_log::check(!slverr, "zeroize CMD write", "accepted", "PSLVERR");
      lve_log::note($sformatf("port %0d %s beat at %0d, zeroize written at %0d", port,
                              lines == 3 ? "DS and US" : lines[0] ? "DS" : "US",
                              lines[0] ? accepted[0] : accepted[1], written));
      for (int dir = 0; dir < 2; dir++)
        if (lines[dir])
          lve_log::check_value($sformatf("%s beat to zeroize CMD access phase", dir ? "US" : "DS"),
                               64'(delay), written - accepted[dir]);

      zeroize_done(env, written, expected, "zeroize during a keyed fragment");

      for (int dir = 0; dir < 2; dir++)
        if (lines[dir])
          while (lve_log::now() < accepted[dir] + env.latency + 8) @(posedge env.ctl.clk);
      for (int dir = 0; dir < 2; dir++)
        if (lines[dir]) judge(dir, packets[dir], accepted[dir], delay, earlier[dir]);
        else lve_log::check(seen[dir].size() == 0, $sformatf("port %0d %s output", port,
                                                             dir ? "US" : "DS"),
                            "no fragment", $sformatf("%0d beats", seen[dir].size()));

      key = random_key();
      env.key_load(port, onu, 0, key, result);
      lve_log::check_value("key load after the zeroize", lve_reg("RES_OK"), result);
    endtask

    virtual task body();
      int result;
      env.reset();
      env.wait_ready();
      env.configure($urandom_range(255));
      port = $urandom_range(env.ports - 1);
      onu = env.pick_onu(port);
      port_id = env.unknown_pid(port);
      env.insert(port, port_id, onu, 1'b0, 1'b1);
      key = random_key();
      env.key_load(port, onu, 0, key, result);
      lve_log::check_value("first key load", lve_reg("RES_OK"), result);
      env.scoreboard.unwatched[port] = 1'b1;
      fork
        monitor();
      join_none

      // The first mark opens an unconfirmed frame, and every later one confirms its own.
      frame = {16'($urandom_range(16'h7FFF)), 32'($urandom())};
      next_frame();
      for (int lines = 1; lines <= 3; lines++)
        for (int delay = FIRST_DELAY; delay <= LAST_DELAY; delay++) race(2'(lines), delay);

      foreach (outcomes[delay])
        lve_log::note($sformatf("zeroize %0d cycles after the beat: DS %s, US %s", delay,
                                outcomes[delay][1:0] == 3 ? "both" :
                                outcomes[delay][1:0] == 1 ? "encrypted" : "key error",
                                outcomes[delay][3:2] == 3 ? "both" :
                                outcomes[delay][3:2] == 1 ? "encrypted" : "key error"));
      lve_log::note($sformatf("port %0d encrypted and key errors: DS %0d and %0d, US %0d and %0d",
                              port, crypted[0], refused[0], crypted[1], refused[1]));
      lve_log::check_value("model rule violations", 0, lve_model_violations());
      lve_log::check(env.command_mismatches == 0, "command results", "all as the model",
                     $sformatf("%0d differ", env.command_mismatches));
    endtask
  endclass

  // ECC_CTRL CHANGES WHILE THE SCRUBS RUN
  // A session key in row 0 and keys in the key store, then interval changes around the end of
  // a session-key scrub pass and at random moments, and both scrubs checked at the end.
  class lve_test_scrub_interval extends lve_mc_test;
    int rounds = 16;
    longint unsigned last_step;  // cycle of the last SK_PASSES step seen
    int changes = 24;

    function new(lve_env env);
      super.new(env);
      cycle_limit = 64'd400_000;
    endfunction

    // SK_PASSES read back to back until it moves, about two cycles apart. Returns the cycle.
    task wait_step(longint unsigned limit, output longint unsigned cycle, output bit moved);
      int start, passes;
      env.apb.read(SK_PASSES, start);
      do env.apb.read(SK_PASSES, passes);
      while (passes == start && lve_log::now() < limit);
      moved = passes != start;
      cycle = lve_log::now();
    endtask

    // A change of interval with its access phase lead cycles before SK_PASSES is due to move.
    // Passes at one interval are exactly periodic, and SK_PASSES moves some cycles after the
    // visit that ends a pass, so a small lead places the write just after that visit. The
    // steps that follow may still come from spacings begun before the write, but the pass
    // between the last two began after it and takes exactly rows x max(N, 4) cycles.
    task change_at_pass(int interval, int lead);
      longint unsigned rows = env.ports * onus;
      longint unsigned period = rows * (env.scrub_interval < 4 ? 4 : env.scrub_interval);
      longint unsigned spacing = interval < 4 ? 4 : interval;
      longint unsigned limit, target, changed, step;
      longint unsigned steps[$];
      int from = env.scrub_interval;
      int count = rows * 4 > 16 ? 2 : 3;
      bit moved;

      target = last_step + period - lead;
      while (target < lve_log::now() + 4) target += period;
      while (lve_log::now() < target - 2) @(posedge env.ctl.clk);
      changed = lve_log::now() + 2;
      ecc_control(1'b1, interval);
      lve_log::note($sformatf("ECC_CTRL interval %0d to %0d written at %0d, lead %0d", from,
                              interval, changed, lead));

      limit = lve_log::now() + (count + 1) * rows * (spacing + period / rows) + 2000;
      repeat (count) begin
        wait_step(limit, step, moved);
        steps.push_back(step);
      end
      lve_log::check(moved, $sformatf("SK_PASSES after a change to interval %0d", interval),
                     $sformatf("%0d steps", count), "fewer");
      lve_log::check(steps[$] - steps[$-1] + 4 >= rows * spacing &&
                     steps[$] - steps[$-1] <= rows * spacing + 4,
                     $sformatf("session-key scrub pass after a change from %0d to %0d, lead %0d",
                               from, interval, lead),
                     $sformatf("%0d cycles", rows * spacing),
                     $sformatf("%0d cycles, steps at %0d and %0d after the write at %0d",
                               steps[$] - steps[$-1], steps[$-1], steps[$], changed));
      last_step = steps[$];
    endtask

    // Interval and enable written at random moments
    task random_changes();
      repeat (changes) begin
        bit enable = $urandom_range(9) != 0;
        int interval = $urandom_range(3) == 0 ? $urandom_range(1024, 1) : $urandom_range(24);
        ecc_control(enable, interval);
        wait_cycles($urandom_range(300));
      end
    endtask

    virtual task body();
      int fast = 4;
      int slow = onus * env.ports > 1 ? 5 : 1024;
      bit moved;
      env.reset();
      env.wait_ready();
      env.configure($urandom_range(255));
      for (int port = 0; port < (env.ports < 2 ? env.ports : 2); port++) env.provision(port);
      sk_load(0, 0, random_key());
      for (int onu = 0; onu < env.onus_used; onu++)
        flip_one(0, row_of(onu, 0), $urandom_range(1), 1'b0);

      // Changes both ways, with leads of 0 to 15 cycles
      ecc_control(1'b1, fast);
      wait_step(lve_log::now() + 3 * onus * env.ports * 4 + 2000, last_step, moved);
      wait_step(lve_log::now() + 2 * onus * env.ports * 4 + 2000, last_step, moved);
      lve_log::check(moved, $sformatf("SK_PASSES at interval %0d", fast), "moving", "stuck");
      for (int round = 0; round < rounds; round++)
        change_at_pass(round % 2 ? fast : slow, round);
      random_changes();

      ecc_control(1'b1, 4);
      env.ecc_settle((env.ports < 2) ? 1 : 3);
      sk_settle();
      check_sk_counts();
      ecc_control(1'b1, onus * env.ports > 1 ? 4 : 64);
      check_pass_time();
      finish();
    endtask
  endclass

  // ECC_INJECT WRITTEN JUST AFTER A ZEROIZE
  // The zeroize disarms the port at its CMD write, and an ECC_INJECT write that follows it
  // arms the port again, for a key load or a session-key load, whatever the sweep is doing.
  // An APB access phase comes two cycles after the previous one at the earliest, so the
  // delays start at 2.
  class lve_test_inject_zeroize extends lve_mc_test;
    localparam int FIRST_DELAY = 2;
    localparam int LAST_DELAY = 8;
    localparam int SESSION = 1 << 28;  // ECC_INJECT arms the session-key store

    function new(lve_env env);
      super.new(env);
      cycle_limit = 64'd400_000;
    endfunction

    // With session set, the armed load is a session-key load of the ONU's row.
    task trial(int delay, bit session);
      int port = $urandom_range(env.ports - 1);
      int onu = env.pick_onu(port);
      bit poison = $urandom_range(1);
      int first, second, word, value, expected, read_word, result;
      int flips0, flips1, valid, poisoned;
      longint unsigned written, armed_at;
      bit armed, slverr;
      string what = session ? "session-key load" : "key load";

      pair_in(poison ? $urandom_range(1) : 2, first, second);
      env.ecc_arm(port, position_in(0), position_in(1), 1'b1, 1'b1);
      env.ecc_armed(armed);
      lve_log::check(armed, "ECC_INJECT.armed before the zeroize", "1", "0");

      // A single flip in each half is corrected, two in one half poison the row.
      word = lve_reg_ecc_inject(first, second, 1'b1, 1'b1, port) | (session ? SESSION : 0);
      expected = lve_model_command(OP_ZEROIZE, port, 0, 0, '0, 0, read_word);
      env.apb.access(1'b1, reg_addr("CMD"), lve_reg_cmd(OP_ZEROIZE, port), value, slverr);
      written = lve_log::now();
      lve_log::check(!slverr, "zeroize CMD write", "accepted", "PSLVERR");
      repeat (delay - FIRST_DELAY) @(posedge env.ctl.clk);
      env.apb.access(1'b1, reg_addr("ECC_INJECT"), word, value, slverr);
      armed_at = lve_log::now();
      lve_log::check(!slverr, "ECC_INJECT write during a zeroize", "OKAY", "PSLVERR");
      lve_log::check_value("zeroize CMD to ECC_INJECT access phases", 64'(delay),
                           armed_at - written);

      zeroize_done(env, written, expected, "zeroize with an ECC_INJECT write");
      for (int row = 0; row < onus; row++) begin
        sk_state.delete(row_index(port, row));
        flips.delete(row_index(port, row));
      end

      env.apb.read(reg_addr("ECC_INJECT"), value);
      lve_log::check_value($sformatf("ECC_INJECT after a zeroize, written %0d cycles after its CMD",
                                     delay), lve_model_ecc_inject(), unsigned'(value));
      lve_log::check(lve_reg_ecc_inject_armed(value) != 0,
                     $sformatf("ECC_INJECT.armed, written %0d cycles after the zeroize", delay),
                     "1", "0");

      if (session) begin
        int row = row_index(port, onu);
        sk_load(port, onu, random_key(), 1'b0, 4'hF, int'(RES_OK));
        flips[row] = '{0, 0};
        flips[row][first % 2]++;
        flips[row][second % 2]++;
      end else begin
        env.key_load(port, onu, 0, random_key(), result);
        lve_log::check_value({what, " after the zeroize"}, lve_reg("RES_OK"), result);
        void'(lve_model_key_row(port, row_of(onu, 0), flips0, flips1, valid, poisoned));
        lve_log::check(flips0 + flips1 == 2, "model row of the injected load", "two flips",
                       $sformatf("%0d and %0d", flips0, flips1));
      end
      env.ecc_armed(armed);
      lve_log::check(!armed, {"ECC_INJECT.armed after the ", what}, "0", "1");

      if (session) begin
        sk_settle();
        check_sk_counts();
      end else begin
        env.ecc_settle(64'(1) << port);
        if (poison) expect_poisoned(port, row_of(onu, 0), lve_coverage::CASE_ZEROIZE_ARMED);
      end
    endtask

    // Every delay once for each store, in random order
    virtual task body();
      int trials[$];
      env.reset();
      env.wait_ready();
      env.configure($urandom_range(255));
      ecc_control(1'b1, 1);
      for (int delay = FIRST_DELAY; delay <= LAST_DELAY; delay++) begin
        trials.push_back(2 * delay);
        trials.push_back(2 * delay + 1);
      end
      trials.shuffle();
      foreach (trials[index]) trial(trials[index] / 2, trials[index] % 2);
      finish();
    endtask
  endclass

  function automatic lve_test lve_command_test_factory(string name, lve_env env);
    lve_test_zeroize_race   zeroize_race;
    lve_test_scrub_interval scrub_interval;
    lve_test_inject_zeroize inject_zeroize;
    case (name)
      "zeroize_race": begin
        zeroize_race = new(env);
        return zeroize_race;
      end
      "scrub_interval": begin
        scrub_interval = new(env);
        return scrub_interval;
      end
      "inject_zeroize": begin
        inject_zeroize = new(env);
        return inject_zeroize;
      end
      default: return null;
    endcase
  endfunction

endpackage
