// Active slots and switch records of every context of a port, with takes and command checks.
module lve_switch_sched #(
    parameter lve_pkg::lve_cfg_t CFG = lve_pkg::LVE_CFG_DEFAULT,
    localparam int unsigned ONU_W = lve_pkg::ONU_W,
    localparam int unsigned FCNT_W = lve_pkg::FCNT_W
) (
    input logic clk_i,
    input logic rst_ni,
    // select stage
    input logic rd_en_i,
    input logic rd_bcast_i,
    input logic [ONU_W-1:0] rd_onu_i,
    // switch stage
    input logic bcast_i,
    input logic [ONU_W-1:0] onu_i,
    input logic frag_i,  // fragment eligible to take
    input lve_pkg::lve_dir_e dir_i,
    input logic [FCNT_W-1:0] fcnt_i,
    input logic load_i,
    input logic announce_i,
    input logic slot_i,  // key load slot or switch target
    input logic [FCNT_W-1:0] frame_i,  // switch frame of an announcement
    input logic [FCNT_W-1:0] end_i,  // end of its grace window
    input logic clear_i,  // keys are being cleared
    input logic [1:0] count_valid_i,  // per direction, DS in bit 0
    input logic [FCNT_W-1:0] count_i[2],
    input logic [1:0] slot_valid_i,  // slots A and B of the context
    input logic [1:0] slot_fresh_i,
    input logic [1:0] slot_poisoned_i,
    output logic ds_active_o,
    output logic us_active_o,
    output logic us_window_o,
    output lve_pkg::lve_result_e result_o,
    output logic load_ok_o,
    output logic stale_o,  // the old DS slot loses its fresh bit
    output logic stale_slot_o,
    // clearing sweep
    input logic sweep_i,
    input logic [ONU_W-1:0] sweep_row_i
);

  import lve_pkg::*;

  typedef struct packed {
    logic              ds_active;
    logic              us_active;
    logic              switch_valid;
    logic              target;
    logic              ds_taken;
    logic              us_taken;
    logic [FCNT_W-1:0] first;         // switch frame F
    logic [FCNT_W-1:0] last;          // F + grace
  } context_t;

  typedef struct packed {
    logic             en;
    logic             bcast;
    logic [ONU_W-1:0] onu;
    context_t         data;
  } write_t;

  localparam int unsigned CONTEXT_W = $bits(context_t);

  // STORAGE
  // Writes are registered and land one cycle after the switch stage. The two
  // writes a read cannot see yet are forwarded from pend_q and last_q.
  write_t pend_q;
  write_t last_q;
  write_t write_d;
  logic wipe_d;  // the sweep also clears the broadcast entries
  logic pend_wipe_q;
  context_t bcast_q;
  context_t bcast_read_q;
  logic read_bcast_q;
  logic [CONTEXT_W-1:0] ram_rd_data;

  lve_ram_1r1w #(
      .DEPTH(CFG.onus),
      .WIDTH(CONTEXT_W)
  ) u_context_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (rd_en_i && !rd_bcast_i),
      .rd_addr_i(rd_onu_i),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (pend_q.en && !pend_q.bcast),
      .wr_addr_i(pend_q.onu),
      .wr_data_i(pend_q.data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bcast_q      <= '0;
      bcast_read_q <= '0;
      read_bcast_q <= 1'b0;
      pend_q       <= '0;
      pend_wipe_q  <= 1'b0;
      last_q       <= '0;
    end else begin
      if (rd_en_i) begin
        read_bcast_q <= rd_bcast_i;
        bcast_read_q <= bcast_q;
      end
      if (pend_wipe_q) begin
        bcast_q <= '0;
      end else if (pend_q.en && pend_q.bcast) begin
        bcast_q <= pend_q.data;
      end
      pend_q      <= write_d;
      pend_wipe_q <= wipe_d;
      last_q      <= pend_q;
    end
  end

  // FORWARDING
  context_t stored;
  context_t current;
  logic pend_hit;
  logic last_hit;

  assign pend_hit = pend_q.en && (pend_q.bcast == bcast_i) && (bcast_i || pend_q.onu == onu_i);
  assign last_hit = last_q.en && (last_q.bcast == bcast_i) && (bcast_i || last_q.onu == onu_i);

  always_comb begin
    if (pend_hit) begin
      stored = pend_q.data;
    end else if (last_hit) begin
      stored = last_q.data;
    end else if (read_bcast_q) begin
      stored = bcast_read_q;
    end else begin
      stored = context_t'(ram_rd_data);
    end
  end

  // While keys are cleared every context reads as just reset.
  assign current = clear_i ? '0 : stored;

  // FRAME COMPARES
  logic frag_due;
  logic frag_in_window;
  logic [1:0] count_due;
  logic us_count_in_window;
  logic [1:0] count_past;

  assign frag_due       = fcnt_i >= current.first;
  assign frag_in_window = frag_due && (fcnt_i <= current.last);

  for (genvar d = 0; d < 2; d++) begin : g_count
    assign count_due[d]  = count_valid_i[d] && (count_i[d] >= current.first);
    assign count_past[d] = count_valid_i[d] && (frame_i <= count_i[d]);
  end

  assign us_count_in_window = count_due[DIR_US] && (count_i[DIR_US] <= current.last);

  // TAKES
  logic lazy;
  logic ds_take;
  logic us_take;
  context_t taken;

  assign lazy = load_i || announce_i;

  always_comb begin
    ds_take = current.switch_valid && !current.ds_taken;
    us_take = current.switch_valid && !current.us_taken;
    if (lazy) begin
      ds_take = ds_take && count_due[DIR_DS];
      us_take = us_take && count_due[DIR_US];
    end else begin
      ds_take = ds_take && frag_i && (dir_i == DIR_DS) && frag_due;
      us_take = us_take && frag_i && (dir_i == DIR_US) && frag_due;
    end

    taken = current;
    if (ds_take) begin
      taken.ds_active = current.target;
      taken.ds_taken  = 1'b1;
    end
    if (us_take) begin
      taken.us_active = current.target;
      taken.us_taken  = 1'b1;
    end
  end

  assign ds_active_o  = taken.ds_active;
  assign us_active_o  = taken.us_active;
  assign us_window_o  = taken.switch_valid && taken.us_taken && frag_in_window;
  assign stale_o      = ds_take && !clear_i;
  assign stale_slot_o = current.ds_active;

  // KEY LOAD AND ANNOUNCEMENT CHECKS
  // A poisoned slot counts as loaded for the refusals of a key load, except
  // as the target of a switch that neither direction has taken, where no
  // counter block has been used since its load.
  logic grace_open;
  logic slot_active;
  logic slot_loaded;
  logic slot_fresh;
  logic untaken_target;
  logic announce_ok;

  assign grace_open     = taken.switch_valid && taken.us_taken && us_count_in_window;
  assign slot_active    = (slot_i == taken.ds_active) || (slot_i == taken.us_active);
  assign slot_loaded    = slot_valid_i[slot_i] || slot_poisoned_i[slot_i];
  assign slot_fresh     = slot_fresh_i[slot_i] && !(ds_take && slot_i == current.ds_active);
  assign untaken_target = !taken.ds_taken && !taken.us_taken;

  always_comb begin
    result_o = RES_OK;
    if (clear_i) begin
      result_o = RES_ZEROIZING;
    end else if (load_i) begin
      if (slot_loaded && slot_active) begin
        result_o = RES_KEY_IN_USE;
      end else if (taken.switch_valid && taken.target == slot_i
                   && !(taken.ds_taken && taken.us_taken)
                   && !(slot_poisoned_i[slot_i] && untaken_target)) begin
        result_o = RES_KEY_PENDING;
      end else if (grace_open && slot_i != taken.us_active) begin
        result_o = RES_KEY_GRACE;
      end
    end else if (count_past != '0) begin
      result_o = RES_SW_PAST;
    end else if (taken.switch_valid && (taken.ds_taken != taken.us_taken)) begin
      result_o = RES_SW_HALF;
    end else if (grace_open) begin
      result_o = RES_SW_GRACE;
    end else if (slot_active) begin
      result_o = RES_SW_ACTIVE;
    end else if (!slot_valid_i[slot_i]) begin
      result_o = RES_SW_EMPTY;
    end else if (!slot_fresh) begin
      result_o = RES_SW_STALE;
    end
  end

  assign load_ok_o = load_i && (result_o == RES_OK);
  assign announce_ok = announce_i && (result_o == RES_OK);

  // WRITE BACK
  assign wipe_d = sweep_i && (sweep_row_i == '0);

  always_comb begin
    write_d       = '0;
    write_d.bcast = bcast_i;
    write_d.onu   = onu_i;
    write_d.data  = taken;
    if (announce_ok) begin
      write_d.data.switch_valid = 1'b1;
      write_d.data.target       = slot_i;
      write_d.data.first        = frame_i;
      write_d.data.last         = end_i;
      write_d.data.ds_taken     = 1'b0;
      write_d.data.us_taken     = 1'b0;
    end
    write_d.en = !clear_i && (ds_take || us_take || announce_ok);
    if (sweep_i) begin
      write_d     = '0;
      write_d.en  = 1'b1;
      write_d.onu = sweep_row_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  one_user_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({frag_i, load_i, announce_i}));

  sweep_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sweep_i |-> !(frag_i || load_i || announce_i) || clear_i);

  taken_needs_record_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (frag_i || lazy) && !clear_i |-> current.switch_valid || !(current.ds_taken || current.us_taken));

  target_not_active_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    announce_ok |-> slot_i != taken.ds_active && slot_i != taken.us_active);

  poisoned_not_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    frag_i || load_i || announce_i |-> (slot_poisoned_i & slot_valid_i) == '0);

  poisoned_target_loaded_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    load_ok_o && slot_poisoned_i[slot_i] && taken.switch_valid && taken.target == slot_i);

  poisoned_in_use_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    load_i && result_o == RES_KEY_IN_USE && slot_poisoned_i[slot_i]);
`endif

endmodule
