#include "lve_model.h"

#include <openssl/core_names.h>
#include <openssl/evp.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lve_regs.h"

#define MAX_PORTS      8
#define MAX_BEAT_BYTES 16
#define WAYS           4
#define ROWS           256
#define ONU_ROWS       16
#define ROW_ENTRIES    2
#define STASH          8
#define ONUS           128
#define CONTEXTS       (ONUS + 1)
#define BCAST_CONTEXT  ONUS
#define FCNT_MASK      0xFFFFFFFFFFFFull
#define HW_INDEX_LIMIT 65536u
#define INSTANCES      2

/* KEY STORE PROTECTION */
#define ECC_ROWS       258
#define ECC_BCAST_ROW  256
#define ECC_CODE_W     144
#define ECC_SOURCES    3
#define ECC_SRC_FRAG   0
#define ECC_SRC_SCRUB  1
#define ECC_SRC_REPAIR 2
#define ECC_CLEAN         0
#define ECC_CORRECTED     1
#define ECC_UNCORRECTABLE 2
#define ECC_IRQ_BITS      (LVE_IRQ_ECC_CORRECTED | LVE_IRQ_ECC_POISONED)
#define ECC_CTRL_MASK     (LVE_ECC_CTRL_ENABLE | LVE_ECC_CTRL_INTERVAL_MASK)
#define ECC_INJECT_MASK                                                                          \
  (LVE_ECC_INJECT_POS_A_MASK | LVE_ECC_INJECT_POS_B_MASK | LVE_ECC_INJECT_FLIP_A |               \
   LVE_ECC_INJECT_FLIP_B | LVE_ECC_INJECT_PORT_MASK | ECC_INJECT_SESSION | LVE_ECC_INJECT_ARMED)
#define ECC_INJECT_SESSION (1u << 28)  /* arms the session-key store */
#define ECC_INJECT_PORT(v) ((int)(((v) & LVE_ECC_INJECT_PORT_MASK) >> LVE_ECC_INJECT_PORT_SHIFT))
#define ECC_LAST_MASK                                                                            \
  (LVE_ECC_LAST_ROW_MASK | LVE_ECC_LAST_HALVES_MASK | LVE_ECC_LAST_UNCORRECTABLE |               \
   LVE_ECC_LAST_SOURCE_MASK | LVE_ECC_LAST_RECORDED)

static const uint8_t h3_table[WAYS][16] = {
    {0x3a, 0xc5, 0x71, 0x9e, 0x2d, 0xb4, 0x58, 0xe7, 0x16, 0xab, 0x4f, 0xd2, 0x83, 0x6c, 0xf9, 0x25},
    {0xd1, 0x4b, 0xa6, 0x1f, 0xe8, 0x73, 0x9c, 0x35, 0xca, 0x57, 0x2e, 0xb9, 0x64, 0xf3, 0x08, 0x8d},
    {0x6f, 0xb2, 0x19, 0xc4, 0x7d, 0x26, 0xe1, 0x5a, 0xa3, 0x3e, 0xd5, 0x48, 0x97, 0x0b, 0x7c, 0xf6},
    {0x94, 0x2f, 0xdb, 0x63, 0x0e, 0xc7, 0x35, 0xa8, 0x51, 0xec, 0x8a, 0x1d, 0xbf, 0x42, 0xe5, 0x79},
};

/* DESCRIPTOR AND MARK FIELDS */
#define DESC_PORT_ID(u)   ((uint32_t)((u) & 0xFFFF))
#define DESC_LENGTH(u)    ((uint32_t)(((u) >> 16) & 0x3FFF))
#define DESC_OFFSET(u)    ((uint32_t)(((u) >> 30) & 0x7FFFF))
#define DESC_KEY_SHIFT    50
#define DESC_KEY_INDEX(u) ((int)(((u) >> DESC_KEY_SHIFT) & 0x3))
#define DESC_HDR_ERR(u)   ((int)(((u) >> 52) & 0x1))
#define DESC_FCNT_LOW(u)  ((int)(((u) >> 53) & 0xF))
#define DESC_HEAD_MASK    0x01FFFFFFFFFFFFFFull
#define DESC_KEY_CLEAR    (~(0x3ull << DESC_KEY_SHIFT))
#define DESC_CLASS_SHIFT  57
#define DESC_ERR          (1ull << 61)
#define MARK_IS_BURST(u)  ((int)(((u) >> 63) & 0x1))
#define MARK_FCNT(u)      ((u) & FCNT_MASK)
#define BURST_OFFSET(u)   ((uint32_t)((u) & 0x7FFFF))
#define BURST_LENGTH(u)   ((uint32_t)(((u) >> 19) & 0x7FFFF))
#define BURST_ONU(u)      ((int)(((u) >> 38) & 0x7F))

/* MANAGEMENT CRYPTO */
#define REG_MC_TARGET     0x180u
#define REG_MC_MSG        0x184u
#define REG_MC_CTX(n)     (0x188u + 4u * (uint32_t)(n))
#define REG_MIC(n)        (0x198u + 4u * (uint32_t)(n))
#define REG_MC_RESULT     0x1A0u
#define REG_MIC_FAILS     0x1A4u
#define REG_SK_CORR       0x1A8u
#define REG_SK_UNCORR     0x1ACu
#define REG_SK_LAST       0x1B0u
#define REG_SK_PASSES     0x1B4u
#define REG_BUFFER        0x800u
#define REG_MAP_END       0x1000u
#define TARGET_MASK       0x0001FF07u
#define TARGET_PORT(v)    ((int)((v) & 0x7u))
#define TARGET_ONU(v)     ((int)(((v) >> 8) & 0x7Fu))
#define TARGET_BCAST(v)   ((int)(((v) >> 15) & 0x1u))
#define TARGET_SLOT(v)    ((int)(((v) >> 16) & 0x1u))
#define MSG_MASK          0x00110FFFu
#define MSG_LENGTH(v)     ((int)((v) & 0xFFFu))
#define MSG_DIR(v)        ((int)(((v) >> 16) & 0x1u))
#define MSG_MIC8(v)       ((int)(((v) >> 20) & 0x1u))
#define CTX0_MASK         0x00FFFFFFu  /* the label's byte reads 0 */
#define MC_RESULT_ENDED   (1u << 8)
#define SK_LAST_ROW_MASK  0x3FFu
#define SK_LAST_HALVES_SHIFT 10
#define SK_LAST_UNCORRECTABLE (1u << 12)
#define SK_LAST_SOURCE_SHIFT 13
#define SK_LAST_RECORDED  (1u << 31)
#define SK_LAST_MASK      (SK_LAST_ROW_MASK | (3u << SK_LAST_HALVES_SHIFT) | SK_LAST_UNCORRECTABLE | \
                           (1u << SK_LAST_SOURCE_SHIFT) | SK_LAST_RECORDED)
#define SK_SRC_COMMAND    0
#define SK_SRC_SCRUB      1
#define SK_MAX_ROWS       (MAX_PORTS * ONUS)
#define IRQ_MIC_MISMATCH  (1u << 16)
#define IRQ_ENABLE_MASK   0x0001FFFEu
#define CMD_ENTRY_MASK    0x0000137Fu
#define CMD_STATUS_DONE   (1u << 1)
#define CMD_RESULT_SHIFT  8
#define OP_SK_LOAD        8
#define OP_DERIVE         9
#define OP_MIC_GEN        10
#define OP_MIC_CHECK      11
#define RES_NO_SESSION    15
#define RES_SK_UNCORRECTABLE 16
#define RES_MIC_MISMATCH  17
#define RES_ABORTED       18
#define MSG_BYTES         2048
#define LABEL_DATA_KEY    0x01
#define LABEL_MIC_KEY     0x02

/* SEEDING */
#define REG_SEED(n)       (0x1B8u + 4u * (uint32_t)(n))
#define SEED_WORDS        4
#define STATUS_SEEDED     (1u << 5)
#define CONFIG_MASKED_SHIFT 15
#define RES_NOT_SEEDED    19

/* REGISTERS */
#define ID_VALUE          0x4C564530u
#define VERSION_VALUE     0x00010601u
#define CONFIG_PIPELINES_SHIFT 4
#define CONFIG_ROLE_SHIFT 8
#define CONFIG_BEAT_SHIFT 10
#define FRAME_LEN_MASK    0x7FFF8u  /* bits 2:0 read 0 */
#define FRAME_LEN_RESET   524280u

typedef struct {
  int valid;
  int port_id;
  int onu;
  int bcast;
  int encrypt;
} entry_t;

/* A cleared mark is (0, 0), which admits every use. */
typedef struct {
  uint64_t frame;
  uint32_t index;
} mark_t;

typedef struct {
  int valid;
  int fresh;
  uint8_t key[16];
  mark_t high_water[2];

  /* stored row */
  uint64_t flips[3];     /* flipped stored positions 0..143 */
  int poisoned;
  int doomed;            /* valid with an uncorrectable row, poisoning not yet certain */
  int counted;           /* a certain corrected count since the last rewrite */
  int repairable;        /* a repair of this row may be pending */
  uint32_t epoch[2];     /* interrupt clears seen when the error state began */
} slot_t;

typedef struct {
  int active[2];
  int record;
  int target;
  int taken[2];
  uint64_t frame;
  uint64_t end;
} context_t;

enum { ACT_CLEAR, ACT_CRYPT, ACT_DROP, ACT_FLAG };

typedef struct {
  /* frame tracker */
  int seen;
  int confirmed;
  int skip;
  uint64_t cur;
  uint64_t seq;
  uint32_t frame_len;
  uint32_t prev_end;

  /* burst window */
  int burst_good;
  uint32_t burst_offset;
  uint32_t burst_length;
  int burst_onu;
  uint32_t burst_prev_end;

  /* packet in progress */
  int in_packet;
  int action;
  int cls;
  int length_rule;
  int skipping;
  int decision_cls;
  int beat;
  int beats;
  int last_keep;
  uint64_t desc;
  uint8_t key[16];
  uint64_t fcnt;
  uint32_t index0;
  int ks_block;
  uint8_t keystream[16];
  uint64_t sent;
  uint64_t dropped;
  uint64_t intake_bytes;

  uint64_t frags[LVE_CLASSES];
  uint64_t bytes[LVE_CLASSES];
} pd_t;

typedef struct {
  entry_t ways[WAYS][ROWS][ROW_ENTRIES];
  entry_t stash[STASH];
  slot_t slots[CONTEXTS][2];
  context_t contexts[CONTEXTS];
  int confirmed_valid[2];
  uint64_t confirmed[2];
  pd_t pd[2];

  /* key store protection */
  uint64_t corrected_min;
  uint64_t corrected_max;
  uint64_t uncorrectable;
  uint64_t uncorrectable_lost;             /* poisonings that may have happened before a rewrite */
  uint8_t events[ECC_ROWS][4][2];          /* [row][halves][uncorrectable]: possible sources */
} port_t;

typedef struct {
  uint8_t key[16];
} retired_t;

typedef struct {
  int valid;
  int poisoned;
  int doomed;            /* valid with an uncorrectable row, poisoning not yet certain */
  int pending;           /* valid with a correctable error that the scrub may have counted */
  uint8_t key[16];
  uint64_t flips[3];
  uint32_t epoch[2];     /* interrupt clears seen when the error state began */
} sk_row_t;

/* what a MIC command changed, for its abort */
typedef struct {
  int row;
  sk_row_t saved;
  uint64_t corrected;
  uint64_t uncorrectable;
  uint32_t irq_must;
  uint32_t mic[2];
  uint64_t mic_fails;
  int mic_irq;
} mic_undo_t;

