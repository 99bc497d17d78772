// Layout unit: one combine unit with its delay line and keystream ring.

// The file list may name the configuration of another build.
`ifndef LVE_UNIT_CFG
`define LVE_UNIT_CFG LVE_CFG_LAYOUT
`endif

module lve_unit_combine
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = `LVE_UNIT_CFG,
    parameter lve_dir_e DIR = tx_dir(CFG.role)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic          [STAMP_W-1:0] stamp_i,
    input  logic                        beat_valid_i,
    input  lve_beat_t                   beat_i,
    input  logic                        dec_valid_i,
    input  lve_decision_t               dec_i,
    input  logic                        ks_valid_i,
    input  logic          [ RING_W-1:0] ks_slot_i,
    input  logic          [BLOCK_W-1:0] ks_i,
    input  logic                        discard_valid_i,
    input  logic          [ RING_W-1:0] discard_slot_i,
    output logic                        m_tvalid_o,
    input  logic                        m_tready_i,
    output logic          [ DATA_W-1:0] m_tdata_o,
    output logic          [ KEEP_W-1:0] m_tkeep_o,
    output logic                        m_tlast_o,
    output lve_tuser_t                  m_tuser_o,
    output logic                        fifo_pop_o,
    output logic                        record_free_o,
    output logic                        ring_free_o,
    output logic                        stat_valid_o,
    output lve_stat_ev_t                stat_o
);

  logic rst_n;

  lve_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  lve_combine #(
      .CFG(CFG),
      .DIR(DIR)
  ) u_combine (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .stamp_i        (stamp_i),
      .beat_valid_i   (beat_valid_i),
      .beat_i         (beat_i),
      .dec_valid_i    (dec_valid_i),
      .dec_i          (dec_i),
      .ks_valid_i     (ks_valid_i),
      .ks_slot_i      (ks_slot_i),
      .ks_i           (ks_i),
      .discard_valid_i(discard_valid_i),
      .discard_slot_i (discard_slot_i),
      .m_tvalid_o     (m_tvalid_o),
      .m_tready_i     (m_tready_i),
      .m_tdata_o      (m_tdata_o),
      .m_tkeep_o      (m_tkeep_o),
      .m_tlast_o      (m_tlast_o),
      .m_tuser_o      (m_tuser_o),
      .fifo_pop_o     (fifo_pop_o),
      .record_free_o  (record_free_o),
      .ring_free_o    (ring_free_o),
      .stat_valid_o   (stat_valid_o),
      .stat_o         (stat_o)
  );

endmodule
