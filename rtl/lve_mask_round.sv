// One masked AES-128 round in two stages on four shares, with its round key expanded alongside.
module lve_mask_round #(
    parameter type tag_t = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [7:0] round_const_i,  // taken with the stage A input
    input logic final_i,  // taken with the stage B input
    input logic clear_i,  // zero every data register
    input logic [lve_pkg::REFRESH_W-1:0] refresh_i,
    input logic in_valid_i,
    input lve_pkg::lve_block_shares_t in_state_i,
    input lve_pkg::lve_key_shares_t in_key_i,
    input tag_t in_tag_i,
    output logic out_valid_o,
    output lve_pkg::lve_block_shares_t out_state_o,
    output lve_pkg::lve_key_shares_t out_key_o,
    output tag_t out_tag_o
);

  localparam int unsigned SHARES = lve_pkg::SHARES;
  localparam int unsigned SBOXES = lve_pkg::ROUND_SBOXES;
  localparam int unsigned SBOX_RANDOM_W = lve_pkg::SBOX_RANDOM_W;
  localparam int unsigned BLOCK_W = lve_pkg::BLOCK_W;
  localparam int unsigned KEY_W = lve_pkg::KEY_W;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned BLOCK_BYTES = BLOCK_W / BYTE_W;
  localparam int unsigned WORD_BYTES = WORD_W / BYTE_W;
  localparam int unsigned KEY_WORDS = KEY_W / WORD_W;

  typedef logic [BYTE_W-1:0] byte_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [SHARES-1:0][BYTE_W-1:0] byte_shares_t;
  typedef logic [SHARES-1:0][WORD_W-1:0] word_shares_t;

  if (SBOXES != BLOCK_BYTES + WORD_BYTES) begin : g_bad_sboxes
    $error("lve_mask_round: ROUND_SBOXES must be 20");
  end

  // STAGE A: S-BOX INPUTS
  // S-box j takes state byte j, S-box 16 + k takes byte k of RotWord(w3),
  // counting bytes from bit 0.
  byte_shares_t sbox_in [SBOXES];
  byte_shares_t sbox_out[SBOXES];

  always_comb begin
    word_t last_word;
    word_t rot_word;
    for (int unsigned share = 0; share < SHARES; share++) begin
      for (int unsigned index = 0; index < BLOCK_BYTES; index++) begin
        sbox_in[index][share] = in_state_i[share][BYTE_W*index+:BYTE_W];
      end
      last_word = lve_pkg::aes_key_word(in_key_i[share], KEY_WORDS - 1);
      rot_word  = lve_pkg::aes_rot_word(last_word);
      for (int unsigned index = 0; index < WORD_BYTES; index++) begin
        sbox_in[BLOCK_BYTES+index][share] = rot_word[BYTE_W*index+:BYTE_W];
      end
    end
  end

  // S-BOXES
  // Each S-box holds the stage A register of its first layer.
  for (genvar index = 0; index < SBOXES; index++) begin : g_sbox
    lve_mask_sbox u_sbox (
        .clk_i    (clk_i),
        .clear_i  (clear_i),
        .refresh_i(refresh_i[SBOX_RANDOM_W*index+:SBOX_RANDOM_W]),
        .share_i  (sbox_in[index]),
        .share_o  (sbox_out[index])
    );
  end

  // STAGE A REGISTERS
  logic                     valid_a_q;
  lve_pkg::lve_key_shares_t key_a_q;
  byte_t                    round_const_a_q;  // added to share 0 at stage B
  tag_t                     tag_a_q;
  logic                     cleared_a_q;  // stage A holds cleared registers

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_a_q <= 1'b0;
    end else begin
      valid_a_q <= in_valid_i;
    end
  end

  // A cleared S-box register gives shares of S(0), not zero. Stage B
  // therefore loads zero after a clear, as the unmasked round does.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleared_a_q <= 1'b0;
    end else begin
      cleared_a_q <= clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      key_a_q         <= '0;
      round_const_a_q <= '0;
      tag_a_q         <= '0;
    end else begin
      key_a_q         <= in_key_i;
      round_const_a_q <= round_const_i;
      tag_a_q         <= in_tag_i;
    end
  end

  // STAGE B: S-BOX OUTPUTS
  lve_pkg::lve_block_shares_t sub_state;
  word_shares_t               sub_word;

  always_comb begin
    for (int unsigned share = 0; share < SHARES; share++) begin
      for (int unsigned index = 0; index < BLOCK_BYTES; index++) begin
        sub_state[share][BYTE_W*index+:BYTE_W] = sbox_out[index][share];
      end
      for (int unsigned index = 0; index < WORD_BYTES; index++) begin
        sub_word[share][BYTE_W*index+:BYTE_W] = sbox_out[BLOCK_BYTES+index][share];
      end
    end
    sub_word[0] ^= {round_const_a_q, {(WORD_W - BYTE_W) {1'b0}}};
  end

  // STAGE B: LINEAR STEPS, SHARE BY SHARE
  lve_pkg::lve_key_shares_t   round_key;
  lve_pkg::lve_block_shares_t next_state;

  always_comb begin
    block_t shifted;
    block_t mixed;
    for (int unsigned share = 0; share < SHARES; share++) begin
      round_key[share] = lve_pkg::aes_next_key(key_a_q[share], sub_word[share]);
      shifted = lve_pkg::aes_shift_rows(sub_state[share]);
      mixed = lve_pkg::aes_mix_columns_paired(shifted);
      next_state[share] = (final_i ? shifted : mixed) ^ round_key[share];
    end
  end

  // STAGE B REGISTERS
  logic                       valid_b_q;
  lve_pkg::lve_block_shares_t state_b_q;
  lve_pkg::lve_key_shares_t   key_b_q;
  tag_t                       tag_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_b_q <= 1'b0;
    end else begin
      valid_b_q <= valid_a_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_i || cleared_a_q) begin
      state_b_q <= '0;
      key_b_q   <= '0;
      tag_b_q   <= '0;
    end else begin
      state_b_q <= next_state;
      key_b_q   <= round_key;
      tag_b_q   <= tag_a_q;
    end
  end

  assign out_valid_o = valid_b_q;
  assign out_state_o = state_b_q;
  assign out_key_o   = key_b_q;
  assign out_tag_o   = tag_b_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Each attempt is gated by the sampled reset, because a flop still in reset at the releasing
  // edge does not load that edge's input.
  valid_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && in_valid_i |-> ##2 out_valid_o);

  idle_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && !in_valid_i |-> ##2 !out_valid_o);

  // The S-box layer registers check their own clear.
  cleared_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i |=> key_a_q == '0 && round_const_a_q == '0 && tag_a_q == '0 && state_b_q == '0 &&
    key_b_q == '0 && tag_b_q == '0);
`endif

endmodule