typedef struct {
  /* argument registers */
  uint32_t key[4];
  int written[4];
  uint32_t cmd_port_id;
  uint32_t cmd_entry;
  uint32_t cmd_frame[2];
  uint32_t cnt_sel;
  uint32_t irq_enable;
  uint32_t target;
  uint32_t msg;
  uint32_t context[4];
  uint32_t mic[2];
  uint8_t buffer[MSG_BYTES];

  /* command state */
  uint32_t cmd_status;
  uint32_t cmd_read;
  int cmd_read_known;
  int last_opcode;
  int busy;
  uint32_t result;
  uint64_t mic_fails;
  int mic_irq;
  mic_undo_t undo;

  /* session-key store */
  sk_row_t rows[SK_MAX_ROWS];
  uint64_t corrected;
  uint64_t corrected_extra;                /* counts that may have happened before a rewrite */
  uint64_t uncorrectable;
  uint64_t uncorrectable_lost;
  uint8_t events[SK_MAX_ROWS][4][2];       /* [row][halves][uncorrectable]: possible sources */
  int flip_row;                            /* row of the last flip, at flip_step */
  uint64_t flip_step;

  /* seeding */
  uint32_t seed[SEED_WORDS];
  int seed_written[SEED_WORDS];
  uint32_t taken_seed[SEED_WORDS];         /* the last seed taken */
  int takes;                               /* seeds taken since reset */
  int warming;                             /* a taken seed whose warm-up may not have ended */
  int seeded;                              /* STATUS[5] */
  int seed_refusals;                       /* SEED3 writes refused for a missing word */
} mc_t;

static port_t *ports_state;
static int num_ports = 1;
static int ports_built = 1;
static int role;
static int masked;
static int beat_bytes = 8;
static int pipelines;
static int engine_ready;
static uint32_t reg_frame_len[2];
static uint32_t reg_grace;
static uint32_t reg_policy;
static retired_t *retired;
static size_t retired_count;
static size_t retired_size;
static uint64_t *used_blocks;
static size_t used_size;
static size_t used_count;
static int violations;
static uint32_t reg_ecc_ctrl = LVE_ECC_CTRL_RESET;
static uint32_t reg_ecc_inject;
static uint32_t irq_must;
static uint32_t irq_may;
static uint32_t irq_epoch[2];
static int ambiguities;
static int alternative = -1;
static mc_t *mc;
static uint64_t model_step;                /* moves on with every call that is not a flip */

static void mc_write(uint32_t address, uint32_t value);
static int mc_read(uint32_t address, uint32_t *value);
static void mc_irq_clear(uint32_t bits);
static void sk_zeroize(int port_index);
static int key_registers_written(void);
static void register_bytes(const uint32_t *words, uint8_t *bytes);

/* MODEL INSTANCES */
typedef struct {
  port_t *ports_state;
  int num_ports;
  int ports_built;
  int role;
  int masked;
  int beat_bytes;
  int pipelines;
  int engine_ready;
  uint32_t reg_frame_len[2];
  uint32_t reg_grace;
  uint32_t reg_policy;
  retired_t *retired;
  size_t retired_count;
  size_t retired_size;
  uint64_t *used_blocks;
  size_t used_size;
  size_t used_count;
  int violations;
  uint32_t reg_ecc_ctrl;
  uint32_t reg_ecc_inject;
  uint32_t irq_must;
  uint32_t irq_may;
  uint32_t irq_epoch[2];
  int ambiguities;
  int alternative;
  mc_t *mc;
} instance_t;

static instance_t instances[INSTANCES];
static int current_instance;

/* ROLE */
static int tx_dir(void) { return role ? (int)LVE_DIR_US : (int)LVE_DIR_DS; }

static int rx_dir(void) { return role ? (int)LVE_DIR_DS : (int)LVE_DIR_US; }

static int class_rows(void) { return role ? ONU_ROWS : ROWS; }

/* The ONU build stores the rows of ONU 0 and the broadcast rows only. */
static int row_present(int row) {
  if (row < 0 || row >= ECC_ROWS) return 0;
  return !role || row < 2 || row >= ECC_BCAST_ROW;
}

/* PRIMITIVES */
int lve_model_aes(const uint32_t *key, const uint32_t *block, uint32_t *cipher);

static void words_to_bytes(const uint32_t *words, uint8_t *bytes) {
  for (int index = 0; index < 16; index++) {
    int bit = 127 - 8 * index;
    bytes[index] = (uint8_t)(words[bit / 32] >> (bit % 32 - 7));
  }
}

static void bytes_to_words(const uint8_t *bytes, uint32_t *words) {
  memset(words, 0, 16);
  for (int index = 0; index < 16; index++) {
    int bit = 127 - 8 * index;
    words[bit / 32] |= (uint32_t)bytes[index] << (bit % 32 - 7);
  }
}

static int aes_bytes(const uint8_t *key, const uint8_t *block, uint8_t *cipher) {
  static EVP_CIPHER_CTX *context;
  static uint8_t current_key[16];
  static int keyed;
  uint8_t out[32];
  int length = 0;

  if (context == NULL) {
    context = EVP_CIPHER_CTX_new();
    if (context == NULL) return 1;
  }
  if (!keyed || memcmp(current_key, key, 16) != 0) {
    if (EVP_EncryptInit_ex(context, EVP_aes_128_ecb(), NULL, key, NULL) != 1) return 1;
    if (EVP_CIPHER_CTX_set_padding(context, 0) != 1) return 1;
    memcpy(current_key, key, 16);
    keyed = 1;
  }
  if (EVP_EncryptUpdate(context, out, &length, block, 16) != 1 || length != 16) return 1;
  memcpy(cipher, out, 16);
  return 0;
}

int lve_model_aes(const uint32_t *key, const uint32_t *block, uint32_t *cipher) {
  uint8_t key_bytes[16];
  uint8_t block_bytes[16];
  uint8_t cipher_bytes[16];

  words_to_bytes(key, key_bytes);
  words_to_bytes(block, block_bytes);
  if (aes_bytes(key_bytes, block_bytes, cipher_bytes) != 0) return 1;
  bytes_to_words(cipher_bytes, cipher);
  return 0;
}

static void counter_block_bytes(int dir, uint64_t fcnt, uint32_t index, uint8_t *block) {
  memset(block, 0, 16);
  block[0] = (uint8_t)(dir ? 0x80 : 0x00);
  for (int byte = 0; byte < 6; byte++) block[7 + byte] = (uint8_t)(fcnt >> (40 - 8 * byte));
  block[13] = (uint8_t)(index >> 16);
  block[14] = (uint8_t)(index >> 8);
  block[15] = (uint8_t)index;
}

void lve_model_counter_block(int dir, uint64_t fcnt, uint32_t index, uint32_t *block) {
  uint8_t bytes[16];
  counter_block_bytes(dir, fcnt & FCNT_MASK, index & 0xFFFFFF, bytes);
  bytes_to_words(bytes, block);
}

int lve_model_h3(int way, int port_id) {
  int row = 0;
  for (int bit = 0; bit < 16; bit++)
    if ((port_id >> bit) & 1) row ^= h3_table[way][bit];
  return row;
}

/* REUSE TRACKING */
static uint64_t block_fingerprint(const uint8_t *key, const uint8_t *block) {
  uint64_t hash = 0xcbf29ce484222325ull;
  for (int index = 0; index < 16; index++) hash = (hash ^ key[index]) * 0x100000001b3ull;
  for (int index = 0; index < 16; index++) hash = (hash ^ block[index]) * 0x100000001b3ull;
  hash ^= hash >> 31;
  return hash | 1;
}

static int record_block(uint64_t fingerprint) {
  if (2 * (used_count + 1) > used_size) {
    size_t old_size = used_size;
    uint64_t *old = used_blocks;
    used_size = used_size ? 2 * used_size : 1u << 16;
    used_blocks = (uint64_t *)calloc(used_size, sizeof(uint64_t));
    used_count = 0;
    for (size_t index = 0; index < old_size; index++)
      if (old[index]) record_block(old[index]);
    free(old);
  }
  size_t position = fingerprint & (used_size - 1);
  while (used_blocks[position]) {
    if (used_blocks[position] == fingerprint) return 1;
    position = (position + 1) & (used_size - 1);
  }
  used_blocks[position] = fingerprint;
  used_count++;
  return 0;
}

static void retire_key(const uint8_t *key) {
  if (retired_count == retired_size) {
    retired_size = retired_size ? 2 * retired_size : 64;
    retired = (retired_t *)realloc(retired, retired_size * sizeof(retired_t));
  }
  memcpy(retired[retired_count++].key, key, 16);
}

static int key_retired(const uint8_t *key) {
  for (size_t index = 0; index < retired_count; index++)
    if (memcmp(retired[index].key, key, 16) == 0) return 1;
  return 0;
}

/* KEY STORE PROTECTION */
static int slot_row(int context, int slot) {
  return context == BCAST_CONTEXT ? ECC_BCAST_ROW + slot : 2 * context + slot;
}

static slot_t *row_slot(port_t *port, int row) {
  if (row < 0 || row >= ECC_ROWS) return NULL;
  if (row >= ECC_BCAST_ROW) return &port->slots[BCAST_CONTEXT][row - ECC_BCAST_ROW];
  return &port->slots[row / 2][row % 2];
}

static int half_flips(const slot_t *slot, int half) {
  const uint64_t even = 0x5555555555555555ull;
  uint64_t select = half ? ~even : even;
  return __builtin_popcountll(slot->flips[0] & select) +
         __builtin_popcountll(slot->flips[1] & select) +
         __builtin_popcountll(slot->flips[2] & select & 0xFFFFull);
}

static int row_outcome(const slot_t *slot) {
  int worst = ECC_CLEAN;
  for (int half = 0; half < 2; half++) {
    int flips = half_flips(slot, half);
    if (flips >= 2) worst = ECC_UNCORRECTABLE;
    else if (flips == 1 && worst == ECC_CLEAN) worst = ECC_CORRECTED;
  }
  return worst;
}

static int row_halves(const slot_t *slot) {
  return (half_flips(slot, 0) ? 1 : 0) | (half_flips(slot, 1) ? 2 : 0);
}

static void flip_position(slot_t *slot, int position) {
  if (position >= 0 && position < ECC_CODE_W) slot->flips[position / 64] ^= 1ull << (position % 64);
}

static void event_possible(port_t *port, const slot_t *slot, int row, int uncorrectable,
                           int source) {
  port->events[row][row_halves(slot)][uncorrectable] |= (uint8_t)(1u << source);
  irq_may |= uncorrectable ? LVE_IRQ_ECC_POISONED : LVE_IRQ_ECC_CORRECTED;
}

static void poison(port_t *port, slot_t *slot) {
  slot->valid = 0;
  slot->fresh = 0;
  slot->poisoned = 1;
  slot->doomed = 0;
  port->uncorrectable++;
  irq_may |= LVE_IRQ_ECC_POISONED;
  if (slot->epoch[1] == irq_epoch[1]) irq_must |= LVE_IRQ_ECC_POISONED;
}

static void count_corrected(port_t *port, slot_t *slot, int certain) {
  port->corrected_max++;
  irq_may |= LVE_IRQ_ECC_CORRECTED;
  if (certain && !slot->counted) {
    port->corrected_min++;
    slot->counted = 1;
    if (slot->epoch[0] == irq_epoch[0]) irq_must |= LVE_IRQ_ECC_CORRECTED;
  }
}

/* Before a row is rewritten or flipped: the scrubber may already have counted its error. */
static void leave_row(port_t *port, slot_t *slot) {
  if (slot->valid && !slot->doomed && row_outcome(slot) == ECC_CORRECTED) port->corrected_max++;
}

/* A doomed row that is rewritten may or may not have been poisoned first. */
static void rewrite_doomed(port_t *port, slot_t *slot) {
  if (!slot->valid || !slot->doomed) return;
  port->uncorrectable_lost++;
  ambiguities++;
}

static void enter_row(port_t *port, slot_t *slot, int row) {
  int outcome = row_outcome(slot);

  if (!slot->valid) return;
  if (slot->doomed) {
    if (outcome == ECC_UNCORRECTABLE) event_possible(port, slot, row, 1, ECC_SRC_SCRUB);
    return;
  }
  if (outcome == ECC_CORRECTED) {
    /* Errors since the last rewrite share one certain count, because a repair requested for an
       earlier one may clean a later one before any read counts it. */
    if (!slot->repairable) slot->epoch[0] = irq_epoch[0];
    slot->repairable = 1;
    event_possible(port, slot, row, 0, ECC_SRC_SCRUB);
  } else if (outcome == ECC_UNCORRECTABLE) {
    slot->doomed = 1;
    slot->epoch[1] = irq_epoch[1];
    event_possible(port, slot, row, 1, ECC_SRC_SCRUB);
    if (slot->repairable) event_possible(port, slot, row, 1, ECC_SRC_REPAIR);
  }
}

