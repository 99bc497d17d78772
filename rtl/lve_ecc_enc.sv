// Key store encoder: two (72,64) extended Hamming codewords with the row folded into the check bits.
module lve_ecc_enc (
    input  logic [     lve_pkg::KEY_W-1:0] key_i,
    input  logic [ lve_pkg::ECC_ROW_W-1:0] row_i,
    output logic [lve_pkg::ECC_CODE_W-1:0] code_o  // stored layout
);

  import lve_pkg::*;

  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_DATA_W = KEY_W / HALVES;
  localparam int unsigned HAMMING_W = ECC_HALF_CHECK_W - 1;

  typedef logic [HAMMING_W-1:0][HALF_DATA_W-1:0] data_masks_t;

  // CODE CONSTANTS
  // Data bit i sits at the (i + 1)-th Hamming position from 3 up that is not
  // a power of two. Hamming check bit j sits at 2^j and the overall parity at 0.
  function automatic data_masks_t data_masks();
    int unsigned position;
    data_masks = '0;
    position   = 2;
    for (int unsigned index = 0; index < HALF_DATA_W; index++) begin
      position++;
      if ((position & (position - 1)) == 0) position++;
      for (int unsigned check = 0; check < HAMMING_W; check++) begin
        data_masks[check][index] = position[check];
      end
    end
  endfunction

  localparam data_masks_t DATA_MASKS = data_masks();

  // Row bits that enter each Hamming check bit, check 0 first. Half 1 takes
  // the map of half 0 on the bit-reversed row, so the two maps share no
  // kernel and every other row gives a nonzero syndrome in some half.
  localparam logic [ECC_ROW_W-1:0] ROW_MASKS[HALVES][HAMMING_W] = '{
      '{
          9'b010000001,
          9'b010000010,
          9'b100000100,
          9'b100001000,
          9'b000010000,
          9'b000100000,
          9'b001000000
      },
      '{
          9'b100000010,
          9'b010000010,
          9'b001000001,
          9'b000100001,
          9'b000010000,
          9'b000001000,
          9'b000000100
      }
  };

  // ENCODE
  for (genvar half = 0; half < HALVES; half++) begin : g_halves
    logic [HALF_DATA_W-1:0] data;
    logic [  HAMMING_W-1:0] hamming;
    logic                   parity;

    assign data = key_i[half*HALF_DATA_W+:HALF_DATA_W];

    for (genvar check = 0; check < HAMMING_W; check++) begin : g_checks
      assign hamming[check] = ^(data & DATA_MASKS[check]) ^ ^(row_i & ROW_MASKS[half][check]);
    end

    assign parity = ^{data, hamming};

    // Interleave
    for (genvar index = 0; index < HALF_DATA_W; index++) begin : g_data
      assign code_o[2*index+half] = data[index];
    end
    for (genvar check = 0; check < HAMMING_W; check++) begin : g_check_columns
      assign code_o[KEY_W+2*check+half] = hamming[check];
    end
    assign code_o[KEY_W+2*HAMMING_W+half] = parity;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({key_i, row_i})) begin
      known_code_a : assert final (!$isunknown(code_o));
    end
  end
`endif

endmodule
