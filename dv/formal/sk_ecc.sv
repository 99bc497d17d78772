// Proof that the session-key row code corrects one flip, detects two and refuses another row's check bits.
`ifdef FORMAL
`define LVE_SK_ECC_FAILED
`else
`define LVE_SK_ECC_FAILED else failures++
`endif

module lve_sk_ecc_formal
  import lve_pkg::*;
(
    input logic                  clk_i,
    input logic [     KEY_W-1:0] key_i,
    input logic [  SK_ROW_W-1:0] row_i,        // any 10-bit row, also above a build's rows
    input logic [  SK_ROW_W-1:0] other_row_i,
    input logic [ ECC_POS_W-1:0] pos_a_i,      // single flip, and a pair in one half with b
    input logic [ ECC_POS_W-1:0] pos_b_i,
    input logic [ ECC_POS_W-1:0] pos_c_i,      // a pair in different halves with d
    input logic [ ECC_POS_W-1:0] pos_d_i,
    input logic [ECC_CODE_W-1:0] any_code_i    // any word at all
);

  // RANK OF THE ROW MAP
  // The 14 check bits as rows of a 14 x 10 matrix over GF(2), reduced by
  // Gaussian elimination. Full rank means that no nonzero row difference
  // leaves both halves' syndromes at zero.
  function automatic int unsigned row_map_rank();
    logic [SK_ROW_W-1:0] matrix[2*ECC_HAMMING_W];
    logic [SK_ROW_W-1:0] swap;
    int unsigned rank;
    int pivot;

    for (int half = 0; half < 2; half++) begin
      for (int check = 0; check < ECC_HAMMING_W; check++) begin
        matrix[half*ECC_HAMMING_W+check] = SK_ROW_MASKS[half][check];
      end
    end

    rank = 0;
    for (int bit_index = 0; bit_index < SK_ROW_W; bit_index++) begin
      pivot = -1;
      for (int index = 2 * ECC_HAMMING_W - 1; index >= int'(rank); index--) begin
        if (matrix[index][bit_index]) pivot = index;
      end
      if (pivot >= 0) begin
        swap = matrix[rank];
        matrix[rank] = matrix[pivot];
        matrix[pivot] = swap;
        for (int index = 0; index < 2 * ECC_HAMMING_W; index++) begin
          if (index != int'(rank) && matrix[index][bit_index]) matrix[index] ^= matrix[rank];
        end
        rank++;
      end
    end
    return rank;
  endfunction

  localparam int unsigned ROW_MAP_RANK = row_map_rank();

  // ENVIRONMENT
  always_comb begin
    assume (other_row_i != row_i);
    assume (32'(pos_a_i) < ECC_CODE_W);
    assume (32'(pos_b_i) < ECC_CODE_W);
    assume (32'(pos_c_i) < ECC_CODE_W);
    assume (32'(pos_d_i) < ECC_CODE_W);
    assume (pos_a_i != pos_b_i && pos_a_i[0] == pos_b_i[0]);
    assume (pos_c_i[0] != pos_d_i[0]);
  end

  // READS
  localparam int unsigned CASES = 6;
  localparam int unsigned CLEAN = 0;
  localparam int unsigned SINGLE = 1;
  localparam int unsigned SAME_HALF = 2;
  localparam int unsigned TWO_HALVES = 3;
  localparam int unsigned OTHER_ROW = 4;
  localparam int unsigned ANY = 5;

  logic           [ECC_CODE_W-1:0] code;
  logic           [ECC_CODE_W-1:0] read_code[CASES];
  logic           [  SK_ROW_W-1:0] read_row [CASES];
  logic           [     KEY_W-1:0] key      [CASES];
  logic           [ECC_CODE_W-1:0] fixed    [CASES];
  lve_ecc_state_e                  state    [CASES];
  logic           [           1:0] halves   [CASES];

  function automatic logic [ECC_CODE_W-1:0] flip(logic [ECC_POS_W-1:0] position);
    return ECC_CODE_W'(1) << position;
  endfunction

  lve_ecc_enc #(
      .ROW_W    (SK_ROW_W),
      .ROW_MASKS(SK_ROW_MASKS)
  ) u_enc (
      .key_i (key_i),
      .row_i (row_i),
      .code_o(code)
  );

  assign read_code[CLEAN] = code;
  assign read_code[SINGLE] = code ^ flip(pos_a_i);
  assign read_code[SAME_HALF] = code ^ flip(pos_a_i) ^ flip(pos_b_i);
  assign read_code[TWO_HALVES] = code ^ flip(pos_c_i) ^ flip(pos_d_i);
  assign read_code[OTHER_ROW] = code;
  assign read_code[ANY] = any_code_i;

  always_comb begin
    for (int index = 0; index < CASES; index++) read_row[index] = row_i;
    read_row[OTHER_ROW] = other_row_i;
  end

  for (genvar index = 0; index < CASES; index++) begin : g_decoders
    lve_ecc_dec #(
        .ROW_W    (SK_ROW_W),
        .ROW_MASKS(SK_ROW_MASKS)
    ) u_dec (
        .code_i  (read_code[index]),
        .row_i   (read_row[index]),
        .key_o   (key[index]),
        .code_o  (fixed[index]),
        .state_o (state[index]),
        .halves_o(halves[index])
    );
  end

  // The decoder's output for any word, read again
  logic           [     KEY_W-1:0] reread_key;
  logic           [ECC_CODE_W-1:0] reread_code;
  lve_ecc_state_e                  reread_state;
  logic           [           1:0] reread_halves;

  lve_ecc_dec #(
      .ROW_W    (SK_ROW_W),
      .ROW_MASKS(SK_ROW_MASKS)
  ) u_reread (
      .code_i  (fixed[ANY]),
      .row_i   (row_i),
      .key_o   (reread_key),
      .code_o  (reread_code),
      .state_o (reread_state),
      .halves_o(reread_halves)
  );

  // PROPERTIES
  // In simulation each failed check is also counted for the bench.
`ifndef FORMAL
  int failures = 0;
