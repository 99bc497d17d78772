// Layout unit: one port control with its merge, classifier, key store and guards.

// The file list may name the configuration of another build.
`ifndef LVE_UNIT_CFG
`define LVE_UNIT_CFG LVE_CFG_LAYOUT
`endif

module lve_unit_port_ctrl
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = `LVE_UNIT_CFG
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              ds_op_valid_i,
    input  lve_op_t                           ds_op_i,
    output logic                              ds_op_pop_o,
    input  logic                              us_op_valid_i,
    input  lve_op_t                           us_op_i,
    output logic                              us_op_pop_o,
    input  logic                              cmd_valid_i,
    input  lve_cmd_t                          cmd_i,
    output logic                              cmd_ready_o,
    output logic                              rsp_valid_o,
    output lve_cmd_rsp_t                      rsp_o,
    input  logic            [NUM_CLASSES-1:0] rx_policy_i,
    output logic                              ds_dec_valid_o,
    output lve_decision_t                     ds_dec_o,
    output logic                              us_dec_valid_o,
    output lve_decision_t                     us_dec_o,
    output logic                              init_done_o,
    output logic                              zeroizing_o,
    input  lve_scrub_cfg_t                    scrub_cfg_i,
    input  lve_ecc_inject_t                   inject_i,
    output logic                              inject_done_o,
    output logic                              ecc_valid_o,
    output lve_ecc_ev_t                       ecc_o,
    output logic                              scrub_pass_o
);

  logic rst_n;

  lve_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  lve_port_ctrl #(
      .CFG(CFG)
  ) u_port_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .ds_op_valid_i (ds_op_valid_i),
      .ds_op_i       (ds_op_i),
      .ds_op_pop_o   (ds_op_pop_o),
      .us_op_valid_i (us_op_valid_i),
      .us_op_i       (us_op_i),
      .us_op_pop_o   (us_op_pop_o),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_i         (cmd_i),
      .cmd_ready_o   (cmd_ready_o),
      .rsp_valid_o   (rsp_valid_o),
      .rsp_o         (rsp_o),
      .rx_policy_i   (rx_policy_i),
      .ds_dec_valid_o(ds_dec_valid_o),
      .ds_dec_o      (ds_dec_o),
      .us_dec_valid_o(us_dec_valid_o),
      .us_dec_o      (us_dec_o),
      .init_done_o   (init_done_o),
      .zeroizing_o   (zeroizing_o),
      .scrub_cfg_i   (scrub_cfg_i),
      .inject_i      (inject_i),
      .inject_done_o (inject_done_o),
      .ecc_valid_o   (ecc_valid_o),
      .ecc_o         (ecc_o),
      .scrub_pass_o  (scrub_pass_o)
  );

endmodule
