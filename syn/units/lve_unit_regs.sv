// Layout unit: the APB register block beside the known-answer self-test.

// The file list may name the configuration of another build.
`ifndef LVE_UNIT_CFG
`define LVE_UNIT_CFG LVE_CFG_LAYOUT
`endif

module lve_unit_regs
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = `LVE_UNIT_CFG,
    localparam int unsigned PIPES = CFG.pipelines,
    localparam int unsigned CLS_W = $bits(lve_err_e)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           psel_i,
    input  logic                                           penable_i,
    input  logic                                           pwrite_i,
    input  logic            [           11:0]              paddr_i,
    input  logic            [           31:0]              pwdata_i,
    input  logic            [            3:0]              pstrb_i,
    input  logic            [            2:0]              pprot_i,
    output logic            [           31:0]              prdata_o,
    output logic                                           pready_o,
    output logic                                           pslverr_o,
    input  logic                                           ready_i,
    input  logic                                           zeroizing_i,
    output logic            [FRAME_LEN_W-1:0]              frame_len_ds_o,
    output logic            [FRAME_LEN_W-1:0]              frame_len_us_o,
    output logic            [NUM_CLASSES-1:0]              rx_policy_o,
    output logic            [  CFG.ports-1:0]              cmd_valid_o,
    output lve_cmd_t                                       cmd_o,
    input  logic            [  CFG.ports-1:0]              cmd_ready_i,
    input  logic            [  CFG.ports-1:0]              rsp_valid_i,
    input  lve_cmd_rsp_t    [  CFG.ports-1:0]              rsp_i,
    input  logic            [      PIPES-1:0][ STAT_W-1:0] issued_i,
    output logic                                           cnt_snap_o,
    output lve_pd_t                                        cnt_pd_o,
    output logic            [      CLS_W-1:0]              cnt_cls_o,
    input  logic            [     STAT_W-1:0]              cnt_frags_i,
    input  logic            [     STAT_W-1:0]              cnt_bytes_i,
    input  logic            [NUM_CLASSES-1:1]              counted_i,
    output lve_scrub_cfg_t                                 scrub_cfg_o,
    output lve_ecc_inject_t [  CFG.ports-1:0]              inject_o,
    input  logic            [  CFG.ports-1:0]              inject_done_i,
    input  logic            [  CFG.ports-1:0]              ecc_valid_i,
    input  lve_ecc_ev_t     [  CFG.ports-1:0]              ecc_i,
    input  logic            [  CFG.ports-1:0]              scrub_pass_i,
    output logic                                           mc_req_valid_o,
    output lve_mc_req_t                                    mc_req_o,
    input  logic                                           mc_rsp_valid_i,
    input  lve_mc_rsp_t                                    mc_rsp_i,
    input  logic                                           mc_busy_i,
    input  logic                                           buf_locked_i,
    output logic                                           buf_req_o,
    output logic                                           buf_we_o,
    output logic            [  BUF_ROW_W-1:0]              buf_addr_o,
    output logic            [ BUF_DATA_W-1:0]              buf_wdata_o,
    input  logic            [ BUF_DATA_W-1:0]              buf_rdata_i,
    input  logic                                           sk_valid_i,
    input  lve_sk_ev_t                                     sk_i,
    input  logic                                           sk_pass_i,
    input  logic                                           seeded_i,
    output logic                                           seed_take_o,
    output logic            [     SEED_W-1:0]              seed_o,
    input  logic                                           mc_selftest_done_i,
    input  logic                                           mc_selftest_fail_i,
    output logic                                           irq_o,
    output logic                                           hold_o,
    output logic                                           kat_valid_o,
    output logic            [      KEY_W-1:0]              kat_key_o,
    output logic            [    BLOCK_W-1:0]              kat_block_o,
    output lve_ks_tag_t     [      PIPES-1:0]              kat_tag_o,
    input  logic            [      PIPES-1:0]              res_valid_i,
    input  logic            [      PIPES-1:0][BLOCK_W-1:0] res_block_i,
    input  lve_ks_tag_t     [      PIPES-1:0]              res_tag_i,
    output logic                                           selftest_done_o,
    output logic                                           selftest_fail_o
);

  logic rst_n;
  logic selftest_done;
  logic selftest_fail;

  lve_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // UNPACKED ARRAYS OF THE UNITS
  lve_cmd_rsp_t                  rsp      [CFG.ports];
  lve_ecc_inject_t               inject   [CFG.ports];
  lve_ecc_ev_t                   ecc      [CFG.ports];
  logic            [ STAT_W-1:0] issued   [    PIPES];
  lve_ks_tag_t                   kat_tag  [    PIPES];
  logic            [BLOCK_W-1:0] res_block[    PIPES];
  lve_ks_tag_t                   res_tag  [    PIPES];

  for (genvar port = 0; port < CFG.ports; port++) begin : g_port
    assign rsp[port]      = rsp_i[port];
    assign inject_o[port] = inject[port];
    assign ecc[port]      = ecc_i[port];
  end

  for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_pipe
    assign issued[pipe]    = issued_i[pipe];
    assign kat_tag_o[pipe] = kat_tag[pipe];
    assign res_block[pipe] = res_block_i[pipe];
    assign res_tag[pipe]   = res_tag_i[pipe];
  end

  lve_apb_regs #(
      .CFG     (CFG),
      .mc_req_t(lve_mc_req_t),
      .mc_rsp_t(lve_mc_rsp_t)
  ) u_apb_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .ready_i        (ready_i),
      .selftest_done_i(selftest_done),
      .selftest_fail_i(selftest_fail),
      .zeroizing_i    (zeroizing_i),
      .frame_len_ds_o (frame_len_ds_o),
      .frame_len_us_o (frame_len_us_o),
      .rx_policy_o    (rx_policy_o),
      .cmd_valid_o    (cmd_valid_o),
      .cmd_o          (cmd_o),
      .cmd_ready_i    (cmd_ready_i),
      .rsp_valid_i    (rsp_valid_i),
      .rsp_i          (rsp),
      .issued_i       (issued),
      .cnt_snap_o     (cnt_snap_o),
      .cnt_pd_o       (cnt_pd_o),
      .cnt_cls_o      (cnt_cls_o),
      .cnt_frags_i    (cnt_frags_i),
      .cnt_bytes_i    (cnt_bytes_i),
      .counted_i      (counted_i),
      .scrub_cfg_o    (scrub_cfg_o),
      .inject_o       (inject),
      .inject_done_i  (inject_done_i),
      .ecc_valid_i    (ecc_valid_i),
      .ecc_i          (ecc),
      .scrub_pass_i   (scrub_pass_i),
      .mc_req_valid_o (mc_req_valid_o),
      .mc_req_o       (mc_req_o),
      .mc_rsp_valid_i (mc_rsp_valid_i),
      .mc_rsp_i       (mc_rsp_i),
      .mc_busy_i      (mc_busy_i),
      .buf_locked_i   (buf_locked_i),
      .buf_req_o      (buf_req_o),
      .buf_we_o       (buf_we_o),
      .buf_addr_o     (buf_addr_o),
      .buf_wdata_o    (buf_wdata_o),
      .buf_rdata_i    (buf_rdata_i),
      .sk_valid_i     (sk_valid_i),
      .sk_i           (sk_i),
      .sk_pass_i      (sk_pass_i),
      .seeded_i       (seeded_i),
      .seed_take_o    (seed_take_o),
      .seed_o         (seed_o),
      .irq_o          (irq_o)
  );

  lve_selftest #(
      .CFG(CFG)
  ) u_selftest (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .hold_o     (hold_o),
      .kat_valid_o(kat_valid_o),
      .kat_key_o  (kat_key_o),
      .kat_block_o(kat_block_o),
      .kat_tag_o  (kat_tag),
      .res_valid_i(res_valid_i),
      .res_block_i(res_block),
      .res_tag_i  (res_tag),
      .done_o     (selftest_done_o),
      .fail_o     (selftest_fail_o)
  );

  // The register block sees both self-tests, as at the top.
  assign selftest_done = selftest_done_o && mc_selftest_done_i;
  assign selftest_fail = selftest_fail_o || mc_selftest_fail_i;

endmodule
