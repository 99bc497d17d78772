module lve_aes_sbox_tb;

  logic [7:0] data;
  logic [7:0] result;
  int unsigned passed;
  int unsigned failed;

  lve_aes_sbox dut (
      .data_i(data),
      .data_o(result)
  );

  // REFERENCE
  // Multiplication in GF(2^8) modulo x^8 + x^4 + x^3 + x + 1, shift and add.
  function automatic logic [7:0] gf_mul(logic [7:0] a, logic [7:0] b);
    logic [7:0] product;
    logic [7:0] shifted;
    product = '0;
    shifted = a;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (b[bit_index]) product ^= shifted;
      shifted = {shifted[6:0], 1'b0} ^ (shifted[7] ? 8'h1b : 8'h00);
    end
    return product;
  endfunction

  function automatic logic [7:0] gf_inverse(logic [7:0] a);
    gf_inverse = '0;
    for (int candidate = 1; candidate < 256; candidate++) begin
      if (gf_mul(a, 8'(candidate)) == 8'h01) gf_inverse = 8'(candidate);
    end
  endfunction

  function automatic logic [7:0] reference_sbox(logic [7:0] a);
    logic [7:0] inverse;
    logic [7:0] image;
    inverse = gf_inverse(a);
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      image[bit_index] = inverse[bit_index] ^ inverse[(bit_index + 4) % 8] ^
                         inverse[(bit_index + 5) % 8] ^ inverse[(bit_index + 6) % 8] ^
                         inverse[(bit_index + 7) % 8];
    end
    return image ^ 8'h63;
  endfunction

  // SWEEP
  initial begin
    logic [7:0] expected;
    passed = 0;
    failed = 0;

    for (int value = 0; value < 256; value++) begin
      data = 8'(value);
      #1;
      expected = reference_sbox(8'(value));
      if (result === expected) begin
        passed++;
      end else begin
        failed++;
        $error("sbox(%02h) = %02h, expected %02h", value, result, expected);
      end
    end

    // Spot values from FIPS-197 guard the reference itself.
    if (reference_sbox(8'h00) !== 8'h63 || reference_sbox(8'h53) !== 8'hed) begin
      failed++;
      $error("reference S-box disagrees with FIPS-197");
    end else begin
      passed++;
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "S-box mismatches");
    $finish;
  end

endmodule
