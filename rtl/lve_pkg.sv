// Configuration, stream, operation and keystream types shared by every unit.
package lve_pkg;

  // CONFIGURATION
  // The OLT transmits DS and receives US, the ONU the other way round.
  typedef enum logic {
    ROLE_OLT = 1'b0,
    ROLE_ONU = 1'b1
  } lve_role_e;

  typedef struct packed {
    lve_role_e   role;
    logic        masked;          // every AES S-box in four shares
    int unsigned ports;           // PON ports, each with DS and US
    int unsigned pipelines;       // AES-128 pipelines
    int unsigned beat_bytes;      // stream beat width, 8 or 16 bytes
    int unsigned onus;            // unicast key pairs per port
    int unsigned cls_rows;        // rows per classifier way
    int unsigned stash;           // classifier stash entries per port
    int unsigned latency;         // input beat to output beat
    int unsigned tx_fifo_depth;   // beats per transmit delay FIFO
    int unsigned rx_fifo_depth;   // beats per receive delay FIFO
    int unsigned tx_ring_depth;   // keystream blocks per transmit ring
    int unsigned rx_ring_depth;   // keystream blocks per receive ring
    int unsigned tx_records;      // live transmit fragments per port
    int unsigned rx_records;      // live receive fragments per port
    int unsigned tx_decisions;    // transmit decisions held by a CB generator
    int unsigned rx_decisions;    // receive decisions held by a CB generator
    int unsigned op_queue_depth;  // per lane in front of the merge
    int unsigned tx_backlog;      // transmit blocks admitted and not yet granted, all ports
  } lve_cfg_t;

  localparam lve_cfg_t LVE_CFG_DEFAULT = '{
      role: ROLE_OLT,
      masked: 1'b0,
      ports: 8,
      pipelines: 4,
      beat_bytes: 8,
      onus: 128,
      cls_rows: 256,
      stash: 8,
      latency: 48,
      tx_fifo_depth: 64,
      rx_fifo_depth: 24,
      tx_ring_depth: 32,
      rx_ring_depth: 16,
      tx_records: 64,
      rx_records: 16,
      tx_decisions: 16,
      rx_decisions: 16,
      op_queue_depth: 4,
      tx_backlog: 48
  };

  // Builds of another size keep every other field of the default.
  function automatic lve_cfg_t cfg_sized(int unsigned ports, int unsigned pipelines);
    cfg_sized = LVE_CFG_DEFAULT;
    cfg_sized.ports = ports;
    cfg_sized.pipelines = pipelines;
  endfunction

  function automatic lve_cfg_t cfg_masked(lve_cfg_t cfg);
    cfg_masked = cfg;
    cfg_masked.masked = 1'b1;
  endfunction

  function automatic lve_cfg_t cfg_onu();
    cfg_onu = cfg_sized(1, 1);
    cfg_onu.role = ROLE_ONU;
    cfg_onu.masked = 1'b1;
    cfg_onu.onus = 1;
    cfg_onu.cls_rows = 16;
  endfunction

  // 25 Gb/s ports carry a whole keystream block in every beat.
  function automatic lve_cfg_t cfg_25g();
    cfg_25g = cfg_sized(4, 5);
    cfg_25g.beat_bytes = 16;
    cfg_25g.tx_ring_depth = 64;
    cfg_25g.rx_ring_depth = 24;
    cfg_25g.rx_records = 24;
    cfg_25g.rx_decisions = 24;
  endfunction

  localparam lve_cfg_t LVE_CFG_LAYOUT = cfg_sized(2, 2);
  localparam lve_cfg_t LVE_CFG_SMOKE = cfg_sized(1, 1);
  localparam lve_cfg_t LVE_CFG_SMOKE_MASKED = cfg_masked(LVE_CFG_SMOKE);
  localparam lve_cfg_t LVE_CFG_ONU = cfg_onu();
  localparam lve_cfg_t LVE_CFG_25G = cfg_25g();

  // FIXED WIDTHS
  // Struct fields are sized for the largest build; a configuration only
  // uses the low part of each index.
  localparam int unsigned MAX_PORTS = 8;
  localparam int unsigned MAX_PIPELINES = 5;
  localparam int unsigned MAX_PD = 2 * MAX_PORTS;
  localparam int unsigned MAX_BEAT_BYTES = 16;

  // Beats inside the engine are DATA_W wide. A build of 8-byte beats uses
  // the low half and keeps the rest zero.
  localparam int unsigned WORD_BYTES = 8;  // line word, the offset and padding unit
  localparam int unsigned DATA_W = 8 * MAX_BEAT_BYTES;
  localparam int unsigned KEEP_W = MAX_BEAT_BYTES;
  localparam int unsigned BLOCK_W = 128;
  localparam int unsigned KEY_W = 128;
  localparam int unsigned TUSER_W = 64;

  localparam int unsigned PORT_ID_W = 16;
  localparam int unsigned LEN_W = 14;  // payload bytes, 1 to 16,383
  localparam int unsigned OFFSET_W = 19;  // byte offset within the frame, a field of TUSER
  localparam int unsigned FRAME_LEN_W = 20;  // frame positions, also offset + length
  localparam int unsigned FRAG_BYTES_W = FRAME_LEN_W;  // bytes of a fragment, to MAX_FRAME_LEN
  localparam int unsigned FCNT_W = 48;
  localparam int unsigned FCNT_LOW_W = 4;
  localparam int unsigned ONU_W = 7;
  localparam int unsigned SLOT_W = ONU_W + 1;  // unicast key slot, {onu, slot}
  localparam int unsigned CB_INDEX_W = 24;
  localparam int unsigned HW_INDEX_W = 16;  // high-water next index, below 2^16 in every frame
  localparam int unsigned BLOCKS_W = 10;  // block number within a fragment
  localparam int unsigned REC_W = 6;
  localparam int unsigned RING_W = 6;
  localparam int unsigned PD_W = 4;
  localparam int unsigned STAMP_W = 8;
  localparam int unsigned GRACE_W = 8;
  localparam int unsigned STAT_W = 48;

  localparam int unsigned MAX_FRAME_LEN = 524280;
  localparam int unsigned MAX_FRAG_LEN = 16383;

  // RAM WRAPPERS
  // Arrays up to this size are kept as flops, larger ones map to macros.
  localparam int unsigned RAM_FLOP_MAX_BITS = 4096;

  // LATENCY BUDGET
  localparam int unsigned AES_LATENCY = 22;  // pipeline input to output, in cycles
  localparam int unsigned INTAKE_BEAT_DELAY = 2;  // input handshake to combine write port
  // A block that enters a pipeline no later than its first beat's input
  // cycle plus this offset is used by that beat without a miss.
  localparam int unsigned KS_DEADLINE_OFFSET = 23;

  // MASKING
  // A masked build carries the AES state and round key in four shares. The
  // generator gives one lve_mask_rand_t every cycle, and every pipeline and
  // the management core take the same bits in that cycle.
  localparam int unsigned SHARES = 4;
  localparam int unsigned ROUND_SBOXES = 20;  // 16 of the state, 4 of the key schedule
  localparam int unsigned SBOX_RANDOM_W = 24;  // refresh bits of one S-box layer
  localparam int unsigned REFRESH_W = ROUND_SBOXES * SBOX_RANDOM_W;
  localparam int unsigned SEED_W = 128;
  localparam int unsigned SEED_WORDS = SEED_W / 32;

  typedef logic [SHARES-1:0][BLOCK_W-1:0] lve_block_shares_t;
  typedef logic [SHARES-1:0][KEY_W-1:0] lve_key_shares_t;

  // Share 0 of an entry split is the value XOR the three masks.
  typedef struct packed {
    logic [SHARES-2:0][KEY_W-1:0]   key;      // masks of key shares 3 down to 1
    logic [SHARES-2:0][BLOCK_W-1:0] state;    // masks of state shares 3 down to 1
    logic [REFRESH_W-1:0]           refresh;  // S-box j takes bits 24j + 23 down to 24j
  } lve_mask_rand_t;

  localparam int unsigned MASK_RAND_W = $bits(lve_mask_rand_t);

  // DIRECTIONS AND PORT-DIRECTIONS
  // A direction is named by the line (DS, US). Framing, bursts and the
  // counter block follow the line direction, everything else follows whether
  // the build transmits or receives on it.
  typedef enum logic {
    DIR_DS = 1'b0,
    DIR_US = 1'b1
  } lve_dir_e;

  // pd = 2 * port + dir
  typedef logic [PD_W-1:0] lve_pd_t;

  function automatic logic dir_is_tx(lve_role_e role, lve_dir_e dir);
    return (role == ROLE_OLT) ? (dir == DIR_DS) : (dir == DIR_US);
  endfunction

  function automatic lve_dir_e tx_dir(lve_role_e role);
    return (role == ROLE_OLT) ? DIR_DS : DIR_US;
  endfunction

  function automatic lve_dir_e rx_dir(lve_role_e role);
    return (role == ROLE_OLT) ? DIR_US : DIR_DS;
  endfunction

  // Widths of one build's streams, and sizes of one direction's storage
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned cfg_data_w(lve_cfg_t cfg);
    return 8 * cfg.beat_bytes;
  endfunction

  function automatic int unsigned cfg_fifo_depth(lve_cfg_t cfg, lve_dir_e dir);
    return dir_is_tx(cfg.role, dir) ? cfg.tx_fifo_depth : cfg.rx_fifo_depth;
  endfunction

  function automatic int unsigned cfg_ring_depth(lve_cfg_t cfg, lve_dir_e dir);
    return dir_is_tx(cfg.role, dir) ? cfg.tx_ring_depth : cfg.rx_ring_depth;
  endfunction

  function automatic int unsigned cfg_records(lve_cfg_t cfg, lve_dir_e dir);
    return dir_is_tx(cfg.role, dir) ? cfg.tx_records : cfg.rx_records;
  endfunction

  function automatic int unsigned cfg_decisions(lve_cfg_t cfg, lve_dir_e dir);
    return dir_is_tx(cfg.role, dir) ? cfg.tx_decisions : cfg.rx_decisions;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ERROR CLASSES
  typedef enum logic [3:0] {
    ERR_NONE     = 4'd0,
    ERR_HEADER   = 4'd1,
    ERR_DESC     = 4'd2,
    ERR_FRAME    = 4'd3,
    ERR_BURST    = 4'd4,
    ERR_PORT_ID  = 4'd5,
    ERR_KEY      = 4'd6,
    ERR_REUSE    = 4'd7,
    ERR_LENGTH   = 4'd8,
    ERR_CONTRACT = 4'd9,
    ERR_DEADLINE = 4'd10,
    ERR_INIT     = 4'd11
  } lve_err_e;

  localparam int unsigned NUM_CLASSES = 12;

  // STREAM SIDEBAND
  // First beat of a fragment, in and out. The tail fields are zero on input
  // and on every output beat but the last.
  typedef struct packed {
    logic [1:0]            pad;
    logic                  err;        // tail: the fragment has an error class
    lve_err_e              err_class;  // tail
    logic [FCNT_LOW_W-1:0] fcnt_low;
    logic                  hdr_err;
    logic [1:0]            key_index;  // 0 clear, 1 slot A, 2 slot B, 3 reserved
    logic                  last_frag;
    logic [OFFSET_W-1:0]   offset;
    logic [LEN_W-1:0]      length;
    logic [PORT_ID_W-1:0]  port_id;
  } lve_desc_t;

  typedef enum logic {
    MARK_FRAME = 1'b0,
    MARK_BURST = 1'b1
  } lve_mark_kind_e;

  // A mark is a single null beat (TKEEP zero, TLAST high) at a packet start.
  typedef struct packed {
    lve_mark_kind_e    kind;
    logic [14:0]       pad;
    logic [FCNT_W-1:0] fcnt;  // frame mark
  } lve_frame_mark_t;

  typedef struct packed {
    lve_mark_kind_e      kind;
    logic [17:0]         pad;
    logic [ONU_W-1:0]    onu;
    logic [OFFSET_W-1:0] length;  // burst length in bytes
    logic [OFFSET_W-1:0] offset;  // burst start within the frame
  } lve_burst_mark_t;

  // Descriptor without its tail fields (err, err_class and pad)
  localparam int unsigned DESC_HEAD_W = FCNT_LOW_W + 1 + 2 + 1 + OFFSET_W + LEN_W + PORT_ID_W;

  typedef union packed {
    lve_desc_t          desc;
    lve_frame_mark_t    frame;
    lve_burst_mark_t    burst;
    logic [TUSER_W-1:0] bits;
  } lve_tuser_t;

  // CLASSIFIER
  typedef struct packed {
    logic                 valid;
    logic [PORT_ID_W-1:0] port_id;
    logic [ONU_W-1:0]     onu;
    logic                 bcast;
    logic                 encrypt;
  } lve_cls_entry_t;

  localparam int unsigned CLS_ENTRY_W = $bits(lve_cls_entry_t);
  localparam int unsigned CLS_WAYS = 4;
  localparam int unsigned CLS_ROW_W = 8;

  typedef enum logic [2:0] {
    CLS_LOOKUP = 3'd0,
    CLS_INSERT = 3'd1,
    CLS_DELETE = 3'd2,
    CLS_MODIFY = 3'd3,
    CLS_READ   = 3'd4,
    CLS_CLEAR  = 3'd5   // clear row req_row_i of every way and that stash entry
  } lve_cls_op_e;

  localparam int unsigned CLS_LATENCY = 3;  // request to response, in cycles

  // H3 hash of a port ID per way: XOR of H3_Q[way][i] over the bits i set in the port ID.
  typedef logic [CLS_ROW_W-1:0] lve_h3_row_t;

  localparam lve_h3_row_t H3_Q[CLS_WAYS][PORT_ID_W] = '{
      '{
          8'h3a,
          8'hc5,
          8'h71,
          8'h9e,
          8'h2d,
          8'hb4,
          8'h58,
          8'he7,
          8'h16,
          8'hab,
          8'h4f,
          8'hd2,
          8'h83,
          8'h6c,
          8'hf9,
          8'h25
      },
      '{
          8'hd1,
          8'h4b,
          8'ha6,
          8'h1f,
          8'he8,
          8'h73,
          8'h9c,
          8'h35,
          8'hca,
          8'h57,
          8'h2e,
          8'hb9,
          8'h64,
          8'hf3,
          8'h08,
          8'h8d
      },
      '{
          8'h6f,
          8'hb2,
          8'h19,
          8'hc4,
          8'h7d,
          8'h26,
          8'he1,
          8'h5a,
          8'ha3,
          8'h3e,
          8'hd5,
          8'h48,
          8'h97,
          8'h0b,
          8'h7c,
          8'hf6
      },
      '{
          8'h94,
          8'h2f,
          8'hdb,
          8'h63,
          8'h0e,
          8'hc7,
          8'h35,
          8'ha8,
          8'h51,
          8'hec,
          8'h8a,
          8'h1d,
          8'hbf,
          8'h42,
          8'he5,
          8'h79
      }
  };

  // COMMANDS
  typedef enum logic [3:0] {
    CMD_NOP        = 4'd0,
    CMD_CLS_INSERT = 4'd1,
    CMD_CLS_DELETE = 4'd2,
    CMD_CLS_MODIFY = 4'd3,
    CMD_CLS_READ   = 4'd4,
    CMD_KEY_LOAD   = 4'd5,
    CMD_ANNOUNCE   = 4'd6,
    CMD_ZEROIZE    = 4'd7,
    CMD_SK_LOAD    = 4'd8,
    CMD_DERIVE     = 4'd9,
    CMD_MIC_GEN    = 4'd10,
    CMD_MIC_CHECK  = 4'd11
  } lve_cmd_op_e;

  typedef enum logic [4:0] {
    RES_OK          = 5'd0,
    RES_CLS_FULL    = 5'd1,
    RES_CLS_DUP     = 5'd2,
    RES_CLS_MISSING = 5'd3,
    RES_KEY_IN_USE  = 5'd4,
    RES_KEY_PENDING = 5'd5,
    RES_KEY_GRACE   = 5'd6,
    RES_ZEROIZING   = 5'd7,
    RES_SW_PAST     = 5'd8,
    RES_SW_ACTIVE   = 5'd9,
    RES_SW_EMPTY    = 5'd10,
    RES_SW_STALE    = 5'd11,
    RES_SW_HALF     = 5'd12,
    RES_SW_GRACE    = 5'd13,
    RES_BAD_ARG     = 5'd14,
    RES_NO_SESSION  = 5'd15,  // no valid session key for the context
    RES_SK_UNCORR   = 5'd16,  // the session key row is poisoned
    RES_MIC_MISMATCH = 5'd17,
    RES_ABORTED     = 5'd18,  // a message command ended by a zeroize
    RES_NOT_SEEDED  = 5'd19   // a masked build's generator has not been seeded since reset
  } lve_result_e;

  typedef struct packed {
    lve_cmd_op_e          op;
    logic [PORT_ID_W-1:0] port_id;
    logic [ONU_W-1:0]     onu;
    logic                 bcast;    // broadcast context instead of an ONU
    logic                 encrypt;
    logic                 slot;     // 0 slot A, 1 slot B
    logic [KEY_W-1:0]     key;
    logic [FCNT_W-1:0]    frame;    // switch frame F
    logic [GRACE_W-1:0]   grace;    // US grace length, sampled at announcement
  } lve_cmd_t;

  typedef struct packed {
    lve_result_e          result;
    lve_cls_entry_t       entry;     // classifier read
    logic                 in_stash;
    logic [1:0]           way;
    logic [CLS_ROW_W-1:0] row;
  } lve_cmd_rsp_t;

  // OPERATIONS INTO THE PORT CONTROL PIPELINE
  typedef enum logic [1:0] {
    OP_FRAG  = 2'd0,
    OP_FRAME = 2'd1,
    OP_BURST = 2'd2
  } lve_op_kind_e;

  typedef struct packed {
    lve_op_kind_e      kind;
    logic [REC_W-1:0]  record;
    lve_desc_t         desc;         // as received, tail fields zero
    logic [FCNT_W-1:0] fcnt;         // frame count of the fragment or the mark
    logic              confirmed;    // that frame count is confirmed
    logic              burst_valid;  // US: the fragment lies in a good burst
    logic [ONU_W-1:0]  burst_onu;    // US: owner of that burst
    lve_err_e          err;          // first error found at intake
  } lve_op_t;

  // DECISIONS
  typedef enum logic [1:0] {
    ACT_CLEAR = 2'd0,  // pass unchanged
    ACT_CRYPT = 2'd1,  // XOR keystream
    ACT_DROP  = 2'd2   // never leaves
  } lve_action_e;

  typedef struct packed {
    logic [REC_W-1:0]      record;
    lve_action_e           action;
    lve_err_e              err;     // class, ERR_NONE when clean
    lve_desc_t             desc;    // output descriptor, key_index as used
    logic [KEY_W-1:0]      key;
    logic [FCNT_W-1:0]     fcnt;
    logic [CB_INDEX_W-1:0] index0;  // offset / 8
  } lve_decision_t;

  // BEATS INTO THE COMBINE UNIT
  // Marks keep their TUSER in data, since a null beat carries no payload.
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              first;
    logic              last;
    logic              mark;
    logic              len_err;   // the packet ends here on a length fault
    logic              contract;  // null terminator of a US fragment cut for room
    logic [REC_W-1:0]  record;
    logic              odd;       // second beat of its block
  } lve_beat_t;

  // Block tick: the first beat of a block has been accepted.
  typedef struct packed {
    logic [REC_W-1:0]    record;
    logic [BLOCKS_W-1:0] block;
    logic [STAMP_W-1:0]  stamp;    // input cycle of the block's first beat
    logic                last;     // the beat ends its fragment
  } lve_tick_t;

  // KEYSTREAM
  typedef struct packed {
    logic [KEY_W-1:0]   key;
    logic [BLOCK_W-1:0] cb;
    logic [RING_W-1:0]  slot;
    logic [STAMP_W-1:0] deadline;
  } lve_ks_req_t;

  typedef struct packed {
    logic              kat;   // self-test block
    logic [PD_W-1:0]   pd;
    logic [RING_W-1:0] slot;
  } lve_ks_tag_t;

  // KEY STORE PROTECTION
  // A stored key row is 144 bits: the 128 columns of the key RAM and 16 check
  // columns beside it. Even columns hold half 0 (key[63:0] and its check
  // bits), odd columns half 1, so adjacent cells never share a half.
  localparam int unsigned ECC_ROW_W = 9;  // unicast rows 0 to 255, broadcast 256 and 257
  localparam int unsigned ECC_ROWS = 258;
  localparam int unsigned ECC_BCAST_ROW = 256;
  localparam int unsigned ECC_HALF_CHECK_W = 8;  // seven Hamming bits and overall parity
  localparam int unsigned ECC_CHECK_W = 2 * ECC_HALF_CHECK_W;
  localparam int unsigned ECC_CODE_W = KEY_W + ECC_CHECK_W;
  localparam int unsigned ECC_POS_W = 8;  // stored bit position, 0 to 143
  localparam int unsigned ECC_COUNT_W = 32;
  localparam int unsigned SCRUB_INTERVAL_W = 16;
  localparam int unsigned SCRUB_INTERVAL_RESET = 1024;

  // Code of one half: data bit i sits at the (i + 1)-th Hamming position from
  // 3 up that is not a power of two, check bit j at 2^j and the overall parity
  // at 0.
  localparam int unsigned ECC_HALF_DATA_W = KEY_W / 2;
  localparam int unsigned ECC_HAMMING_W = ECC_HALF_CHECK_W - 1;
  localparam int unsigned ECC_HALF_CODE_W = ECC_HALF_DATA_W + ECC_HALF_CHECK_W;

  typedef logic [ECC_HAMMING_W-1:0][ECC_HALF_DATA_W-1:0] lve_ecc_data_masks_t;

  function automatic logic [ECC_HAMMING_W-1:0] ecc_data_position(int unsigned index);
    int unsigned position;
    position = 2;
    for (int unsigned count = 0; count <= index; count++) begin
      position++;
      if ((position & (position - 1)) == 0) position++;
    end
    return ECC_HAMMING_W'(position);
  endfunction

  function automatic lve_ecc_data_masks_t ecc_data_masks();
    logic [ECC_HAMMING_W-1:0] position;
    ecc_data_masks = '0;
    for (int unsigned index = 0; index < ECC_HALF_DATA_W; index++) begin
      position = ecc_data_position(index);
      for (int unsigned check = 0; check < ECC_HAMMING_W; check++) begin
        ecc_data_masks[check][index] = position[check];
      end
    end
  endfunction

  localparam lve_ecc_data_masks_t ECC_DATA_MASKS = ecc_data_masks();

  // Row bits that enter each Hamming check bit, check 0 first. Half 1 takes
  // the map of half 0 on the bit-reversed row, so the two maps share no
  // kernel and every other row gives a nonzero syndrome in some half.
  localparam logic [ECC_ROW_W-1:0] ECC_ROW_MASKS[2][ECC_HAMMING_W] = '{
      '{
          9'b010000001,
          9'b010000010,
          9'b100000100,
          9'b100001000,
          9'b000010000,
          9'b000100000,
          9'b001000000
      },
      '{
          9'b100000010,
          9'b010000010,
          9'b001000001,
          9'b000100001,
          9'b000010000,
          9'b000001000,
          9'b000000100
      }
  };

  typedef enum logic [1:0] {
    ECC_CLEAN         = 2'd0,
    ECC_CORRECTED     = 2'd1,
    ECC_UNCORRECTABLE = 2'd2
  } lve_ecc_state_e;

  typedef enum logic [1:0] {
    ECC_SRC_FRAG   = 2'd0,
    ECC_SRC_SCRUB  = 2'd1,
    ECC_SRC_REPAIR = 2'd2
  } lve_ecc_src_e;

  // Scrubber settings, the same for every port
  typedef struct packed {
    logic                        enable;
    logic [SCRUB_INTERVAL_W-1:0] interval;  // cycles between scrub reads, 0 acts as 1
  } lve_scrub_cfg_t;

  // Error injection as seen by one port: armed only for the port it names
  typedef struct packed {
    logic                 armed;
    logic [1:0]           flip;   // [0] flips pos_a, [1] flips pos_b
    logic [ECC_POS_W-1:0] pos_b;
    logic [ECC_POS_W-1:0] pos_a;
  } lve_ecc_inject_t;

  // One counted event of a port's check stage
  typedef struct packed {
    lve_ecc_src_e         src;
    logic                 uncorrectable;  // the slot was poisoned
    logic [1:0]           halves;         // halves with an error
    logic [ECC_ROW_W-1:0] row;
  } lve_ecc_ev_t;

  // MANAGEMENT CRYPTO
  // One session key per unicast context, row port * CFG.onus + ONU, with the
  // key store's code and a 10-bit row number.
  localparam int unsigned SK_ROW_W = 10;
  localparam int unsigned MC_PORT_W = 3;
  localparam int unsigned MSG_BYTES = 2048;
  localparam int unsigned MSG_LEN_W = 12;  // 0 to 2,048 bytes
  localparam int unsigned BUF_ROWS = MSG_BYTES / 8;  // 64-bit rows of the message buffer
  localparam int unsigned BUF_ROW_W = 8;
  localparam int unsigned BUF_DATA_W = 64;
  localparam int unsigned CONTEXT_W = 120;  // derivation block bytes 1 to 15
  localparam int unsigned MIC_W = 64;
  localparam logic [7:0] LABEL_DATA_KEY = 8'h01;
  localparam logic [7:0] LABEL_MIC_KEY = 8'h02;

  // Row bits that enter each Hamming check bit of a session-key row, as
  // ECC_ROW_MASKS with row bit 9 added to check 6 of half 0 and check 0 of
  // half 1. The 14 x 10 map has full rank, so every wrong-row read gives a
  // nonzero syndrome in some half.
  localparam logic [SK_ROW_W-1:0] SK_ROW_MASKS[2][ECC_HAMMING_W] = '{
      '{
          10'b0010000001,
          10'b0010000010,
          10'b0100000100,
          10'b0100001000,
          10'b0000010000,
          10'b0000100000,
          10'b1001000000
      },
      '{
          10'b1100000010,
          10'b0010000010,
          10'b0001000001,
          10'b0000100001,
          10'b0000010000,
          10'b0000001000,
          10'b0000000100
      }
  };

  typedef enum logic [2:0] {
    MC_SK_LOAD   = 3'd0,
    MC_DERIVE    = 3'd1,
    MC_MIC_GEN   = 3'd2,
    MC_MIC_CHECK = 3'd3,
    MC_ZEROIZE   = 3'd4
  } lve_mc_op_e;

  // A command of the management crypto unit, captured at its CMD write
  typedef struct packed {
    lve_mc_op_e             op;
    logic [MC_PORT_W-1:0]   port;
    logic [ONU_W-1:0]       onu;
    lve_dir_e               dir;      // MIC header direction
    logic [MSG_LEN_W-1:0]   length;   // message bytes, at most MSG_BYTES
    logic                   mic8;     // 8-byte MIC, else 4
    logic [CONTEXT_W-1:0]   context_bytes;  // derivation block bytes 1 to 15, byte 1 in [119:112]
    logic [KEY_W-1:0]       key;      // session-key load
    logic [MIC_W-1:0]       mic;      // MIC check, MIC byte 0 in [63:56]
    lve_ecc_inject_t        inject;   // session-key load, armed for this load only
  } lve_mc_req_t;

  typedef struct packed {
    lve_mc_op_e       op;      // the command that ended
    lve_result_e      result;
    logic [MIC_W-1:0] mic;     // MIC generate, zero for a 4-byte MIC's low half and otherwise
    logic [KEY_W-1:0] key;     // key derive with result ok, zero otherwise
  } lve_mc_rsp_t;

  typedef enum logic {
    SK_SRC_COMMAND = 1'b0,
    SK_SRC_SCRUB   = 1'b1
  } lve_sk_src_e;

  // One counted event of the session-key store
  typedef struct packed {
    lve_sk_src_e         src;
    logic                uncorrectable;  // the row was poisoned
    logic [1:0]          halves;         // halves with an error
    logic [SK_ROW_W-1:0] row;
  } lve_sk_ev_t;

  // Requests of the CMAC sequencer to the session-key store
  typedef enum logic [1:0] {
    SK_OP_READ    = 2'd0,
    SK_OP_WRITE   = 2'd1,
    SK_OP_ZEROIZE = 2'd2
  } lve_sk_op_e;

  typedef enum logic [1:0] {
    SK_OK       = 2'd0,  // read: clean or corrected, key valid
    SK_EMPTY    = 2'd1,  // read: no valid session key
    SK_POISONED = 2'd2   // read: poisoned before, or found uncorrectable now
  } lve_sk_status_e;

  // STATISTICS
  // Per port-direction and class: fragments and bytes. Bytes of ERR_NONE count
  // every payload byte sent; bytes of any other class count bytes dropped.
  typedef struct packed {
    lve_err_e                cls;
    logic                    frag;        // count one fragment in cls
    logic [FRAG_BYTES_W-1:0] sent_bytes;  // added to bytes of ERR_NONE
    logic [FRAG_BYTES_W-1:0] drop_bytes;  // added to bytes of cls
  } lve_stat_ev_t;

  // COUNTER BLOCK
  function automatic logic [BLOCK_W-1:0] counter_block(lve_dir_e dir, logic [FCNT_W-1:0] fcnt,
                                                       logic [CB_INDEX_W-1:0] index);
    counter_block = '0;
    counter_block[127] = dir;
    counter_block[71:24] = fcnt;
    counter_block[23:0] = index;
  endfunction

  function automatic lve_pd_t pd_of(int unsigned port, lve_dir_e dir);
    pd_of = lve_pd_t'(2 * port + int'(dir));
  endfunction

  // AES ROUND FUNCTIONS
  // Byte 0 in FIPS-197 order is the most significant byte, and so is word 0.
  function automatic logic [7:0] aes_block_byte(logic [BLOCK_W-1:0] block, int unsigned index);
    return block[BLOCK_W-8*(index+1)+:8];
  endfunction

  function automatic logic [31:0] aes_key_word(logic [KEY_W-1:0] key, int unsigned index);
    return key[KEY_W-32*(index+1)+:32];
  endfunction

  function automatic logic [31:0] aes_rot_word(logic [31:0] word);
    return {word[23:0], word[31:24]};
  endfunction

  function automatic logic [7:0] aes_xtime(logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  // Row r of column c takes row r of column c + r.
  function automatic logic [BLOCK_W-1:0] aes_shift_rows(logic [BLOCK_W-1:0] block);
    for (int unsigned column = 0; column < 4; column++) begin
      for (int unsigned row = 0; row < 4; row++) begin
        aes_shift_rows[BLOCK_W-8*(4*column+row+1)+:8] =
            aes_block_byte(block, 4 * ((column + row) % 4) + row);
      end
    end
  endfunction

  // MixColumns in two forms of the same map, 2a + 3b + c + d for each byte. Each
  // round keeps the form that synthesis gives the better timing in it: the
  // unmasked round doubles every byte, the masked round doubles a + b.
  function automatic logic [BLOCK_W-1:0] aes_mix_columns(logic [BLOCK_W-1:0] block);
    logic [3:0][7:0] column_bytes;
    for (int unsigned column = 0; column < 4; column++) begin
      for (int unsigned row = 0; row < 4; row++) begin
        column_bytes[row] = aes_block_byte(block, 4 * column + row);
      end
      for (int unsigned row = 0; row < 4; row++) begin
        aes_mix_columns[BLOCK_W-8*(4*column+row+1)+:8] =
            aes_xtime(column_bytes[row]) ^ aes_xtime(column_bytes[(row+1)%4]) ^
            column_bytes[(row+1)%4] ^ column_bytes[(row+2)%4] ^ column_bytes[(row+3)%4];
      end
    end
  endfunction

  function automatic logic [BLOCK_W-1:0] aes_mix_columns_paired(logic [BLOCK_W-1:0] block);
    logic [3:0][7:0] column_bytes;
    for (int unsigned column = 0; column < 4; column++) begin
      for (int unsigned row = 0; row < 4; row++) begin
        column_bytes[row] = aes_block_byte(block, 4 * column + row);
      end
      for (int unsigned row = 0; row < 4; row++) begin
        aes_mix_columns_paired[BLOCK_W-8*(4*column+row+1)+:8] =
            aes_xtime(column_bytes[row] ^ column_bytes[(row+1)%4]) ^ column_bytes[(row+1)%4] ^
            column_bytes[(row+2)%4] ^ column_bytes[(row+3)%4];
      end
    end
  endfunction

  // Word i of the new key is the XOR of words 0 to i of the old key and the
  // substituted word. It is written flat rather than chained on word i - 1,
  // which keeps the key path as shallow as MixColumns.
  function automatic logic [KEY_W-1:0] aes_next_key(logic [KEY_W-1:0] key,
                                                    logic [31:0] substituted);
    logic [31:0] prefix;
    for (int unsigned index = 0; index < KEY_W / 32; index++) begin
      prefix = substituted;
      for (int unsigned older = 0; older <= index; older++) begin
        prefix ^= aes_key_word(key, older);
      end
      aes_next_key[KEY_W-32*(index+1)+:32] = prefix;
    end
  endfunction

endpackage
