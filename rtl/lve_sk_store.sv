// Session keys of the management crypto unit, one checked row per unicast context, with their scrub.
module lve_sk_store
  import lve_pkg::*;
#(
    parameter  lve_cfg_t    CFG  = LVE_CFG_DEFAULT,
    localparam int unsigned ROWS = CFG.ports * CFG.onus
) (
    input logic clk_i,
    input logic rst_ni,
    input logic req_valid_i,  // held until req_ready_o
    output logic req_ready_o,  // low during a scrub step and while busy
    input lve_sk_op_e req_op_i,
    input logic [MC_PORT_W-1:0] req_port_i,
    input logic [ONU_W-1:0] req_onu_i,
    input logic [KEY_W-1:0] req_key_i,  // SK_OP_WRITE
    input lve_ecc_inject_t req_inject_i,  // SK_OP_WRITE
    output logic rsp_valid_o,  // one cycle per accepted request
    output lve_sk_status_e rsp_status_o,  // SK_OP_READ; SK_OK for a write or a zeroize
    output logic [KEY_W-1:0] rsp_key_o,  // SK_OP_READ with SK_OK: the corrected key, zero otherwise
    input logic scrub_hold_i,  // a command is in the unit, so no scrub step starts
    input lve_scrub_cfg_t scrub_cfg_i,
    output logic ecc_valid_o,
    output lve_sk_ev_t ecc_o,
    output logic scrub_pass_o
);

  localparam int unsigned ADDR_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned HALF_W = KEY_W / 2;
  localparam int unsigned MIN_PERIOD = 4;  // shortest scrub period, the bound of a step
  localparam int unsigned PASS_DELAY = 3;  // visit of the last row to the pass pulse

  typedef logic [ADDR_W-1:0] addr_t;

  localparam addr_t LAST_ROW = addr_t'(ROWS - 1);
  localparam logic [ONU_W-1:0] LAST_ONU = ONU_W'(CFG.onus - 1);

  if (CFG.onus < 1 || CFG.onus > (1 << ONU_W) || ROWS < 1 || ROWS > (1 << SK_ROW_W))
  begin : g_rows_check
    $error("lve_sk_store needs 1 to 2 ** ONU_W ONUs and 1 to 2 ** SK_ROW_W rows");
  end

  function automatic addr_t row_of(logic [MC_PORT_W-1:0] port, logic [ONU_W-1:0] onu);
    return addr_t'(32'(port) * CFG.onus + 32'(onu));
  endfunction

  // Key bit 64h + i is stored at column 2i + h.
  function automatic logic [KEY_W-1:0] key_of(logic [ECC_CODE_W-1:0] code);
    for (int i = 0; i < HALF_W; i++) begin
      key_of[i]        = code[2*i];
      key_of[HALF_W+i] = code[2*i+1];
    end
  endfunction

  // CONTROL
  // A request is captured when accepted and runs alone. A read takes ACCESS,
  // DECODE and DECIDE, and a corrected one adds RESPOND after its write-back.
  // A scrub step reads in the IDLE cycle of its visit and then takes DECODE
  // and DECIDE.
  typedef enum logic [2:0] {
    IDLE,
    ACCESS,  // row state looked up, RAM read or written
    DECODE,  // word read is decoded
    DECIDE,  // write-back or poisoning
    RESPOND
  } state_e;

  state_e                                 state_q;
  state_e                                 state_d;
  logic                                   scrub_q;  // the step in flight is the scrub's
  lve_sk_op_e                             op_q;
  addr_t                                  row_q;
  logic            [           ONU_W-1:0] onu_q;  // zeroize: ONU of the row being written
  logic            [           KEY_W-1:0] key_q;
  lve_ecc_inject_t                        inject_q;
  lve_sk_status_e                         status_q;
  lve_sk_status_e                         status_d;

  logic            [            ROWS-1:0] valid_q;
  logic            [            ROWS-1:0] poisoned_q;

  logic            [SCRUB_INTERVAL_W-1:0] period;
  logic            [SCRUB_INTERVAL_W-1:0] wait_q;
  addr_t                                  scrub_row_q;
  logic            [      PASS_DELAY-1:0] pass_q;

  logic                                   accept;
  logic                                   visit;
  logic                                   visit_read;
  logic                                   lookup_valid;
  logic                                   lookup_poisoned;
  logic                                   zero_last;
  logic                                   zero_step;  // a zeroize moves to its next row

  lve_ecc_state_e                         decoded_state_q;
  logic            [                 1:0] halves_q;
  logic            [      ECC_CODE_W-1:0] code_q;
  logic                                   writeback;
  logic [2**ADDR_W-1:0] valid_rows;
  logic [2**ADDR_W-1:0] poisoned_rows;
  logic                                   poison;

  assign req_ready_o = state_q == IDLE;
  assign accept = req_valid_i && req_ready_o;

  // Rows past ROWS read zero. A one-row build would otherwise index past the end of its flags.
  assign valid_rows = (2 ** ADDR_W)'(valid_q);
  assign poisoned_rows = (2 ** ADDR_W)'(poisoned_q);
  assign lookup_valid = valid_rows[row_q];
  assign lookup_poisoned = poisoned_rows[row_q];
  assign zero_last = onu_q == LAST_ONU;
  assign zero_step = state_q == ACCESS && op_q == SK_OP_ZEROIZE && !zero_last;

  assign writeback = state_q == DECIDE && decoded_state_q == ECC_CORRECTED;
  assign poison = state_q == DECIDE && decoded_state_q == ECC_UNCORRECTABLE;

  always_comb begin
    state_d  = state_q;
    status_d = status_q;
    unique case (state_q)
      IDLE: begin
        if (accept) begin
          state_d = ACCESS;
        end else if (visit_read) begin
          state_d = DECODE;
        end
      end
      ACCESS: begin
        unique case (op_q)
          SK_OP_READ: begin
            if (lookup_poisoned) begin
              state_d  = RESPOND;
              status_d = SK_POISONED;
            end else if (!lookup_valid) begin
              state_d  = RESPOND;
              status_d = SK_EMPTY;
            end else begin
              state_d = DECODE;
            end
          end
          SK_OP_ZEROIZE: begin
            if (zero_last) begin
              state_d  = RESPOND;
              status_d = SK_OK;
            end
          end
          default: begin
            state_d  = RESPOND;
            status_d = SK_OK;
          end
        endcase
      end
      DECODE:  state_d = DECIDE;
      DECIDE: begin
        if (writeback && !scrub_q) begin
          state_d  = RESPOND;
          status_d = SK_OK;
        end else begin
          state_d = IDLE;
        end
      end
      default: state_d = IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= IDLE;
      status_q <= SK_OK;
      scrub_q  <= 1'b0;
      op_q     <= SK_OP_READ;
      row_q    <= '0;
      onu_q    <= '0;
      inject_q <= '0;
    end else begin
      state_q  <= state_d;
      status_q <= status_d;
      // Each register takes one enable and a complete select. An else-if chain
      // of exclusive branches leaves an x default in the equivalence reference.
      if (accept) begin
        op_q     <= req_op_i;
        inject_q <= (req_op_i == SK_OP_WRITE) ? req_inject_i : '0;
      end
      if (accept || visit_read) begin
        scrub_q <= !accept;
      end
      if (accept || zero_step) begin
        onu_q <= accept ? '0 : onu_q + 1'b1;
      end
      if (accept || visit_read || zero_step) begin
        row_q <= accept ? row_of(req_port_i, (req_op_i == SK_OP_ZEROIZE) ? '0 : req_onu_i) :
            visit_read ? scrub_row_q : row_q + 1'b1;
      end
    end
  end

  // The written key is dropped once it is in the RAM.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q <= '0;
    end else if (state_q != IDLE || (accept && req_op_i == SK_OP_WRITE)) begin
      key_q <= (state_q == IDLE) ? req_key_i : '0;
    end
  end

  // ROW STATE
  // A poisoned row is not valid, so every row is empty, valid or poisoned.
  logic [ROWS-1:0] zeroize_rows;
  logic [ROWS-1:0] write_rows;
  logic [ROWS-1:0] poison_rows;

  always_comb begin
    for (int unsigned row = 0; row < ROWS; row++) begin
      zeroize_rows[row] = accept && req_op_i == SK_OP_ZEROIZE && row / CFG.onus == 32'(req_port_i);
      write_rows[row]   = state_q == ACCESS && op_q == SK_OP_WRITE && row_q == addr_t'(row);
      poison_rows[row]  = poison && row_q == addr_t'(row);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      poisoned_q <= '0;
    end else begin
      for (int unsigned row = 0; row < ROWS; row++) begin
        if (zeroize_rows[row] || write_rows[row] || poison_rows[row]) begin
          valid_q[row]    <= !zeroize_rows[row] && write_rows[row];
          poisoned_q[row] <= !zeroize_rows[row] && !write_rows[row];
        end
      end
    end
  end

  // SCRUB
  // The interval counter runs whenever the scrub is not due, so that visits
  // keep their spacing. A due visit that may not start holds its row.
  assign period = (scrub_cfg_i.interval < SCRUB_INTERVAL_W'(MIN_PERIOD))
      ? SCRUB_INTERVAL_W'(MIN_PERIOD) : scrub_cfg_i.interval;

  assign visit = wait_q == '0 && scrub_cfg_i.enable && !scrub_hold_i && !req_valid_i
      && state_q == IDLE;
  assign visit_read = visit && valid_rows[scrub_row_q] && !poisoned_rows[scrub_row_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q      <= '0;
      scrub_row_q <= '0;
      pass_q      <= '0;
    end else begin
      if (visit) begin
        wait_q      <= period - 1'b1;
        scrub_row_q <= (scrub_row_q == LAST_ROW) ? '0 : scrub_row_q + 1'b1;
      end else if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end
      // The pulse comes a fixed time after the visit, after the outcome of
      // a step, whether the row was read or not.
      pass_q <= {pass_q[PASS_DELAY-2:0], visit && scrub_row_q == LAST_ROW};
    end
  end

  assign scrub_pass_o = pass_q[PASS_DELAY-1];

  // ENCODER AND INJECTION
  logic [ECC_CODE_W-1:0] encoded;
  logic [ECC_CODE_W-1:0] inject_mask;

  // A zeroize has no key captured, so it writes the zero key's codeword.
  lve_ecc_enc #(
      .ROW_W    (SK_ROW_W),
      .ROW_MASKS(SK_ROW_MASKS)
  ) u_encoder (
      .key_i (key_q),
      .row_i (SK_ROW_W'(row_q)),
      .code_o(encoded)
  );

  always_comb begin
    inject_mask = '0;
    for (int b = 0; b < ECC_CODE_W; b++) begin
      inject_mask[b] = inject_q.armed && ((inject_q.flip[0] && inject_q.pos_a == ECC_POS_W'(b))
          || (inject_q.flip[1] && inject_q.pos_b == ECC_POS_W'(b)));
    end
  end

  // RAM
  logic                   ram_req;
  logic                   ram_we;
  addr_t                  ram_addr;
  logic  [ECC_CODE_W-1:0] ram_wdata;
  logic  [ECC_CODE_W-1:0] ram_rdata;

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = row_q;
    ram_wdata = encoded;
    if (visit_read) begin
      ram_req  = 1'b1;
      ram_addr = scrub_row_q;
    end else if (state_q == ACCESS) begin
      unique case (op_q)
        SK_OP_READ: ram_req = lookup_valid && !lookup_poisoned;
        SK_OP_WRITE: begin
          ram_req   = 1'b1;
          ram_we    = 1'b1;
          ram_wdata = encoded ^ inject_mask;
        end
        default: begin
          ram_req = 1'b1;
          ram_we  = 1'b1;
        end
      endcase
    end else if (writeback) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_wdata = code_q;
    end
  end

  // No key stays on the read port once the row is decoded. A flop array drops
  // the row by itself, and macros read their zero row in DECODE, a cycle in
  // which the store never uses the RAM.
  lve_ram_1rw #(
      .DEPTH     (ROWS),
      .WIDTH     (ECC_CODE_W),
      .CLEAR_READ(1'b1),
      .ZERO_ROW  (1'b1)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // DECODE STAGE
  // The word is decoded straight from the RAM's output and registered, so
  // that the write-back and the response start from flops.
  logic           [     KEY_W-1:0] fixed_key;
  logic           [ECC_CODE_W-1:0] fixed_code;
  lve_ecc_state_e                  fixed_state;
  logic           [           1:0] fixed_halves;

  lve_ecc_dec #(
      .ROW_W    (SK_ROW_W),
      .ROW_MASKS(SK_ROW_MASKS)
  ) u_decoder (
      .code_i  (ram_rdata),
      .row_i   (SK_ROW_W'(row_q)),
      .key_o   (fixed_key),
      .code_o  (fixed_code),
      .state_o (fixed_state),
      .halves_o(fixed_halves)
  );

  // The key is taken from the registered corrected row.
  logic unused_key;
  assign unused_key = ^fixed_key;

  // The corrected row is kept only until its write-back and response.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded_state_q <= ECC_CLEAN;
      halves_q        <= '0;
      code_q          <= '0;
    end else if (state_q == DECODE) begin
      decoded_state_q <= fixed_state;
      halves_q        <= fixed_halves;
      code_q          <= fixed_code;
    end else if (state_d != RESPOND) begin
      decoded_state_q <= ECC_CLEAN;
      halves_q        <= '0;
      code_q          <= '0;
    end
  end

  // DECIDE STAGE AND RESPONSE
  // Clean and poisoned reads answer from DECIDE, a corrected read after its
  // write-back, and the others from RESPOND.
  logic respond_now;

  assign respond_now = state_q == DECIDE && !scrub_q && !writeback;

  assign rsp_valid_o = respond_now || state_q == RESPOND;
  assign rsp_status_o = respond_now ? (poison ? SK_POISONED : SK_OK) : status_q;
  assign rsp_key_o = (rsp_valid_o && rsp_status_o == SK_OK && op_q == SK_OP_READ) ? key_of(
      code_q
  ) : '0;

  // EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_valid_o <= 1'b0;
      ecc_o       <= '0;
    end else begin
      ecc_valid_o <= writeback || poison;
      if (writeback || poison) begin
        ecc_o.src           <= scrub_q ? SK_SRC_SCRUB : SK_SRC_COMMAND;
        ecc_o.uncorrectable <= poison;
        ecc_o.halves        <= halves_q;
        ecc_o.row           <= SK_ROW_W'(row_q);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic pending_q;  // a request is accepted and not answered
  int unsigned age_q;
  logic [ROWS-1:0] zeroed_q;
  logic zeroize_accepted_q;
  logic zero_write;
  logic [ROWS-1:0] port_rows;
  logic [MC_PORT_W-1:0] port_q;

  assign zero_write = state_q == ACCESS && op_q == SK_OP_ZEROIZE;

  always_comb begin
    for (int unsigned row = 0; row < ROWS; row++) begin
      port_rows[row] = row / CFG.onus == 32'(port_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q          <= 1'b0;
      port_q             <= '0;
      age_q              <= 0;
      zeroed_q           <= '0;
      zeroize_accepted_q <= 1'b0;
    end else begin
      if (accept) begin
        pending_q <= 1'b1;
        port_q    <= req_port_i;
        age_q     <= 0;
      end else if (rsp_valid_o) begin
        pending_q <= 1'b0;
      end else begin
        age_q <= age_q + 1;
      end
      if (accept) begin
        zeroed_q <= '0;
      end else if (zero_write) begin
        zeroed_q[row_q] <= 1'b1;
      end
      zeroize_accepted_q <= accept && req_op_i == SK_OP_ZEROIZE;
    end
  end

  // Scrub spacing
  // Each spacing takes the period of the visit that starts it, so a setting
  // change is judged at the visits and not at the pass pulse, which comes
  // PASS_DELAY cycles after the visit that ends the pass.
  logic scrub_blocked;  // a command or a pause may delay the next visit
  logic last_visit;
  logic spacing_steady_q;
  int unsigned since_visit_q;
  logic [SCRUB_INTERVAL_W-1:0] visit_period_q;
  logic pass_steady_q;  // one period at every visit and nothing blocked since the pass began
  logic [SCRUB_INTERVAL_W-1:0] pass_period_q;
  logic ended_steady_q;  // verdict of the last ended pass, held for its pulse
  logic [SCRUB_INTERVAL_W-1:0] ended_period_q;
  int unsigned since_pass_q;

  assign scrub_blocked = req_valid_i || (state_q != IDLE && !scrub_q) || !scrub_cfg_i.enable
      || scrub_hold_i;
  assign last_visit = visit && scrub_row_q == LAST_ROW;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_steady_q <= 1'b0;
      since_visit_q    <= 0;
      visit_period_q   <= '0;
      pass_steady_q    <= 1'b0;
      pass_period_q    <= '0;
      ended_steady_q   <= 1'b0;
      ended_period_q   <= '0;
      since_pass_q     <= 0;
    end else begin
      if (visit) begin
        spacing_steady_q <= 1'b1;
        since_visit_q    <= 1;
        visit_period_q   <= period;
      end else begin
        since_visit_q <= since_visit_q + 1;
        if (scrub_blocked) begin
          spacing_steady_q <= 1'b0;
        end
      end

      if (last_visit) begin
        ended_steady_q <= pass_steady_q;
        ended_period_q <= pass_period_q;
        pass_steady_q  <= 1'b1;
        pass_period_q  <= period;
      end else if (scrub_blocked || (visit && period != pass_period_q)) begin
        pass_steady_q <= 1'b0;
      end

      if (scrub_pass_o) begin
        since_pass_q <= 1;
      end else begin
        since_pass_q <= since_pass_q + 1;
      end
    end
  end

  // One request at a time
  one_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !pending_q);

  response_to_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> pending_q);

  request_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      {req_op_i, req_port_i, req_onu_i}
  ));

  request_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i |-> 32'(req_port_i) < CFG.ports
        && (req_op_i == SK_OP_ZEROIZE || 32'(req_onu_i) < CFG.onus));

  read_response_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_q && op_q == SK_OP_READ |-> age_q < 3 || rsp_valid_o);

  write_response_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_q && op_q == SK_OP_WRITE |-> age_q < 2 || rsp_valid_o);

  zeroize_response_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_q && op_q == SK_OP_ZEROIZE |-> age_q < CFG.onus + 1 || rsp_valid_o);

  response_not_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> age_q != 0);

  key_only_with_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(rsp_valid_o && rsp_status_o == SK_OK && op_q == SK_OP_READ) |-> rsp_key_o == '0);

  no_key_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == IDLE |-> key_q == '0 && code_q == '0);

  // Every read is decoded in the cycle after it, in DECODE.
  localparam bit RAM_FLOPS = ROWS * ECC_CODE_W <= RAM_FLOP_MAX_BITS;  // as lve_ram_1rw builds it

  decode_ram_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == DECODE |-> !ram_req);

  if (RAM_FLOPS) begin : g_flop_read_checks
    read_port_cleared_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != DECODE |-> ram_rdata == '0);
  end else begin : g_macro_read_checks
    // The macro outputs are unknown until the first clearing read.
    logic read_seen_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_seen_q <= 1'b0;
      end else if (ram_req && !ram_we) begin
        read_seen_q <= 1'b1;
      end
    end

    read_port_cleared_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_seen_q && state_q != DECODE |-> ram_rdata == '0);
  end

  // RAM use
  no_invalid_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_req && !ram_we |-> valid_q[ram_addr] && !poisoned_q[ram_addr]);

  writeback_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writeback |-> !accept && !visit_read);

  scrub_step_blocks_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_q && state_q inside {DECODE, DECIDE} |-> !req_ready_o);

  scrub_after_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_q && state_q == DECIDE |=> state_q == IDLE);

  // Row state
  valid_not_poisoned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_q & poisoned_q) == '0);

  // Zeroize
  zeroize_clears_port_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    zeroize_accepted_q |-> ((valid_q | poisoned_q) & port_rows) == '0);

  zeroize_own_rows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    zero_write |-> port_rows[row_q] && !zeroed_q[row_q]);

  zeroize_every_row_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && op_q == SK_OP_ZEROIZE |-> zeroed_q == port_rows);

  // Scrub pass period
  visit_interval_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    visit && spacing_steady_q |-> since_visit_q == 32'(visit_period_q));

  pass_period_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_pass_o && ended_steady_q |-> since_pass_q == ROWS * 32'(ended_period_q));

  visit_spacing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) visit |-> wait_q == '0);
`endif

endmodule
