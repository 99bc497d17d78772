// APB4 registers, command issue and interrupt status of the engine.
module lve_apb_regs
  import lve_pkg::*;
#(
    parameter lve_cfg_t CFG = LVE_CFG_DEFAULT,
    parameter type mc_req_t = lve_mc_req_t,
    parameter type mc_rsp_t = lve_mc_rsp_t,
    localparam int unsigned CLS_W = $bits(lve_err_e)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              psel_i,
    input  logic                              penable_i,
    input  logic                              pwrite_i,
    input  logic            [           11:0] paddr_i,
    input  logic            [           31:0] pwdata_i,
    input  logic            [            3:0] pstrb_i,
    input  logic            [            2:0] pprot_i,
    output logic            [           31:0] prdata_o,
    output logic                              pready_o,
    output logic                              pslverr_o,
    input  logic                              ready_i,
    input  logic                              selftest_done_i,
    input  logic                              selftest_fail_i,
    input  logic                              zeroizing_i,
    output logic            [FRAME_LEN_W-1:0] frame_len_ds_o,
    output logic            [FRAME_LEN_W-1:0] frame_len_us_o,
    output logic            [NUM_CLASSES-1:0] rx_policy_o,
    output logic            [  CFG.ports-1:0] cmd_valid_o,
    output lve_cmd_t                          cmd_o,
    input  logic            [  CFG.ports-1:0] cmd_ready_i,
    input  logic            [  CFG.ports-1:0] rsp_valid_i,
    input  lve_cmd_rsp_t                      rsp_i          [    CFG.ports],
    input  logic            [     STAT_W-1:0] issued_i       [CFG.pipelines],
    output logic                              cnt_snap_o,
    output lve_pd_t                           cnt_pd_o,
    output logic            [      CLS_W-1:0] cnt_cls_o,
    input  logic            [     STAT_W-1:0] cnt_frags_i,
    input  logic            [     STAT_W-1:0] cnt_bytes_i,
    input  logic            [NUM_CLASSES-1:1] counted_i,
    output lve_scrub_cfg_t                    scrub_cfg_o,
    output lve_ecc_inject_t                   inject_o       [    CFG.ports],
    input  logic            [  CFG.ports-1:0] inject_done_i,
    input  logic            [  CFG.ports-1:0] ecc_valid_i,
    input  lve_ecc_ev_t                       ecc_i          [    CFG.ports],
    input  logic            [  CFG.ports-1:0] scrub_pass_i,
    output logic                              mc_req_valid_o,
    output mc_req_t                           mc_req_o,
    input  logic                              mc_rsp_valid_i,
    input  mc_rsp_t                           mc_rsp_i,
    input  logic                              mc_busy_i,
    input  logic                              buf_locked_i,
    output logic                              buf_req_o,
    output logic                              buf_we_o,
    output logic            [  BUF_ROW_W-1:0] buf_addr_o,
    output logic            [ BUF_DATA_W-1:0] buf_wdata_o,
    input  logic            [ BUF_DATA_W-1:0] buf_rdata_i,
    input  logic                              sk_valid_i,
    input  lve_sk_ev_t                        sk_i,
    input  logic                              sk_pass_i,
    input  logic                              seeded_i,
    output logic                              seed_take_o,
    output logic            [     SEED_W-1:0] seed_o,
    output logic                              irq_o
);

  // ADDRESS MAP
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_VERSION = 12'h004;
  localparam logic [11:0] ADDR_CONFIG = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_FRAME_LEN_DS = 12'h010;
  localparam logic [11:0] ADDR_FRAME_LEN_US = 12'h014;
  localparam logic [11:0] ADDR_GRACE = 12'h018;
  localparam logic [11:0] ADDR_RX_POLICY = 12'h01C;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h020;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] ADDR_CMD = 12'h030;
  localparam logic [11:0] ADDR_CMD_STATUS = 12'h034;
  localparam logic [11:0] ADDR_CMD_PORT_ID = 12'h038;
  localparam logic [11:0] ADDR_CMD_ENTRY = 12'h03C;
  localparam logic [11:0] ADDR_CMD_FRAME_LO = 12'h040;
  localparam logic [11:0] ADDR_CMD_FRAME_HI = 12'h044;
  localparam logic [11:0] ADDR_CMD_READ = 12'h048;
  localparam logic [11:0] ADDR_KEY0 = 12'h050;
  localparam logic [11:0] ADDR_KEY1 = 12'h054;
  localparam logic [11:0] ADDR_KEY2 = 12'h058;
  localparam logic [11:0] ADDR_KEY3 = 12'h05C;
  localparam logic [11:0] ADDR_SNAP = 12'h060;
  localparam logic [11:0] ADDR_SNAP_CYCLES_LO = 12'h064;
  localparam logic [11:0] ADDR_SNAP_CYCLES_HI = 12'h068;
  localparam logic [11:0] ADDR_PIPE_BASE = 12'h070;
  localparam logic [11:0] ADDR_CNT_SEL = 12'h0A0;
  localparam logic [11:0] ADDR_CNT_FRAGS_LO = 12'h0A4;
  localparam logic [11:0] ADDR_CNT_FRAGS_HI = 12'h0A8;
  localparam logic [11:0] ADDR_CNT_BYTES_LO = 12'h0AC;
  localparam logic [11:0] ADDR_CNT_BYTES_HI = 12'h0B0;
  localparam logic [11:0] ADDR_SEED0 = 12'h1B8;
  localparam logic [11:0] ADDR_SEED1 = 12'h1BC;
  localparam logic [11:0] ADDR_SEED2 = 12'h1C0;
  localparam logic [11:0] ADDR_SEED3 = 12'h1C4;

  localparam int unsigned PIPE_STRIDE = 8;
  localparam logic [11:0] PIPE_SPAN = 12'(PIPE_STRIDE * MAX_PIPELINES);
  localparam logic [11:0] SEED_SPAN = 12'(4 * SEED_WORDS);

  // CONSTANTS
  localparam logic [31:0] ID_VALUE = 32'h4C56_4530;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0601;
  // The frame length registers keep bits 18:3 only. Every value they can hold
  // is then a multiple of 8 no larger than MAX_FRAME_LEN, so that no fragment
  // inside a frame can take the next high-water index to 2^16.
  localparam int unsigned FRAME_LEN_REG_W = $clog2(MAX_FRAME_LEN + 1);  // register field
  localparam int unsigned FRAME_WORDS_W = FRAME_LEN_REG_W - 3;
  localparam logic [FRAME_WORDS_W-1:0] FRAME_LEN_RESET = FRAME_WORDS_W'(MAX_FRAME_LEN / 8);
  localparam logic [GRACE_W-1:0] GRACE_RESET = GRACE_W'(1);
  localparam int unsigned IRQ_SELFTEST = 12;
  localparam int unsigned IRQ_CMD_DONE = 13;
  localparam int unsigned IRQ_CORRECTED = 14;
  localparam int unsigned IRQ_POISONED = 15;
  localparam int unsigned IRQ_MIC_MISMATCH = 16;
  localparam int unsigned IRQ_W = IRQ_MIC_MISMATCH + 1;
  localparam int unsigned POLICY_LO = int'(ERR_HEADER);
  localparam int unsigned POLICY_HI = int'(ERR_REUSE);
  localparam int unsigned HI_W = STAT_W - 32;

  // ACCESS
  logic access;
  logic write;
  logic secure;

  // PREADY follows the synchronized reset. Every register is still in reset
  // while it is low, so the access decode does not need to look at it.
  assign pready_o = rst_ni;
  assign access   = psel_i && penable_i;
  assign write    = access && pwrite_i;
  assign secure   = pprot_i[0] && !pprot_i[1];

  // STATE
  logic [FRAME_WORDS_W-1:0] frame_len_ds_q;  // in 8-byte words
  logic [FRAME_WORDS_W-1:0] frame_len_us_q;
  logic [GRACE_W-1:0] grace_q;
  logic [POLICY_HI:POLICY_LO] policy_q;
  logic [IRQ_W-1:1] irq_status_q;
  logic [IRQ_W-1:1] irq_enable_q;
  logic [PORT_ID_W-1:0] arg_port_id_q;
  logic [ONU_W-1:0] arg_onu_q;
  logic arg_bcast_q;
  logic arg_encrypt_q;
  logic arg_slot_q;
  logic [FCNT_W-1:0] arg_frame_q;
  logic [STAT_W-1:0] cycles_q;
  logic [STAT_W-1:0] snap_cycles_q;
  logic [STAT_W-1:0] snap_pipe_q[CFG.pipelines];
  logic [7:0] cnt_sel_q;
  logic cnt_snap_q;
  logic selftest_fail_q;

  // COMMAND STATUS
  logic cmd_busy;
  logic cmd_done;
  lve_result_e cmd_result;
  logic [31:0] read_word;

  // DECODE
  logic mc_hit;
  logic mc_writable;
  logic mc_refused;
  logic [31:0] mc_read_data;
  logic [31:0] read_data;
  logic mapped;
  logic writable;
  logic [11:0] pipe_offset;
  logic [2:0] pipe_index;
  logic [31:0] pipe_word;
  logic ecc_hit;
  logic ecc_writable;
  logic [31:0] ecc_read_data;
  logic seed_hit;
  logic [1:0] seed_index;  // SEED0 to SEED3
  logic [11:0] seed_offset;

  assign pipe_offset = paddr_i - ADDR_PIPE_BASE;
  assign pipe_index  = pipe_offset[5:3];
  assign seed_offset = paddr_i - ADDR_SEED0;
  assign seed_index  = seed_offset[3:2];
  assign seed_hit    = CFG.masked && (seed_offset < SEED_SPAN) && (seed_offset[1:0] == 2'd0);

  always_comb begin
    pipe_word = '0;
    for (int pipe = 0; pipe < int'(CFG.pipelines); pipe++) begin
      if (pipe_index == 3'(pipe)) begin
        pipe_word = pipe_offset[2] ? 32'(snap_pipe_q[pipe][STAT_W-1:32]) : snap_pipe_q[pipe][31:0];
      end
    end
  end

  always_comb begin
    read_data = '0;
    mapped    = 1'b1;
    writable  = 1'b0;
    unique case (paddr_i)
      ADDR_ID: read_data = ID_VALUE;
      ADDR_VERSION: read_data = VERSION_VALUE;
      ADDR_CONFIG:
      read_data = {
        16'd0,
        CFG.masked,
        5'(CFG.beat_bytes),
        1'b0,
        CFG.role == ROLE_ONU,
        4'(CFG.pipelines),
        4'(CFG.ports)
      };
      ADDR_STATUS:
      read_data = {
        26'd0,
        CFG.masked && seeded_i,
        zeroizing_i,
        cmd_busy,
        selftest_fail_i,
        selftest_done_i,
        ready_i
      };
      ADDR_FRAME_LEN_DS: begin
        read_data = 32'({frame_len_ds_q, 3'b000});
        writable  = 1'b1;
      end
      ADDR_FRAME_LEN_US: begin
        read_data = 32'({frame_len_us_q, 3'b000});
        writable  = 1'b1;
      end
      ADDR_GRACE: begin
        read_data = 32'(grace_q);
        writable  = 1'b1;
      end
      ADDR_RX_POLICY: begin
        read_data[POLICY_HI:POLICY_LO] = policy_q;
        writable = 1'b1;
      end
      ADDR_IRQ_STATUS: begin
        read_data[IRQ_W-1:1] = irq_status_q;
        writable = 1'b1;
      end
      ADDR_IRQ_ENABLE: begin
        read_data[IRQ_W-1:1] = irq_enable_q;
        writable = 1'b1;
      end
      ADDR_CMD: writable = 1'b1;
      ADDR_CMD_STATUS: read_data = {19'd0, cmd_result, 6'd0, cmd_done, cmd_busy};
      ADDR_CMD_PORT_ID: begin
        read_data = 32'(arg_port_id_q);
        writable  = 1'b1;
      end
      ADDR_CMD_ENTRY: begin
        read_data = {19'd0, arg_slot_q, 2'd0, arg_encrypt_q, arg_bcast_q, 1'b0, arg_onu_q};
        writable  = 1'b1;
      end
      ADDR_CMD_FRAME_LO: begin
        read_data = arg_frame_q[31:0];
        writable  = 1'b1;
      end
      ADDR_CMD_FRAME_HI: begin
        read_data = 32'(arg_frame_q[FCNT_W-1:32]);
        writable  = 1'b1;
      end
      ADDR_CMD_READ: read_data = read_word;
      ADDR_KEY0, ADDR_KEY1, ADDR_KEY2, ADDR_KEY3: writable = 1'b1;
      ADDR_SNAP: writable = 1'b1;
      ADDR_SNAP_CYCLES_LO: read_data = snap_cycles_q[31:0];
      ADDR_SNAP_CYCLES_HI: read_data = 32'(snap_cycles_q[STAT_W-1:32]);
      ADDR_CNT_SEL: begin
        read_data = 32'(cnt_sel_q);
        writable  = 1'b1;
      end
      ADDR_CNT_FRAGS_LO: read_data = cnt_frags_i[31:0];
      ADDR_CNT_FRAGS_HI: read_data = 32'(cnt_frags_i[STAT_W-1:32]);
      ADDR_CNT_BYTES_LO: read_data = cnt_bytes_i[31:0];
      ADDR_CNT_BYTES_HI: read_data = 32'(cnt_bytes_i[STAT_W-1:32]);
      // The SEED words exist in a masked build only and read zero there.
      ADDR_SEED0, ADDR_SEED1, ADDR_SEED2, ADDR_SEED3: begin
        mapped   = CFG.masked;
        writable = 1'b1;
      end
      default: begin
        // Counters of absent pipelines and ports are mapped and read zero.
        if ((pipe_offset < PIPE_SPAN) && (pipe_offset[1:0] == 2'd0)) begin
          read_data = pipe_word;
        end else if (ecc_hit) begin
          read_data = ecc_read_data;
          writable  = ecc_writable;
        end else if (mc_hit) begin
          read_data = mc_read_data;
          writable  = mc_writable;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // COMMAND WIRES
  logic cmd_ended;
  logic cmd_refused;
  logic msg_busy;
  logic [MC_PORT_W-1:0] mc_port;
  logic [ONU_W-1:0] mc_onu;
  logic mc_bcast;
  logic mc_slot;
  logic [MSG_LEN_W-1:0] mc_length;
  logic mic_load;
  logic mic_fail;
  logic mc_result_valid;
  lve_result_e mc_result;
  logic sk_corrected;
  logic sk_poisoned;
  logic mc_start;
  lve_cmd_op_e start_op;
  logic [MC_PORT_W-1:0] start_port;
  lve_ecc_inject_t session_inject;
  logic [KEY_W-1:0] key_words;
  logic inject_write;
  logic inject_session;
  logic [CFG.ports-1:0] inject_armed;
  logic [1:0] inject_flip;
  logic [ECC_POS_W-1:0] inject_pos_b;
  logic [ECC_POS_W-1:0] inject_pos_a;
  logic [CFG.ports-1:0] inject_disarm;
  logic ecc_corrected;
  logic ecc_poisoned;

  // ERRORS
  logic cmd_hit;
  logic key_hit;
  logic write_error;
  logic read_error;
  logic write_ok;
  logic seed_write;
  logic seed_refused;

  assign cmd_hit = (paddr_i == ADDR_CMD);
  assign key_hit = (paddr_i[11:4] == ADDR_KEY0[11:4]) && (paddr_i[1:0] == 2'd0);

  assign write_error = !mapped || !writable || (pstrb_i != 4'hF) || (cmd_hit && cmd_refused)
                     || (key_hit && !secure) || (seed_hit && (!secure || seed_refused))
                     || mc_refused;
  assign read_error = !mapped || mc_refused;

  assign write_ok = write && !write_error;
  assign seed_write = write_ok && seed_hit;
  assign pslverr_o = pready_o && access && (pwrite_i ? write_error : read_error);
  assign prdata_o = (pready_o && access && !pwrite_i && !read_error) ? read_data : '0;

  // MANAGEMENT REGISTERS
  lve_apb_mc #(
      .CFG  (CFG),
      .req_t(mc_req_t)
  ) u_apb_mc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .secure_i      (secure),
      .write_ok_i    (write_ok),
      .msg_busy_i    (msg_busy),
      .hit_o         (mc_hit),
      .writable_o    (mc_writable),
      .refused_o     (mc_refused),
      .read_data_o   (mc_read_data),
      .port_o        (mc_port),
      .onu_o         (mc_onu),
      .bcast_o       (mc_bcast),
      .slot_o        (mc_slot),
      .length_o      (mc_length),
      .mic_load_i    (mic_load),
      .mic_i         (mc_rsp_i.mic),
      .mic_fail_i    (mic_fail),
      .result_valid_i(mc_result_valid),
      .result_i      (mc_result),
      .buf_locked_i  (buf_locked_i),
      .buf_req_o     (buf_req_o),
      .buf_we_o      (buf_we_o),
      .buf_addr_o    (buf_addr_o),
      .buf_wdata_o   (buf_wdata_o),
      .buf_rdata_i   (buf_rdata_i),
      .sk_valid_i    (sk_valid_i),
      .sk_i          (sk_i),
      .sk_pass_i     (sk_pass_i),
      .sk_corrected_o(sk_corrected),
      .sk_poisoned_o (sk_poisoned),
      .start_i       (mc_start),
      .start_op_i    (start_op),
      .start_port_i  (start_port),
      .key_i         (key_words),
      .inject_i      (session_inject),
      .rsp_valid_i   (mc_rsp_valid_i),
      .req_valid_o   (mc_req_valid_o),
      .req_o         (mc_req_o)
  );

  // CONFIGURATION REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_len_ds_q <= FRAME_LEN_RESET;
      frame_len_us_q <= FRAME_LEN_RESET;
      grace_q        <= GRACE_RESET;
      policy_q       <= '0;
      irq_enable_q   <= '0;
      arg_port_id_q  <= '0;
      arg_onu_q      <= '0;
      arg_bcast_q    <= 1'b0;
      arg_encrypt_q  <= 1'b0;
      arg_slot_q     <= 1'b0;
      arg_frame_q    <= '0;
      cnt_sel_q      <= '0;
    end else if (write_ok) begin
      unique case (paddr_i)
        ADDR_FRAME_LEN_DS: frame_len_ds_q <= pwdata_i[FRAME_LEN_REG_W-1:3];
        ADDR_FRAME_LEN_US: frame_len_us_q <= pwdata_i[FRAME_LEN_REG_W-1:3];
        ADDR_GRACE:        grace_q <= pwdata_i[GRACE_W-1:0];
        ADDR_RX_POLICY:    policy_q <= pwdata_i[POLICY_HI:POLICY_LO];
        ADDR_IRQ_ENABLE:   irq_enable_q <= pwdata_i[IRQ_W-1:1];
        ADDR_CMD_PORT_ID:  arg_port_id_q <= pwdata_i[PORT_ID_W-1:0];
        ADDR_CMD_ENTRY: begin
          arg_onu_q     <= pwdata_i[ONU_W-1:0];
          arg_bcast_q   <= pwdata_i[8];
          arg_encrypt_q <= pwdata_i[9];
          arg_slot_q    <= pwdata_i[12];
        end
        ADDR_CMD_FRAME_LO: arg_frame_q[31:0] <= pwdata_i;
        ADDR_CMD_FRAME_HI: arg_frame_q[FCNT_W-1:32] <= pwdata_i[HI_W-1:0];
        ADDR_CNT_SEL:      cnt_sel_q <= pwdata_i[7:0];
        default:           ;
      endcase
    end
  end

  assign frame_len_ds_o = FRAME_LEN_W'({frame_len_ds_q, 3'b000});
  assign frame_len_us_o = FRAME_LEN_W'({frame_len_us_q, 3'b000});

  always_comb begin
    rx_policy_o = '0;
    rx_policy_o[POLICY_HI:POLICY_LO] = policy_q;
  end

  // ECC REGISTERS
  lve_apb_ecc #(
      .CFG(CFG)
  ) u_apb_ecc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .write_ok_i      (write_ok),
      .hit_o           (ecc_hit),
      .writable_o      (ecc_writable),
      .read_data_o     (ecc_read_data),
      .scrub_cfg_o     (scrub_cfg_o),
      .inject_o        (inject_o),
      .inject_done_i   (inject_done_i),
      .disarm_i        (inject_disarm),
      .inject_write_o  (inject_write),
      .inject_session_o(inject_session),
      .inject_armed_o  (inject_armed),
      .inject_flip_o   (inject_flip),
      .inject_pos_b_o  (inject_pos_b),
      .inject_pos_a_o  (inject_pos_a),
      .ecc_valid_i     (ecc_valid_i),
      .ecc_i           (ecc_i),
      .scrub_pass_i    (scrub_pass_i),
      .corrected_o     (ecc_corrected),
      .poisoned_o      (ecc_poisoned)
  );

  // COMMAND FLOW
  lve_apb_cmd #(
      .CFG     (CFG),
      .mc_req_t(mc_req_t),
      .mc_rsp_t(mc_rsp_t)
  ) u_apb_cmd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .pwdata_i         (pwdata_i),
      .key_index_i      (paddr_i[3:2]),
      .secure_i         (secure),
      .write_ok_i       (write_ok),
      .cmd_hit_i        (cmd_hit),
      .key_hit_i        (key_hit),
      .ready_i          (ready_i),
      .selftest_done_i  (selftest_done_i),
      .seeded_i         (seeded_i),
      .seed_write_i     (seed_write),
      .seed_index_i     (seed_index),
      .seed_refused_o   (seed_refused),
      .seed_take_o      (seed_take_o),
      .seed_o           (seed_o),
      .arg_port_id_i    (arg_port_id_q),
      .arg_onu_i        (arg_onu_q),
      .arg_bcast_i      (arg_bcast_q),
      .arg_encrypt_i    (arg_encrypt_q),
      .arg_slot_i       (arg_slot_q),
      .arg_frame_i      (arg_frame_q),
      .grace_i          (grace_q),
      .mc_port_i        (mc_port),
      .mc_onu_i         (mc_onu),
      .mc_bcast_i       (mc_bcast),
      .mc_slot_i        (mc_slot),
      .mc_length_i      (mc_length),
      .inject_write_i   (inject_write),
      .inject_session_i (inject_session),
      .inject_armed_i   (inject_armed),
      .inject_flip_i    (inject_flip),
      .inject_pos_b_i   (inject_pos_b),
      .inject_pos_a_i   (inject_pos_a),
      .session_inject_o (session_inject),
      .disarm_o         (inject_disarm),
      .refused_o        (cmd_refused),
      .msg_busy_o       (msg_busy),
      .busy_o           (cmd_busy),
      .done_o           (cmd_done),
      .result_o         (cmd_result),
      .read_word_o      (read_word),
      .ended_o          (cmd_ended),
      .cmd_valid_o      (cmd_valid_o),
      .cmd_o            (cmd_o),
      .cmd_ready_i      (cmd_ready_i),
      .rsp_valid_i      (rsp_valid_i),
      .rsp_i            (rsp_i),
      .mc_start_o       (mc_start),
      .start_op_o       (start_op),
      .start_port_o     (start_port),
      .key_o            (key_words),
      .mic_load_o       (mic_load),
      .mic_fail_o       (mic_fail),
      .mc_result_valid_o(mc_result_valid),
      .mc_result_o      (mc_result),
      .mc_req_valid_i   (mc_req_valid_o),
      .mc_req_i         (mc_req_o),
      .mc_rsp_valid_i   (mc_rsp_valid_i),
      .mc_rsp_i         (mc_rsp_i),
      .mc_busy_i        (mc_busy_i)
  );

  // INTERRUPTS
  logic [IRQ_W-1:1] irq_set;
  logic [IRQ_W-1:1] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_SELFTEST-1:1] = counted_i[IRQ_SELFTEST-1:1];
    irq_set[IRQ_SELFTEST] = selftest_fail_i && !selftest_fail_q;
    irq_set[IRQ_CMD_DONE] = cmd_ended;
    irq_set[IRQ_CORRECTED] = ecc_corrected || sk_corrected;
    irq_set[IRQ_POISONED] = ecc_poisoned || sk_poisoned;
    irq_set[IRQ_MIC_MISMATCH] = mic_fail;
  end

  assign irq_clear = (write_ok && (paddr_i == ADDR_IRQ_STATUS)) ? pwdata_i[IRQ_W-1:1] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q    <= '0;
      selftest_fail_q <= 1'b0;
    end else begin
      irq_status_q    <= (irq_status_q & ~irq_clear) | irq_set;
      selftest_fail_q <= selftest_fail_i;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // SNAPSHOTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q      <= '0;
      snap_cycles_q <= '0;
      for (int pipe = 0; pipe < int'(CFG.pipelines); pipe++) begin
        snap_pipe_q[pipe] <= '0;
      end
    end else begin
      cycles_q <= cycles_q + 1'b1;
      if (write_ok && (paddr_i == ADDR_SNAP)) begin
        snap_cycles_q <= cycles_q;
        snap_pipe_q   <= issued_i;
      end
    end
  end

  // The counter copy is requested a cycle after the CNT_SEL write, which is
  // still ahead of the earliest read that can follow it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_snap_q <= 1'b0;
    end else begin
      cnt_snap_q <= write_ok && (paddr_i == ADDR_CNT_SEL);
    end
  end

  assign cnt_snap_o = cnt_snap_q;
  assign cnt_pd_o   = cnt_sel_q[7:4];
  assign cnt_cls_o  = cnt_sel_q[3:0];

  // ASSERTIONS
`ifndef SYNTHESIS
  apb_enable_in_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i);

  apb_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && !penable_i |=> penable_i && $stable(
      {paddr_i, pwrite_i, pwdata_i, pstrb_i, pprot_i}
  ));

  mc_request_one_cycle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mc_req_valid_o |=> !mc_req_valid_o);

  if (!CFG.masked) begin : g_unmasked_checks
    no_seed_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !seed_take_o && (seed_o == '0) && !seed_hit);
  end
`endif

endmodule
