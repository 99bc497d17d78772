module lve_tb_top;

  import lve_pkg::*;
  import lve_tb_pkg::*;
  import lve_tb_tests_pkg::*;
  import lve_tb_mc_pkg::*;
  import lve_tb_seed_pkg::*;
  import lve_tb_stream_pkg::*;
  import lve_tb_command_pkg::*;

`ifdef LVE_CFG_SMOKE
  localparam lve_cfg_t CFG = LVE_CFG_SMOKE;
`elsif LVE_CFG_SMOKE_MASKED
  localparam lve_cfg_t CFG = LVE_CFG_SMOKE_MASKED;
`elsif LVE_CFG_ONU
  localparam lve_cfg_t CFG = LVE_CFG_ONU;
`elsif LVE_CFG_LAYOUT
  localparam lve_cfg_t CFG = LVE_CFG_LAYOUT;
`elsif LVE_CFG_25G
  localparam lve_cfg_t CFG = LVE_CFG_25G;
`else
  localparam lve_cfg_t CFG = LVE_CFG_DEFAULT;
`endif
  localparam int unsigned P = CFG.ports;
  localparam int unsigned RX_DIR = CFG.role == ROLE_ONU ? 0 : 1;
  localparam int unsigned HALF_PERIOD = 938;  // 533 MHz
  localparam int unsigned BEAT_W = cfg_data_w(CFG);
  localparam int unsigned LANES = CFG.beat_bytes;

  logic clk;

  lve_tb_ctl_if ctl (.clk(clk));
  lve_apb_if apb (.clk(clk));
  lve_stream_if ds_in (.clk(clk));
  lve_stream_if ds_out (.clk(clk));
  lve_stream_if us_in (.clk(clk));
  lve_stream_if us_out (.clk(clk));

  // CLOCK AND CYCLE COUNT
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  initial ctl.cycle = 0;
  always @(posedge clk) ctl.cycle <= ctl.cycle + 1;

  // BEAT LANES
  // The stream interfaces are 16 bytes wide, and a build of 8-byte beats uses their low half.
  logic [P-1:0][BEAT_W-1:0] ds_in_data, ds_out_data, us_in_data, us_out_data;
  logic [P-1:0][ LANES-1:0] ds_in_keep, ds_out_keep, us_in_keep, us_out_keep;

  for (genvar port = 0; port < P; port++) begin : g_lanes
    assign ds_in_data[port]   = ds_in.tdata[port][BEAT_W-1:0];
    assign ds_in_keep[port]   = ds_in.tkeep[port][LANES-1:0];
    assign us_in_data[port]   = us_in.tdata[port][BEAT_W-1:0];
    assign us_in_keep[port]   = us_in.tkeep[port][LANES-1:0];
    assign ds_out.tdata[port] = DATA_W'(ds_out_data[port]);
    assign ds_out.tkeep[port] = KEEP_W'(ds_out_keep[port]);
    assign us_out.tdata[port] = DATA_W'(us_out_data[port]);
    assign us_out.tkeep[port] = KEEP_W'(us_out_keep[port]);
  end

  // DEVICE UNDER TEST
`ifdef LVE_NETLIST
  lve_top_layout dut (
`elsif LVE_CFG_ONU
  lve_top_onu dut (
`elsif LVE_CFG_SMOKE_MASKED
  lve_top_smoke_masked dut (
`elsif LVE_CFG_25G
  lve_top_25g #(
    .CFG(CFG)
  ) dut (
`else
  lve_top #(
    .CFG(CFG)
  ) dut (
`endif
    .clk_i        (clk),
    .rst_ni       (ctl.rst_n),
    .s_ds_tvalid_i(ds_in.tvalid[P-1:0]),
    .s_ds_tready_o(ds_in.tready[P-1:0]),
    .s_ds_tdata_i (ds_in_data),
    .s_ds_tkeep_i (ds_in_keep),
    .s_ds_tlast_i (ds_in.tlast[P-1:0]),
    .s_ds_tuser_i (ds_in.tuser[P-1:0]),
    .m_ds_tvalid_o(ds_out.tvalid[P-1:0]),
    .m_ds_tready_i(ds_out.tready[P-1:0]),
    .m_ds_tdata_o (ds_out_data),
    .m_ds_tkeep_o (ds_out_keep),
    .m_ds_tlast_o (ds_out.tlast[P-1:0]),
    .m_ds_tuser_o (ds_out.tuser[P-1:0]),
    .s_us_tvalid_i(us_in.tvalid[P-1:0]),
    .s_us_tready_o(us_in.tready[P-1:0]),
    .s_us_tdata_i (us_in_data),
    .s_us_tkeep_i (us_in_keep),
    .s_us_tlast_i (us_in.tlast[P-1:0]),
    .s_us_tuser_i (us_in.tuser[P-1:0]),
    .m_us_tvalid_o(us_out.tvalid[P-1:0]),
    .m_us_tready_i(us_out.tready[P-1:0]),
    .m_us_tdata_o (us_out_data),
    .m_us_tkeep_o (us_out_keep),
    .m_us_tlast_o (us_out.tlast[P-1:0]),
    .m_us_tuser_o (us_out.tuser[P-1:0]),
    .psel_i       (apb.psel),
    .penable_i    (apb.penable),
    .pwrite_i     (apb.pwrite),
    .paddr_i      (apb.paddr),
    .pwdata_i     (apb.pwdata),
    .pstrb_i      (apb.pstrb),
    .pprot_i      (apb.pprot),
    .prdata_o     (apb.prdata),
    .pready_o     (apb.pready),
    .pslverr_o    (apb.pslverr),
    .irq_o        (apb.irq)
  );

  // Absent ports stay quiet.
  if (P < MAX_PORTS) begin : g_unused
    assign ds_in.tready[MAX_PORTS-1:P]   = '0;
    assign us_in.tready[MAX_PORTS-1:P]   = '0;
    assign ds_out.tvalid[MAX_PORTS-1:P]  = '0;
    assign ds_out.tdata[MAX_PORTS-1:P]   = '0;
    assign ds_out.tkeep[MAX_PORTS-1:P]   = '0;
    assign ds_out.tlast[MAX_PORTS-1:P]   = '0;
    assign ds_out.tuser[MAX_PORTS-1:P]   = '0;
    assign us_out.tvalid[MAX_PORTS-1:P]  = '0;
    assign us_out.tdata[MAX_PORTS-1:P]   = '0;
    assign us_out.tkeep[MAX_PORTS-1:P]   = '0;
    assign us_out.tlast[MAX_PORTS-1:P]   = '0;
    assign us_out.tuser[MAX_PORTS-1:P]   = '0;
  end

  // RECEIVE LINE CONTRACT
  // The windowed contract of 16-byte beats is checked on the stimulus, so that a contract
  // error of the engine can never come from the testbench. A test that breaks it on purpose
  // exempts the port.
  if (LANES == 16) begin : g_line
    for (genvar port = 0; port < P; port++) begin : g_port
      lve_tb_line_check #(
          .LANES(LANES)
      ) u_check (
          .clk   (clk),
          .rst_n (ctl.rst_n),
          .exempt(ctl.line_exempt[port]),
          .port  (port),
          .valid (RX_DIR == 0 ? ds_in.tvalid[port] : us_in.tvalid[port]),
          .keep  (RX_DIR == 0 ? ds_in_keep[port] : us_in_keep[port]),
          .last  (RX_DIR == 0 ? ds_in.tlast[port] : us_in.tlast[port])
      );
    end
  end

  // RECEIVE OUTPUT TREADY
  // The engine ignores the receive output's TREADY, and the harness must tie it high.
  if (RX_DIR == 0) begin : g_rx_ds
    assert property (@(posedge clk) ds_out.tready[P-1:0] == '1)
    else lve_log::fail("DS output TREADY of the receive direction", "1", "0");
  end else begin : g_rx_us
    assert property (@(posedge clk) us_out.tready[P-1:0] == '1)
    else lve_log::fail("US output TREADY of the receive direction", "1", "0");
  end

  // MERGE PROBE
  // Every port's merge is watched through its queue pushes and pops, and the
  // waits are counted from the cycle after the push, when the op could first
  // leave. The counts go to the merge_worst test.
`ifndef LVE_NETLIST
`ifdef LVE_CFG_ONU
`define LVE_TB_MERGE dut.u_top.g_port[port].u_port_ctrl.u_merge
`elsif LVE_CFG_SMOKE_MASKED
`define LVE_TB_MERGE dut.u_top.g_port[port].u_port_ctrl.u_merge
`elsif LVE_CFG_25G
`define LVE_TB_MERGE dut.u_top.g_port[port].u_port_ctrl.u_merge
`else
`define LVE_TB_MERGE dut.g_port[port].u_port_ctrl.u_merge
`endif
  initial lve_merge_probe::present = 1'b1;

  for (genvar port = 0; port < P; port++) begin : g_merge_probe
    longint unsigned tx_pushed[$];
    longint unsigned rx_pushed[$];
    logic tx_push, tx_pop, rx_push, rx_pop;

    assign tx_push = RX_DIR == 0 ? `LVE_TB_MERGE.us_op_valid_i : `LVE_TB_MERGE.ds_op_valid_i;
    assign tx_pop  = RX_DIR == 0 ? `LVE_TB_MERGE.us_op_pop_o : `LVE_TB_MERGE.ds_op_pop_o;
    assign rx_push = RX_DIR == 0 ? `LVE_TB_MERGE.ds_op_valid_i : `LVE_TB_MERGE.us_op_valid_i;
    assign rx_pop  = RX_DIR == 0 ? `LVE_TB_MERGE.ds_op_pop_o : `LVE_TB_MERGE.us_op_pop_o;

    always @(negedge clk) begin
      int wait_cycles;
      if (!ctl.rst_n) begin
        tx_pushed.delete();
        rx_pushed.delete();
      end else begin
        if (tx_pop && tx_pushed.size() != 0) begin
          wait_cycles = int'(ctl.cycle - tx_pushed.pop_front()) - 1;
          if (wait_cycles > lve_merge_probe::tx_wait_max) lve_merge_probe::tx_wait_max = wait_cycles;
          lve_merge_probe::tx_pops++;
          if (rx_pushed.size() != 0) begin
            lve_merge_probe::aged_pops++;
            if (wait_cycles < lve_merge_probe::aged_wait_min)
              lve_merge_probe::aged_wait_min = wait_cycles;
          end
        end
        if (rx_pop && rx_pushed.size() != 0) begin
          wait_cycles = int'(ctl.cycle - rx_pushed.pop_front()) - 1;
          if (wait_cycles > lve_merge_probe::rx_wait_max) lve_merge_probe::rx_wait_max = wait_cycles;
        end
        if (tx_push) tx_pushed.push_back(ctl.cycle);
        if (rx_push) rx_pushed.push_back(ctl.cycle);
      end
    end
  end
`undef LVE_TB_MERGE
`endif

  // KEY STORE BACKDOOR
  // A request from the testbench inverts the masked stored positions of one row at the falling
  // edge, between two RAM accesses. The netlist has no hierarchy to reach into. The ONU build
  // holds its two unicast rows in flops, and a request for a row that the build does not hold
  // stops the run.
`ifndef LVE_NETLIST
`ifdef LVE_CFG_ONU
`define LVE_TB_KEY_STORE dut.u_top.g_port[port].u_port_ctrl.u_key_store
`define LVE_TB_KEY_ROW `LVE_TB_KEY_STORE.u_key_ram.g_flops.mem_q
`elsif LVE_CFG_SMOKE_MASKED
`define LVE_TB_KEY_STORE dut.u_top.g_port[port].u_port_ctrl.u_key_store
`define LVE_TB_KEY_ROW `LVE_TB_KEY_STORE.u_key_ram.g_macros.g_rows[0].g_columns[0].g_256x128.u_macro.mem
`elsif LVE_CFG_25G
`define LVE_TB_KEY_STORE dut.u_top.g_port[port].u_port_ctrl.u_key_store
`define LVE_TB_KEY_ROW `LVE_TB_KEY_STORE.u_key_ram.g_macros.g_rows[0].g_columns[0].g_256x128.u_macro.mem
`else
`define LVE_TB_KEY_STORE dut.g_port[port].u_port_ctrl.u_key_store
`define LVE_TB_KEY_ROW `LVE_TB_KEY_STORE.u_key_ram.g_macros.g_rows[0].g_columns[0].g_256x128.u_macro.mem
`endif
`define LVE_TB_CHECK_ROW `LVE_TB_KEY_STORE.u_check_ram.g_flops.mem_q
  localparam int unsigned UNICAST_ROWS = 2 * CFG.onus;

  for (genvar port = 0; port < P; port++) begin : g_backdoor
    always @(negedge clk) begin
      if (ctl.flip_request && ctl.flip_port == port) begin
        if (ctl.flip_row < UNICAST_ROWS) begin
          `LVE_TB_KEY_ROW[ctl.flip_row] = `LVE_TB_KEY_ROW[ctl.flip_row] ^ ctl.flip_mask[KEY_W-1:0];
          `LVE_TB_CHECK_ROW[ctl.flip_row] =
              `LVE_TB_CHECK_ROW[ctl.flip_row] ^ ctl.flip_mask[ECC_CODE_W-1:KEY_W];
        end else if (ctl.flip_row >= ECC_BCAST_ROW && ctl.flip_row < ECC_ROWS) begin
          `LVE_TB_KEY_STORE.bcast_code_q[ctl.flip_row - ECC_BCAST_ROW] =
              `LVE_TB_KEY_STORE.bcast_code_q[ctl.flip_row - ECC_BCAST_ROW] ^ ctl.flip_mask;
        end else begin
          $fatal(1, "seed=%0d backdoor flip into row %0d of port %0d, absent from this build",
                 lve_log::seed, ctl.flip_row, port);
        end
        ctl.flip_request = 1'b0;
      end
    end
  end
`undef LVE_TB_KEY_STORE
`undef LVE_TB_KEY_ROW
`undef LVE_TB_CHECK_ROW
`endif

  // SESSION-KEY STORE BACKDOOR
  // Row port * ONUs + ONU of the store's RAM, inverted at the falling edge like a key store row.
  // Up to 4,096 bits the RAM is flops, and above it macros of 256 rows and 64 stored bits. The
  // file list of a build whose RTL holds the store defines LVE_TB_SK_BACKDOOR, and a test that
  // needs the backdoor stops without it.
  localparam int unsigned SK_ROWS = P * CFG.onus;

  initial lve_sk_door::onus = CFG.onus;

`ifdef LVE_TB_SK_BACKDOOR
`ifdef LVE_CFG_ONU
`define LVE_TB_SK_RAM dut.u_top.u_mc_unit.u_sk_store.u_ram
`elsif LVE_CFG_SMOKE_MASKED
`define LVE_TB_SK_RAM dut.u_top.u_mc_unit.u_sk_store.u_ram
`elsif LVE_CFG_25G
`define LVE_TB_SK_RAM dut.u_top.u_mc_unit.u_sk_store.u_ram
`else
`define LVE_TB_SK_RAM dut.u_mc_unit.u_sk_store.u_ram
`endif
  initial lve_sk_door::present = 1'b1;

  if (SK_ROWS * 144 <= lve_pkg::RAM_FLOP_MAX_BITS) begin : g_sk_flops
    always @(negedge clk)
      if (lve_sk_door::request)
        `LVE_TB_SK_RAM.g_flops.mem_q[lve_sk_door::row] =
            `LVE_TB_SK_RAM.g_flops.mem_q[lve_sk_door::row] ^ lve_sk_door::mask[143:0];
  end else begin : g_sk_macros
    // The store keeps macro address 255 at zero, and the key row of that address in a flop.
    localparam int unsigned SK_SPARE_ROWS = SK_ROWS / 256;

    for (genvar tile = 0; tile < (SK_ROWS + 255) / 256; tile++) begin : g_tile
      for (genvar column = 0; column < 3; column++) begin : g_column
        always @(negedge clk)
          if (lve_sk_door::request && lve_sk_door::row / 256 == tile &&
              (SK_SPARE_ROWS == 0 || lve_sk_door::row % 256 != 255))
            `LVE_TB_SK_RAM.g_macros.g_rows[tile].g_columns[column].g_256x64.u_macro.mem[lve_sk_door::row % 256] =
                `LVE_TB_SK_RAM.g_macros.g_rows[tile].g_columns[column].g_256x64.u_macro.mem[lve_sk_door::row % 256]
                ^ lve_sk_door::mask[64*column+:64];
      end
    end

    if (SK_SPARE_ROWS > 0) begin : g_spare
      always @(negedge clk)
        if (lve_sk_door::request && lve_sk_door::row % 256 == 255)
          `LVE_TB_SK_RAM.g_macros.g_spare.mem_q[lve_sk_door::row / 256] =
              `LVE_TB_SK_RAM.g_macros.g_spare.mem_q[lve_sk_door::row / 256] ^ lve_sk_door::mask[143:0];
    end
  end
`undef LVE_TB_SK_RAM
`endif

  // TEST
  initial begin
    string           name;
    int unsigned     seed;
    longint unsigned cycles;
    lve_env          env;
    lve_test         test;

    if (!$value$plusargs("LVE_TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    lve_log::seed = seed;
    lve_log::ctl = ctl;

    // A falling edge, so that asynchronous resets act before the first clock edge.
    ctl.rst_n = 1'b1;
    #1 ctl.rst_n = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    for (int port = 0; port < MAX_PORTS; port++) begin
      ds_in.tvalid[port] = 1'b0;
      us_in.tvalid[port] = 1'b0;
      ds_out.tready[port] = 1'b1;
      us_out.tready[port] = 1'b1;
    end

    ctl.line_exempt = '0;
    env = new(ctl, apb, ds_in, ds_out, us_in, us_out, P, CFG.pipelines, CFG.latency,
              CFG.role == ROLE_ONU, CFG.beat_bytes, CFG.masked);
    env.cls_rows = CFG.cls_rows;
    env.stash = CFG.stash;
`ifdef LVE_NETLIST
    env.backdoor = 1'b0;
`endif
    test = lve_test_factory(name, env);
    if (test == null) test = lve_mc_test_factory(name, env);
    if (test == null) test = lve_seed_test_factory(name, env);
    if (test == null) test = lve_stream_test_factory(name, env);
    if (test == null) test = lve_command_test_factory(name, env);
    if (test == null) $fatal(1, "unknown test %s", name);
    if ($value$plusargs("CYCLES=%d", cycles)) test.cycles = cycles;
    void'($value$plusargs("TRACE=%d", env.scoreboard.trace_pd));
    void'($value$plusargs("MAX_ERRORS=%d", lve_log::max_errors));

    fork
      env.scoreboard.run();
      watchdog(env, test);
    join_none

    $display("seed=%0d test %s on %0d ports, %0d pipelines, %0d-byte beats, role %s%s", seed, name,
             P, CFG.pipelines, CFG.beat_bytes, CFG.role == ROLE_ONU ? "ONU" : "OLT",
             CFG.masked ? ", masked" : "");
    test.body();

    $display("%0d passed, %0d failed", lve_log::checks - lve_log::errors, lve_log::errors);
    if (lve_log::errors != 0) $fatal(1, "seed=%0d test %s failed", seed, name);
    $finish;
  end

  // WATCHDOG
  task automatic watchdog(lve_env env, lve_test test);
    forever begin
      @(posedge clk);
      if (ctl.cycle > env.progress + test.stall_limit)
        $fatal(1, "seed=%0d cycle=%0d no progress since cycle %0d", lve_log::seed, ctl.cycle,
               env.progress);
      if (ctl.cycle > test.cycle_limit)
        $fatal(1, "seed=%0d cycle=%0d test overran its limit of %0d cycles", lve_log::seed,
               ctl.cycle, test.cycle_limit);
    end
  endtask

endmodule
