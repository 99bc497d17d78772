// Scrubber of one port's key rows, and the port's one pending repair.
module lve_key_scrub #(
    parameter lve_pkg::lve_cfg_t CFG = lve_pkg::LVE_CFG_DEFAULT,
    localparam int unsigned ROW_W = lve_pkg::ECC_ROW_W
) (
    input logic clk_i,
    input logic rst_ni,
    input lve_pkg::lve_scrub_cfg_t cfg_i,
    input logic idle_i,  // clearing sweep or zeroize in progress
    input logic hold_i,  // a key load is between the merge and its check
    // merge
    output logic scrub_valid_o,
    output logic [ROW_W-1:0] scrub_row_o,
    input logic scrub_take_i,
    output logic repair_valid_o,
    output logic [ROW_W-1:0] repair_row_o,
    input logic repair_take_i,
    // check stage
    input logic scrub_done_i,  // the scrub read in flight has been checked
    input logic corrected_i,  // a read that can ask for a repair is being checked
    input logic [ROW_W-1:0] scrub_done_row_i,
    input logic request_i,  // a corrected read asks for its row to be repaired
    input logic [ROW_W-1:0] request_row_i,
    // key stage
    input logic cancel_i,  // a key load was accepted
    input logic [ROW_W-1:0] cancel_row_i,
    output logic pass_o
);

  import lve_pkg::*;

  localparam logic [ROW_W-1:0] LAST_UNICAST = ROW_W'(2 * CFG.onus - 1);
  localparam logic [ROW_W-1:0] FIRST_BCAST = ROW_W'(ECC_BCAST_ROW);
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(ECC_BCAST_ROW + 1);

  // REPAIR SLOT
  // A scrub read holds the slot from the merge until it has been checked, so
  // that a corrected scrub read always gets its repair. Fragment requests that
  // meet a held or pending slot are dropped.
  typedef enum logic [1:0] {
    REPAIR_FREE,
    REPAIR_HELD,
    REPAIR_PENDING
  } repair_state_e;

  repair_state_e state_q;
  logic [ROW_W-1:0] repair_row_q;
  logic taken_request;
  logic dropped_request;

  assign taken_request   = request_i && (scrub_done_i || state_q == REPAIR_FREE);
  assign dropped_request = request_i && !taken_request;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= REPAIR_FREE;
      repair_row_q <= '0;
    end else if (idle_i) begin
      state_q <= REPAIR_FREE;
    end else begin
      if (taken_request) begin
        state_q      <= REPAIR_PENDING;
        repair_row_q <= request_row_i;
      end else if (scrub_done_i || repair_take_i) begin
        state_q <= REPAIR_FREE;
      end else if (scrub_take_i) begin
        state_q <= REPAIR_HELD;
      end else if (cancel_i && state_q == REPAIR_PENDING && cancel_row_i == repair_row_q) begin
        state_q <= REPAIR_FREE;
      end
    end
  end

  // A repair that entered behind a load of its row would escape the load's
  // cancel, so no repair enters while a load is on its way to the key stage.
  assign repair_valid_o = !idle_i && !hold_i && state_q == REPAIR_PENDING;
  assign repair_row_o   = repair_row_q;

  // SCRUB ROW AND INTERVAL
  logic [ROW_W-1:0] row_q;
  logic [SCRUB_INTERVAL_W-1:0] wait_q;
  logic [SCRUB_INTERVAL_W-1:0] interval;
  logic [ROW_W-1:0] next_row;

  assign interval = (cfg_i.interval == '0) ? SCRUB_INTERVAL_W'(1) : cfg_i.interval;

  always_comb begin
    if (row_q == LAST_ROW) begin
      next_row = '0;
    end else if (row_q == LAST_UNICAST) begin
      next_row = FIRST_BCAST;
    end else begin
      next_row = row_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q  <= '0;
      wait_q <= '0;
    end else if (idle_i) begin
      row_q  <= '0;
      wait_q <= '0;
    end else if (scrub_take_i) begin
      row_q  <= next_row;
      wait_q <= interval - 1'b1;
    end else if (wait_q != '0) begin
      wait_q <= wait_q - 1'b1;
    end
  end

  // A request in the same cycle wins the slot. The scrub read waits behind
  // any corrected read, which keeps the late key-stage cancel off the merge.
  assign scrub_valid_o = !idle_i && cfg_i.enable && wait_q == '0 && state_q == REPAIR_FREE
      && !corrected_i;
  assign scrub_row_o = row_q;

  // PASS
  logic pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= 1'b0;
    end else begin
      pass_q <= scrub_done_i && scrub_done_row_i == LAST_ROW;
    end
  end

  assign pass_o = pass_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  one_take_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(scrub_take_i && repair_take_i));

  scrub_take_when_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_take_i |-> scrub_valid_o);

  repair_take_when_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) repair_take_i |-> repair_valid_o);

  done_when_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_done_i && !idle_i |-> state_q == REPAIR_HELD);

  one_scrub_in_flight_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == REPAIR_HELD |-> !scrub_valid_o && !repair_valid_o);

  no_scrub_while_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == REPAIR_PENDING |-> !scrub_valid_o);

  idle_stops_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_i |-> !scrub_valid_o && !repair_valid_o);

  row_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    row_q <= LAST_UNICAST || row_q == FIRST_BCAST || row_q == LAST_ROW);

  request_dropped_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dropped_request && !idle_i);

  repair_cancelled_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    cancel_i && state_q == REPAIR_PENDING && cancel_row_i == repair_row_q && !repair_take_i
    && !idle_i);

  pass_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pass_q);
`endif

endmodule
