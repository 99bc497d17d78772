package lve_tb_pkg;

  import lve_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function void lve_model_init(input int ports);
  import "DPI-C" function void lve_model_set_role(input int role);
  import "DPI-C" function void lve_model_reset();
  import "DPI-C" function void lve_model_set_ready(input int ready);
  import "DPI-C" function void lve_model_write(input int address, input int data);
  import "DPI-C" function void lve_model_set_beat_bytes(input int bytes);
  import "DPI-C" function void lve_model_set_pipelines(input int count);
  import "DPI-C" function void lve_model_set_masked(input int masked);
  import "DPI-C" function int lve_model_seeded(output int may);
  import "DPI-C" function void lve_model_seed_warm();
  import "DPI-C" function int lve_model_seed_takes();
  import "DPI-C" function int lve_model_access(input int write, input int address,
                                               input int unsigned data, input int prot,
                                               output int unsigned read_value);
  import "DPI-C" function int lve_model_read(input int address, output int unsigned value);
  import "DPI-C" function int lve_model_beat(
    input int port,
    input int dir,
    input longint unsigned data_lo,
    input longint unsigned data_hi,
    input int keep,
    input int last,
    input longint unsigned user,
    output longint unsigned out_lo,
    output longint unsigned out_hi,
    output int out_keep,
    output int out_last,
    output longint unsigned out_user
  );
  import "DPI-C" function int lve_model_command(
    input int opcode,
    input int port,
    input int port_id,
    input int entry,
    input bit [127:0] key,
    input longint unsigned frame,
    output int read_word
  );
  import "DPI-C" function void lve_model_counter(
    input int port,
    input int dir,
    input int cls,
    output longint unsigned frags,
    output longint unsigned bytes
  );
  import "DPI-C" function int lve_model_confirmed(
    input int port,
    input int dir,
    output longint unsigned count
  );
  import "DPI-C" function int lve_model_context(
    input int port,
    input int context_index,
    output int ds_active,
    output int us_active,
    output int record,
    output int target,
    output int ds_taken,
    output int us_taken,
    output longint unsigned frame,
    output longint unsigned window_end
  );
  import "DPI-C" function int lve_model_violations();
  import "DPI-C" function int lve_model_blocks();
  import "DPI-C" function void lve_model_key_flip(input int port, input int row, input int position);
  import "DPI-C" function int lve_model_key_row(
    input int port,
    input int row,
    output int flips0,
    output int flips1,
    output int valid,
    output int poisoned
  );
  import "DPI-C" function void lve_model_ecc_settle(input int port);
  import "DPI-C" function void lve_model_ecc_counts(
    input int port,
    output int unsigned corrected_min,
    output int unsigned corrected_max,
    output int unsigned uncorrectable
  );
  import "DPI-C" function int lve_model_ecc_irq(output int may);
  import "DPI-C" function int lve_model_ecc_last_ok(input int port, input int word);
  import "DPI-C" function int lve_model_ecc_ambiguous();

  // REGISTER MAP
  import "DPI-C" function int lve_reg(input string name);
  import "DPI-C" function int lve_reg_pipe_lo(input int pipeline);
  import "DPI-C" function int lve_reg_pipe_hi(input int pipeline);
  import "DPI-C" function int lve_reg_cmd(input int opcode, input int port);
  import "DPI-C" function int lve_reg_entry(input int onu, input int bcast, input int encrypt,
                                            input int slot);
  import "DPI-C" function int lve_reg_cnt_sel(input int cls, input int port, input int dir);
  import "DPI-C" function int lve_reg_key_word(input bit [127:0] key, input int word);
  import "DPI-C" function int lve_reg_status_ready(input int word);
  import "DPI-C" function int lve_reg_status_selftest_done(input int word);
  import "DPI-C" function int lve_reg_status_selftest_failed(input int word);
  import "DPI-C" function int lve_reg_status_busy(input int word);
  import "DPI-C" function int lve_reg_config_ports(input int word);
  import "DPI-C" function int lve_reg_config_pipelines(input int word);
  import "DPI-C" function int lve_reg_cmd_busy(input int word);
  import "DPI-C" function int lve_reg_cmd_done(input int word);
  import "DPI-C" function int lve_reg_cmd_result(input int word);
  import "DPI-C" function int lve_reg_ecc_corr(input int port);
  import "DPI-C" function int lve_reg_ecc_uncorr(input int port);
  import "DPI-C" function int lve_reg_ecc_last(input int port);
  import "DPI-C" function int lve_reg_scrub_passes(input int port);
  import "DPI-C" function int lve_reg_ecc_row(input int onu, input int bcast, input int slot);
  import "DPI-C" function int lve_reg_ecc_ctrl(input int enable, input int interval);
  import "DPI-C" function int lve_reg_ecc_inject(input int pos_a, input int pos_b, input int flip_a,
                                                 input int flip_b, input int port);
  import "DPI-C" function int lve_reg_ecc_inject_armed(input int word);
  import "DPI-C" function int lve_reg_ecc_last_recorded(input int word);
  import "DPI-C" function int lve_reg_ecc_last_row(input int word);
  import "DPI-C" function int lve_reg_ecc_last_halves(input int word);
  import "DPI-C" function int lve_reg_ecc_last_uncorrectable(input int word);
  import "DPI-C" function int lve_reg_ecc_last_source(input int word);

  // MANAGEMENT REGISTERS
  localparam int MC_TARGET = 'h180;
  localparam int MC_MSG = 'h184;
  localparam int MC_CTX0 = 'h188;
  localparam int MIC0 = 'h198;
  localparam int MIC1 = 'h19C;
  localparam int MC_RESULT = 'h1A0;
  localparam int MIC_FAILS = 'h1A4;
  localparam int SK_CORR = 'h1A8;
  localparam int SK_UNCORR = 'h1AC;
  localparam int SK_LAST = 'h1B0;
  localparam int SK_PASSES = 'h1B4;
  localparam int MSG_BASE = 'h800;
  localparam int MSG_WORDS = 512;
  localparam int ARGUMENT_REGS[8] = '{'h180, 'h184, 'h188, 'h18C, 'h190, 'h194, 'h198, 'h19C};

  // SEEDING
  localparam int SEED0 = 'h1B8;
  localparam int STATUS_SEEDED = 1 << 5;
  localparam int CONFIG_MASKED = 1 << 15;
  localparam int SEED_WARM_CYCLES = 24;  // from the taking write's access phase to STATUS[5]

  localparam int OP_KEY_LOAD = 5;
  localparam int OP_ZEROIZE = 7;
  localparam int OP_SK_LOAD = 8;
  localparam int OP_DERIVE = 9;
  localparam int OP_MIC_GEN = 10;
  localparam int OP_MIC_CHECK = 11;

  // BEAT FLAGS OF THE MODEL
  localparam int BEAT_EMIT = 1 << 0;
  localparam int BEAT_START = 1 << 1;
  localparam int BEAT_MARK = 1 << 2;
  localparam int BEAT_END = 1 << 3;
  localparam int BEAT_CRYPT = 1 << 4;
  localparam int BEAT_DROPPED = 1 << 5;
  localparam int BEAT_CUT = 1 << 6;
  localparam int BEAT_FRAGMENT_END = 1 << 7;
  localparam int BEAT_INTAKE = 1 << 12;
  localparam int BEAT_DECISION_SHIFT = 13;

  localparam int unsigned BCAST_CONTEXT = 128;
  localparam int unsigned PD_COUNT = MAX_PD;

  // FAULTS
  typedef enum int {
    FAULT_NONE,
    FAULT_HEADER,
    FAULT_DESC_OFFSET,
    FAULT_DESC_LENGTH,
    FAULT_DESC_FRAME,
    FAULT_UNKNOWN_PID,
    FAULT_KEY_INDEX_3,
    FAULT_EMPTY_SLOT,
    FAULT_TLAST_EARLY,
    FAULT_TLAST_LATE,
    FAULT_KEEP,
    FAULT_MARK_CORRUPT,
    FAULT_MARK_LOST,
    FAULT_RESTART
  } fault_e;

  typedef enum int {
    PACE_FULL,
    PACE_LINE
  } pace_e;

  typedef enum int {
    SINK_READY,
    SINK_RANDOM,
    SINK_HOLD
  } sink_e;

  // ACCESS RULES
  localparam int PROT_AUTO = -1;
  localparam logic [2:0] PROT_SECURE_PRIVILEGED = 3'b001;

  // LOGGING
  class lve_log;
    static int unsigned seed;
    static int errors;
    static int checks;
    static int max_errors = 40;
    static int beat_bytes = 8;
    static virtual lve_tb_ctl_if ctl;

    static function longint unsigned now();
      return ctl.cycle;
    endfunction

    static function void fail(string what, string expected, string seen);
      errors++;
      $display("ERROR: seed=%0d cycle=%0d %s: expected %s, seen %s", seed, ctl.cycle, what, expected,
               seen);
      if (errors >= max_errors) $fatal(1, "seed=%0d cycle=%0d stopping after %0d errors", seed,
                                       ctl.cycle, errors);
    endfunction

    static function void check(bit ok, string what, string expected, string seen);
      checks++;
      if (!ok) fail(what, expected, seen);
    endfunction

    static function void check_value(string what, longint unsigned expected,
                                     longint unsigned seen);
      check(expected == seen, what, $sformatf("0x%0h", expected), $sformatf("0x%0h", seen));
    endfunction

    static function void note(string text);
      $display("seed=%0d cycle=%0d %s", seed, ctl.cycle, text);
    endfunction

    // data/keep/last/user at the build's beat width
    static function string beat(logic [DATA_W-1:0] data, logic [KEEP_W-1:0] keep, bit last,
                                logic [63:0] user);
      if (beat_bytes == 8)
        return $sformatf("%016h/%02h/%0d/%016h", data[63:0], keep[7:0], last, user);
      return $sformatf("%032h/%04h/%0d/%016h", data, keep, last, user);
    endfunction
  endclass

  function automatic int reg_addr(string name);
    int value = lve_reg(name);
    if (value < 0) $fatal(1, "register header has no symbol %s", name);
    return value;
  endfunction

  // Line bytes of a beat: its payload in whole words, and a header word or a mark's two words
  // on a packet start. A mark of the 8-byte line takes one word.
  function automatic int line_bytes(logic [KEEP_W-1:0] keep, bit start, bit mark);
    int bytes = 0;
    for (int lane = 0; lane < KEEP_W; lane++) bytes += int'(keep[lane]);
    bytes = 8 * ((bytes + 7) / 8);
    if (start) bytes += mark ? 8 * (lve_log::beat_bytes / 8) : 8;
    return bytes;
  endfunction

  function automatic int popcount(logic [KEEP_W-1:0] keep);
    int count = 0;
    for (int lane = 0; lane < KEEP_W; lane++) count += int'(keep[lane]);
    return count;
  endfunction

  function automatic logic [KEEP_W-1:0] lanes_of(int bytes);
    return KEEP_W'((32'd1 << bytes) - 1);
  endfunction

  // Random bytes in the low lanes of a beat, zero above
  function automatic logic [DATA_W-1:0] noise(int bytes);
    logic [DATA_W-1:0] value = {$urandom(), $urandom(), $urandom(), $urandom()};
    for (int lane = bytes; lane < KEEP_W; lane++) value[8*lane+:8] = '0;
    return value;
  endfunction

  function automatic logic [127:0] random_key();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // PACKETS
  class lve_packet;
    int              beat_bytes;
    bit              mark;
    logic [63:0]     user;
    logic [DATA_W-1:0] data[$];
    logic [KEEP_W-1:0] keep[$];
    bit              last[$];
    bit              probe;
    fault_e          fault;
    fault_e          after;  // the fault a probe follows
    bit              lost_frame;  // sent in a frame whose mark was lost

    function new(int beat_bytes = 8);
      this.beat_bytes = beat_bytes;
    endfunction

    function void add_beat(logic [DATA_W-1:0] value, logic [KEEP_W-1:0] lanes, bit end_of_packet);
      data.push_back(value);
      keep.push_back(lanes);
      last.push_back(end_of_packet);
    endfunction

    // Bytes outside TKEEP carry noise on purpose; the output must show them as zero.
    function void fill(int length);
      int beats = (length + beat_bytes - 1) / beat_bytes;
      if (beats == 0) beats = 1;
      for (int beat = 0; beat < beats; beat++) begin
        int remaining = length - beat_bytes * beat;
        logic [KEEP_W-1:0] lanes = remaining >= beat_bytes ? lanes_of(beat_bytes) :
                                   (remaining <= 0 ? lanes_of(1) : lanes_of(remaining));
        add_beat(noise(beat_bytes), lanes, beat == beats - 1);
      end
    endfunction
  endclass

  typedef struct {
    int          onu;
    bit          bcast;
    bit          encrypt;
  } shadow_entry_t;

  typedef struct {
    longint unsigned t;
    logic [DATA_W-1:0] data;
    logic [DATA_W-1:0] in_data;
    logic [KEEP_W-1:0] keep;
    bit              last;
    logic [63:0]     user;
    int              flags;
    int              beat;
    bit              encrypt_provisioned;
    bit              probe;
    bit              late;  // already reported as missing at its cycle
    longint unsigned leave;  // DS: cycle it leaves the output register of the delay model
  } expected_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    bit              last;
    logic [63:0]     user;
    longint unsigned cycle;
  } observed_t;

  // APB BUS
  // The owner names the bus in messages, keeps the log and hears of every access that ends.
  virtual class lve_apb_bus;
    virtual lve_apb_if vif;
    string             name;

    function new(virtual lve_apb_if vif, string name);
      this.vif  = vif;
      this.name = name;
    endfunction

    pure virtual function void check(bit ok, string what, string expected, string seen);
    pure virtual function void stop(string what);
    pure virtual function void completed(bit write, int address, int data, bit slverr);

    // Secure privileged is PPROT[0] set and PPROT[1] clear. The driver gives it to the KEY
    // writes, the CMD writes of opcodes 5 to 11 and every access from MC_TARGET up, and leaves
    // every other access normal, non-secure being the test's own choice.
    function logic [2:0] auto_prot(bit write, int address, int data);
      if (address >= MC_TARGET) return PROT_SECURE_PRIVILEGED;
      if (write && address >= reg_addr("KEY0") && address <= reg_addr("KEY3"))
        return PROT_SECURE_PRIVILEGED;
      if (write && address == reg_addr("CMD") && data[3:0] >= 5 && data[3:0] <= 11)
        return PROT_SECURE_PRIVILEGED;
      return 3'b000;
    endfunction

    task idle();
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite  <= 1'b0;
      vif.paddr   <= '0;
      vif.pwdata  <= '0;
      vif.pstrb   <= '0;
      vif.pprot   <= '0;
    endtask

    // A negative prot takes the driver's choice.
    task access(bit write, int address, int data, output int rdata, output bit slverr,
                input int prot = PROT_AUTO, input logic [3:0] strobe = 4'hF);
      int wait_cycles = 0;
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= 12'(address);
      vif.pwdata  <= write ? data : 32'(0);
      vif.pstrb   <= write ? strobe : 4'h0;
      vif.pprot   <= prot < 0 ? auto_prot(write, address, data) : 3'(prot);
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do begin
        @(posedge vif.clk);
        wait_cycles++;
        if (wait_cycles > 1000) stop({name, ": PREADY never rose"});
      end while (!vif.pready);
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      idle();
      completed(write, address, data, slverr);
    endtask

    task write(int address, int data, input int prot = PROT_AUTO);
      int rdata;
      bit slverr;
      access(1'b1, address, data, rdata, slverr, prot);
      check(!slverr, $sformatf("%s write 0x%03h", name, address), "no PSLVERR", "PSLVERR");
    endtask

    task read(int address, output int data);
      bit slverr;
      access(1'b0, address, 0, data, slverr);
      check(!slverr, $sformatf("%s read 0x%03h", name, address), "no PSLVERR", "PSLVERR");
    endtask

    task read_wide(int address_lo, int address_hi, output longint unsigned value);
      int lo, hi;
      read(address_lo, lo);
      read(address_hi, hi);
      value = {16'(hi & 32'hFFFF), 32'(lo)};
    endtask

    // COMMANDS
    task command_arguments(int opcode, int port_id, int entry, logic [127:0] key,
                           longint unsigned frame);
      write(reg_addr("CMD_PORT_ID"), port_id);
      write(reg_addr("CMD_ENTRY"), entry);
      if (opcode == lve_reg("OP_ANNOUNCE")) begin
        write(reg_addr("CMD_FRAME_LO"), int'(frame[31:0]));
        write(reg_addr("CMD_FRAME_HI"), int'(frame[47:32]));
      end
      if (opcode == lve_reg("OP_KEY_LOAD")) begin
        for (int word = 0; word < 4; word++)
          write(reg_addr($sformatf("KEY%0d", word)), lve_reg_key_word(key, word));
      end
    endtask

    // CMD write, then CMD_STATUS until the command is no longer busy
    task command_issue(int word, string write_what, string stall_what, output int status);
      int rdata;
      int polls = 0;
      bit slverr;
      access(1'b1, reg_addr("CMD"), word, rdata, slverr);
      check(!slverr, write_what, "accepted", "PSLVERR");
      do begin
        read(reg_addr("CMD_STATUS"), status);
        polls++;
        if (polls > 2000) stop({stall_what, " never finished"});
      end while (lve_reg_cmd_busy(status));
    endtask

    // COUNTERS
    task read_counter(int port, int dir, int cls, output longint unsigned frags,
                      output longint unsigned bytes);
      write(reg_addr("CNT_SEL"), lve_reg_cnt_sel(cls, port, dir));
      read_wide(reg_addr("CNT_FRAGS_LO"), reg_addr("CNT_FRAGS_HI"), frags);
      read_wide(reg_addr("CNT_BYTES_LO"), reg_addr("CNT_BYTES_HI"), bytes);
    endtask
  endclass

  typedef class lve_env;

  // APB DRIVER
  class lve_apb_driver extends lve_apb_bus;
    lve_env env;

    function new(virtual lve_apb_if vif, lve_env env);
      super.new(vif, "APB");
      this.env = env;
    endfunction

    virtual function void check(bit ok, string what, string expected, string seen);
      lve_log::check(ok, what, expected, seen);
    endfunction

    virtual function void stop(string what);
      $fatal(1, "seed=%0d cycle=%0d %s", lve_log::seed, lve_log::now(), what);
    endfunction

    // SEED writes reach the model through lve_env::seed_write, which judges them first.
    virtual function void completed(bit write, int address, int data, bit slverr);
      env.progress = lve_log::now();
      if (write && !slverr && !(address >= SEED0 && address < SEED0 + 4 * SEED_WORDS))
        lve_model_write(address, data);
    endfunction
  endclass

  // TRANSMIT SINK
  class lve_sink;
    virtual lve_stream_if vif;
    int                   port;
    sink_e                mode = SINK_READY;
    int                   ready_percent = 70;
    int                   hold_cycles = 400;
    int                   hold_every = 2000;
    bit                   running;

    function new(virtual lve_stream_if vif, int port);
      this.vif  = vif;
      this.port = port;
    endfunction

    task run();
      int hold = 0;
      if (running) return;
      running = 1;
      while (running) begin
        bit ready = 1'b1;
        case (mode)
          SINK_RANDOM: ready = $urandom_range(99) < ready_percent;
          SINK_HOLD: begin
            if (hold == 0 && $urandom_range(hold_every - 1) == 0) hold = hold_cycles;
            if (hold > 0) begin
              hold--;
              ready = 1'b0;
            end
          end
          default: ready = 1'b1;
        endcase
        vif.tready[port] <= ready;
        @(posedge vif.clk);
      end
      vif.tready[port] <= 1'b1;
    endtask
  endclass

  // FRAMER
  // One per port-direction. It builds frames, bursts and fragments just in
  // time from the provisioning and the model's key state, and drives them.
  class lve_framer;
    lve_env               env;
    virtual lve_stream_if vif;
    int                   port;
    int                   dir;
    pace_e                pace = PACE_FULL;
    int                   idle_percent = 10;
    int                   min_length = 1;
    int                   max_length = 300;
    int                   long_percent = 5;
    int                   long_length = 1024;
    int                   fragments_per_frame = 0;  // zero fills the frame period
    int                   clear_percent = 10;
    int                   max_window = 600;        // US burst window, bytes
    int                   length_fault_min = 17;   // shortest fragment that takes a TLAST or TKEEP fault
    bit                   probes = 1'b1;           // check recovery after each fault
    int                   bcast_percent = 5;
    bit                   running;
    bit                   busy;
    bit                   hold;  // no new frame while set
    longint unsigned      frame_count;
    longint unsigned      next_frame;
    longint unsigned      slot_time;  // line word time, in ten-thousandths of a cycle
    longint unsigned      last_start;
    int                   epoch;
    fault_e               faults[$];
    bit                   probe_next_fragment;
    fault_e               last_fault;
    bit                   fault_in_frame;
    bit                   mark_fault;  // this frame's mark was lost or corrupted
    bit                   mark_lost;
    int                   mark_gap;    // idle cycles before every mark
    bit                   back_to_back;  // with PACE_LINE, frames and bursts fill every line word
    int                   burst_min = 8;  // fragments per burst in a back-to-back frame
    int                   burst_max = 32;
    int                   clear_index_faults;  // encrypted receive fragments to send with key_index 0
    bit                   transmit;  // paced by TREADY, key index chosen by the engine
    bit                   bursts;    // US line: burst marks and burst checks
    int                   foreign_percent;  // receive fragments of port IDs held by other ONUs
    int                   burst_gap_max;    // idle cycles before a burst mark
    int                   gap_words_max;    // line words left idle after a back-to-back burst
    int                   stretch_percent;  // back-to-back bursts replaced by one-beat bursts
    int                   stretch_max = 64;
    int                   stretches;
    bit                   full_rate;  // a stretch ignores the line pacing
    int                   beat_bytes;
    bit                   dense;         // 16-byte beats: every beat uses the window's slack
    int                   tail_percent;  // 16-byte beats: fragments whose last two beats use it
    longint               line_excess;   // bytes over the rate, in 64ths, of the last beat's window
    longint unsigned      line_cycle;
    bit                   limit_frames;  // fragments and bursts at the limits of the frame
    bit                   stall;         // no packet starts while set
    int                   surge_length;  // line without bursts: the next fragment, at full rate
    bit                   whole_words;   // lengths in whole 8-byte words, so every block is recorded
    int                   limit_fragments;  // 8-byte fragments sent in the last word of a frame

    // Burst errors. The framer follows the burst rules itself and counts every fragment
    // under the class it means it to get, so that the model can be checked against them.
    typedef enum int {
      BURST_CLEAN,
      BURST_NONE_OPEN,   // fragment before the first burst mark of the frame
      BURST_EARLY,       // first fragment before the window
      BURST_LATE,        // one more fragment after the window
      BURST_TRUNCATED,   // last fragment runs past the window
      BURST_FOREIGN,     // one fragment of another ONU, the broadcast context or no entry
      BURST_OVERLAP,     // window starts inside the previous good one
      BURST_PAST_FRAME   // window ends past the frame
    } burst_e;
    localparam int BURST_KINDS = 8;

    int                   burst_fault_percent;  // nonzero sends US frames from burst_frame
    int                   none_open_frames;     // next confirmed frames that open with no burst
    int                   burst_kinds[BURST_KINDS];
    int                   cut_then_other;  // truncated bursts followed by another ONU's clean fragment
    int                   reopened;        // clean bursts from the end of a good window in a bad one
    int                   foreign_broadcast;
    int                   foreign_bursts;
    int                   other_owner_bursts;  // ONU build: every second foreign burst
    int                   unknown_pids;
    int                   burst_flagged;
    int                   burst_dropped;
    longint unsigned      intended_frags[NUM_CLASSES];
    longint unsigned      intended_bytes[NUM_CLASSES];
    bit                   frame_confirmed;
    bit                   window_open;
    int                   window_start;
    int                   window_end;
    int                   window_owner;
    int                   good_end;      // end of the last good window of the frame
    int                   frame_cursor;  // lowest offset of the next fragment

    localparam longint unsigned LINE_WORD = 34112;  // 533 MHz over 156.25 M words per second

    // Line of 16-byte beats, in 64ths of a byte: 25 Gb/s at 533 MHz, and the slack of a window
    localparam longint LINE_RATE = 375;
    localparam longint LINE_SLACK = 2048;
    localparam int TAIL_PERCENT = 25;  // receive fragments of 16-byte beats with a realigned tail

    function new(lve_env env, virtual lve_stream_if vif, int port, int dir);
      this.env  = env;
      this.vif  = vif;
      this.port = port;
      this.dir  = dir;
      transmit = dir == env.tx_dir;
      bursts = dir == 1;
      beat_bytes = env.beat_bytes;
      if (beat_bytes == 16 && !transmit) tail_percent = TAIL_PERCENT;
    endfunction

    function void clear_bus();
      vif.tvalid[port] <= 1'b0;
      vif.tlast[port]  <= 1'b0;
      vif.tkeep[port]  <= '0;
      vif.tdata[port]  <= '0;
      vif.tuser[port]  <= '0;
    endfunction

    task wait_cycle(longint unsigned cycle);
      while (lve_log::now() < cycle && epoch == env.epoch) @(posedge vif.clk);
    endtask

    task next_slot();
      longint unsigned now_scaled = lve_log::now() * 10000;
      if (slot_time < now_scaled) slot_time = now_scaled;
      wait_cycle(slot_time / 10000);
      slot_time += LINE_WORD;
    endtask

    // A header word takes its slot without a beat. Back-to-back marks are driven inside
    // this slot, so the time line is kept unless it is behind by more than a few cycles.
    function void pass_slot();
      longint unsigned now_scaled = lve_log::now() * 10000;
      if (slot_time + 4 * 10000 < now_scaled) slot_time = now_scaled;
      slot_time += LINE_WORD;
    endfunction

    // WINDOWED LINE
    // Excess of every window that ends in the cycle before this one, floored at zero
    function longint line_level();
      longint level = line_excess - LINE_RATE * longint'(lve_log::now() - line_cycle - 1);
      return level > 0 ? level : 0;
    endfunction

    // A paced beat goes once the windows before it are within a cycle's bytes of the rate.
    // A slack beat goes as soon as no window ending at it exceeds the bound.
    task line_wait(int bytes, bit slack);
      longint level, excess;
      forever begin
        level = line_level();
        excess = 64 * bytes - LINE_RATE + level;
        if (epoch != env.epoch) return;
        if (lve_log::now() > line_cycle &&
            (slack ? excess <= LINE_SLACK : level <= LINE_RATE)) begin
          line_excess = excess;
          line_cycle = lve_log::now();
          return;
        end
        @(posedge vif.clk);
      end
    endtask

    // Returns once the beat has been taken, or when a reset has cut the packet. A beat that
    // waits for TREADY stays valid until the reset is asserted, because the reset task moves
    // the epoch on half a cycle earlier.
    task drive_beat(lve_packet packet, int beat);
      vif.tvalid[port] <= 1'b1;
      vif.tdata[port]  <= packet.data[beat];
      vif.tkeep[port]  <= packet.keep[beat];
      vif.tlast[port]  <= packet.last[beat];
      vif.tuser[port]  <= beat == 0 ? packet.user : 64'({$urandom(), $urandom()});
      do @(posedge vif.clk);
      while (transmit && !vif.tready[port] && (epoch == env.epoch || env.ctl.rst_n));
      if (beat == 0) last_start = lve_log::now();
      clear_bus();
    endtask

    task send(lve_packet packet);
      if (epoch != env.epoch) return;
      while ((env.gate[port] || stall || !env.live) && epoch == env.epoch) @(posedge vif.clk);
      if (packet.mark) repeat (mark_gap) @(posedge vif.clk);
      if (beat_bytes == 16 && pace == PACE_LINE && !full_rate) begin
        send_windowed(packet);
        return;
      end
      if (pace == PACE_LINE && !full_rate && !packet.mark) begin
        if (back_to_back) pass_slot();
        else next_slot();
      end
      for (int beat = 0; beat < packet.data.size() && epoch == env.epoch; beat++) begin
        if (pace == PACE_LINE && !full_rate) begin
          if (!(back_to_back && packet.mark)) next_slot();
        end else if (beat > 0 && $urandom_range(99) < idle_percent) begin
          repeat ($urandom_range(3, 1)) @(posedge vif.clk);
        end
        if (beat == 0) begin
          // At most one packet start every two cycles.
          while (lve_log::now() < last_start + 1 && epoch == env.epoch) @(posedge vif.clk);
          env.sent[2 * port + dir].push_back(packet);
        end
        drive_beat(packet, beat);
      end
    endtask

    // A realigned tail brings the last two beats as early as the window allows.
    task send_windowed(lve_packet packet);
      int beats = packet.data.size();
      bit tail = beats >= 3 && $urandom_range(99) < tail_percent;
      for (int beat = 0; beat < beats && epoch == env.epoch; beat++) begin
        if (beat == 0)
          while (lve_log::now() < last_start + 1 && epoch == env.epoch) @(posedge vif.clk);
        line_wait(line_bytes(packet.keep[beat], beat == 0, packet.mark),
                  dense || (tail && beat >= beats - 2));
        if (epoch != env.epoch) break;
        if (beat == 0) env.sent[2 * port + dir].push_back(packet);
        drive_beat(packet, beat);
      end
    endtask

    function bit take_fault(fault_e kind);
      foreach (faults[index]) begin
        if (faults[index] == kind) begin
          faults.delete(index);
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function bit has_fragment_fault();
      foreach (faults[index])
        if (faults[index] < FAULT_MARK_CORRUPT) return 1'b1;
      return 1'b0;
    endfunction

    function lve_packet make_mark(logic [63:0] user);
      lve_packet packet = new(beat_bytes);
      packet.mark = 1'b1;
      packet.user = user;
      packet.add_beat(noise(beat_bytes), '0, 1'b1);
      return packet;
    endfunction

    // Receive key index as the far end would choose it: the target from the switch frame on.
    function int rx_key_index(int context_index, longint unsigned frame);
      int ds_active, us_active, record, target, ds_taken, us_taken;
      longint unsigned switch_frame, window_end;
      void'(lve_model_context(port, context_index, ds_active, us_active, record, target, ds_taken,
                              us_taken, switch_frame, window_end));
      if (record && frame >= switch_frame) return target + 1;
      return (dir == 0 ? ds_active : us_active) + 1;
    endfunction

    // Transmit ignores the key index, and make_fragment fills it with noise.
    function int key_index_for(int port_id, longint unsigned frame);
      shadow_entry_t entry;
      if (transmit || !env.pid_encrypt(port, port_id)) return 0;
      entry = env.shadow[port][port_id];
      return rx_key_index(entry.bcast ? BCAST_CONTEXT : entry.onu, frame);
    endfunction

    function lve_packet make_fragment(int port_id, int offset, int length, longint unsigned frame,
                                      int key_index);
      lve_packet packet = new(beat_bytes);
      lve_desc_t desc = '0;
      desc.port_id = 16'(port_id);
      desc.length = 14'(length);
      desc.offset = OFFSET_W'(offset);
      desc.last_frag = 1'($urandom_range(1));
      desc.key_index = transmit ? 2'($urandom_range(3)) : 2'(key_index);
      desc.fcnt_low = 4'(frame);
      packet.user = desc;
      packet.fill(length);
      return packet;
    endfunction

    function void apply_fault(lve_packet packet, fault_e kind);
      lve_desc_t desc = packet.user;
      int beats = packet.data.size();
      packet.fault = kind;
      case (kind)
        FAULT_HEADER: desc.hdr_err = 1'b1;
        FAULT_DESC_OFFSET: desc.offset = desc.offset | OFFSET_W'(1 + $urandom_range(6));
        FAULT_DESC_LENGTH: begin
          desc.length = '0;
          packet.data = packet.data[0:0];
          packet.keep = '{KEEP_W'(4'hF)};
          packet.last = '{1'b1};
        end
        FAULT_DESC_FRAME: begin
          int offset = env.frame_length[dir] + 8 * $urandom_range(16);
          if (offset > MAX_FRAME_LEN) offset = MAX_FRAME_LEN;
          desc.offset = OFFSET_W'(offset);
        end
        FAULT_UNKNOWN_PID: desc.port_id = 16'(env.unknown_pid(port));
        FAULT_KEY_INDEX_3: desc.key_index = 2'd3;
        FAULT_EMPTY_SLOT: desc.key_index = desc.key_index == 2'd1 ? 2'd2 : 2'd1;
        FAULT_TLAST_EARLY: begin
          int cut = $urandom_range(beats - 2);
          packet.last[cut] = 1'b1;
          packet.data = packet.data[0:cut];
          packet.keep = packet.keep[0:cut];
          packet.last = packet.last[0:cut];
        end
        FAULT_TLAST_LATE: begin
          packet.keep[beats-1] = lanes_of(beat_bytes);
          packet.last[beats-1] = 1'b0;
          repeat ($urandom_range(4, 1)) packet.add_beat(noise(beat_bytes), lanes_of(beat_bytes), 1'b0);
          packet.keep[packet.keep.size()-1] = lanes_of(3);
          packet.last[packet.last.size()-1] = 1'b1;
        end
        FAULT_KEEP: begin
          int beat = $urandom_range(beats - 1);
          logic [KEEP_W-1:0] full = lanes_of(beat_bytes);
          packet.keep[beat] = packet.keep[beat] == full ? full >> 1 : ((packet.keep[beat] << 1) | 1'b1);
        end
        default: ;
      endcase
      packet.user = desc;
    endfunction

    // Key index 0 on an encrypted port ID, which receive refuses as a key error. There is no fault
    // kind for it, so a probe that follows names the fault FAULT_NONE.
    function void clear_index(lve_packet packet);
      lve_desc_t desc = packet.user;
      desc.key_index = 2'd0;
      packet.user = desc;
      clear_index_faults--;
    endfunction

    // Fault kinds that need a long fragment or a particular direction.
    function bit fault_fits(fault_e kind, int length, bit encrypted);
      case (kind)
        FAULT_TLAST_EARLY, FAULT_TLAST_LATE, FAULT_KEEP: return length >= length_fault_min;
        FAULT_KEY_INDEX_3: return !transmit;
        FAULT_EMPTY_SLOT: return !transmit && encrypted;
        default: return 1'b1;
      endcase
    endfunction

    function int pick_length(int room);
      int length;
      if ($urandom_range(99) < long_percent) length = long_length;
      else length = $urandom_range(max_length, min_length);
      if (length > room) length = room;
      if (whole_words) length -= length % 8;
      return length;
    endfunction

    task fragment(int port_id, int offset, int length, longint unsigned frame, int key_index);
      lve_packet packet = make_fragment(port_id, offset, length, frame, key_index);
      fault_e pending = FAULT_NONE;
      foreach (faults[index]) begin
        if (mark_fault) break;
        if (faults[index] < FAULT_MARK_CORRUPT && fault_fits(faults[index], length, key_index != 0)) begin
          pending = faults[index];
          faults.delete(index);
          break;
        end
      end
      if (pending != FAULT_NONE) begin
        apply_fault(packet, pending);
        last_fault = pending;
        probe_next_fragment = probes;
        fault_in_frame = 1'b1;
        env.faults_injected++;
      end else if (clear_index_faults > 0 && !transmit && key_index != 0 && !mark_fault) begin
        clear_index(packet);
        last_fault = FAULT_NONE;
        probe_next_fragment = probes;
        fault_in_frame = 1'b1;
        env.faults_injected++;
      end else if (mark_lost) begin
        packet.lost_frame = 1'b1;
      end else if (probe_next_fragment && env.is_provisioned(port, port_id, dir)) begin
        packet.probe = 1'b1;
        packet.after = last_fault;
        probe_next_fragment = 1'b0;
      end
      send(packet);
    endtask

    task frame_start(longint unsigned count);
      bit lost = take_fault(FAULT_MARK_LOST);
      bit corrupt = take_fault(FAULT_MARK_CORRUPT);
      bit previous_fault = fault_in_frame;
      lve_frame_mark_t mark = '0;
      mark.kind = MARK_FRAME;
      mark.fcnt = corrupt ? {16'($urandom()), 32'($urandom())} : count;
      fault_in_frame = lost || corrupt;
      mark_fault = lost || corrupt;
      mark_lost = lost;
      if (fault_in_frame) begin
        env.faults_injected++;
        last_fault = lost ? FAULT_MARK_LOST : FAULT_MARK_CORRUPT;
        probe_next_fragment = 1'b0;
      end else if (previous_fault) begin
        probe_next_fragment = 1'b1;
      end
      if (!lost) send(make_mark(mark));
    endtask

    // Frames without bursts. A receive direction also sees the port IDs of other ONUs.
    task plain_frame(longint unsigned count, longint unsigned frame_end);
      int offset = 0;
      int made = 0;
      int word_cycles = pace == PACE_LINE ? 4 : 1;
      int beat_cycles = pace != PACE_LINE ? 1 : beat_bytes == 16 ? 3 : 4;
      while (running && epoch == env.epoch && offset < env.frame_length[dir] &&
             (fragments_per_frame == 0 || made < fragments_per_frame)) begin
        int length = pick_length(env.frame_length[dir] - offset);
        int port_id = env.pick_pid(port, -1, clear_percent, bcast_percent);
        if (length < 1) break;
        if (fragments_per_frame == 0 &&
            lve_log::now() + ((length + beat_bytes - 1) / beat_bytes) * beat_cycles +
            4 * word_cycles >= frame_end)
          break;
        // A fault waiting for a fragment goes to one of this ONU's own, so that its class
        // comes first.
        if (!transmit && !has_fragment_fault() && clear_index_faults == 0 &&
            $urandom_range(99) < foreign_percent)
          port_id = env.unknown_pid(port);
        fragment(port_id, offset, length, count, key_index_for(port_id, count));
        offset = ((offset + length + 7) / 8) * 8 + 8 * ($urandom_range(99) < 20 ? $urandom_range(4) : 0);
        made++;
      end
    endtask

    task us_frame(longint unsigned count, longint unsigned frame_end);
      int offset = 0;
      int made = 0;
      while (running && epoch == env.epoch && offset + 8 < env.frame_length[1] &&
             (fragments_per_frame == 0 || made < fragments_per_frame)) begin
        int onu = env.pick_onu(port);
        int window = $urandom_range(max_window, 64);
        int gap = burst_gap_max > 0 ? $urandom_range(burst_gap_max) : 0;
        int cursor;
        lve_burst_mark_t burst = '0;
        if (window > env.frame_length[1] - offset) window = env.frame_length[1] - offset;
        if (fragments_per_frame == 0 &&
            lve_log::now() + gap + (window / 8 + 8) * 4 >= frame_end) break;
        wait_cycle(lve_log::now() + gap);
        burst.kind = MARK_BURST;
        burst.offset = OFFSET_W'(offset);
        burst.length = OFFSET_W'(window);
        burst.onu = 7'(onu);
        send(make_mark(burst));
        cursor = offset;
        repeat ($urandom_range(4, 1)) begin
          int length;
          int port_id;
          int key_index;
          if (cursor >= offset + window) break;
          length = pick_length(offset + window - cursor);
          port_id = env.pick_pid(port, onu, clear_percent, 0);
          if (port_id < 0) break;
          key_index = key_index_for(port_id, count);
          fragment(port_id, cursor, length, count, key_index);
          made++;
          cursor = ((cursor + length + 7) / 8) * 8;
        end
        offset = ((offset + window + 7) / 8) * 8 + 8 * $urandom_range(2);
      end
    endtask

    // Bursts back to back from offset 0 to the frame length. A fragment spans its header word
    // and payload words in the frame, so its descriptor offset is one word past its slot. On a
    // burst line, idle words may follow a burst, and a stretch of one-beat bursts may take the
    // place of one, each a burst mark and an 8-byte fragment, a packet every two cycles.
    task line_frame(longint unsigned count);
      int frame_length = env.frame_length[dir];
      int offset = 0;
      while (running && epoch == env.epoch && offset + 16 <= frame_length) begin
        int onu = env.pick_onu(port);
        int lengths[$];
        int window = 0;
        if (bursts && $urandom_range(99) < stretch_percent) begin
          int pairs = $urandom_range(stretch_max, stretch_max / 4);
          full_rate = 1'b1;
          for (int pair = 0; pair < pairs && offset + 16 <= frame_length; pair++) begin
            int port_id = env.pick_pid(port, onu, clear_percent, 0);
            send(burst_mark(offset, 16, onu));
            fragment(port_id, offset + 8, 8, count, key_index_for(port_id, count));
            offset += 16;
          end
          full_rate = 1'b0;
          stretches++;
          continue;
        end
        repeat ($urandom_range(burst_max, burst_min)) begin
          int length = pick_length(frame_length - offset - window - 8);
          if (length < 1) break;
          lengths.push_back(length);
          window += 8 + 8 * ((length + 7) / 8);
        end
        if (bursts) send(burst_mark(offset, window, onu));
        foreach (lengths[index]) begin
          int length = lengths[index];
          int port_id = bursts ? env.pick_pid(port, onu, clear_percent, 0) :
                                 env.pick_pid(port, -1, clear_percent, bcast_percent);
          bit surge = !bursts && surge_length > 0 && offset + 8 + surge_length <= frame_length;
          if (surge) begin
            length = surge_length;
            surge_length = 0;
            full_rate = 1'b1;
          end

          // the fragments after a surge keep their lengths while they fit the frame
          if (offset + 8 + length > frame_length) break;
          fragment(port_id, offset + 8, length, count, key_index_for(port_id, count));
          full_rate = 1'b0;
          offset += 8 + 8 * ((length + 7) / 8);
        end
        if (bursts && gap_words_max > 0) begin
          int gap = $urandom_range(gap_words_max);
          if (offset + 8 * gap > frame_length) gap = (frame_length - offset) / 8;
          repeat (gap) next_slot();
          offset += 8 * gap;
        end
      end
    endtask

    // Fragments at the limits of a frame of the longest length: a short one at offset 0, one
    // across 2^18, one of 16,383 bytes that ends in the frame's second last word, and one of
    // 8 bytes in its last word. On a burst line each fragment has a burst of its own, and every
    // second frame holds them all in one burst over the whole frame. Every frame is one ONU's,
    // and its first and last fragments are encrypted, so that a replayed frame meets the
    // high-water mark that the last word left.
    task limit_frame(longint unsigned count);
      int frame_length = env.frame_length[dir];
      int offsets[4] = '{0, 262136, frame_length - 16392, frame_length - 8};
      int lengths[4] = '{$urandom_range(300, 1), 64, 16383, 8};
      int onu = port % env.onus_used;
      bit whole = bursts && count % 2 == 1;
      if (whole) send(burst_mark(0, frame_length, onu));
      foreach (offsets[index]) begin
        int port_id = env.pick_pid(port, onu, index % 3 == 0 ? 0 : clear_percent, 0);
        if (!running || epoch != env.epoch) break;
        if (bursts && !whole) send(burst_mark(offsets[index], 8 * ((lengths[index] + 7) / 8), onu));
        fragment(port_id, offsets[index], lengths[index], count, key_index_for(port_id, count));
        if (index == 3 && epoch == env.epoch) limit_fragments++;
      end
    endtask

    // BURST ERRORS
    function int intended_class(int port_id, int offset, int length);
      shadow_entry_t entry;
      if (!frame_confirmed) return int'(ERR_FRAME);
      if (!window_open || offset < window_start || offset + length > window_end)
        return int'(ERR_BURST);
      if (!env.shadow[port].exists(port_id)) return int'(ERR_PORT_ID);
      entry = env.shadow[port][port_id];
      if (entry.bcast || entry.onu != window_owner) return int'(ERR_BURST);
      return int'(ERR_NONE);
    endfunction

    // The ONU build holds port IDs of ONU 0 only, so another owner is any other index.
    function int other_onu(int onu);
      int other;
      if (env.onus_used == 1) return 1 + $urandom_range(126);
      do other = env.pick_onu(port); while (other == onu);
      return other;
    endfunction

    // Whether a fragment of this class leaves the engine. Transmit drops every faulty one.
    function bit dropped(int cls);
      return cls != int'(ERR_NONE) && (transmit || env.policy[cls]);
    endfunction

    // A broadcast entry also holds an ONU field, and only a burst of that ONU tells the
    // broadcast rule apart from the other-ONU rule.
    function int broadcast_onu();
      for (int index = 0; index < env.pid_list[port].size(); index++) begin
        shadow_entry_t entry = env.shadow[port][env.pid_list[port][index]];
        if (entry.bcast) return entry.onu;
      end
      return -1;
    endfunction

    // Another ONU's port ID, mostly a broadcast one whose ONU field is the owner, and now and
    // then one missing from the classifier.
    function int foreign_pid(int onu);
      int others[$];
      int broadcast[$];
      if ($urandom_range(4) == 0) begin
        unknown_pids++;
        return env.unknown_pid(port);
      end
      for (int index = 0; index < env.pid_list[port].size(); index++) begin
        int port_id = env.pid_list[port][index];
        shadow_entry_t entry = env.shadow[port][port_id];
        if (entry.bcast && entry.onu == onu) broadcast.push_back(port_id);
        else if (entry.bcast || entry.onu != onu) others.push_back(port_id);
      end
      if (broadcast.size() > 0 && (others.size() == 0 || $urandom_range(3) != 0)) begin
        foreign_broadcast++;
        return broadcast[$urandom_range(broadcast.size() - 1)];
      end
      return others[$urandom_range(others.size() - 1)];
    endfunction

    function lve_packet burst_mark(int start, int length, int onu);
      lve_burst_mark_t burst = '0;
      burst.kind = MARK_BURST;
      burst.offset = OFFSET_W'(start);
      burst.length = OFFSET_W'(length);
      burst.onu = 7'(onu);
      return make_mark(burst);
    endfunction

    task send_burst_mark(int start, int length, int onu);
      send(burst_mark(start, length, onu));
      window_open = start >= good_end && start + length <= env.frame_length[1];
      if (window_open) begin
        window_start = start;
        window_end = start + length;
        window_owner = onu;
        good_end = window_end;
      end
    endtask

    // Returns the class the fragment was sent for.
    task burst_fragment(int port_id, int offset, int length, longint unsigned count,
                        output int cls);
      int key_index = 1;
      if (env.shadow[port].exists(port_id)) begin
        shadow_entry_t entry = env.shadow[port][port_id];
        int context_index = entry.bcast ? BCAST_CONTEXT : entry.onu;
        key_index = entry.encrypt ? rx_key_index(context_index, count) : 0;
      end
      cls = intended_class(port_id, offset, length);
      send(make_fragment(port_id, offset, length, count, key_index));
      frame_cursor = ((offset + length + 7) / 8) * 8;
      if (epoch != env.epoch) return;
      intended_frags[cls]++;
      if (dropped(cls)) intended_bytes[cls] += length;
      else intended_bytes[ERR_NONE] += length;
      if (cls == int'(ERR_BURST)) begin
        if (dropped(cls)) burst_dropped++;
        else burst_flagged++;
      end
    endtask

    // Up to four fragments of the owner from the window start or the cursor, whichever is
    // later, to the limit. The fragment at position foreign belongs to someone else. An owner
    // that the build does not hold gets the port IDs of ONU 0.
    task burst_fragments(int onu, int start, int limit, longint unsigned count, int foreign,
                         output int clean);
      int fragments = $urandom_range(4, 1);
      int sender = onu < env.onus_used ? onu : 0;
      clean = 0;
      if (frame_cursor < start) frame_cursor = ((start + 7) / 8) * 8;
      for (int index = 0; index < fragments && running && epoch == env.epoch; index++) begin
        int cls;
        int port_id = index == foreign ? foreign_pid(onu) :
                                         env.pick_pid(port, sender, clear_percent, 0);
        if (frame_cursor >= limit || port_id < 0) break;
        burst_fragment(port_id, frame_cursor, pick_length(limit - frame_cursor), count, cls);
        if (cls == int'(ERR_NONE)) clean++;
      end
    endtask

    // Bursts from the start of the frame, with a burst fault in burst_fault_percent of them.
    // In the unconfirmed first frame every fragment must end in class frame. A truncated
    // burst is always followed by another ONU's clean burst from the cut point, and an
    // overlapping one by a clean burst from the end of the last good window, which lies
    // inside the bad one.
    task burst_frame(longint unsigned count, longint unsigned frame_end);
      int frame_length = env.frame_length[1];
      int cut_owner = -1;
      bit after_overlap = 1'b0;
      bit none_open = $urandom_range(99) < burst_fault_percent / 3;
      frame_confirmed = count != env.frame_base[port];
      window_open = 1'b0;
      good_end = 0;
      frame_cursor = 0;

      // NO BURST OPEN
      if (frame_confirmed && none_open_frames > 0) begin
        none_open = 1'b1;
        none_open_frames--;
      end
      if (none_open) begin
        int cls;
        int port_id = env.pick_pid(port, env.pick_onu(port), clear_percent, 0);
        burst_fragment(port_id, 0, pick_length(max_window), count, cls);
        burst_kinds[BURST_NONE_OPEN]++;
      end

      while (running && epoch == env.epoch && frame_cursor + 64 < frame_length) begin
        burst_e kind = BURST_CLEAN;
        int onu = env.pick_onu(port);
        int start = good_end;
        int window;
        int first;
        int limit;
        int clean;

        // After a cut the ONU build's next burst is its own next grant.
        if (cut_owner >= 0) begin
          if (onu == cut_owner && env.onus_used > 1) onu = other_onu(cut_owner);
        end else if (!after_overlap && $urandom_range(99) < burst_fault_percent) begin
          kind = burst_e'($urandom_range(BURST_PAST_FRAME, BURST_EARLY));
          if (kind == BURST_OVERLAP && good_end == 0) kind = BURST_CLEAN;
          if (kind == BURST_FOREIGN && env.onus_used == 1) foreign_bursts++;
          if (kind == BURST_FOREIGN && env.onus_used == 1 && foreign_bursts % 2 == 1) begin
            onu = other_onu(0);
            other_owner_bursts++;
          end else if (kind == BURST_FOREIGN && broadcast_onu() >= 0 && $urandom_range(1))
            onu = broadcast_onu();
        end

        // WINDOW
        case (kind)
          BURST_EARLY:
            start = (frame_cursor > good_end ? frame_cursor : good_end) + $urandom_range(40, 1);
          BURST_OVERLAP: start = good_end - $urandom_range(good_end < 200 ? good_end : 200, 1);
          BURST_PAST_FRAME: start = frame_cursor > good_end ? frame_cursor : good_end;
          default:
            if (cut_owner < 0 && !after_overlap && $urandom_range(2) == 0)
              start += $urandom_range(20);
        endcase
        first = ((start + 7) / 8) * 8;
        if (first < frame_cursor) first = frame_cursor;
        window = first - start + $urandom_range(max_window, 64);
        if (kind == BURST_TRUNCATED || kind == BURST_LATE) begin
          if (start + window > frame_length - 64) window = frame_length - 64 - start;
        end else if (kind == BURST_PAST_FRAME) begin
          window = frame_length - start + $urandom_range(200, 1);
        end else if (start + window > frame_length) begin
          window = frame_length - start;
        end
        limit = start + window < frame_length ? start + window : frame_length;
        if (first + (kind == BURST_EARLY ? 48 : 16) > limit) break;
        if (fragments_per_frame == 0 && lve_log::now() + (window / 8 + 16) * 4 >= frame_end) break;
        if (burst_gap_max > 0) wait_cycle(lve_log::now() + $urandom_range(burst_gap_max));
        send_burst_mark(start, window, onu);
        burst_kinds[kind]++;

        // FRAGMENTS
        case (kind)
          BURST_EARLY: begin
            int cls;
            burst_fragment(env.pick_pid(port, onu, clear_percent, 0), frame_cursor,
                           $urandom_range(start - frame_cursor + 16, 1), count, cls);
            burst_fragments(onu, start, limit, count, -1, clean);
          end
          BURST_LATE: begin
            int cls;
            int offset;
            int port_id = env.pick_pid(port, onu, clear_percent, 0);
            if ($urandom_range(3) == 0) begin
              port_id = env.unknown_pid(port);
              unknown_pids++;
            end
            burst_fragments(onu, start, limit, count, -1, clean);
            offset = ((limit + 7) / 8) * 8;
            if (offset < frame_cursor) offset = frame_cursor;
            burst_fragment(port_id, offset, pick_length(frame_length - offset), count, cls);
          end
          BURST_TRUNCATED: begin
            int cls;
            int overrun = $urandom_range(3) == 0 ? 1 : $urandom_range(64, 1);
            burst_fragments(onu, start, limit - 8, count, -1, clean);
            burst_fragment(env.pick_pid(port, onu, clear_percent, 0), frame_cursor,
                           limit - frame_cursor + overrun, count, cls);
          end
          BURST_FOREIGN:
            burst_fragments(onu, start, limit, count, onu < env.onus_used ? 0 : -1, clean);
          default: burst_fragments(onu, start, limit, count, -1, clean);
        endcase

        if (cut_owner >= 0 && clean > 0) cut_then_other++;
        if (after_overlap && clean > 0) reopened++;
        cut_owner = kind == BURST_TRUNCATED ? onu : -1;
        after_overlap = kind == BURST_OVERLAP;
      end
    endtask

    task run();
      running = 1'b1;
      busy = 1'b1;
      epoch = env.epoch;
      frame_count = env.frame_base[port];
      next_frame = lve_log::now() + 4;
      clear_bus();
      while (running && epoch == env.epoch) begin
        longint unsigned count = frame_count;
        longint unsigned frame_end;
        if (!back_to_back || pace != PACE_LINE) wait_cycle(next_frame);
        while (hold && running && epoch == env.epoch) @(posedge vif.clk);
        if (!running || epoch != env.epoch) break;
        next_frame = lve_log::now() + env.frame_cycles;
        frame_end = next_frame;
        if (take_fault(FAULT_RESTART)) begin
          count = frame_count - 3;
          env.faults_injected++;
        end
        frame_count = count + 1;
        frame_start(count);
        if (limit_frames) limit_frame(count);
        else if (back_to_back && pace == PACE_LINE) line_frame(count);
        else if (!bursts) plain_frame(count, frame_end);
        else if (burst_fault_percent > 0) burst_frame(count, frame_end);
        else us_frame(count, frame_end);
      end

      // After a reset the bus may already carry the next epoch's beat.
      if (epoch == env.epoch) clear_bus();
      busy = 1'b0;
    endtask
  endclass

  // COVERAGE
  // Outcome and key index are coded as one value with the role on top, because binsof is
  // ignored in Verilator and an unreachable pair of a cross could not be left out. Outcomes
  // follow transmit and receive, and the framing points add the line's burst marks.
  class lve_coverage;
    localparam int PASSED = 0;
    localparam int DROPPED = 1;
    localparam int FLAGGED = 2;
    localparam int CUT = 3;
    localparam int RX = 64;  // outcome: {receive, outcome[1:0], class[3:0]}

    localparam int FRAMING_PASSED = 0;
    localparam int FRAMING_BURST_ERROR = 1;
    localparam int FRAMING_OTHER_ERROR = 2;

    localparam int BURST_HELD = 0;          // transmit output held inside a burst
    localparam int BURST_AFTER_GAP = 1;     // burst mark after 64 idle cycles
    localparam int BURST_SECOND = 2;        // another burst in the same frame
    localparam int BURST_OTHER_OWNER = 3;   // burst mark of another ONU
    localparam int BURST_BROADCAST = 4;     // broadcast port ID inside a burst
    localparam int BURST_MARK_STRETCH = 5;  // burst mark two cycles after a one-beat fragment

    int              tx_dir;
    longint unsigned bursts_in_frame[PD_COUNT];
    longint unsigned last_beat[PD_COUNT];
    longint unsigned last_fragment_end[PD_COUNT];

    localparam int MARK_CONFIRMED = 0;
    localparam int MARK_UNCONFIRMED = 1;
    localparam int MARK_SKIP_CONFIRMED = 2;

    longint unsigned mark_count[PD_COUNT];
    bit              skip_open[PD_COUNT];
    int              held_cycles[MAX_PORTS];
    bit              in_packet[PD_COUNT];

    covergroup outcome_cg with function sample(int code);
      option.per_instance = 1;
      outcome: coverpoint code {
        bins tx_passed = {PASSED << 4};
        bins tx_dropped_header = {DROPPED << 4 | 1};
        bins tx_dropped_descriptor = {DROPPED << 4 | 2};
        bins tx_dropped_frame = {DROPPED << 4 | 3};
        bins tx_dropped_burst = {DROPPED << 4 | 4};
        bins tx_dropped_port_id = {DROPPED << 4 | 5};
        bins tx_dropped_key = {DROPPED << 4 | 6};
        bins tx_dropped_reuse = {DROPPED << 4 | 7};
        bins tx_cut_length = {CUT << 4 | 8};
        bins rx_passed = {RX | PASSED << 4};
        bins rx_flagged_header = {RX | FLAGGED << 4 | 1};
        bins rx_flagged_descriptor = {RX | FLAGGED << 4 | 2};
        bins rx_flagged_frame = {RX | FLAGGED << 4 | 3};
        bins rx_flagged_burst = {RX | FLAGGED << 4 | 4};
        bins rx_flagged_port_id = {RX | FLAGGED << 4 | 5};
        bins rx_flagged_key = {RX | FLAGGED << 4 | 6};
        bins rx_flagged_reuse = {RX | FLAGGED << 4 | 7};
        bins rx_dropped_header = {RX | DROPPED << 4 | 1};
        bins rx_dropped_descriptor = {RX | DROPPED << 4 | 2};
        bins rx_dropped_frame = {RX | DROPPED << 4 | 3};
        bins rx_dropped_burst = {RX | DROPPED << 4 | 4};
        bins rx_dropped_port_id = {RX | DROPPED << 4 | 5};
        bins rx_dropped_key = {RX | DROPPED << 4 | 6};
        bins rx_dropped_reuse = {RX | DROPPED << 4 | 7};
        bins rx_cut_length = {RX | CUT << 4 | 8};
        bins rx_dropped_contract = {RX | DROPPED << 4 | 9};
        bins rx_cut_contract = {RX | CUT << 4 | 9};
        bins rx_dropped_init = {RX | DROPPED << 4 | 11};
        // Transmit drops instead of flagging, and its TREADY keeps out the contract and init
        // classes. Class deadline has no bin, because the scoreboard fails on it while the rate
        // contract holds.
        ignore_bins tx_flagged = {[FLAGGED << 4 : (FLAGGED << 4) + 15]};
        ignore_bins tx_contract_init = {DROPPED << 4 | 9, CUT << 4 | 9, DROPPED << 4 | 11};
      }
    endgroup

    // Role and line framing of every fragment outcome: {receive, bursts, outcome[1:0]}
    covergroup framing_cg with function sample(int code);
      option.per_instance = 1;
      framing: coverpoint code {
        bins tx_frames_passed = {0};
        bins tx_frames_error = {2};
        bins tx_bursts_passed = {4};
        bins tx_bursts_burst_error = {5};
        bins tx_bursts_error = {6};
        bins rx_frames_passed = {8};
        bins rx_frames_error = {10};
        bins rx_bursts_passed = {12};
        bins rx_bursts_burst_error = {13};
        bins rx_bursts_error = {14};
        ignore_bins frames_burst_error = {1, 9};  // DS has no burst check
      }
    endgroup

    // Events of a transmit direction with bursts
    covergroup tx_burst_cg with function sample(int code);
      option.per_instance = 1;
      tx_burst: coverpoint code {
        bins held = {BURST_HELD};
        bins after_gap = {BURST_AFTER_GAP};
        bins second_in_frame = {BURST_SECOND};
        bins other_owner = {BURST_OTHER_OWNER};
        bins broadcast = {BURST_BROADCAST};
        bins mark_stretch = {BURST_MARK_STRETCH};
      }
    endgroup

    // Fragments of a receive direction without bursts that carry another ONU's port ID
    covergroup rx_frames_cg with function sample(int outcome);
      option.per_instance = 1;
      foreign: coverpoint outcome {
        bins flagged = {FLAGGED};
        bins dropped = {DROPPED};
      }
    endgroup

    // length of zero is a descriptor fault and has no bucket
    covergroup length_cg with function sample(int dir, int length);
      option.per_instance = 1;
      direction: coverpoint dir {
        bins ds = {0};
        bins us = {1};
      }
      bytes: coverpoint length {
        bins up_to_8 = {[1:8]};
        bins up_to_16 = {[9:16]};
        bins up_to_64 = {[17:64]};
        bins up_to_1024 = {[65:1024]};
        bins over_1024 = {[1025:16383]};
      }
      direction_bytes: cross direction, bytes;
    endgroup

    covergroup key_index_cg with function sample(int code);
      option.per_instance = 1;
      key_index: coverpoint code {
        bins tx_clear = {0};
        bins tx_slot_a = {1};
        bins tx_slot_b = {2};
        bins rx_index[] = {[4:7]};
        ignore_bins tx_reserved = {3};  // transmit uses slot A or B
      }
    endgroup

    covergroup switch_cg with function sample(int dir, bit bcast);
      option.per_instance = 1;
      direction: coverpoint dir {
        bins ds = {0};
        bins us = {1};
      }
      context_kind: coverpoint bcast {
        bins unicast = {0};
        bins broadcast = {1};
      }
      direction_kind: cross direction, context_kind;
    endgroup

    covergroup result_cg with function sample(int result);
      option.per_instance = 1;
      result: coverpoint result {
        bins ok = {0};
        bins full = {1};
        bins duplicate = {2};
        bins missing = {3};
        bins in_use = {4};
        bins pending = {5};
        bins key_grace = {6};
        bins past = {8};
        bins active = {9};
        bins empty = {10};
        bins stale = {11};
        bins half = {12};
        bins switch_grace = {13};
        bins bad_argument = {14};
        bins no_session = {15};
        bins session_uncorrectable = {16};
        bins mic_mismatch = {17};
        bins aborted = {18};  // from MC_RESULT, because CMD_STATUS then shows the zeroize
        bins not_seeded = {19};
        ignore_bins zeroizing = {7};  // zeroize stays busy until its sweep ends
      }
    endgroup

    covergroup hold_cg with function sample(int cycles);
      option.per_instance = 1;
      hold: coverpoint cycles {
        bins none = {0};
        bins short_run = {[1:7]};
        bins medium_run = {[8:63]};
        bins long_run = {[64:$]};
      }
    endgroup

    covergroup mark_cg with function sample(int dir, int kind);
      option.per_instance = 1;
      direction: coverpoint dir {
        bins ds = {0};
        bins us = {1};
      }
      mark_kind: coverpoint kind {
        bins confirmed = {MARK_CONFIRMED};
        bins unconfirmed = {MARK_UNCONFIRMED};
        bins skip_confirmed = {MARK_SKIP_CONFIRMED};
      }
      direction_kind: cross direction, mark_kind;
    endgroup

    // KEY STORE PROTECTION
    // Flips are coded as 4 x count + halves, with bit h of halves set for a flip in half h.
    localparam int ECC_BACKDOOR = 0;
    localparam int ECC_INJECTED = 1;

    localparam int CASE_INJECT_NOTHING = 0;      // every enabled position above 143
    localparam int CASE_INJECT_SAME = 1;         // two equal positions flip one bit
    localparam int CASE_INJECT_REFUSED = 2;      // a refused load leaves the port armed
    localparam int CASE_ZEROIZE_ARMED = 3;
    localparam int CASE_ZEROIZE_ERRORS = 4;      // rows with errors when the sweep starts
    localparam int CASE_INVALID_ROW = 5;         // flips in a slot that is not valid
    localparam int CASE_POISONED_ACTIVE = 6;
    localparam int CASE_POISONED_TARGET = 7;
    localparam int CASE_POISONED_IDLE = 8;
    localparam int CASE_POISONED_BROADCAST = 9;
    localparam int CASE_LOAD_IN_USE = 10;        // load into a poisoned active slot
    localparam int CASE_LOAD_TARGET = 11;        // load into a poisoned untaken target
    localparam int CASE_ANNOUNCE_EMPTY = 12;     // announcement onto a poisoned slot
    localparam int CASE_REPAIR_RACE = 13;        // load right behind a corrected read of its row

    // ECC_LAST as read, kind 2 x source + uncorrectable
    covergroup ecc_event_cg with function sample(int kind, int halves, bit bcast);
      option.per_instance = 1;
      kind_cp: coverpoint kind {
        bins fragment_corrected = {0};
        bins fragment_uncorrectable = {1};
        bins scrub_corrected = {2};
        bins scrub_uncorrectable = {3};
        // A repair counts its own read only when that read is uncorrectable. Only a flip
        // between the read that asked for the repair and the repair itself makes it so.
        ignore_bins repair_corrected = {4};
        ignore_bins repair_uncorrectable = {5};
      }
      halves_cp: coverpoint halves {
        bins half_0 = {1};
        bins half_1 = {2};
        bins both = {3};
      }
      row_kind: coverpoint bcast {
        bins unicast = {0};
        bins broadcast = {1};
      }
    endgroup

    covergroup ecc_flip_cg with function sample(int method, int flips, int count, int halves,
                                                bit bcast);
      option.per_instance = 1;
      method_cp: coverpoint method {
        bins backdoor = {ECC_BACKDOOR};
        bins injected = {ECC_INJECTED};
      }
      flips_cp: coverpoint flips {
        bins one_half_0 = {5};
        bins one_half_1 = {6};
        bins two_half_0 = {9};
        bins two_half_1 = {10};
        bins two_split = {11};
      }
      count_cp: coverpoint count {
        bins one = {1};
        bins two = {2};
      }
      halves_cp: coverpoint halves {
        bins half_0 = {1};
        bins half_1 = {2};
        bins both = {3};
      }
      row_kind: coverpoint bcast {
        bins unicast = {0};
        bins broadcast = {1};
      }
      method_flips: cross method_cp, flips_cp;
      method_row: cross method_cp, row_kind;
      count_row: cross count_cp, row_kind;
      halves_row: cross halves_cp, row_kind;
    endgroup

    covergroup ecc_case_cg with function sample(int code);
      option.per_instance = 1;
      case_kind: coverpoint code {
        bins inject_nothing = {CASE_INJECT_NOTHING};
        bins inject_same = {CASE_INJECT_SAME};
        bins inject_refused = {CASE_INJECT_REFUSED};
        bins zeroize_armed = {CASE_ZEROIZE_ARMED};
        bins zeroize_errors = {CASE_ZEROIZE_ERRORS};
        bins invalid_row = {CASE_INVALID_ROW};
        bins poisoned_active = {CASE_POISONED_ACTIVE};
        bins poisoned_target = {CASE_POISONED_TARGET};
        bins poisoned_idle = {CASE_POISONED_IDLE};
        bins poisoned_broadcast = {CASE_POISONED_BROADCAST};
        bins load_in_use = {CASE_LOAD_IN_USE};
        bins load_target = {CASE_LOAD_TARGET};
        bins announce_empty = {CASE_ANNOUNCE_EMPTY};
        bins repair_race = {CASE_REPAIR_RACE};
      }
    endgroup

    // KEY DERIVATION AND MESSAGE INTEGRITY
    // Results are coded as 32 x opcode + result and MIC formats as 2 x MIC length + direction.
    // An argument that the command does not take is given as -1 and falls in no bin.
    localparam int ACCESS_ARGUMENT_READ = 0;     // non-secure read of an argument register
    localparam int ACCESS_ARGUMENT_WRITE = 1;    // non-secure write of an argument register
    localparam int ACCESS_BUFFER_BUSY = 12;      // buffer access during a message command
    localparam int ACCESS_BUFFER_CLEARING = 13;  // buffer access while reset clears it
    localparam int ACCESS_MIC_BUSY = 14;         // MIC0 or MIC1 write during a message command
    localparam int ACCESS_KEYS_KEY_LOAD = 15;    // key load with a key register not written
    localparam int ACCESS_KEYS_SK_LOAD = 16;     // session-key load with a key register not written
    localparam int ACCESS_ZEROIZE_ABORT = 17;    // zeroize accepted during a message command

    covergroup mc_command_cg with function sample(int opcode, int length, int format, int outcome);
      option.per_instance = 1;
      opcode_cp: coverpoint opcode {
        bins session_load = {8};
        bins derive = {9};
        bins mic_generate = {10};
        bins mic_check = {11};
      }
      length_cp: coverpoint length {
        bins empty = {0};
        bins part_block = {[1:15]};
        bins one_block = {16};
        bins under_three_blocks = {[17:47]};
        bins three_blocks = {48};
        bins longer = {[49:2046]};
        bins one_short = {2047};
        bins whole_buffer = {2048};
      }
      format_cp: coverpoint format {
        bins ds_mic_4 = {0};
        bins us_mic_4 = {1};
        bins ds_mic_8 = {2};
        bins us_mic_8 = {3};
      }
      // The bins are given as numbers, because an expression in them stops Verilator.
      result_cp: coverpoint outcome {
        bins load_ok = {256};
        bins load_bad_argument = {270};
        bins derive_ok = {288};
        bins derive_no_session = {303};
        bins derive_uncorrectable = {304};
        bins derive_in_use = {292};
        bins derive_pending = {293};
        bins derive_grace = {294};
        bins derive_bad_argument = {302};
        bins generate_ok = {320};
        bins generate_aborted = {338};
        bins check_ok = {352};
        bins check_mismatch = {369};
        bins check_aborted = {370};
      }
    endgroup

    // SK_LAST as read, kind 2 x source + uncorrectable
    covergroup mc_sk_event_cg with function sample(int kind, int halves);
      option.per_instance = 1;
      kind_cp: coverpoint kind {
        bins command_corrected = {0};
        bins command_poisoned = {1};
        bins scrub_corrected = {2};
        bins scrub_poisoned = {3};
      }
      halves_cp: coverpoint halves {
        bins half_0 = {1};
        bins half_1 = {2};
        bins both = {3};
      }
      kind_halves: cross kind_cp, halves_cp;
    endgroup

    // SEEDING
    localparam int SEED_NOT_SEEDED = 0;        // STATUS[5] read clear in a masked build
    localparam int SEED_WARMING = 1;           // STATUS[5] read clear after a first take
    localparam int SEED_SEEDED = 2;            // STATUS[5] seen rising
    localparam int SEED_RESEEDED = 3;          // a take while seeded
    localparam int SEED_RESEED_WARMING = 4;    // a take while the last one warms up
    localparam int SEED_PARTIAL = 5;           // SEED3 refused for a word not written
    localparam int SEED_PROT = 6;              // SEED write refused for its PPROT
    localparam int SEED_UNMAPPED = 7;          // SEED access of an unmasked build
    localparam int SEED_KEY_LOAD_REFUSED = 8;  // key load ended with not seeded
    localparam int SEED_SK_LOAD_REFUSED = 9;   // session-key load ended with not seeded
    localparam int SEED_DERIVE_REFUSED = 10;   // derive ended with not seeded

    covergroup seed_cg with function sample(int code);
      option.per_instance = 1;
      seed_cp: coverpoint code {
        bins not_seeded = {SEED_NOT_SEEDED};
        bins warming = {SEED_WARMING};
        bins seeded = {SEED_SEEDED};
        bins reseeded = {SEED_RESEEDED};
        bins reseed_warming = {SEED_RESEED_WARMING};
        bins refused_partial = {SEED_PARTIAL};
        bins refused_prot = {SEED_PROT};
        bins unmapped = {SEED_UNMAPPED};
        bins key_load_refused = {SEED_KEY_LOAD_REFUSED};
        bins sk_load_refused = {SEED_SK_LOAD_REFUSED};
        bins derive_refused = {SEED_DERIVE_REFUSED};
      }
    endgroup

    covergroup mc_access_cg with function sample(int code);
      option.per_instance = 1;
      access_cp: coverpoint code {
        bins argument_read = {ACCESS_ARGUMENT_READ};
        bins argument_write = {ACCESS_ARGUMENT_WRITE};
        bins refused_opcode[] = {[5:11]};  // non-secure CMD write
        bins buffer_busy = {ACCESS_BUFFER_BUSY};
        bins buffer_clearing = {ACCESS_BUFFER_CLEARING};
        bins mic_busy = {ACCESS_MIC_BUSY};
        bins keys_key_load = {ACCESS_KEYS_KEY_LOAD};
        bins keys_session_load = {ACCESS_KEYS_SK_LOAD};
        bins zeroize_abort = {ACCESS_ZEROIZE_ABORT};
      }
    endgroup

    function new();
      seed_cg = new();
      mc_command_cg = new();
      mc_sk_event_cg = new();
      mc_access_cg = new();
      outcome_cg = new();
      length_cg = new();
      key_index_cg = new();
      switch_cg = new();
      result_cg = new();
      hold_cg = new();
      mark_cg = new();
      framing_cg = new();
      tx_burst_cg = new();
      rx_frames_cg = new();
      ecc_event_cg = new();
      ecc_flip_cg = new();
      ecc_case_cg = new();
    endfunction

    function void ecc_flips(int method, logic [ECC_CODE_W-1:0] mask, bit bcast);
      int count = 0;
      int halves = 0;
      for (int position = 0; position < ECC_CODE_W; position++) begin
        if (mask[position]) begin
          count++;
          halves |= 1 << (position % 2);
        end
      end
      if (count == 0 || count > 2) return;
      ecc_flip_cg.sample(method, 4 * count + halves, count, halves, bcast);
    endfunction

    function void ecc_last(int word);
      ecc_event_cg.sample(2 * lve_reg_ecc_last_source(word) + lve_reg_ecc_last_uncorrectable(word),
                          lve_reg_ecc_last_halves(word),
                          lve_reg_ecc_last_row(word) >= int'(ECC_BCAST_ROW));
    endfunction

    function void ecc_case(int code);
      ecc_case_cg.sample(code);
    endfunction

    // A command of opcodes 8 to 11. Length and format count only for the message commands.
    function void mc_command(int opcode, int length, int format, int result);
      bit message = opcode == 10 || opcode == 11;
      mc_command_cg.sample(opcode, message ? length : -1, message ? format : -1,
                           32 * opcode + result);
    endfunction

    function void sk_last(int word);
      mc_sk_event_cg.sample(2 * ((word >> 13) & 1) + ((word >> 12) & 1), (word >> 10) & 3);
    endfunction

    function void not_seeded(int opcode);
      case (opcode)
        5: seed_cg.sample(SEED_KEY_LOAD_REFUSED);
        8: seed_cg.sample(SEED_SK_LOAD_REFUSED);
        9: seed_cg.sample(SEED_DERIVE_REFUSED);
        default: ;
      endcase
    endfunction

    function void flush();
      foreach (skip_open[pd]) skip_open[pd] = 1'b0;
      foreach (in_packet[pd]) in_packet[pd] = 1'b0;
      foreach (held_cycles[port]) held_cycles[port] = 0;
      foreach (bursts_in_frame[pd]) bursts_in_frame[pd] = 0;
    endfunction

    function void outcome(int dir, int kind, int cls);
      bit rx = dir != tx_dir;
      int framing = cls == 0 ? FRAMING_PASSED :
                    cls == int'(ERR_BURST) ? FRAMING_BURST_ERROR : FRAMING_OTHER_ERROR;
      outcome_cg.sample((rx ? RX : 0) | kind << 4 | (cls & 15));
      framing_cg.sample(8 * int'(rx) + 4 * int'(dir == 1) + framing);
    endfunction

    // Input packets of a transmit direction with bursts, and foreign port IDs at a receive
    // direction without them.
    function void input_beat(int dir, int pd, bit start, bit mark, logic [63:0] user,
                             bit foreign, bit bcast, int flags, longint unsigned cycle);
      if (!start) begin
        last_beat[pd] = cycle;
        return;
      end
      if (dir == tx_dir && dir == 1) begin
        if (mark && user[63]) begin
          if (cycle > last_beat[pd] + 64) tx_burst_cg.sample(BURST_AFTER_GAP);
          if (bursts_in_frame[pd] > 0) tx_burst_cg.sample(BURST_SECOND);
          if (user[44:38] != 0) tx_burst_cg.sample(BURST_OTHER_OWNER);
          if (cycle == last_fragment_end[pd] + 2) tx_burst_cg.sample(BURST_MARK_STRETCH);
          bursts_in_frame[pd]++;
        end else if (mark) begin
          bursts_in_frame[pd] = 0;
        end else if (bcast) begin
          tx_burst_cg.sample(BURST_BROADCAST);
        end
        if (!mark && user[29:16] <= 8) last_fragment_end[pd] = cycle;
      end
      if (dir != tx_dir && dir == 0 && foreign && !mark)
        rx_frames_cg.sample(flags & BEAT_DROPPED ? DROPPED : FLAGGED);
      last_beat[pd] = cycle;
    endfunction

    // A model fragment is dropped, passed or flagged by its decision, and cut when its class
    // comes from a fault found after its first beat.
    function void fragment_end(int dir, int flags);
      int cls = (flags >> 8) & 15;
      if (flags & BEAT_DROPPED) outcome(dir, DROPPED, cls);
      else if (cls == 0) outcome(dir, PASSED, cls);
      else if (cls >= 8) outcome(dir, CUT, cls);
      else outcome(dir, FLAGGED, cls);
    endfunction

    function void output_fragment(int dir, logic [63:0] user);
      lve_desc_t desc = user;
      key_index_cg.sample(4 * int'(dir != tx_dir) + int'(desc.key_index));
    endfunction

    function bit [1:0] taken(int port, int context_index);
      int ds_active, us_active, record, target, ds_taken, us_taken;
      longint unsigned frame, window_end;
      void'(lve_model_context(port, context_index, ds_active, us_active, record, target, ds_taken,
                              us_taken, frame, window_end));
      return record ? {1'(us_taken), 1'(ds_taken)} : 2'b00;
    endfunction

    // A take is a taken bit that rises across one fragment decision or one command.
    function void switches(int port, int context_index, bit [1:0] earlier);
      bit [1:0] later = taken(port, context_index);
      for (int dir = 0; dir < 2; dir++)
        if (later[dir] && !earlier[dir]) switch_cg.sample(dir, context_index == BCAST_CONTEXT);
    endfunction

    function void tx_beat(int port, int dir, bit valid, bit ready);
      if (!valid) return;
      if (!ready && dir == 1) tx_burst_cg.sample(BURST_HELD);
      if (ready) begin
        hold_cg.sample(held_cycles[port]);
        held_cycles[port] = 0;
      end else begin
        held_cycles[port]++;
      end
    endfunction

    // The frame tracker's answer is read back from the model's confirmed count.
    function void frame_mark(int port, int dir, longint unsigned count, bit was_valid,
                             longint unsigned was);
      int pd = 2 * port + dir;
      longint unsigned now;
      bit at_count = lve_model_confirmed(port, dir, now) && now == count;
      bit confirmed = at_count && !(was_valid && was == count);
      mark_cg.sample(dir, confirmed ? MARK_CONFIRMED : MARK_UNCONFIRMED);
      mark_count[pd] = count;
      skip_open[pd] = !at_count;
    endfunction

    function void fragment_start(int port, int dir);
      int pd = 2 * port + dir;
      longint unsigned now;
      if (!skip_open[pd]) return;
      if (lve_model_confirmed(port, dir, now) && now == mark_count[pd]) begin
        mark_cg.sample(dir, MARK_SKIP_CONFIRMED);
        skip_open[pd] = 1'b0;
      end
    endfunction
  endclass

  // SCOREBOARD
  class lve_scoreboard;
    lve_env               env;
    virtual lve_stream_if ds_in;
    virtual lve_stream_if ds_out;
    virtual lve_stream_if us_in;
    virtual lve_stream_if us_out;
    virtual lve_tb_ctl_if ctl;

    expected_t            expected[PD_COUNT][$];  // on transmit, the delay line

    // Transmit output path: read stage, output register, and the beats that left either side
    // unmatched
    bit                   read_full[PD_COUNT];
    expected_t            read_item[PD_COUNT];
    bit                   out_full[PD_COUNT];
    expected_t            out_item[PD_COUNT];
    expected_t            departed[PD_COUNT][$];
    observed_t            seen[PD_COUNT][$];
    longint unsigned      input_bytes[PD_COUNT];
    longint unsigned      input_beats[PD_COUNT];
    longint unsigned      output_beats[PD_COUNT];
    longint unsigned      dropped_beats[PD_COUNT];
    bit                   held[PD_COUNT];
    logic [DATA_W-1:0]    held_data[PD_COUNT];
    logic [63:0]          held_user[PD_COUNT];
    logic [KEEP_W-1:0]    held_keep[PD_COUNT];
    bit                   held_last[PD_COUNT];
    int                   in_beat[PD_COUNT];
    bit                   in_encrypt[PD_COUNT];
    bit                   in_probe[PD_COUNT];
    fault_e               in_after[PD_COUNT];
    int                   out_equal_bytes[PD_COUNT];
    int                   out_bytes[PD_COUNT];
    bit                   out_bad[PD_COUNT];
    int                   high_edges;

    longint unsigned      latency_min = '1;
    longint unsigned      latency_max;
    longint unsigned      latency_beats;
    longint unsigned      latency_dir_beats[2];  // unheld beats by line direction
    longint unsigned      held_beats;
    bit [64:0]            keystream_blocks[longint unsigned];  // first half to {paired, second half}
    bit                   keystream_spill[bit [127:0]];  // blocks whose first half came before
    bit                   keystream_open[PD_COUNT];
    bit [63:0]            keystream_first[PD_COUNT];
    int                   keystream_beat[PD_COUNT];
    string                keystream_where[PD_COUNT];
    longint unsigned      keystream_recorded;
    int                   probes_recovered;
    int                   probes_missed;
    bit                   campaign;  // recovery misses are counted, not failed
    int                   trace_pd = -1;
    virtual lve_apb_if    apb;
    longint unsigned      frames_out[PD_COUNT];
    bit                   in_lost[PD_COUNT];
    int                   lost_frame_errors;  // fragments of a frame with a lost mark, by class
    int                   lost_descriptor_errors;

    // A port-direction that breaks the rate contract: its beats may be dropped or cut.
    bit                   loose[PD_COUNT];
    int                   loose_state[PD_COUNT];  // 0 passing, 1 dropped, 2 cut
    longint unsigned      loose_passed[PD_COUNT];
    longint unsigned      loose_contract[PD_COUNT];
    longint unsigned      loose_bytes_out[PD_COUNT];
    int                   loose_kept[PD_COUNT];  // class a cut fragment keeps from its decision
    longint unsigned      loose_kept_bytes[PD_COUNT][16];

    // LINE METER
    // While metering is set, input beats are counted from each port-direction's second frame
    // mark on, so that the unconfirmed first frame is left out.
    bit                   metering;
    int                   frame_marks_in[PD_COUNT];
    longint unsigned      meter_from[PD_COUNT];   // cycle of the second frame mark
    longint unsigned      meter_beats[PD_COUNT];
    longint unsigned      meter_fragments[PD_COUNT];
    longint unsigned      meter_crypt[PD_COUNT];  // beats the model encrypts or decrypts
    longint unsigned      meter_marks[PD_COUNT];
    longint unsigned      meter_last[PD_COUNT];   // cycle of the last metered beat
    longint unsigned      meter_line[PD_COUNT];   // line bytes in, marks and headers included
    longint unsigned      meter_out_from[PD_COUNT];
    longint unsigned      meter_out_last[PD_COUNT];
    longint unsigned      meter_out_line[PD_COUNT];  // line bytes out
    longint unsigned      dropped_by_class[PD_COUNT][16];
    longint unsigned      ready_low[MAX_PORTS];   // transmit input TREADY low
    longint unsigned      ready_stalls[MAX_PORTS];  // transmit input TVALID with TREADY low
    longint unsigned      rx_ready_low;  // receive input TREADY low out of reset
    bit                   unwatched[MAX_PORTS];  // ports whose streams a test checks itself

    function new(lve_env env);
      this.env = env;
    endfunction

    function void flush();
      for (int pd = 0; pd < PD_COUNT; pd++) begin
        expected[pd].delete();
        input_bytes[pd] = 0;
        input_beats[pd] = 0;
        output_beats[pd] = 0;
        dropped_beats[pd] = 0;
        read_full[pd] = 0;
        out_full[pd] = 0;
        departed[pd].delete();
        seen[pd].delete();
        held[pd] = 0;
        in_beat[pd] = 0;
        out_equal_bytes[pd] = 0;
        out_bytes[pd] = 0;
        out_bad[pd] = 0;
        loose_state[pd] = 0;
        loose_passed[pd] = 0;
        loose_contract[pd] = 0;
        loose_bytes_out[pd] = 0;
        loose_kept[pd] = 0;
        foreach (loose_kept_bytes[pd][cls]) loose_kept_bytes[pd][cls] = 0;
        frame_marks_in[pd] = 0;
        meter_from[pd] = 0;
        meter_beats[pd] = 0;
        meter_fragments[pd] = 0;
        meter_crypt[pd] = 0;
        meter_marks[pd] = 0;
        meter_last[pd] = 0;
        meter_line[pd] = 0;
        meter_out_from[pd] = 0;
        meter_out_last[pd] = 0;
        meter_out_line[pd] = 0;
        foreach (dropped_by_class[pd][cls]) dropped_by_class[pd][cls] = 0;
      end
      for (int port = 0; port < MAX_PORTS; port++) begin
        ready_low[port] = 0;
        ready_stalls[port] = 0;
      end
    endfunction

    function string line_name(int dir);
      return dir ? "US" : "DS";
    endfunction

    function int left(int pd);
      return expected[pd].size() + int'(read_full[pd]) + int'(out_full[pd]) + departed[pd].size() +
             seen[pd].size();
    endfunction

    function int pending();
      int total = 0;
      for (int pd = 0; pd < PD_COUNT; pd++) total += left(pd);
      return total;
    endfunction

    function void miss(string what, string expected, string seen);
      probes_missed++;
      if (campaign) lve_log::note($sformatf("recovery miss, %s: expected %s, seen %s", what, expected, seen));
      else lve_log::fail(what, expected, seen);
    endfunction

    // Nothing may pass while the engine is in reset or leaving it.
    function void check_quiet(int ports);
      for (int port = 0; port < ports; port++) begin
        lve_log::check(!ds_in.tready[port] && !us_in.tready[port],
                       $sformatf("port %0d input TREADY in reset", port), "0", "1");
        lve_log::check(!ds_out.tvalid[port] && !us_out.tvalid[port],
                       $sformatf("port %0d output TVALID in reset", port), "0", "1");
      end
      lve_log::check(!apb.pready, "PREADY in reset", "0", "1");
    endfunction

    function void take_input(int port, int dir, logic [DATA_W-1:0] data, logic [KEEP_W-1:0] keep,
                             bit last, logic [63:0] user, longint unsigned cycle);
      int pd = 2 * port + dir;
      longint unsigned out_lo, out_hi, out_user;
      int out_keep, out_last;
      int flags;
      expected_t item;
      lve_coverage cov = env.coverage;
      bit start = !cov.in_packet[pd];
      bit frame_mark = start && keep == 0 && last && !user[63];
      bit known = env.shadow[port].exists(int'(user[15:0]));
      int context_index = -1;
      bit [1:0] taken;
      bit confirmed_valid;
      longint unsigned confirmed;

      if (start) confirmed_valid = lve_model_confirmed(port, dir, confirmed);
      if (start && !(keep == 0 && last) && env.shadow[port].exists(int'(user[15:0]))) begin
        shadow_entry_t entry = env.shadow[port][int'(user[15:0])];
        context_index = entry.bcast ? BCAST_CONTEXT : entry.onu;
        taken = cov.taken(port, context_index);
      end

      flags = lve_model_beat(port, dir, data[63:0], data[127:64], int'(keep), int'(last), user,
                             out_lo, out_hi, out_keep, out_last, out_user);

      // COVERAGE
      cov.in_packet[pd] = !(flags & BEAT_END);
      if (frame_mark) cov.frame_mark(port, dir, user[47:0], confirmed_valid, confirmed);
      if ((flags & BEAT_START) && !(flags & BEAT_MARK)) begin
        cov.length_cg.sample(dir, int'(user[29:16]));
        cov.fragment_start(port, dir);
        if (context_index >= 0) cov.switches(port, context_index, taken);
      end
      if ((flags & BEAT_END) && !(flags & BEAT_MARK) && !loose[pd]) cov.fragment_end(dir, flags);
      cov.input_beat(dir, pd, start, start && keep == 0 && last, user, !known,
                     known && env.shadow[port][int'(user[15:0])].bcast, flags, cycle);
      if (pd == trace_pd)
        lve_log::note($sformatf("in  %s flags %03h", lve_log::beat(data, keep, last, user), flags));
      input_bytes[pd] += popcount(keep);
      input_beats[pd]++;
      env.progress = cycle;

      if (flags & BEAT_START) begin
        lve_packet packet;
        in_beat[pd] = 0;
        in_probe[pd] = 1'b0;
        in_lost[pd] = 1'b0;
        if (env.sent[pd].size() > 0) begin
          packet = env.sent[pd].pop_front();
          in_probe[pd] = packet.probe;
          in_after[pd] = packet.after;
          in_lost[pd] = packet.lost_frame && !(flags & BEAT_MARK);
        end
        in_encrypt[pd] = !(flags & BEAT_MARK) && env.pid_encrypt(port, int'(user[15:0]));
      end

      // Every transmit beat that passes the intake takes a delay-line entry, so the beats of
      // dropped fragments are queued as well. Beats after a length fault never reach it.
      if ((flags & BEAT_EMIT) || (dir == env.tx_dir && !(flags & BEAT_INTAKE))) begin
        item.t = cycle;
        item.data = {out_hi, out_lo};
        item.in_data = data;
        item.keep = KEEP_W'(out_keep);
        item.last = out_last != 0;
        item.user = out_user;
        item.flags = flags;
        item.beat = in_beat[pd];
        item.encrypt_provisioned = in_encrypt[pd];
        item.probe = in_probe[pd];
        expected[pd].push_back(item);
      end
      if (!(flags & BEAT_EMIT)) begin
        int cls = flags & BEAT_INTAKE ? lve_reg("CLASS_LENGTH") :
                                        (flags >> BEAT_DECISION_SHIFT) & 15;
        dropped_beats[pd]++;
        dropped_by_class[pd][cls]++;
      end

      // LINE METER
      if ((flags & BEAT_MARK) && !user[63]) begin
        frame_marks_in[pd]++;
        if (frame_marks_in[pd] == 2) meter_from[pd] = cycle;
      end
      if (metering && frame_marks_in[pd] >= 2) begin
        meter_last[pd] = cycle;
        meter_line[pd] += line_bytes(keep, start, start && keep == 0 && last);
        if (flags & BEAT_MARK) begin
          meter_marks[pd]++;
        end else begin
          meter_beats[pd]++;
          if (flags & BEAT_START) meter_fragments[pd]++;
          if (flags & BEAT_CRYPT) meter_crypt[pd]++;
        end
      end

      // Fragments of a frame whose mark was lost fail check 2 or 3.
      if ((flags & BEAT_END) && in_lost[pd]) begin
        int cls = (flags >> 8) & 15;
        lve_log::check(cls == lve_reg("CLASS_DESCRIPTOR") || cls == lve_reg("CLASS_FRAME"),
                       $sformatf("port %0d dir %0d fragment after a lost mark", port, dir),
                       "class descriptor or frame", $sformatf("class %0d", cls));
        if (cls == lve_reg("CLASS_FRAME")) lost_frame_errors++;
        else lost_descriptor_errors++;
        in_lost[pd] = 1'b0;
      end

      if ((flags & BEAT_END) && in_probe[pd] && !(flags & BEAT_MARK) &&
          ((flags & BEAT_DROPPED) || ((flags >> 8) & 15) != 0)) begin
        in_probe[pd] = 1'b0;
        miss($sformatf("port %0d dir %0d recovery after %s in the model", port, dir,
                       in_after[pd].name()), "class none",
             $sformatf("class %0d", (flags >> 8) & 15));
      end
      in_beat[pd]++;
    endfunction

    function void fragment_done(int port, int dir, expected_t item, logic [63:0] user);
      int pd = 2 * port + dir;
      if (dir == env.tx_dir && item.encrypt_provisioned && !(item.flags & BEAT_MARK)) begin
        lve_log::check(!(out_bytes[pd] >= 8 && out_equal_bytes[pd] == out_bytes[pd]),
                       $sformatf("port %0d %s fragment of an encrypted port ID", port,
                                 line_name(dir)),
                       "encrypted payload", "clear payload");
      end
      if (item.probe && ((item.flags >> 8) & 15) == 0) begin
        if (!out_bad[pd] && !user[61]) probes_recovered++;
        else miss($sformatf("port %0d dir %0d recovery", port, dir), "clean fragment",
                  $sformatf("err %0d class %0d mismatch %0d", user[61], user[60:57], out_bad[pd]));
      end
      out_bytes[pd] = 0;
      out_equal_bytes[pd] = 0;
      out_bad[pd] = 0;
    endfunction

    // RULE 1 RECORD
    // Every keystream block is kept under its first half. A block that ends after its first half
    // matches any block with that first half. Two blocks that share only their first half are
    // distinct and the later one goes to the spill array.
    function void record_block(bit [63:0] first, bit paired, bit [63:0] second, string where);
      keystream_recorded++;
      if (!keystream_blocks.exists(first)) begin
        keystream_blocks[first] = {paired, second};
      end else if (paired && keystream_blocks[first][64] && keystream_blocks[first][63:0] != second &&
                   !keystream_spill.exists({first, second})) begin
        keystream_spill[{first, second}] = 1'b1;
      end else begin
        lve_log::fail({where, " keystream"}, "never repeated",
                      $sformatf("%016h%s again", first, paired ? $sformatf("%016h", second) : ""));
      end
    endfunction

    function void close_block(int pd);
      if (keystream_open[pd]) record_block(keystream_first[pd], 1'b0, '0, keystream_where[pd]);
      keystream_open[pd] = 1'b0;
    endfunction

    function void close_blocks();
      for (int pd = 0; pd < PD_COUNT; pd++) close_block(pd);
    endfunction

    function void compare(int port, int dir, expected_t item, logic [DATA_W-1:0] data,
                          logic [KEEP_W-1:0] keep, bit last, logic [63:0] user,
                          longint unsigned cycle);
      int pd = 2 * port + dir;
      string where = $sformatf("port %0d %s beat in at %0d", port, dir ? "US" : "DS", item.t);
      bit ok = data == item.data && keep == item.keep && last == item.last && user == item.user;
      if (!ok) begin
        out_bad[pd] = 1'b1;
        lve_log::fail({where, " data/keep/last/tuser"},
                      lve_log::beat(item.data, item.keep, item.last, item.user),
                      lve_log::beat(data, keep, last, user));
      end else begin
        lve_log::checks++;
      end

      // rule 1: a keystream block seen twice means a counter block was reused. A 16-byte beat
      // holds a whole block, or its first half when the beat ends early.
      if ((item.flags & BEAT_CRYPT) && env.beat_bytes == 16 && keep[7:0] == 8'hFF && ok) begin
        logic [DATA_W-1:0] block = data ^ item.in_data;
        record_block(block[63:0], keep == 16'hFFFF, block[127:64], where);
      end else if ((item.flags & BEAT_CRYPT) && env.beat_bytes == 8 && keep == KEEP_W'(8'hFF) &&
                   ok) begin
        bit [63:0] half = data[63:0] ^ item.in_data[63:0];
        if (item.beat % 2 == 0) begin
          close_block(pd);
          keystream_open[pd] = 1'b1;
          keystream_first[pd] = half;
          keystream_beat[pd] = item.beat;
          keystream_where[pd] = where;
        end else if (keystream_open[pd] && keystream_beat[pd] == item.beat - 1) begin
          record_block(keystream_first[pd], 1'b1, half, keystream_where[pd]);
          keystream_open[pd] = 1'b0;
        end
      end else begin
        close_block(pd);
      end

      // rule 2: encrypted port IDs leave a transmit output under a key
      if (dir == env.tx_dir && item.encrypt_provisioned && !(item.flags & BEAT_MARK)) begin
        lve_desc_t desc = user;
        lve_log::check(desc.key_index != 2'd0, {where, " key index of an encrypted port ID"},
                       "1 or 2", "0");
        for (int lane = 0; lane < env.beat_bytes; lane++) begin
          if (keep[lane]) begin
            out_bytes[pd]++;
            if (data[8*lane+:8] == item.in_data[8*lane+:8]) out_equal_bytes[pd]++;
          end
        end
      end

      if (item.flags & BEAT_FRAGMENT_END) begin
        fragment_done(port, dir, item, user);
        env.coverage.output_fragment(dir, user);
      end
      if (item.flags & BEAT_MARK) frames_out[pd]++;
      output_beats[pd]++;
      if (metering && frame_marks_in[pd] >= 2 && item.t >= meter_from[pd]) begin
        if (meter_out_from[pd] == 0) meter_out_from[pd] = cycle;
        meter_out_last[pd] = cycle;
        meter_out_line[pd] += line_bytes(keep, item.beat == 0, (item.flags & BEAT_MARK) != 0);
      end
    endfunction

    function void take_output(int port, int dir, bit valid, bit ready, logic [DATA_W-1:0] data,
                              logic [KEEP_W-1:0] keep, bit last, logic [63:0] user,
                              longint unsigned cycle);
      int pd = 2 * port + dir;
      longint unsigned eligible;

      if (pd == trace_pd && valid)
        lve_log::note($sformatf("out %s ready %0d", lve_log::beat(data, keep, last, user), ready));
      if (valid && ready && !loose[pd] && user[61] && user[60:57] == 4'(ERR_DEADLINE))
        lve_log::fail($sformatf("port %0d %s output at %0d", port, line_name(dir), cycle),
                      "no deadline miss under the rate contract",
                      {"class deadline ", lve_log::beat(data, keep, last, user)});
      if (loose[pd]) begin
        take_loose(port, dir, valid, data, keep, last, user, cycle);
        return;
      end
      if (dir == env.tx_dir) begin
        take_tx_output(port, dir, valid, ready, data, keep, last, user, cycle);
        return;
      end

      if (expected[pd].size() == 0) begin
        if (valid)
          lve_log::fail($sformatf("port %0d %s output", port, line_name(dir)), "no beat",
                        lve_log::beat(data, keep, last, user));
        return;
      end

      eligible = expected[pd][0].t + env.latency;
      if (valid) begin
        expected_t item = expected[pd].pop_front();
        longint unsigned latency = cycle - item.t;
        if (!item.late && cycle != eligible)
          lve_log::fail($sformatf("port %0d %s output cycle of beat in at %0d", port,
                                  line_name(dir), item.t),
                        $sformatf("%0d", eligible), $sformatf("%0d", cycle));
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        latency_beats++;
        latency_dir_beats[dir]++;
        env.progress = cycle;
        compare(port, dir, item, data, keep, last, user, cycle);
      end else if (cycle >= eligible && !expected[pd][0].late) begin
        // Reported once; the beat stays at the head so that a late beat does not shift the rest.
        expected[pd][0].late = 1'b1;
        out_bad[pd] = 1'b1;
        lve_log::fail($sformatf("port %0d %s output beat in at %0d", port, line_name(dir),
                                expected[pd][0].t),
                      $sformatf("%s at %0d", lve_log::beat(expected[pd][0].data,
                                expected[pd][0].keep, expected[pd][0].last, expected[pd][0].user),
                                eligible), "no beat");
      end
    endfunction

    // The delay line, read stage and output register are stepped on the sampled TREADY alone,
    // and the design's beats are matched in order with the beats leaving the output register.
    // Entries of dropped fragments also pass the read stage, which delays catching up.
    function void take_tx_output(int port, int dir, bit valid, bit ready,
                                 logic [DATA_W-1:0] data, logic [KEEP_W-1:0] keep, bit last,
                                 logic [63:0] user, longint unsigned cycle);
      int pd = 2 * port + dir;
      string name = line_name(dir);

      // a held beat must stay put
      if (held[pd]) begin
        lve_log::check(valid && data == held_data[pd] && user == held_user[pd] &&
                       keep == held_keep[pd] && last == held_last[pd],
                       $sformatf("port %0d %s output held beat", port, name), "stable",
                       valid ? "changed" : "dropped TVALID");
      end
      held[pd] = valid && !ready;
      held_data[pd] = data;
      held_user[pd] = user;
      held_keep[pd] = keep;
      held_last[pd] = last;

      if (valid && ready) seen[pd].push_back('{data, keep, last, user, cycle});
      env.coverage.tx_beat(port, dir, valid, ready);

      // A design already ahead is reported once, at the cycle check of the beat it sent.
      if (out_full[pd] && !valid && !out_item[pd].late && seen[pd].size() == 0) begin
        out_item[pd].late = 1'b1;
        out_bad[pd] = 1'b1;
        lve_log::fail($sformatf("port %0d %s output beat in at %0d", port, name, out_item[pd].t),
                      $sformatf("%s presented", lve_log::beat(out_item[pd].data,
                                out_item[pd].keep, out_item[pd].last, out_item[pd].user)),
                      "no TVALID");
      end

      // OUTPUT REGISTER
      if (out_full[pd] && ready) begin
        out_item[pd].leave = cycle;
        departed[pd].push_back(out_item[pd]);
        out_full[pd] = 1'b0;
      end

      // READ STAGE
      if (read_full[pd]) begin
        if (!(read_item[pd].flags & BEAT_EMIT)) begin
          read_full[pd] = 1'b0;
        end else if (!out_full[pd]) begin
          out_item[pd] = read_item[pd];
          out_full[pd] = 1'b1;
          read_full[pd] = 1'b0;
        end
      end

      // DELAY LINE
      if (!read_full[pd] && expected[pd].size() > 0 &&
          cycle >= expected[pd][0].t + env.latency - 2) begin
        read_item[pd] = expected[pd].pop_front();
        read_full[pd] = 1'b1;
      end

      // MATCH
      while (departed[pd].size() > 0 && seen[pd].size() > 0) begin
        expected_t item = departed[pd].pop_front();
        observed_t beat = seen[pd].pop_front();
        if (!item.late && beat.cycle != item.leave)
          lve_log::fail($sformatf("port %0d %s output cycle of beat in at %0d", port, name, item.t),
                        $sformatf("%0d", item.leave), $sformatf("%0d", beat.cycle));
        if (item.leave == item.t + env.latency) begin
          longint unsigned latency = beat.cycle - item.t;
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          latency_beats++;
          latency_dir_beats[dir]++;
        end else begin
          held_beats++;
        end
        env.progress = cycle;
        compare(port, dir, item, beat.data, beat.keep, beat.last, beat.user, beat.cycle);
      end

      foreach (departed[pd][index]) begin
        if (!departed[pd][index].late) begin
          departed[pd][index].late = 1'b1;
          out_bad[pd] = 1'b1;
          lve_log::fail($sformatf("port %0d %s output beat in at %0d", port, name,
                                  departed[pd][index].t),
                        $sformatf("%s at %0d", lve_log::beat(departed[pd][index].data,
                                  departed[pd][index].keep, departed[pd][index].last,
                                  departed[pd][index].user), departed[pd][index].leave),
                        "no beat");
        end
      end

      if (seen[pd].size() > 0 && expected[pd].size() == 0 && !read_full[pd] && !out_full[pd]) begin
        observed_t beat = seen[pd].pop_front();
        lve_log::fail($sformatf("port %0d %s output at %0d", port, name, beat.cycle), "no beat",
                      lve_log::beat(beat.data, beat.keep, beat.last, beat.user));
      end
    endfunction

    // Receive only. Each beat the model expects either leaves on time, or is replaced by a null
    // terminator, or is missing together with the rest of its fragment. A cut keeps the class
    // the fragment has from its decision, and its unsent bytes are counted there.
    function void take_loose(int port, int dir, bit valid, logic [DATA_W-1:0] data,
                             logic [KEEP_W-1:0] keep, bit last, logic [63:0] user,
                             longint unsigned cycle);
      int pd = 2 * port + dir;
      string where;
      expected_t item;
      if (expected[pd].size() == 0 || expected[pd][0].t + env.latency > cycle) begin
        if (valid)
          lve_log::fail($sformatf("port %0d %s output", port, line_name(dir)), "no beat",
                        lve_log::beat(data, keep, last, user));
        return;
      end
      item = expected[pd].pop_front();
      where = $sformatf("port %0d %s beat in at %0d", port, line_name(dir), item.t);
      if (item.beat == 0) loose_state[pd] = 0;

      if (!valid) begin
        if (item.flags & BEAT_MARK) begin
          lve_log::fail({where, " mark"}, "sent", "missing");
        end else if (loose_state[pd] == 0) begin
          lve_log::check(item.beat == 0, {where, " missing beat"}, "null terminator or whole fragment dropped",
                         "no beat");
          loose_state[pd] = 1;
          loose_contract[pd]++;
          env.coverage.outcome(dir, lve_coverage::DROPPED, lve_reg("CLASS_CONTRACT"));
        end else if (loose_state[pd] == 2 && loose_kept[pd] != 0) begin
          loose_kept_bytes[pd][loose_kept[pd]] += popcount(item.keep);
        end
        return;
      end

      if (loose_state[pd] != 0) begin
        lve_log::fail({where, " beat of a dropped or cut fragment"}, "no beat",
                      lve_log::beat(data, keep, last, user));
      end else if (keep == 0 && last && !(item.flags & BEAT_MARK)) begin
        logic [63:0] terminator = item.user;
        int decided = (item.flags >> BEAT_DECISION_SHIFT) & 15;
        terminator[61:57] = {1'b1, 4'(decided != 0 ? decided : lve_reg("CLASS_CONTRACT"))};
        lve_log::check(item.beat != 0 && data == 0 && user == terminator,
                       {where, " null terminator"},
                       $sformatf("%s, not at a packet start", lve_log::beat('0, '0, 1'b1, terminator)),
                       $sformatf("%s, beat %0d", lve_log::beat(data, keep, last, user), item.beat));
        loose_state[pd] = 2;
        loose_kept[pd] = decided;
        if (decided != 0) env.coverage.outcome(dir, lve_coverage::FLAGGED, decided);
        else env.coverage.outcome(dir, lve_coverage::CUT, lve_reg("CLASS_CONTRACT"));
        if (decided != 0) loose_kept_bytes[pd][decided] += popcount(item.keep);
        else loose_contract[pd]++;
      end else begin
        compare(port, dir, item, data, keep, last, user, cycle);
        loose_bytes_out[pd] += popcount(keep);
        if ((item.flags & BEAT_FRAGMENT_END) && !(item.flags & BEAT_MARK) &&
            ((item.flags >> 8) & 15) == 0)
          loose_passed[pd]++;
        if ((item.flags & BEAT_FRAGMENT_END) && !(item.flags & BEAT_MARK))
          env.coverage.fragment_end(dir, item.flags);
      end
      env.progress = cycle;
    endfunction

    task run();
      forever begin
        longint unsigned cycle;
        @(posedge ctl.clk);
        cycle = ctl.cycle;
        high_edges = ctl.rst_n ? high_edges + 1 : 0;
        env.live = high_edges >= 3;
        if (!env.live) begin
          // From a random start state the outputs settle at the first clock edge in reset.
          if (cycle > 0) check_quiet(env.ports);
          continue;
        end
        for (int port = 0; port < env.ports; port++) begin
          virtual lve_stream_if tx_in = env.in_vif(env.tx_dir);
          virtual lve_stream_if rx_in = env.in_vif(env.rx_dir);
          virtual lve_stream_if tx_out = env.out_vif(env.tx_dir);
          virtual lve_stream_if rx_out = env.out_vif(env.rx_dir);
          if (unwatched[port]) continue;
          if (metering && !tx_in.tready[port]) begin
            ready_low[port]++;
            if (tx_in.tvalid[port]) ready_stalls[port]++;
          end

          // The sender of a receive direction does not look at TREADY, which may be low only
          // in reset.
          if (!rx_in.tready[port]) begin
            if (rx_ready_low == 0)
              lve_log::fail($sformatf("port %0d %s input TREADY out of reset", port,
                                      line_name(env.rx_dir)), "1", "0");
            rx_ready_low++;
          end

          // receive ahead of transmit, the order of the port merge
          if (rx_in.tvalid[port])
            take_input(port, env.rx_dir, rx_in.tdata[port], rx_in.tkeep[port], rx_in.tlast[port],
                       rx_in.tuser[port], cycle);
          if (tx_in.tvalid[port] && tx_in.tready[port])
            take_input(port, env.tx_dir, tx_in.tdata[port], tx_in.tkeep[port], tx_in.tlast[port],
                       tx_in.tuser[port], cycle);
          take_output(port, env.rx_dir, rx_out.tvalid[port], 1'b1, rx_out.tdata[port],
                      rx_out.tkeep[port], rx_out.tlast[port], rx_out.tuser[port], cycle);
          take_output(port, env.tx_dir, tx_out.tvalid[port], tx_out.tready[port],
                      tx_out.tdata[port], tx_out.tkeep[port], tx_out.tlast[port],
                      tx_out.tuser[port], cycle);
        end
      end
    endtask
  endclass

  // ENVIRONMENT
  class lve_env;
    virtual lve_tb_ctl_if ctl;
    virtual lve_apb_if    apb_vif;
    virtual lve_stream_if ds_in;
    virtual lve_stream_if ds_out;
    virtual lve_stream_if us_in;
    virtual lve_stream_if us_out;

    int                   ports;
    int                   pipelines;
    int                   latency;
    int                   beat_bytes;
    bit                   onu;
    int                   tx_dir;
    int                   rx_dir;
    int                   cls_rows = 256;
    int                   stash = 8;
    int                   ecc_rows = ECC_ROWS;  // rows each scrub pass reads
    bit                   backdoor = 1'b1;  // key store rows reachable from lve_tb_top
    bit                   masked;
    bit                   auto_seed = 1'b1;  // wait_ready seeds a masked build
    int unsigned          seed_state;  // seed words come from here, not from $urandom
    bit                   seeded;  // STATUS[5] as the rules have it once a warm-up has ended
    longint unsigned      last_take;
    int                   seed_takes;
    lve_apb_driver        apb;
    lve_scoreboard        scoreboard;
    lve_coverage          coverage;
    lve_framer            framers[PD_COUNT];
    lve_sink              sinks[MAX_PORTS];

    bit                   live;
    int                   epoch;
    bit                   gate[MAX_PORTS];
    lve_packet            sent[PD_COUNT][$];
    longint unsigned      progress;
    longint unsigned      frame_base[MAX_PORTS];
    int                   frame_cycles = 1200;
    int                   frame_length[2] = '{4096, 2048};
    int                   grace = 2;
    int                   policy;
    int                   faults_injected;
    bit                   traffic_on;

    shadow_entry_t        shadow[MAX_PORTS][int];
    int                   pid_list[MAX_PORTS][$];
    int                   onus_used = 6;
    int                   pids_per_onu = 2;
    int                   commands;
    int                   commands_ok;
    int                   command_mismatches;
    bit                   command_done_seen;

    int                   scrub_interval = SCRUB_INTERVAL_RESET;  // ECC_CTRL interval, 0 taken as 1
    int                   ecc_last_word[MAX_PORTS];

    function new(virtual lve_tb_ctl_if ctl, virtual lve_apb_if apb_vif,
                 virtual lve_stream_if ds_in, virtual lve_stream_if ds_out,
                 virtual lve_stream_if us_in, virtual lve_stream_if us_out, int ports,
                 int pipelines, int latency, bit onu, int beat_bytes, bit masked = 1'b0);
      this.ctl = ctl;
      this.apb_vif = apb_vif;
      this.ds_in = ds_in;
      this.ds_out = ds_out;
      this.us_in = us_in;
      this.us_out = us_out;
      this.ports = ports;
      this.pipelines = pipelines;
      this.latency = latency;
      this.onu = onu;
      this.beat_bytes = beat_bytes;
      this.masked = masked;
      lve_log::beat_bytes = beat_bytes;
      tx_dir = onu ? 1 : 0;
      rx_dir = 1 - tx_dir;
      if (onu) begin
        onus_used = 1;
        pids_per_onu = 6;
        ecc_rows = 4;
      end
      apb = new(apb_vif, this);
      scoreboard = new(this);
      coverage = new();
      coverage.tx_dir = tx_dir;
      scoreboard.ds_in = ds_in;
      scoreboard.ds_out = ds_out;
      scoreboard.us_in = us_in;
      scoreboard.us_out = us_out;
      scoreboard.ctl = ctl;
      scoreboard.apb = apb_vif;
      for (int port = 0; port < ports; port++) begin
        framers[2*port] = new(this, ds_in, port, 0);
        framers[2*port+1] = new(this, us_in, port, 1);
        sinks[port] = new(out_vif(tx_dir), port);
        frame_base[port] = {16'($urandom_range(16'h7FFF)), 32'($urandom())};
      end
      lve_model_init(ports);
      lve_model_set_role(onu);
      lve_model_set_beat_bytes(beat_bytes);
      lve_model_set_pipelines(pipelines);
      lve_model_set_masked(masked);
      seed_state = lve_log::seed * 32'h9E37_79B9 + 32'h7F4A_7C15;
    endfunction

    function virtual lve_stream_if in_vif(int dir);
      if (dir) return us_in;
      return ds_in;
    endfunction

    function virtual lve_stream_if out_vif(int dir);
      if (dir) return us_out;
      return ds_out;
    endfunction

    // PROVISIONING SHADOW
    function bit pid_encrypt(int port, int port_id);
      if (!shadow[port].exists(port_id)) return 1'b0;
      return shadow[port][port_id].encrypt;
    endfunction

    function bit is_provisioned(int port, int port_id, int dir);
      if (!shadow[port].exists(port_id)) return 1'b0;
      return dir == 0 || !shadow[port][port_id].bcast;
    endfunction

    function int unknown_pid(int port);
      int port_id;
      do port_id = $urandom_range(16'hFFFF); while (shadow[port].exists(port_id));
      return port_id;
    endfunction

    function int pick_onu(int port);
      return $urandom_range(onus_used - 1);
    endfunction

    // onu < 0 picks from every entry; clear and broadcast entries by percentage.
    function int pick_pid(int port, int onu, int clear_percent, int bcast_percent);
      int candidates[$];
      int fallback[$];
      bit want_clear = $urandom_range(99) < clear_percent;
      bit want_bcast = $urandom_range(99) < bcast_percent;
      for (int index = 0; index < pid_list[port].size(); index++) begin
        int port_id = pid_list[port][index];
        shadow_entry_t entry = shadow[port][port_id];
        if (onu >= 0 && (entry.bcast || entry.onu != onu)) continue;
        if (onu < 0 && !entry.bcast && want_bcast) continue;
        fallback.push_back(port_id);
        if (onu < 0 && entry.bcast != want_bcast) continue;
        if (!entry.bcast && entry.encrypt == want_clear) continue;
        candidates.push_back(port_id);
      end
      if (candidates.size() == 0) candidates = fallback;
      if (candidates.size() == 0) return -1;
      return candidates[$urandom_range(candidates.size() - 1)];
    endfunction

    // RESET AND BRING-UP
    task reset(int cycles = 10);
      epoch++;
      foreach (framers[pd]) if (framers[pd] != null) framers[pd].running = 1'b0;
      @(negedge ctl.clk);
      ctl.rst_n = 1'b0;
      apb.idle();
      for (int port = 0; port < MAX_PORTS; port++) begin
        ds_in.tvalid[port] <= 1'b0;
        us_in.tvalid[port] <= 1'b0;
        ds_out.tready[port] <= 1'b1;
        us_out.tready[port] <= 1'b1;
      end
      repeat (cycles) @(posedge ctl.clk);
      lve_model_reset();
      scoreboard.flush();
      coverage.flush();
      foreach (sent[pd]) sent[pd].delete();
      foreach (gate[port]) gate[port] = 1'b0;
      for (int port = 0; port < MAX_PORTS; port++) begin
        shadow[port].delete();
        pid_list[port].delete();
      end
      command_done_seen = 1'b0;
      seed_takes = 0;
      seeded = 1'b0;
      scrub_interval = SCRUB_INTERVAL_RESET;
      foreach (ecc_last_word[port]) ecc_last_word[port] = 0;
      ctl.rst_n <= 1'b1;
    endtask

    task wait_ready(int limit = 5000);
      int status = 0;
      int polls = 0;
      do begin
        apb.read(reg_addr("STATUS"), status);
        polls++;
        if (polls > limit) $fatal(1, "seed=%0d cycle=%0d STATUS.ready never rose (0x%08h)",
                                  lve_log::seed, lve_log::now(), status);
      end while (!lve_reg_status_ready(status));
      lve_log::check(lve_reg_status_selftest_done(status) && !lve_reg_status_selftest_failed(status),
                     "STATUS self-test", "done, passed", $sformatf("0x%08h", status));
      lve_model_set_ready(1);
      if (masked && auto_seed) seed();
    endtask

    // SEEDING
    // The words come from a generator of their own, so that seeding leaves the test's random
    // stream as it is in an unmasked build.
    function int unsigned seed_word();
      seed_state ^= seed_state << 13;
      seed_state ^= seed_state >> 17;
      seed_state ^= seed_state << 5;
      return seed_state;
    endfunction

    // One SEED access, judged by the model first. Returns PSLVERR.
    task seed_access(bit write, int word, int data, logic [2:0] prot, output bit slverr);
      int value;
      int unsigned model_value;
      int model;
      bit was_seeded;
      int may;
      was_seeded = lve_model_seeded(may) != 0;
      model = lve_model_access(write, SEED0 + 4 * word, data, prot, model_value);
      apb.access(write, SEED0 + 4 * word, data, value, slverr, prot);
      lve_log::check(slverr == (model == 1), $sformatf("SEED%0d %s with PPROT %b", word,
                                                        write ? "write" : "read", prot),
                     model == 1 ? "PSLVERR" : "OKAY", slverr ? "PSLVERR" : "OKAY");
      if (!write || slverr)
        lve_log::check_value($sformatf("SEED%0d read value", word), 0, 32'(value));
      if (!masked) begin
        coverage.seed_cg.sample(lve_coverage::SEED_UNMAPPED);
      end else if (write && slverr) begin
        coverage.seed_cg.sample(prot == PROT_SECURE_PRIVILEGED ? lve_coverage::SEED_PARTIAL :
                                                                 lve_coverage::SEED_PROT);
      end else if (write && word == SEED_WORDS - 1) begin
        if (was_seeded) coverage.seed_cg.sample(lve_coverage::SEED_RESEEDED);
        if (seed_takes > 0 && lve_log::now() - last_take < SEED_WARM_CYCLES)
          coverage.seed_cg.sample(lve_coverage::SEED_RESEED_WARMING);
        last_take = lve_log::now();
        seed_takes++;
      end
    endtask

    task seed_write(int word, int data, output bit slverr,
                    input logic [2:0] prot = PROT_SECURE_PRIVILEGED);
      seed_access(1'b1, word, data, prot, slverr);
    endtask

    // STATUS[5] against the model. Returns the bit.
    task seed_status(output bit seen, input string what = "STATUS[5]");
      int status, may;
      int must = lve_model_seeded(may);
      apb.read(reg_addr("STATUS"), status);
      seen = (status & STATUS_SEEDED) != 0;
      lve_log::check(seen ? may != 0 : must == 0, what,
                     must ? "set" : (may ? "either" : "clear"), seen ? "set" : "clear");
      if (masked && !seen)
        coverage.seed_cg.sample(seed_takes > 0 ? lve_coverage::SEED_WARMING :
                                                 lve_coverage::SEED_NOT_SEEDED);
    endtask

    // After a take, STATUS[5] must read set from 24 cycles after the taking write's access
    // phase on. A read whose setup phase is later than that and finds it clear fails.
    task seed_wait(int limit = 200);
      longint unsigned start;
      bit seen;
      bit was_seeded;
      int may;
      was_seeded = lve_model_seeded(may) != 0;
      do begin
        start = lve_log::now();
        seed_status(seen, "STATUS[5] after a take");
        if (!seen && start > last_take + SEED_WARM_CYCLES) begin
          lve_log::fail("STATUS[5] after a take", $sformatf("set by cycle %0d",
                                                             last_take + SEED_WARM_CYCLES),
                        $sformatf("clear at cycle %0d", start));
          break;
        end
      end while (!seen && lve_log::now() < last_take + limit);
      if (seen && !was_seeded) coverage.seed_cg.sample(lve_coverage::SEED_SEEDED);
      while (lve_log::now() < last_take + SEED_WARM_CYCLES) @(posedge ctl.clk);
      lve_model_seed_warm();
      seeded = masked;
    endtask

    // A key load, session-key load or derive ends with not seeded.
    function bit unseeded();
      return masked && !seeded;
    endfunction

    // A complete secure privileged sequence, then STATUS[5] until it is set.
    task seed(bit wait_seeded = 1'b1);
      bit slverr;
      for (int word = 0; word < SEED_WORDS; word++) seed_write(word, seed_word(), slverr);
      if (wait_seeded) seed_wait();
    endtask

    // Identity and reset values against the model's read values
    task check_identity();
      string names[$] = '{"ID", "VERSION", "CONFIG", "FRAME_LEN_DS", "FRAME_LEN_US", "GRACE"};
      lve_log::check_value("SEED0 of the register header", SEED0, lve_reg("SEED0"));
      lve_log::check_value("STATUS seeded of the register header", STATUS_SEEDED,
                           lve_reg("STATUS_SEEDED"));
      lve_log::check_value("CONFIG masked of the register header", CONFIG_MASKED,
                           lve_reg("CONFIG_MASKED"));
      foreach (names[index]) begin
        int value;
        int unsigned expected;
        apb.read(reg_addr(names[index]), value);
        if (lve_model_read(reg_addr(names[index]), expected))
          lve_log::check_value({names[index], " after reset"}, expected, 32'(value));
        else
          lve_log::fail({names[index], " after reset"}, "a read value from the model", "none");
        if (names[index] == "CONFIG") begin
          lve_log::check_value("CONFIG.ports", ports, lve_reg_config_ports(value));
          lve_log::check_value("CONFIG.pipelines", pipelines, lve_reg_config_pipelines(value));
          lve_log::check_value("CONFIG.role", onu, (value & lve_reg("CONFIG_ROLE_ONU")) != 0);
          lve_log::check_value("CONFIG.masked", masked, (value & CONFIG_MASKED) != 0);
          lve_log::check_value("CONFIG beat width",
                               beat_bytes, (value & lve_reg("CONFIG_BEAT_BYTES_MASK")) >>
                                           lve_reg("CONFIG_BEAT_BYTES_SHIFT"));
        end
      end
    endtask

    // COMMANDS
    // The port's traffic pauses around every command, so that no fragment is
    // accepted in the window where its order against the command is free.
    task command(int opcode, int port, int port_id, int entry, logic [127:0] key,
                 longint unsigned frame, output int result, input int expect_result = -1,
                 input bit pause = 1'b1);
      gate[port] = pause;
      if (traffic_on && pause) repeat (20) @(posedge ctl.clk);
      command_arguments(opcode, port_id, entry, key, frame);
      command_start(opcode, port, port_id, entry, key, frame, result, expect_result);
      gate[port] = 1'b0;
    endtask

    // The argument registers alone, so that a test can write CMD at a cycle of its choice.
    task command_arguments(int opcode, int port_id, int entry, logic [127:0] key,
                           longint unsigned frame);
      apb.command_arguments(opcode, port_id, entry, key, frame);
    endtask

    // CMD write after the arguments, and the result against the model.
    task command_start(int opcode, int port, int port_id, int entry, logic [127:0] key,
                       longint unsigned frame, output int result, input int expect_result = -1);
      int expected, expected_read, status, read_word;
      int context_index = -1;
      bit [1:0] taken;
      if (opcode == lve_reg("OP_KEY_LOAD") || opcode == lve_reg("OP_ANNOUNCE")) begin
        context_index = entry & 32'h100 ? BCAST_CONTEXT : entry & 32'h7F;
        taken = coverage.taken(port, context_index);
      end
      expected = lve_model_command(opcode, port, port_id, entry, key, frame, expected_read);
      if (context_index >= 0) coverage.switches(port, context_index, taken);
      apb.command_issue(lve_reg_cmd(opcode, port),
                        $sformatf("CMD write op %0d port %0d", opcode, port),
                        $sformatf("command op %0d", opcode), status);
      result = lve_reg_cmd_result(status);
      coverage.result_cg.sample(result);
      if (result == int'(RES_NOT_SEEDED)) coverage.not_seeded(opcode);
      commands++;
      if (result == lve_reg("RES_OK")) commands_ok++;
      command_done_seen = 1'b1;
      lve_log::check(lve_reg_cmd_done(status), $sformatf("CMD_STATUS.done op %0d", opcode), "1",
                     $sformatf("0x%08h", status));
      if (result != expected) command_mismatches++;
      lve_log::check(result == expected, $sformatf("result of op %0d port %0d id %04h entry %04h frame %0d",
                                                   opcode, port, port_id, entry, frame),
                     $sformatf("%0d", expected), $sformatf("%0d", result));
      if (expect_result >= 0)
        lve_log::check(expected == expect_result, $sformatf("model result of op %0d", opcode),
                       $sformatf("%0d", expect_result), $sformatf("%0d", expected));
      if (opcode == lve_reg("OP_READ") && expected == lve_reg("RES_OK")) begin
        apb.read(reg_addr("CMD_READ"), read_word);
        lve_log::check_value($sformatf("CMD_READ of %04h", port_id), 32'(expected_read),
                             32'(read_word));
      end
    endtask

    task insert(int port, int port_id, int onu, bit bcast, bit encrypt);
      int result;
      command(lve_reg("OP_INSERT"), port, port_id, lve_reg_entry(onu, bcast, encrypt, 0), '0, 0,
              result);
      if (result == lve_reg("RES_OK")) begin
        shadow[port][port_id] = '{onu, bcast, encrypt};
        pid_list[port].push_back(port_id);
      end
    endtask

    task key_load(int port, int context_index, int slot, logic [127:0] key, output int result);
      int entry = lve_reg_entry(context_index % 128, context_index == BCAST_CONTEXT, 0, slot);
      command(lve_reg("OP_KEY_LOAD"), port, 0, entry, key, 0, result);
    endtask

    task announce(int port, int context_index, int slot, longint unsigned frame,
                  output int result);
      int entry = lve_reg_entry(context_index % 128, context_index == BCAST_CONTEXT, 0, slot);
      command(lve_reg("OP_ANNOUNCE"), port, 0, entry, '0, frame, result);
    endtask

    function longint unsigned next_switch_frame(int port, int ahead);
      longint unsigned ds, us, top;
      int ds_valid = lve_model_confirmed(port, 0, ds);
      int us_valid = lve_model_confirmed(port, 1, us);
      top = frame_base[port];
      if (ds_valid && ds > top) top = ds;
      if (us_valid && us > top) top = us;
      return top + ahead;
    endfunction

    // An ONU drops other ONUs' fragments and keeps their class out of the interrupt.
    task configure(int policy_bits);
      int port_id_bit = 1 << int'(ERR_PORT_ID);
      if (onu) policy_bits |= port_id_bit;
      policy = policy_bits & lve_reg("RX_POLICY_MASK");
      apb.write(reg_addr("FRAME_LEN_DS"), frame_length[0]);
      apb.write(reg_addr("FRAME_LEN_US"), frame_length[1]);
      apb.write(reg_addr("GRACE"), grace);
      apb.write(reg_addr("RX_POLICY"), policy);
      if (onu) apb.write(reg_addr("IRQ_ENABLE"), lve_reg("IRQ_MASK") & ~port_id_bit);
      begin
        int value;
        apb.read(reg_addr("RX_POLICY"), value);
        lve_log::check_value("RX_POLICY read back", policy, 32'(value));
        apb.read(reg_addr("FRAME_LEN_US"), value);
        lve_log::check_value("FRAME_LEN_US read back", frame_length[1], 32'(value));
      end
    endtask

    // Port IDs per ONU, one broadcast port ID, and a key in slot A of every context.
    task provision(int port, int clear_percent = 30);
      int result;
      for (int onu = 0; onu < onus_used; onu++) begin
        for (int index = 0; index < pids_per_onu; index++) begin
          int port_id = unknown_pid(port);
          insert(port, port_id, onu, 1'b0, index == 0 || $urandom_range(99) >= clear_percent);
        end
        key_load(port, onu, 0, random_key(), result);
      end
      insert(port, unknown_pid(port), 0, 1'b1, 1'b1);
      key_load(port, BCAST_CONTEXT, 0, random_key(), result);
    endtask

    // TRAFFIC
    // A negative mask starts every port-direction.
    task start_traffic(longint mask = -1);
      traffic_on = 1'b1;
      for (int pd = 0; pd < 2 * ports; pd++) begin
        automatic lve_framer framer = framers[pd];
        if (!mask[pd]) continue;
        framer.running = 1'b1;
        fork
          framer.run();
        join_none
      end
      for (int port = 0; port < ports; port++) begin
        automatic lve_sink sink = sinks[port];
        fork
          sink.run();
        join_none
      end
    endtask

    task stop_traffic(int drain_limit = 20000);
      int waited = 0;
      for (int pd = 0; pd < 2 * ports; pd++) framers[pd].running = 1'b0;
      for (int pd = 0; pd < 2 * ports; pd++)
        while (framers[pd].busy) @(posedge ctl.clk);
      for (int port = 0; port < ports; port++) sinks[port].mode = SINK_READY;
      while (scoreboard.pending() > 0 && waited < drain_limit) begin
        @(posedge ctl.clk);
        waited++;
      end
      repeat (latency + 16) @(posedge ctl.clk);
      for (int pd = 0; pd < 2 * ports; pd++)
        lve_log::check(scoreboard.left(pd) == 0,
                       $sformatf("pd %0d drained", pd), "no beat left",
                       $sformatf("%0d beats left", scoreboard.left(pd)));
      for (int port = 0; port < ports; port++) sinks[port].running = 1'b0;
      traffic_on = 1'b0;
      repeat (2) @(posedge ctl.clk);
    endtask

    // Waits until no framer holds a fault or an open recovery probe.
    task wait_faults_done();
      bit pending;
      do begin
        @(posedge ctl.clk);
        pending = 1'b0;
        for (int pd = 0; pd < 2 * ports; pd++)
          pending |= framers[pd].faults.size() != 0 || framers[pd].probe_next_fragment ||
                     framers[pd].fault_in_frame;
      end while (pending);
    endtask

    // KEY STORE PROTECTION
    task ecc_control(bit enable, int interval);
      int value;
      int word = lve_reg_ecc_ctrl(enable, interval);
      apb.write(reg_addr("ECC_CTRL"), word);
      apb.read(reg_addr("ECC_CTRL"), value);
      lve_log::check_value("ECC_CTRL read back", 32'(word), 32'(value));
      scrub_interval = interval == 0 ? 1 : interval;
    endtask

    // Inverts stored positions of one row through the backdoor of lve_tb_top. The flip lands at
    // the falling edge after the request, and the model hears of it at the rising edge after.
    task key_flip(int port, int row, int positions[$]);
      logic [ECC_CODE_W-1:0] mask = '0;
      foreach (positions[index]) mask[positions[index]] = ~mask[positions[index]];
      @(posedge ctl.clk);
      ctl.flip_port = port;
      ctl.flip_row = row;
      ctl.flip_mask = mask;
      ctl.flip_request = 1'b1;
      @(negedge ctl.clk);
      @(posedge ctl.clk);
      lve_log::check(!ctl.flip_request, $sformatf("backdoor flip of port %0d row %0d", port, row),
                     "done", "not taken");
      ctl.flip_request = 1'b0;
      foreach (positions[index]) lve_model_key_flip(port, row, positions[index]);
      coverage.ecc_flips(lve_coverage::ECC_BACKDOOR, mask, row >= int'(ECC_BCAST_ROW));
    endtask

    task ecc_arm(int port, int position_a, int position_b, bit flip_a, bit flip_b);
      apb.write(reg_addr("ECC_INJECT"), lve_reg_ecc_inject(position_a, position_b, flip_a, flip_b,
                                                           port));
    endtask

    task ecc_armed(output bit armed);
      int value;
      apb.read(reg_addr("ECC_INJECT"), value);
      armed = lve_reg_ecc_inject_armed(value) != 0;
    endtask

    // ECC_LAST must show an event that the model allows so far. Between settle points the
    // model may count a fragment's event up to 16 cycles before the engine reads the key, so an
    // empty ECC_LAST is judged only at a settle point. A new value is sampled.
    task ecc_read_last(int port, bit settled = 1'b0);
      int word;
      apb.read(lve_reg_ecc_last(port), word);
      if (settled || lve_reg_ecc_last_recorded(word))
        lve_log::check(lve_model_ecc_last_ok(port, word) != 0, $sformatf("port %0d ECC_LAST", port),
                       "an event the model allows", $sformatf("0x%08h", word));
      if (word != ecc_last_word[port] && lve_reg_ecc_last_recorded(word)) coverage.ecc_last(word);
      ecc_last_word[port] = word;
    endtask

    // The corrected count lies within the model's bounds, which are exact only at a settle
    // point or when no row has taken a flip.
    task ecc_check_counts(int port, bit report = 1'b0);
      int word;
      int unsigned corrected, uncorrectable;
      int unsigned corrected_min, corrected_max, uncorrectable_expected;
      apb.read(lve_reg_ecc_corr(port), word);
      corrected = word;
      apb.read(lve_reg_ecc_uncorr(port), word);
      uncorrectable = word;
      lve_model_ecc_counts(port, corrected_min, corrected_max, uncorrectable_expected);
      lve_log::check(corrected >= corrected_min && corrected <= corrected_max,
                     $sformatf("port %0d ECC_CORR", port),
                     $sformatf("%0d to %0d", corrected_min, corrected_max),
                     $sformatf("%0d", corrected));
      lve_log::check_value($sformatf("port %0d ECC_UNCORR", port), uncorrectable_expected,
                           uncorrectable);
      ecc_read_last(port, 1'b1);
      if (report && (corrected != 0 || uncorrectable != 0))
        lve_log::note($sformatf("port %0d: %0d corrected (%0d to %0d), %0d poisoned, ECC_LAST %08h",
                                port, corrected, corrected_min, corrected_max, uncorrectable,
                                ecc_last_word[port]));
    endtask

    task ecc_check_irq();
      int status, allowed;
      int bits = lve_reg("IRQ_ECC_CORRECTED") | lve_reg("IRQ_ECC_POISONED");
      int required = lve_model_ecc_irq(allowed);
      apb.read(reg_addr("IRQ_STATUS"), status);
      lve_log::check((status & required) == required && (status & bits & ~allowed) == 0,
                     "IRQ_STATUS key store bits",
                     $sformatf("0x%0h, at most 0x%0h", required, allowed & bits),
                     $sformatf("0x%0h", status & bits));
    endtask

    // Waits until SCRUB_PASSES of every port in the mask has moved on by two, then lets the
    // model finish its repairs and poisonings and checks the counts. A pass takes at most
    // 258 * (max(N, 7) + 160) cycles, and the first of the three waited for may be under way.
    task ecc_settle(longint mask = -1);
      int start_passes[MAX_PORTS];
      longint unsigned start = lve_log::now();
      longint unsigned spacing = (scrub_interval < 7) ? 7 : scrub_interval;
      longint unsigned limit = 3 * ECC_ROWS * (spacing + 160) + 2000;
      bit waiting;
      for (int port = 0; port < ports; port++)
        if (mask[port]) apb.read(lve_reg_scrub_passes(port), start_passes[port]);
      do begin
        waiting = 1'b0;
        for (int port = 0; port < ports; port++) begin
          int passes;
          if (!mask[port]) continue;
          apb.read(lve_reg_scrub_passes(port), passes);
          if (32'(passes - start_passes[port]) < 2) waiting = 1'b1;
          ecc_read_last(port);
        end
        if (waiting) repeat (64) @(posedge ctl.clk);
      end while (waiting && lve_log::now() - start < limit);
      lve_log::check(!waiting, "SCRUB_PASSES at a settle point",
                     $sformatf("two more within %0d cycles", limit), "fewer");
      for (int port = 0; port < ports; port++) begin
        if (!mask[port]) continue;
        lve_model_ecc_settle(port);
        ecc_check_counts(port);
      end
      ecc_check_irq();
    endtask

    // END OF TEST
    task read_counter(int port, int dir, int cls, output longint unsigned frags,
                      output longint unsigned bytes);
      apb.read_counter(port, dir, cls, frags, bytes);
    endtask

    task check_counters(output int irq_expected);
      int classes = lve_reg("CLASSES");
      irq_expected = 0;
      for (int port = 0; port < ports; port++) begin
        for (int dir = 0; dir < 2; dir++) begin
          longint unsigned byte_sum = 0;
          if (scoreboard.loose[2*port+dir]) begin
            check_loose_counters(port, dir, irq_expected);
            continue;
          end
          for (int cls = 0; cls < classes; cls++) begin
            longint unsigned frags, bytes, model_frags, model_bytes;
            read_counter(port, dir, cls, frags, bytes);
            lve_model_counter(port, dir, cls, model_frags, model_bytes);
            lve_log::check_value($sformatf("port %0d dir %0d class %0d fragments", port, dir, cls),
                                 model_frags, frags);
            lve_log::check_value($sformatf("port %0d dir %0d class %0d bytes", port, dir, cls),
                                 model_bytes, bytes);
            if (cls == int'(ERR_DEADLINE))
              lve_log::check(frags == 0 && bytes == 0,
                             $sformatf("port %0d dir %0d deadline counters", port, dir),
                             "no deadline miss under the rate contract",
                             $sformatf("%0d fragments, %0d bytes", frags, bytes));
            byte_sum += bytes;
            if (cls > 0 && (model_frags != 0 || model_bytes != 0)) irq_expected |= 1 << cls;
          end
          // rule 3: every input byte sent once or counted once
          lve_log::check_value($sformatf("port %0d dir %0d input bytes against counters", port, dir),
                               scoreboard.input_bytes[2*port+dir], byte_sum);
        end
      end
    endtask

    // Contract drops are the design's own, so classes none and contract are checked against
    // the output. Faults before the contract breaks keep their model counts.
    task check_loose_counters(int port, int dir, inout int irq_expected);
      int pd = 2 * port + dir;
      int contract = lve_reg("CLASS_CONTRACT");
      longint unsigned byte_sum = 0;
      longint unsigned other_bytes = 0;
      for (int cls = 1; cls < lve_reg("CLASSES"); cls++) begin
        longint unsigned frags, bytes;
        lve_model_counter(port, dir, cls, frags, bytes);
        if (cls != contract) other_bytes += bytes + scoreboard.loose_kept_bytes[pd][cls];
      end
      for (int cls = 0; cls < lve_reg("CLASSES"); cls++) begin
        longint unsigned frags, bytes, want_frags, want_bytes;
        read_counter(port, dir, cls, frags, bytes);
        lve_model_counter(port, dir, cls, want_frags, want_bytes);
        if (cls == 0) begin
          want_frags = scoreboard.loose_passed[pd];
          want_bytes = scoreboard.loose_bytes_out[pd];
        end else if (cls == contract) begin
          want_frags = scoreboard.loose_contract[pd];
          want_bytes = scoreboard.input_bytes[pd] - scoreboard.loose_bytes_out[pd] - other_bytes;
        end else begin
          want_bytes += scoreboard.loose_kept_bytes[pd][cls];
        end
        lve_log::check_value($sformatf("port %0d dir %0d class %0d fragments", port, dir, cls),
                             want_frags, frags);
        lve_log::check_value($sformatf("port %0d dir %0d class %0d bytes", port, dir, cls),
                             want_bytes, bytes);
        byte_sum += bytes;
        if (cls > 0 && (frags != 0 || bytes != 0)) irq_expected |= 1 << cls;
      end
      lve_log::check_value($sformatf("port %0d dir %0d input bytes against counters", port, dir),
                           scoreboard.input_bytes[pd], byte_sum);
    endtask

    // The key store bits of IRQ_STATUS that the model allows but does not require are left
    // out of the comparison.
    task final_checks();
      int irq_expected, irq_status, ecc_allowed, ecc_required;
      scoreboard.close_blocks();
      check_counters(irq_expected);
      for (int port = 0; port < ports; port++) ecc_check_counts(port, 1'b1);
      if (command_done_seen) irq_expected |= lve_reg("IRQ_CMD_DONE");
      ecc_required = lve_model_ecc_irq(ecc_allowed);
      apb.read(reg_addr("IRQ_STATUS"), irq_status);
      lve_log::check_value("IRQ_STATUS", irq_expected | ecc_required,
                           32'(irq_status & ~(ecc_allowed & ~ecc_required)));
      lve_log::check_value("model rule violations", 0, lve_model_violations());
      lve_log::check_value("commands judged while a slot's poisoning was open", 0,
                           lve_model_ecc_ambiguous());
      lve_log::check(command_mismatches == 0, "command results", "all as the model",
                     $sformatf("%0d differ", command_mismatches));
    endtask

    function void report_traffic();
      for (int pd = 0; pd < 2 * ports; pd++) begin
        lve_log::note($sformatf("pd %0d: %0d beats in, %0d out, %0d dropped, %0d bytes, %0d marks out",
                                pd, scoreboard.input_beats[pd], scoreboard.output_beats[pd],
                                scoreboard.dropped_beats[pd], scoreboard.input_bytes[pd],
                                scoreboard.frames_out[pd]));
      end
      lve_log::note($sformatf("%0d commands, %0d ok, %0d blocks encrypted by the model", commands,
                              commands_ok, lve_model_blocks()));
      lve_log::note($sformatf("latency of %0d unheld beats: min %0d max %0d, %0d beats held",
                              scoreboard.latency_beats, scoreboard.latency_min,
                              scoreboard.latency_max, scoreboard.held_beats));
    endfunction
  endclass

endpackage
