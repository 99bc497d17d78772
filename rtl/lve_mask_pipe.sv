// Masked AES-128 encryption pipeline taking one block and its own key every cycle.
module lve_mask_pipe #(
    parameter type tag_t = logic
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  lve_pkg::lve_mask_rand_t                        mask_rand_i,
    input  logic                                           in_valid_i,
    input  logic                    [  lve_pkg::KEY_W-1:0] in_key_i,
    input  logic                    [lve_pkg::BLOCK_W-1:0] in_block_i,
    input  tag_t                                           in_tag_i,
    output logic                                           out_valid_o,
    output logic                    [lve_pkg::BLOCK_W-1:0] out_block_o,
    output tag_t                                           out_tag_o
);

  localparam int unsigned BLOCK_W = lve_pkg::BLOCK_W;
  localparam int unsigned KEY_W = lve_pkg::KEY_W;
  localparam int unsigned SHARES = lve_pkg::SHARES;
  localparam int unsigned ROUNDS = 10;
  localparam int unsigned STAGES_PER_ROUND = 2;
  localparam int unsigned INPUT_STAGES = 1;

  localparam int OUTPUT_STAGES =
      int'(lve_pkg::AES_LATENCY) - int'(INPUT_STAGES + ROUNDS * STAGES_PER_ROUND);

  localparam logic [7:0] ROUND_CONSTS[ROUNDS] = '{
      8'h01,
      8'h02,
      8'h04,
      8'h08,
      8'h10,
      8'h20,
      8'h40,
      8'h80,
      8'h1b,
      8'h36
  };

  typedef lve_pkg::lve_block_shares_t block_shares_t;
  typedef lve_pkg::lve_key_shares_t key_shares_t;

  if (OUTPUT_STAGES < 1) begin : g_latency_check
    $error("AES_LATENCY of %0d leaves no output register", lve_pkg::AES_LATENCY);
  end

  function automatic logic [BLOCK_W-1:0] block_value(block_shares_t shares);
    block_value = '0;
    for (int share = 0; share < int'(SHARES); share++) block_value ^= shares[share];
  endfunction

  function automatic logic [KEY_W-1:0] key_value(key_shares_t shares);
    key_value = '0;
    for (int share = 0; share < int'(SHARES); share++) key_value ^= shares[share];
  endfunction

  // ENTRY SPLIT
  // The split takes zero unless the input is valid. The grant registers in front are not reset,
  // so an idle stage would otherwise split a live key every cycle under the known reset masks.
  // The block and the key are split apart. Their sum is formed only share by share after the
  // input registers, so that no net carries the first AddRoundKey in clear.
  logic          [  KEY_W-1:0] entry_key;
  logic          [BLOCK_W-1:0] entry_state;
  key_shares_t                 split_key;
  block_shares_t               split_state;

  assign entry_key   = in_valid_i ? in_key_i : '0;
  assign entry_state = in_valid_i ? in_block_i : '0;

  always_comb begin
    split_key[0]   = entry_key;
    split_state[0] = entry_state;
    for (int share = 1; share < int'(SHARES); share++) begin
      split_key[share]   = mask_rand_i.key[share-1];
      split_state[share] = mask_rand_i.state[share-1];
      split_key[0] ^= mask_rand_i.key[share-1];
      split_state[0] ^= mask_rand_i.state[share-1];
    end
  end

  // INPUT STAGE
  logic          round_valid[ROUNDS+1];
  block_shares_t round_state[ROUNDS+1];
  key_shares_t   round_key  [ROUNDS+1];
  tag_t          round_tag  [ROUNDS+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_valid[0] <= 1'b0;
    end else begin
      round_valid[0] <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    round_state[0] <= split_state;
    round_key[0]   <= split_key;
    round_tag[0]   <= in_tag_i;
  end

  // FIRST ADDROUNDKEY
  block_shares_t first_state;

  always_comb begin
    for (int share = 0; share < int'(SHARES); share++) begin
      first_state[share] = round_state[0][share] ^ round_key[0][share];
    end
  end

  // ROUNDS
  for (genvar round = 0; round < ROUNDS; round++) begin : g_round
    lve_mask_round #(
        .tag_t(tag_t)
    ) u_round (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .round_const_i(ROUND_CONSTS[round]),
        .final_i      (round == ROUNDS - 1),
        .clear_i      (1'b0),
        .refresh_i    (mask_rand_i.refresh),
        .in_valid_i   (round_valid[round]),
        .in_state_i   (round == 0 ? first_state : round_state[round]),
        .in_key_i     (round_key[round]),
        .in_tag_i     (round_tag[round]),
        .out_valid_o  (round_valid[round+1]),
        .out_state_o  (round_state[round+1]),
        .out_key_o    (round_key[round+1]),
        .out_tag_o    (round_tag[round+1])
    );
  end

  // The key out of the final round has no use, and synthesis removes its flops.
  logic unused_last_key;
  assign unused_last_key = ^round_key[ROUNDS];

  // RECOMBINATION
  // The final round's stage B registers hold the finished block's shares, after ShiftRows and
  // AddRoundKey. The first output register XORs those four registers and nothing else, so that
  // no glitch on its input reaches a round-key share or an S-box share.
  logic               output_valid[OUTPUT_STAGES+1];
  logic [BLOCK_W-1:0] output_block[OUTPUT_STAGES+1];
  tag_t               output_tag  [OUTPUT_STAGES+1];

  assign output_valid[0] = round_valid[ROUNDS];
  assign output_block[0] = block_value(round_state[ROUNDS]);
  assign output_tag[0]   = round_tag[ROUNDS];

  // OUTPUT REGISTER
  for (genvar stage = 0; stage < OUTPUT_STAGES; stage++) begin : g_output
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        output_valid[stage+1] <= 1'b0;
      end else begin
        output_valid[stage+1] <= output_valid[stage];
      end
    end

    always_ff @(posedge clk_i) begin
      output_block[stage+1] <= output_block[stage];
      output_tag[stage+1]   <= output_tag[stage];
    end
  end

  assign out_valid_o = output_valid[OUTPUT_STAGES];
  assign out_block_o = output_block[OUTPUT_STAGES];
  assign out_tag_o   = output_tag[OUTPUT_STAGES];

  // ASSERTIONS
`ifndef SYNTHESIS
  // Each attempt is gated by the sampled reset, because a flop still in reset at the releasing
  // edge does not load that edge's input.
  valid_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && in_valid_i |-> ##(lve_pkg::AES_LATENCY) out_valid_o);

  idle_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && !in_valid_i |-> ##(lve_pkg::AES_LATENCY) !out_valid_o);

  known_block_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(out_block_o));

  // The share registers still load during reset while the valid flop is held clear, so the
  // first edge after reset is left out.
  idle_input_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && !round_valid[0] |-> key_value(
      round_key[0]
  ) == '0 && block_value(
      round_state[0]
  ) == '0);
`endif

endmodule
