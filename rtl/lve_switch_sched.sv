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
    output logic tx_active_o,
    output logic rx_active_o,
    output logic rx_window_o,  // the old receive slot is accepted
    output lve_pkg::lve_result_e result_o,
    output logic load_ok_o,
    output logic stale_o,  // the old transmit slot loses its fresh bit
    output logic stale_slot_o,
    // clearing sweep
    input logic sweep_i,
    input logic [ONU_W-1:0] sweep_row_i
);

  import lve_pkg::*;

  localparam lve_dir_e TX = tx_dir(CFG.role);
  localparam lve_dir_e RX = rx_dir(CFG.role);
  localparam int unsigned ADDR_W = (CFG.onus > 1) ? $clog2(CFG.onus) : 1;

  // Active slots and taken bits are indexed by line direction, DS in bit 0.
  typedef struct packed {
    logic [1:0]        active;
    logic              switch_valid;
    logic              target;
    logic [1:0]        taken;
    logic [FCNT_W-1:0] first;         // switch frame F
    logic [FCNT_W-1:0] last;          // F + grace
  } context_t;

  typedef struct packed {
    logic             en;
    logic             bcast;
    logic [ONU_W-1:0] onu;
    context_t         data;
  } write_t;

  localparam int unsigned CONTEXT_ROW_W = $bits(context_t);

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
  logic [CONTEXT_ROW_W-1:0] ram_rd_data;

  lve_ram_1r1w #(
      .DEPTH(CFG.onus),
      .WIDTH(CONTEXT_ROW_W)
  ) u_context_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (rd_en_i && !rd_bcast_i),
      .rd_addr_i(ADDR_W'(rd_onu_i)),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (pend_q.en && !pend_q.bcast),
      .wr_addr_i(ADDR_W'(pend_q.onu)),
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
  // Each compare is made on every forwarding source and the result selected after, so that the
  // forwarding select and its fan-out are not in front of the 48-bit compares. A clear reads as a
  // context of zeros.
  localparam int unsigned SOURCES = 4;  // pend_q, last_q, broadcast, RAM

  context_t               source     [SOURCES];
  logic     [SOURCES-1:0] pick;
  logic     [SOURCES-1:0] fcnt_due;
  logic     [SOURCES-1:0] fcnt_before_end;
  logic     [SOURCES-1:0] count_reached   [2];
  logic     [SOURCES-1:0] rx_count_before_end;

  assign source[0] = pend_q.data;
  assign source[1] = last_q.data;
  assign source[2] = bcast_read_q;
  assign source[3] = context_t'(ram_rd_data);

  assign pick[0] = pend_hit;
  assign pick[1] = !pend_hit && last_hit;
  assign pick[2] = !pend_hit && !last_hit && read_bcast_q;
  assign pick[3] = !pend_hit && !last_hit && !read_bcast_q;

  for (genvar index = 0; index < SOURCES; index++) begin : g_source
    assign fcnt_due[index]            = fcnt_i >= source[index].first;
    assign fcnt_before_end[index]     = fcnt_i <= source[index].last;
    assign count_reached[0][index]    = count_i[0] >= source[index].first;
    assign count_reached[1][index]    = count_i[1] >= source[index].first;
    assign rx_count_before_end[index] = count_i[RX] <= source[index].last;
  end

  logic frag_due;
  logic frag_in_window;
  logic [1:0] count_due;
  logic rx_count_in_window;
  logic [1:0] count_past;

  assign frag_due       = clear_i || (pick & fcnt_due) != '0;
  assign frag_in_window = frag_due && (clear_i ? fcnt_i == '0 : (pick & fcnt_before_end) != '0);

  for (genvar d = 0; d < 2; d++) begin : g_count
    assign count_due[d]  = count_valid_i[d] && (clear_i || (pick & count_reached[d]) != '0);
    assign count_past[d] = count_valid_i[d] && (frame_i <= count_i[d]);
  end

  assign rx_count_in_window = count_due[RX] &&
      (clear_i ? count_i[RX] == '0 : (pick & rx_count_before_end) != '0);

  // TAKES
  logic lazy;
  logic [1:0] take;
  context_t taken;

  assign lazy = load_i || announce_i;

  always_comb begin
    taken = current;
    for (int d = 0; d < 2; d++) begin
      take[d] = current.switch_valid && !current.taken[d];
      if (lazy) begin
        take[d] = take[d] && count_due[d];
      end else begin
        take[d] = take[d] && frag_i && (dir_i == lve_dir_e'(d)) && frag_due;
      end
      if (take[d]) begin
        taken.active[d] = current.target;
        taken.taken[d]  = 1'b1;
      end
    end
  end

  assign tx_active_o  = taken.active[TX];
  assign rx_active_o  = taken.active[RX];
  assign rx_window_o  = taken.switch_valid && taken.taken[RX] && frag_in_window;
  assign stale_o      = take[TX] && !clear_i;
  assign stale_slot_o = current.active[TX];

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

  assign grace_open     = taken.switch_valid && taken.taken[RX] && rx_count_in_window;
  assign slot_active    = (slot_i == taken.active[DIR_DS]) || (slot_i == taken.active[DIR_US]);
  assign slot_loaded    = slot_valid_i[slot_i] || slot_poisoned_i[slot_i];
  assign slot_fresh     = slot_fresh_i[slot_i] && !(take[TX] && slot_i == current.active[TX]);
  assign untaken_target = taken.taken == '0;

  always_comb begin
    result_o = RES_OK;
    if (clear_i) begin
      result_o = RES_ZEROIZING;
    end else if (load_i) begin
      if (slot_loaded && slot_active) begin
        result_o = RES_KEY_IN_USE;
      end else if (taken.switch_valid && taken.target == slot_i
                   && taken.taken != 2'b11
                   && !(slot_poisoned_i[slot_i] && untaken_target)) begin
        result_o = RES_KEY_PENDING;
      end else if (grace_open && slot_i != taken.active[RX]) begin
        result_o = RES_KEY_GRACE;
      end
    end else if (count_past != '0) begin
      result_o = RES_SW_PAST;
    end else if (taken.switch_valid && (taken.taken[DIR_DS] != taken.taken[DIR_US])) begin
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
      write_d.data.taken        = '0;
    end
    write_d.en = !clear_i && (take != '0 || announce_ok);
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
    (frag_i || lazy) && !clear_i |-> current.switch_valid || current.taken == '0);

  target_not_active_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    announce_ok |-> slot_i != taken.active[DIR_DS] && slot_i != taken.active[DIR_US]);

  poisoned_not_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    frag_i || load_i || announce_i |-> (slot_poisoned_i & slot_valid_i) == '0);

  poisoned_target_loaded_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    load_ok_o && slot_poisoned_i[slot_i] && taken.switch_valid && taken.target == slot_i);

  poisoned_in_use_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    load_i && result_o == RES_KEY_IN_USE && slot_poisoned_i[slot_i]);

  // Roles
  onu_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_en_i && !rd_bcast_i |-> 32'(rd_onu_i) < CFG.onus)
    and (sweep_i |-> 32'(sweep_row_i) < CFG.onus));

  stale_by_transmit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stale_o |-> current.switch_valid && !current.taken[TX] && taken.taken[TX]);

  window_by_receive_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rx_window_o |-> taken.taken[RX] && fcnt_i >= taken.first && fcnt_i <= taken.last);

  grace_refusal_by_receive_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_o inside {RES_KEY_GRACE, RES_SW_GRACE} |-> taken.taken[RX] && count_valid_i[RX]
      && count_i[RX] >= taken.first && count_i[RX] <= taken.last);

  // An unused source may hold x in four-state simulation, so the check waits for a known context.
  compares_as_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (frag_i || lazy) && !$isunknown({current, fcnt_i, count_i[RX]}) |->
      frag_due == (fcnt_i >= current.first)
      && frag_in_window == (frag_due && fcnt_i <= current.last)
      && rx_count_in_window == (count_due[RX] && count_i[RX] <= current.last));

  transmit_lazy_take_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lazy && stale_o);
`endif

endmodule
