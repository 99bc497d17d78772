// Single-port RAM, built from flops when small and from PDK macros otherwise.
module lve_ram_1rw #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    parameter bit CLEAR_READ = 1'b0,  // flops: the read word lasts one cycle
    parameter bit ZERO_ROW = 1'b0,  // macros: a zero row read in the first idle cycle after a read
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // rdata_o holds the word of the last read request. A write cycle leaves it
  // unchanged, so a user may keep reading it until the next read. With
  // CLEAR_READ a flop array gives the word in the cycle after the read only
  // and zero in every other cycle, so that a secret read through it is not
  // kept. Macros hold their output whatever CLEAR_READ is.
  //
  // ZERO_ROW keeps the last address of every macro tile at zero and reads it
  // in every tile in the first idle cycle after a read, so that no macro
  // output keeps a word past the next idle cycle. The rows that would sit at
  // that address are kept in flops instead. The zero is written in the first
  // idle cycle out of reset.

  localparam int unsigned FLOP_MAX_BITS = lve_pkg::RAM_FLOP_MAX_BITS;
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned MACRO_WIDTH = (WIDTH % 128 == 0) ? 128 : 64;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[(DEPTH > 1) ? addr_i : '0];
      end else if (CLEAR_READ) begin
        rdata_q <= '0;
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    // ADDRESS SPLIT
    localparam logic [MACRO_ADDR_W-1:0] ZERO_ADDR = '1;
    localparam int unsigned SPARE_ROWS = ZERO_ROW ? DEPTH / MACRO_DEPTH : 0;

    logic [ROW_W-1:0] row;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [PADDED_WIDTH-1:0] padded_wdata;
    logic [PADDED_WIDTH-1:0] row_rdata[ROWS];
    logic [WIDTH-1:0] macro_rdata;
    logic spare;  // the row is one of the flop rows
    logic macro_req;
    logic zero_write;
    logic clear_read;
    logic tile_we;
    logic [MACRO_ADDR_W-1:0] tile_addr;
    logic [PADDED_WIDTH-1:0] tile_wdata;

    assign macro_addr   = MACRO_ADDR_W'(addr_i);
    assign padded_wdata = PADDED_WIDTH'(wdata_i);
    assign spare        = ZERO_ROW && macro_addr == ZERO_ADDR;
    assign macro_req    = req_i && !spare;

    if (ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] row_q;

      assign row = ROW_W'(addr_i >> MACRO_ADDR_W);

      // Select the output row by the address of the last read. Every macro
      // holds its output between reads, so the mux stays valid until then.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          row_q <= '0;
        end else if (req_i && !we_i) begin
          row_q <= row;
        end
      end

      assign macro_rdata = row_rdata[row_q][WIDTH-1:0];
    end else begin : g_single_row
      assign row = '0;
      assign macro_rdata = row_rdata[0][WIDTH-1:0];
    end

    // ZERO ROW
    logic spare_read;  // the last read was of a flop row
    logic [WIDTH-1:0] spare_rdata_q;

    if (ZERO_ROW) begin : g_zero_row
      logic zero_written_q;
      logic dirty_q;  // some tile may hold a word read
      logic spare_read_q;

      assign zero_write = !req_i && !zero_written_q;
      assign clear_read = !req_i && zero_written_q && dirty_q;
      assign spare_read = spare_read_q;

      // The macro outputs are unknown out of reset, so they count as dirty.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          zero_written_q <= 1'b0;
          dirty_q        <= 1'b1;
          spare_read_q   <= 1'b0;
        end else begin
          if (zero_write) begin
            zero_written_q <= 1'b1;
          end
          if ((macro_req && !we_i) || clear_read) begin
            dirty_q <= macro_req && !we_i;
          end
          if (req_i && !we_i) begin
            spare_read_q <= spare;
          end
        end
      end
    end else begin : g_plain
      assign zero_write = 1'b0;
      assign clear_read = 1'b0;
      assign spare_read = 1'b0;
    end

    // FLOP ROWS
    if (SPARE_ROWS > 0) begin : g_spare
      logic [WIDTH-1:0] mem_q[SPARE_ROWS];
      logic [ROW_W-1:0] spare_row;

      assign spare_row = row;

      always_ff @(posedge clk_i) begin
        if (req_i && we_i && spare) begin
          mem_q[(SPARE_ROWS > 1) ? spare_row : '0] <= wdata_i;
        end
      end

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i && spare) begin
          spare_rdata_q <= mem_q[(SPARE_ROWS > 1) ? spare_row : '0];
        end else begin
          spare_rdata_q <= '0;
        end
      end
    end else begin : g_no_spare
      assign spare_rdata_q = '0;
    end

    assign rdata_o = spare_read ? spare_rdata_q : macro_rdata;

    assign tile_we    = zero_write || (we_i && !clear_read);
    assign tile_addr  = (zero_write || clear_read) ? ZERO_ADDR : macro_addr;
    assign tile_wdata = zero_write ? '0 : padded_wdata;

    // MACRO TILES
    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      logic select;
      assign select = (macro_req && row == ROW_W'(r)) || zero_write || clear_read;

      for (genvar c = 0; c < COLUMNS; c++) begin : g_columns
        if (MACRO_WIDTH == 128) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (tile_we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (tile_we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  request_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_i));

  control_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !$isunknown({we_i, addr_i}));

  address_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> 32'(addr_i) < DEPTH);

  if (CLEAR_READ && DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_clear_check
    logic read_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
      end else begin
        read_q <= req_i && !we_i;
      end
    end

    read_cleared_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !read_q |-> rdata_o == '0);
  end

  if (ZERO_ROW && DEPTH * WIDTH > FLOP_MAX_BITS) begin : g_zero_check
    logic [ROWS-1:0] tiles_zero;

    always_comb begin
      for (int r = 0; r < ROWS; r++) begin
        tiles_zero[r] = g_macros.row_rdata[r] == '0;
      end
    end

    zero_row_read_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) g_macros.clear_read |=> &tiles_zero);

    idle_cleared_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      g_macros.g_zero_row.zero_written_q && !req_i ##1 !req_i |=> rdata_o == '0);
  end
`endif

endmodule
