// Encoder of stored key rows: two (72,64) extended Hamming codewords with the row folded into the check bits.
module lve_ecc_enc #(
    parameter int unsigned ROW_W = lve_pkg::ECC_ROW_W,
    parameter logic [ROW_W-1:0] ROW_MASKS[2][lve_pkg::ECC_HAMMING_W] = lve_pkg::ECC_ROW_MASKS
) (
    input  logic [     lve_pkg::KEY_W-1:0] key_i,
    input  logic [              ROW_W-1:0] row_i,
    output logic [lve_pkg::ECC_CODE_W-1:0] code_o  // stored layout
);

  import lve_pkg::*;

  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_DATA_W = ECC_HALF_DATA_W;
  localparam int unsigned HAMMING_W = ECC_HAMMING_W;

  // ENCODE
  for (genvar half = 0; half < HALVES; half++) begin : g_halves
    logic [HALF_DATA_W-1:0] data;
    logic [  HAMMING_W-1:0] hamming;
    logic                   parity;

    assign data = key_i[half*HALF_DATA_W+:HALF_DATA_W];

    for (genvar check = 0; check < HAMMING_W; check++) begin : g_checks
      assign hamming[check] = ^(data & ECC_DATA_MASKS[check]) ^ ^(row_i & ROW_MASKS[half][check]);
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
