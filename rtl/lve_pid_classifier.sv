// Port-ID classifier of one port: four H3-hashed ways of RAM rows and a stash in flops.
module lve_pid_classifier #(
    parameter lve_pkg::lve_cfg_t CFG = lve_pkg::LVE_CFG_DEFAULT
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    output logic                                             req_ready_o,
    input  logic                                             req_valid_i,
    input  lve_pkg::lve_cls_op_e                             req_op_i,
    input  logic                    [lve_pkg::PORT_ID_W-1:0] req_port_id_i,
    input  lve_pkg::lve_cls_entry_t                          req_entry_i,
    input  logic                    [lve_pkg::CLS_ROW_W-1:0] req_row_i,
    output logic                                             rsp_valid_o,
    output logic                                             rsp_hit_o,
    output lve_pkg::lve_cls_entry_t                          rsp_entry_o,
    output lve_pkg::lve_result_e                             rsp_result_o,
    output logic                                             rsp_in_stash_o,
    output logic                    [                   1:0] rsp_way_o,
    output logic                    [lve_pkg::CLS_ROW_W-1:0] rsp_row_o
);

  import lve_pkg::*;

  localparam int unsigned WAYS = CLS_WAYS;
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned SLOTS = 2;  // entries per row
  localparam int unsigned ROWS = CFG.cls_rows;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAIR_W = SLOTS * CLS_ENTRY_W;
  localparam int unsigned STASH = CFG.stash;
  localparam int unsigned STASH_W = (STASH > 1) ? $clog2(STASH) : 1;

  typedef logic [ROW_W-1:0] row_t;  // row of a way
  typedef logic [CLS_ROW_W-1:0] cmd_row_t;  // row as commands and responses carry it
  typedef logic [PORT_ID_W-1:0] port_id_t;
  typedef lve_cls_entry_t [SLOTS-1:0] pair_t;

  // The pipeline below is built for exactly three stages.
  if (CLS_LATENCY != 3) begin : g_latency_check
    $error("lve_pid_classifier is built for a latency of 3 cycles");
  end

  if (ROWS < 2 || ROWS > (1 << CLS_ROW_W) || ROWS != (1 << ROW_W)) begin : g_rows_check
    $error("lve_pid_classifier needs cls_rows a power of two from 2 to 2 ** CLS_ROW_W");
  end

  if (STASH > ROWS) begin : g_stash_check
    $error("lve_pid_classifier needs a stash index that fits a row number");
  end

  logic [WAYS-1:0] write_en_q;
  row_t write_row_q;
  pair_t write_pair_q;

  // STAGE 0 HASH
  // A smaller table takes the low bits of the same hash.
  row_t [WAYS-1:0] hash_rows;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      hash_rows[w] = '0;
      for (int i = 0; i < PORT_ID_W; i++) begin
        if (req_port_id_i[i]) begin
          hash_rows[w] = hash_rows[w] ^ H3_Q[w][i][ROW_W-1:0];
        end
      end
    end
  end

  // ROW RAMS
  // A queued row write takes the port in its cycle, and req_ready_o keeps
  // new requests out of that cycle.
  logic read_req;
  logic [WAYS-1:0] ram_req;
  row_t [WAYS-1:0] ram_addr;
  pair_t [WAYS-1:0] ram_rdata;

  assign read_req = req_valid_i && (req_op_i != CLS_CLEAR);

  for (genvar w = 0; w < WAYS; w++) begin : g_ways
    assign ram_req[w]  = read_req || write_en_q[w];
    assign ram_addr[w] = write_en_q[w] ? write_row_q : hash_rows[w];

    lve_ram_1rw #(
        .DEPTH(ROWS),
        .WIDTH(PAIR_W)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req[w]),
        .we_i   (write_en_q[w]),
        .addr_i (ram_addr[w]),
        .wdata_i(write_pair_q),
        .rdata_o(ram_rdata[w])
    );
  end

  assign req_ready_o = !(|write_en_q);

  // STAGE 1
  logic s1_valid_q;
  lve_cls_op_e s1_op_q;
  port_id_t s1_port_id_q;
  lve_cls_entry_t s1_entry_q;
  cmd_row_t s1_row_q;
  row_t [WAYS-1:0] s1_rows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_op_q    <= CLS_LOOKUP;
    end else begin
      s1_valid_q <= req_valid_i;
      if (req_valid_i) begin
        s1_op_q <= req_op_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      s1_port_id_q <= req_port_id_i;
      s1_entry_q   <= req_entry_i;
      s1_row_q     <= req_row_i;
      s1_rows_q    <= hash_rows;
    end
  end

  // The update issued two cycles earlier writes its row now, after this op
  // read it, so take that row from the write register.
  pair_t [WAYS-1:0] s1_pairs;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      if (write_en_q[w] && (write_row_q == s1_rows_q[w])) begin
        s1_pairs[w] = write_pair_q;
      end else begin
        s1_pairs[w] = ram_rdata[w];
      end
    end
  end

  // STAGE 2
  logic s2_valid_q;
  lve_cls_op_e s2_op_q;
  port_id_t s2_port_id_q;
  lve_cls_entry_t s2_entry_q;
  cmd_row_t s2_row_q;
  row_t [WAYS-1:0] s2_rows_q;
  pair_t [WAYS-1:0] s2_pairs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_op_q    <= CLS_LOOKUP;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_op_q <= s1_op_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_port_id_q <= s1_port_id_q;
      s2_entry_q   <= s1_entry_q;
      s2_row_q     <= s1_row_q;
      s2_rows_q    <= s1_rows_q;
      s2_pairs_q   <= s1_pairs;
    end
  end

  // The update issued one cycle earlier is writing now, so forward it again.
  pair_t [WAYS-1:0] pairs;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      if (write_en_q[w] && (write_row_q == s2_rows_q[w])) begin
        pairs[w] = write_pair_q;
      end else begin
        pairs[w] = s2_pairs_q[w];
      end
    end
  end

  // MATCH
  lve_cls_entry_t [STASH-1:0] stash_q;
  logic [WAYS-1:0][SLOTS-1:0] row_match;
  logic [STASH-1:0] stash_match;
  logic row_hit;
  logic stash_hit;
  logic hit;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      for (int e = 0; e < SLOTS; e++) begin
        row_match[w][e] = pairs[w][e].valid && (pairs[w][e].port_id == s2_port_id_q);
      end
    end
    for (int s = 0; s < STASH; s++) begin
      stash_match[s] = stash_q[s].valid && (stash_q[s].port_id == s2_port_id_q);
    end
  end

  assign row_hit   = |row_match;
  assign stash_hit = |stash_match;
  assign hit       = row_hit || stash_hit;

  // At most one entry matches, so the hit is gathered by AND-OR.
  lve_cls_entry_t found_entry;
  logic [WAY_W-1:0] found_way;
  logic found_slot;
  logic [STASH_W-1:0] found_stash;

  always_comb begin
    found_entry = '0;
    found_way   = '0;
    found_slot  = 1'b0;
    found_stash = '0;
    for (int w = 0; w < WAYS; w++) begin
      for (int e = 0; e < SLOTS; e++) begin
        if (row_match[w][e]) begin
          found_entry = found_entry | pairs[w][e];
          found_way   = found_way | WAY_W'(w);
          found_slot  = found_slot | e[0];
        end
      end
    end
    for (int s = 0; s < STASH; s++) begin
      if (stash_match[s]) begin
        found_entry = found_entry | stash_q[s];
        found_stash = found_stash | STASH_W'(s);
      end
    end
  end

  // PLACEMENT
  // Empty rows win over half-full ones, then the lowest way.
  logic [WAYS-1:0] empty_rows;
  logic [WAYS-1:0] half_rows;
  logic [WAYS-1:0] open_rows;
  logic place_any;
  logic [WAY_W-1:0] place_way;
  logic place_slot;
  logic stash_free_any;
  logic [STASH_W-1:0] stash_free;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      empty_rows[w] = !pairs[w][0].valid && !pairs[w][1].valid;
      half_rows[w]  = pairs[w][0].valid ^ pairs[w][1].valid;
    end
  end

  assign open_rows = (|empty_rows) ? empty_rows : half_rows;
  assign place_any = |open_rows;

  always_comb begin
    place_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (open_rows[w]) begin
        place_way = WAY_W'(w);
      end
    end
  end

  assign place_slot = pairs[place_way][0].valid;

  always_comb begin
    stash_free_any = 1'b0;
    stash_free     = '0;
    for (int s = STASH - 1; s >= 0; s--) begin
      if (!stash_q[s].valid) begin
        stash_free_any = 1'b1;
        stash_free     = STASH_W'(s);
      end
    end
  end

  // DECISION
  lve_cls_entry_t updated_entry;
  lve_cls_entry_t new_entry;
  logic row_write;
  logic clear_write;
  logic stash_write;
  logic [WAY_W-1:0] target_way;
  logic target_slot;
  logic [STASH_W-1:0] stash_index;
  lve_result_e result;
  logic rsp_hit;
  lve_cls_entry_t rsp_entry;
  logic rsp_in_stash;
  logic [WAY_W-1:0] rsp_way;
  cmd_row_t rsp_row;

  always_comb begin
    updated_entry         = s2_entry_q;
    updated_entry.valid   = 1'b1;
    updated_entry.port_id = s2_port_id_q;
  end

  always_comb begin
    result       = RES_OK;
    row_write    = 1'b0;
    clear_write  = 1'b0;
    stash_write  = 1'b0;
    target_way   = found_way;
    target_slot  = found_slot;
    stash_index  = found_stash;
    new_entry    = updated_entry;
    rsp_hit      = hit;
    rsp_entry    = found_entry;
    rsp_in_stash = stash_hit;
    rsp_way      = found_way;
    if (stash_hit) begin
      rsp_row = cmd_row_t'(found_stash);
    end else if (row_hit) begin
      rsp_row = cmd_row_t'(s2_rows_q[found_way]);
    end else begin
      rsp_row = '0;
    end

    unique case (s2_op_q)
      CLS_LOOKUP: begin
      end

      CLS_READ: begin
        if (!hit) begin
          result = RES_CLS_MISSING;
        end
      end

      CLS_INSERT: begin
        if (hit) begin
          result = RES_CLS_DUP;
        end else if (place_any) begin
          row_write   = 1'b1;
          target_way  = place_way;
          target_slot = place_slot;
          rsp_entry   = updated_entry;
          rsp_way     = place_way;
          rsp_row     = cmd_row_t'(s2_rows_q[place_way]);
        end else if (stash_free_any) begin
          stash_write  = 1'b1;
          stash_index  = stash_free;
          rsp_entry    = updated_entry;
          rsp_in_stash = 1'b1;
          rsp_row      = cmd_row_t'(stash_free);
        end else begin
          result = RES_CLS_FULL;
        end
      end

      CLS_DELETE, CLS_MODIFY: begin
        if (s2_op_q == CLS_DELETE) begin
          new_entry = '0;
        end else if (hit) begin
          rsp_entry = updated_entry;
        end
        if (row_hit) begin
          row_write = 1'b1;
        end else if (stash_hit) begin
          stash_write = 1'b1;
        end else begin
          result = RES_CLS_MISSING;
        end
      end

      CLS_CLEAR: begin
        clear_write  = 1'b1;
        stash_write  = 32'(s2_row_q) < STASH;
        stash_index  = STASH_W'(s2_row_q);
        new_entry    = '0;
        rsp_hit      = 1'b0;
        rsp_entry    = '0;
        rsp_in_stash = 1'b0;
        rsp_way      = '0;
        rsp_row      = s2_row_q;
      end

      default: begin
      end
    endcase
  end

  pair_t write_pair;

  always_comb begin
    write_pair = pairs[target_way];
    write_pair[target_slot] = new_entry;
  end

  // STAGE 3 ROW WRITE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_en_q <= '0;
    end else if (s2_valid_q && clear_write) begin
      write_en_q <= '1;
    end else if (s2_valid_q && row_write) begin
      write_en_q <= WAYS'(1) << target_way;
    end else begin
      write_en_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q && clear_write) begin
      write_row_q  <= row_t'(s2_row_q);
      write_pair_q <= '0;
    end else if (s2_valid_q && row_write) begin
      write_row_q  <= s2_rows_q[target_way];
      write_pair_q <= write_pair;
    end
  end

  // STASH
  // The stash is written at the end of stage 2, so the next op in stage 2
  // already sees it and needs no forwarding.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stash_q <= '0;
    end else if (s2_valid_q && stash_write) begin
      stash_q[stash_index] <= new_entry;
    end
  end

  // STAGE 3 RESPONSE
  logic rsp_valid_q;
  logic rsp_hit_q;
  lve_cls_entry_t rsp_entry_q;
  lve_result_e rsp_result_q;
  logic rsp_in_stash_q;
  logic [WAY_W-1:0] rsp_way_q;
  cmd_row_t rsp_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      rsp_hit_q      <= rsp_hit;
      rsp_entry_q    <= rsp_entry;
      rsp_result_q   <= result;
      rsp_in_stash_q <= rsp_in_stash;
      rsp_way_q      <= rsp_way;
      rsp_row_q      <= rsp_row;
    end
  end

  assign rsp_valid_o    = rsp_valid_q;
  assign rsp_hit_o      = rsp_hit_q;
  assign rsp_entry_o    = rsp_entry_q;
  assign rsp_result_o   = rsp_result_q;
  assign rsp_in_stash_o = rsp_in_stash_q;
  assign rsp_way_o      = rsp_way_q;
  assign rsp_row_o      = rsp_row_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic s2_lookup_or_update;
  logic s2_insert_write;

  assign s2_lookup_or_update = s2_valid_q && (s2_op_q != CLS_CLEAR);
  assign s2_insert_write = s2_valid_q && (s2_op_q == CLS_INSERT) && (row_write || stash_write);

  request_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_valid_i));

  request_fields_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> !$isunknown(
      {req_op_i, req_port_id_i, req_row_i}
  ));

  clear_row_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && req_op_i == CLS_CLEAR |-> 32'(req_row_i) < ROWS);

  request_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> req_ready_o);

  response_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && req_valid_i |-> ##CLS_LATENCY rsp_valid_o);

  response_cause_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> $past(
      req_valid_i, CLS_LATENCY
  ));

  single_match_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_lookup_or_update |-> $onehot0(
      {row_match, stash_match}
  ));

  unique_insert_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_insert_write |-> !hit);

  free_row_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_insert_write && row_write |-> !pairs[target_way][target_slot].valid);

  free_stash_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_insert_write && stash_write |-> !stash_q[stash_index].valid);

  one_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      write_en_q
  ) || (write_en_q == '1));
`endif

endmodule
