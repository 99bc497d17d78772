module tb_lve_selftest;

  import lve_pkg::*;

  localparam lve_cfg_t CFG = LVE_CFG_DEFAULT;
  localparam int PIPES = CFG.pipelines;
  localparam int PERIOD = 4;
  localparam int RUNS = 12;  // per case
  localparam int BOUND = 256;  // cycles from the issue to done
  localparam int SETTLE = 24;  // cycles watched after done

  localparam logic [KEY_W-1:0] FIPS_KEY = 128'h000102030405060708090a0b0c0d0e0f;
  localparam logic [BLOCK_W-1:0] FIPS_PLAIN = 128'h00112233445566778899aabbccddeeff;
  localparam logic [BLOCK_W-1:0] FIPS_CIPHER = 128'h69c4e0d86a7b0430d8cdb78070b4c55a;

  typedef enum int {
    CASE_GOOD,
    CASE_WRONG_BLOCK,
    CASE_SILENT,
    CASE_UNREQUESTED
  } case_e;

  localparam int CASES = 4;

  typedef struct {
    int                 due;
    logic [BLOCK_W-1:0] block;
    lve_ks_tag_t        tag;
  } result_t;

  // DUT
  logic                             clk;
  logic                             rst_n;
  logic                             hold;
  logic                             kat_valid;
  logic        [       KEY_W-1:0]   kat_key;
  logic        [     BLOCK_W-1:0]   kat_block;
  lve_ks_tag_t                      kat_tag   [PIPES];
  logic        [       PIPES-1:0]   res_valid;
  logic        [     BLOCK_W-1:0]   res_block [PIPES];
  lve_ks_tag_t                      res_tag   [PIPES];
  logic                             done;
  logic                             fail;

  lve_selftest #(
      .CFG(CFG)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .hold_o     (hold),
      .kat_valid_o(kat_valid),
      .kat_key_o  (kat_key),
      .kat_block_o(kat_block),
      .kat_tag_o  (kat_tag),
      .res_valid_i(res_valid),
      .res_block_i(res_block),
      .res_tag_i  (res_tag),
      .done_o     (done),
      .fail_o     (fail)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // CHECKS
  int passed;
  int failed;
  int slowest[CASES];

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // The stand-in pipeline knows only the FIPS-197 vector, so any other key or
  // plaintext comes back as a block that cannot match.
  function automatic logic [BLOCK_W-1:0] encrypt(logic [KEY_W-1:0] key, logic [BLOCK_W-1:0] plain);
    if (key == FIPS_KEY && plain == FIPS_PLAIN) return FIPS_CIPHER;
    return ~FIPS_CIPHER;
  endfunction

  task automatic clear_results();
    res_valid = '0;
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      res_block[pipe] = '0;
      res_tag[pipe]   = '0;
    end
  endtask

  // ONE RUN
  // Cycle 0 starts at the negative edge that releases the reset. Outputs are
  // sampled and inputs driven at the negative edge that starts each cycle.
  task automatic run(case_e kind);
    result_t pending[PIPES][$];
    int target;
    int flip;
    int early;
    int cycle;
    int issue_cycle;
    int issues;
    int done_cycle;
    int last_result;
    bit fail_at_done;
    string name;

    name = kind.name();
    target = $urandom_range(PIPES - 1);
    flip = $urandom_range(BLOCK_W - 1);
    early = $urandom_range(AES_LATENCY - 1, 1);
    issue_cycle = -1;
    issues = 0;
    done_cycle = -1;
    last_result = -1;
    fail_at_done = 1'b0;

    rst_n = 1'b0;
    clear_results();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < BOUND + SETTLE; cycle++) begin
      // Request
      if (kat_valid) begin
        issues++;
        check(issues == 1, $sformatf("%s: second issue in cycle %0d", name, cycle));
        check(kat_key == FIPS_KEY, $sformatf("%s: key %h", name, kat_key));
        check(kat_block == FIPS_PLAIN, $sformatf("%s: plaintext %h", name, kat_block));
        check(hold, $sformatf("%s: scheduler not held during the issue", name));
        check(done_cycle < 0, $sformatf("%s: issue after done", name));
        if (issues == 1) begin
          issue_cycle = cycle;
          for (int pipe = 0; pipe < PIPES; pipe++) begin
            automatic result_t result;
            check(kat_tag[pipe].kat, $sformatf("%s: pipeline %0d tag without kat", name, pipe));
            result.due = cycle + AES_LATENCY;
            result.block = encrypt(kat_key, kat_block);
            result.tag = kat_tag[pipe];
            if (pipe == target && kind == CASE_WRONG_BLOCK) result.block[flip] ^= 1'b1;
            if (pipe == target && kind == CASE_UNREQUESTED) begin
              automatic result_t extra = result;
              extra.due = cycle + early;
              pending[pipe].push_back(extra);
            end
            if (!(pipe == target && kind == CASE_SILENT)) pending[pipe].push_back(result);
            if (result.due > last_result) last_result = result.due;
          end
        end
      end

      // Status
      if (fail) check(done, $sformatf("%s: fail without done in cycle %0d", name, cycle));
      if (done_cycle < 0 && done) begin
        done_cycle = cycle;
        fail_at_done = fail;
        check(issue_cycle >= 0, $sformatf("%s: done without an issue", name));
        check(cycle >= last_result, $sformatf(
              "%s: done in cycle %0d, before the result due in cycle %0d", name, cycle, last_result));
        check(cycle >= issue_cycle + AES_LATENCY, $sformatf(
              "%s: done %0d cycles after the issue, below the pipeline latency", name,
              cycle - issue_cycle));
        check(fail == (kind != CASE_GOOD), $sformatf("%s: done with fail %0b", name, fail));
        if (cycle - issue_cycle > slowest[kind]) slowest[kind] = cycle - issue_cycle;
      end else if (done_cycle >= 0) begin
        check(done, $sformatf("%s: done fell in cycle %0d", name, cycle));
        check(fail == fail_at_done, $sformatf("%s: fail changed after done", name));
        check(!hold, $sformatf("%s: scheduler still held %0d cycles after done", name,
                               cycle - done_cycle));
        if (cycle - done_cycle >= SETTLE) break;
      end

      // Results
      clear_results();
      for (int pipe = 0; pipe < PIPES; pipe++) begin
        if (pending[pipe].size() != 0 && pending[pipe][0].due == cycle) begin
          automatic result_t result = pending[pipe].pop_front();
          res_valid[pipe] = 1'b1;
          res_block[pipe] = result.block;
          res_tag[pipe]   = result.tag;
        end
      end
      @(negedge clk);
    end

    check(issues == 1, $sformatf("%s: %0d issues", name, issues));
    check(done_cycle >= 0 && done_cycle - issue_cycle <= BOUND, $sformatf(
          "%s: no done within %0d cycles of the issue", name, BOUND));
  endtask

  // SEQUENCE
  initial begin
    passed = 0;
    failed = 0;
    for (int kind = 0; kind < CASES; kind++) slowest[kind] = 0;
    rst_n = 1'b1;
    clear_results();
    #1;

    for (int pass = 0; pass < RUNS; pass++) begin
      for (int kind = 0; kind < CASES; kind++) run(case_e'(kind));
    end

    for (int kind = 0; kind < CASES; kind++) begin
      automatic case_e named = case_e'(kind);
      $display("%s: done at most %0d cycles after the issue (bound %0d)", named.name(),
               slowest[kind], BOUND);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
