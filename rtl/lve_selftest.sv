// Known-answer test of every AES pipeline, run once out of reset.
module lve_selftest
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = LVE_CFG_DEFAULT
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    output logic                            hold_o,
    output logic                            kat_valid_o,
    output logic        [        KEY_W-1:0] kat_key_o,
    output logic        [      BLOCK_W-1:0] kat_block_o,
    output lve_ks_tag_t                     kat_tag_o  [CFG.pipelines],
    input  logic        [CFG.pipelines-1:0] res_valid_i,
    input  logic        [      BLOCK_W-1:0] res_block_i[CFG.pipelines],
    input  lve_ks_tag_t                     res_tag_i  [CFG.pipelines],
    output logic                            done_o,
    output logic                            fail_o
);

  localparam int unsigned PIPES = CFG.pipelines;

  // FIPS-197 APPENDIX C.1
  localparam logic [KEY_W-1:0] KAT_KEY = 128'h000102030405060708090a0b0c0d0e0f;
  localparam logic [BLOCK_W-1:0] KAT_PLAIN = 128'h00112233445566778899aabbccddeeff;
  localparam logic [BLOCK_W-1:0] KAT_CIPHER = 128'h69c4e0d86a7b0430d8cdb78070b4c55a;

  // A result later than this many cycles after the issue fails the test.
  localparam int unsigned TIMEOUT = AES_LATENCY + 8;
  localparam int unsigned TIMER_W = $clog2(TIMEOUT + 1);

  typedef enum logic [1:0] {
    ST_ISSUE,
    ST_WAIT,
    ST_DONE
  } state_e;

  state_e state_q;
  logic [TIMER_W-1:0] timer_q;
  logic [PIPES-1:0] seen_q;
  logic mismatch_q;
  logic fail_q;

  // STIMULUS
  assign kat_valid_o = (state_q == ST_ISSUE);
  assign kat_key_o   = KAT_KEY;
  assign kat_block_o = KAT_PLAIN;

  // Each pipeline gets its own index in the slot field, so a result that comes
  // back on the wrong pipeline is caught.
  for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_tag
    assign kat_tag_o[pipe] = '{kat: 1'b1, pd: '0, slot: RING_W'(pipe)};
  end

  // The scheduler registers its grants, so it is held for the whole test rather
  // than only in the issue cycle.
  assign hold_o = (state_q != ST_DONE);

  // RESULT CHECK
  logic [PIPES-1:0] result_bad;
  logic [PIPES-1:0] seen_next;
  logic timed_out;

  always_comb begin
    for (int pipe = 0; pipe < int'(PIPES); pipe++) begin
      result_bad[pipe] = res_valid_i[pipe]
                       && ((res_block_i[pipe] != KAT_CIPHER)
                           || (res_tag_i[pipe] != kat_tag_o[pipe])
                           || seen_q[pipe]);
    end
  end

  assign seen_next = seen_q | res_valid_i;
  assign timed_out = (timer_q == TIMER_W'(TIMEOUT));

  // SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= ST_ISSUE;
      timer_q    <= '0;
      seen_q     <= '0;
      mismatch_q <= 1'b0;
      fail_q     <= 1'b0;
    end else begin
      unique case (state_q)
        ST_ISSUE: state_q <= ST_WAIT;
        ST_WAIT: begin
          timer_q    <= timer_q + 1'b1;
          seen_q     <= seen_next;
          mismatch_q <= mismatch_q || (result_bad != '0);
          if ((seen_next == '1) || timed_out) begin
            state_q <= ST_DONE;
            fail_q  <= mismatch_q || (result_bad != '0) || (seen_next != '1);
          end
        end
        ST_DONE:  ;
        default:  state_q <= ST_DONE;
      endcase
    end
  end

  assign done_o = (state_q == ST_DONE);
  assign fail_o = fail_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  results_while_waiting_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (res_valid_i != '0) |-> state_q == ST_WAIT);

  fail_only_when_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail_o |-> done_o);

  done_stays_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> done_o && $stable(fail_o));

  single_issue_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && kat_valid_o |=> !kat_valid_o);
`endif

endmodule
