// Layout unit: one counter-block generator.

// The file list may name the configuration of another build.
`ifndef LVE_UNIT_CFG
`define LVE_UNIT_CFG LVE_CFG_LAYOUT
`endif

module lve_unit_cb_gen
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = `LVE_UNIT_CFG,
    parameter lve_dir_e DIR = tx_dir(CFG.role)
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          tick_valid_i,
    input  lve_tick_t     tick_i,
    input  logic          dec_valid_i,
    input  lve_decision_t dec_i,
    output logic          req_valid_o,
    output lve_ks_req_t   req_o,
    input  logic          req_ready_i,
    output logic          dec_pop_o,
    output logic          cancel_o
);

  logic rst_n;

  lve_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  lve_cb_gen #(
      .CFG(CFG),
      .DIR(DIR)
  ) u_cb_gen (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .tick_valid_i(tick_valid_i),
      .tick_i      (tick_i),
      .dec_valid_i (dec_valid_i),
      .dec_i       (dec_i),
      .req_valid_o (req_valid_o),
      .req_o       (req_o),
      .req_ready_i (req_ready_i),
      .dec_pop_o   (dec_pop_o),
      .cancel_o    (cancel_o)
  );

endmodule
