// Frame and burst state of one port-direction, with the frame and burst checks.
module lve_frame_tracker
  import lve_pkg::*;
#(
    parameter lve_dir_e DIR = DIR_DS
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic       [FRAME_LEN_W-1:0] frame_len_i,
    input  logic                         frame_mark_i,
    input  logic                         burst_mark_i,
    input  logic                         frag_i,
    input  logic                         frag_good_i,    // passed the header and descriptor checks
    input  lve_tuser_t                   tuser_i,
    input  logic       [FRAME_LEN_W-1:0] frag_end_i,     // offset + length
    output logic       [FRAME_LEN_W-1:0] frame_len_o,
    output logic       [FRAME_LEN_W-1:0] prev_end_o,
    output logic                         frame_err_o,
    output logic                         burst_err_o,
    output logic       [     FCNT_W-1:0] fcnt_o,
    output logic                         confirmed_o,
    output logic                         burst_valid_o,
    output logic       [      ONU_W-1:0] burst_onu_o
);

  localparam bit US = (DIR == DIR_US);  // bursts follow the line direction in both roles
  localparam logic [FRAME_LEN_W-1:0] RESET_FRAME_LEN = FRAME_LEN_W'(MAX_FRAME_LEN);
  localparam logic [FRAME_LEN_W-1:0] ALIGN_MASK = FRAME_LEN_W'(WORD_BYTES - 1);

  // A burst end adds two OFFSET_W fields, a fragment end rounds up to a word
  if (2 * ((2 ** OFFSET_W) - 1) >= 2 ** FRAME_LEN_W ||
      (2 ** OFFSET_W) - 1 + MAX_FRAG_LEN + WORD_BYTES - 1 >= 2 ** FRAME_LEN_W ||
      MAX_FRAME_LEN >= 2 ** OFFSET_W) begin : g_bad_widths
    $error("lve_frame_tracker: frame positions do not fit FRAME_LEN_W");
  end

  logic                   have_frame_q;
  logic [     FCNT_W-1:0] cur_q;
  logic [     FCNT_W-1:0] seq_q;
  logic [     FCNT_W-1:0] cur_next_q;  // cur_q + 1
  logic [     FCNT_W-1:0] seq_next_q;  // seq_q + 1
  logic                   confirmed_q;
  logic                   skip_q;  // unconfirmed frame that one lost mark explains
  logic [FRAME_LEN_W-1:0] frame_len_q;
  logic [FRAME_LEN_W-1:0] prev_end_q;
  logic                   burst_open_q;  // a good burst is open
  logic [FRAME_LEN_W-1:0] burst_start_q;
  logic [FRAME_LEN_W-1:0] burst_end_q;
  logic [FRAME_LEN_W-1:0] burst_floor_q;  // end of the previous good burst
  logic [      ONU_W-1:0] burst_onu_q;

  logic [     FCNT_W-1:0] mark_count;
  logic [     FCNT_W-1:0] mark_count_next;
  logic [     FCNT_W-1:0] cur_next;
  logic [     FCNT_W-1:0] seq_next;
  logic                   mark_confirms;
  logic                   mark_skip;
  logic                   low_match;
  logic                   skip_confirm;
  logic                   frag_confirmed;
  logic [FRAME_LEN_W-1:0] frag_start;
  logic [FRAME_LEN_W-1:0] frag_end_aligned;
  logic                   in_window;
  logic [FRAME_LEN_W-1:0] burst_start;
  logic [FRAME_LEN_W-1:0] burst_end;
  logic                   burst_bad;

  // FRAME MARK
  assign mark_count = tuser_i.frame.fcnt;
  assign mark_count_next = mark_count + 1'b1;
  // The successors are kept in registers of their own, because an
  // increment of 48 bits in front of the compares missed the clock.
  assign cur_next = cur_next_q;
  assign seq_next = seq_next_q;
  assign mark_confirms = have_frame_q && ((mark_count == cur_next) || (mark_count == seq_q));
  assign mark_skip = have_frame_q && !mark_confirms && (mark_count == seq_next);

  // FRAGMENT FRAME CHECK
  assign low_match = (tuser_i.desc.fcnt_low == cur_q[FCNT_LOW_W-1:0]);
  assign skip_confirm = frag_i && frag_good_i && have_frame_q && skip_q && low_match;
  assign frag_confirmed = confirmed_q || skip_confirm;

  // FRAGMENT BURST CHECK
  assign frag_start = FRAME_LEN_W'(tuser_i.desc.offset);
  assign frag_end_aligned = (frag_end_i + ALIGN_MASK) & ~ALIGN_MASK;
  assign in_window = burst_open_q && (frag_start >= burst_start_q) && (frag_end_i <= burst_end_q);

  // BURST MARK
  // A bad burst leaves the floor alone, so that one corrupted burst mark does
  // not turn every later burst of the frame into a bad one.
  assign burst_start = FRAME_LEN_W'(tuser_i.burst.offset);
  assign burst_end = burst_start + FRAME_LEN_W'(tuser_i.burst.length);
  assign burst_bad = !have_frame_q || (burst_start < burst_floor_q) || (burst_end > frame_len_q);

  // RESULTS
  always_comb begin
    frame_err_o   = 1'b0;
    burst_err_o   = 1'b0;
    fcnt_o        = cur_q;
    confirmed_o   = confirmed_q;
    burst_valid_o = 1'b0;
    burst_onu_o   = burst_onu_q;
    if (frame_mark_i) begin
      fcnt_o      = mark_count;
      confirmed_o = mark_confirms;
      burst_onu_o = '0;
    end else if (burst_mark_i) begin
      burst_valid_o = US && !burst_bad;
      burst_onu_o   = tuser_i.burst.onu;
    end else if (frag_i) begin
      frame_err_o   = !have_frame_q || !frag_confirmed || !low_match;
      burst_err_o   = US && !in_window;
      confirmed_o   = frag_confirmed;
      burst_valid_o = US && in_window;
    end
  end

  assign frame_len_o = frame_len_q;
  assign prev_end_o  = prev_end_q;

  // FRAME STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_frame_q <= 1'b0;
      cur_q        <= '0;
      seq_q        <= '0;
      cur_next_q   <= FCNT_W'(1);
      seq_next_q   <= FCNT_W'(1);
      confirmed_q  <= 1'b0;
      skip_q       <= 1'b0;
      frame_len_q  <= RESET_FRAME_LEN;
      prev_end_q   <= '0;
    end else if (frame_mark_i) begin
      have_frame_q <= 1'b1;
      cur_q        <= mark_count;
      seq_q        <= (!have_frame_q || mark_confirms) ? mark_count_next : seq_next;
      cur_next_q   <= mark_count_next;
      seq_next_q   <= (!have_frame_q || mark_confirms) ? mark_count + FCNT_W'(2) : seq_next + 1'b1;
      confirmed_q  <= mark_confirms;
      skip_q       <= mark_skip;
      frame_len_q  <= frame_len_i;
      prev_end_q   <= '0;
    end else if (frag_i && frag_good_i) begin
      prev_end_q <= frag_end_aligned;
      if (skip_confirm) begin
        confirmed_q <= 1'b1;
        skip_q      <= 1'b0;
        seq_q       <= cur_next;
        seq_next_q  <= cur_next + 1'b1;
      end
    end
  end

  // BURST STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_open_q  <= 1'b0;
      burst_start_q <= '0;
      burst_end_q   <= '0;
      burst_floor_q <= '0;
      burst_onu_q   <= '0;
    end else if (frame_mark_i) begin
      burst_open_q  <= 1'b0;
      burst_floor_q <= '0;
    end else if (US && burst_mark_i) begin
      burst_open_q <= !burst_bad;
      if (!burst_bad) begin
        burst_start_q <= burst_start;
        burst_end_q   <= burst_end;
        burst_floor_q <= burst_end;
        burst_onu_q   <= tuser_i.burst.onu;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  successors_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cur_next_q == cur_q + 1'b1 && seq_next_q == seq_q + 1'b1);

  one_event_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {frame_mark_i, burst_mark_i, frag_i}
  ));

  burst_needs_frame_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_open_q |-> have_frame_q);

  skip_unconfirmed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skip_q |-> !confirmed_q);

  window_ordered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_open_q |-> burst_start_q <= burst_end_q && burst_end_q <= frame_len_q);

  prev_end_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (prev_end_q & ALIGN_MASK) == '0);

  ds_no_burst_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) US || !burst_open_q);

  reset_frame_len_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !have_frame_q |-> frame_len_q == RESET_FRAME_LEN);

  frag_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    frag_i |-> 32'(frag_end_i) == 32'(tuser_i.desc.offset) + 32'(tuser_i.desc.length));

  // Sums of the widest fields stay inside FRAME_LEN_W
  aligned_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    frag_i |-> frag_end_aligned >= frag_end_i && 32'(frag_end_aligned - frag_end_i) < WORD_BYTES);

  burst_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_mark_i |-> 32'(burst_end) == 32'(tuser_i.burst.offset) + 32'(tuser_i.burst.length));
`endif

endmodule