static void write_row(port_t *port, slot_t *slot, const uint64_t *flips) {
  leave_row(port, slot);
  rewrite_doomed(port, slot);
  memcpy(slot->flips, flips, sizeof(slot->flips));
  slot->poisoned = 0;
  slot->doomed = 0;
  slot->counted = 0;
  slot->repairable = 0;
}

/* Fragment key read: certain when the fragment uses the key, else possible. */
static void fragment_read(port_t *port, slot_t *slot, int row, int certain) {
  if (!slot->valid) return;
  if (slot->doomed) {
    event_possible(port, slot, row, 1, ECC_SRC_FRAG);
    if (certain) poison(port, slot);
  } else if (row_outcome(slot) == ECC_CORRECTED) {
    event_possible(port, slot, row, 0, ECC_SRC_FRAG);
    count_corrected(port, slot, certain);
  }
}

static void injection_mask(int port_index, int session, uint64_t *flips) {
  memset(flips, 0, 3 * sizeof(uint64_t));
  if (!(reg_ecc_inject & LVE_ECC_INJECT_ARMED)) return;
  if (((reg_ecc_inject & ECC_INJECT_SESSION) != 0) != (session != 0)) return;
  if (ECC_INJECT_PORT(reg_ecc_inject) != port_index || port_index >= num_ports) return;
  int positions[2] = {
      (int)((reg_ecc_inject & LVE_ECC_INJECT_POS_A_MASK) >> LVE_ECC_INJECT_POS_A_SHIFT),
      (int)((reg_ecc_inject & LVE_ECC_INJECT_POS_B_MASK) >> LVE_ECC_INJECT_POS_B_SHIFT)};
  int enabled[2] = {(reg_ecc_inject & LVE_ECC_INJECT_FLIP_A) != 0,
                    (reg_ecc_inject & LVE_ECC_INJECT_FLIP_B) != 0};
  for (int which = 0; which < 2; which++)
    if (enabled[which] && positions[which] < ECC_CODE_W)
      flips[positions[which] / 64] |= 1ull << (positions[which] % 64);
  reg_ecc_inject &= ~LVE_ECC_INJECT_ARMED;
}

static void disarm(int port_index) {
  if (ECC_INJECT_PORT(reg_ecc_inject) == port_index) reg_ecc_inject &= ~LVE_ECC_INJECT_ARMED;
}

static void irq_clear(uint32_t bits) {
  if (!(bits & ECC_IRQ_BITS)) return;
  if (bits & LVE_IRQ_ECC_CORRECTED) {
    irq_epoch[0]++;
    irq_must &= ~LVE_IRQ_ECC_CORRECTED;
    irq_may &= ~LVE_IRQ_ECC_CORRECTED;
  }
  if (bits & LVE_IRQ_ECC_POISONED) {
    irq_epoch[1]++;
    irq_must &= ~LVE_IRQ_ECC_POISONED;
    irq_may &= ~LVE_IRQ_ECC_POISONED;
  }

  /* errors still waiting for the scrubber may be counted after the clear */
  for (int port_index = 0; port_index < num_ports; port_index++)
    for (int row = 0; row < ECC_ROWS; row++) {
      slot_t *slot = row_slot(&ports_state[port_index], row);
      if (!slot->valid) continue;
      if ((bits & LVE_IRQ_ECC_POISONED) && slot->doomed) irq_may |= LVE_IRQ_ECC_POISONED;
      if ((bits & LVE_IRQ_ECC_CORRECTED) && !slot->doomed && row_outcome(slot) == ECC_CORRECTED)
        irq_may |= LVE_IRQ_ECC_CORRECTED;
    }
}

void lve_model_key_flip(int port_index, int row, int bit) {
  if (port_index < 0 || port_index >= num_ports || !row_present(row)) return;
  port_t *port = &ports_state[port_index];
  slot_t *slot = row_slot(port, row);
  if (slot == NULL || bit < 0 || bit >= ECC_CODE_W) return;

  leave_row(port, slot);
  flip_position(slot, bit);
  if (slot->valid && slot->doomed && row_outcome(slot) != ECC_UNCORRECTABLE) {
    /* the slot stays doomed, but the engine may have poisoned it or may never do so */
    ambiguities++;
    port->uncorrectable_lost++;
  }
  enter_row(port, slot, row);
}

int lve_model_key_row(int port_index, int row, int *flips0, int *flips1, int *valid,
                      int *poisoned) {
  *flips0 = *flips1 = *valid = *poisoned = 0;
  if (port_index < 0 || port_index >= num_ports || !row_present(row)) return -1;
  slot_t *slot = row_slot(&ports_state[port_index], row);
  if (slot == NULL) return -1;
  *flips0 = half_flips(slot, 0);
  *flips1 = half_flips(slot, 1);
  *valid = slot->valid;
  *poisoned = slot->poisoned;
  return row_outcome(slot);
}

void lve_model_ecc_settle(int port_index) {
  if (port_index < 0 || port_index >= num_ports) return;
  port_t *port = &ports_state[port_index];

  for (int row = 0; row < ECC_ROWS; row++) {
    slot_t *slot = row_slot(port, row);
    if (slot->valid && slot->doomed) {
      poison(port, slot);
    } else if (slot->valid && row_outcome(slot) == ECC_CORRECTED) {
      /* the scrubber counts every such row at least once */
      port->corrected_max++;
      if (!slot->counted) {
        port->corrected_min++;
        if (slot->epoch[0] == irq_epoch[0]) irq_must |= LVE_IRQ_ECC_CORRECTED;
      }
      memset(slot->flips, 0, sizeof(slot->flips));
    }
    slot->counted = 0;
    slot->repairable = 0;
  }
}

static uint32_t saturate(uint64_t count) {
  return count > LVE_ECC_COUNT_MAX ? LVE_ECC_COUNT_MAX : (uint32_t)count;
}

void lve_model_ecc_counts(int port_index, uint32_t *corrected_min, uint32_t *corrected_max,
                          uint32_t *uncorrectable) {
  *corrected_min = *corrected_max = *uncorrectable = 0;
  if (port_index < 0 || port_index >= num_ports) return;
  port_t *port = &ports_state[port_index];
  *corrected_min = saturate(port->corrected_min);
  *corrected_max = saturate(port->corrected_max);
  *uncorrectable = saturate(port->uncorrectable);
}

uint32_t lve_model_ecc_uncorrectable_max(int port_index) {
  if (port_index < 0 || port_index >= num_ports) return 0;
  port_t *port = &ports_state[port_index];
  uint64_t total = port->uncorrectable + port->uncorrectable_lost;
  for (int row = 0; row < ECC_ROWS; row++) {
    slot_t *slot = row_slot(port, row);
    if (slot->valid && slot->doomed) total++;
  }
  return saturate(total);
}

int lve_model_ecc_irq(int *may) {
  *may = (int)(irq_may | irq_must);
  return (int)irq_must;
}

int lve_model_ecc_last_ok(int port_index, int word) {
  uint32_t value = (uint32_t)word;

  if (port_index < 0 || port_index >= num_ports) return value == 0;
  port_t *port = &ports_state[port_index];
  if (value & ~ECC_LAST_MASK) return 0;
  if (!(value & LVE_ECC_LAST_RECORDED)) return value == 0 && port->corrected_min == 0 &&
                                            port->uncorrectable == 0;

  int row = (int)((value & LVE_ECC_LAST_ROW_MASK) >> LVE_ECC_LAST_ROW_SHIFT);
  int halves = (int)((value & LVE_ECC_LAST_HALVES_MASK) >> LVE_ECC_LAST_HALVES_SHIFT);
  int uncorrectable = (value & LVE_ECC_LAST_UNCORRECTABLE) != 0;
  int source = (int)((value & LVE_ECC_LAST_SOURCE_MASK) >> LVE_ECC_LAST_SOURCE_SHIFT);
  if (!row_present(row) || source >= ECC_SOURCES) return 0;
  return (port->events[row][halves][uncorrectable] >> source) & 1;
}

int lve_model_ecc_ambiguous(void) { return ambiguities; }

int lve_model_ecc_alternative(void) { return alternative; }

uint32_t lve_model_ecc_ctrl(void) { return reg_ecc_ctrl; }

uint32_t lve_model_ecc_inject(void) { return reg_ecc_inject; }

/* STATE */
void lve_model_init(int ports) {
  ports_built = ports < 1 ? 1 : (ports > MAX_PORTS ? MAX_PORTS : ports);
  num_ports = role ? 1 : ports_built;
  lve_model_reset();
}

/* The role and the beat width are properties of the build, so a reset keeps them. */
void lve_model_set_role(int build_role) {
  role = build_role != 0;
  num_ports = role ? 1 : ports_built;
}

void lve_model_set_beat_bytes(int bytes) { beat_bytes = bytes == 16 ? 16 : 8; }

void lve_model_set_pipelines(int count) { pipelines = count < 0 ? 0 : count; }

void lve_model_set_masked(int build_masked) { masked = build_masked != 0; }

/* Pipelines of the shipped builds, unless set */
static int build_pipelines(void) {
  if (pipelines) return pipelines;
  if (role) return 1;
  if (beat_bytes == 16) return 5;
  return ports_built == 8 ? 4 : ports_built;
}

static void save_instance(instance_t *saved) {
  saved->ports_state = ports_state;
  saved->num_ports = num_ports;
  saved->ports_built = ports_built;
  saved->role = role;
  saved->masked = masked;
  saved->beat_bytes = beat_bytes;
  saved->pipelines = pipelines;
  saved->engine_ready = engine_ready;
  memcpy(saved->reg_frame_len, reg_frame_len, sizeof(reg_frame_len));
  saved->reg_grace = reg_grace;
  saved->reg_policy = reg_policy;
  saved->retired = retired;
  saved->retired_count = retired_count;
  saved->retired_size = retired_size;
  saved->used_blocks = used_blocks;
  saved->used_size = used_size;
  saved->used_count = used_count;
  saved->violations = violations;
  saved->reg_ecc_ctrl = reg_ecc_ctrl;
  saved->reg_ecc_inject = reg_ecc_inject;
  saved->irq_must = irq_must;
  saved->irq_may = irq_may;
  memcpy(saved->irq_epoch, irq_epoch, sizeof(irq_epoch));
  saved->ambiguities = ambiguities;
  saved->alternative = alternative;
  saved->mc = mc;
}

static void load_instance(const instance_t *saved) {
  ports_state = saved->ports_state;
  num_ports = saved->num_ports;
  ports_built = saved->ports_built;
  role = saved->role;
  masked = saved->masked;
  beat_bytes = saved->beat_bytes;
  pipelines = saved->pipelines;
  engine_ready = saved->engine_ready;
  memcpy(reg_frame_len, saved->reg_frame_len, sizeof(reg_frame_len));
  reg_grace = saved->reg_grace;
  reg_policy = saved->reg_policy;
  retired = saved->retired;
  retired_count = saved->retired_count;
  retired_size = saved->retired_size;
  used_blocks = saved->used_blocks;
  used_size = saved->used_size;
  used_count = saved->used_count;
  violations = saved->violations;
  reg_ecc_ctrl = saved->reg_ecc_ctrl;
  reg_ecc_inject = saved->reg_ecc_inject;
  irq_must = saved->irq_must;
  irq_may = saved->irq_may;
  memcpy(irq_epoch, saved->irq_epoch, sizeof(irq_epoch));
  ambiguities = saved->ambiguities;
  alternative = saved->alternative;
  mc = saved->mc;
}

/* Instance 0 is current from the start. Each instance keeps its own engine state, reuse record
   and violation count, so two engines on one link can be modelled side by side. */
