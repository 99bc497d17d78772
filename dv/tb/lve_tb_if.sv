interface lve_tb_ctl_if (
  input logic clk
);
  logic            rst_n;
  longint unsigned cycle;
  logic [lve_pkg::MAX_PORTS-1:0] line_exempt;  // receive ports allowed to break the line contract

  // KEY STORE BACKDOOR
  bit                                  flip_request;
  int unsigned                         flip_port;
  int unsigned                         flip_row;
  logic [lve_pkg::ECC_CODE_W-1:0]      flip_mask;  // stored positions to invert
endinterface

interface lve_stream_if (
  input logic clk
);
  localparam int unsigned PORTS = lve_pkg::MAX_PORTS;

  logic [PORTS-1:0]                            tvalid;
  logic [PORTS-1:0]                            tready;
  logic [PORTS-1:0][lve_pkg::DATA_W-1:0]       tdata;
  logic [PORTS-1:0][lve_pkg::KEEP_W-1:0]       tkeep;
  logic [PORTS-1:0]                            tlast;
  logic [PORTS-1:0][lve_pkg::TUSER_W-1:0]      tuser;
endinterface

interface lve_apb_if (
  input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
endinterface
