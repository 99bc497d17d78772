// Key slots of one port: state bits in flops, unicast rows in RAM, broadcast rows in flops, all checked on read.
module lve_key_store #(
    parameter lve_pkg::lve_cfg_t CFG = lve_pkg::LVE_CFG_DEFAULT,
    localparam int unsigned ONU_W = lve_pkg::ONU_W,
    localparam int unsigned KEY_W = lve_pkg::KEY_W,
    localparam int unsigned SLOT_W = lve_pkg::SLOT_W,
    localparam int unsigned ROW_W = lve_pkg::ECC_ROW_W
) (
    input logic clk_i,
    input logic rst_ni,
    // key stage
    input logic bcast_i,
    input logic [ONU_W-1:0] onu_i,
    output logic [1:0] slot_valid_o,
    output logic [1:0] slot_fresh_o,
    output logic [1:0] slot_poisoned_o,
    input logic read_i,
    input logic read_slot_i,
    input lve_pkg::lve_ecc_src_e read_src_i,
    input logic load_i,
    input logic load_slot_i,
    input logic stale_i,
    input logic stale_slot_i,
    input logic zeroize_i,
    input logic [KEY_W-1:0] key_i,  // key of a load, held until written
    input lve_pkg::lve_ecc_inject_t inject_i,
    output logic inject_done_o,
    // decide stage, two cycles after the read
    output logic [KEY_W-1:0] key_o,  // corrected
    output logic key_error_o,  // the read was uncorrectable
    output logic scrub_done_o,  // a scrub read is in the decide stage
    output logic [ROW_W-1:0] done_row_o,
    output logic corrected_o,  // a corrected read that can ask for a repair
    output logic repair_request_o,
    output logic ecc_valid_o,
    output lve_pkg::lve_ecc_ev_t ecc_o,
    // clearing sweep
    input logic sweep_i,
    input logic [SLOT_W-1:0] sweep_row_i
);

  import lve_pkg::*;

  localparam int unsigned ROWS = 2 * CFG.onus;
  localparam int unsigned UNICAST_W = $clog2(ROWS);
  localparam int unsigned HALF_W = KEY_W / 2;

  typedef logic [UNICAST_W-1:0] unicast_t;

  // The ECC row keeps the numbering of the largest build, so a smaller store
  // has the same codes. Its unicast arrays hold only the rows that exist,
  // addressed by the low bits of that row.
  function automatic logic [ROW_W-1:0] row_of(logic bcast, logic [ONU_W-1:0] onu, logic slot);
    row_of = bcast ? ROW_W'(ECC_BCAST_ROW) + ROW_W'(slot) : {1'b0, onu, slot};
  endfunction

  if (CFG.onus < 1 || ROWS != (1 << UNICAST_W) || ROWS > (1 << SLOT_W)) begin : g_onus_check
    $error("lve_key_store needs onus a power of two from 1 to 2 ** ONU_W");
  end

  // Key bit 64h + i is stored at column 2i + h.
  function automatic logic [KEY_W-1:0] key_of(logic [ECC_CODE_W-1:0] code);
    for (int i = 0; i < HALF_W; i++) begin
      key_of[i]        = code[2*i];
      key_of[HALF_W+i] = code[2*i+1];
    end
  endfunction

  // CHECKED READS IN FLIGHT
  // A read is tracked to the decide stage. It is dead when an earlier read
  // poisoned its slot after it was issued, and superseded when a load or a
  // zeroize ordered after it was accepted, since then its outcome no longer
  // describes the slot.
  typedef struct packed {
    logic             valid;
    lve_ecc_src_e     src;
    logic [ROW_W-1:0] row;
    logic             slot_valid;  // the slot was valid when read
    logic             dead;
    logic             superseded;
  } read_t;

  read_t check_q;  // check stage
  read_t decide_q;  // decide stage
  logic [ECC_CODE_W-1:0] code_q;  // corrected row, decide stage
  lve_ecc_state_e state_q;
  logic [1:0] halves_q;
  logic [ROW_W-1:0] read_row;
  logic [ROW_W-1:0] load_row;
  logic poison;
  logic poison_apply;
  logic corrected;
  logic superseded;
  logic load_supersedes;

  assign read_row = row_of(bcast_i, onu_i, read_slot_i);
  assign load_row = row_of(bcast_i, onu_i, load_slot_i);

  // A load in this cycle needs no term for the poisoning, because its bits are
  // set a cycle later and then override it. It still stops a repair request.
  assign superseded = decide_q.superseded || zeroize_i || sweep_i;
  assign load_supersedes = load_i && load_row == decide_q.row;
  assign poison = decide_q.valid && state_q == ECC_UNCORRECTABLE && decide_q.slot_valid
      && !decide_q.dead;
  assign poison_apply = poison && !superseded;
  assign corrected = decide_q.valid && state_q == ECC_CORRECTED && decide_q.slot_valid
      && !decide_q.dead && decide_q.src != ECC_SRC_REPAIR;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q  <= '0;
      decide_q <= '0;
    end else begin
      check_q.valid <= read_i;
      check_q.src <= read_src_i;
      check_q.row <= read_row;
      check_q.slot_valid <= slot_valid_o[read_slot_i];
      check_q.dead <= poison && decide_q.row == read_row;
      check_q.superseded <= 1'b0;

      decide_q <= check_q;
      decide_q.dead <= check_q.dead || (poison && decide_q.row == check_q.row);
      decide_q.superseded <= check_q.superseded || zeroize_i || sweep_i
          || (load_i && load_row == check_q.row);
    end
  end

  logic write_q;
  logic write_bcast_q;
  logic [ROW_W-1:0] write_row_q;

  // VALID, FRESH AND POISONED BITS
  // A poisoning comes from a read ordered before the stage-4 command, and a
  // load after a lazy take can name the slot that the take made stale, so the
  // load is applied last. Its bits are set from the write registers, a cycle
  // after the check, to keep the load's checks off these flops. The merge
  // leaves the slot behind a load empty, so no op reads them in between.
  logic [ROWS-1:0] valid_q;
  logic [ROWS-1:0] fresh_q;
  logic [ROWS-1:0] poisoned_q;
  logic [1:0] bcast_valid_q;
  logic [1:0] bcast_fresh_q;
  logic [1:0] bcast_poisoned_q;
  unicast_t pair_row;
  unicast_t pair_row_b;
  unicast_t stale_row;

  assign pair_row = unicast_t'(row_of(1'b0, onu_i, 1'b0));
  assign stale_row = unicast_t'(row_of(1'b0, onu_i, stale_slot_i));

  // Slot B is read at the odd row by its own index, so that no select can
  // reach past the last row.
  assign pair_row_b = pair_row | unicast_t'(1);
  assign slot_valid_o = bcast_i ? bcast_valid_q : {valid_q[pair_row_b], valid_q[pair_row]};
  assign slot_fresh_o = bcast_i ? bcast_fresh_q : {fresh_q[pair_row_b], fresh_q[pair_row]};
  assign slot_poisoned_o = bcast_i ? bcast_poisoned_q : {poisoned_q[pair_row_b], poisoned_q[pair_row]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q          <= '0;
      fresh_q          <= '0;
      poisoned_q       <= '0;
      bcast_valid_q    <= '0;
      bcast_fresh_q    <= '0;
      bcast_poisoned_q <= '0;
    end else if (zeroize_i) begin
      valid_q          <= '0;
      fresh_q          <= '0;
      poisoned_q       <= '0;
      bcast_valid_q    <= '0;
      bcast_fresh_q    <= '0;
      bcast_poisoned_q <= '0;
    end else begin
      if (poison_apply) begin
        if (decide_q.row[ROW_W-1]) begin
          bcast_valid_q[decide_q.row[0]]    <= 1'b0;
          bcast_fresh_q[decide_q.row[0]]    <= 1'b0;
          bcast_poisoned_q[decide_q.row[0]] <= 1'b1;
        end else begin
          valid_q[unicast_t'(decide_q.row)]    <= 1'b0;
          fresh_q[unicast_t'(decide_q.row)]    <= 1'b0;
          poisoned_q[unicast_t'(decide_q.row)] <= 1'b1;
        end
      end
      if (stale_i) begin
        if (bcast_i) begin
          bcast_fresh_q[stale_slot_i] <= 1'b0;
        end else begin
          fresh_q[stale_row] <= 1'b0;
        end
      end
      if (write_q) begin
        if (write_bcast_q) begin
          bcast_valid_q[write_row_q[0]]    <= 1'b1;
          bcast_fresh_q[write_row_q[0]]    <= 1'b1;
          bcast_poisoned_q[write_row_q[0]] <= 1'b0;
        end else begin
          valid_q[unicast_t'(write_row_q)]    <= 1'b1;
          fresh_q[unicast_t'(write_row_q)]    <= 1'b1;
          poisoned_q[unicast_t'(write_row_q)] <= 1'b0;
        end
      end
    end
  end

  // ROW WRITES
  // A load is written one cycle after its check and a repair from the decide
  // stage register. The merge leaves one empty slot behind a load and two
  // behind a repair, so no read meets either write.
  logic repair_write;
  logic [KEY_W-1:0] encode_key;
  logic [ROW_W-1:0] encode_row;
  logic [ECC_CODE_W-1:0] encoded;
  logic [ECC_CODE_W-1:0] inject_mask;
  logic [ECC_CODE_W-1:0] load_code;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q       <= 1'b0;
      write_bcast_q <= 1'b0;
      write_row_q   <= '0;
    end else begin
      write_q       <= load_i;
      write_bcast_q <= bcast_i;
      write_row_q   <= load_row;
    end
  end

  assign repair_write = decide_q.valid && decide_q.src == ECC_SRC_REPAIR && state_q == ECC_CORRECTED;

  // One encoder serves the sweep, which writes the zero key, and the loads.
  assign encode_key = sweep_i ? '0 : key_i;
  assign encode_row = sweep_i ? ROW_W'(sweep_row_i) : write_row_q;

  lve_ecc_enc u_encoder (
      .key_i (encode_key),
      .row_i (encode_row),
      .code_o(encoded)
  );

  always_comb begin
    inject_mask = '0;
    for (int b = 0; b < ECC_CODE_W; b++) begin
      inject_mask[b] = (inject_i.flip[0] && inject_i.pos_a == ECC_POS_W'(b))
          || (inject_i.flip[1] && inject_i.pos_b == ECC_POS_W'(b));
    end
  end

  assign load_code = inject_i.armed ? encoded ^ inject_mask : encoded;
  assign inject_done_o = inject_i.armed && write_q;

  // KEY AND CHECK RAMS
  // The read slot comes late from the switch stage and the check RAM adds its
  // flop read mux behind the address, so the write address is chosen from
  // flops alone and the read address enters at the last mux.
  logic ram_read;
  logic ram_write;
  logic ram_req;
  unicast_t write_addr;
  unicast_t ram_addr;
  logic [ECC_CODE_W-1:0] ram_wdata;
  logic [KEY_W-1:0] key_rdata;
  logic [ECC_CHECK_W-1:0] check_rdata;

  always_comb begin
    ram_read  = read_i && !bcast_i;
    ram_write = sweep_i || (write_q && !write_bcast_q) || (repair_write && !decide_q.row[ROW_W-1]);
    ram_req   = ram_write || ram_read;
    if (sweep_i) begin
      write_addr = unicast_t'(sweep_row_i);
      ram_wdata  = encoded;
    end else if (write_q) begin
      write_addr = unicast_t'(write_row_q);
      ram_wdata  = load_code;
    end else begin
      write_addr = unicast_t'(decide_q.row);
      ram_wdata  = code_q;
    end
    ram_addr = ram_write ? write_addr : unicast_t'(read_row);
  end

  lve_ram_1rw #(
      .DEPTH(ROWS),
      .WIDTH(KEY_W)
  ) u_key_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata[KEY_W-1:0]),
      .rdata_o(key_rdata)
  );

  lve_ram_1rw #(
      .DEPTH(ROWS),
      .WIDTH(ECC_CHECK_W)
  ) u_check_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata[KEY_W+:ECC_CHECK_W]),
      .rdata_o(check_rdata)
  );

  // BROADCAST ROWS
  logic [ECC_CODE_W-1:0] bcast_code_q[2];
  logic [ECC_CODE_W-1:0] bcast_read_q;
  logic [ECC_CODE_W-1:0] bcast_zero[2];
  logic read_bcast_q;

  for (genvar s = 0; s < 2; s++) begin : g_bcast_zero
    lve_ecc_enc u_zero (
        .key_i ('0),
        .row_i (ROW_W'(ECC_BCAST_ROW + s)),
        .code_o(bcast_zero[s])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bcast_code_q[0] <= '0;
      bcast_code_q[1] <= '0;
      bcast_read_q    <= '0;
      read_bcast_q    <= 1'b0;
    end else begin
      if (sweep_i && sweep_row_i == '0) begin
        bcast_code_q[0] <= bcast_zero[0];
        bcast_code_q[1] <= bcast_zero[1];
      end else if (write_q && write_bcast_q) begin
        bcast_code_q[write_row_q[0]] <= load_code;
      end else if (repair_write && decide_q.row[ROW_W-1]) begin
        bcast_code_q[decide_q.row[0]] <= code_q;
      end
      if (read_i) begin
        read_bcast_q <= bcast_i;
        bcast_read_q <= bcast_code_q[read_slot_i];
      end
    end
  end

  // CHECK STAGE
  logic [ECC_CODE_W-1:0] read_code;
  logic [ECC_CODE_W-1:0] fixed_code;
  logic [KEY_W-1:0] fixed_key;
  lve_ecc_state_e fixed_state;
  logic [1:0] fixed_halves;

  assign read_code = read_bcast_q ? bcast_read_q : {check_rdata, key_rdata};

  lve_ecc_dec u_decoder (
      .code_i  (read_code),
      .row_i   (check_q.row),
      .key_o   (fixed_key),
      .code_o  (fixed_code),
      .state_o (fixed_state),
      .halves_o(fixed_halves)
  );

  // The key is taken from the corrected row, so the decoder's own key output
  // is left unused.
  logic unused_key;
  assign unused_key = ^fixed_key;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= ECC_CLEAN;
      halves_q <= '0;
    end else if (check_q.valid) begin
      state_q  <= fixed_state;
      halves_q <= fixed_halves;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_q.valid) begin
      code_q <= fixed_code;
    end
  end

  // DECIDE STAGE
  assign key_o            = key_of(code_q);
  assign key_error_o      = state_q == ECC_UNCORRECTABLE;
  assign scrub_done_o     = decide_q.valid && decide_q.src == ECC_SRC_SCRUB;
  assign done_row_o       = decide_q.row;
  assign corrected_o      = corrected;
  assign repair_request_o = corrected && !superseded && !load_supersedes;

  // EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_valid_o <= 1'b0;
      ecc_o       <= '0;
    end else begin
      ecc_valid_o <= poison || corrected;
      if (poison || corrected) begin
        ecc_o.src           <= decide_q.src;
        ecc_o.uncorrectable <= poison;
        ecc_o.halves        <= halves_q;
        ecc_o.row           <= decide_q.row;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  no_read_on_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ram_read && ram_write));

  no_bcast_read_on_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_i && bcast_i |-> !(write_q && write_bcast_q) && !(repair_write && decide_q.row[ROW_W-1]));

  one_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {sweep_i, write_q, repair_write}
  ));

  no_load_in_sweep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_i |-> !write_q && !load_i);

  no_read_in_sweep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_i |-> !read_i);

  repair_not_superseded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decide_q.valid && decide_q.src == ECC_SRC_REPAIR |-> !superseded);

  one_change_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({read_i, load_i, zeroize_i}));

  logic poisoned_valid;

  assign poisoned_valid = ((bcast_poisoned_q & bcast_valid_q) != '0)
      || ((poisoned_q & valid_q) != '0);

  poisoned_not_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !poisoned_valid);

  // A smaller store drops the high ONU bits, so every unicast row it is given
  // must exist.
  unicast_read_exists_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_i && !bcast_i |-> 32'(onu_i) < CFG.onus);

  unicast_load_exists_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (load_i || stale_i) && !bcast_i |-> 32'(onu_i) < CFG.onus);

  sweep_row_exists_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_i |-> 32'(sweep_row_i) < ROWS);

  // COVER
  clean_frag_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    decide_q.valid && decide_q.src == ECC_SRC_FRAG && state_q == ECC_CLEAN);

  corrected_frag_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    decide_q.valid && decide_q.src == ECC_SRC_FRAG && state_q == ECC_CORRECTED);

  uncorrectable_frag_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    decide_q.valid && decide_q.src == ECC_SRC_FRAG && state_q == ECC_UNCORRECTABLE);

  clean_scrub_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    decide_q.valid && decide_q.src == ECC_SRC_SCRUB && state_q == ECC_CLEAN);

  corrected_scrub_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    decide_q.valid && decide_q.src == ECC_SRC_SCRUB && state_q == ECC_CORRECTED);

  uncorrectable_scrub_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    decide_q.valid && decide_q.src == ECC_SRC_SCRUB && state_q == ECC_UNCORRECTABLE);

  clean_repair_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    decide_q.valid && decide_q.src == ECC_SRC_REPAIR && state_q == ECC_CLEAN);

  corrected_repair_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    decide_q.valid && decide_q.src == ECC_SRC_REPAIR && state_q == ECC_CORRECTED);

  uncorrectable_repair_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    decide_q.valid && decide_q.src == ECC_SRC_REPAIR && state_q == ECC_UNCORRECTABLE);

  poisoning_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) poison_apply);

  dead_read_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    decide_q.valid && state_q == ECC_UNCORRECTABLE && decide_q.dead);

  superseded_read_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    decide_q.valid && decide_q.superseded && !sweep_i);

  repair_write_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) repair_write);

  injection_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) inject_i.armed && write_q);
`endif

endmodule
