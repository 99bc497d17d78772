interface tb_lve_pid_classifier_if (
    input logic clk
);

  logic                                             rst_n;
  logic                                             req_ready;
  logic                                             req_valid;
  lve_pkg::lve_cls_op_e                             req_op;
  logic                    [lve_pkg::PORT_ID_W-1:0] req_port_id;
  lve_pkg::lve_cls_entry_t                          req_entry;
  logic                    [lve_pkg::CLS_ROW_W-1:0] req_row;
  logic                                             rsp_valid;
  logic                                             rsp_hit;
  lve_pkg::lve_cls_entry_t                          rsp_entry;
  lve_pkg::lve_result_e                             rsp_result;
  logic                                             rsp_in_stash;
  logic                    [                   1:0] rsp_way;
  logic                    [lve_pkg::CLS_ROW_W-1:0] rsp_row;
  int unsigned                                      cycle = 0;  // rising edges so far

  always @(posedge clk) cycle <= cycle + 1;

endinterface
