// Layout unit: one intake with its credits and frame tracker.

// The file list may name the configuration of another build.
`ifndef LVE_UNIT_CFG
`define LVE_UNIT_CFG LVE_CFG_LAYOUT
`endif

module lve_unit_intake
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = `LVE_UNIT_CFG,
    parameter lve_dir_e DIR = DIR_US
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           s_tvalid_i,
    output logic                           s_tready_o,
    input  logic         [     DATA_W-1:0] s_tdata_i,
    input  logic         [     KEEP_W-1:0] s_tkeep_i,
    input  logic                           s_tlast_i,
    input  lve_tuser_t                     s_tuser_i,
    input  logic                           ready_i,
    input  logic         [FRAME_LEN_W-1:0] frame_len_i,
    input  logic         [    STAMP_W-1:0] stamp_i,
    output logic                           op_valid_o,
    output lve_op_t                        op_o,
    input  logic                           op_pop_i,
    output logic                           beat_valid_o,
    output lve_beat_t                      beat_o,
    output logic                           tick_valid_o,
    output lve_tick_t                      tick_o,
    input  logic                           fifo_pop_i,
    input  logic                           record_free_i,
    input  logic                           dec_pop_i,
    input  logic                           ring_cancel_i,
    input  logic                           ring_free_i,
    input  logic                           backlog_ok_i,
    output logic                           stat_valid_o,
    output lve_stat_ev_t                   stat_o
);

  logic rst_n;

  lve_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  lve_intake #(
      .CFG(CFG),
      .DIR(DIR)
  ) u_intake (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .s_tvalid_i   (s_tvalid_i),
      .s_tready_o   (s_tready_o),
      .s_tdata_i    (s_tdata_i),
      .s_tkeep_i    (s_tkeep_i),
      .s_tlast_i    (s_tlast_i),
      .s_tuser_i    (s_tuser_i),
      .ready_i      (ready_i),
      .frame_len_i  (frame_len_i),
      .stamp_i      (stamp_i),
      .op_valid_o   (op_valid_o),
      .op_o         (op_o),
      .op_pop_i     (op_pop_i),
      .beat_valid_o (beat_valid_o),
      .beat_o       (beat_o),
      .tick_valid_o (tick_valid_o),
      .tick_o       (tick_o),
      .fifo_pop_i   (fifo_pop_i),
      .record_free_i(record_free_i),
      .dec_pop_i    (dec_pop_i),
      .ring_cancel_i(ring_cancel_i),
      .ring_free_i  (ring_free_i),
      .backlog_ok_i (backlog_ok_i),
      .stat_valid_o (stat_valid_o),
      .stat_o       (stat_o)
  );

endmodule
