// Registers and message buffer window of the management crypto unit.
module lve_apb_mc
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG   = LVE_CFG_DEFAULT,
    parameter type      req_t = lve_mc_req_t
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [          11:0] paddr_i,
    input  logic [          31:0] pwdata_i,
    input  logic                  secure_i,        // PPROT secure and privileged
    input  logic                  write_ok_i,      // access phase of a write that takes effect
    input  logic                  msg_busy_i,      // a MIC command runs
    output logic                  hit_o,
    output logic                  writable_o,
    output logic                  refused_o,       // secure only, or locked
    output logic [          31:0] read_data_o,
    output req_t                  args_o,          // fields taken at a CMD write
    output logic                  bcast_o,
    output logic                  slot_o,
    input  logic                  mic_load_i,
    input  logic [     MIC_W-1:0] mic_i,
    input  logic                  mic_fail_i,
    input  logic                  result_valid_i,
    input  lve_result_e           result_i,
    input  logic                  buf_locked_i,
    output logic                  buf_req_o,
    output logic                  buf_we_o,
    output logic [ BUF_ROW_W-1:0] buf_addr_o,
    output logic [BUF_DATA_W-1:0] buf_wdata_o,
    input  logic [BUF_DATA_W-1:0] buf_rdata_i,
    input  logic                  sk_valid_i,
    input  lve_sk_ev_t            sk_i,
    input  logic                  sk_pass_i,
    output logic                  sk_corrected_o,
    output logic                  sk_poisoned_o
);

  // ADDRESS MAP
  localparam logic [11:0] ADDR_MC_TARGET = 12'h180;
  localparam logic [11:0] ADDR_MC_MSG = 12'h184;
  localparam logic [11:0] ADDR_MC_CTX0 = 12'h188;
  localparam logic [11:0] ADDR_MC_CTX1 = 12'h18C;
  localparam logic [11:0] ADDR_MC_CTX2 = 12'h190;
  localparam logic [11:0] ADDR_MC_CTX3 = 12'h194;
  localparam logic [11:0] ADDR_MIC0 = 12'h198;
  localparam logic [11:0] ADDR_MIC1 = 12'h19C;
  localparam logic [11:0] ADDR_MC_RESULT = 12'h1A0;
  localparam logic [11:0] ADDR_MIC_FAILS = 12'h1A4;
  localparam logic [11:0] ADDR_SK_CORR = 12'h1A8;
  localparam logic [11:0] ADDR_SK_UNCORR = 12'h1AC;
  localparam logic [11:0] ADDR_SK_LAST = 12'h1B0;
  localparam logic [11:0] ADDR_SK_PASSES = 12'h1B4;

  localparam int unsigned TARGET_ONU_LO = 8;
  localparam int unsigned TARGET_BCAST = 15;
  localparam int unsigned TARGET_SLOT = 16;
  localparam int unsigned MSG_DIR = 16;
  localparam int unsigned MSG_MIC8 = 20;
  localparam logic [ECC_COUNT_W-1:0] COUNT_MAX = '1;

  // ACCESS
  logic secure;
  logic buf_hit;
  logic locked;

  assign secure  = secure_i;
  assign buf_hit = paddr_i[11] && (paddr_i[1:0] == 2'd0);
  assign locked  = buf_locked_i || msg_busy_i;

  // STATE
  logic [MC_PORT_W-1:0] target_port_q;
  logic [ONU_W-1:0] target_onu_q;
  logic target_bcast_q;
  logic target_slot_q;
  logic [MSG_LEN_W-1:0] msg_length_q;
  lve_dir_e msg_dir_q;
  logic msg_mic8_q;
  logic [CONTEXT_W-1:0] context_q;  // MC_CTX0[23:0] to MC_CTX3
  logic [31:0] mic0_q;
  logic [31:0] mic1_q;
  lve_result_e result_q;
  logic result_recorded_q;
  logic [ECC_COUNT_W-1:0] mic_fails_q;
  logic [ECC_COUNT_W-1:0] sk_corrected_q;
  logic [ECC_COUNT_W-1:0] sk_uncorrectable_q;
  lve_sk_ev_t sk_last_q;
  logic sk_last_recorded_q;
  logic [ECC_COUNT_W-1:0] sk_passes_q;

  // DECODE
  logic secure_only;
  logic mic_hit;
  logic buf_setup;
  logic buf_setup_q;  // the row was read in the setup phase
  logic buf_write;

  always_comb begin
    read_data_o = '0;
    hit_o       = 1'b1;
    writable_o  = 1'b1;
    secure_only = 1'b1;
    unique case (paddr_i)
      ADDR_MC_TARGET:
      read_data_o = {
        15'd0, target_slot_q, target_bcast_q, target_onu_q, 5'd0, target_port_q
      };
      ADDR_MC_MSG: read_data_o = {11'd0, msg_mic8_q, 3'd0, msg_dir_q, 4'd0, msg_length_q};
      ADDR_MC_CTX0: read_data_o = {8'd0, context_q[CONTEXT_W-1-:24]};
      ADDR_MC_CTX1: read_data_o = context_q[95:64];
      ADDR_MC_CTX2: read_data_o = context_q[63:32];
      ADDR_MC_CTX3: read_data_o = context_q[31:0];
      ADDR_MIC0: read_data_o = mic0_q;
      ADDR_MIC1: read_data_o = mic1_q;
      ADDR_MC_RESULT: begin
        read_data_o = {23'd0, result_recorded_q, 3'd0, result_q};
        writable_o  = 1'b0;
        secure_only = 1'b0;
      end
      ADDR_MIC_FAILS: begin
        read_data_o = mic_fails_q;
        writable_o  = 1'b0;
        secure_only = 1'b0;
      end
      ADDR_SK_CORR: begin
        read_data_o = sk_corrected_q;
        writable_o  = 1'b0;
        secure_only = 1'b0;
      end
      ADDR_SK_UNCORR: begin
        read_data_o = sk_uncorrectable_q;
        writable_o  = 1'b0;
        secure_only = 1'b0;
      end
      ADDR_SK_LAST: begin
        read_data_o = {
          sk_last_recorded_q,
          17'd0,
          sk_last_q.src,
          sk_last_q.uncorrectable,
          sk_last_q.halves,
          sk_last_q.row
        };
        writable_o  = 1'b0;
        secure_only = 1'b0;
      end
      ADDR_SK_PASSES: begin
        read_data_o = sk_passes_q;
        writable_o  = 1'b0;
        secure_only = 1'b0;
      end
      default: begin
        // Word 2r is the high half of buffer row r.
        if (buf_hit) begin
          read_data_o = paddr_i[2] ? buf_rdata_i[31:0] : buf_rdata_i[63:32];
        end else begin
          hit_o       = 1'b0;
          writable_o  = 1'b0;
          secure_only = 1'b0;
        end
      end
    endcase
  end

  assign mic_hit = (paddr_i == ADDR_MIC0) || (paddr_i == ADDR_MIC1);

  // A buffer access whose setup phase found the buffer locked is refused too, because its
  // row was never read. A refused read returns zero, so the caller drops the read data.
  assign refused_o = hit_o && ((secure_only && !secure) || (buf_hit && (locked || !buf_setup_q))
                             || (pwrite_i && mic_hit && msg_busy_i));

  // ARGUMENT REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_port_q  <= '0;
      target_onu_q   <= '0;
      target_bcast_q <= 1'b0;
      target_slot_q  <= 1'b0;
      msg_length_q   <= '0;
      msg_dir_q      <= DIR_DS;
      msg_mic8_q     <= 1'b0;
      context_q      <= '0;
    end else if (write_ok_i) begin
      unique case (paddr_i)
        ADDR_MC_TARGET: begin
          target_port_q  <= pwdata_i[MC_PORT_W-1:0];
          target_onu_q   <= pwdata_i[TARGET_ONU_LO+:ONU_W];
          target_bcast_q <= pwdata_i[TARGET_BCAST];
          target_slot_q  <= pwdata_i[TARGET_SLOT];
        end
        ADDR_MC_MSG: begin
          msg_length_q <= pwdata_i[MSG_LEN_W-1:0];
          msg_dir_q    <= lve_dir_e'(pwdata_i[MSG_DIR]);
          msg_mic8_q   <= pwdata_i[MSG_MIC8];
        end
        ADDR_MC_CTX0: context_q[CONTEXT_W-1-:24] <= pwdata_i[23:0];
        ADDR_MC_CTX1: context_q[95:64] <= pwdata_i;
        ADDR_MC_CTX2: context_q[63:32] <= pwdata_i;
        ADDR_MC_CTX3: context_q[31:0] <= pwdata_i;
        default:      ;
      endcase
    end
  end

  always_comb begin
    args_o               = '0;
    args_o.port          = target_port_q;
    args_o.onu           = target_onu_q;
    args_o.dir           = msg_dir_q;
    args_o.length        = msg_length_q;
    args_o.mic8          = msg_mic8_q;
    args_o.context_bytes = context_q;
    args_o.mic           = {mic0_q, mic1_q};
  end

  assign bcast_o = target_bcast_q;
  assign slot_o  = target_slot_q;

  // MIC REGISTERS
  // A MIC generate and a MIC write never meet, because the write is refused while the command runs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mic0_q <= '0;
      mic1_q <= '0;
    end else if (mic_load_i) begin
      mic0_q <= mic_i[63:32];
      mic1_q <= mic_i[31:0];
    end else if (write_ok_i && (paddr_i == ADDR_MIC0)) begin
      mic0_q <= pwdata_i;
    end else if (write_ok_i && (paddr_i == ADDR_MIC1)) begin
      mic1_q <= pwdata_i;
    end
  end

  // RESULT AND MIC FAILURES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q          <= RES_OK;
      result_recorded_q <= 1'b0;
      mic_fails_q       <= '0;
    end else begin
      if (result_valid_i) begin
        result_q          <= result_i;
        result_recorded_q <= 1'b1;
      end
      if (mic_fail_i && (mic_fails_q != COUNT_MAX)) begin
        mic_fails_q <= mic_fails_q + 1'b1;
      end
    end
  end

  // MESSAGE BUFFER
  // The row is read in the setup phase and, for a write, written back merged in the access
  // phase, because the buffer has no write mask.
  assign buf_setup   = psel_i && !penable_i && buf_hit && secure && !locked;
  assign buf_write   = write_ok_i && buf_hit;
  assign buf_req_o   = buf_setup || buf_write;
  assign buf_we_o    = buf_write;
  assign buf_addr_o  = paddr_i[10:3];
  assign buf_wdata_o = paddr_i[2] ? {buf_rdata_i[63:32], pwdata_i} : {pwdata_i, buf_rdata_i[31:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_setup_q <= 1'b0;
    end else begin
      buf_setup_q <= buf_setup;
    end
  end

  // SESSION-KEY COUNTS
  // Events are registered on entry, as the key store events are.
  logic sk_valid_q;
  lve_sk_ev_t sk_q;
  logic sk_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sk_valid_q <= 1'b0;
      sk_q       <= '0;
      sk_pass_q  <= 1'b0;
    end else begin
      sk_valid_q <= sk_valid_i;
      sk_q       <= sk_i;
      sk_pass_q  <= sk_pass_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sk_corrected_q     <= '0;
      sk_uncorrectable_q <= '0;
      sk_last_q          <= '0;
      sk_last_recorded_q <= 1'b0;
      sk_passes_q        <= '0;
    end else begin
      if (sk_valid_q) begin
        sk_last_q          <= sk_q;
        sk_last_recorded_q <= 1'b1;
        if (sk_q.uncorrectable) begin
          if (sk_uncorrectable_q != COUNT_MAX) begin
            sk_uncorrectable_q <= sk_uncorrectable_q + 1'b1;
          end
        end else if (sk_corrected_q != COUNT_MAX) begin
          sk_corrected_q <= sk_corrected_q + 1'b1;
        end
      end
      if (sk_pass_q) begin
        sk_passes_q <= sk_passes_q + 1'b1;
      end
    end
  end

  assign sk_corrected_o = sk_valid_q && !sk_q.uncorrectable;
  assign sk_poisoned_o  = sk_valid_q && sk_q.uncorrectable;

  // ASSERTIONS
`ifndef SYNTHESIS
  no_buffer_access_locked_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_req_o |-> !locked);

  buffer_access_secure_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_req_o |-> secure);

  buffer_write_in_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_we_o |-> psel_i && penable_i);

  refused_write_no_effect_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refused_o |-> !write_ok_i);

  mic_held_in_message_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    msg_busy_i && !mic_load_i |=> $stable(mic0_q) && $stable(mic1_q));

  mic_fails_saturate_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mic_fails_q == COUNT_MAX |=> mic_fails_q == COUNT_MAX);

  sk_event_sane_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sk_valid_i |-> (sk_i.halves != '0) && (32'(sk_i.row) < CFG.ports * CFG.onus));

  sk_corrected_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sk_valid_q && !sk_q.uncorrectable && (sk_corrected_q != COUNT_MAX)
    |=> sk_corrected_q == $past(
      sk_corrected_q
  ) + 1'b1);

  sk_uncorrectable_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sk_valid_q && sk_q.uncorrectable && (sk_uncorrectable_q != COUNT_MAX)
    |=> sk_uncorrectable_q == $past(
      sk_uncorrectable_q
  ) + 1'b1);

  sk_counts_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !sk_valid_q |=> $stable(sk_corrected_q) && $stable(sk_uncorrectable_q));
`endif

endmodule
