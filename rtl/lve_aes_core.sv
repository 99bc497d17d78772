// Iterative AES-128 encryption core on one round, two cycles a round, with its own key per block.
module lve_aes_core
  import lve_pkg::*;
#(
    parameter bit MASKED = 1'b0  // state and key in four shares
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic           [  KEY_W-1:0] key_i,
    input  logic           [BLOCK_W-1:0] block_i,
    input  logic                         clear_i,
    input  lve_mask_rand_t               mask_rand_i,
    output logic                         busy_o,
    output logic                         done_o,       // one cycle, 22 cycles after start_i
    output logic           [BLOCK_W-1:0] result_o      // held until the next start or clear
);

  localparam int unsigned ROUNDS = 10;
  localparam int unsigned LAST_STEP = 2 * ROUNDS;  // the final round's output is there
  localparam int unsigned STEP_W = $clog2(LAST_STEP + 1);

  // Rows past the tenth round are never selected.
  localparam logic [7:0] ROUND_CONST[2 ** (STEP_W - 1)] = '{
      8'h01, 8'h02, 8'h04, 8'h08, 8'h10, 8'h20, 8'h40, 8'h80,
      8'h1b, 8'h36, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00
  };

  // CONTROL
  // Step s is the cycle s after the input register was loaded. The round takes its input on
  // even steps and its output of round r shows at step 2r + 2.
  logic              running_q;
  logic              first_q;  // step 0, decoded ahead for the round input select
  logic [STEP_W-1:0] step_q;
  logic              done_q;
  logic              last_step;

  assign last_step = running_q && (step_q == STEP_W'(LAST_STEP));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      first_q   <= 1'b0;
      step_q    <= '0;
      done_q    <= 1'b0;
    end else if (clear_i) begin
      running_q <= 1'b0;
      first_q   <= 1'b0;
      step_q    <= '0;
      done_q    <= 1'b0;
    end else begin
      first_q <= start_i;
      done_q  <= last_step;
      if (start_i) begin
        running_q <= 1'b1;
        step_q    <= '0;
      end else if (last_step) begin
        running_q <= 1'b0;
        step_q    <= '0;
      end else if (running_q) begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  // ROUND CONTROLS
  // The round is held at zero whenever it has nothing to compute, so it keeps no trace of a
  // key between blocks.
  logic [7:0] round_const;
  logic       round_final;
  logic       round_clear;
  logic       round_in_valid;
  logic       round_valid;
  logic       round_tag;

  assign round_const    = ROUND_CONST[step_q[STEP_W-1:1]];
  assign round_final    = step_q == STEP_W'(LAST_STEP - 1);
  assign round_clear    = clear_i || !running_q || last_step;
  assign round_in_valid = running_q && !step_q[0];

  logic unused_round_tag;
  assign unused_round_tag = round_tag;

  // DATAPATH
  // The input registers are emptied once the round has taken them, so between blocks the key
  // is nowhere but in the result of the block before.
  if (!MASKED) begin : g_datapath
    logic [BLOCK_W-1:0] state_q;
    logic [  KEY_W-1:0] key_q;
    logic [BLOCK_W-1:0] result_q;
    logic [BLOCK_W-1:0] round_state;
    logic [  KEY_W-1:0] round_key;
    logic [BLOCK_W-1:0] round_in_state;
    logic [  KEY_W-1:0] round_in_key;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q <= '0;
        key_q   <= '0;
      end else if (start_i) begin
        state_q <= block_i ^ key_i;
        key_q   <= key_i;
      end else if (clear_i || first_q) begin
        state_q <= '0;
        key_q   <= '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        result_q <= '0;
      end else if (clear_i || start_i) begin
        result_q <= '0;
      end else if (last_step) begin
        result_q <= round_state;
      end
    end

    assign round_in_state = first_q ? state_q : round_state;
    assign round_in_key   = first_q ? key_q : round_key;

    lve_aes_round #(
        .tag_t(logic)
    ) u_round (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .round_const_i(round_const),
        .final_i      (round_final),
        .clear_i      (round_clear),
        .in_valid_i   (round_in_valid),
        .in_state_i   (round_in_state),
        .in_key_i     (round_in_key),
        .in_tag_i     (1'b0),
        .out_valid_o  (round_valid),
        .out_state_o  (round_state),
        .out_key_o    (round_key),
        .out_tag_o    (round_tag)
    );

    logic unused_mask_rand;
    assign unused_mask_rand = ^mask_rand_i;

    assign result_o = result_q;
  end else begin : g_datapath
    lve_block_shares_t               state_q;
    lve_key_shares_t                 key_q;
    logic              [BLOCK_W-1:0] result_q;
    lve_block_shares_t               round_state;
    lve_key_shares_t                 round_key;
    lve_block_shares_t               round_in_state;
    lve_key_shares_t                 round_in_key;

    // Entry split
    // The split takes zero outside a start, so the key of a running command reaches no share.
    // The block and the key are split apart and meet share by share after the input registers,
    // so that no net carries the first AddRoundKey in clear.
    logic              [  KEY_W-1:0] entry_key;
    logic              [BLOCK_W-1:0] entry_state;
    lve_key_shares_t                 split_key;
    lve_block_shares_t               split_state;

    assign entry_key   = start_i ? key_i : '0;
    assign entry_state = start_i ? block_i : '0;

    always_comb begin
      split_key[0]   = entry_key;
      split_state[0] = entry_state;
      for (int share = 1; share < int'(SHARES); share++) begin
        split_key[share]   = mask_rand_i.key[share-1];
        split_state[share] = mask_rand_i.state[share-1];
        split_key[0] ^= mask_rand_i.key[share-1];
        split_state[0] ^= mask_rand_i.state[share-1];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q <= '0;
        key_q   <= '0;
      end else if (start_i) begin
        state_q <= split_state;
        key_q   <= split_key;
      end else if (clear_i || first_q) begin
        state_q <= '0;
        key_q   <= '0;
      end
    end

    // Recombination
    // The round's output registers hold every intermediate state of a block, so their shares are
    // gated by a register set only in the last step. The XOR tree then sees the finished block
    // alone, and a gate on its own flop leaves no glitch of a decoded step through.
    logic               last_q;
    logic [BLOCK_W-1:0] finished;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_q <= 1'b0;
      end else begin
        last_q <= running_q && !clear_i && !start_i && (step_q == STEP_W'(LAST_STEP - 1));
      end
    end

    always_comb begin
      finished = '0;
      for (int share = 0; share < int'(SHARES); share++) begin
        finished ^= round_state[share] & {BLOCK_W{last_q}};
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        result_q <= '0;
      end else if (clear_i || start_i) begin
        result_q <= '0;
      end else if (last_step) begin
        result_q <= finished;
      end
    end

    // First AddRoundKey
    lve_block_shares_t first_state;

    always_comb begin
      for (int share = 0; share < int'(SHARES); share++) begin
        first_state[share] = state_q[share] ^ key_q[share];
      end
    end

    assign round_in_state = first_q ? first_state : round_state;
    assign round_in_key   = first_q ? key_q : round_key;

    lve_mask_round #(
        .tag_t(logic)
    ) u_round (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .round_const_i(round_const),
        .final_i      (round_final),
        .clear_i      (round_clear),
        .refresh_i    (mask_rand_i.refresh),
        .in_valid_i   (round_in_valid),
        .in_state_i   (round_in_state),
        .in_key_i     (round_in_key),
        .in_tag_i     (1'b0),
        .out_valid_o  (round_valid),
        .out_state_o  (round_state),
        .out_key_o    (round_key),
        .out_tag_o    (round_tag)
    );

    assign result_o = result_q;
  end

  assign busy_o = running_q;
  assign done_o = done_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  start_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !running_q && !clear_i);

  round_output_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    running_q && step_q != '0 |-> round_valid == !step_q[0]);

  cleared_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i |=> g_datapath.state_q == '0 && g_datapath.key_q == '0 && g_datapath.result_q == '0 &&
    !running_q);

  // The round's own assertion covers its first stage.
  idle_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !running_q |-> g_datapath.state_q == '0 && g_datapath.key_q == '0 &&
    g_datapath.round_state == '0 && g_datapath.round_key == '0);

  if (MASKED) begin : g_recombine_checks
    last_register_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) g_datapath.last_q == last_step);

    recombine_idle_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !g_datapath.last_q |-> g_datapath.finished == '0);
  end

  // The input registers hold a block for the one cycle that the round takes it.
  input_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !first_q |-> g_datapath.state_q == '0 && g_datapath.key_q == '0);

  first_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_q == (running_q && step_q == '0));

  done_pulse_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);
`endif

endmodule
