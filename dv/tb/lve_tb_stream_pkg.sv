package lve_tb_stream_pkg;

  import lve_pkg::*;
  import lve_tb_pkg::*;
  import lve_tb_tests_pkg::*;
  import lve_tb_mc_pkg::*;

  // DIRECTED STREAMS
  // The framers do not run. The test drives its ports through the framers' send task, with
  // the longest frame on both directions, and works the counts of every class out by hand.
  // The model and the design must both end at those counts.
  class lve_test_stream extends lve_test;
    int              port_id[MAX_PORTS];  // an encrypted port ID of ONU 0
    longint unsigned count[PD_COUNT];     // frame count of the current frame
    bit              opened[PD_COUNT];
    longint unsigned want_frags[PD_COUNT][16];
    longint unsigned want_bytes[PD_COUNT][16];

    // The watchdog allows more than the drain wait of stop_traffic, so that a fragment that
    // never leaves ends the run in the counter checks and not in a stall.
    function new(lve_env env);
      super.new(env);
      stall_limit = 40000;
    endfunction

    // Transmit beats go at one a cycle, receive beats at the line's pace.
    task setup(int policy);
      env.frame_length = '{MAX_FRAME_LEN, MAX_FRAME_LEN};
      bring_up(policy);
      for (int port = 0; port < env.ports; port++) begin
        port_id[port] = env.pick_pid(port, 0, 0, 0);
        lve_log::check(port_id[port] >= 0 && env.pid_encrypt(port, port_id[port]),
                       $sformatf("port %0d encrypted port ID of ONU 0", port), "provisioned",
                       "none");
        for (int dir = 0; dir < 2; dir++) begin
          lve_framer framer = env.framers[2*port+dir];
          framer.epoch = env.epoch;
          framer.pace = framer.transmit ? PACE_FULL : PACE_LINE;
          framer.idle_percent = 0;
          framer.clear_bus();
        end
      end
      set_sinks(SINK_READY, 100);
      env.start_traffic(0);
    endtask

    function lve_framer framer(int port, int dir);
      return env.framers[2*port+dir];
    endfunction

    function string name_of(int port, int dir);
      return $sformatf("port %0d %s", port, dir ? "US" : "DS");
    endfunction

    function void expect_class(int port, int dir, int cls, int frags, longint unsigned bytes);
      want_frags[2*port+dir][cls] += frags;
      want_bytes[2*port+dir][cls] += bytes;
    endfunction

    // A frame mark, and on US a burst over the whole frame for ONU 0.
    task mark(int port, int dir, longint unsigned value);
      lve_frame_mark_t frame = '0;
      frame.kind = MARK_FRAME;
      frame.fcnt = value;
      framer(port, dir).send(framer(port, dir).make_mark(frame));
      if (dir == 1) framer(port, dir).send(framer(port, dir).burst_mark(0, MAX_FRAME_LEN, 0));
    endtask

    // Two marks in sequence confirm the second frame. A port-direction already open goes on
    // from its current frame, so that no count is used twice under a key.
    task open_frames(int port, int dir);
      if (opened[2*port+dir]) return;
      opened[2*port+dir] = 1'b1;
      count[2*port+dir] = env.frame_base[port];
      mark(port, dir, count[2*port+dir]);
      next_frame(port, dir);
    endtask

    task next_frame(int port, int dir);
      count[2*port+dir]++;
      mark(port, dir, count[2*port+dir]);
    endtask

    function lve_packet fragment(int port, int dir, int offset, int length,
                                 longint unsigned frame);
      return framer(port, dir).make_fragment(port_id[port], offset, length, frame,
                 framer(port, dir).key_index_for(port_id[port], count[2*port+dir]));
    endfunction

    // A fragment that carries the given bytes up to its TLAST, whatever its length field.
    function lve_packet carrying(int port, int dir, int offset, int length,
                                 longint unsigned frame, int bytes);
      lve_packet packet = fragment(port, dir, offset, length, frame);
      packet.data.delete();
      packet.keep.delete();
      packet.last.delete();
      packet.fill(bytes);
      return packet;
    endfunction

    function lve_packet header_error(lve_packet packet);
      lve_desc_t desc = packet.user;
      desc.hdr_err = 1'b1;
      packet.user = desc;
      return packet;
    endfunction

    task drain();
      int waited = 0;
      while (busy() && waited < 2000) begin
        wait_cycles(1);
        waited++;
      end
      wait_cycles(env.latency + 16);
    endtask

    // Every class against the hand counts, in the model and in the design.
    task check_classes();
      for (int pd = 0; pd < 2 * env.ports; pd++) begin
        for (int cls = 0; cls < lve_reg("CLASSES"); cls++) begin
          longint unsigned frags, bytes;
          string where = $sformatf("%s class %0d", name_of(pd / 2, pd % 2), cls);
          lve_model_counter(pd / 2, pd % 2, cls, frags, bytes);
          lve_log::check_value({where, " fragments in the model"}, want_frags[pd][cls], frags);
          lve_log::check_value({where, " bytes in the model"}, want_bytes[pd][cls], bytes);
          env.read_counter(pd / 2, pd % 2, cls, frags, bytes);
          lve_log::check_value({where, " fragments"}, want_frags[pd][cls], frags);
          lve_log::check_value({where, " bytes"}, want_bytes[pd][cls], bytes);
        end
      end
    endtask

    task close();
      drain();
      finish();
      lock();
      check_classes();
      unlock();
    endtask
  endclass

  // RUNS OF ERROR FRAGMENTS
  // Fragments of two beats with a header or descriptor error come at one beat a cycle and a
  // packet start every two cycles, and an encrypted fragment follows directly. The run takes
  // no keystream, so the encrypted fragment must pass clean at the fixed latency. A third
  // case loses a frame mark, so that the rest of the frame fails the descriptor check, and
  // the next frame's first fragment confirms the skipped count, and a fourth runs 64 mixed
  // errors. Each case has a port of its own where the build has enough.
  class lve_test_error_run extends lve_test_stream;
    int run_length = 12;
    int lost_run_length = 16;  // the frame mark between run and fragment adds a slot
    int long_run_length = 64;
    int clean_length = 64;
    int head_length = 256;

    function new(lve_env env);
      super.new(env);
    endfunction

    // A mixed run alternates header and descriptor errors.
    task run(int port, int dir, int fragments, bit descriptor, bit mixed, bit lost,
             output longint unsigned first, output longint unsigned clean);
      int pd = 2 * port + dir;
      int length = 2 * env.beat_bytes;
      bit transmit = framer(port, dir).transmit;
      for (int index = 0; index < fragments; index++) begin
        bit offset_fault = descriptor || (mixed && index % 2 == 1);
        lve_packet packet = fragment(port, dir, 8 * index + (offset_fault && !lost ? 4 : 0),
                                     length, count[pd]);
        if (!offset_fault) void'(header_error(packet));
        packet.lost_frame = lost;
        framer(port, dir).send(packet);
        if (index == 0) first = framer(port, dir).last_start;
        expect_class(port, dir, offset_fault ? int'(ERR_DESC) : int'(ERR_HEADER), 1,
                     transmit ? length : 0);
        expect_class(port, dir, int'(ERR_NONE), 0, transmit ? 0 : length);
      end
      if (lost) next_frame(port, dir);
      framer(port, dir).send(fragment(port, dir, 0, clean_length, count[pd]));
      clean = framer(port, dir).last_start;
      expect_class(port, dir, int'(ERR_NONE), 1, clean_length);
    endtask

    task case_of(int port, int dir, string name, int fragments, bit descriptor, bit mixed,
                 bit lost);
      longint unsigned first, clean;
      open_frames(port, dir);
      if (lost) begin
        framer(port, dir).send(fragment(port, dir, 0, head_length, count[2*port+dir]));
        expect_class(port, dir, int'(ERR_NONE), 1, head_length);
        count[2*port+dir]++;
      end
      wait_cycles(100);
      run(port, dir, fragments, descriptor, mixed, lost, first, clean);
      lve_log::note($sformatf("%s, %s: run from %0d, encrypted fragment taken at %0d, due out at %0d",
                              name_of(port, dir), name, first, clean, clean + env.latency));
      drain();
      next_frame(port, dir);
    endtask

    virtual task body();
      int first_port;
      setup(0);
      first_port = $urandom_range(env.ports - 1);
      case_of(first_port, env.tx_dir, "header errors", run_length, 1'b0, 1'b0, 1'b0);
      case_of((first_port + 1) % env.ports, env.tx_dir, "descriptor errors", run_length, 1'b1,
              1'b0, 1'b0);
      case_of((first_port + 2) % env.ports, env.tx_dir, "lost frame mark", lost_run_length, 1'b1,
              1'b0, 1'b1);
      case_of((first_port + 3) % env.ports, env.tx_dir, "long mixed run", long_run_length, 1'b0,
              1'b1, 1'b0);
      close();
      lve_log::check(env.scoreboard.lost_descriptor_errors == lost_run_length,
                     "descriptor errors after the lost mark", $sformatf("%0d", lost_run_length),
                     $sformatf("%0d", env.scoreboard.lost_descriptor_errors));
    endtask
  endclass

  // LONG ERROR FRAGMENTS
  // Byte counts past 16,384 in one fragment, on both directions of one port. A frame error
  // and a length fault each take 16,384 bytes through the last beat's full TKEEP, and a
  // header and a descriptor error carry up to 33,600 bytes to their TLAST. Receive drops frame
  // errors and flags the rest.
  class lve_test_long_error extends lve_test_stream;
    localparam int LONG_LENGTH = 16383;

    function new(lve_env env);
      super.new(env);
    endfunction

    task side(int port, int dir);
      int pd = 2 * port + dir;
      bit transmit = framer(port, dir).transmit;
      int taken = LONG_LENGTH + 1;
      int header_bytes = $urandom_range(33600, 16800);
      int descriptor_bytes = $urandom_range(33600, 16800);
      lve_packet packet;

      open_frames(port, dir);

      // frame error with the wrong TKEEP on its last beat, dropped on both directions
      packet = fragment(port, dir, 0, LONG_LENGTH, count[pd] + 1);
      packet.keep[packet.keep.size()-1] = lanes_of(env.beat_bytes);
      framer(port, dir).send(packet);
      expect_class(port, dir, int'(ERR_FRAME), 1, taken);

      // the same fault on an encrypted fragment sends every byte, under class length
      packet = fragment(port, dir, taken, LONG_LENGTH, count[pd]);
      packet.keep[packet.keep.size()-1] = lanes_of(env.beat_bytes);
      framer(port, dir).send(packet);
      expect_class(port, dir, int'(ERR_LENGTH), 1, 0);
      expect_class(port, dir, int'(ERR_NONE), 0, taken);

      // header and descriptor errors taken to their TLAST
      packet = header_error(carrying(port, dir, 2 * taken, $urandom_range(LONG_LENGTH, 1),
                                     count[pd], header_bytes));
      framer(port, dir).send(packet);
      expect_class(port, dir, int'(ERR_HEADER), 1, transmit ? header_bytes : 0);
      expect_class(port, dir, int'(ERR_NONE), 0, transmit ? 0 : header_bytes);

      packet = carrying(port, dir, 2 * taken + 4, $urandom_range(LONG_LENGTH, 1), count[pd],
                        descriptor_bytes);
      framer(port, dir).send(packet);
      expect_class(port, dir, int'(ERR_DESC), 1, transmit ? descriptor_bytes : 0);
      expect_class(port, dir, int'(ERR_NONE), 0, transmit ? 0 : descriptor_bytes);

      lve_log::note($sformatf("%s: header error of %0d bytes, descriptor error of %0d bytes",
                              name_of(port, dir), header_bytes, descriptor_bytes));
    endtask

    virtual task body();
      int port;
      setup(1 << int'(ERR_FRAME));
      port = $urandom_range(env.ports - 1);
      fork
        side(port, 0);
        side(port, 1);
      join
      close();
    endtask
  endclass

  function automatic lve_test lve_stream_test_factory(string name, lve_env env);
    case (name)
      "error_run": begin
        lve_test_error_run test = new(env);
        return test;
      end
      "long_error": begin
        lve_test_long_error test = new(env);
        return test;
      end
      default: return null;
    endcase
  endfunction

endpackage
