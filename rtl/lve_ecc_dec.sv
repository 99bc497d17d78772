// Decoder of stored key rows: corrects one flip and detects two per half, and refuses the check bits of another row.
module lve_ecc_dec #(
    parameter int unsigned ROW_W = lve_pkg::ECC_ROW_W,
    parameter logic [ROW_W-1:0] ROW_MASKS[2][lve_pkg::ECC_HAMMING_W] = lve_pkg::ECC_ROW_MASKS
) (
    input logic [lve_pkg::ECC_CODE_W-1:0] code_i,  // stored layout, as read
    input logic [ROW_W-1:0] row_i,  // the row that was addressed
    output logic [lve_pkg::KEY_W-1:0] key_o,  // corrected key
    output logic [lve_pkg::ECC_CODE_W-1:0] code_o,  // corrected, stored layout
    output lve_pkg::lve_ecc_state_e state_o,  // worst of the two halves
    output logic [1:0] halves_o  // half has an error
);

  import lve_pkg::*;

  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_DATA_W = ECC_HALF_DATA_W;
  localparam int unsigned HAMMING_W = ECC_HAMMING_W;
  localparam int unsigned HALF_CODE_W = ECC_HALF_CODE_W;

  // DECODE
  lve_ecc_state_e [HALVES-1:0] half_state;

  for (genvar half = 0; half < HALVES; half++) begin : g_halves
    logic [HALF_DATA_W-1:0] data;
    logic [  HAMMING_W-1:0] hamming;
    logic                   parity;
    logic [  HAMMING_W-1:0] syndrome;
    logic                   odd;
    logic [HALF_CODE_W-1:0] hit;  // one-hot, by Hamming position
    logic [HALF_DATA_W-1:0] data_fixed;
    logic [  HAMMING_W-1:0] hamming_fixed;
    logic                   parity_fixed;

    // Deinterleave
    for (genvar index = 0; index < HALF_DATA_W; index++) begin : g_data
      assign data[index] = code_i[2*index+half];
    end
    for (genvar check = 0; check < HAMMING_W; check++) begin : g_check_columns
      assign hamming[check] = code_i[KEY_W+2*check+half];
    end
    assign parity = code_i[KEY_W+2*HAMMING_W+half];

    // Syndrome and overall parity
    // The check bits and the parity are formed exactly as the encoder forms
    // them and then compared with the read ones. The proof needs that shared
    // form to stay fast, and synthesis rebalances the trees anyway.
    for (genvar check = 0; check < HAMMING_W; check++) begin : g_syndrome
      assign syndrome[check] = hamming[check]
          ^ (^(data & ECC_DATA_MASKS[check]) ^ ^(row_i & ROW_MASKS[half][check]));
    end
    assign odd = parity ^ ^{data, hamming};

    // A flip is taken only with odd parity, so an even-parity syndrome never
    // changes a bit.
    for (genvar position = 0; position < HALF_CODE_W; position++) begin : g_hits
      assign hit[position] = odd && syndrome == HAMMING_W'(position);
    end

    for (genvar index = 0; index < HALF_DATA_W; index++) begin : g_data_fixed
      assign data_fixed[index] = data[index] ^ hit[ecc_data_position(index)];
    end
    for (genvar check = 0; check < HAMMING_W; check++) begin : g_hamming_fixed
      assign hamming_fixed[check] = hamming[check] ^ hit[1<<check];
    end
    assign parity_fixed = parity ^ hit[0];

    // Outcome
    always_comb begin
      if (!odd) begin
        half_state[half] = (syndrome == '0) ? ECC_CLEAN : ECC_UNCORRECTABLE;
      end else begin
        half_state[half] = (32'(syndrome) < HALF_CODE_W) ? ECC_CORRECTED : ECC_UNCORRECTABLE;
      end
    end

    // Outputs
    assign key_o[half*HALF_DATA_W+:HALF_DATA_W] = data_fixed;
    for (genvar index = 0; index < HALF_DATA_W; index++) begin : g_data_columns
      assign code_o[2*index+half] = data_fixed[index];
    end
    for (genvar check = 0; check < HAMMING_W; check++) begin : g_check_columns_fixed
      assign code_o[KEY_W+2*check+half] = hamming_fixed[check];
    end
    assign code_o[KEY_W+2*HAMMING_W+half] = parity_fixed;
    assign halves_o[half] = half_state[half] != ECC_CLEAN;
  end

  // The state encoding is ordered, so the worst half is the larger.
  assign state_o = (half_state[1] > half_state[0]) ? half_state[1] : half_state[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({code_i, row_i})) begin
      known_outputs_a : assert final (!$isunknown({key_o, code_o, state_o, halves_o}));
      clean_halves_a : assert final ((state_o == ECC_CLEAN) == (halves_o == '0));
    end
  end
`endif

endmodule