`endif
  logic [1:0] half_a;

  assign half_a = 2'b01 << pos_a_i[0];

  full_rank_a :
  assert property (@(posedge clk_i) ROW_MAP_RANK == SK_ROW_W) `LVE_SK_ECC_FAILED;

  no_flip_a :
  assert property (@(posedge clk_i) state[CLEAN] == ECC_CLEAN && halves[CLEAN] == '0
      && key[CLEAN] == key_i && fixed[CLEAN] == code) `LVE_SK_ECC_FAILED;

  single_flip_a :
  assert property (@(posedge clk_i) state[SINGLE] == ECC_CORRECTED && halves[SINGLE] == half_a
      && key[SINGLE] == key_i && fixed[SINGLE] == code) `LVE_SK_ECC_FAILED;

  // An uncorrectable read changes no bit.
  double_same_half_a :
  assert property (@(posedge clk_i) state[SAME_HALF] == ECC_UNCORRECTABLE
      && halves[SAME_HALF] == half_a && fixed[SAME_HALF] == read_code[SAME_HALF])
  `LVE_SK_ECC_FAILED;

  double_two_halves_a :
  assert property (@(posedge clk_i) state[TWO_HALVES] == ECC_CORRECTED
      && halves[TWO_HALVES] == 2'b11 && key[TWO_HALVES] == key_i && fixed[TWO_HALVES] == code)
  `LVE_SK_ECC_FAILED;

  other_row_a :
  assert property (@(posedge clk_i) state[OTHER_ROW] == ECC_UNCORRECTABLE
      && halves[OTHER_ROW] != '0 && fixed[OTHER_ROW] == code) `LVE_SK_ECC_FAILED;

  // A read that is not uncorrectable leaves a codeword of its row that
  // carries the key the read gave.
  closure_a :
  assert property (@(posedge clk_i) state[ANY] == ECC_UNCORRECTABLE
      || (reread_state == ECC_CLEAN && reread_key == key[ANY] && reread_code == fixed[ANY]))
  `LVE_SK_ECC_FAILED;

endmodule

`undef LVE_SK_ECC_FAILED
