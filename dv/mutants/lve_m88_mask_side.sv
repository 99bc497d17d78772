// The masked round with its output shares recombined, one side of the masked proof of m88.
module lve_m88_mask_side (
    input logic clk_i,
    input logic rst_ni,
    input logic [7:0] round_const_i,
    input logic final_i,
    input logic clear_i,
    input logic [lve_pkg::REFRESH_W-1:0] refresh_i,
    input logic in_valid_i,
    input lve_pkg::lve_block_shares_t in_state_i,
    input lve_pkg::lve_key_shares_t in_key_i,
    input logic [7:0] in_tag_i,
    output logic out_valid_o,
    output logic [lve_pkg::BLOCK_W-1:0] out_state_o,  // XOR of the four state shares
    output logic [lve_pkg::KEY_W-1:0] out_key_o,  // XOR of the four key shares
    output logic [7:0] out_tag_o
);

  typedef logic [7:0] tag_t;

  // MASKED ROUND
  lve_pkg::lve_block_shares_t state_shares;
  lve_pkg::lve_key_shares_t   key_shares;

  lve_mask_round #(
      .tag_t(tag_t)
  ) u_round (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .round_const_i(round_const_i),
      .final_i      (final_i),
      .clear_i      (clear_i),
      .refresh_i    (refresh_i),
      .in_valid_i   (in_valid_i),
      .in_state_i   (in_state_i),
      .in_key_i     (in_key_i),
      .in_tag_i     (in_tag_i),
      .out_valid_o  (out_valid_o),
      .out_state_o  (state_shares),
      .out_key_o    (key_shares),
      .out_tag_o    (out_tag_o)
  );

  // RECOMBINATION
  always_comb begin
    out_state_o = '0;
    out_key_o   = '0;
    for (int unsigned share = 0; share < lve_pkg::SHARES; share++) begin
      out_state_o ^= state_shares[share];
      out_key_o ^= key_shares[share];
    end
  end

endmodule
