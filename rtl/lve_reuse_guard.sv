// High-water marks of one direction of a port, one per key slot, and the reuse check against them.
module lve_reuse_guard #(
    parameter lve_pkg::lve_cfg_t CFG = lve_pkg::LVE_CFG_DEFAULT,
    localparam int unsigned ONU_W = lve_pkg::ONU_W,
    localparam int unsigned FCNT_W = lve_pkg::FCNT_W,
    localparam int unsigned INDEX_W = lve_pkg::HW_INDEX_W,
    localparam int unsigned SLOT_W = lve_pkg::SLOT_W
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // switch stage
    input  logic               read_i,
    input  logic               bcast_i,
    input  logic [  ONU_W-1:0] onu_i,
    input  logic               slot_i,
    // decide stage
    input  logic [ FCNT_W-1:0] fcnt_i,
    input  logic [INDEX_W-1:0] index_i,
    input  logic [  INDEX_W:0] index_end_i,  // index_i + blocks, with carry
    output logic               ok_o,
    input  logic               update_i,
    input  logic               clear_i,      // key load of the slot read
    // clearing sweep
    input  logic               sweep_i,
    input  logic [ SLOT_W-1:0] sweep_row_i
);

  // Unicast rows {onu, slot}, cut to the rows that exist
  localparam int unsigned UNICAST_W = $clog2(2 * CFG.onus);

  // A cleared mark of (0, 0) admits every use, as no mark at all would.
  typedef struct packed {
    logic [FCNT_W-1:0]  frame;
    logic [INDEX_W-1:0] index;
  } mark_t;

  typedef struct packed {
    logic                 en;
    logic                 bcast;
    logic [UNICAST_W-1:0] row;
    mark_t                data;
  } write_t;

  localparam int unsigned MARK_W = $bits(mark_t);

  // ADDRESS
  logic read_q;
  logic bcast_q;
  logic [UNICAST_W-1:0] row;
  logic [UNICAST_W-1:0] row_q;

  assign row = UNICAST_W'({onu_i, slot_i});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= 1'b0;
      bcast_q <= 1'b0;
      row_q   <= '0;
    end else begin
      read_q  <= read_i;
      bcast_q <= bcast_i;
      row_q   <= row;
    end
  end

  // STORAGE
  // Writes are registered and land one cycle after the decide stage. The two
  // writes a read cannot see yet are forwarded from pend_q and last_q.
  write_t pend_q;
  write_t last_q;
  write_t write_d;
  logic wipe_d;  // the sweep also clears the broadcast entries
  logic pend_wipe_q;
  mark_t bcast_mark_q[2];
  mark_t bcast_read_q;
  logic [MARK_W-1:0] ram_rd_data;

  lve_ram_1r1w #(
      .DEPTH(2 * CFG.onus),
      .WIDTH(MARK_W)
  ) u_mark_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (read_i && !bcast_i),
      .rd_addr_i(row),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (pend_q.en && !pend_q.bcast),
      .wr_addr_i(pend_q.row),
      .wr_data_i(pend_q.data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bcast_mark_q[0] <= '0;
      bcast_mark_q[1] <= '0;
      bcast_read_q    <= '0;
      pend_q          <= '0;
      pend_wipe_q     <= 1'b0;
      last_q          <= '0;
    end else begin
      if (read_i) begin
        bcast_read_q <= bcast_mark_q[slot_i];
      end
      if (pend_wipe_q) begin
        bcast_mark_q[0] <= '0;
        bcast_mark_q[1] <= '0;
      end else if (pend_q.en && pend_q.bcast) begin
        bcast_mark_q[pend_q.row[0]] <= pend_q.data;
      end
      pend_q      <= write_d;
      pend_wipe_q <= wipe_d;
      last_q      <= pend_q;
    end
  end

  // FORWARDING
  mark_t mark;
  logic  pend_hit;
  logic  last_hit;

  assign pend_hit = pend_q.en && (pend_q.bcast == bcast_q)
      && (bcast_q ? pend_q.row[0] == row_q[0] : pend_q.row == row_q);
  assign last_hit = last_q.en && (last_q.bcast == bcast_q)
      && (bcast_q ? last_q.row[0] == row_q[0] : last_q.row == row_q);

  always_comb begin
    if (pend_hit) begin
      mark = pend_q.data;
    end else if (last_hit) begin
      mark = last_q.data;
    end else if (bcast_q) begin
      mark = bcast_read_q;
    end else begin
      mark = mark_t'(ram_rd_data);
    end
  end

  // CHECK
  logic below;

  assign below = (fcnt_i < mark.frame) || (fcnt_i == mark.frame && index_i < mark.index);
  assign ok_o  = !below;

  // UPDATE
  assign wipe_d = sweep_i && (sweep_row_i == '0);

  always_comb begin
    write_d       = '0;
    write_d.bcast = bcast_q;
    write_d.row   = row_q;
    if (update_i) begin
      write_d.en         = 1'b1;
      write_d.data.frame = fcnt_i;
      write_d.data.index = index_end_i[INDEX_W-1:0];
    end else if (clear_i) begin
      write_d.en = 1'b1;
    end
    if (sweep_i) begin
      write_d     = '0;
      write_d.en  = 1'b1;
      write_d.row = UNICAST_W'(sweep_row_i);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  update_after_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_i |-> read_q && ok_o);

  one_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({update_i, clear_i, sweep_i}));

  no_read_in_sweep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_i |-> !read_q);

  unicast_read_exists_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_i && !bcast_i |-> 32'(onu_i) < CFG.onus);

  sweep_row_exists_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sweep_i |-> 32'(sweep_row_i) < 2 * CFG.onus);

  blocks_fit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_i |-> {1'b0, index_i} < index_end_i);

  // A fragment lies inside a frame of at most MAX_FRAME_LEN bytes, so the
  // next free index never reaches 2^16 and needs no roll-over.
  next_index_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_i |-> !index_end_i[INDEX_W]);

  // LAST USE
  // The end of the last use of every slot is kept apart from the marks. The
  // broadcast slots follow the unicast rows.
  localparam int unsigned USES = 2 * CFG.onus + 2;
  localparam int unsigned USE_W = $clog2(USES);

  logic              used_q      [USES];
  logic [FCNT_W-1:0] used_frame_q[USES];
  logic [ INDEX_W:0] used_end_q  [USES];
  logic [ USE_W-1:0] use_row;

  assign use_row = bcast_q ? USE_W'(2 * CFG.onus) + USE_W'(row_q[0]) : USE_W'(row_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < USES; i++) begin
        used_q[i] <= 1'b0;
      end
    end else if (sweep_i) begin
      used_q[USE_W'(sweep_row_i)] <= 1'b0;
      if (wipe_d) begin
        used_q[USES-2] <= 1'b0;
        used_q[USES-1] <= 1'b0;
      end
    end else if (clear_i) begin
      used_q[use_row] <= 1'b0;
    end else if (update_i) begin
      used_q[use_row]       <= 1'b1;
      used_frame_q[use_row] <= fcnt_i;
      used_end_q[use_row]   <= index_end_i;
    end
  end

  reuse_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_q && ok_o && used_q[use_row] |-> fcnt_i > used_frame_q[use_row]
      || (fcnt_i == used_frame_q[use_row] && {1'b0, index_i} >= used_end_q[use_row]));
`endif

endmodule