void lve_model_select(int instance) {
  if (instance < 0 || instance >= INSTANCES || instance == current_instance) return;
  save_instance(&instances[current_instance]);
  current_instance = instance;
  if (instances[instance].ports_state == NULL) {
    ports_state = NULL;
    mc = NULL;
    num_ports = ports_built = 1;
    role = 0;
    masked = 0;
    beat_bytes = 8;
    pipelines = 0;
    retired = NULL;
    retired_count = retired_size = 0;
    used_blocks = NULL;
    used_size = used_count = 0;
    violations = 0;
    ambiguities = 0;
    memset(irq_epoch, 0, sizeof(irq_epoch));
    lve_model_reset();
    return;
  }
  load_instance(&instances[instance]);
}

void lve_model_reset(void) {
  if (ports_state == NULL) ports_state = (port_t *)calloc(MAX_PORTS, sizeof(port_t));
  memset(ports_state, 0, MAX_PORTS * sizeof(port_t));
  reg_frame_len[0] = reg_frame_len[1] = FRAME_LEN_RESET;
  reg_grace = LVE_GRACE_RESET;
  reg_policy = 0;
  engine_ready = 0;
  reg_ecc_ctrl = LVE_ECC_CTRL_RESET;
  reg_ecc_inject = 0;
  irq_must = 0;
  irq_may = 0;
  alternative = -1;
  if (mc == NULL) mc = (mc_t *)calloc(1, sizeof(mc_t));
  memset(mc, 0, sizeof(mc_t));
  mc->flip_row = -1;
  model_step++;
  for (int port = 0; port < MAX_PORTS; port++)
    for (int dir = 0; dir < 2; dir++) ports_state[port].pd[dir].frame_len = FRAME_LEN_RESET;
}

void lve_model_set_ready(int ready) {
  model_step++;
  engine_ready = ready != 0;
}

static void ensure_state(void) {
  if (ports_state == NULL || mc == NULL) lve_model_reset();
}

void lve_model_write(int address, int data) {
  ensure_state();
  model_step++;
  uint32_t value = (uint32_t)data;
  switch ((uint32_t)address) {
    case LVE_FRAME_LEN_DS: reg_frame_len[0] = value & FRAME_LEN_MASK; break;
    case LVE_FRAME_LEN_US: reg_frame_len[1] = value & FRAME_LEN_MASK; break;
    case LVE_GRACE: reg_grace = value & LVE_GRACE_MASK; break;
    case LVE_RX_POLICY: reg_policy = value & LVE_RX_POLICY_MASK; break;
    case LVE_IRQ_STATUS:
      irq_clear(value);
      mc_irq_clear(value);
      break;
    case LVE_ECC_CTRL: reg_ecc_ctrl = value & ECC_CTRL_MASK; break;
    case LVE_ECC_INJECT:
      /* a write that names an absent port arms nothing */
      reg_ecc_inject = value & ECC_INJECT_MASK;
      if (ECC_INJECT_PORT(reg_ecc_inject) >= num_ports) reg_ecc_inject &= ~LVE_ECC_INJECT_ARMED;
      break;
    default: mc_write((uint32_t)address, value); break;
  }
}

int lve_model_read(int address, uint32_t *value) {
  ensure_state();
  switch ((uint32_t)address) {
    case LVE_ID: *value = ID_VALUE; return 1;
    case LVE_VERSION: *value = VERSION_VALUE; return 1;
    case LVE_CONFIG:
      *value = (uint32_t)ports_built | ((uint32_t)build_pipelines() << CONFIG_PIPELINES_SHIFT) |
               ((uint32_t)role << CONFIG_ROLE_SHIFT) | ((uint32_t)beat_bytes << CONFIG_BEAT_SHIFT) |
               ((uint32_t)masked << CONFIG_MASKED_SHIFT);
      return 1;
    case LVE_FRAME_LEN_DS: *value = reg_frame_len[0]; return 1;
    case LVE_FRAME_LEN_US: *value = reg_frame_len[1]; return 1;
    case LVE_GRACE: *value = reg_grace; return 1;
    case LVE_RX_POLICY: *value = reg_policy; return 1;
    default: return mc_read((uint32_t)address, value);
  }
}

/* CLASSIFIER */
static entry_t *lookup(port_t *port, int port_id, int *way, int *row, int *stash) {
  for (int w = 0; w < WAYS; w++) {
    int r = lve_model_h3(w, port_id) & (class_rows() - 1);
    for (int e = 0; e < ROW_ENTRIES; e++) {
      entry_t *entry = &port->ways[w][r][e];
      if (entry->valid && entry->port_id == port_id) {
        if (way) *way = w;
        if (row) *row = r;
        if (stash) *stash = 0;
        return entry;
      }
    }
  }
  for (int s = 0; s < STASH; s++) {
    entry_t *entry = &port->stash[s];
    if (entry->valid && entry->port_id == port_id) {
      if (way) *way = 0;
      if (row) *row = s;
      if (stash) *stash = 1;
      return entry;
    }
  }
  return NULL;
}

static int insert(port_t *port, int port_id, int onu, int bcast, int encrypt) {
  entry_t *target = NULL;
  int best_load = ROW_ENTRIES + 1;

  if (lookup(port, port_id, NULL, NULL, NULL)) return LVE_RES_DUPLICATE;
  for (int w = 0; w < WAYS; w++) {
    int r = lve_model_h3(w, port_id) & (class_rows() - 1);
    int load = 0;
    entry_t *free_entry = NULL;
    for (int e = 0; e < ROW_ENTRIES; e++) {
      if (port->ways[w][r][e].valid) load++;
      else if (free_entry == NULL) free_entry = &port->ways[w][r][e];
    }
    if (free_entry && load < best_load) {
      best_load = load;
      target = free_entry;
    }
  }
  for (int s = 0; target == NULL && s < STASH; s++)
    if (!port->stash[s].valid) target = &port->stash[s];
  if (target == NULL) return LVE_RES_FULL;

  target->valid = 1;
  target->port_id = port_id;
  target->onu = onu;
  target->bcast = bcast;
  target->encrypt = encrypt;
  return LVE_RES_OK;
}

/* SWITCHING */
static void take(port_t *port, int context, int dir) {
  context_t *ctx = &port->contexts[context];
  if (dir == tx_dir()) {
    slot_t *old = &port->slots[context][ctx->active[dir]];
    old->fresh = 0;
    if (old->valid) retire_key(old->key);
  }
  ctx->active[dir] = ctx->target;
  ctx->taken[dir] = 1;
}

static void take_due(port_t *port, int context) {
  context_t *ctx = &port->contexts[context];
  for (int dir = 0; dir < 2; dir++)
    if (ctx->record && !ctx->taken[dir] && port->confirmed_valid[dir] &&
        port->confirmed[dir] >= ctx->frame)
      take(port, context, dir);
}

static int grace_open(port_t *port, int context) {
  context_t *ctx = &port->contexts[context];
  int dir = rx_dir();
  uint64_t count = port->confirmed[dir];
  return ctx->record && ctx->taken[dir] && port->confirmed_valid[dir] && ctx->frame <= count &&
         count <= ctx->end;
}

/* A key load of a slot, by opcode 5 or by a derive */
static int key_load(int port_index, int context, int slot, const uint8_t *key) {
  port_t *port = &ports_state[port_index];
  context_t *ctx = &port->contexts[context];
  slot_t *target = &port->slots[context][slot];
  uint64_t flips[3];

  take_due(port, context);
  if ((target->valid || target->poisoned) && (ctx->active[0] == slot || ctx->active[1] == slot))
    return LVE_RES_IN_USE;
  if (ctx->record && ctx->target == slot && !(ctx->taken[0] && ctx->taken[1])) {
    int untaken = !ctx->taken[0] && !ctx->taken[1];
    if (!untaken || !target->poisoned) {
      if (untaken && target->valid && target->doomed) {
        ambiguities++;
        alternative = LVE_RES_OK;
      }
      return LVE_RES_PENDING;
    }
  }
  if (ctx->record && ctx->target != slot && grace_open(port, context)) return LVE_RES_KEY_GRACE;
  injection_mask(port_index, 0, flips);
  write_row(port, target, flips);
  memcpy(target->key, key, 16);
  target->valid = 1;
  target->fresh = 1;
  memset(target->high_water, 0, sizeof(target->high_water));
  enter_row(port, target, slot_row(context, slot));
  return LVE_RES_OK;
}

/* COMMANDS */
static int command(int opcode, int port_index, int port_id, int entry_word, uint64_t frame,
                   int *read_word) {
  int onu = (int)((entry_word & LVE_CMD_ENTRY_ONU_MASK) >> LVE_CMD_ENTRY_ONU_SHIFT);
  int bcast = (entry_word & LVE_CMD_ENTRY_BCAST) != 0;
  int encrypt = (entry_word & LVE_CMD_ENTRY_ENCRYPT) != 0;
  int slot = (int)((entry_word & LVE_CMD_ENTRY_SLOT_MASK) >> LVE_CMD_ENTRY_SLOT_SHIFT);
  int context = bcast ? BCAST_CONTEXT : onu;

  *read_word = 0;
  alternative = -1;
  if (port_index < 0 || port_index >= num_ports) return LVE_RES_BAD_ARGUMENT;
  port_t *port = &ports_state[port_index];
  port_id &= 0xFFFF;
  frame &= FCNT_MASK;

  /* The ONU build knows ONU 0 only. The ONU field of a broadcast command names nothing, and a
     broadcast entry stores ONU 0 there. */
  if (role && (opcode == LVE_OP_INSERT || opcode == LVE_OP_MODIFY ||
               opcode == LVE_OP_KEY_LOAD || opcode == LVE_OP_ANNOUNCE)) {
    if (!bcast && onu != 0) return LVE_RES_BAD_ARGUMENT;
    onu = 0;
    context = bcast ? BCAST_CONTEXT : 0;
  }

  switch ((unsigned)opcode) {
    case LVE_OP_INSERT:
      return insert(port, port_id, onu, bcast, encrypt);

    case LVE_OP_DELETE:
    case LVE_OP_MODIFY:
    case LVE_OP_READ: {
      int way = 0, row = 0, stash = 0;
      entry_t *entry = lookup(port, port_id, &way, &row, &stash);
      if (entry == NULL) return LVE_RES_MISSING;
      if (opcode == LVE_OP_DELETE) {
        memset(entry, 0, sizeof(*entry));
      } else if (opcode == LVE_OP_MODIFY) {
        entry->onu = onu;
        entry->bcast = bcast;
        entry->encrypt = encrypt;
      } else {
        uint32_t word = ((uint32_t)entry->onu << LVE_CMD_READ_ONU_SHIFT) | LVE_CMD_READ_VALID |
                        (entry->bcast ? LVE_CMD_READ_BCAST : 0) |
                        (entry->encrypt ? LVE_CMD_READ_ENCRYPT : 0) |
                        ((uint32_t)way << LVE_CMD_READ_WAY_SHIFT) |
                        (stash ? LVE_CMD_READ_STASH : 0) | ((uint32_t)row << LVE_CMD_READ_ROW_SHIFT);
        *read_word = (int)word;
      }
      return LVE_RES_OK;
    }

    case LVE_OP_KEY_LOAD: {
      uint8_t key_bytes[16];
      if (!key_registers_written()) return LVE_RES_BAD_ARGUMENT;
      register_bytes(mc->key, key_bytes);
      return key_load(port_index, context, slot, key_bytes);
    }

    case LVE_OP_ANNOUNCE: {
      context_t *ctx = &port->contexts[context];
      take_due(port, context);
      for (int dir = 0; dir < 2; dir++)
        if (port->confirmed_valid[dir] && frame <= port->confirmed[dir]) return LVE_RES_PAST;
      if (ctx->record && ctx->taken[0] != ctx->taken[1]) return LVE_RES_HALF;
      if (grace_open(port, context)) return LVE_RES_SWITCH_GRACE;
      if (ctx->active[0] == slot || ctx->active[1] == slot) return LVE_RES_ACTIVE;
      if (!port->slots[context][slot].valid) return LVE_RES_EMPTY;
      if (port->slots[context][slot].doomed) {
        ambiguities++;
        alternative = LVE_RES_EMPTY;
      }
      if (!port->slots[context][slot].fresh) return LVE_RES_STALE;
      ctx->record = 1;
      ctx->target = slot;
      ctx->frame = frame;
      ctx->end = (frame + reg_grace) & FCNT_MASK;
      ctx->taken[0] = ctx->taken[1] = 0;
      return LVE_RES_OK;
    }

    case LVE_OP_ZEROIZE:
      for (int row = 0; row < ECC_ROWS; row++) {
        slot_t *zeroed = row_slot(port, row);
        leave_row(port, zeroed);
        rewrite_doomed(port, zeroed);
      }
      disarm(port_index);
      sk_zeroize(port_index);
      memset(port->slots, 0, sizeof(port->slots));
      memset(port->contexts, 0, sizeof(port->contexts));
      return LVE_RES_OK;

    default:
      return LVE_RES_BAD_ARGUMENT;
  }
}

