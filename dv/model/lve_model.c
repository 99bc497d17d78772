#include "lve_model.h"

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
   LVE_ECC_INJECT_FLIP_B | LVE_ECC_INJECT_PORT_MASK | LVE_ECC_INJECT_ARMED)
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

/* REGISTERS */
#define ID_VALUE          0x4C564530u
#define VERSION_VALUE     0x00010300u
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

static port_t *ports_state;
static int num_ports = 1;
static int ports_built = 1;
static int role;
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

/* MODEL INSTANCES */
typedef struct {
  port_t *ports_state;
  int num_ports;
  int ports_built;
  int role;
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

static void injection_mask(int port_index, uint64_t *flips) {
  memset(flips, 0, 3 * sizeof(uint64_t));
  if (!(reg_ecc_inject & LVE_ECC_INJECT_ARMED)) return;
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
}

static void load_instance(const instance_t *saved) {
  ports_state = saved->ports_state;
  num_ports = saved->num_ports;
  ports_built = saved->ports_built;
  role = saved->role;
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
}

/* Instance 0 is current from the start. Each instance keeps its own engine state, reuse record
   and violation count, so two engines on one link can be modelled side by side. */
void lve_model_select(int instance) {
  if (instance < 0 || instance >= INSTANCES || instance == current_instance) return;
  save_instance(&instances[current_instance]);
  current_instance = instance;
  if (instances[instance].ports_state == NULL) {
    ports_state = NULL;
    num_ports = ports_built = 1;
    role = 0;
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
  for (int port = 0; port < MAX_PORTS; port++)
    for (int dir = 0; dir < 2; dir++) ports_state[port].pd[dir].frame_len = FRAME_LEN_RESET;
}

void lve_model_set_ready(int ready) { engine_ready = ready != 0; }

void lve_model_write(int address, int data) {
  uint32_t value = (uint32_t)data;
  switch ((uint32_t)address) {
    case LVE_FRAME_LEN_DS: reg_frame_len[0] = value & FRAME_LEN_MASK; break;
    case LVE_FRAME_LEN_US: reg_frame_len[1] = value & FRAME_LEN_MASK; break;
    case LVE_GRACE: reg_grace = value & LVE_GRACE_MASK; break;
    case LVE_RX_POLICY: reg_policy = value & LVE_RX_POLICY_MASK; break;
    case LVE_IRQ_STATUS: irq_clear(value); break;
    case LVE_ECC_CTRL: reg_ecc_ctrl = value & ECC_CTRL_MASK; break;
    case LVE_ECC_INJECT: reg_ecc_inject = value & ECC_INJECT_MASK; break;
    default: break;
  }
}

int lve_model_read(int address, uint32_t *value) {
  switch ((uint32_t)address) {
    case LVE_ID: *value = ID_VALUE; return 1;
    case LVE_VERSION: *value = VERSION_VALUE; return 1;
    case LVE_CONFIG:
      *value = (uint32_t)ports_built | ((uint32_t)build_pipelines() << CONFIG_PIPELINES_SHIFT) |
               ((uint32_t)role << CONFIG_ROLE_SHIFT) | ((uint32_t)beat_bytes << CONFIG_BEAT_SHIFT);
      return 1;
    case LVE_FRAME_LEN_DS: *value = reg_frame_len[0]; return 1;
    case LVE_FRAME_LEN_US: *value = reg_frame_len[1]; return 1;
    case LVE_GRACE: *value = reg_grace; return 1;
    case LVE_RX_POLICY: *value = reg_policy; return 1;
    default: *value = 0; return 0;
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

/* COMMANDS */
int lve_model_command(int opcode, int port_index, int port_id, int entry_word, const uint32_t *key,
                      uint64_t frame, int *read_word) {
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
      context_t *ctx = &port->contexts[context];
      slot_t *target = &port->slots[context][slot];
      uint64_t flips[3];
      take_due(port, context);
      if ((target->valid || target->poisoned) &&
          (ctx->active[0] == slot || ctx->active[1] == slot))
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
      injection_mask(port_index, flips);
      write_row(port, target, flips);
      words_to_bytes(key, target->key);
      target->valid = 1;
      target->fresh = 1;
      memset(target->high_water, 0, sizeof(target->high_water));
      enter_row(port, target, slot_row(context, slot));
      return LVE_RES_OK;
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
      memset(port->slots, 0, sizeof(port->slots));
      memset(port->contexts, 0, sizeof(port->contexts));
      return LVE_RES_OK;

    default:
      return LVE_RES_BAD_ARGUMENT;
  }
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

/* MANAGEMENT CRYPTO */
static void unfinished(const char *name) {
  fprintf(stderr, "model: %s is not implemented yet\n", name);
  abort();
}

int lve_model_access(int write, int address, uint32_t data, int prot, uint32_t *read_value) {
  (void)write; (void)address; (void)data; (void)prot; (void)read_value;
  unfinished("lve_model_access");
  return 1;
}
void lve_model_set_busy(int busy) { (void)busy; unfinished("lve_model_set_busy"); }
void lve_model_mic_abort(void) { unfinished("lve_model_mic_abort"); }
int lve_model_cmac(const uint8_t *key, const uint8_t *msg, int len, uint8_t *mac) {
  (void)key; (void)msg; (void)len; (void)mac;
  unfinished("lve_model_cmac");
  return 1;
}
void lve_model_derive_key(const uint32_t *session, const uint32_t *context, uint32_t *key) {
  (void)session; (void)context; (void)key;
  unfinished("lve_model_derive_key");
}
void lve_model_mic_key(const uint32_t *session, uint32_t *key) {
  (void)session; (void)key;
  unfinished("lve_model_mic_key");
}
void lve_model_mic_value(const uint32_t *session, int dir, int length, const uint8_t *message,
                         uint32_t *mic) {
  (void)session; (void)dir; (void)length; (void)message; (void)mic;
  unfinished("lve_model_mic_value");
}
int lve_model_sk_rows(void) { unfinished("lve_model_sk_rows"); return 0; }
void lve_model_sk_flip(int row, int bit) { (void)row; (void)bit; unfinished("lve_model_sk_flip"); }
int lve_model_sk_row(int row, int *flips0, int *flips1, int *valid, int *poisoned) {
  (void)row; (void)flips0; (void)flips1; (void)valid; (void)poisoned;
  unfinished("lve_model_sk_row");
  return -1;
}
void lve_model_sk_settle(void) { unfinished("lve_model_sk_settle"); }
void lve_model_sk_counts(uint32_t *corrected_min, uint32_t *corrected_max,
                         uint32_t *uncorrectable_min, uint32_t *uncorrectable_max) {
  (void)corrected_min; (void)corrected_max; (void)uncorrectable_min; (void)uncorrectable_max;
  unfinished("lve_model_sk_counts");
}
int lve_model_sk_last_ok(uint32_t value) { (void)value; unfinished("lve_model_sk_last_ok"); return 0; }
int lve_model_mic_irq(void) { unfinished("lve_model_mic_irq"); return 0; }
