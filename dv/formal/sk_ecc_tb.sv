// Simulation of the session-key code proof's properties on swept and random reads.
module tb_lve_sk_ecc;
  import lve_pkg::*;

  localparam int unsigned PROPERTIES = 7;
  localparam int unsigned RANDOM_READS = 20000;

  logic                  clk = 1'b0;
  logic [     KEY_W-1:0] key;
  logic [  SK_ROW_W-1:0] row;
  logic [  SK_ROW_W-1:0] other_row;
  logic [ ECC_POS_W-1:0] pos_a;
  logic [ ECC_POS_W-1:0] pos_b;
  logic [ ECC_POS_W-1:0] pos_c;
  logic [ ECC_POS_W-1:0] pos_d;
  logic [ECC_CODE_W-1:0] any_code;
  int                    reads = 0;

  always #5 clk = !clk;

  lve_sk_ecc_formal u_proof (
      .clk_i      (clk),
      .key_i      (key),
      .row_i      (row),
      .other_row_i(other_row),
      .pos_a_i    (pos_a),
      .pos_b_i    (pos_b),
      .pos_c_i    (pos_c),
      .pos_d_i    (pos_d),
      .any_code_i (any_code)
  );

  // STIMULUS
  // Every read keeps the proof's assumptions: two distinct rows, a pair of
  // positions in one half and a pair across the halves.
  function automatic logic [KEY_W-1:0] random_key();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  task automatic read(logic [SK_ROW_W-1:0] row_value, logic [SK_ROW_W-1:0] other_value,
                      int position);
    int second;
    @(negedge clk);
    key = random_key();
    row = row_value;
    other_row = other_value;
    pos_a = ECC_POS_W'(position);
    do second = $urandom_range(ECC_CODE_W - 1);
    while (second == position || second % 2 != position % 2);
    pos_b = ECC_POS_W'(second);
    pos_c = ECC_POS_W'($urandom_range(ECC_CODE_W - 1));
    do second = $urandom_range(ECC_CODE_W - 1); while (second % 2 == pos_c % 2);
    pos_d = ECC_POS_W'(second);
    any_code = {$urandom(), random_key()};
    reads++;
  endtask

  function automatic logic [SK_ROW_W-1:0] other_than(logic [SK_ROW_W-1:0] value);
    logic [SK_ROW_W-1:0] other;
    do other = SK_ROW_W'($urandom()); while (other == value);
    return other;
  endfunction

  initial begin
    key = '0;
    row = '0;
    other_row = 1;
    pos_a = '0;
    pos_b = 2;
    pos_c = '0;
    pos_d = 1;
    any_code = '0;

    // Every flip position, each on a random row
    for (int position = 0; position < ECC_CODE_W; position++) begin
      automatic logic [SK_ROW_W-1:0] value = SK_ROW_W'($urandom());
      read(value, other_than(value), position);
    end

    // Every row, read under each row one bit away and under a random row
    for (int value = 0; value < (1 << SK_ROW_W); value++) begin
      for (int bit_index = 0; bit_index < SK_ROW_W; bit_index++) begin
        read(SK_ROW_W'(value), SK_ROW_W'(value) ^ (SK_ROW_W'(1) << bit_index),
             $urandom_range(ECC_CODE_W - 1));
      end
      read(SK_ROW_W'(value), other_than(SK_ROW_W'(value)), $urandom_range(ECC_CODE_W - 1));
    end

    for (int index = 0; index < RANDOM_READS; index++) begin
      automatic logic [SK_ROW_W-1:0] value = SK_ROW_W'($urandom());
      read(value, other_than(value), $urandom_range(ECC_CODE_W - 1));
    end

    @(negedge clk);
    @(negedge clk);
    $display("%0d reads", reads);
    $display("%0d passed, %0d failed", reads * PROPERTIES - u_proof.failures, u_proof.failures);
    $finish;
  end

endmodule
