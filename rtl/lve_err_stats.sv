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

  // Class none can take the sent and dropped bytes of both events at once.
  localparam int unsigned BYTE_INC_W = LEN_W + 2;
  localparam int unsigned FRAG_INC_W = 2;

  // INCREMENTS PER CLASS
  logic [ FRAG_INC_W-1:0] frag_inc_d[NPD][NUM_CLASSES];
  logic [ BYTE_INC_W-1:0] byte_inc_d[NPD][NUM_CLASSES];
  logic [ FRAG_INC_W-1:0] frag_inc_q[NPD][NUM_CLASSES];
  logic [ BYTE_INC_W-1:0] byte_inc_q[NPD][NUM_CLASSES];
  logic [NUM_CLASSES-1:1] counted_d;

  always_comb begin
    for (int pd = 0; pd < NPD; pd++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        logic intake_hit;
        logic combine_hit;
        logic [BYTE_INC_W-1:0] sent;
        logic [BYTE_INC_W-1:0] dropped;

        intake_hit = intake_valid_i[pd] && (intake_ev_i[pd].cls == lve_err_e'(cls));
        combine_hit = combine_valid_i[pd] && (combine_ev_i[pd].cls == lve_err_e'(cls));

        sent = '0;
        if (cls == int'(ERR_NONE)) begin
          if (intake_valid_i[pd]) begin
            sent = sent + BYTE_INC_W'(intake_ev_i[pd].sent_bytes);
          end
          if (combine_valid_i[pd]) begin
            sent = sent + BYTE_INC_W'(combine_ev_i[pd].sent_bytes);
          end
        end

        dropped = '0;
        if (intake_hit) begin
          dropped = dropped + BYTE_INC_W'(intake_ev_i[pd].drop_bytes);
        end
        if (combine_hit) begin
          dropped = dropped + BYTE_INC_W'(combine_ev_i[pd].drop_bytes);
        end

        frag_inc_d[pd][cls] = FRAG_INC_W'(intake_hit && intake_ev_i[pd].frag)
                            + FRAG_INC_W'(combine_hit && combine_ev_i[pd].frag);
        byte_inc_d[pd][cls] = sent + dropped;

      end
    end
  end

  // COUNTED CLASSES
  always_comb begin
    counted_d = '0;
    for (int pd = 0; pd < NPD; pd++) begin
      for (int cls = 1; cls < NUM_CLASSES; cls++) begin
        if (intake_valid_i[pd] && (intake_ev_i[pd].cls == lve_err_e'(cls))
            && (intake_ev_i[pd].frag || (intake_ev_i[pd].drop_bytes != '0))) begin
          counted_d[cls] = 1'b1;
        end
        if (combine_valid_i[pd] && (combine_ev_i[pd].cls == lve_err_e'(cls))
            && (combine_ev_i[pd].frag || (combine_ev_i[pd].drop_bytes != '0))) begin
          counted_d[cls] = 1'b1;
        end
      end
    end
  end

  // The increments are registered so that each counter stage holds a single 48-bit add.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int pd = 0; pd < NPD; pd++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          frag_inc_q[pd][cls] <= '0;
          byte_inc_q[pd][cls] <= '0;
        end
      end
      counted_o <= '0;
    end else begin
      frag_inc_q <= frag_inc_d;
      byte_inc_q <= byte_inc_d;
      counted_o  <= counted_d;
    end
  end

  // COUNTERS
  logic [STAT_W-1:0] frags_q[NPD][NUM_CLASSES];
  logic [STAT_W-1:0] bytes_q[NPD][NUM_CLASSES];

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
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          frags_q[pd][cls] <= frags_q[pd][cls] + STAT_W'(frag_inc_q[pd][cls]);
          bytes_q[pd][cls] <= bytes_q[pd][cls] + STAT_W'(byte_inc_q[pd][cls]);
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
  end

  snap_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {snap_i, snap_pd_i, snap_cls_i}
  ));
`endif

endmodule