static int mc_command(int opcode);

/* Judged at the CMD write ahead of every other result */
static int refused_unseeded(int opcode) {
  return masked && !mc->seeded &&
         (opcode == LVE_OP_KEY_LOAD || opcode == OP_SK_LOAD || opcode == OP_DERIVE);
}

int lve_model_command(int opcode, int port_index, int port_id, int entry_word, const uint32_t *key,
                      uint64_t frame, int *read_word) {
  int result;

  ensure_state();
  model_step++;
  *read_word = 0;
  alternative = -1;
  if (opcode == LVE_OP_KEY_LOAD && key != NULL) {
    for (int word = 0; word < 4; word++) {
      mc->key[word] = key[3 - word];
      mc->written[word] = 1;
    }
  }

  if (refused_unseeded(opcode)) {
    result = RES_NOT_SEEDED;
    if (opcode != LVE_OP_KEY_LOAD) mc->result = MC_RESULT_ENDED | RES_NOT_SEEDED;
  } else if (opcode >= OP_SK_LOAD && opcode <= OP_MIC_CHECK)
    result = mc_command(opcode);
  else
    result = command(opcode, port_index, port_id, entry_word, frame, read_word);

  /* the key registers clear when a key load ends, whatever its result */
  if (opcode == LVE_OP_KEY_LOAD || opcode == OP_SK_LOAD) {
    memset(mc->key, 0, sizeof(mc->key));
    memset(mc->written, 0, sizeof(mc->written));
  }
  if (opcode == LVE_OP_READ && result == LVE_RES_OK) {
    mc->cmd_read = (uint32_t)*read_word;
    mc->cmd_read_known = 1;
  } else if (opcode == LVE_OP_READ) {
    mc->cmd_read_known = 0;
  }
  mc->last_opcode = opcode;
  mc->cmd_status = CMD_STATUS_DONE | ((uint32_t)result << CMD_RESULT_SHIFT);
  return result;
}

/* FRAGMENT DECISION */
static void count(pd_t *pd, int cls, int frags, uint64_t bytes) {
  pd->frags[cls] += (uint64_t)frags;
  pd->bytes[cls] += bytes;
}

static void frame_mark(port_t *port, int dir, uint64_t count_value) {
  pd_t *pd = &port->pd[dir];
  uint64_t c = count_value & FCNT_MASK;

  if (!pd->seen) {
    pd->seen = 1;
    pd->confirmed = 0;
    pd->skip = 0;
    pd->cur = c;
    pd->seq = (c + 1) & FCNT_MASK;
  } else {
    int confirmed = c == ((pd->cur + 1) & FCNT_MASK) || c == pd->seq;
    pd->skip = !confirmed && c == ((pd->seq + 1) & FCNT_MASK);
    pd->seq = confirmed ? (c + 1) & FCNT_MASK : (pd->seq + 1) & FCNT_MASK;
    pd->cur = c;
    pd->confirmed = confirmed;
  }
  if (pd->confirmed) {
    port->confirmed_valid[dir] = 1;
    port->confirmed[dir] = pd->cur;
  }

  pd->frame_len = reg_frame_len[dir];
  pd->prev_end = 0;
  pd->burst_good = 0;
  pd->burst_prev_end = 0;
}

static void burst_mark(port_t *port, uint64_t user) {
  pd_t *pd = &port->pd[1];
  uint32_t offset = BURST_OFFSET(user);
  uint32_t length = BURST_LENGTH(user);
  int good = pd->seen && offset >= pd->burst_prev_end && offset + length <= pd->frame_len;

  pd->burst_good = good;
  pd->burst_offset = offset;
  pd->burst_length = length;
  pd->burst_onu = BURST_ONU(user);
  if (good) pd->burst_prev_end = offset + length;
}

static void decide(port_t *port, int dir, uint64_t user) {
  pd_t *pd = &port->pd[dir];
  uint32_t length = DESC_LENGTH(user);
  uint32_t offset = DESC_OFFSET(user);
  int port_id = (int)DESC_PORT_ID(user);
  int fcnt_low = DESC_FCNT_LOW(user);
  int cls = LVE_CLASS_NONE;
  int key_index = 0;
  entry_t *entry = NULL;
  int context = 0;

  pd->action = ACT_CLEAR;
  pd->desc = user & DESC_HEAD_MASK;
  pd->length_rule = 0;
  pd->fcnt = pd->cur;
  pd->index0 = offset / 8;
  pd->ks_block = -1;

  if (dir == rx_dir() && !engine_ready) {
    pd->action = ACT_DROP;
    pd->cls = LVE_CLASS_INIT;
    pd->decision_cls = LVE_CLASS_INIT;
    return;
  }

  /* checks 1 and 2 */
  if (DESC_HDR_ERR(user)) {
    cls = LVE_CLASS_HEADER;
  } else if (length == 0 || offset % 8 != 0 || offset < ((pd->prev_end + 7) & ~7u) ||
             offset + length > pd->frame_len) {
    cls = LVE_CLASS_DESCRIPTOR;
  } else {
    pd->prev_end = offset + length;
    pd->length_rule = 1;
  }

  /* lost mark: the first matching fragment that passes checks 1 and 2 confirms */
  if (pd->length_rule && pd->seen && pd->skip && !pd->confirmed &&
      fcnt_low == (int)(pd->cur & 0xF)) {
    pd->confirmed = 1;
    pd->skip = 0;
    pd->seq = (pd->cur + 1) & FCNT_MASK;
    port->confirmed_valid[dir] = 1;
    port->confirmed[dir] = pd->cur;
  }

  if (cls == LVE_CLASS_NONE && (!pd->seen || !pd->confirmed || fcnt_low != (int)(pd->cur & 0xF)))
    cls = LVE_CLASS_FRAME;
  if (cls == LVE_CLASS_NONE && dir == LVE_DIR_US &&
      (!pd->burst_good || offset < pd->burst_offset ||
       offset + length > pd->burst_offset + pd->burst_length))
    cls = LVE_CLASS_BURST;
  if (cls == LVE_CLASS_NONE) {
    entry = lookup(port, port_id, NULL, NULL, NULL);
    if (entry == NULL) cls = LVE_CLASS_PORT_ID;
  }
  if (cls == LVE_CLASS_NONE && dir == LVE_DIR_US && (entry->bcast || entry->onu != pd->burst_onu))
    cls = LVE_CLASS_BURST;

  if (cls == LVE_CLASS_NONE) {
    context_t *ctx;
    int slot = -1;
    int doomed_use = 0;
    uint64_t f = pd->cur;

    context = entry->bcast ? BCAST_CONTEXT : entry->onu;
    ctx = &port->contexts[context];
    if (ctx->record && !ctx->taken[dir] && f >= ctx->frame) take(port, context, dir);

    /* key selection */
    if (dir == tx_dir()) {
      if (entry->encrypt) {
        slot = ctx->active[dir];
        if (!port->slots[context][slot].valid) cls = LVE_CLASS_KEY;
        else if (port->slots[context][slot].doomed) doomed_use = 1;
      }
    } else {
      int index = DESC_KEY_INDEX(user);
      if (index == 0) {
        if (entry->encrypt) cls = LVE_CLASS_KEY;
      } else if (index == 3) {
        cls = LVE_CLASS_KEY;
      } else {
        slot = index - 1;
        int in_grace = ctx->record && ctx->taken[dir] && ctx->frame <= f && f <= ctx->end;
        if (!port->slots[context][slot].valid || (slot != ctx->active[dir] && !in_grace))
          cls = LVE_CLASS_KEY;
        else if (port->slots[context][slot].doomed)
          doomed_use = 1;
      }
    }

    /* A doomed slot that the fragment would use is certainly poisoned once it is judged,
       either by this read or earlier by the scrubber. A key error for another reason may
       still read the row. */
    if (doomed_use) cls = LVE_CLASS_KEY;
    if (slot >= 0 && cls == LVE_CLASS_KEY)
      fragment_read(port, &port->slots[context][slot], slot_row(context, slot), doomed_use);

    /* reuse guard */
    if (cls == LVE_CLASS_NONE && slot >= 0) {
      slot_t *key_slot = &port->slots[context][slot];
      mark_t *mark = &key_slot->high_water[dir];
      uint32_t blocks = (length + 15) / 16;
      uint32_t index = offset / 8;
      if (f < mark->frame || (f == mark->frame && index < mark->index)) {
        cls = LVE_CLASS_REUSE;
        fragment_read(port, key_slot, slot_row(context, slot), 0);
      } else {
        fragment_read(port, key_slot, slot_row(context, slot), 1);
        /* A fragment inside its frame keeps the next index below 2^16, so the mark has no
           roll-over. */
        if (index + blocks >= HW_INDEX_LIMIT) {
          fprintf(stderr, "model: high-water index %u out of range, port %d dir %d frame %llu\n",
                  index + blocks, (int)(port - ports_state), dir, (unsigned long long)f);
          violations++;
        }
        mark->frame = f;
        mark->index = index + blocks;
        pd->action = ACT_CRYPT;
        key_index = slot + 1;
        memcpy(pd->key, key_slot->key, 16);

        for (uint32_t block = 0; block < blocks; block++) {
          uint8_t counter[16];
          counter_block_bytes(dir, f, index + block, counter);
          if (record_block(block_fingerprint(pd->key, counter))) {
            fprintf(stderr, "model: counter block reused, port %d dir %d frame %llu index %u\n",
                    (int)(port - ports_state), dir, (unsigned long long)f, index + block);
            violations++;
          }
        }
        if (dir == tx_dir() && key_retired(pd->key)) {
          fprintf(stderr, "model: transmit fragment under a retired key, port %d frame %llu\n",
                  (int)(port - ports_state), (unsigned long long)f);
          violations++;
        }
      }
    }
  }

  pd->cls = cls;
  pd->decision_cls = cls;
  if (cls == LVE_CLASS_NONE) {
    pd->desc = (pd->desc & DESC_KEY_CLEAR) | ((uint64_t)key_index << DESC_KEY_SHIFT);
  } else if (dir == tx_dir() || (reg_policy & LVE_RX_POLICY_DROP(cls))) {
    pd->action = ACT_DROP;
  } else {
    pd->action = ACT_FLAG;
  }
}

/* BEATS */
static int full_keep(void) { return (1 << beat_bytes) - 1; }

static int popcount_keep(int keep) { return __builtin_popcount((unsigned)keep & 0xFFFF); }

static void unpack_lanes(uint64_t data_lo, uint64_t data_hi, uint8_t *lanes) {
  for (int lane = 0; lane < 8; lane++) {
    lanes[lane] = (uint8_t)(data_lo >> (8 * lane));
    lanes[8 + lane] = (uint8_t)(data_hi >> (8 * lane));
  }
}

static void pack_lanes(const uint8_t *lanes, int keep, uint64_t *data_lo, uint64_t *data_hi) {
  *data_lo = 0;
  *data_hi = 0;
  for (int lane = 0; lane < 8; lane++) {
    if ((keep >> lane) & 1) *data_lo |= (uint64_t)lanes[lane] << (8 * lane);
    if ((keep >> (8 + lane)) & 1) *data_hi |= (uint64_t)lanes[8 + lane] << (8 * lane);
  }
}

