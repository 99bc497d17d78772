// Gate-level reset check: control outputs of the layout netlist are known after reset.
module lve_gate_reset_tb;

  import lve_pkg::*;

  localparam lve_cfg_t CFG = LVE_CFG_LAYOUT;
  localparam int unsigned P = CFG.ports;
  localparam int unsigned HALF_PERIOD = 938;
  localparam int unsigned SYNC_CYCLES = 2;  // reset synchronizer stages
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [31:0] ID_VALUE = 32'h4C56_4530;

  logic                            clk;
  logic                            rst_n;

  logic [P-1:0]                    s_ds_tvalid;
  logic [P-1:0]                    s_ds_tready;
  logic [P-1:0][DATA_W-1:0]        s_ds_tdata;
  logic [P-1:0][KEEP_W-1:0]        s_ds_tkeep;
  logic [P-1:0]                    s_ds_tlast;
  logic [P-1:0][TUSER_W-1:0]       s_ds_tuser;
  logic [P-1:0]                    m_ds_tvalid;
  logic [P-1:0]                    m_ds_tready;
  logic [P-1:0][DATA_W-1:0]        m_ds_tdata;
  logic [P-1:0][KEEP_W-1:0]        m_ds_tkeep;
  logic [P-1:0]                    m_ds_tlast;
  logic [P-1:0][TUSER_W-1:0]       m_ds_tuser;
  logic [P-1:0]                    s_us_tvalid;
  logic [P-1:0]                    s_us_tready;
  logic [P-1:0][DATA_W-1:0]        s_us_tdata;
  logic [P-1:0][KEEP_W-1:0]        s_us_tkeep;
  logic [P-1:0]                    s_us_tlast;
  logic [P-1:0][TUSER_W-1:0]       s_us_tuser;
  logic [P-1:0]                    m_us_tvalid;
  logic [P-1:0]                    m_us_tready;
  logic [P-1:0][DATA_W-1:0]        m_us_tdata;
  logic [P-1:0][KEEP_W-1:0]        m_us_tkeep;
  logic [P-1:0]                    m_us_tlast;
  logic [P-1:0][TUSER_W-1:0]       m_us_tuser;

  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic [11:0]                     paddr;
  logic [31:0]                     pwdata;
  logic [3:0]                      pstrb;
  logic [2:0]                      pprot;
  logic [31:0]                     prdata;
  logic                            pready;
  logic                            pslverr;
  logic                            irq;

  int unsigned                     reset_cycles;
  int unsigned                     run_cycles;
  int unsigned                     checks;
  int unsigned                     errors;
  int unsigned                     failures[string];  // by output
  bit                              armed;
  bit                              in_reset;
  int unsigned                     since_release;  // falling edges checked
  int unsigned                     release_edges;  // rising edges seen

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // DEVICE UNDER TEST
  lve_top_layout dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .s_ds_tvalid_i(s_ds_tvalid),
    .s_ds_tready_o(s_ds_tready),
    .s_ds_tdata_i (s_ds_tdata),
    .s_ds_tkeep_i (s_ds_tkeep),
    .s_ds_tlast_i (s_ds_tlast),
    .s_ds_tuser_i (s_ds_tuser),
    .m_ds_tvalid_o(m_ds_tvalid),
    .m_ds_tready_i(m_ds_tready),
    .m_ds_tdata_o (m_ds_tdata),
    .m_ds_tkeep_o (m_ds_tkeep),
    .m_ds_tlast_o (m_ds_tlast),
    .m_ds_tuser_o (m_ds_tuser),
    .s_us_tvalid_i(s_us_tvalid),
    .s_us_tready_o(s_us_tready),
    .s_us_tdata_i (s_us_tdata),
    .s_us_tkeep_i (s_us_tkeep),
    .s_us_tlast_i (s_us_tlast),
    .s_us_tuser_i (s_us_tuser),
    .m_us_tvalid_o(m_us_tvalid),
    .m_us_tready_i(m_us_tready),
    .m_us_tdata_o (m_us_tdata),
    .m_us_tkeep_o (m_us_tkeep),
    .m_us_tlast_o (m_us_tlast),
    .m_us_tuser_o (m_us_tuser),
    .psel_i       (psel),
    .penable_i    (penable),
    .pwrite_i     (pwrite),
    .paddr_i      (paddr),
    .pwdata_i     (pwdata),
    .pstrb_i      (pstrb),
    .pprot_i      (pprot),
    .prdata_o     (prdata),
    .pready_o     (pready),
    .pslverr_o    (pslverr),
    .irq_o        (irq)
  );

  // CHECKS
  // Only the first failure of each output is printed, and the count of each
  // at the end.
  function automatic void check(bit ok, string name, string detail);
    checks++;
    if (!ok) begin
      errors++;
      if (!failures.exists(name)) begin
        failures[name] = 0;
        $error("%s: %s %s", in_reset ? "in reset" : $sformatf("cycle %0d after release", since_release),
               name, detail);
      end
      failures[name]++;
    end
  endfunction

  always @(posedge clk) if (armed && !in_reset) release_edges++;

  // Outputs are sampled on the falling edge, half a cycle after they settle.
  always @(negedge clk) begin
    if (armed && (in_reset || release_edges < SYNC_CYCLES)) begin
      check(s_ds_tready === '0, "s_ds_tready_o", $sformatf("is %b, not low", s_ds_tready));
      check(s_us_tready === '0, "s_us_tready_o", $sformatf("is %b, not low", s_us_tready));
      check(m_ds_tvalid === '0, "m_ds_tvalid_o", $sformatf("is %b, not low", m_ds_tvalid));
      check(m_us_tvalid === '0, "m_us_tvalid_o", $sformatf("is %b, not low", m_us_tvalid));
      check(pready === 1'b0, "pready_o", $sformatf("is %b, not low", pready));
    end
    if (armed && !in_reset) begin
      check(!$isunknown(s_ds_tready), "s_ds_tready_o", $sformatf("is %b", s_ds_tready));
      check(!$isunknown(s_us_tready), "s_us_tready_o", $sformatf("is %b", s_us_tready));
      check(!$isunknown(m_ds_tvalid), "m_ds_tvalid_o", $sformatf("is %b", m_ds_tvalid));
      check(!$isunknown(m_ds_tlast), "m_ds_tlast_o", $sformatf("is %b", m_ds_tlast));
      check(!$isunknown(m_us_tvalid), "m_us_tvalid_o", $sformatf("is %b", m_us_tvalid));
      check(!$isunknown(m_us_tlast), "m_us_tlast_o", $sformatf("is %b", m_us_tlast));
      check(!$isunknown(pready), "pready_o", $sformatf("is %b", pready));
      check(!$isunknown(pslverr), "pslverr_o", $sformatf("is %b", pslverr));
      check(!$isunknown(irq), "irq_o", $sformatf("is %b", irq));
      since_release++;
    end
  end

  // APB READ
  task automatic apb_read(input logic [11:0] address, output logic [31:0] data,
                          output logic error);
    @(negedge clk);
    psel = 1'b1;
    paddr = address;
    pwrite = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    #(HALF_PERIOD / 2);
    data = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // TEST
  initial begin
    logic [31:0] data;
    logic        error;
    bit          ready;

    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 8;
    if (!$value$plusargs("CYCLES=%d", run_cycles)) run_cycles = 1000;

    s_ds_tvalid = '0;
    s_ds_tdata = '0;
    s_ds_tkeep = '0;
    s_ds_tlast = '0;
    s_ds_tuser = '0;
    m_ds_tready = '1;
    s_us_tvalid = '0;
    s_us_tdata = '0;
    s_us_tkeep = '0;
    s_us_tlast = '0;
    s_us_tuser = '0;
    m_us_tready = '1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    // The reset starts high and falls after one time unit, so that the
    // asynchronous clears see an edge. RESET_CYCLES=0 leaves it high, which
    // shows the check failing.
    rst_n = 1'b1;
    in_reset = reset_cycles != 0;
    #1 armed = 1'b1;
    if (reset_cycles != 0) begin
      rst_n = 1'b0;
      repeat (reset_cycles) @(posedge clk);
      @(negedge clk);
      #1 rst_n = 1'b1;
      in_reset = 1'b0;
    end

    // Poll STATUS until the self-test and the clearing sweep are done.
    ready = 1'b0;
    while (since_release < run_cycles) begin
      apb_read(ADDR_STATUS, data, error);
      check(!$isunknown(data), "STATUS", $sformatf("read %h", data));
      check(error === 1'b0, "STATUS", "read ended with PSLVERR");
      if (data[0] === 1'b1 && !ready) begin
        ready = 1'b1;
        $display("ready %0d cycles after release", since_release);
        check(data[2] === 1'b0, "STATUS", "shows a failed self-test");
        apb_read(ADDR_ID, data, error);
        check(data === ID_VALUE, "ID", $sformatf("read %h", data));
      end
      repeat (4) @(negedge clk);
    end
    check(ready, "STATUS", $sformatf("not ready %0d cycles after release", run_cycles));
    check(s_ds_tready === '1, "s_ds_tready_o", $sformatf("is %b after ready", s_ds_tready));
    check(s_us_tready === '1, "s_us_tready_o", $sformatf("is %b after ready", s_us_tready));

    foreach (failures[name]) $display("%s: %0d failed checks", name, failures[name]);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "reset check failed");
    $finish;
  end

endmodule
