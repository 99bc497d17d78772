// Key slots of one port: valid and fresh bits in flops, unicast keys in RAM, broadcast keys in flops.
module lve_key_store #(
    parameter lve_pkg::lve_cfg_t CFG = lve_pkg::LVE_CFG_DEFAULT,
    localparam int unsigned ONU_W = lve_pkg::ONU_W,
    localparam int unsigned KEY_W = lve_pkg::KEY_W,
    localparam int unsigned SLOT_W = lve_pkg::SLOT_W
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // switch stage
    input  logic              bcast_i,
    input  logic [ ONU_W-1:0] onu_i,
    output logic [       1:0] slot_valid_o,
    output logic [       1:0] slot_fresh_o,
    input  logic              read_i,
    input  logic              read_slot_i,
    input  logic              load_i,
    input  logic              load_slot_i,
    input  logic              stale_i,
    input  logic              stale_slot_i,
    input  logic              zeroize_i,
    // decide stage
    input  logic [ KEY_W-1:0] key_i,         // key of a load, held until written
    output logic [ KEY_W-1:0] key_o,
    // clearing sweep
    input  logic              sweep_i,
    input  logic [SLOT_W-1:0] sweep_row_i
);

  localparam int unsigned ROWS = 2 * CFG.onus;

  // VALID AND FRESH BITS
  // A load after a lazy take can name the slot that the take made stale, so
  // the load is applied last.
  logic [1:0] valid_q[CFG.onus];
  logic [1:0] fresh_q[CFG.onus];
  logic [1:0] bcast_valid_q;
  logic [1:0] bcast_fresh_q;

  assign slot_valid_o = bcast_i ? bcast_valid_q : valid_q[onu_i];
  assign slot_fresh_o = bcast_i ? bcast_fresh_q : fresh_q[onu_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int onu = 0; onu < int'(CFG.onus); onu++) begin
        valid_q[onu] <= '0;
        fresh_q[onu] <= '0;
      end
      bcast_valid_q <= '0;
      bcast_fresh_q <= '0;
    end else if (zeroize_i) begin
      for (int onu = 0; onu < int'(CFG.onus); onu++) begin
        valid_q[onu] <= '0;
        fresh_q[onu] <= '0;
      end
      bcast_valid_q <= '0;
      bcast_fresh_q <= '0;
    end else if (bcast_i) begin
      if (stale_i) begin
        bcast_fresh_q[stale_slot_i] <= 1'b0;
      end
      if (load_i) begin
        bcast_valid_q[load_slot_i] <= 1'b1;
        bcast_fresh_q[load_slot_i] <= 1'b1;
      end
    end else begin
      if (stale_i) begin
        fresh_q[onu_i][stale_slot_i] <= 1'b0;
      end
      if (load_i) begin
        valid_q[onu_i][load_slot_i] <= 1'b1;
        fresh_q[onu_i][load_slot_i] <= 1'b1;
      end
    end
  end

  // KEY WRITE
  // A load is written one cycle after its check. The merge leaves the slot
  // behind a load empty, so no read meets the write.
  logic write_q;
  logic write_bcast_q;
  logic [SLOT_W-1:0] write_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q       <= 1'b0;
      write_bcast_q <= 1'b0;
      write_row_q   <= '0;
    end else begin
      write_q       <= load_i;
      write_bcast_q <= bcast_i;
      write_row_q   <= {onu_i, load_slot_i};
    end
  end

  // KEY RAM
  logic ram_req;
  logic ram_write;
  logic [SLOT_W-1:0] ram_addr;
  logic [KEY_W-1:0] ram_wdata;
  logic [KEY_W-1:0] ram_rdata;

  always_comb begin
    ram_write = sweep_i || (write_q && !write_bcast_q);
    ram_req   = ram_write || (read_i && !bcast_i);
    ram_wdata = sweep_i ? '0 : key_i;
    if (sweep_i) begin
      ram_addr = sweep_row_i;
    end else if (write_q) begin
      ram_addr = write_row_q;
    end else begin
      ram_addr = {onu_i, read_slot_i};
    end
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
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // BROADCAST KEYS
  logic [KEY_W-1:0] bcast_key_q[2];
  logic [KEY_W-1:0] bcast_read_q;
  logic read_bcast_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bcast_key_q[0] <= '0;
      bcast_key_q[1] <= '0;
      bcast_read_q   <= '0;
      read_bcast_q   <= 1'b0;
    end else begin
      if (sweep_i && sweep_row_i == '0) begin
        bcast_key_q[0] <= '0;
        bcast_key_q[1] <= '0;
      end else if (write_q && write_bcast_q) begin
        bcast_key_q[write_row_q[0]] <= key_i;
      end
      if (read_i) begin
        read_bcast_q <= bcast_i;
        bcast_read_q <= bcast_key_q[read_slot_i];
      end
    end
  end

  assign key_o = read_bcast_q ? bcast_read_q : ram_rdata;

  // ASSERTIONS
`ifndef SYNTHESIS
  no_read_on_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> !write_q && !sweep_i);

  no_load_in_sweep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_i |-> !write_q && !load_i);

  one_change_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({read_i, load_i, zeroize_i}));
`endif

endmodule
