module tb_lve_mask_round;

  localparam int unsigned SHARES = lve_pkg::SHARES;
  localparam int unsigned BLOCK_W = lve_pkg::BLOCK_W;
  localparam int unsigned KEY_W = lve_pkg::KEY_W;
  localparam int unsigned REFRESH_W = lve_pkg::REFRESH_W;
  localparam int unsigned SBOXES = lve_pkg::ROUND_SBOXES;
  localparam int unsigned PERIOD = 4;
  localparam int unsigned RANDOM_CYCLES = 3000;
  localparam int unsigned ZERO_CYCLES = 1000;

  typedef logic [7:0] tag_t;

  logic                                       clk;
  logic                                       rst_n;
  logic                       [          7:0] round_const;
  logic                                       final_round;
  logic                                       clear;
  logic                       [REFRESH_W-1:0] refresh;
  logic                                       in_valid;
  logic                       [  BLOCK_W-1:0] in_state;
  logic                       [    KEY_W-1:0] in_key;
  lve_pkg::lve_block_shares_t                 in_state_shares;
  lve_pkg::lve_key_shares_t                   in_key_shares;
  tag_t                                       in_tag;

  logic                                       mask_valid;
  lve_pkg::lve_block_shares_t                 mask_state;
  lve_pkg::lve_key_shares_t                   mask_key;
  tag_t                                       mask_tag;
  logic                                       plain_valid;
  logic                       [  BLOCK_W-1:0] plain_state;
  logic                       [    KEY_W-1:0] plain_key;
  tag_t                                       plain_tag;

  logic                       [   SBOXES-1:0] sbox_cleared;

  int unsigned                                passed;
  int unsigned                                failed;
  int unsigned                                cycles;

  lve_mask_round #(
      .tag_t(tag_t)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .round_const_i(round_const),
      .final_i      (final_round),
      .clear_i      (clear),
      .refresh_i    (refresh),
      .in_valid_i   (in_valid),
      .in_state_i   (in_state_shares),
      .in_key_i     (in_key_shares),
      .in_tag_i     (in_tag),
      .out_valid_o  (mask_valid),
      .out_state_o  (mask_state),
      .out_key_o    (mask_key),
      .out_tag_o    (mask_tag)
  );

  lve_aes_round #(
      .tag_t(tag_t)
  ) plain (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .round_const_i(round_const),
      .final_i      (final_round),
      .clear_i      (clear),
      .in_valid_i   (in_valid),
      .in_state_i   (in_state),
      .in_key_i     (in_key),
      .in_tag_i     (in_tag),
      .out_valid_o  (plain_valid),
      .out_state_o  (plain_state),
      .out_key_o    (plain_key),
      .out_tag_o    (plain_tag)
  );

  for (genvar index = 0; index < SBOXES; index++) begin : g_sbox_cleared
    assign sbox_cleared[index] = dut.g_sbox[index].u_sbox.layer_q == '0;
  end

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(PERIOD / 4) rst_n = 1'b1;
  end

  // HELPERS
  function automatic logic [BLOCK_W-1:0] random_block();
    for (int unsigned word = 0; word < BLOCK_W / 32; word++) begin
      random_block[32*word+:32] = $urandom();
    end
  endfunction

  function automatic logic [REFRESH_W-1:0] random_refresh();
    for (int unsigned word = 0; word < REFRESH_W / 32; word++) begin
      random_refresh[32*word+:32] = $urandom();
    end
  endfunction

  function automatic logic [BLOCK_W-1:0] recombine_block(lve_pkg::lve_block_shares_t shares);
    recombine_block = '0;
    for (int unsigned share = 0; share < SHARES; share++) recombine_block ^= shares[share];
  endfunction

  function automatic logic [KEY_W-1:0] recombine_key(lve_pkg::lve_key_shares_t shares);
    recombine_key = '0;
    for (int unsigned share = 0; share < SHARES; share++) recombine_key ^= shares[share];
  endfunction

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $error("%s", message);
    end
  endfunction

  // STIMULUS
  // Both rounds take the same values, the masked one in shares.
  task automatic drive(bit zero_masks, bit clear_now);
    in_valid        = 1'($urandom());
    in_state        = random_block();
    in_key          = random_block();
    in_tag          = 8'($urandom());
    round_const     = 8'($urandom());
    final_round     = 1'($urandom());
    clear           = clear_now;
    refresh         = zero_masks ? '0 : random_refresh();
    in_state_shares = '0;
    in_key_shares   = '0;
    for (int unsigned share = 1; share < SHARES; share++) begin
      if (!zero_masks) begin
        in_state_shares[share] = random_block();
        in_key_shares[share]   = random_block();
      end
    end
    in_state_shares[0] = in_state ^ recombine_block(in_state_shares);
    in_key_shares[0]   = in_key ^ recombine_key(in_key_shares);
  endtask

  // CHECKS
  // The outputs are compared every cycle after reset, and a clear must leave
  // every data register of the masked round at zero.
  bit previous_clear;

  task automatic compare(string phase);
    check(mask_valid === plain_valid, $sformatf(
          "%s cycle %0d: valid %b, plain %b", phase, cycles, mask_valid, plain_valid));
    check(recombine_block(mask_state) === plain_state, $sformatf(
          "%s cycle %0d: state %032h, plain %032h",
          phase,
          cycles,
          recombine_block(
              mask_state
          ),
          plain_state
          ));
    check(recombine_key(mask_key) === plain_key, $sformatf(
          "%s cycle %0d: key %032h, plain %032h", phase, cycles, recombine_key(mask_key), plain_key
          ));
    check(mask_tag === plain_tag, $sformatf(
          "%s cycle %0d: tag %02h, plain %02h", phase, cycles, mask_tag, plain_tag));
    if (previous_clear) begin
      check(
          mask_state == '0 && mask_key == '0 && mask_tag == '0 && dut.key_a_q == '0 &&
            dut.round_const_a_q == '0 && dut.tag_a_q == '0 && &sbox_cleared,
          $sformatf("%s cycle %0d: a data register is nonzero after clear", phase, cycles));
    end
  endtask

  task automatic run(string phase, int unsigned count, bit zero_masks);
    for (int unsigned cycle = 0; cycle < count; cycle++) begin
      bit clear_now;
      @(negedge clk);
      compare(phase);
      clear_now = $urandom_range(0, 15) == 0;
      drive(zero_masks, clear_now);
      previous_clear = clear_now;
      cycles++;
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycles = 0;
    previous_clear = 1'b0;
    drive(1'b0, 1'b1);
    in_valid = 1'b0;
    @(posedge rst_n);

    // A clear taken in reset does not reach stage B, so clear is held for the first edge
    // after reset, as the core holds it.
    @(posedge clk);
    previous_clear = 1'b1;

    run("random masks", RANDOM_CYCLES, 1'b0);
    run("zero masks", ZERO_CYCLES, 1'b1);

    $display("%0d cycles", cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "masked round mismatches");
    $finish;
  end

  initial begin
    #(PERIOD * 100000);
    $fatal(1, "time-out");
  end

endmodule
