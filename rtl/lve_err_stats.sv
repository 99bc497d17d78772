// Fragment and byte counters per port-direction and error class.
module lve_err_stats
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = LVE_CFG_DEFAULT,
    localparam int unsigned NPD = 2 * CFG.ports,
    localparam int unsigned CLS_W = $bits(lve_err_e)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic         [        NPD-1:0] intake_valid_i,
    input  lve_stat_ev_t                   intake_ev_i    [NPD],
    input  logic         [        NPD-1:0] combine_valid_i,
    input  lve_stat_ev_t                   combine_ev_i   [NPD],
    input  logic                           snap_i,
    input  lve_pd_t                        snap_pd_i,
    input  logic         [      CLS_W-1:0] snap_cls_i,
    output logic         [     STAT_W-1:0] snap_frags_o,
    output logic         [     STAT_W-1:0] snap_bytes_o,
    output logic         [NUM_CLASSES-1:1] counted_o
);

  // Each port-direction updates at most three classes a cycle: class none,
  // the class of the intake event and the class of the combine event. Lane 0
  // takes the intake event's error class, with the combine event added when
  // both have that class, and lane 1 the combine event's error class
  // otherwise. Class none has its own adders.
  localparam int unsigned LANES = 2;
  localparam int unsigned FRAG_INC_W = 2;
  localparam int unsigned LANE_BYTE_W = FRAG_BYTES_W + 1;
  localparam int unsigned NONE_BYTE_W = FRAG_BYTES_W + 2;

  // EVENTS TO LANES
  logic [NUM_CLASSES-1:1] sel_d          [NPD] [LANES];
  logic [ FRAG_INC_W-1:0] frag_inc_d     [NPD] [LANES];
  logic [LANE_BYTE_W-1:0] byte_inc_d     [NPD] [LANES];
  logic [ FRAG_INC_W-1:0] none_frag_inc_d[NPD];
  logic [NONE_BYTE_W-1:0] none_byte_inc_d[NPD];
  logic [NUM_CLASSES-1:1] counted_d;

  always_comb begin
    counted_d = '0;
    for (int pd = 0; pd < NPD; pd++) begin
      logic intake_none;
      logic combine_none;
      logic intake_error;
      logic combine_error;
      logic shared;
      logic [NUM_CLASSES-1:1] intake_class;
      logic [NUM_CLASSES-1:1] combine_class;

      intake_none = intake_valid_i[pd] && (intake_ev_i[pd].cls == ERR_NONE);
      combine_none = combine_valid_i[pd] && (combine_ev_i[pd].cls == ERR_NONE);
      intake_error = intake_valid_i[pd] && !intake_none;
      combine_error = combine_valid_i[pd] && !combine_none;
      shared = intake_error && combine_error && (intake_ev_i[pd].cls == combine_ev_i[pd].cls);

      intake_class = '0;
      combine_class = '0;
      for (int cls = 1; cls < NUM_CLASSES; cls++) begin
        intake_class[cls]  = intake_error && (intake_ev_i[pd].cls == lve_err_e'(cls));
        combine_class[cls] = combine_error && !shared && (combine_ev_i[pd].cls == lve_err_e'(cls));
      end

      // Class none
      none_frag_inc_d[pd] = FRAG_INC_W'(intake_none && intake_ev_i[pd].frag)
                          + FRAG_INC_W'(combine_none && combine_ev_i[pd].frag);
      none_byte_inc_d[pd] = '0;
      if (intake_valid_i[pd]) begin
        none_byte_inc_d[pd] = none_byte_inc_d[pd] + NONE_BYTE_W'(intake_ev_i[pd].sent_bytes);
      end
      if (combine_valid_i[pd]) begin
        none_byte_inc_d[pd] = none_byte_inc_d[pd] + NONE_BYTE_W'(combine_ev_i[pd].sent_bytes);
      end
      if (intake_none) begin
        none_byte_inc_d[pd] = none_byte_inc_d[pd] + NONE_BYTE_W'(intake_ev_i[pd].drop_bytes);
      end
      if (combine_none) begin
        none_byte_inc_d[pd] = none_byte_inc_d[pd] + NONE_BYTE_W'(combine_ev_i[pd].drop_bytes);
      end

      // Error classes
      frag_inc_d[pd][0] = FRAG_INC_W'(intake_error && intake_ev_i[pd].frag)
                        + FRAG_INC_W'(shared && combine_ev_i[pd].frag);
      byte_inc_d[pd][0] = LANE_BYTE_W'(intake_error ? intake_ev_i[pd].drop_bytes : '0)
                        + LANE_BYTE_W'(shared ? combine_ev_i[pd].drop_bytes : '0);
      frag_inc_d[pd][1] = FRAG_INC_W'(combine_error && !shared && combine_ev_i[pd].frag);
      byte_inc_d[pd][1] = LANE_BYTE_W'(combine_error && !shared ? combine_ev_i[pd].drop_bytes : '0);

      // Both counters of a class share a clock gate, so one select opens
      // the pair, and the counter with a zero increment rewrites its value.
      sel_d[pd][0] = ((frag_inc_d[pd][0] != '0) || (byte_inc_d[pd][0] != '0)) ? intake_class : '0;
      sel_d[pd][1] = ((frag_inc_d[pd][1] != '0) || (byte_inc_d[pd][1] != '0)) ? combine_class : '0;

      for (int lane = 0; lane < LANES; lane++) begin
        counted_d = counted_d | sel_d[pd][lane];
      end
    end
  end

  // The increments are registered so that each counter stage holds one
  // counter read, a single 48-bit add and the write select.
  logic [NUM_CLASSES-1:1] sel_q          [NPD] [LANES];
  logic [ FRAG_INC_W-1:0] frag_inc_q     [NPD] [LANES];
  logic [LANE_BYTE_W-1:0] byte_inc_q     [NPD] [LANES];
  logic [ FRAG_INC_W-1:0] none_frag_inc_q[NPD];
  logic [NONE_BYTE_W-1:0] none_byte_inc_q[NPD];
  logic [        NPD-1:0] none_en_q;
  logic                   gates_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int pd = 0; pd < NPD; pd++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          sel_q[pd][lane] <= '0;
          frag_inc_q[pd][lane] <= '0;
          byte_inc_q[pd][lane] <= '0;
        end
        none_frag_inc_q[pd] <= '0;
        none_byte_inc_q[pd] <= '0;
      end
      none_en_q <= '0;
      gates_open_q <= 1'b1;
      counted_o <= '0;
    end else begin
      sel_q <= sel_d;
      frag_inc_q <= frag_inc_d;
      byte_inc_q <= byte_inc_d;
      none_frag_inc_q <= none_frag_inc_d;
      none_byte_inc_q <= none_byte_inc_d;
      for (int pd = 0; pd < NPD; pd++) begin
        none_en_q[pd] <= (none_frag_inc_d[pd] != '0) || (none_byte_inc_d[pd] != '0);
      end
      gates_open_q <= 1'b0;
      counted_o <= counted_d;
    end
  end

  // COUNTERS
  logic [STAT_W-1:0] frags_q[NPD][NUM_CLASSES];
  logic [STAT_W-1:0] bytes_q[NPD][NUM_CLASSES];
  logic [STAT_W-1:0] frag_sum[NPD][LANES];
  logic [STAT_W-1:0] byte_sum[NPD][LANES];
  logic [STAT_W-1:0] none_frag_sum[NPD];
  logic [STAT_W-1:0] none_byte_sum[NPD];

  // The selects are one-hot, so the counter read is an AND-OR tree.
  always_comb begin
    for (int pd = 0; pd < NPD; pd++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [STAT_W-1:0] frags_now;
        logic [STAT_W-1:0] bytes_now;

        frags_now = '0;
        bytes_now = '0;
        for (int cls = 1; cls < NUM_CLASSES; cls++) begin
          frags_now = frags_now | ({STAT_W{sel_q[pd][lane][cls]}} & frags_q[pd][cls]);
          bytes_now = bytes_now | ({STAT_W{sel_q[pd][lane][cls]}} & bytes_q[pd][cls]);
        end
        frag_sum[pd][lane] = frags_now + STAT_W'(frag_inc_q[pd][lane]);
        byte_sum[pd][lane] = bytes_now + STAT_W'(byte_inc_q[pd][lane]);
      end
      none_frag_sum[pd] = frags_q[pd][ERR_NONE] + STAT_W'(none_frag_inc_q[pd]);
      none_byte_sum[pd] = bytes_q[pd][ERR_NONE] + STAT_W'(none_byte_inc_q[pd]);
    end
  end

  // Each pair of counters runs on a clock that its select opens, so a counter
  // that no lane selects holds without a multiplexer. Lanes 0 and 1 never
  // select the same class, so at most one writes a counter.
  //
  // The gates are also open in reset and in the first cycle after it, so that
  // the counters clear in a simulator that sees no falling edge of a reset
  // that starts low. The lanes leave reset empty, so that extra edge writes
  // zero.
  for (genvar pd = 0; pd < NPD; pd++) begin : g_port_dir
    for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
      logic              counter_en;
      logic              counter_clk;
      logic [STAT_W-1:0] frags_next;
      logic [STAT_W-1:0] bytes_next;
      logic [STAT_W-1:0] frag_count_q;
      logic [STAT_W-1:0] byte_count_q;

      if (cls == int'(ERR_NONE)) begin : g_none
        assign counter_en = none_en_q[pd] || gates_open_q;
        assign frags_next = none_frag_sum[pd];
        assign bytes_next = none_byte_sum[pd];
      end else begin : g_error
        assign counter_en = sel_q[pd][0][cls] || sel_q[pd][1][cls] || gates_open_q;
        assign frags_next = sel_q[pd][0][cls] ? frag_sum[pd][0] : frag_sum[pd][1];
        assign bytes_next = sel_q[pd][0][cls] ? byte_sum[pd][0] : byte_sum[pd][1];
      end

      lve_clock_gate u_gate (
          .clk_i    (clk_i),
          .en_i     (counter_en),
          .test_en_i(1'b0),
          .clk_o    (counter_clk)
      );

      always_ff @(posedge counter_clk or negedge rst_ni) begin
        if (!rst_ni) begin
          frag_count_q <= '0;
          byte_count_q <= '0;
        end else begin
          frag_count_q <= frags_next;
          byte_count_q <= bytes_next;
        end
      end

      assign frags_q[pd][cls] = frag_count_q;
      assign bytes_q[pd][cls] = byte_count_q;
    end
  end

  // SNAPSHOT
  // Both counters are copied from the registers in one cycle, so a same-cycle
  // update lands after the copy.
  // The select is one-hot, so the copy is an AND-OR tree rather than a priority chain.
  // A selection outside the configured port-directions or classes copies zero.
  logic [STAT_W-1:0] snap_frags;
  logic [STAT_W-1:0] snap_bytes;

  always_comb begin
    snap_frags = '0;
    snap_bytes = '0;
    for (int pd = 0; pd < NPD; pd++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if ((snap_pd_i == PD_W'(pd)) && (snap_cls_i == CLS_W'(cls))) begin
          snap_frags = snap_frags | frags_q[pd][cls];
          snap_bytes = snap_bytes | bytes_q[pd][cls];
        end
      end
    end
  end

  logic snap_clk;

  lve_clock_gate u_snap_gate (
      .clk_i    (clk_i),
      .en_i     (snap_i || gates_open_q),
      .test_en_i(1'b0),
      .clk_o    (snap_clk)
  );

  always_ff @(posedge snap_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_frags_o <= '0;
      snap_bytes_o <= '0;
    end else begin
      snap_frags_o <= snap_frags;
      snap_bytes_o <= snap_bytes;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar pd = 0; pd < NPD; pd++) begin : g_event_checks
    intake_class_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      intake_valid_i[pd] |-> 32'(intake_ev_i[pd].cls) < NUM_CLASSES);

    combine_class_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      combine_valid_i[pd] |-> 32'(combine_ev_i[pd].cls) < NUM_CLASSES);

    intake_known_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) intake_valid_i[pd] |-> !$isunknown(
        intake_ev_i[pd]
    ));

    combine_known_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) combine_valid_i[pd] |-> !$isunknown(
        combine_ev_i[pd]
    ));

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_checks
      sel_onehot_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sel_q[pd][lane]));
    end

    lanes_apart_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (sel_q[pd][0] & sel_q[pd][1]) == '0);
  end

  snap_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {snap_i, snap_pd_i, snap_cls_i}
  ));
`endif

endmodule
