// RAM with one read and one write port, built from flops when small and from PDK macros otherwise.
module lve_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i
);

  // A read and a write of the same address in one cycle return the old word
  // in every build. rd_data_o holds the last word read until the next read.

  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

  if (DEPTH * WIDTH <= lve_pkg::RAM_FLOP_MAX_BITS) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    // A depth that is not a power of two is read through an AND-OR tree, so
    // that no read can pass the end of the array.
    logic [WIDTH-1:0] rd_word;

    if (DEPTH == (1 << ADDR_W)) begin : g_index_read
      assign rd_word = mem_q[rd_addr_i];
    end else begin : g_select_read
      always_comb begin
        rd_word = '0;
        for (int entry = 0; entry < DEPTH; entry++) begin
          rd_word = rd_word | ({WIDTH{rd_addr_i == ADDR_W'(entry)}} & mem_q[entry]);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= rd_word;
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : g_macros

    // ADDRESS SPLIT
    logic [BANK_W-1:0] rd_bank;
    logic [BANK_W-1:0] wr_bank;
    logic [MACRO_ADDR_W-1:0] rd_macro_addr;
    logic [MACRO_ADDR_W-1:0] wr_macro_addr;
    logic [PADDED_WIDTH-1:0] padded_wr_data;
    logic [PADDED_WIDTH-1:0] bank_rd_data[BANKS];

    assign rd_macro_addr = MACRO_ADDR_W'(rd_addr_i);
    assign wr_macro_addr = MACRO_ADDR_W'(wr_addr_i);

    // Fill the unused columns with the top data bit rather than zeros, and
    // drive the write mask from the write enable. Constants here each become
    // a tie cell at the macro's pin edge, where they crowd out pin access.
    if (PADDED_WIDTH > WIDTH) begin : g_pad
      assign padded_wr_data = {{(PADDED_WIDTH - WIDTH) {wr_data_i[WIDTH-1]}}, wr_data_i};
    end else begin : g_no_pad
      assign padded_wr_data = wr_data_i;
    end

    if (BANKS > 1) begin : g_bank_select
      logic [BANK_W-1:0] rd_bank_q;

      assign rd_bank = BANK_W'(rd_addr_i >> MACRO_ADDR_W);
      assign wr_bank = BANK_W'(wr_addr_i >> MACRO_ADDR_W);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_bank_q <= '0;
        end else if (rd_en_i) begin
          rd_bank_q <= rd_bank;
        end
      end

      assign rd_data_o = bank_rd_data[rd_bank_q][WIDTH-1:0];
    end else begin : g_single_bank
      assign rd_bank   = '0;
      assign wr_bank   = '0;
      assign rd_data_o = bank_rd_data[0][WIDTH-1:0];
    end

    // MACRO TILES
    for (genvar b = 0; b < BANKS; b++) begin : g_banks
      logic rd_select;
      logic wr_select;
      assign rd_select = rd_en_i && (rd_bank == BANK_W'(b));
      assign wr_select = wr_en_i && (wr_bank == BANK_W'(b));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_columns
        if (MACRO_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (rd_select),
              .raddr_in (rd_macro_addr),
              .rdata_out(bank_rd_data[b][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk_i),
              .wen_in   (wr_select),
              .waddr_in (wr_macro_addr),
              .wdata_in (padded_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{wr_select}})
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (rd_select),
              .raddr_in (rd_macro_addr),
              .rdata_out(bank_rd_data[b][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk_i),
              .wen_in   (wr_select),
              .waddr_in (wr_macro_addr),
              .wdata_in (padded_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{wr_select}})
          );
        end
      end
    end

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  enables_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({rd_en_i, wr_en_i}));

  read_address_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i |-> !$isunknown(
      rd_addr_i
  ) && 32'(rd_addr_i) < DEPTH);

  write_address_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> !$isunknown(
      wr_addr_i
  ) && 32'(wr_addr_i) < DEPTH);
`endif

endmodule
