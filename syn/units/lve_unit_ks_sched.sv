// Layout unit: the keystream scheduler, with its arrays as packed ports.

// The file list may name the configuration of another build.
`ifndef LVE_UNIT_CFG
`define LVE_UNIT_CFG LVE_CFG_LAYOUT
`endif

module lve_unit_ks_sched
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = `LVE_UNIT_CFG,
    localparam int unsigned NPD = 2 * CFG.ports,
    localparam int unsigned PIPES = CFG.pipelines
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic        [  STAMP_W-1:0]              stamp_i,
    input  logic        [      NPD-1:0]              req_valid_i,
    input  lve_ks_req_t [      NPD-1:0]              req_i,
    output logic        [      NPD-1:0]              req_ready_o,
    output logic        [    PIPES-1:0]              pipe_valid_o,
    output logic        [    PIPES-1:0][  KEY_W-1:0] pipe_key_o,
    output logic        [    PIPES-1:0][BLOCK_W-1:0] pipe_block_o,
    output lve_ks_tag_t [    PIPES-1:0]              pipe_tag_o,
    output logic        [      NPD-1:0]              discard_valid_o,
    output logic        [      NPD-1:0][ RING_W-1:0] discard_slot_o,
    input  logic        [CFG.ports-1:0]              tx_tick_i,
    input  logic        [CFG.ports-1:0]              tx_cancel_i,
    output logic                                     backlog_ok_o,
    input  logic                                     hold_i,
    output logic        [    PIPES-1:0][ STAT_W-1:0] issued_o,
    output logic        [   STAT_W-1:0]              rx_discards_o
);

  logic rst_n;

  lve_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // UNPACKED ARRAYS OF THE UNIT
  lve_ks_req_t               req         [  NPD];
  logic        [  KEY_W-1:0] pipe_key    [PIPES];
  logic        [BLOCK_W-1:0] pipe_block  [PIPES];
  lve_ks_tag_t               pipe_tag    [PIPES];
  logic        [ RING_W-1:0] discard_slot[  NPD];
  logic        [ STAT_W-1:0] issued      [PIPES];

  for (genvar pd = 0; pd < NPD; pd++) begin : g_pd
    assign req[pd]            = req_i[pd];
    assign discard_slot_o[pd] = discard_slot[pd];
  end

  for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_pipe
    assign pipe_key_o[pipe]   = pipe_key[pipe];
    assign pipe_block_o[pipe] = pipe_block[pipe];
    assign pipe_tag_o[pipe]   = pipe_tag[pipe];
    assign issued_o[pipe]     = issued[pipe];
  end

  lve_ks_sched #(
      .CFG(CFG)
  ) u_ks_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .stamp_i        (stamp_i),
      .req_valid_i    (req_valid_i),
      .req_i          (req),
      .req_ready_o    (req_ready_o),
      .pipe_valid_o   (pipe_valid_o),
      .pipe_key_o     (pipe_key),
      .pipe_block_o   (pipe_block),
      .pipe_tag_o     (pipe_tag),
      .discard_valid_o(discard_valid_o),
      .discard_slot_o (discard_slot),
      .tx_tick_i      (tx_tick_i),
      .tx_cancel_i    (tx_cancel_i),
      .backlog_ok_o   (backlog_ok_o),
      .hold_i         (hold_i),
      .issued_o       (issued),
      .rx_discards_o  (rx_discards_o)
  );

endmodule
