// Key store ECC settings, error injection and per-port ECC counts of the register block.
module lve_apb_ecc
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = LVE_CFG_DEFAULT,
    localparam int unsigned PORT_SEL_W = 3
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic            [          11:0] paddr_i,
    input  logic            [          31:0] pwdata_i,
    input  logic                             write_ok_i,        // a write that takes effect
    output logic                             hit_o,
    output logic                             writable_o,
    output logic            [          31:0] read_data_o,
    output lve_scrub_cfg_t                   scrub_cfg_o,
    output lve_ecc_inject_t                  inject_o          [CFG.ports],
    input  logic            [ CFG.ports-1:0] inject_done_i,
    input  logic            [ CFG.ports-1:0] disarm_i,          // at a CMD write
    output logic                             inject_write_o,
    output logic                             inject_session_o,
    output logic            [ CFG.ports-1:0] inject_armed_o,
    output logic            [           1:0] inject_flip_o,
    output logic            [ ECC_POS_W-1:0] inject_pos_b_o,
    output logic            [ ECC_POS_W-1:0] inject_pos_a_o,
    input  logic            [ CFG.ports-1:0] ecc_valid_i,
    input  lve_ecc_ev_t                      ecc_i             [CFG.ports],
    input  logic            [ CFG.ports-1:0] scrub_pass_i,
    output logic                             corrected_o,       // a counted corrected read
    output logic                             poisoned_o         // a counted poisoning
);

  // ADDRESS MAP
  localparam logic [11:0] ADDR_ECC_CTRL = 12'h0C0;
  localparam logic [11:0] ADDR_ECC_INJECT = 12'h0C4;
  localparam logic [11:0] ADDR_ECC_BASE = 12'h100;

  localparam int unsigned ECC_STRIDE = 16;
  localparam int unsigned INJECT_PORT_LO = 24;
  localparam int unsigned INJECT_SESSION = 28;
  localparam int unsigned SCRUB_INTERVAL_LO = 16;
  localparam logic [ECC_COUNT_W-1:0] COUNT_MAX = '1;

  // STATE
  logic scrub_enable_q;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval_q;
  logic [ECC_POS_W-1:0] inject_pos_a_q;
  logic [ECC_POS_W-1:0] inject_pos_b_q;
  logic [1:0] inject_flip_q;
  logic [PORT_SEL_W-1:0] inject_port_q;
  logic inject_session_q;  // arms a session-key load instead of a key load
  logic [CFG.ports-1:0] inject_armed_q;  // one-hot, a present port only
  logic [CFG.ports-1:0][ECC_COUNT_W-1:0] corrected_q;
  logic [CFG.ports-1:0][ECC_COUNT_W-1:0] uncorrectable_q;
  lve_ecc_ev_t last_q[CFG.ports];
  logic [CFG.ports-1:0] last_recorded_q;
  logic [CFG.ports-1:0][ECC_COUNT_W-1:0] passes_q;

  // DECODE
  logic ctrl_hit;
  logic inject_hit;
  logic port_hit;
  logic [31:0] port_words[MAX_PORTS][ECC_STRIDE/4];
  logic [31:0] port_word_q;

  assign ctrl_hit   = (paddr_i == ADDR_ECC_CTRL);
  assign inject_hit = (paddr_i == ADDR_ECC_INJECT);
  assign port_hit   = (paddr_i[11:7] == ADDR_ECC_BASE[11:7]) && (paddr_i[1:0] == 2'd0);

  // Words of absent ports stay zero, so the selection is a plain mux on the address bits.
  always_comb begin
    for (int port = 0; port < int'(MAX_PORTS); port++) begin
      for (int word = 0; word < int'(ECC_STRIDE / 4); word++) begin
        port_words[port][word] = '0;
      end
    end
    for (int port = 0; port < int'(CFG.ports); port++) begin
      port_words[port][0] = corrected_q[port];
      port_words[port][1] = uncorrectable_q[port];
      port_words[port][2] = {
        last_recorded_q[port],
        16'd0,
        last_q[port].src,
        last_q[port].uncorrectable,
        1'b0,
        last_q[port].halves,
        last_q[port].row
      };
      port_words[port][3] = passes_q[port];
    end
  end

  // The per-port word is selected from PADDR a cycle early and registered, which keeps these 32
  // words off the path to PRDATA. PADDR holds from the setup phase, so a read returns the word
  // as it was in the setup phase.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_word_q <= '0;
    end else begin
      port_word_q <= port_words[paddr_i[6:4]][paddr_i[3:2]];
    end
  end

  always_comb begin
    read_data_o = '0;
    writable_o  = 1'b0;
    if (ctrl_hit) begin
      read_data_o = {scrub_interval_q, 15'd0, scrub_enable_q};
      writable_o  = 1'b1;
    end else if (inject_hit) begin
      read_data_o = {
        inject_armed_q != '0,
        2'd0,
        inject_session_q,
        1'b0,
        inject_port_q,
        6'd0,
        inject_flip_q,
        inject_pos_b_q,
        inject_pos_a_q
      };
      writable_o = 1'b1;
    end else if (port_hit) begin
      read_data_o = port_word_q;
    end
  end

  assign hit_o = ctrl_hit || inject_hit || port_hit;

  // SETTINGS
  logic ctrl_write;
  logic inject_write;
  logic [CFG.ports-1:0] inject_arm;

  assign ctrl_write   = write_ok_i && ctrl_hit;
  assign inject_write = write_ok_i && inject_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_enable_q   <= 1'b1;
      scrub_interval_q <= SCRUB_INTERVAL_W'(SCRUB_INTERVAL_RESET);
    end else if (ctrl_write) begin
      scrub_enable_q   <= pwdata_i[0];
      scrub_interval_q <= pwdata_i[SCRUB_INTERVAL_LO+:SCRUB_INTERVAL_W];
    end
  end

  assign scrub_cfg_o = '{enable: scrub_enable_q, interval: scrub_interval_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_pos_a_q   <= '0;
      inject_pos_b_q   <= '0;
      inject_flip_q    <= '0;
      inject_port_q    <= '0;
      inject_session_q <= 1'b0;
    end else if (inject_write) begin
      inject_pos_a_q   <= pwdata_i[ECC_POS_W-1:0];
      inject_pos_b_q   <= pwdata_i[2*ECC_POS_W-1:ECC_POS_W];
      inject_flip_q    <= pwdata_i[2*ECC_POS_W+:2];
      inject_port_q    <= pwdata_i[INJECT_PORT_LO+:PORT_SEL_W];
      inject_session_q <= pwdata_i[INJECT_SESSION];
    end
  end

  // A port field at or above CFG.ports shifts the bit out, so the write arms nothing.
  assign inject_arm = pwdata_i[31] ? (CFG.ports'(1) << pwdata_i[INJECT_PORT_LO+:PORT_SEL_W]) : '0;

  // A write in the cycle of a port's done keeps the written setting, because the load behind
  // that done was judged against the setting before it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_armed_q <= '0;
    end else if (inject_write) begin
      inject_armed_q <= inject_arm;
    end else begin
      inject_armed_q <= inject_armed_q & ~inject_done_i & ~disarm_i;
    end
  end

  always_comb begin
    for (int port = 0; port < int'(CFG.ports); port++) begin
      inject_o[port] = '{
          armed: inject_armed_q[port] && !inject_session_q,
          flip: inject_flip_q,
          pos_b: inject_pos_b_q,
          pos_a: inject_pos_a_q
      };
    end
  end

  assign inject_write_o   = inject_write;
  assign inject_session_o = inject_session_q;
  assign inject_armed_o   = inject_armed_q;
  assign inject_flip_o    = inject_flip_q;
  assign inject_pos_b_o   = inject_pos_b_q;
  assign inject_pos_a_o   = inject_pos_a_q;

  // ECC COUNTS
  logic [CFG.ports-1:0] event_valid_q;
  lve_ecc_ev_t event_q[CFG.ports];
  logic [CFG.ports-1:0] pass_q;
  logic [CFG.ports-1:0] event_poisoned;

  // Events and passes are registered on entry, because the port control units sit far from
  // the register block and the incrementers behind them take most of a cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= '0;
      pass_q        <= '0;
      for (int port = 0; port < int'(CFG.ports); port++) begin
        event_q[port] <= '0;
      end
    end else begin
      event_valid_q <= ecc_valid_i;
      event_q       <= ecc_i;
      pass_q        <= scrub_pass_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_q     <= '0;
      uncorrectable_q <= '0;
      passes_q        <= '0;
      last_recorded_q <= '0;
      for (int port = 0; port < int'(CFG.ports); port++) begin
        last_q[port] <= '0;
      end
    end else begin
      for (int port = 0; port < int'(CFG.ports); port++) begin
        if (event_valid_q[port]) begin
          last_q[port]          <= event_q[port];
          last_recorded_q[port] <= 1'b1;
          if (event_q[port].uncorrectable) begin
            if (uncorrectable_q[port] != COUNT_MAX) begin
              uncorrectable_q[port] <= uncorrectable_q[port] + 1'b1;
            end
          end else if (corrected_q[port] != COUNT_MAX) begin
            corrected_q[port] <= corrected_q[port] + 1'b1;
          end
        end
        if (pass_q[port]) begin
          passes_q[port] <= passes_q[port] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < int'(CFG.ports); port++) begin
      event_poisoned[port] = event_q[port].uncorrectable;
    end
  end

  assign corrected_o = (event_valid_q & ~event_poisoned) != '0;
  assign poisoned_o  = (event_valid_q & event_poisoned) != '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  inject_one_port_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(inject_armed_q));

  hit_one_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {ctrl_hit, inject_hit, port_hit}
  ));

  for (genvar port = 0; port < CFG.ports; port++) begin : g_ecc_checks
    inject_done_disarms_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      inject_done_i[port] && !inject_write |=> !inject_armed_q[port]);

    disarm_clears_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      disarm_i[port] && !inject_write |=> !inject_armed_q[port]);

    inject_only_named_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      inject_armed_q[port] |-> inject_port_q == PORT_SEL_W'(port));

    ecc_event_sane_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ecc_valid_i[port] |-> (32'(ecc_i[port].row) < ECC_ROWS) && (ecc_i[port].halves != '0)
        && (32'(ecc_i[port].src) <= 32'(ECC_SRC_REPAIR)));

    corrected_step_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_q[port] && !event_q[port].uncorrectable && (corrected_q[port] != COUNT_MAX)
      |=> corrected_q[port] == $past(
        corrected_q[port]
    ) + 1'b1);

    uncorrectable_step_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_valid_q[port] && event_q[port].uncorrectable && (uncorrectable_q[port] != COUNT_MAX)
      |=> uncorrectable_q[port] == $past(
        uncorrectable_q[port]
    ) + 1'b1);

    corrected_saturates_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      corrected_q[port] == COUNT_MAX |=> corrected_q[port] == COUNT_MAX);

    uncorrectable_saturates_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      uncorrectable_q[port] == COUNT_MAX |=> uncorrectable_q[port] == COUNT_MAX);

    counts_hold_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !event_valid_q[port] |=> $stable(
        corrected_q[port]
    ) && $stable(
        uncorrectable_q[port]
    ));

    passes_step_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pass_q[port] |=> passes_q[port] == $past(
        passes_q[port]
    ) + 1'b1);

    passes_hold_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !pass_q[port] |=> $stable(
        passes_q[port]
    ));
  end
`endif

endmodule
