// Random traffic into one read-write RAM geometry against an array model.
module lve_ram_1r1w_check #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 128,
    parameter  int unsigned CYCLES = 4000,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o,
    output int   reads_o
);

  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;

  lve_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data)
  );

  // MODEL
  logic [ WIDTH-1:0] model        [DEPTH];
  bit                written      [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                expect_valid;
  logic [ADDR_W-1:0] next_write;
  int                cycle;

  function automatic logic [WIDTH-1:0] random_word();
    logic [255:0] bits;
    for (int i = 0; i < 8; i++) begin
      bits[32*i+:32] = $urandom();
    end
    return WIDTH'(bits);
  endfunction

  // STIMULUS AND CHECK
  // A quarter of the reads hit the address written in the same cycle, which
  // must return the old word.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en        <= 1'b0;
      rd_addr      <= '0;
      wr_en        <= 1'b0;
      wr_addr      <= '0;
      wr_data      <= '0;
      expect_valid <= 1'b0;
      cycle        <= 0;
      done_o       <= 1'b0;
      errors_o     <= 0;
      reads_o      <= 0;
    end else if (!done_o) begin
      if (expect_valid && rd_data !== expected) begin
        $display("lve_ram_1r1w %0dx%0d: cycle %0d read %h, expected %h", DEPTH, WIDTH, cycle,
                 rd_data, expected);
        errors_o <= errors_o + 1;
      end

      if (wr_en) begin
        model[wr_addr]   <= wr_data;
        written[wr_addr] <= 1'b1;
      end
      if (rd_en) begin
        expected     <= model[rd_addr];
        expect_valid <= written[rd_addr];
        reads_o      <= reads_o + int'(written[rd_addr]);
      end

      next_write = ADDR_W'($urandom_range(DEPTH - 1));
      cycle   <= cycle + 1;
      wr_en   <= (cycle < CYCLES) && ($urandom_range(9) < 6);
      wr_addr <= next_write;
      wr_data <= random_word();
      rd_en   <= (cycle < CYCLES) && ($urandom_range(9) < 8);
      rd_addr <= ($urandom_range(3) == 0) ? next_write : ADDR_W'($urandom_range(DEPTH - 1));
      done_o  <= cycle > CYCLES;
    end
  end

endmodule
