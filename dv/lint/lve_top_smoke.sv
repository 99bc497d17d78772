// Smoke build of the engine: one port and one pipeline.
module lve_top_smoke
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = LVE_CFG_SMOKE
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic [CFG.ports-1:0]              s_ds_tvalid_i,
    output logic [CFG.ports-1:0]              s_ds_tready_o,
    input  logic [CFG.ports-1:0][ DATA_W-1:0] s_ds_tdata_i,
    input  logic [CFG.ports-1:0][ KEEP_W-1:0] s_ds_tkeep_i,
    input  logic [CFG.ports-1:0]              s_ds_tlast_i,
    input  logic [CFG.ports-1:0][TUSER_W-1:0] s_ds_tuser_i,
    output logic [CFG.ports-1:0]              m_ds_tvalid_o,
    input  logic [CFG.ports-1:0]              m_ds_tready_i,
    output logic [CFG.ports-1:0][ DATA_W-1:0] m_ds_tdata_o,
    output logic [CFG.ports-1:0][ KEEP_W-1:0] m_ds_tkeep_o,
    output logic [CFG.ports-1:0]              m_ds_tlast_o,
    output logic [CFG.ports-1:0][TUSER_W-1:0] m_ds_tuser_o,
    input  logic [CFG.ports-1:0]              s_us_tvalid_i,
    input  logic [CFG.ports-1:0][ DATA_W-1:0] s_us_tdata_i,
    input  logic [CFG.ports-1:0][ KEEP_W-1:0] s_us_tkeep_i,
    input  logic [CFG.ports-1:0]              s_us_tlast_i,
    input  logic [CFG.ports-1:0][TUSER_W-1:0] s_us_tuser_i,
    output logic [CFG.ports-1:0]              m_us_tvalid_o,
    output logic [CFG.ports-1:0][ DATA_W-1:0] m_us_tdata_o,
    output logic [CFG.ports-1:0][ KEEP_W-1:0] m_us_tkeep_o,
    output logic [CFG.ports-1:0]              m_us_tlast_o,
    output logic [CFG.ports-1:0][TUSER_W-1:0] m_us_tuser_o,
    input  logic                              psel_i,
    input  logic                              penable_i,
    input  logic                              pwrite_i,
    input  logic [         11:0]              paddr_i,
    input  logic [         31:0]              pwdata_i,
    input  logic [          3:0]              pstrb_i,
    input  logic [          2:0]              pprot_i,
    output logic [         31:0]              prdata_o,
    output logic                              pready_o,
    output logic                              pslverr_o,
    output logic                              irq_o
);

  lve_top #(
      .CFG(CFG)
  ) u_top (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s_ds_tvalid_i(s_ds_tvalid_i),
      .s_ds_tready_o(s_ds_tready_o),
      .s_ds_tdata_i(s_ds_tdata_i),
      .s_ds_tkeep_i(s_ds_tkeep_i),
      .s_ds_tlast_i(s_ds_tlast_i),
      .s_ds_tuser_i(s_ds_tuser_i),
      .m_ds_tvalid_o(m_ds_tvalid_o),
      .m_ds_tready_i(m_ds_tready_i),
      .m_ds_tdata_o(m_ds_tdata_o),
      .m_ds_tkeep_o(m_ds_tkeep_o),
      .m_ds_tlast_o(m_ds_tlast_o),
      .m_ds_tuser_o(m_ds_tuser_o),
      .s_us_tvalid_i(s_us_tvalid_i),
      .s_us_tdata_i(s_us_tdata_i),
      .s_us_tkeep_i(s_us_tkeep_i),
      .s_us_tlast_i(s_us_tlast_i),
      .s_us_tuser_i(s_us_tuser_i),
      .m_us_tvalid_o(m_us_tvalid_o),
      .m_us_tdata_o(m_us_tdata_o),
      .m_us_tkeep_o(m_us_tkeep_o),
      .m_us_tlast_o(m_us_tlast_o),
      .m_us_tuser_o(m_us_tuser_o),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .irq_o(irq_o)
  );

endmodule
