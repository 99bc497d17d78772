// One AES-128 encryption round in two stages, with its round key expanded alongside.
module lve_aes_round #(
    parameter type tag_t = logic
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [                 7:0] round_const_i,  // taken with the stage A input
    input  logic                        final_i,        // taken with the stage B input
    input  logic                        clear_i,        // zero every data register
    input  logic                        in_valid_i,
    input  logic [lve_pkg::BLOCK_W-1:0] in_state_i,
    input  logic [  lve_pkg::KEY_W-1:0] in_key_i,
    input  tag_t                        in_tag_i,
    output logic                        out_valid_o,
    output logic [lve_pkg::BLOCK_W-1:0] out_state_o,
    output logic [  lve_pkg::KEY_W-1:0] out_key_o,
    output tag_t                        out_tag_o
);

  localparam int unsigned BLOCK_W = lve_pkg::BLOCK_W;
  localparam int unsigned KEY_W = lve_pkg::KEY_W;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned BLOCK_BYTES = BLOCK_W / BYTE_W;
  localparam int unsigned WORD_BYTES = WORD_W / BYTE_W;
  localparam int unsigned KEY_WORDS = KEY_W / WORD_W;

  typedef logic [WORD_W-1:0] word_t;

  // STAGE A: SUBBYTES AND SUBWORD
  logic  [BLOCK_W-1:0] sub_state;
  word_t               last_word;
  word_t               rot_word;
  word_t               sub_word;

  for (genvar index = 0; index < BLOCK_BYTES; index++) begin : g_state_sbox
    lve_aes_sbox u_sbox (
        .data_i(in_state_i[BYTE_W*index+:BYTE_W]),
        .data_o(sub_state[BYTE_W*index+:BYTE_W])
    );
  end

  assign last_word = lve_pkg::aes_key_word(in_key_i, KEY_WORDS - 1);
  assign rot_word  = lve_pkg::aes_rot_word(last_word);

  for (genvar index = 0; index < WORD_BYTES; index++) begin : g_key_sbox
    lve_aes_sbox u_sbox (
        .data_i(rot_word[BYTE_W*index+:BYTE_W]),
        .data_o(sub_word[BYTE_W*index+:BYTE_W])
    );
  end

  logic                valid_a_q;
  logic  [BLOCK_W-1:0] state_a_q;
  logic  [  KEY_W-1:0] key_a_q;
  word_t               word_a_q;  // SubWord(RotWord(w3)) with the round constant
  tag_t                tag_a_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_a_q <= 1'b0;
    end else begin
      valid_a_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      state_a_q <= '0;
      key_a_q   <= '0;
      word_a_q  <= '0;
      tag_a_q   <= '0;
    end else begin
      state_a_q <= sub_state;
      key_a_q   <= in_key_i;
      word_a_q  <= sub_word ^ {round_const_i, {(WORD_W - BYTE_W) {1'b0}}};
      tag_a_q   <= in_tag_i;
    end
  end

  // STAGE B: KEY STEP
  logic [KEY_W-1:0] round_key;

  assign round_key = lve_pkg::aes_next_key(key_a_q, word_a_q);

  // STAGE B: SHIFTROWS AND MIXCOLUMNS
  logic [BLOCK_W-1:0] shifted;
  logic [BLOCK_W-1:0] mixed;

  assign shifted = lve_pkg::aes_shift_rows(state_a_q);
  assign mixed   = lve_pkg::aes_mix_columns(shifted);

  logic               valid_b_q;
  logic [BLOCK_W-1:0] state_b_q;
  logic [  KEY_W-1:0] key_b_q;
  tag_t               tag_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_b_q <= 1'b0;
    end else begin
      valid_b_q <= valid_a_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      state_b_q <= '0;
      key_b_q   <= '0;
      tag_b_q   <= '0;
    end else begin
      state_b_q <= (final_i ? shifted : mixed) ^ round_key;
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

  cleared_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i |=> state_a_q == '0 && key_a_q == '0 && word_a_q == '0 && tag_a_q == '0 &&
    state_b_q == '0 && key_b_q == '0 && tag_b_q == '0);
`endif

endmodule