/* Beat b of a fragment takes keystream bytes from block b / 2 on 8-byte beats and from block b
   on 16-byte beats, so both widths give the same ciphertext. */
static void transform(pd_t *pd, int dir, uint8_t *lanes) {
  int block = beat_bytes == 16 ? pd->beat : pd->beat / 2;
  int first = beat_bytes == 16 ? 0 : 8 * (pd->beat % 2);

  if (pd->action != ACT_CRYPT) return;
  if (block != pd->ks_block) {
    uint8_t counter[16];
    counter_block_bytes(dir, pd->fcnt, pd->index0 + (uint32_t)block, counter);
    if (aes_bytes(pd->key, counter, pd->keystream) != 0) {
      fprintf(stderr, "model: OpenSSL AES failed\n");
      violations++;
    }
    pd->ks_block = block;
  }
  for (int lane = 0; lane < beat_bytes; lane++) lanes[lane] ^= pd->keystream[first + lane];
}

static void finish(pd_t *pd) {
  count(pd, LVE_CLASS_LENGTH, 0, pd->intake_bytes);
  if (pd->action == ACT_DROP) {
    count(pd, pd->cls, 1, pd->dropped);
  } else {
    count(pd, pd->cls, 1, pd->cls == LVE_CLASS_NONE ? 0 : pd->dropped);
    count(pd, LVE_CLASS_NONE, 0, pd->sent);
  }
  pd->in_packet = 0;
}

int lve_model_beat(int port_index, int dir, uint64_t data_lo, uint64_t data_hi, int keep,
                   int last, uint64_t user, uint64_t *out_lo, uint64_t *out_hi, int *out_keep,
                   int *out_last, uint64_t *out_user) {
  port_t *port = &ports_state[port_index];
  pd_t *pd = &port->pd[dir];
  uint8_t lanes[MAX_BEAT_BYTES];
  int flags = 0;
  int end_fragment = 0;

  model_step++;
  keep &= full_keep();
  *out_lo = 0;
  *out_hi = 0;
  *out_keep = 0;
  *out_last = 0;
  *out_user = 0;

  /* marks */
  if (!pd->in_packet && keep == 0 && last) {
    flags = LVE_BEAT_START | LVE_BEAT_MARK | LVE_BEAT_END;
    if (dir == rx_dir() && !engine_ready) return flags;
    if (!MARK_IS_BURST(user)) frame_mark(port, dir, MARK_FCNT(user));
    else if (dir == LVE_DIR_US) burst_mark(port, user);
    *out_last = 1;
    *out_user = user;
    return flags | LVE_BEAT_EMIT;
  }

  if (!pd->in_packet) {
    uint32_t length = DESC_LENGTH(user);
    pd->in_packet = 1;
    pd->beat = 0;
    pd->skipping = 0;
    pd->sent = 0;
    pd->dropped = 0;
    pd->intake_bytes = 0;
    pd->beats = (int)((length + (uint32_t)beat_bytes - 1) / (uint32_t)beat_bytes);
    pd->last_keep =
        length ? (int)((1u << (length - (uint32_t)beat_bytes * (uint32_t)(pd->beats - 1))) - 1) : 0;
    decide(port, dir, user);
    flags |= LVE_BEAT_START;
  }

  if (pd->action == ACT_CRYPT) flags |= LVE_BEAT_CRYPT;
  flags |= (pd->decision_cls & 0xF) << LVE_BEAT_DECISION_SHIFT;
  if (pd->action == ACT_DROP || pd->skipping) {
    /* The intake drops the beats after a length fault before the decision is known, so they
       take no delay-line entry and their bytes are counted as length whatever the class. */
    if (pd->skipping) {
      flags |= LVE_BEAT_INTAKE;
      pd->intake_bytes += (uint64_t)popcount_keep(keep);
    } else {
      pd->dropped += (uint64_t)popcount_keep(keep);
      if (pd->length_rule && !last) {
        int final_beat = pd->beat == pd->beats - 1;
        pd->skipping = final_beat || keep != full_keep();
      }
    }
    if (pd->action == ACT_DROP) flags |= LVE_BEAT_DROPPED;
    if (last) {
      flags |= LVE_BEAT_END | ((pd->cls & 0xF) << LVE_BEAT_CLASS_SHIFT);
      if (pd->skipping && pd->action != ACT_DROP) flags |= LVE_BEAT_CUT;
      finish(pd);
    }
    pd->beat++;
    return flags;
  }

  unpack_lanes(data_lo, data_hi, lanes);
  transform(pd, dir, lanes);
  pack_lanes(lanes, keep, out_lo, out_hi);
  *out_keep = keep;
  *out_user = pd->desc;

  if (pd->length_rule) {
    int final_beat = pd->beat == pd->beats - 1;
    int fault = 0;
    if (!final_beat && (last || keep != full_keep())) fault = 1;
    if (final_beat && (!last || keep != pd->last_keep)) fault = 1;
    if (fault) {
      /* an earlier check already named the class of a flagged fragment */
      if (pd->cls == LVE_CLASS_NONE) pd->cls = LVE_CLASS_LENGTH;
      pd->skipping = !last;
      flags |= LVE_BEAT_CUT;
    }
    end_fragment = final_beat || fault;
  } else {
    end_fragment = last;
  }

  pd->sent += (uint64_t)popcount_keep(keep);
  if (end_fragment) {
    *out_last = 1;
    flags |= LVE_BEAT_FRAGMENT_END | ((pd->cls & 0xF) << LVE_BEAT_CLASS_SHIFT);
    if (pd->cls != LVE_CLASS_NONE)
      *out_user |= DESC_ERR | ((uint64_t)(pd->cls & 0xF) << DESC_CLASS_SHIFT);
  }
  flags |= LVE_BEAT_EMIT;
  pd->beat++;

  if (last) {
    flags |= LVE_BEAT_END;
    finish(pd);
  }
  return flags;
}

/* QUERIES */
void lve_model_counter(int port, int dir, int cls, uint64_t *frags, uint64_t *bytes) {
  pd_t *pd = &ports_state[port].pd[dir];
  *frags = pd->frags[cls] & FCNT_MASK;
  *bytes = pd->bytes[cls] & FCNT_MASK;
}

int lve_model_confirmed(int port, int dir, uint64_t *count_value) {
  *count_value = ports_state[port].confirmed[dir];
  return ports_state[port].confirmed_valid[dir];
}

int lve_model_context(int port, int context, int *ds_active, int *us_active, int *record,
                      int *target, int *ds_taken, int *us_taken, uint64_t *frame, uint64_t *end) {
  context_t *ctx = &ports_state[port].contexts[context];
  *ds_active = ctx->active[0];
  *us_active = ctx->active[1];
  *record = ctx->record;
  *target = ctx->target;
  *ds_taken = ctx->taken[0];
  *us_taken = ctx->taken[1];
  *frame = ctx->frame;
  *end = ctx->end;
  return grace_open(&ports_state[port], context);
}

int lve_model_violations(void) { return violations; }

int lve_model_blocks(void) { return (int)used_count; }

/* CMAC */
static void register_bytes(const uint32_t *words, uint8_t *bytes) {
  for (int index = 0; index < 16; index++) bytes[index] = (uint8_t)(words[index / 4] >> (24 - 8 * (index % 4)));
}

static void bytes_register(const uint8_t *bytes, uint32_t *words) {
  for (int word = 0; word < 4; word++)
    words[word] = ((uint32_t)bytes[4 * word] << 24) | ((uint32_t)bytes[4 * word + 1] << 16) |
                  ((uint32_t)bytes[4 * word + 2] << 8) | bytes[4 * word + 3];
}

int lve_model_cmac(const uint8_t *key, const uint8_t *msg, int len, uint8_t *mac) {
  static EVP_MAC *algorithm;
  static const uint8_t empty[1] = {0};
  char cipher[] = "AES-128-CBC";
  OSSL_PARAM params[2];
  EVP_MAC_CTX *context;
  size_t length = 0;
  int status = 1;

  if (len < 0) return 1;
  if (algorithm == NULL) algorithm = EVP_MAC_fetch(NULL, "CMAC", NULL);
  if (algorithm == NULL) return 1;
  context = EVP_MAC_CTX_new(algorithm);
  if (context == NULL) return 1;
  params[0] = OSSL_PARAM_construct_utf8_string(OSSL_MAC_PARAM_CIPHER, cipher, 0);
  params[1] = OSSL_PARAM_construct_end();
  if (EVP_MAC_init(context, key, 16, params) == 1 &&
      EVP_MAC_update(context, len ? msg : empty, (size_t)len) == 1 &&
      EVP_MAC_final(context, mac, &length, 16) == 1 && length == 16)
    status = 0;
  EVP_MAC_CTX_free(context);
  return status;
}

static void cmac_checked(const uint8_t *key, const uint8_t *msg, int len, uint8_t *mac) {
  if (lve_model_cmac(key, msg, len, mac) != 0) {
    fprintf(stderr, "model: OpenSSL CMAC failed\n");
    memset(mac, 0, 16);
    violations++;
  }
}

static void derive_bytes(const uint8_t *session, const uint32_t *context, uint8_t *key) {
  uint8_t block[16];
  register_bytes(context, block);
  block[0] = LABEL_DATA_KEY;
  cmac_checked(session, block, 16, key);
}

static void mic_key_bytes(const uint8_t *session, uint8_t *key) {
  uint8_t block[16] = {LABEL_MIC_KEY};
  cmac_checked(session, block, 16, key);
}

static void mic_bytes(const uint8_t *session, int dir, int length, const uint8_t *message,
                      uint32_t *mic) {
  static uint8_t text[16 + MSG_BYTES];
  uint8_t integrity[16];
  uint8_t tag[16];

  if (length < 0) length = 0;
  if (length > MSG_BYTES) length = MSG_BYTES;
  mic_key_bytes(session, integrity);
  memset(text, 0, 16);
  text[0] = (uint8_t)(dir != 0);
  text[1] = (uint8_t)(length >> 8);
  text[2] = (uint8_t)length;
  if (length) memcpy(text + 16, message, (size_t)length);
  cmac_checked(integrity, text, 16 + length, tag);
  mic[0] = ((uint32_t)tag[0] << 24) | ((uint32_t)tag[1] << 16) | ((uint32_t)tag[2] << 8) | tag[3];
  mic[1] = ((uint32_t)tag[4] << 24) | ((uint32_t)tag[5] << 16) | ((uint32_t)tag[6] << 8) | tag[7];
}

void lve_model_derive_key(const uint32_t *session, const uint32_t *context, uint32_t *key) {
  uint8_t session_bytes[16], key_bytes[16];
  register_bytes(session, session_bytes);
  derive_bytes(session_bytes, context, key_bytes);
  bytes_register(key_bytes, key);
}

void lve_model_mic_key(const uint32_t *session, uint32_t *key) {
  uint8_t session_bytes[16], key_bytes[16];
  register_bytes(session, session_bytes);
  mic_key_bytes(session_bytes, key_bytes);
  bytes_register(key_bytes, key);
}

void lve_model_mic_value(const uint32_t *session, int dir, int length, const uint8_t *message,
                         uint32_t *mic) {
  uint8_t session_bytes[16];
  register_bytes(session, session_bytes);
  mic_bytes(session_bytes, dir, length, message, mic);
}

/* SESSION-KEY STORE */
static int onus(void) { return role ? 1 : ONUS; }

int lve_model_sk_rows(void) { return num_ports * onus(); }

static int sk_half_flips(const sk_row_t *row, int half) {
  const uint64_t even = 0x5555555555555555ull;
  uint64_t select = half ? ~even : even;
  return __builtin_popcountll(row->flips[0] & select) +
         __builtin_popcountll(row->flips[1] & select) +
         __builtin_popcountll(row->flips[2] & select & 0xFFFFull);
}

static int sk_outcome(const sk_row_t *row) {
  int worst = ECC_CLEAN;
  for (int half = 0; half < 2; half++) {
    int flips = sk_half_flips(row, half);
    if (flips >= 2) worst = ECC_UNCORRECTABLE;
    else if (flips == 1 && worst == ECC_CLEAN) worst = ECC_CORRECTED;
  }
  return worst;
}

