// Forward AES S-box computed in a GF(((2^2)^2)^2) tower field.
module lve_aes_sbox (
    input  logic [7:0] data_i,
    output logic [7:0] data_o
);

  // FIELD CONSTANTS
  // GF(4) uses x^2 + x + 1, GF(16) uses y^2 + y + PHI and GF(256) uses z^2 + z + LAMBDA.
  localparam logic [1:0] PHI = 2'b10;
  localparam logic [3:0] LAMBDA = 4'b1000;

  // Basis change to and from the tower field. TO_TOWER sends x (8'h02) to 8'h41, a root of the
  // AES polynomial in the tower field. Each entry is one output bit, listed from bit 7 down to
  // bit 0, and holds the mask of input bits whose parity gives it.
  localparam logic [7:0][7:0] TO_TOWER = {8'ha0, 8'hde, 8'h0c, 8'h70, 8'h68, 8'h9c, 8'h34, 8'h03};
  localparam logic [7:0][7:0] FROM_TOWER = {8'hba, 8'hb4, 8'h3a, 8'h9e, 8'h86, 8'ha6, 8'hf0, 8'hf1};
  localparam logic [7:0] AFFINE_CONSTANT = 8'h63;

  // GF(4)
  function automatic logic [1:0] gf4_mul(logic [1:0] a, logic [1:0] b);
    logic high;
    high = a[1] & b[1];
    gf4_mul[1] = high ^ (a[1] & b[0]) ^ (a[0] & b[1]);
    gf4_mul[0] = high ^ (a[0] & b[0]);
  endfunction

  // Squaring is linear, and in GF(4) it is also the inverse.
  function automatic logic [1:0] gf4_square(logic [1:0] a);
    gf4_square = {a[1], a[1] ^ a[0]};
  endfunction

  // GF(16)
  function automatic logic [3:0] gf16_mul(logic [3:0] a, logic [3:0] b);
    logic [1:0] high;
    high = gf4_mul(a[3:2], b[3:2]);
    gf16_mul[3:2] = high ^ gf4_mul(a[3:2], b[1:0]) ^ gf4_mul(a[1:0], b[3:2]);
    gf16_mul[1:0] = gf4_mul(high, PHI) ^ gf4_mul(a[1:0], b[1:0]);
  endfunction

  function automatic logic [3:0] gf16_square(logic [3:0] a);
    logic [1:0] high_square;
    high_square = gf4_square(a[3:2]);
    gf16_square[3:2] = high_square;
    gf16_square[1:0] = gf4_mul(high_square, PHI) ^ gf4_square(a[1:0]);
  endfunction

  function automatic logic [3:0] gf16_inverse(logic [3:0] a);
    logic [1:0] norm;
    logic [1:0] norm_inverse;
    norm = gf4_mul(gf4_square(a[3:2]), PHI) ^ gf4_mul(a[3:2], a[1:0]) ^ gf4_square(a[1:0]);
    norm_inverse = gf4_square(norm);
    gf16_inverse[3:2] = gf4_mul(a[3:2], norm_inverse);
    gf16_inverse[1:0] = gf4_mul(a[3:2] ^ a[1:0], norm_inverse);
  endfunction

  // BIT MATRICES
  function automatic logic [7:0] bit_matrix(logic [7:0][7:0] rows, logic [7:0] value);
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      bit_matrix[bit_index] = ^(rows[bit_index] & value);
    end
  endfunction

  function automatic logic [7:0] affine(logic [7:0] value);
    affine = value ^ {value[6:0], value[7]} ^ {value[5:0], value[7:6]} ^
             {value[4:0], value[7:5]} ^ {value[3:0], value[7:4]} ^ AFFINE_CONSTANT;
  endfunction

  // INVERSION IN GF(256)
  logic [7:0] tower;
  logic [3:0] high;
  logic [3:0] low;
  logic [3:0] high_term;
  logic [3:0] cross_term;
  logic [3:0] low_term;
  logic [3:0] norm;
  logic [3:0] norm_inverse;
  logic [7:0] tower_inverse;

  assign tower = bit_matrix(TO_TOWER, data_i);
  assign high = tower[7:4];
  assign low = tower[3:0];

  assign high_term = gf16_mul(gf16_square(high), LAMBDA);
  assign cross_term = gf16_mul(high, low);
  assign low_term = gf16_square(low);
  assign norm = high_term ^ cross_term ^ low_term;

  // Zero has a zero norm and comes out as zero, which is the value AES assigns it.
  assign norm_inverse = gf16_inverse(norm);

  assign tower_inverse[7:4] = gf16_mul(high, norm_inverse);
  assign tower_inverse[3:0] = gf16_mul(high ^ low, norm_inverse);

  // OUTPUT
  assign data_o = affine(bit_matrix(FROM_TOWER, tower_inverse));

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(data_i)) begin
      known_output_a : assert final (!$isunknown(data_o));
    end
  end
`endif

endmodule
