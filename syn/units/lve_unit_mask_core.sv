// Layout unit: the masked management core, with the generator's output register in front.
module lve_unit_mask_core
  import lve_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  lve_mask_rand_t               mask_rand_i,
    input  logic                         start_i,
    input  logic           [  KEY_W-1:0] key_i,
    input  logic           [BLOCK_W-1:0] block_i,
    input  logic                         clear_i,
    output logic                         busy_o,
    output logic                         done_o,
    output logic           [BLOCK_W-1:0] result_o
);

  logic rst_n;

  lve_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // The core takes the generator's bits through a register, as in the management unit.
  lve_mask_rand_t mask_rand_q;

  always_ff @(posedge clk_i) begin
    mask_rand_q <= mask_rand_i;
  end

  lve_aes_core #(
      .MASKED(1'b1)
  ) u_core (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .start_i    (start_i),
      .key_i      (key_i),
      .block_i    (block_i),
      .clear_i    (clear_i),
      .mask_rand_i(mask_rand_q),
      .busy_o     (busy_o),
      .done_o     (done_o),
      .result_o   (result_o)
  );

endmodule
