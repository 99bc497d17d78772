module tb_lve_pid_classifier;

  import lve_pkg::*;
  import tb_lve_pid_classifier_pkg::*;

  localparam int unsigned PERIOD = 4;
  localparam int unsigned TIMEOUT_CYCLES = 400_000;
  localparam int ROWS = 256;
  localparam int SMALL_ROWS = 16;

  localparam lve_cfg_t SMALL_CFG = LVE_CFG_ONU;

  typedef env#(ROWS) env_t;
  typedef env#(SMALL_ROWS) small_env_t;

  logic clk;

  tb_lve_pid_classifier_if bus (.clk(clk));
  tb_lve_pid_classifier_if small_bus (.clk(clk));

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  initial begin
    bus.req_valid = 1'b0;
    small_bus.req_valid = 1'b0;
    bus.rst_n = 1'b1;
    small_bus.rst_n = 1'b1;
    #1 bus.rst_n = 1'b0;
    small_bus.rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(PERIOD / 4) bus.rst_n = 1'b1;
    small_bus.rst_n = 1'b1;
  end

  if (SMALL_CFG.cls_rows != SMALL_ROWS || SMALL_CFG.stash != STASH) begin : g_small_check
    $error("the small table's run expects %0d rows and a stash of %0d", SMALL_ROWS, STASH);
  end

  lve_pid_classifier #(
      .CFG(LVE_CFG_DEFAULT)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (bus.rst_n),
      .req_ready_o   (bus.req_ready),
      .req_valid_i   (bus.req_valid),
      .req_op_i      (bus.req_op),
      .req_port_id_i (bus.req_port_id),
      .req_entry_i   (bus.req_entry),
      .req_row_i     (bus.req_row),
      .rsp_valid_o   (bus.rsp_valid),
      .rsp_hit_o     (bus.rsp_hit),
      .rsp_entry_o   (bus.rsp_entry),
      .rsp_result_o  (bus.rsp_result),
      .rsp_in_stash_o(bus.rsp_in_stash),
      .rsp_way_o     (bus.rsp_way),
      .rsp_row_o     (bus.rsp_row)
  );

  lve_pid_classifier #(
      .CFG(SMALL_CFG)
  ) u_small_dut (
      .clk_i         (clk),
      .rst_ni        (small_bus.rst_n),
      .req_ready_o   (small_bus.req_ready),
      .req_valid_i   (small_bus.req_valid),
      .req_op_i      (small_bus.req_op),
      .req_port_id_i (small_bus.req_port_id),
      .req_entry_i   (small_bus.req_entry),
      .req_row_i     (small_bus.req_row),
      .rsp_valid_o   (small_bus.rsp_valid),
      .rsp_hit_o     (small_bus.rsp_hit),
      .rsp_entry_o   (small_bus.rsp_entry),
      .rsp_result_o  (small_bus.rsp_result),
      .rsp_in_stash_o(small_bus.rsp_in_stash),
      .rsp_way_o     (small_bus.rsp_way),
      .rsp_row_o     (small_bus.rsp_row)
  );

  // TABLE AUDIT
  // Compare every RAM word and stash entry with the model, which also checks
  // the packing of entry 0 in the low bits and the choice of the lower free
  // entry, neither of which a response shows.
  localparam int unsigned WORD_W = 64;

  function automatic logic [WORD_W-1:0] ram_word(int way, int row);
    case (way)
      0: return u_dut.g_ways[0].u_ram.g_macros.g_rows[0].g_columns[0].g_256x64.u_macro.mem[row];
      1: return u_dut.g_ways[1].u_ram.g_macros.g_rows[0].g_columns[0].g_256x64.u_macro.mem[row];
      2: return u_dut.g_ways[2].u_ram.g_macros.g_rows[0].g_columns[0].g_256x64.u_macro.mem[row];
      default:
      return u_dut.g_ways[3].u_ram.g_macros.g_rows[0].g_columns[0].g_256x64.u_macro.mem[row];
    endcase
  endfunction

  function automatic void audit(env_t tests, string after);
    int unsigned wrong = 0;
    for (int w = 0; w < WAYS; w++) begin
      for (int r = 0; r < ROWS; r++) begin
        logic [WORD_W-1:0] expected;
        logic [WORD_W-1:0] seen;
        expected = WORD_W'({tests.model.rows[w][r][1], tests.model.rows[w][r][0]});
        seen = ram_word(w, r);
        if (seen !== expected) begin
          wrong++;
          if (wrong <= 4) begin
            tests.fail(
                $sformatf(
                "after %s, way %0d row %0d holds %h, expected %h", after, w, r, seen, expected));
          end
        end
      end
    end
    for (int s = 0; s < STASH; s++) begin
      if (u_dut.stash_q[s] !== tests.model.stash[s]) begin
        wrong++;
        tests.fail($sformatf(
                   "after %s, stash %0d holds %h, expected %h",
                   after,
                   s,
                   u_dut.stash_q[s],
                   tests.model.stash[s]
                   ));
      end
    end
    if (wrong == 0) tests.passed++;
  endfunction

  // The small table is in flops, one pair of entries a word.
  localparam int unsigned PAIR_W = 2 * CLS_ENTRY_W;

  function automatic logic [PAIR_W-1:0] small_word(int way, int row);
    case (way)
      0: return u_small_dut.g_ways[0].u_ram.g_flops.mem_q[row];
      1: return u_small_dut.g_ways[1].u_ram.g_flops.mem_q[row];
      2: return u_small_dut.g_ways[2].u_ram.g_flops.mem_q[row];
      default: return u_small_dut.g_ways[3].u_ram.g_flops.mem_q[row];
    endcase
  endfunction

  function automatic void small_audit(small_env_t tests, string after);
    int unsigned wrong = 0;
    for (int w = 0; w < WAYS; w++) begin
      for (int r = 0; r < SMALL_ROWS; r++) begin
        logic [PAIR_W-1:0] expected;
        logic [PAIR_W-1:0] seen;
        expected = {tests.model.rows[w][r][1], tests.model.rows[w][r][0]};
        seen = small_word(w, r);
        if (seen !== expected) begin
          wrong++;
          if (wrong <= 4) begin
            tests.fail(
                $sformatf(
                "after %s, way %0d row %0d holds %h, expected %h", after, w, r, seen, expected));
          end
        end
      end
    end
    for (int s = 0; s < STASH; s++) begin
      if (u_small_dut.stash_q[s] !== tests.model.stash[s]) begin
        wrong++;
        tests.fail($sformatf(
                   "after %s, stash %0d holds %h, expected %h",
                   after,
                   s,
                   u_small_dut.stash_q[s],
                   tests.model.stash[s]
                   ));
      end
    end
    if (wrong == 0) tests.passed++;
  endfunction

  // TESTS
  // +seed=N replays a run, and otherwise the simulator's own seed picks it.
  initial begin
    env_t tests;
    small_env_t small_tests;
    int unsigned seed;
    int unsigned passed;
    int unsigned failed;

    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    $display("seed %0d", seed);
    tests = new(bus, seed, "256 rows");
    small_tests = new(small_bus, seed, "16 rows");

    wait (bus.rst_n === 1'b0);
    wait (bus.rst_n === 1'b1);

    tests.test_duplicates();
    audit(tests, "duplicates");
    tests.test_random_mix(6000);
    audit(tests, "random mix");
    tests.test_hitless(16, 1000);
    audit(tests, "hitless");
    tests.test_thousand(1024);
    audit(tests, "1,024 inserts");
    tests.test_fill_and_churn(4000);
    audit(tests, "fill and churn");

    if (tests.model.model_errors != 0) tests.fail("the model found duplicate entries");
    if (tests.passed == 0) tests.fail("no check ran");
    $display("256 rows: %0d passed, %0d failed", tests.passed, tests.failed);

    // SMALL TABLE
    small_tests.test_duplicates();
    small_audit(small_tests, "duplicates");
    small_tests.test_random_mix(3000);
    small_audit(small_tests, "random mix");
    small_tests.test_hitless(8, 500);
    small_audit(small_tests, "hitless");
    small_tests.test_fill_and_churn(3000);
    small_audit(small_tests, "fill and churn");
    if (small_tests.stash_inserts == 0) small_tests.fail("no insert went to the stash");

    if (small_tests.model.model_errors != 0) small_tests.fail("the model found duplicate entries");
    if (small_tests.passed == 0) small_tests.fail("no check ran");
    $display("16 rows: %0d passed, %0d failed", small_tests.passed, small_tests.failed);

    passed = tests.passed + small_tests.passed;
    failed = tests.failed + small_tests.failed;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $error("timeout after %0d cycles", TIMEOUT_CYCLES);
    $finish;
  end

endmodule
