// Testbench for the key store code against a model of it, and for scrub passes over a store.
module tb_lve_ecc;

  import lve_pkg::*;

  localparam int PERIOD = 4;
  localparam int HALF_DATA_W = KEY_W / 2;
  localparam int RANDOM_READS = 20000;
  localparam int SWEEP_KEYS = 6;
  localparam int MAX_MESSAGES = 20;
  localparam int HALF_CODE_W = ECC_CODE_W / 2;

  typedef enum int {
    READ_CLEAN,
    READ_SINGLE,
    READ_DOUBLE,
    READ_OTHER_ROW,
    READ_ANY         // any word, judged by its syndrome
  } read_e;

  // DUT
  logic                            clk;
  logic           [     KEY_W-1:0] key;
  logic           [ ECC_ROW_W-1:0] row;
  logic           [ ECC_ROW_W-1:0] read_row;
  logic           [ECC_CODE_W-1:0] code;
  logic           [ECC_CODE_W-1:0] flips;
  logic           [ECC_CODE_W-1:0] read_code;
  logic           [     KEY_W-1:0] key_out;
  logic           [ECC_CODE_W-1:0] code_out;
  lve_ecc_state_e                  state;
  logic           [           1:0] halves;

  read_e                           kind;
  int                              pos_a;
  int                              pos_b;
  bit                              checking;

  lve_ecc_enc u_enc (
      .key_i (key),
      .row_i (row),
      .code_o(code)
  );

  assign read_code = code ^ flips;

  lve_ecc_dec u_dec (
      .code_i  (read_code),
      .row_i   (read_row),
      .key_o   (key_out),
      .code_o  (code_out),
      .state_o (state),
      .halves_o(halves)
  );

  // The decoder's own output, read again
  logic           [     KEY_W-1:0] reread_key;
  logic           [ECC_CODE_W-1:0] reread_code;
  lve_ecc_state_e                  reread_state;
  logic           [           1:0] reread_halves;

  lve_ecc_dec u_reread (
      .code_i  (code_out),
      .row_i   (read_row),
      .key_o   (reread_key),
      .code_o  (reread_code),
      .state_o (reread_state),
      .halves_o(reread_halves)
  );

  // CLOCK AND RESET
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(PERIOD / 4) rst_n = 1'b1;
  end

  // SCRUB PASSES
  // The store of the ONU build has rows 0, 1, 256 and 257, that of the OLT
  // all 258.
  localparam int STORES = 2;

  logic [STORES-1:0] store_done;
  int store_passed[STORES];
  int store_failed[STORES];

  lve_key_scrub_check #(
      .CFG(LVE_CFG_ONU)
  ) u_onu_store (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (store_done[0]),
      .passed_o(store_passed[0]),
      .failed_o(store_failed[0])
  );

  lve_key_scrub_check #(
      .CFG(LVE_CFG_DEFAULT)
  ) u_olt_store (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (store_done[1]),
      .passed_o(store_passed[1]),
      .failed_o(store_failed[1])
  );

  // MODEL
  // The code as the microarchitecture notes give it. Stored position b is in
  // half b % 2. Data bit i of a half sits at the (i + 1)-th Hamming position
  // that is not a power of two, check bit j < 7 at 2^j and the overall parity
  // at 0. The row enters the Hamming bits through M_0, and through M_0 of the
  // bit-reversed row in half 1.
  int data_position[HALF_DATA_W];
  int passed;
  int failed;
  int outcomes[3];  // READ_ANY halves by expected outcome
  int odd_invalid;  // READ_ANY halves with odd parity and no position

  function automatic void property_failed(string name);
    failed++;
    if (failed <= MAX_MESSAGES) $error("%s failed", name);
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_MESSAGES) $error("%s", what);
    end
  endtask

  function automatic void build_positions();
    int count = 0;
    for (int position = 1; count < HALF_DATA_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        data_position[count] = position;
        count++;
      end
    end
  endfunction

  function automatic int hamming_position(int stored);
    int index = stored / 2;
    if (stored < KEY_W) return data_position[index];
    index = (stored - KEY_W) / 2;
    return (index == 7) ? 0 : (1 << index);
  endfunction

  function automatic int row_map(int half, int row_number);
    logic [8:0] r = 9'(row_number);
    logic [6:0] map;
    if (half == 1) r = {<<{r}};
    map[0] = r[0] ^ r[7];
    map[1] = r[1] ^ r[7];
    map[2] = r[2] ^ r[8];
    map[3] = r[3] ^ r[8];
    map[4] = r[4];
    map[5] = r[5];
    map[6] = r[6];
    return int'(map);
  endfunction

  function automatic int syndrome_of(logic [ECC_CODE_W-1:0] word, int row_number, int half);
    int syndrome = row_map(half, row_number);
    for (int stored = half; stored < ECC_CODE_W; stored += 2) begin
      if (word[stored]) syndrome ^= hamming_position(stored);
    end
    return syndrome;
  endfunction

  function automatic int stored_at(int position, int half);
    for (int stored = half; stored < ECC_CODE_W; stored += 2) begin
      if (hamming_position(stored) == position) return stored;
    end
    return -1;
  endfunction

  function automatic bit parity_of(logic [ECC_CODE_W-1:0] word, int half);
    bit parity = 1'b0;
    for (int stored = half; stored < ECC_CODE_W; stored += 2) parity ^= word[stored];
    return parity;
  endfunction

  // A stored word's half h is the key's bits 64h to 64h + 63 on the even or odd columns.
  function automatic logic [HALF_DATA_W-1:0] half_data(logic [ECC_CODE_W-1:0] word, int half);
    for (int index = 0; index < HALF_DATA_W; index++) half_data[index] = word[2*index+half];
  endfunction

  function automatic logic [HALF_DATA_W-1:0] half_key(logic [KEY_W-1:0] value, int half);
    return value[half*HALF_DATA_W+:HALF_DATA_W];
  endfunction

  function automatic logic [ECC_CODE_W-1:0] half_bits(logic [ECC_CODE_W-1:0] word, int half);
    half_bits = '0;
    for (int stored = half; stored < ECC_CODE_W; stored += 2) half_bits[stored] = word[stored];
  endfunction

  // ONE READ
  // The outcome follows from the flips per half (none clean, one corrected,
  // two uncorrectable), and a read under another row is uncorrectable in
  // every half whose row map tells the two rows apart. Any other word is
  // judged by its syndrome and parity: a zero syndrome with even parity is
  // clean, odd parity with a zero syndrome or a position of the half is
  // corrected at that position, and the rest is uncorrectable.
  task automatic read(read_e read_kind, logic [KEY_W-1:0] value, int row_number,
                      int read_row_number, logic [ECC_CODE_W-1:0] flip_mask, int first, int second);
    int flips_in;
    int syndrome;
    bit parity;
    lve_ecc_state_e expected[2];
    lve_ecc_state_e worst;
    logic [ECC_CODE_W-1:0] expected_code;
    string where;

    @(negedge clk);
    key = value;
    row = ECC_ROW_W'(row_number);
    read_row = ECC_ROW_W'(read_row_number);
    flips = flip_mask;
    kind = read_kind;
    pos_a = first;
    pos_b = second;
    checking = 1'b1;
    #1;

    where = $sformatf(
        "key %h row %0d read row %0d flips %h kind %s",
        value,
        row_number,
        read_row_number,
        flip_mask,
        read_kind.name()
    );

    // Encoder
    for (int half = 0; half < 2; half++) begin
      check(half_data(code, half) == half_key(value, half), $sformatf(
            "%s: half %0d of the code does not hold the key", where, half));
      check(syndrome_of(code, row_number, half) == 0 && parity_of(code, half) == 1'b0, $sformatf(
            "%s: half %0d of the code is no codeword of its row", where, half));
    end

    // Decoder
    worst = ECC_CLEAN;
    expected_code = read_code;
    for (int half = 0; half < 2; half++) begin
      if (read_kind == READ_ANY) begin
        syndrome = syndrome_of(read_code, read_row_number, half);
        parity   = parity_of(read_code, half);
        if (!parity) begin
          expected[half] = (syndrome == 0) ? ECC_CLEAN : ECC_UNCORRECTABLE;
        end else if (syndrome < HALF_CODE_W) begin
          expected[half] = ECC_CORRECTED;
          expected_code[stored_at(syndrome, half)] ^= 1'b1;
        end else begin
          expected[half] = ECC_UNCORRECTABLE;
          odd_invalid++;
        end
        outcomes[expected[half]]++;
      end else begin
        flips_in = 0;
        for (int stored = half; stored < ECC_CODE_W; stored += 2) begin
          flips_in += int'(flip_mask[stored]);
        end
        case (flips_in)
          0: expected[half] = ECC_CLEAN;
          1: expected[half] = ECC_CORRECTED;
          default: expected[half] = ECC_UNCORRECTABLE;
        endcase
        if (row_map(half, row_number) != row_map(half, read_row_number)) begin
          expected[half] = ECC_UNCORRECTABLE;
        end
        if (expected[half] != ECC_UNCORRECTABLE) begin
          for (int stored = half; stored < ECC_CODE_W; stored += 2) begin
            expected_code[stored] = code[stored];
          end
        end
      end
      if (expected[half] > worst) worst = expected[half];

      check(halves[half] == (expected[half] != ECC_CLEAN), $sformatf(
            "%s: half %0d flagged %b, expected %s", where, half, halves[half], expected[half].name()
            ));
      check(half_bits(code_out, half) == half_bits(expected_code, half), $sformatf(
            "%s: half %0d of the corrected code is %h, expected %h",
            where,
            half,
            half_bits(
                code_out, half
            ),
            half_bits(
                expected_code, half
            )
            ));
      check(half_key(key_out, half) == half_data(expected_code, half), $sformatf(
            "%s: half %0d of the key is %h, expected %h",
            where,
            half,
            half_key(
                key_out, half
            ),
            half_data(
                expected_code, half
            )
            ));
    end
    check(state == worst, $sformatf("%s: state %s, expected %s", where, state.name(), worst.name()
          ));
  endtask

  // STIMULUS
  function automatic logic [KEY_W-1:0] random_key();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic logic [KEY_W-1:0] sweep_key(int index);
    case (index)
      0: return '0;
      1: return '1;
      2: return {(KEY_W / 2) {2'b01}};
      default: return random_key();
    endcase
  endfunction

  function automatic int random_row();
    return $urandom_range(ECC_ROWS - 1);
  endfunction

  function automatic int other_row_of(int row_number);
    int other = $urandom_range(ECC_ROWS - 2);
    return (other >= row_number) ? other + 1 : other;
  endfunction

  function automatic int other_position(int position, bit same_half);
    int other;
    do begin
      other = 2 * $urandom_range(HALF_CODE_W - 1) + ((position % 2) ^ int'(!same_half));
    end while (other == position);
    return other;
  endfunction

  function automatic logic [ECC_CODE_W-1:0] mask_of(int first, int second = -1, int third = -1);
    mask_of = '0;
    mask_of[first] = 1'b1;
    if (second >= 0) mask_of[second] = 1'b1;
    if (third >= 0) mask_of[third] = 1'b1;
  endfunction

  // A random word, three flips in one half, or one flip under another row
  task automatic read_any(logic [KEY_W-1:0] value, int row_number);
    int first = $urandom_range(ECC_CODE_W - 1);
    int second = other_position(first, 1'b1);
    int third;
    do third = other_position(first, 1'b1); while (third == second);
    case ($urandom_range(
        2
    ))
      0: begin
        read(READ_ANY, value, row_number, row_number, {
             $urandom(), $urandom(), $urandom(), $urandom(), 16'($urandom())}, 0, 0);
      end
      1: read(READ_ANY, value, row_number, row_number, mask_of(first, second, third), 0, 0);
      default: begin
        read(READ_ANY, value, row_number, other_row_of(row_number), mask_of(first), 0, 0);
      end
    endcase
  endtask

  task automatic random_reads(int count);
    for (int index = 0; index < count; index++) begin
      logic [KEY_W-1:0] value = random_key();
      int row_number = random_row();
      int first = $urandom_range(ECC_CODE_W - 1);
      int second = other_position(first, $urandom_range(1) == 1);
      case ($urandom_range(
          4
      ))
        0: read(READ_CLEAN, value, row_number, row_number, '0, 0, 0);
        1: read(READ_SINGLE, value, row_number, row_number, mask_of(first), first, 0);
        2: begin
          read(READ_DOUBLE, value, row_number, row_number, mask_of(first, second), first, second);
        end
        3: read(READ_OTHER_ROW, value, row_number, other_row_of(row_number), '0, 0, 0);
        default: read_any(value, row_number);
      endcase
    end
  endtask

  // Every single flip, for keys and rows that include the extremes
  task automatic single_sweeps();
    int rows[SWEEP_KEYS] = '{0, 255, 256, 257, 1, 170};
    for (int index = 0; index < SWEEP_KEYS; index++) begin
      logic [KEY_W-1:0] value = sweep_key(index);
      read(READ_CLEAN, value, rows[index], rows[index], '0, 0, 0);
      for (int position = 0; position < ECC_CODE_W; position++) begin
        read(READ_SINGLE, value, rows[index], rows[index], mask_of(position), position, 0);
      end
    end
  endtask

  // Every pair of flips, for one random key and row
  task automatic double_sweep();
    logic [KEY_W-1:0] value = random_key();
    int row_number = random_row();
    for (int first = 0; first < ECC_CODE_W; first++) begin
      for (int second = first + 1; second < ECC_CODE_W; second++) begin
        read(READ_DOUBLE, value, row_number, row_number, mask_of(first, second), first, second);
      end
    end
  endtask

  // Every pair of rows. The syndrome of a row mix-up does not depend on the
  // key, so one key covers every key.
  task automatic row_sweep();
    logic [KEY_W-1:0] value = random_key();
    for (int row_number = 0; row_number < ECC_ROWS; row_number++) begin
      for (int other = 0; other < ECC_ROWS; other++) begin
        if (other != row_number) read(READ_OTHER_ROW, value, row_number, other, '0, 0, 0);
      end
    end
  endtask

  // ASSERTIONS
  // The properties of the formal proof, on whatever the sequence drives
  logic [1:0] half_a;
  logic       same_half;

  assign half_a = 2'b01 << (pos_a % 2);
  assign same_half = (pos_a % 2) == (pos_b % 2);

  no_flip_a :
  assert property (@(posedge clk) checking && kind == READ_CLEAN |->
      state == ECC_CLEAN && halves == '0 && key_out == key && code_out == code)
  else property_failed("no_flip_a");

  single_flip_a :
  assert property (@(posedge clk) checking && kind == READ_SINGLE |->
      state == ECC_CORRECTED && halves == half_a && key_out == key && code_out == code)
  else property_failed("single_flip_a");

  double_same_half_a :
  assert property (@(posedge clk) checking && kind == READ_DOUBLE && same_half |->
      state == ECC_UNCORRECTABLE && halves == half_a && code_out == read_code)
  else property_failed("double_same_half_a");

  double_two_halves_a :
  assert property (@(posedge clk) checking && kind == READ_DOUBLE && !same_half |->
      state == ECC_CORRECTED && halves == 2'b11 && key_out == key && code_out == code)
  else property_failed("double_two_halves_a");

  other_row_a :
  assert property (@(posedge clk) checking && kind == READ_OTHER_ROW |->
      state == ECC_UNCORRECTABLE && halves != '0 && code_out == code)
  else property_failed("other_row_a");

  closure_a :
  assert property (@(posedge clk) checking && state != ECC_UNCORRECTABLE |->
      reread_state == ECC_CLEAN && reread_key == key_out && reread_code == code_out)
  else property_failed("closure_a");

  // READS DONE
  int reads[5];

  always @(posedge clk) begin
    if (checking) reads[kind]++;
  end

  // SEQUENCE
  initial begin
    passed = 0;
    failed = 0;
    odd_invalid = 0;
    outcomes = '{default: 0};
    checking = 1'b0;
    kind = READ_CLEAN;
    pos_a = 0;
    pos_b = 1;
    key = '0;
    row = '0;
    read_row = '0;
    flips = '0;
    build_positions();

    single_sweeps();
    double_sweep();
    row_sweep();
    random_reads(RANDOM_READS);
    @(negedge clk);
    checking = 1'b0;
    @(negedge clk);

    $display("%0d clean, %0d single, %0d double, %0d other-row and %0d other reads",
             reads[READ_CLEAN], reads[READ_SINGLE], reads[READ_DOUBLE], reads[READ_OTHER_ROW],
             reads[READ_ANY]);
    $display("halves of other reads: %0d clean, %0d corrected, %0d uncorrectable (%0d odd)",
             outcomes[ECC_CLEAN], outcomes[ECC_CORRECTED], outcomes[ECC_UNCORRECTABLE],
             odd_invalid);
    check(
        reads[READ_CLEAN] > 1000 && reads[READ_SINGLE] > 4000 && reads[READ_DOUBLE] > 10000
          && reads[READ_OTHER_ROW] > 66000 && reads[READ_ANY] > 3000,
        "too few reads of a kind");
    check(outcomes[ECC_CORRECTED] > 500 && outcomes[ECC_UNCORRECTABLE] > 500 && odd_invalid > 500,
          "too few other reads of an outcome");

    wait (&store_done);
    for (int store = 0; store < STORES; store++) begin
      passed += store_passed[store];
      failed += store_failed[store];
      if (store_passed[store] == 0) check(1'b0, $sformatf("store %0d checked nothing", store));
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
