// Control pipeline of one port, from merged ops and commands to per-fragment decisions.
module lve_port_ctrl #(
    parameter lve_pkg::lve_cfg_t CFG = lve_pkg::LVE_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ds_op_valid_i,
    input lve_pkg::lve_op_t ds_op_i,
    output logic ds_op_pop_o,
    input logic us_op_valid_i,
    input lve_pkg::lve_op_t us_op_i,
    output logic us_op_pop_o,
    input logic cmd_valid_i,
    input lve_pkg::lve_cmd_t cmd_i,
    output logic cmd_ready_o,
    output logic rsp_valid_o,
    output lve_pkg::lve_cmd_rsp_t rsp_o,
    input logic [lve_pkg::NUM_CLASSES-1:0] rx_policy_i,  // 1 drops, 0 flags and passes
    output logic ds_dec_valid_o,
    output lve_pkg::lve_decision_t ds_dec_o,
    output logic us_dec_valid_o,
    output lve_pkg::lve_decision_t us_dec_o,
    output logic init_done_o,
    output logic zeroizing_o,
    input lve_pkg::lve_scrub_cfg_t scrub_cfg_i,  // from ECC_CTRL, same for all ports
    input lve_pkg::lve_ecc_inject_t inject_i,  // armed only when ECC_INJECT names this port
    output logic inject_done_o,
    output logic ecc_valid_o,
    output lve_pkg::lve_ecc_ev_t ecc_o,
    output logic scrub_pass_o
);

  import lve_pkg::*;

  localparam int unsigned SWEEP_ROWS = 2 * CFG.onus;
  localparam int unsigned SWEEP_W = $clog2(SWEEP_ROWS);
  localparam int unsigned CLEAR_W = $clog2(CFG.cls_rows + 1);
  localparam int unsigned CLS_STAGES = CLS_LATENCY;
  localparam int unsigned BLOCK_SHIFT = 4;  // 16 bytes a block
  localparam int unsigned INDEX_SHIFT = 3;  // block index counts 8-byte words
  localparam lve_dir_e TX = tx_dir(CFG.role);
  localparam lve_dir_e RX = rx_dir(CFG.role);

  // Command arguments kept while it is in flight
  typedef struct packed {
    lve_cmd_op_e        op;
    logic [ONU_W-1:0]   onu;
    logic               bcast;
    logic               slot;
    logic [KEY_W-1:0]   key;
    logic [FCNT_W-1:0]  frame;
    logic [GRACE_W-1:0] grace;
  } held_cmd_t;

  typedef struct packed {
    logic                 cmd;
    logic                 scrub;
    logic                 repair;
    logic [ECC_ROW_W-1:0] row;        // row of a scrub read or repair
    lve_dir_e             dir;
    lve_op_t              op;
    logic [HW_INDEX_W:0]  index_end;
  } flow_t;

  typedef struct packed {
    logic             hit;
    lve_cls_entry_t   entry;
    lve_err_e         err;
    logic             bcast;
    logic [ONU_W-1:0] onu;
    lve_cmd_rsp_t     rsp;
  } select_t;

  typedef struct packed {
    lve_err_e   err;
    logic       keyed;
    logic [1:0] key_index;
    logic       load_ok;
  } key_t;

  // RESET SWEEP, ZEROIZE SWEEP AND CLASSIFIER CLEARING
  logic sweep_q;
  logic sweep_zeroize_q;
  logic [SWEEP_W-1:0] sweep_row_q;
  logic sweep_last;
  logic zeroize_start;
  logic [CLEAR_W-1:0] clear_row_q;
  logic clearing;
  logic clear_issue;
  logic init_done_q;
  logic cls_ready;

  assign sweep_last  = sweep_q && (sweep_row_q == SWEEP_W'(SWEEP_ROWS - 1));
  assign clearing    = (clear_row_q < CLEAR_W'(CFG.cls_rows));
  assign clear_issue = clearing && cls_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q         <= 1'b1;
      sweep_zeroize_q <= 1'b0;
      sweep_row_q     <= '0;
      clear_row_q     <= '0;
      init_done_q     <= 1'b0;
    end else begin
      if (zeroize_start) begin
        sweep_q         <= 1'b1;
        sweep_zeroize_q <= 1'b1;
        sweep_row_q     <= '0;
      end else if (sweep_q) begin
        sweep_row_q <= sweep_row_q + 1'b1;
        if (sweep_last) begin
          sweep_q         <= 1'b0;
          sweep_zeroize_q <= 1'b0;
        end
      end
      if (clear_issue) begin
        clear_row_q <= clear_row_q + 1'b1;
      end
      if (!sweep_q && !clearing) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;
  assign zeroizing_o = sweep_q && sweep_zeroize_q;

  // MERGE
  logic merge_valid;
  logic merge_cmd;
  logic merge_scrub;
  logic merge_repair;
  lve_dir_e merge_dir;
  lve_op_t merge_op;
  logic cmd_busy_q;
  held_cmd_t cmd_q;
  logic scrub_valid;
  logic repair_valid;
  logic [ECC_ROW_W-1:0] scrub_row;
  logic [ECC_ROW_W-1:0] repair_row;

  lve_port_merge #(
      .CFG(CFG)
  ) u_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ds_op_valid_i (ds_op_valid_i),
      .ds_op_i       (ds_op_i),
      .ds_op_pop_o   (ds_op_pop_o),
      .us_op_valid_i (us_op_valid_i),
      .us_op_i       (us_op_i),
      .us_op_pop_o   (us_op_pop_o),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_op_i      (cmd_i.op),
      .cmd_ready_o   (cmd_ready_o),
      .open_i        (init_done_q && cls_ready),
      .cmd_open_i    (!cmd_busy_q),
      .repair_valid_i(repair_valid),
      .scrub_valid_i (scrub_valid),
      .out_valid_o   (merge_valid),
      .out_cmd_o     (merge_cmd),
      .out_repair_o  (merge_repair),
      .out_scrub_o   (merge_scrub),
      .out_dir_o     (merge_dir),
      .out_op_o      (merge_op)
  );

  // One command is in flight at a time, so its arguments stay in cmd_q and
  // only a marker travels down the pipeline.
  always_ff @(posedge clk_i) begin
    if (cmd_ready_o) begin
      cmd_q.op    <= cmd_i.op;
      cmd_q.onu   <= cmd_i.onu;
      cmd_q.bcast <= cmd_i.bcast;
      cmd_q.slot  <= cmd_i.slot;
      cmd_q.key   <= cmd_i.key;
      cmd_q.frame <= cmd_i.frame;
      cmd_q.grace <= cmd_i.grace;
    end
  end

  // CLASSIFIER REQUEST
  logic cls_req_valid;
  lve_cls_op_e cls_req_op;
  logic [PORT_ID_W-1:0] cls_req_port_id;
  lve_cls_entry_t cls_req_entry;

  always_comb begin
    cls_req_valid   = 1'b0;
    cls_req_op      = CLS_LOOKUP;
    cls_req_port_id = merge_op.desc.port_id;
    cls_req_entry   = '0;
    if (clearing) begin
      cls_req_valid   = clear_issue;
      cls_req_op      = CLS_CLEAR;
      cls_req_port_id = '0;
    end else if (merge_valid && merge_cmd) begin
      cls_req_port_id       = cmd_i.port_id;
      cls_req_entry.valid   = 1'b1;
      cls_req_entry.port_id = cmd_i.port_id;
      cls_req_entry.onu     = cmd_i.onu;
      cls_req_entry.bcast   = cmd_i.bcast;
      cls_req_entry.encrypt = cmd_i.encrypt;
      cls_req_valid         = 1'b1;
      case (cmd_i.op)
        CMD_CLS_INSERT: cls_req_op = CLS_INSERT;
        CMD_CLS_DELETE: cls_req_op = CLS_DELETE;
        CMD_CLS_MODIFY: cls_req_op = CLS_MODIFY;
        CMD_CLS_READ:   cls_req_op = CLS_READ;
        default:        cls_req_valid = 1'b0;
      endcase
    end else if (merge_valid && !merge_scrub && !merge_repair) begin
      cls_req_valid = (merge_op.kind == OP_FRAG);
    end
  end

  // CLASSIFIER
  logic cls_rsp_valid;
  logic cls_rsp_hit;
  lve_cls_entry_t cls_rsp_entry;
  lve_result_e cls_rsp_result;
  logic cls_rsp_in_stash;
  logic [1:0] cls_rsp_way;
  logic [CLS_ROW_W-1:0] cls_rsp_row;

  lve_pid_classifier #(
      .CFG(CFG)
  ) u_classifier (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_ready_o   (cls_ready),
      .req_valid_i   (cls_req_valid),
      .req_op_i      (cls_req_op),
      .req_port_id_i (cls_req_port_id),
      .req_entry_i   (cls_req_entry),
      .req_row_i     (CLS_ROW_W'(clear_row_q)),
      .rsp_valid_o   (cls_rsp_valid),
      .rsp_hit_o     (cls_rsp_hit),
      .rsp_entry_o   (cls_rsp_entry),
      .rsp_result_o  (cls_rsp_result),
      .rsp_in_stash_o(cls_rsp_in_stash),
      .rsp_way_o     (cls_rsp_way),
      .rsp_row_o     (cls_rsp_row)
  );

  // HASH AND CLASSIFY STAGES
  // The classifier answers as the op reaches stage 3. Stage 1 prepares the
  // sums that the later stages only select.
  logic [3:1] valid_q;
  flow_t flow_q[1:6];
  logic [FCNT_W-1:0] cmd_end_q;
  logic [HW_INDEX_W:0] blocks;

  assign blocks = ((HW_INDEX_W + 1)'(flow_q[1].op.desc.length) + (HW_INDEX_W + 1)'(15)) >> BLOCK_SHIFT;

  always_ff @(posedge clk_i) begin
    flow_q[1].cmd <= merge_cmd;
    flow_q[1].scrub <= merge_scrub;
    flow_q[1].repair <= merge_repair;
    flow_q[1].row <= merge_repair ? repair_row : scrub_row;
    flow_q[1].dir <= merge_dir;
    flow_q[1].op <= merge_op;
    flow_q[1].index_end <= '0;
    flow_q[2] <= flow_q[1];
    flow_q[2].index_end <= (HW_INDEX_W + 1)'(flow_q[1].op.desc.offset >> INDEX_SHIFT) + blocks;
    flow_q[3] <= flow_q[2];
    flow_q[4] <= flow_q[3];
    flow_q[5] <= flow_q[4];
    flow_q[6] <= flow_q[5];
    cmd_end_q <= cmd_q.frame + FCNT_W'(cmd_q.grace);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:1], merge_valid};
    end
  end

  // SELECT STAGE
  logic s3_frag;
  logic s3_context_cmd;
  logic s3_cls_cmd;
  select_t select_d;

  assign s3_frag = valid_q[3] && !flow_q[3].cmd && !flow_q[3].scrub && !flow_q[3].repair
      && (flow_q[3].op.kind == OP_FRAG);
  assign s3_context_cmd = valid_q[3] && flow_q[3].cmd
      && (cmd_q.op == CMD_KEY_LOAD || cmd_q.op == CMD_ANNOUNCE);
  assign s3_cls_cmd = valid_q[3] && flow_q[3].cmd && (cmd_q.op inside {
      CMD_CLS_INSERT, CMD_CLS_DELETE, CMD_CLS_MODIFY, CMD_CLS_READ});

  always_comb begin
    select_d              = '0;
    select_d.hit          = cls_rsp_hit;
    select_d.entry        = cls_rsp_entry;
    select_d.rsp.result   = cls_rsp_result;
    select_d.rsp.entry    = cls_rsp_entry;
    select_d.rsp.in_stash = cls_rsp_in_stash;
    select_d.rsp.way      = cls_rsp_way;
    select_d.rsp.row      = cls_rsp_row;
    if (flow_q[3].op.err != ERR_NONE) begin
      select_d.err = flow_q[3].op.err;
    end else if (!cls_rsp_hit) begin
      select_d.err = ERR_PORT_ID;
    end else if (flow_q[3].dir == DIR_US
                 && (cls_rsp_entry.bcast || cls_rsp_entry.onu != flow_q[3].op.burst_onu)) begin
      select_d.err = ERR_BURST;
    end
    if (flow_q[3].cmd) begin
      select_d.bcast = cmd_q.bcast;
      select_d.onu   = cmd_q.bcast ? '0 : cmd_q.onu;
    end else if (flow_q[3].scrub || flow_q[3].repair) begin
      select_d.bcast = flow_q[3].row[ECC_ROW_W-1];
      select_d.onu   = flow_q[3].row[1+:ONU_W];
    end else begin
      select_d.bcast = cls_rsp_entry.bcast;
      select_d.onu   = cls_rsp_entry.onu;
    end
  end

  // SWITCH AND KEY STAGE
  logic s4_valid_q;
  select_t select_q;
  logic s4_frag;
  logic s4_load;
  logic s4_announce;
  logic s4_zeroize;
  logic s4_upkeep;  // a scrub read or repair
  logic s4_op;  // a fragment or mark
  logic [1:0] count_valid_q;
  logic [FCNT_W-1:0] count_q[2];
  logic tx_active;
  logic rx_active;
  logic rx_window;
  lve_result_e switch_result;
  logic load_ok;
  logic stale;
  logic stale_slot;
  logic [1:0] slot_valid;
  logic [1:0] slot_fresh;
  logic [1:0] slot_poisoned;
  logic [1:0] rx_index;
  logic needs_key;
  logic key_slot;
  logic key_err;
  logic key_read;
  logic row_read;
  logic read_slot;
  lve_ecc_src_e read_src;
  key_t key_d;
  lve_cmd_rsp_t rsp_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= valid_q[3];
    end
  end

  always_ff @(posedge clk_i) begin
    select_q <= select_d;
  end

  assign s4_upkeep     = s4_valid_q && (flow_q[4].scrub || flow_q[4].repair);
  assign s4_op         = s4_valid_q && !flow_q[4].cmd && !s4_upkeep;

  assign s4_frag       = s4_op && (flow_q[4].op.kind == OP_FRAG);
  assign s4_load       = s4_valid_q && flow_q[4].cmd && (cmd_q.op == CMD_KEY_LOAD);
  assign s4_announce   = s4_valid_q && flow_q[4].cmd && (cmd_q.op == CMD_ANNOUNCE);
  assign s4_zeroize    = s4_valid_q && flow_q[4].cmd && (cmd_q.op == CMD_ZEROIZE);
  assign zeroize_start = s4_zeroize;

  // Marks and fragments in a confirmed frame move the direction's count,
  // which commands behind them compare against.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= '0;
      count_q[0]    <= '0;
      count_q[1]    <= '0;
    end else if (s4_op && flow_q[4].op.confirmed) begin
      count_valid_q[flow_q[4].dir] <= 1'b1;
      count_q[flow_q[4].dir]       <= flow_q[4].op.fcnt;
    end
  end

  lve_switch_sched #(
      .CFG(CFG)
  ) u_switch_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_en_i        ((s3_frag && cls_rsp_hit) || s3_context_cmd),
      .rd_bcast_i     (select_d.bcast),
      .rd_onu_i       (select_d.onu),
      .bcast_i        (select_q.bcast),
      .onu_i          (select_q.onu),
      .frag_i         (s4_frag && select_q.err == ERR_NONE && flow_q[4].op.confirmed),
      .dir_i          (flow_q[4].dir),
      .fcnt_i         (flow_q[4].op.fcnt),
      .load_i         (s4_load),
      .announce_i     (s4_announce),
      .slot_i         (cmd_q.slot),
      .frame_i        (cmd_q.frame),
      .end_i          (cmd_end_q),
      .clear_i        (sweep_q),
      .count_valid_i  (count_valid_q),
      .count_i        (count_q),
      .slot_valid_i   (slot_valid),
      .slot_fresh_i   (slot_fresh),
      .slot_poisoned_i(slot_poisoned),
      .tx_active_o    (tx_active),
      .rx_active_o    (rx_active),
      .rx_window_o    (rx_window),
      .result_o       (switch_result),
      .load_ok_o      (load_ok),
      .stale_o        (stale),
      .stale_slot_o   (stale_slot),
      .sweep_i        (sweep_q && 32'(sweep_row_q) < CFG.onus),
      .sweep_row_i    (ONU_W'(sweep_row_q))
  );

  // Key selection. Transmit takes its active slot, receive the slot its
  // header names.
  assign rx_index = flow_q[4].op.desc.key_index;

  always_comb begin
    if (flow_q[4].dir == TX) begin
      needs_key = select_q.entry.encrypt;
      key_slot  = tx_active;
      key_err   = needs_key && (sweep_q || !slot_valid[key_slot]);
    end else begin
      needs_key = (rx_index == 2'd1 || rx_index == 2'd2);
      key_slot  = rx_index[1];
      case (rx_index)
        2'd0: key_err = select_q.entry.encrypt;
        2'd3: key_err = 1'b1;
        default:
        key_err = sweep_q || !slot_valid[key_slot] || !(key_slot == rx_active || rx_window);
      endcase
    end
  end

  assign key_read  = s4_frag && select_q.err == ERR_NONE && needs_key && !key_err;

  // Scrub reads and repairs read their row whatever the slot's state.
  assign row_read  = key_read || s4_upkeep;
  assign read_slot = s4_upkeep ? flow_q[4].row[0] : key_slot;

  always_comb begin
    if (flow_q[4].repair) begin
      read_src = ECC_SRC_REPAIR;
    end else if (flow_q[4].scrub) begin
      read_src = ECC_SRC_SCRUB;
    end else begin
      read_src = ECC_SRC_FRAG;
    end
  end

  always_comb begin
    key_d         = '0;
    key_d.keyed   = key_read;
    key_d.load_ok = load_ok;
    rsp_d         = select_q.rsp;
    if (s4_load || s4_announce) begin
      rsp_d.result = switch_result;
    end
    if (select_q.err != ERR_NONE) begin
      key_d.err = select_q.err;
    end else if (key_err) begin
      key_d.err = ERR_KEY;
    end
    if (flow_q[4].dir == RX) begin
      key_d.key_index = rx_index;
    end else if (select_q.hit && select_q.entry.encrypt) begin
      key_d.key_index = tx_active ? 2'd2 : 2'd1;
    end
  end

  // KEY STORE AND SCRUBBER
  logic [KEY_W-1:0] key;
  logic key_error;
  logic scrub_done;
  logic [ECC_ROW_W-1:0] done_row;
  logic repair_request;
  logic corrected;
  logic zeroize_busy;
  logic [ECC_ROW_W-1:0] load_row;

  assign zeroize_busy = cmd_busy_q && cmd_q.op == CMD_ZEROIZE;
  assign load_row = select_q.bcast ? ECC_ROW_W'(ECC_BCAST_ROW) + ECC_ROW_W'(cmd_q.slot)
                                   : {1'b0, select_q.onu, cmd_q.slot};

  lve_key_store #(
      .CFG(CFG)
  ) u_key_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .bcast_i         (select_q.bcast),
      .onu_i           (select_q.onu),
      .slot_valid_o    (slot_valid),
      .slot_fresh_o    (slot_fresh),
      .slot_poisoned_o (slot_poisoned),
      .read_i          (row_read),
      .read_slot_i     (read_slot),
      .read_src_i      (read_src),
      .load_i          (load_ok),
      .load_slot_i     (cmd_q.slot),
      .stale_i         (stale),
      .stale_slot_i    (stale_slot),
      .zeroize_i       (s4_zeroize),
      .key_i           (cmd_q.key),
      .inject_i        (inject_i),
      .inject_done_o   (inject_done_o),
      .key_o           (key),
      .key_error_o     (key_error),
      .scrub_done_o    (scrub_done),
      .done_row_o      (done_row),
      .corrected_o     (corrected),
      .repair_request_o(repair_request),
      .ecc_valid_o     (ecc_valid_o),
      .ecc_o           (ecc_o),
      .sweep_i         (sweep_q),
      .sweep_row_i     (SLOT_W'(sweep_row_q))
  );

  lve_key_scrub #(
      .CFG(CFG)
  ) u_scrub (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (scrub_cfg_i),
      .idle_i          (!init_done_q || zeroize_busy),
      .hold_i          (cmd_busy_q && cmd_q.op == CMD_KEY_LOAD),
      .scrub_valid_o   (scrub_valid),
      .scrub_row_o     (scrub_row),
      .scrub_take_i    (merge_scrub),
      .repair_valid_o  (repair_valid),
      .repair_row_o    (repair_row),
      .repair_take_i   (merge_repair),
      .scrub_done_i    (scrub_done),
      .scrub_done_row_i(done_row),
      .corrected_i     (corrected),
      .request_i       (repair_request),
      .request_row_i   (done_row),
      .cancel_i        (load_ok),
      .cancel_row_i    (load_row),
      .pass_o          (scrub_pass_o)
  );

  // CHECK STAGE
  // The key read in the key stage is checked here, and the high-water marks
  // are read one stage late so that they are compared beside the checked key.
  logic s5_valid_q;
  key_t key5_q;
  lve_cmd_rsp_t rsp5_q;
  logic mark_read_q;
  logic mark_bcast_q;
  logic [ONU_W-1:0] mark_onu_q;
  logic mark_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q  <= 1'b0;
      mark_read_q <= 1'b0;
    end else begin
      s5_valid_q  <= s4_valid_q;
      mark_read_q <= key_read;
    end
  end

  always_ff @(posedge clk_i) begin
    key5_q       <= key_d;
    rsp5_q       <= rsp_d;
    mark_bcast_q <= select_q.bcast;
    mark_onu_q   <= select_q.onu;
    mark_slot_q  <= flow_q[4].cmd ? cmd_q.slot : key_slot;
  end

  // DECIDE STAGE
  logic s6_valid_q;
  key_t key6_q;
  logic [1:0] mark_ok;
  logic [1:0] mark_update;
  logic s6_frag;
  lve_err_e err;
  logic crypt;
  lve_action_e action;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    key6_q <= key5_q;
  end

  assign s6_frag = s6_valid_q && !flow_q[6].cmd && !flow_q[6].scrub && !flow_q[6].repair
      && (flow_q[6].op.kind == OP_FRAG);

  // The marks are swept a cycle behind the key store. The fragment just ahead
  // of a zeroize is in its decide stage in the first cycle of the key sweep,
  // and its mark read and update must come before the mark sweep.
  logic mark_sweep_q;
  logic [SLOT_W-1:0] mark_sweep_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_sweep_q     <= 1'b0;
      mark_sweep_row_q <= '0;
    end else begin
      mark_sweep_q     <= sweep_q;
      mark_sweep_row_q <= SLOT_W'(sweep_row_q);
    end
  end

  for (genvar d = 0; d < 2; d++) begin : g_guard
    lve_reuse_guard #(
        .CFG(CFG)
    ) u_guard (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .read_i     (mark_read_q && flow_q[5].dir == lve_dir_e'(d)),
        .bcast_i    (mark_bcast_q),
        .onu_i      (mark_onu_q),
        .slot_i     (mark_slot_q),
        .fcnt_i     (flow_q[6].op.fcnt),
        .index_i    (flow_q[6].op.desc.offset[INDEX_SHIFT+:HW_INDEX_W]),
        .index_end_i(flow_q[6].index_end),
        .ok_o       (mark_ok[d]),
        .update_i   (mark_update[d]),
        .clear_i    (s6_valid_q && key6_q.load_ok),
        .sweep_i    (mark_sweep_q),
        .sweep_row_i(mark_sweep_row_q)
    );
  end

  // POLICY BY CLASS
  // The class indexes a copy of the policy bits widened to every code of the
  // class type, so that no read of them can pass their end.
  localparam int unsigned POLICY_W = 1 << $bits(lve_err_e);

  logic [POLICY_W-1:0] policy_by_class;

  assign policy_by_class = POLICY_W'(rx_policy_i);

  // An uncorrectable key is a key error, which comes before the reuse check.
  always_comb begin
    err = key6_q.err;
    if (err == ERR_NONE && key6_q.keyed && key_error) begin
      err = ERR_KEY;
    end else if (err == ERR_NONE && key6_q.keyed && !mark_ok[flow_q[6].dir]) begin
      err = ERR_REUSE;
    end
    crypt = key6_q.keyed && err == ERR_NONE;
    for (int d = 0; d < 2; d++) begin
      mark_update[d] = s6_frag && crypt && flow_q[6].dir == lve_dir_e'(d);
    end
    if (err == ERR_NONE) begin
      action = crypt ? ACT_CRYPT : ACT_CLEAR;
    end else if (flow_q[6].dir == TX || err > ERR_REUSE || policy_by_class[err]) begin
      action = ACT_DROP;
    end else begin
      action = ACT_CLEAR;
    end
  end

  // DECISIONS AND RESPONSES
  // Commands answer from the check stage, since nothing after it changes
  // their result.
  logic ds_dec_valid_q;
  logic us_dec_valid_q;
  lve_decision_t dec_q;
  logic rsp_valid_q;
  lve_cmd_rsp_t rsp_q;
  logic rsp_done;

  assign rsp_done = (s5_valid_q && flow_q[5].cmd && cmd_q.op != CMD_ZEROIZE)
      || (sweep_last && sweep_zeroize_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ds_dec_valid_q <= 1'b0;
      us_dec_valid_q <= 1'b0;
      rsp_valid_q    <= 1'b0;
      cmd_busy_q     <= 1'b0;
    end else begin
      ds_dec_valid_q <= s6_frag && flow_q[6].dir == DIR_DS;
      us_dec_valid_q <= s6_frag && flow_q[6].dir == DIR_US;
      rsp_valid_q    <= rsp_done;
      if (cmd_ready_o) begin
        cmd_busy_q <= 1'b1;
      end else if (rsp_done) begin
        cmd_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s6_frag) begin
      dec_q.record         <= flow_q[6].op.record;
      dec_q.action         <= action;
      dec_q.err            <= err;
      dec_q.desc           <= flow_q[6].op.desc;
      dec_q.desc.key_index <= key6_q.key_index;
      dec_q.key            <= crypt ? key : '0;
      dec_q.fcnt           <= flow_q[6].op.fcnt;
      dec_q.index0         <= CB_INDEX_W'(flow_q[6].op.desc.offset >> INDEX_SHIFT);
    end
    if (rsp_done) begin
      rsp_q <= (sweep_last && sweep_zeroize_q) ? '0 : rsp5_q;
    end
  end

  assign ds_dec_valid_o = ds_dec_valid_q;
  assign ds_dec_o       = dec_q;
  assign us_dec_valid_o = us_dec_valid_q;
  assign us_dec_o       = dec_q;
  assign rsp_valid_o    = rsp_valid_q;
  assign rsp_o          = rsp_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [CLS_STAGES-1:0] cls_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cls_pending_q <= '0;
    end else begin
      cls_pending_q <= {cls_pending_q[CLS_STAGES-2:0], cls_req_valid};
    end
  end

  classifier_answers_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cls_rsp_valid == cls_pending_q[CLS_STAGES-1]);

  lookup_answered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_frag || s3_cls_cmd |-> cls_rsp_valid);

  classifier_ready_respected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cls_req_valid |-> cls_ready);

  one_command_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_ready_o |-> !cmd_busy_q);

  no_command_before_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_ready_o |-> init_done_q);

  zeroize_after_sweep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) zeroize_start |-> !sweep_q);

  one_decision_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ds_dec_valid_o && us_dec_valid_o));

  crypt_has_key_index_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ds_dec_valid_o || us_dec_valid_o) && dec_q.action == ACT_CRYPT |->
      dec_q.err == ERR_NONE && dec_q.desc.key_index inside {2'd1, 2'd2});

  init_done_stays_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_q |=> init_done_q);

  response_outside_sweep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_done |-> sweep_last == sweep_zeroize_q && (sweep_q == sweep_zeroize_q));

  no_maintenance_in_sweep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    merge_scrub || merge_repair |-> init_done_q && !zeroize_busy && !sweep_q);

  no_row_read_in_sweep_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_read |-> !sweep_q);

  uncorrectable_never_used_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s6_frag && key6_q.keyed && key_error |-> !crypt && err == ERR_KEY && mark_update == '0);

  decision_key_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s6_frag && crypt |-> !key_error);

  frag_read_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) s6_frag && key6_q.keyed && key_error);

  repair_in_flight_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) merge_repair ##3 merge_valid);

  // Roles and context addresses
  logic tx_dec_valid;

  assign tx_dec_valid = (TX == DIR_DS) ? ds_dec_valid_o : us_dec_valid_o;

  transmit_fails_closed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_dec_valid && dec_q.err != ERR_NONE |-> dec_q.action == ACT_DROP);

  broadcast_not_on_us_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s4_frag && flow_q[4].dir == DIR_US && select_q.hit && select_q.entry.bcast |->
      select_q.err != ERR_NONE);

  // The register block refuses a command that names a unicast ONU the build
  // does not have, so the key store, marks and switch contexts are addressed
  // only inside their rows.
  command_onu_exists_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && !cmd_i.bcast
      && (cmd_i.op inside {CMD_CLS_INSERT, CMD_CLS_MODIFY, CMD_KEY_LOAD, CMD_ANNOUNCE})
      |-> 32'(cmd_i.onu) < CFG.onus);
`endif

endmodule