static int sk_halves(const sk_row_t *row) {
  return (sk_half_flips(row, 0) ? 1 : 0) | (sk_half_flips(row, 1) ? 2 : 0);
}

static int sk_live(const sk_row_t *row) { return row->valid && !row->poisoned; }

static void sk_event(int index, int uncorrectable, int source) {
  mc->events[index][sk_halves(&mc->rows[index])][uncorrectable] |= (uint8_t)(1u << source);
  irq_may |= uncorrectable ? LVE_IRQ_ECC_POISONED : LVE_IRQ_ECC_CORRECTED;
}

/* After a write or a flip: the scrub may find the row's error at any later time. Its event is
   recorded when the error state ends, or read from the row while it lasts, so that a state that
   lasted no cycle is never a possible SK_LAST. */
static void sk_enter(int index) {
  sk_row_t *row = &mc->rows[index];
  int outcome = sk_outcome(row);

  if (!sk_live(row) || row->doomed) return;
  if (outcome == ECC_CLEAN) {
    row->pending = 0;
  } else if (outcome == ECC_CORRECTED) {
    row->pending = 1;
    row->epoch[0] = irq_epoch[0];
    irq_may |= LVE_IRQ_ECC_CORRECTED;
  } else if (outcome == ECC_UNCORRECTABLE) {
    row->pending = 0;
    row->doomed = 1;
    row->epoch[1] = irq_epoch[1];
    irq_may |= LVE_IRQ_ECC_POISONED;
  }
}

/* Before a rewrite or a flip: the scrub may already have counted the row's error. Every command
   on a doomed row ends with session key uncorrectable, whoever poisons it, so only the counts
   are open and lve_model_ecc_ambiguous is left alone. */
static void sk_leave(int index, int rewrite) {
  sk_row_t *row = &mc->rows[index];

  if (!sk_live(row)) return;
  if (row->pending || row->doomed) sk_event(index, row->doomed, SK_SRC_SCRUB);
  if (row->pending) {
    mc->corrected_extra++;
    row->pending = 0;
  }
  if (row->doomed && rewrite) mc->uncorrectable_lost++;
}

static void sk_write(int index, const uint8_t *key, const uint64_t *flips) {
  sk_row_t *row = &mc->rows[index];
  sk_leave(index, 1);
  memset(row, 0, sizeof(*row));
  memcpy(row->key, key, 16);
  memcpy(row->flips, flips, sizeof(row->flips));
  row->valid = 1;
  sk_enter(index);
}

static void sk_zeroize(int port_index) {
  for (int onu = 0; onu < onus(); onu++) {
    int index = port_index * onus() + onu;
    sk_leave(index, 1);
    memset(&mc->rows[index], 0, sizeof(sk_row_t));
  }
}

static void sk_poison(int index) {
  sk_row_t *row = &mc->rows[index];
  row->poisoned = 1;
  row->doomed = 0;
  row->pending = 0;
  mc->uncorrectable++;
  irq_may |= LVE_IRQ_ECC_POISONED;
  if (row->epoch[1] == irq_epoch[1]) irq_must |= LVE_IRQ_ECC_POISONED;
}

static void sk_correct(int index) {
  sk_row_t *row = &mc->rows[index];
  memset(row->flips, 0, sizeof(row->flips));
  row->pending = 0;
  mc->corrected++;
  irq_may |= LVE_IRQ_ECC_CORRECTED;
  if (row->epoch[0] == irq_epoch[0]) irq_must |= LVE_IRQ_ECC_CORRECTED;
}

/* A command's read of its session row */
static int sk_read(int index, uint8_t *key) {
  sk_row_t *row = &mc->rows[index];

  if (!row->valid) return RES_NO_SESSION;
  if (row->poisoned) return RES_SK_UNCORRECTABLE;
  if (row->doomed) {
    sk_event(index, 1, SK_SRC_SCRUB);
    sk_event(index, 1, SK_SRC_COMMAND);
    sk_poison(index);
    return RES_SK_UNCORRECTABLE;
  }
  if (row->pending) {
    sk_event(index, 0, SK_SRC_SCRUB);
    sk_event(index, 0, SK_SRC_COMMAND);
    sk_correct(index);
  }
  memcpy(key, row->key, 16);
  return LVE_RES_OK;
}

/* Flips of one row with no other model call between them are placed in one cycle, so the scrub
   cannot have repaired the row between them. */
void lve_model_sk_flip(int index, int bit) {
  if (mc == NULL || index < 0 || index >= lve_model_sk_rows() || bit < 0 || bit >= ECC_CODE_W)
    return;
  sk_row_t *row = &mc->rows[index];

  int same_cycle = mc->flip_row == index && mc->flip_step == model_step;
  if (!same_cycle) sk_leave(index, 0);
  mc->flip_row = index;
  mc->flip_step = model_step;
  row->flips[bit / 64] ^= 1ull << (bit % 64);
  if (sk_live(row) && row->doomed && sk_outcome(row) != ECC_UNCORRECTABLE) {
    if (same_cycle) {
      row->doomed = 0;
    } else {
      /* the row stays doomed, but the engine may have poisoned it or may never do so */
      mc->uncorrectable_lost++;
    }
  }
  sk_enter(index);
}

int lve_model_sk_row(int index, int *flips0, int *flips1, int *valid, int *poisoned) {
  *flips0 = *flips1 = *valid = *poisoned = 0;
  if (mc == NULL || index < 0 || index >= lve_model_sk_rows()) return -1;
  sk_row_t *row = &mc->rows[index];
  *flips0 = sk_half_flips(row, 0);
  *flips1 = sk_half_flips(row, 1);
  *valid = row->valid;
  *poisoned = row->poisoned;
  return sk_outcome(row);
}

void lve_model_sk_settle(void) {
  ensure_state();
  model_step++;
  for (int index = 0; index < lve_model_sk_rows(); index++) {
    sk_row_t *row = &mc->rows[index];
    if (!sk_live(row)) continue;
    if (row->pending || row->doomed) sk_event(index, row->doomed, SK_SRC_SCRUB);
    if (row->doomed) sk_poison(index);
    else if (row->pending) sk_correct(index);
  }
}

void lve_model_sk_counts(uint32_t *corrected_min, uint32_t *corrected_max,
                         uint32_t *uncorrectable_min, uint32_t *uncorrectable_max) {
  uint64_t pending = 0, doomed = 0;
  ensure_state();
  for (int index = 0; index < lve_model_sk_rows(); index++) {
    const sk_row_t *row = &mc->rows[index];
    if (!sk_live(row)) continue;
    pending += (uint64_t)row->pending;
    doomed += (uint64_t)row->doomed;
  }
  *corrected_min = saturate(mc->corrected);
  *corrected_max = saturate(mc->corrected + mc->corrected_extra + pending);
  *uncorrectable_min = saturate(mc->uncorrectable);
  *uncorrectable_max = saturate(mc->uncorrectable + mc->uncorrectable_lost + doomed);
}

int lve_model_sk_last_ok(uint32_t value) {
  ensure_state();
  if (value & ~SK_LAST_MASK) return 0;
  if (!(value & SK_LAST_RECORDED)) return value == 0 && mc->corrected == 0 && mc->uncorrectable == 0;

  int index = (int)(value & SK_LAST_ROW_MASK);
  int halves = (int)((value >> SK_LAST_HALVES_SHIFT) & 3u);
  int uncorrectable = (value & SK_LAST_UNCORRECTABLE) != 0;
  int source = (int)((value >> SK_LAST_SOURCE_SHIFT) & 1u);
  if (index >= lve_model_sk_rows()) return 0;
  if ((mc->events[index][halves][uncorrectable] >> source) & 1) return 1;

  /* the scrub may find a lasting error state now */
  const sk_row_t *row = &mc->rows[index];
  return source == SK_SRC_SCRUB && sk_live(row) && (row->pending || row->doomed) &&
         row->doomed == uncorrectable && sk_halves(row) == halves;
}

int lve_model_mic_irq(void) { return mc != NULL && mc->mic_irq; }

/* Errors still waiting for the scrub may be counted after an interrupt clear. */
static void mc_irq_clear(uint32_t bits) {
  if (bits & IRQ_MIC_MISMATCH) mc->mic_irq = 0;
  for (int index = 0; index < lve_model_sk_rows(); index++) {
    const sk_row_t *row = &mc->rows[index];
    if (!sk_live(row)) continue;
    if ((bits & LVE_IRQ_ECC_POISONED) && row->doomed) irq_may |= LVE_IRQ_ECC_POISONED;
    if ((bits & LVE_IRQ_ECC_CORRECTED) && row->pending) irq_may |= LVE_IRQ_ECC_CORRECTED;
  }
}

/* SEEDING */
/* A SEED write as the engine would end it: 0 completes, 1 PSLVERR. The caller has judged the
   build and the access's PPROT. */
static int seed_write(int word, uint32_t value) {
  if (word < SEED_WORDS - 1) {
    mc->seed[word] = value;
    mc->seed_written[word] = 1;
    return 0;
  }
  for (int earlier = 0; earlier < SEED_WORDS - 1; earlier++)
    if (!mc->seed_written[earlier]) {
      mc->seed_refusals++;
      return 1;
    }
  mc->seed[word] = value;
  memcpy(mc->taken_seed, mc->seed, sizeof(mc->seed));
  memset(mc->seed, 0, sizeof(mc->seed));
  memset(mc->seed_written, 0, sizeof(mc->seed_written));
  mc->takes++;
  mc->warming = 1;
  return 0;
}

int lve_model_seeded(int *may) {
  ensure_state();
  *may = masked && (mc->seeded || mc->warming);
  return masked && mc->seeded;
}

void lve_model_seed_warm(void) {
  ensure_state();
  model_step++;
  if (!masked || !mc->warming) return;
  mc->warming = 0;
  mc->seeded = 1;
}

int lve_model_seed_takes(void) { return mc == NULL ? 0 : mc->takes; }

int lve_model_seed_written(int word) {
  if (mc == NULL || word < 0 || word >= SEED_WORDS) return 0;
  return mc->seed_written[word];
}

/* MESSAGE COMMANDS */
static int key_registers_written(void) {
  return mc->written[0] && mc->written[1] && mc->written[2] && mc->written[3];
}

static int target_bad(void) {
  return TARGET_PORT(mc->target) >= num_ports || TARGET_BCAST(mc->target) ||
         TARGET_ONU(mc->target) >= onus();
}

static int mc_command(int opcode) {
  int port_index = TARGET_PORT(mc->target);
  int onu = TARGET_ONU(mc->target);
  int index = port_index * onus() + onu;
  int length = MSG_LENGTH(mc->msg);
  int result;
  uint8_t session[16];

  if (opcode == OP_MIC_GEN || opcode == OP_MIC_CHECK) {
    mic_undo_t *undo = &mc->undo;
    undo->row = target_bad() ? -1 : index;
    if (undo->row >= 0) undo->saved = mc->rows[index];
    undo->corrected = mc->corrected;
    undo->uncorrectable = mc->uncorrectable;
    undo->irq_must = irq_must;
    memcpy(undo->mic, mc->mic, sizeof(undo->mic));
    undo->mic_fails = mc->mic_fails;
    undo->mic_irq = mc->mic_irq;
  }

  if (target_bad()) {
    result = LVE_RES_BAD_ARGUMENT;
  } else if (opcode == OP_SK_LOAD) {
    if (key_registers_written()) {
      uint8_t key[16];
      uint64_t flips[3];
      register_bytes(mc->key, key);
      injection_mask(port_index, 1, flips);
      sk_write(index, key, flips);
      result = LVE_RES_OK;
    } else {
      result = LVE_RES_BAD_ARGUMENT;
    }
  } else if (opcode == OP_DERIVE) {
    result = sk_read(index, session);
    if (result == LVE_RES_OK) {
      uint8_t derived[16];
      derive_bytes(session, mc->context, derived);
      result = key_load(port_index, onu, TARGET_SLOT(mc->target), derived);
    }
  } else if (length > MSG_BYTES) {
    result = LVE_RES_BAD_ARGUMENT;
  } else {
    uint32_t mic[2];
    result = sk_read(index, session);
    if (result == LVE_RES_OK) {
      mic_bytes(session, MSG_DIR(mc->msg), length, mc->buffer, mic);
      if (!MSG_MIC8(mc->msg)) mic[1] = 0;
      if (opcode == OP_MIC_GEN) {
        memcpy(mc->mic, mic, sizeof(mic));
      } else if (mic[0] != mc->mic[0] || (MSG_MIC8(mc->msg) && mic[1] != mc->mic[1])) {
        result = RES_MIC_MISMATCH;
        if (mc->mic_fails < LVE_ECC_COUNT_MAX) mc->mic_fails++;
        mc->mic_irq = 1;
      }
    }
  }
  mc->result = MC_RESULT_ENDED | (uint32_t)result;
  return result;
}

