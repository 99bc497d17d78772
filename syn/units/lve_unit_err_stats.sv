// Layout unit: the statistics counters, with their event arrays as packed ports.

// The file list may name the configuration of another build.
`ifndef LVE_UNIT_CFG
`define LVE_UNIT_CFG LVE_CFG_LAYOUT
`endif

module lve_unit_err_stats
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = `LVE_UNIT_CFG,
    localparam int unsigned NPD = 2 * CFG.ports,
    localparam int unsigned CLS_W = $bits(lve_err_e)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic         [        NPD-1:0] intake_valid_i,
    input  lve_stat_ev_t [        NPD-1:0] intake_ev_i,
    input  logic         [        NPD-1:0] combine_valid_i,
    input  lve_stat_ev_t [        NPD-1:0] combine_ev_i,
    input  logic                           snap_i,
    input  lve_pd_t                        snap_pd_i,
    input  logic         [      CLS_W-1:0] snap_cls_i,
    output logic         [     STAT_W-1:0] snap_frags_o,
    output logic         [     STAT_W-1:0] snap_bytes_o,
    output logic         [NUM_CLASSES-1:1] counted_o
);

  logic rst_n;

  lve_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // UNPACKED ARRAYS OF THE UNIT
  lve_stat_ev_t intake_ev [NPD];
  lve_stat_ev_t combine_ev[NPD];

  for (genvar pd = 0; pd < NPD; pd++) begin : g_pd
    assign intake_ev[pd]  = intake_ev_i[pd];
    assign combine_ev[pd] = combine_ev_i[pd];
  end

  lve_err_stats #(
      .CFG(CFG)
  ) u_err_stats (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .intake_valid_i (intake_valid_i),
      .intake_ev_i    (intake_ev),
      .combine_valid_i(combine_valid_i),
      .combine_ev_i   (combine_ev),
      .snap_i         (snap_i),
      .snap_pd_i      (snap_pd_i),
      .snap_cls_i     (snap_cls_i),
      .snap_frags_o   (snap_frags_o),
      .snap_bytes_o   (snap_bytes_o),
      .counted_o      (counted_o)
  );

endmodule
