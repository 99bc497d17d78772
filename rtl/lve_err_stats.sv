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
  localparam int unsigned LANE_BYTE_W = LEN_W + 1;
  localparam int unsigned NONE_BYTE_W = LEN_W + 2;

  // EVENTS TO LANES
  logic [NUM_CLASSES-1:1] frag_sel_d     [NPD] [LANES];
  logic [NUM_CLASSES-1:1] byte_sel_d     [NPD] [LANES];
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

      frag_sel_d[pd][0] = (frag_inc_d[pd][0] != '0) ? intake_class : '0;
      byte_sel_d[pd][0] = (byte_inc_d[pd][0] != '0) ? intake_class : '0;
      frag_sel_d[pd][1] = (frag_inc_d[pd][1] != '0) ? combine_class : '0;
      byte_sel_d[pd][1] = (byte_inc_d[pd][1] != '0) ? combine_class : '0;

      for (int lane = 0; lane < LANES; lane++) begin
        counted_d = counted_d | frag_sel_d[pd][lane] | byte_sel_d[pd][lane];
      end
    end
  end

  // The increments are registered so that each counter stage holds one
  // counter read, a single 48-bit add and the write select.
  logic [NUM_CLASSES-1:1] frag_sel_q     [NPD] [LANES];
  logic [NUM_CLASSES-1:1] byte_sel_q     [NPD] [LANES];
  logic [ FRAG_INC_W-1:0] frag_inc_q     [NPD] [LANES];
  logic [LANE_BYTE_W-1:0] byte_inc_q     [NPD] [LANES];
  logic [ FRAG_INC_W-1:0] none_frag_inc_q[NPD];
  logic [NONE_BYTE_W-1:0] none_byte_inc_q[NPD];
  logic [        NPD-1:0] none_frag_en_q;
  logic [        NPD-1:0] none_byte_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int pd = 0; pd < NPD; pd++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          frag_sel_q[pd][lane] <= '0;
          byte_sel_q[pd][lane] <= '0;
          frag_inc_q[pd][lane] <= '0;
          byte_inc_q[pd][lane] <= '0;
        end
        none_frag_inc_q[pd] <= '0;
        none_byte_inc_q[pd] <= '0;
      end
      none_frag_en_q <= '0;
      none_byte_en_q <= '0;
      counted_o <= '0;
    end else begin
      frag_sel_q <= frag_sel_d;
      byte_sel_q <= byte_sel_d;
      frag_inc_q <= frag_inc_d;
      byte_inc_q <= byte_inc_d;
      none_frag_inc_q <= none_frag_inc_d;
      none_byte_inc_q <= none_byte_inc_d;
      for (int pd = 0; pd < NPD; pd++) begin
        none_frag_en_q[pd] <= none_frag_inc_d[pd] != '0;
        none_byte_en_q[pd] <= none_byte_inc_d[pd] != '0;
      end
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
          frags_now = frags_now | ({STAT_W{frag_sel_q[pd][lane][cls]}} & frags_q[pd][cls]);
          bytes_now = bytes_now | ({STAT_W{byte_sel_q[pd][lane][cls]}} & bytes_q[pd][cls]);
        end
        frag_sum[pd][lane] = frags_now + STAT_W'(frag_inc_q[pd][lane]);
        byte_sum[pd][lane] = bytes_now + STAT_W'(byte_inc_q[pd][lane]);
      end
      none_frag_sum[pd] = frags_q[pd][ERR_NONE] + STAT_W'(none_frag_inc_q[pd]);
      none_byte_sum[pd] = bytes_q[pd][ERR_NONE] + STAT_W'(none_byte_inc_q[pd]);
    end
  end

  // Lanes 0 and 1 never select the same class, so at most one writes a counter.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int pd = 0; pd < NPD; pd++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          frags_q[pd][cls] <= '0;
          bytes_q[pd][cls] <= '0;
        end
      end
    end else begin
      for (int pd = 0; pd < NPD; pd++) begin
        if (none_frag_en_q[pd]) begin
          frags_q[pd][ERR_NONE] <= none_frag_sum[pd];
        end
        if (none_byte_en_q[pd]) begin
          bytes_q[pd][ERR_NONE] <= none_byte_sum[pd];
        end
        for (int cls = 1; cls < NUM_CLASSES; cls++) begin
          if (frag_sel_q[pd][0][cls] || frag_sel_q[pd][1][cls]) begin
            frags_q[pd][cls] <= frag_sel_q[pd][0][cls] ? frag_sum[pd][0] : frag_sum[pd][1];
          end
          if (byte_sel_q[pd][0][cls] || byte_sel_q[pd][1][cls]) begin
            bytes_q[pd][cls] <= byte_sel_q[pd][0][cls] ? byte_sum[pd][0] : byte_sum[pd][1];
          end
        end
      end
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_frags_o <= '0;
      snap_bytes_o <= '0;
    end else if (snap_i) begin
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
      frag_sel_onehot_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(frag_sel_q[pd][lane]));

      byte_sel_onehot_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(byte_sel_q[pd][lane]));
    end

    lanes_apart_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((frag_sel_q[pd][0] & frag_sel_q[pd][1]) == '0)
      && ((byte_sel_q[pd][0] & byte_sel_q[pd][1]) == '0));
  end

  snap_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {snap_i, snap_pd_i, snap_cls_i}
  ));
`endif

endmodule