/* The read of the session row may or may not have happened before the abort, so the row goes
   back to the state it had, which leaves its error to the scrub's free order. */
void lve_model_mic_abort(void) {
  ensure_state();
  model_step++;
  mic_undo_t *undo = &mc->undo;

  if (mc->last_opcode != OP_MIC_GEN && mc->last_opcode != OP_MIC_CHECK) return;
  if (undo->row >= 0 && undo->row < SK_MAX_ROWS) mc->rows[undo->row] = undo->saved;
  mc->corrected = undo->corrected;
  mc->uncorrectable = undo->uncorrectable;
  irq_must = undo->irq_must;
  memcpy(mc->mic, undo->mic, sizeof(mc->mic));
  mc->mic_fails = undo->mic_fails;
  mc->mic_irq = undo->mic_irq;
  mc->result = MC_RESULT_ENDED | RES_ABORTED;
  mc->last_opcode = -1;
}

void lve_model_set_busy(int busy) {
  ensure_state();
  model_step++;
  mc->busy = busy != 0;
}

static int message_running(void) {
  return mc->busy && (mc->last_opcode == OP_MIC_GEN || mc->last_opcode == OP_MIC_CHECK);
}

/* REGISTERS FROM 0x180 AND THE BUFFER */
static void mc_write(uint32_t address, uint32_t value) {
  if (address >= REG_BUFFER && address < REG_MAP_END) {
    uint32_t byte = (address - REG_BUFFER) & ~3u;
    for (int lane = 0; lane < 4; lane++) mc->buffer[byte + lane] = (uint8_t)(value >> (24 - 8 * lane));
    return;
  }
  if (address >= LVE_KEY(0) && address <= LVE_KEY(3) && (address & 3u) == 0) {
    int word = (int)((address - LVE_KEY(0)) / 4);
    mc->key[word] = value;
    mc->written[word] = 1;
    return;
  }
  if (address >= REG_MC_CTX(0) && address <= REG_MC_CTX(3) && (address & 3u) == 0) {
    int word = (int)((address - REG_MC_CTX(0)) / 4);
    mc->context[word] = word ? value : value & CTX0_MASK;
    return;
  }
  if (address >= REG_SEED(0) && address <= REG_SEED(SEED_WORDS - 1) && (address & 3u) == 0) {
    if (masked) seed_write((int)((address - REG_SEED(0)) / 4), value);
    return;
  }
  switch (address) {
    case LVE_CMD_PORT_ID: mc->cmd_port_id = value & LVE_CMD_PORT_ID_MASK; break;
    case LVE_CMD_ENTRY: mc->cmd_entry = value & CMD_ENTRY_MASK; break;
    case LVE_CMD_FRAME_LO: mc->cmd_frame[0] = value; break;
    case LVE_CMD_FRAME_HI: mc->cmd_frame[1] = value & LVE_CMD_FRAME_HI_MASK; break;
    case LVE_CNT_SEL: mc->cnt_sel = value & (LVE_CNT_SEL_CLASS_MASK | LVE_CNT_SEL_PD_MASK); break;
    case LVE_IRQ_ENABLE: mc->irq_enable = value & IRQ_ENABLE_MASK; break;
    case REG_MC_TARGET: mc->target = value & TARGET_MASK; break;
    case REG_MC_MSG: mc->msg = value & MSG_MASK; break;
    case REG_MIC(0): mc->mic[0] = value; break;
    case REG_MIC(1): mc->mic[1] = value; break;
    default: break;
  }
}

/* 1 for the registers from 0x180 up whose value the model knows, and the buffer */
static int mc_read(uint32_t address, uint32_t *value) {
  *value = 0;
  if (address >= REG_BUFFER && address < REG_MAP_END) {
    uint32_t byte = (address - REG_BUFFER) & ~3u;
    for (int lane = 0; lane < 4; lane++) *value |= (uint32_t)mc->buffer[byte + lane] << (24 - 8 * lane);
    return 1;
  }
  if (address >= REG_MC_CTX(0) && address <= REG_MC_CTX(3) && (address & 3u) == 0) {
    *value = mc->context[(address - REG_MC_CTX(0)) / 4];
    return 1;
  }
  switch (address) {
    case REG_MC_TARGET: *value = mc->target; return 1;
    case REG_MC_MSG: *value = mc->msg; return 1;
    case REG_MIC(0): *value = mc->mic[0]; return 1;
    case REG_MIC(1): *value = mc->mic[1]; return 1;
    case REG_MC_RESULT: *value = mc->result; return 1;
    case REG_MIC_FAILS: *value = saturate(mc->mic_fails); return 1;
    default: return 0;
  }
}

/* ENGINE ACCESS */
enum { ACCESS_OK = 0, ACCESS_ERROR = 1, ACCESS_UNKNOWN = 2, ACCESS_FREE = -1 };

static int cmd_write(uint32_t value, int secure) {
  int opcode = (int)(value & LVE_CMD_OPCODE_MASK);
  int port_index = (int)((value & LVE_CMD_PORT_MASK) >> LVE_CMD_PORT_SHIFT);
  int read_word;

  if (!engine_ready) return ACCESS_ERROR;
  if (opcode >= (int)LVE_OP_KEY_LOAD && opcode <= OP_MIC_CHECK && !secure) return ACCESS_ERROR;
  if (mc->busy) {
    if (opcode != LVE_OP_ZEROIZE || !message_running()) return ACCESS_ERROR;
    lve_model_mic_abort();
  }
  lve_model_command(opcode, port_index, (int)mc->cmd_port_id, (int)mc->cmd_entry, NULL,
                    ((uint64_t)mc->cmd_frame[1] << 32) | mc->cmd_frame[0], &read_word);
  return ACCESS_OK;
}

static int read_only(int write, uint32_t value, uint32_t *read_value) {
  if (write) return ACCESS_ERROR;
  *read_value = value;
  return ACCESS_OK;
}

int lve_model_access(int write, int address, uint32_t data, int prot, uint32_t *read_value) {
  uint32_t at = (uint32_t)address;
  int secure = (prot & 3) == (int)LVE_KEY_PPROT_PRIVILEGED;

  ensure_state();
  model_step++;
  *read_value = 0;
  if (address < 0 || at >= REG_MAP_END || (at & 3u)) return ACCESS_FREE;

  /* message buffer */
  if (at >= REG_BUFFER) {
    if (!engine_ready) return ACCESS_FREE;
    if (!secure || message_running()) return ACCESS_ERROR;
    if (write) mc_write(at, data);
    else mc_read(at, read_value);
    return ACCESS_OK;
  }

  /* arguments of the message commands */
  if (at >= REG_MC_TARGET && at <= REG_MIC(1)) {
    if (!secure) return ACCESS_ERROR;
    if (write && at >= REG_MIC(0) && message_running()) return ACCESS_ERROR;
    if (write) mc_write(at, data);
    else mc_read(at, read_value);
    return ACCESS_OK;
  }

  /* per-port ECC registers, absent ports read zero */
  if (at >= LVE_ECC_CORR(0) && at < REG_MC_TARGET) {
    if (write) return ACCESS_ERROR;
    return (int)((at - LVE_ECC_CORR(0)) / LVE_ECC_STRIDE) >= num_ports ? ACCESS_OK : ACCESS_UNKNOWN;
  }

  /* pipeline counters */
  if (at >= LVE_PIPE_LO(0) && at <= LVE_PIPE_HI(4)) {
    if (write) return ACCESS_ERROR;
    return (int)((at - LVE_PIPE_LO(0)) / 8) >= build_pipelines() ? ACCESS_OK : ACCESS_UNKNOWN;
  }

  if (at >= LVE_KEY(0) && at <= LVE_KEY(3)) {
    if (!write) return ACCESS_OK;
    if (!secure) return ACCESS_ERROR;
    mc_write(at, data);
    return ACCESS_OK;
  }

  /* seed words, unmapped in an unmasked build */
  if (at >= REG_SEED(0) && at <= REG_SEED(SEED_WORDS - 1)) {
    if (!masked) return ACCESS_ERROR;
    if (!write) return ACCESS_OK;
    if (!secure) return ACCESS_ERROR;
    return seed_write((int)((at - REG_SEED(0)) / 4), data) ? ACCESS_ERROR : ACCESS_OK;
  }

  switch (at) {
    case LVE_ID:
    case LVE_VERSION:
    case LVE_CONFIG: {
      uint32_t value = 0;
      lve_model_read(address, &value);
      return read_only(write, value, read_value);
    }

    case LVE_FRAME_LEN_DS:
    case LVE_FRAME_LEN_US:
    case LVE_GRACE:
    case LVE_RX_POLICY:
    case LVE_ECC_CTRL:
    case LVE_ECC_INJECT:
    case LVE_CMD_PORT_ID:
    case LVE_CMD_ENTRY:
    case LVE_CMD_FRAME_LO:
    case LVE_CMD_FRAME_HI:
    case LVE_CNT_SEL:
    case LVE_IRQ_ENABLE:
      if (write) {
        lve_model_write(address, (int)data);
        return ACCESS_OK;
      }
      switch (at) {
        case LVE_ECC_CTRL: *read_value = reg_ecc_ctrl; break;
        case LVE_ECC_INJECT: *read_value = reg_ecc_inject; break;
        case LVE_CMD_PORT_ID: *read_value = mc->cmd_port_id; break;
        case LVE_CMD_ENTRY: *read_value = mc->cmd_entry; break;
        case LVE_CMD_FRAME_LO: *read_value = mc->cmd_frame[0]; break;
        case LVE_CMD_FRAME_HI: *read_value = mc->cmd_frame[1]; break;
        case LVE_CNT_SEL: *read_value = mc->cnt_sel; break;
        case LVE_IRQ_ENABLE: *read_value = mc->irq_enable; break;
        default: lve_model_read(address, read_value); break;
      }
      return ACCESS_OK;

    case LVE_IRQ_STATUS:
      if (!write) return ACCESS_UNKNOWN;
      lve_model_write(address, (int)data);
      return ACCESS_OK;

    case LVE_CMD:
      return write ? cmd_write(data, secure) : ACCESS_OK;

    case LVE_CMD_STATUS:
      return read_only(write, mc->cmd_status, read_value);

    case LVE_CMD_READ:
      if (write) return ACCESS_ERROR;
      if (!mc->cmd_read_known) return ACCESS_UNKNOWN;
      *read_value = mc->cmd_read;
      return ACCESS_OK;

    case LVE_SNAP:
      return ACCESS_OK;

    case REG_MC_RESULT:
    case REG_MIC_FAILS: {
      uint32_t value = 0;
      mc_read(at, &value);
      return read_only(write, value, read_value);
    }

    case LVE_STATUS:
    case LVE_SNAP_CYCLES_LO:
    case LVE_SNAP_CYCLES_HI:
    case LVE_CNT_FRAGS_LO:
    case LVE_CNT_FRAGS_HI:
    case LVE_CNT_BYTES_LO:
    case LVE_CNT_BYTES_HI:
    case REG_SK_CORR:
    case REG_SK_UNCORR:
    case REG_SK_LAST:
    case REG_SK_PASSES:
      return write ? ACCESS_ERROR : ACCESS_UNKNOWN;

    default:
      return ACCESS_ERROR;
  }
}
