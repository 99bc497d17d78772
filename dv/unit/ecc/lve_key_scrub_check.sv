// Scrub passes over one port's key store, with the testbench as the merge.
module lve_key_scrub_check
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = LVE_CFG_ONU,
    parameter int unsigned INTERVAL = 10,
    parameter int unsigned TIMEOUT_CYCLES = 40000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   passed_o,
    output int   failed_o
);

  localparam int unsigned UNICAST_ROWS = 2 * CFG.onus;
  localparam int unsigned MAX_MESSAGES = 10;

  // DUT
  logic                            bcast;
  logic            [    ONU_W-1:0] onu;
  logic                            read;
  logic                            read_slot;
  lve_ecc_src_e                    read_src;
  logic                            load;
  logic                            load_slot;
  logic            [    KEY_W-1:0] key;
  lve_ecc_inject_t                 inject;
  logic                            inject_done;
  logic            [    KEY_W-1:0] key_out;
  logic                            key_error;
  logic                            scrub_done;
  logic            [ECC_ROW_W-1:0] done_row;
  logic                            corrected;
  logic                            repair_request;
  logic                            ecc_valid;
  lve_ecc_ev_t                     ecc;
  logic                            sweep;
  logic            [   SLOT_W-1:0] sweep_row;
  logic            [          1:0] slot_valid;
  logic            [          1:0] slot_fresh;
  logic            [          1:0] slot_poisoned;

  lve_scrub_cfg_t                  scrub_cfg;
  logic                            idle;
  logic                            scrub_valid;
  logic            [ECC_ROW_W-1:0] scrub_row;
  logic                            scrub_take;
  logic                            repair_valid;
  logic            [ECC_ROW_W-1:0] repair_row;
  logic                            repair_take;
  logic            [ECC_ROW_W-1:0] load_row;
  logic                            pass;

  assign load_row = bcast ? ECC_ROW_W'(ECC_BCAST_ROW) + ECC_ROW_W'(load_slot)
                          : {1'b0, onu, load_slot};

  lve_key_store #(
      .CFG(CFG)
  ) u_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .bcast_i         (bcast),
      .onu_i           (onu),
      .slot_valid_o    (slot_valid),
      .slot_fresh_o    (slot_fresh),
      .slot_poisoned_o (slot_poisoned),
      .read_i          (read),
      .read_slot_i     (read_slot),
      .read_src_i      (read_src),
      .load_i          (load),
      .load_slot_i     (load_slot),
      .stale_i         (1'b0),
      .stale_slot_i    (1'b0),
      .zeroize_i       (1'b0),
      .key_i           (key),
      .inject_i        (inject),
      .inject_done_o   (inject_done),
      .key_o           (key_out),
      .key_error_o     (key_error),
      .scrub_done_o    (scrub_done),
      .done_row_o      (done_row),
      .corrected_o     (corrected),
      .repair_request_o(repair_request),
      .ecc_valid_o     (ecc_valid),
      .ecc_o           (ecc),
      .sweep_i         (sweep),
      .sweep_row_i     (sweep_row)
  );

  lve_key_scrub #(
      .CFG(CFG)
  ) u_scrub (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (scrub_cfg),
      .idle_i          (idle),
      .hold_i          (1'b0),
      .scrub_valid_o   (scrub_valid),
      .scrub_row_o     (scrub_row),
      .scrub_take_i    (scrub_take),
      .repair_valid_o  (repair_valid),
      .repair_row_o    (repair_row),
      .repair_take_i   (repair_take),
      .scrub_done_i    (scrub_done),
      .scrub_done_row_i(done_row),
      .corrected_i     (corrected),
      .request_i       (repair_request),
      .request_row_i   (done_row),
      .cancel_i        (load),
      .cancel_row_i    (load_row),
      .pass_o          (pass)
  );

  // MODEL
  // The rows that exist, in scrub order: the unicast rows of the ONUs that
  // exist, then the two broadcast rows.
  int unsigned order[$];
  logic [KEY_W-1:0] keys[int unsigned];
  int unsigned flipped[int unsigned];  // row and the stored position flipped at its load

  function automatic string where();
    return $sformatf("key store with %0d ONUs", CFG.onus);
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed_o++;
    end else begin
      failed_o++;
      if (failed_o <= MAX_MESSAGES) $error("%s: %s", where(), what);
    end
  endtask

  // MERGE AND MONITOR
  // Inputs change on the falling edge. A repair enters ahead of a due scrub
  // read and leaves two empty cycles behind it, as in the port's merge.
  int unsigned cycle;
  int unsigned takes;
  int unsigned dones;
  int unsigned passes;
  int unsigned events;
  int unsigned repairs;
  int unsigned last_take;
  int unsigned bubble;
  bit expect_loaded;
  bit repair_between;
  bit stop;
  int unsigned taken_rows[$];

  task automatic idle_inputs();
    read        = 1'b0;
    read_src    = ECC_SRC_FRAG;
    read_slot   = 1'b0;
    load        = 1'b0;
    sweep       = 1'b0;
    scrub_take  = 1'b0;
    repair_take = 1'b0;
  endtask

  task automatic address(int unsigned row);
    bcast     = row >= ECC_BCAST_ROW;
    onu       = bcast ? '0 : ONU_W'(row / 2);
    read_slot = row[0];
    load_slot = row[0];
  endtask

  task automatic monitor();
    if (scrub_done) begin
      int unsigned row;
      row = (taken_rows.size() > 0) ? taken_rows.pop_front() : '1;
      check(int'(done_row) == row, $sformatf(
            "scrub read of row %0d came back as row %0d", row, done_row));
      check(!key_error, $sformatf("scrub read of row %0d is uncorrectable", done_row));
      if (expect_loaded) begin
        check(key_out == keys[int'(done_row)], $sformatf(
              "row %0d read key %h, expected %h", done_row, key_out, keys[int'(done_row)]));
      end else begin
        check(key_out == '0, $sformatf("row %0d holds key %h after the sweep", done_row, key_out));
      end
      dones++;
    end
    if (pass) begin
      passes++;
      check(dones == passes * order.size(), $sformatf(
            "pass %0d counted after %0d scrub reads, expected %0d",
            passes,
            dones,
            passes * order.size()
            ));
    end
    if (ecc_valid) begin
      events++;
      check(expect_loaded && flipped.exists(int'(ecc.row)
            ) && ecc.src == ECC_SRC_SCRUB && !ecc.uncorrectable &&
                ecc.halves == (2'b01 << (flipped[int'(ecc.row)] % 2)),
            $sformatf(
            "event src %s uncorrectable %b halves %b row %0d not expected",
            ecc.src.name(),
            ecc.uncorrectable,
            ecc.halves,
            ecc.row
            ));
    end
  endtask

  task automatic merge();
    @(negedge clk_i);
    cycle++;
    monitor();
    idle_inputs();
    idle = stop;
    #1;
    if (bubble > 0) begin
      bubble--;
    end else if (repair_valid) begin
      repair_take = 1'b1;
      read        = 1'b1;
      read_src    = ECC_SRC_REPAIR;
      address(int'(repair_row));
      check(flipped.exists(int'(repair_row)), $sformatf("repair of row %0d", repair_row));
      repairs++;
      repair_between = 1'b1;
      bubble = 2;
    end else if (scrub_valid) begin
      check(int'(scrub_row) == order[takes%order.size()], $sformatf(
            "scrub read %0d is row %0d, expected %0d", takes, scrub_row, order[takes%order.size()]
            ));
      if (takes > 0 && !repair_between) begin
        check(cycle - last_take == INTERVAL, $sformatf(
              "scrub reads %0d cycles apart, expected %0d", cycle - last_take, INTERVAL));
      end
      scrub_take = 1'b1;
      read       = 1'b1;
      read_src   = ECC_SRC_SCRUB;
      address(int'(scrub_row));
      taken_rows.push_back(int'(scrub_row));
      takes++;
      last_take = cycle;
      repair_between = 1'b0;
    end
  endtask

  task automatic run_passes(int unsigned count);
    int unsigned start = cycle;
    takes = 0;
    dones = 0;
    passes = 0;
    repair_between = 1'b0;
    taken_rows.delete();
    stop = 1'b0;
    while (passes < count && cycle - start < TIMEOUT_CYCLES) merge();
    check(passes == count, $sformatf(
          "%0d passes in %0d cycles, expected %0d", passes, cycle - start, count));
    stop = 1'b1;
    repeat (4) merge();
    check(taken_rows.size() == 0, "a scrub read did not come back");
  endtask

  // SEQUENCE
  initial begin
    done_o = 1'b0;
    passed_o = 0;
    failed_o = 0;
    cycle = 0;
    events = 0;
    repairs = 0;
    bubble = 0;
    expect_loaded = 1'b0;
    stop = 1'b1;
    idle = 1'b1;
    scrub_cfg = '{enable: 1'b1, interval: SCRUB_INTERVAL_W'(INTERVAL)};
    inject = '0;
    key = '0;
    sweep_row = '0;
    address(0);
    idle_inputs();
    for (int unsigned row = 0; row < UNICAST_ROWS; row++) order.push_back(row);
    order.push_back(ECC_BCAST_ROW);
    order.push_back(ECC_BCAST_ROW + 1);

    wait (rst_ni === 1'b0);
    wait (rst_ni === 1'b1);

    // Clearing sweep over the unicast rows, which also clears the broadcast rows
    for (int unsigned row = 0; row < UNICAST_ROWS; row++) begin
      @(negedge clk_i);
      idle_inputs();
      sweep = 1'b1;
      sweep_row = SLOT_W'(row);
    end
    @(negedge clk_i);
    idle_inputs();

    // Two passes over the zero keys the sweep left, at the programmed interval
    run_passes(2);
    check(events == 0, $sformatf("%0d events from empty slots", events));

    // Load every row, with one flip in the last unicast row and in row 257
    flipped[UNICAST_ROWS-1]  = $urandom_range(ECC_CODE_W - 1);
    flipped[ECC_BCAST_ROW+1] = $urandom_range(ECC_CODE_W - 1);
    foreach (order[index]) begin
      automatic int unsigned row = order[index];
      keys[row] = {$urandom(), $urandom(), $urandom(), $urandom()};
      @(negedge clk_i);
      idle_inputs();
      address(row);
      load = 1'b1;
      key  = keys[row];
      if (flipped.exists(row)) begin
        inject = '{armed: 1'b1, flip: 2'b01, pos_b: '0, pos_a: ECC_POS_W'(flipped[row])};
      end
      @(negedge clk_i);
      load = 1'b0;
      check(inject.armed == inject_done, $sformatf("row %0d: injection done %b", row, inject_done));
      @(negedge clk_i);
      inject = '0;
      check(slot_valid[row[0]], $sformatf("row %0d not valid after its load", row));
    end

    // Three passes: the first corrects and repairs both rows, the others find them clean
    expect_loaded = 1'b1;
    run_passes(3);
    check(events == flipped.size(), $sformatf("%0d events, expected %0d", events, flipped.size()));
    check(repairs == flipped.size(), $sformatf("%0d repairs, expected %0d", repairs, flipped.size()
          ));

    $display("%s: %0d rows a pass, %0d events, %0d repairs", where(), order.size(), events,
             repairs);
    done_o = 1'b1;
  end

endmodule
