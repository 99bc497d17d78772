#include <openssl/evp.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "lve_model.h"
#include "lve_regs.h"

static int passed;
static int failed;

static void check(int ok, const char *what, uint64_t expected, uint64_t seen) {
  if (ok) {
    passed++;
    return;
  }
  failed++;
  printf("FAIL %s: expected 0x%llx, seen 0x%llx\n", what, (unsigned long long)expected,
         (unsigned long long)seen);
}

static void check_words(const char *what, const uint32_t *expected, const uint32_t *seen) {
  int ok = memcmp(expected, seen, 16) == 0;
  check(ok, what, ((uint64_t)expected[3] << 32) | expected[2], ((uint64_t)seen[3] << 32) | seen[2]);
}

/* 8-byte beats, whose high lanes must stay zero */
static int beat64(int port, int dir, uint64_t data, int keep, int last, uint64_t user,
                  uint64_t *out, int *out_keep, int *out_last, uint64_t *out_user) {
  uint64_t high = 0;
  int flags = lve_model_beat(port, dir, data, 0, keep, last, user, out, &high, out_keep, out_last,
                             out_user);
  check(high == 0, "high lanes of an 8-byte beat", 0, high);
  return flags;
}

/* DESCRIPTORS */
#define KEY_INDEX_SHIFT    50
#define HDR_ERR            (1ull << 52)
#define FCNT_LOW_SHIFT     53
#define ERROR_SHIFT        57  /* err_class, then err */
#define ERR                (1ull << 61)
#define BURST              (1ull << 63)
#define BURST_LENGTH_SHIFT 19
#define BURST_OWNER_SHIFT  38

static uint64_t desc(int port_id, int length, int offset, int fcnt_low) {
  return (uint64_t)port_id | ((uint64_t)length << 16) | ((uint64_t)offset << 30) |
         ((uint64_t)(fcnt_low & 0xF) << FCNT_LOW_SHIFT);
}

static uint64_t key_field(int key_index) { return (uint64_t)key_index << KEY_INDEX_SHIFT; }

static void mark(int port, int dir, uint64_t fcnt) {
  uint64_t data, user;
  int keep, last;
  beat64(port, dir, 0, 0, 1, fcnt, &data, &keep, &last, &user);
}

/* One-beat fragment; returns the class flags of its last beat. */
static int fragment8(int port, int dir, int port_id, int offset, uint64_t fcnt, uint64_t payload,
                     uint64_t *out) {
  uint64_t user;
  int keep, last;
  int flags = beat64(port, dir, payload, 0xFF, 1, desc(port_id, 8, offset, (int)fcnt),
                             out, &keep, &last, &user);
  return flags;
}

static int flags_class(int flags) { return (flags & LVE_BEAT_CLASS_MASK) >> LVE_BEAT_CLASS_SHIFT; }

/* KEY STORE PROTECTION */
static int entry_word(int onu, int bcast, int encrypt, int slot) {
  return onu | (bcast << 8) | (encrypt << 9) | (slot << 12);
}

static int key_command(int opcode, int port, int onu, int bcast, int slot, const uint32_t *key,
                       uint64_t frame) {
  int read_word = 0;
  return lve_model_command(opcode, port, 0, entry_word(onu, bcast, 0, slot), key, frame,
                           &read_word);
}

static int row_state(int port, int row, int *flips0, int *flips1, int *valid, int *poisoned) {
  return lve_model_key_row(port, row, flips0, flips1, valid, poisoned);
}

static uint32_t inject_word(int pos_a, int pos_b, int flip_a, int flip_b, int port) {
  return (uint32_t)pos_a | ((uint32_t)pos_b << 8) | ((uint32_t)flip_a << 16) |
         ((uint32_t)flip_b << 17) | ((uint32_t)port << 24) | (1u << 31);
}

static uint32_t last_word(int row, int halves, int uncorrectable, int source) {
  return (1u << 31) | (uint32_t)row | ((uint32_t)halves << 9) | ((uint32_t)uncorrectable << 12) |
         ((uint32_t)source << 13);
}

/* beat 2k + half of a block: keystream bytes 8 * half to 8 * half + 7 on lanes 0 to 7 */
static uint64_t keystream_lanes(int dir, const uint32_t *key, uint64_t fcnt, uint32_t index,
                                int half, uint64_t payload) {
  uint32_t counter[4], stream[4];
  lve_model_counter_block(dir, fcnt, index, counter);
  lve_model_aes(key, counter, stream);
  for (int lane = 0; lane < 8; lane++) {
    int bit = 127 - 8 * (8 * half + lane);
    payload ^= (uint64_t)((stream[bit / 32] >> (bit % 32 - 7)) & 0xFF) << (8 * lane);
  }
  return payload;
}

static uint64_t expected_lanes(const uint32_t *key, uint64_t fcnt, uint32_t index,
                               uint64_t payload) {
  return keystream_lanes(0, key, fcnt, index, 0, payload);
}

static int ecc_offset;

/* one-beat DS fragment in frame 21 of port 0 */
static int ds_fragment(int port_id, uint64_t payload, uint64_t *out) {
  int flags = fragment8(0, 0, port_id, ecc_offset, 21, payload, out);
  ecc_offset += 8;
  return flags;
}

static void ecc_cases(void) {
  const uint32_t key_1[4] = {0x01010101, 0x02020202, 0x03030303, 0x04040404};
  const uint32_t key_2[4] = {0x11111111, 0x12121212, 0x13131313, 0x14141414};
  uint32_t corrected_min, corrected_max, uncorrectable;
  int flips0, flips1, valid, poisoned, may, must, outcome, flags, read_word;
  uint64_t out;
  uint32_t keys[12][4];

  for (int index = 0; index < 12; index++)
    for (int word = 0; word < 4; word++) keys[index][word] = 0xA0000000u + 16u * index + word;

  lve_model_init(2);
  lve_model_set_ready(1);
  ecc_offset = 0;

  /* reset values */
  check(lve_model_ecc_ctrl() == 0x04000001u, "ECC_CTRL reset", 0x04000001u, lve_model_ecc_ctrl());
  check(lve_model_ecc_inject() == 0, "ECC_INJECT reset", 0, lve_model_ecc_inject());
  outcome = row_state(0, 257, &flips0, &flips1, &valid, &poisoned);
  check(outcome == 0 && !valid && !poisoned, "broadcast row clean out of reset", 0,
        (uint64_t)outcome);
  lve_model_write(LVE_ECC_CTRL, 0xFFFFFFFF);
  check(lve_model_ecc_ctrl() == 0xFFFF0001u, "ECC_CTRL fields", 0xFFFF0001u, lve_model_ecc_ctrl());
  lve_model_write(LVE_ECC_CTRL, 0x00080000);
  check(lve_model_ecc_ctrl() == 0x00080000u, "ECC_CTRL scrub off", 0x00080000u,
        lve_model_ecc_ctrl());
  check(lve_model_ecc_last_ok(0, 0) == 1, "ECC_LAST zero with no event", 1,
        lve_model_ecc_last_ok(0, 0));

  /* ONUs 1 to 8 encrypt through port IDs 0x101 to 0x108 */
  for (int onu = 1; onu <= 8; onu++) {
    lve_model_command(LVE_OP_INSERT, 0, 0x100 + onu, entry_word(onu, 0, 1, 0), key_1, 0,
                      &read_word);
    check(key_command(LVE_OP_KEY_LOAD, 0, onu, 0, 0, keys[onu], 0) == LVE_RES_OK, "load A", 0, 1);
  }
  mark(0, 0, 20);
  mark(0, 0, 21);

  /* one flip in half 0: corrected, same output, counted */
  lve_model_key_flip(0, 2, 0);
  outcome = row_state(0, 2, &flips0, &flips1, &valid, &poisoned);
  check(outcome == 1 && flips0 == 1 && flips1 == 0 && valid && !poisoned, "flip bit 0 corrected",
        1, (uint64_t)outcome);
  must = lve_model_ecc_irq(&may);
  check(must == 0 && may == (1 << 14), "IRQ 14 may after a flip", 1 << 14, (uint64_t)may);
  uint32_t index = (uint32_t)ecc_offset / 8;
  flags = ds_fragment(0x101, 0x5555aaaa5555aaaaull, &out);
  check(flags_class(flags) == LVE_CLASS_NONE && (flags & LVE_BEAT_CRYPT), "corrected read passes",
        0, flags_class(flags));
  uint64_t want = expected_lanes(keys[1], 21, index, 0x5555aaaa5555aaaaull);
  check(out == want, "corrected key output", want, out);
  lve_model_ecc_counts(0, &corrected_min, &corrected_max, &uncorrectable);
  check(corrected_min == 1 && corrected_max == 1 && uncorrectable == 0, "first read counted", 1,
        corrected_max);
  must = lve_model_ecc_irq(&may);
  check(must == (1 << 14), "IRQ 14 must after a counted read", 1 << 14, (uint64_t)must);
  ds_fragment(0x101, 0, &out);
  lve_model_ecc_counts(0, &corrected_min, &corrected_max, &uncorrectable);
  check(corrected_min == 1 && corrected_max == 2, "second read may count", 2, corrected_max);
  check(lve_model_ecc_last_ok(0, (int)last_word(2, 1, 0, 0)), "ECC_LAST fragment half 0", 1, 0);
  check(lve_model_ecc_last_ok(0, (int)last_word(2, 1, 0, 1)), "ECC_LAST scrub half 0", 1, 0);
  check(!lve_model_ecc_last_ok(0, (int)last_word(2, 2, 0, 0)), "ECC_LAST wrong half", 0, 1);
  check(!lve_model_ecc_last_ok(0, (int)last_word(2, 1, 1, 0)), "ECC_LAST wrong kind", 0, 1);
  check(!lve_model_ecc_last_ok(0, (int)last_word(2, 1, 0, 2)), "ECC_LAST no corrected repair", 0,
        1);
  check(!lve_model_ecc_last_ok(0, (int)last_word(3, 1, 0, 0)), "ECC_LAST wrong row", 0, 1);
  check(!lve_model_ecc_last_ok(0, 0), "ECC_LAST empty after an event", 0, 1);
  check(!lve_model_ecc_last_ok(1, (int)last_word(2, 1, 0, 0)), "ECC_LAST other port", 0, 1);

  /* settle: k = 1 row, read twice, so the count grows to between 1 and 1 + 2 */
  lve_model_ecc_settle(0);
  lve_model_ecc_counts(0, &corrected_min, &corrected_max, &uncorrectable);
  check(corrected_min == 1 && corrected_max == 3, "settle bounds of a read row", 3,
        corrected_max);
  outcome = row_state(0, 2, &flips0, &flips1, &valid, &poisoned);
  check(outcome == 0 && flips0 == 0, "settle repairs", 0, (uint64_t)outcome);

  /* one flip in each half: corrected; two unread rows and one invalid row at settle */
  lve_model_key_flip(0, 4, 140);
  lve_model_key_flip(0, 4, 141);
  outcome = row_state(0, 4, &flips0, &flips1, &valid, &poisoned);
  check(outcome == 1 && flips0 == 1 && flips1 == 1, "one flip per half corrected", 1,
        (uint64_t)outcome);
  index = (uint32_t)ecc_offset / 8;
  ds_fragment(0x102, 0x1234, &out);
  want = expected_lanes(keys[2], 21, index, 0x1234);
  check(out == want, "two corrected halves output", want, out);
  check(lve_model_ecc_last_ok(0, (int)last_word(4, 3, 0, 0)), "ECC_LAST both halves", 1, 0);
  lve_model_key_flip(0, 6, 127);
  lve_model_key_flip(0, 8, 128);
  lve_model_key_flip(0, 100, 5);
  lve_model_ecc_settle(0);

  /* the scrubber may also have counted row 4 between its two flips */
  lve_model_ecc_counts(0, &corrected_min, &corrected_max, &uncorrectable);
  check(corrected_min == 1 + 3 && corrected_max == 3 + 3 + 1 + 1, "settle bounds of three rows",
        8, corrected_max);
  outcome = row_state(0, 100, &flips0, &flips1, &valid, &poisoned);
  check(outcome == 1 && !valid, "invalid slot keeps its flip", 1, (uint64_t)outcome);

  /* a flip undone before the scrubber gets there may or may not be counted */
  lve_model_key_flip(0, 6, 9);
  lve_model_key_flip(0, 6, 9);
  outcome = row_state(0, 6, &flips0, &flips1, &valid, &poisoned);
  check(outcome == 0, "flip undone", 0, (uint64_t)outcome);
  lve_model_ecc_settle(0);
  lve_model_ecc_counts(0, &corrected_min, &corrected_max, &uncorrectable);
  check(corrected_min == 4 && corrected_max == 9, "undone flip bounds", 9, corrected_max);

  /* two flips in half 0 of an active slot: the fragment is a key error and poisons it */
  lve_model_key_flip(0, 6, 0);
  lve_model_key_flip(0, 6, 2);
  outcome = row_state(0, 6, &flips0, &flips1, &valid, &poisoned);
  check(outcome == 2 && flips0 == 2 && valid && !poisoned, "two flips in a half", 2,
        (uint64_t)outcome);
  must = lve_model_ecc_irq(&may);
  check((may & (1 << 15)) && !(must & (1 << 15)), "IRQ 15 may before poisoning", 1 << 15,
        (uint64_t)may);
  flags = ds_fragment(0x103, 0, &out);
  check(flags_class(flags) == LVE_CLASS_KEY && (flags & LVE_BEAT_DROPPED), "uncorrectable read",
        LVE_CLASS_KEY, flags_class(flags));
  outcome = row_state(0, 6, &flips0, &flips1, &valid, &poisoned);
  check(!valid && poisoned, "fragment poisons", 1, (uint64_t)poisoned);
  lve_model_ecc_counts(0, &corrected_min, &corrected_max, &uncorrectable);
  check(uncorrectable == 1, "one poisoning", 1, uncorrectable);
  must = lve_model_ecc_irq(&may);
  check(must & (1 << 15), "IRQ 15 must after poisoning", 1 << 15, (uint64_t)must);
  check(lve_model_ecc_last_ok(0, (int)last_word(6, 1, 1, 0)), "ECC_LAST poisoning read", 1, 0);
  flags = ds_fragment(0x103, 0, &out);
  check(flags_class(flags) == LVE_CLASS_KEY, "poisoned slot is a key error", LVE_CLASS_KEY,
        flags_class(flags));
  lve_model_ecc_counts(0, &corrected_min, &corrected_max, &uncorrectable);
  check(uncorrectable == 1, "poisoned once", 1, uncorrectable);

  /* a poisoned slot in use cannot be reloaded */
  check(key_command(LVE_OP_KEY_LOAD, 0, 3, 0, 0, keys[3], 0) == LVE_RES_IN_USE,
        "load into a poisoned active slot", LVE_RES_IN_USE, 0);
  check(key_command(LVE_OP_ANNOUNCE, 0, 3, 0, 1, key_1, 30) == LVE_RES_EMPTY,
        "announce onto an empty slot B", LVE_RES_EMPTY, 0);
  check(key_command(LVE_OP_KEY_LOAD, 0, 3, 0, 1, keys[9], 0) == LVE_RES_OK, "recover into B", 0,
        1);
  check(key_command(LVE_OP_ANNOUNCE, 0, 3, 0, 1, key_1, 22) == LVE_RES_OK, "announce B", 0, 1);
  mark(0, 0, 22);
  ecc_offset = 0;
  flags = fragment8(0, 0, 0x103, ecc_offset, 22, 0, &out);
  ecc_offset += 8;
  check(flags_class(flags) == LVE_CLASS_NONE, "switched away from the poisoned slot", 0,
        flags_class(flags));
  int ds_active, us_active, record, target, ds_taken, us_taken;
  uint64_t frame, end;
  lve_model_context(0, 3, &ds_active, &us_active, &record, &target, &ds_taken, &us_taken, &frame,
                    &end);
  check(ds_active == 1 && ds_taken && !us_taken, "DS took the switch", 1, (uint64_t)ds_active);

  /* a load into the poisoned target of an untaken switch is accepted */
  check(key_command(LVE_OP_KEY_LOAD, 0, 4, 0, 1, keys[10], 0) == LVE_RES_OK, "load ONU 4 B", 0, 1);
  check(key_command(LVE_OP_ANNOUNCE, 0, 4, 0, 1, key_1, 40) == LVE_RES_OK, "announce ONU 4 B", 0,
        1);
  lve_model_key_flip(0, 9, 1);
  lve_model_key_flip(0, 9, 3);
  int ambiguous = lve_model_ecc_ambiguous();
  check(key_command(LVE_OP_KEY_LOAD, 0, 4, 0, 1, keys[10], 0) == LVE_RES_PENDING &&
            lve_model_ecc_ambiguous() == ambiguous + 1 &&
            lve_model_ecc_alternative() == LVE_RES_OK,
        "load into a doomed untaken target is a free order", LVE_RES_PENDING, 0);
  lve_model_ecc_counts(0, &corrected_min, &corrected_max, &uncorrectable);
  check(lve_model_ecc_uncorrectable_max(0) == uncorrectable + 1, "doomed slot may be poisoned",
        uncorrectable + 1, lve_model_ecc_uncorrectable_max(0));
  lve_model_ecc_settle(0);
  lve_model_ecc_counts(0, &corrected_min, &corrected_max, &uncorrectable);
  check(uncorrectable == 2, "settle poisons the doomed slot", 2, uncorrectable);
  check(lve_model_ecc_last_ok(0, (int)last_word(9, 2, 1, 1)), "ECC_LAST scrub poisoning", 1, 0);
  check(lve_model_ecc_last_ok(0, (int)last_word(6, 1, 1, 0)), "ECC_LAST older poisoning", 1, 0);
  check(key_command(LVE_OP_ANNOUNCE, 0, 4, 0, 1, key_1, 41) == LVE_RES_EMPTY,
        "announce onto a poisoned slot", LVE_RES_EMPTY, 0);
  check(key_command(LVE_OP_KEY_LOAD, 0, 4, 0, 1, keys[10], 0) == LVE_RES_OK &&
            lve_model_ecc_alternative() == -1,
        "load into a poisoned untaken target", LVE_RES_OK, 0);
  outcome = row_state(0, 9, &flips0, &flips1, &valid, &poisoned);
  check(outcome == 0 && valid && !poisoned, "load clears poisoned", 0, (uint64_t)poisoned);

  /* announcement onto a doomed slot */
  check(key_command(LVE_OP_KEY_LOAD, 0, 5, 0, 1, keys[11], 0) == LVE_RES_OK, "load ONU 5 B", 0, 1);
  lve_model_key_flip(0, 11, 130);
  lve_model_key_flip(0, 11, 132);
  ambiguous = lve_model_ecc_ambiguous();
  check(key_command(LVE_OP_ANNOUNCE, 0, 5, 0, 1, key_1, 50) == LVE_RES_OK &&
            lve_model_ecc_ambiguous() == ambiguous + 1 &&
            lve_model_ecc_alternative() == LVE_RES_EMPTY,
        "announce onto a doomed slot is a free order", LVE_RES_OK, 0);

  /* injection: two positions in half 1, used by the next accepted load of port 0 only */
  lve_model_write(LVE_ECC_INJECT, (int)inject_word(1, 3, 1, 1, 0));
  check(lve_model_ecc_inject() == inject_word(1, 3, 1, 1, 0), "ECC_INJECT armed",
        inject_word(1, 3, 1, 1, 0), lve_model_ecc_inject());
  check(key_command(LVE_OP_KEY_LOAD, 1, 1, 0, 0, key_2, 0) == LVE_RES_OK, "load on port 1", 0, 1);
  outcome = row_state(1, 2, &flips0, &flips1, &valid, &poisoned);
  check(outcome == 0 && valid, "other port not flipped", 0, (uint64_t)outcome);
  check(key_command(LVE_OP_KEY_LOAD, 0, 1, 0, 0, keys[1], 0) == LVE_RES_IN_USE,
        "refused load", LVE_RES_IN_USE, 0);
  check(lve_model_ecc_inject() >> 31, "refused load leaves it armed", 1, 0);
  check(key_command(LVE_OP_KEY_LOAD, 0, 6, 0, 1, key_2, 0) == LVE_RES_OK, "injected load", 0, 1);
  outcome = row_state(0, 13, &flips0, &flips1, &valid, &poisoned);
  check(outcome == 2 && flips0 == 0 && flips1 == 2 && valid && !poisoned,
        "injected two flips in half 1", 2, (uint64_t)outcome);
  check(lve_model_ecc_inject() == (inject_word(1, 3, 1, 1, 0) & ~(1u << 31)), "load disarms",
        inject_word(1, 3, 1, 1, 0) & ~(1u << 31), lve_model_ecc_inject());
  check(key_command(LVE_OP_KEY_LOAD, 0, 7, 0, 1, key_2, 0) == LVE_RES_OK, "next load", 0, 1);
  outcome = row_state(0, 15, &flips0, &flips1, &valid, &poisoned);
  check(outcome == 0, "next load clean", 0, (uint64_t)outcome);

  /* equal positions flip once, position B alone, positions above 143 flip nothing */
  lve_model_write(LVE_ECC_INJECT, (int)inject_word(7, 7, 1, 1, 0));
  key_command(LVE_OP_KEY_LOAD, 0, 8, 0, 1, key_2, 0);
  outcome = row_state(0, 17, &flips0, &flips1, &valid, &poisoned);
  check(outcome == 1 && flips1 == 1 && flips0 == 0, "equal positions flip once", 1,
        (uint64_t)flips1);
  lve_model_write(LVE_ECC_INJECT, (int)inject_word(3, 143, 0, 1, 0));
  key_command(LVE_OP_KEY_LOAD, 0, 9, 0, 1, key_2, 0);
  outcome = row_state(0, 19, &flips0, &flips1, &valid, &poisoned);
  check(outcome == 1 && flips1 == 1 && flips0 == 0, "position B only", 1, (uint64_t)flips1);
  lve_model_write(LVE_ECC_INJECT, (int)inject_word(144, 200, 1, 1, 0));
  key_command(LVE_OP_KEY_LOAD, 0, 10, 0, 1, key_2, 0);
  outcome = row_state(0, 21, &flips0, &flips1, &valid, &poisoned);
  check(outcome == 0, "positions above 143", 0, (uint64_t)outcome);
  check(!(lve_model_ecc_inject() >> 31), "load with no flip still disarms", 0, 1);

  /* an accepted load into a doomed slot may come before or after its poisoning */
  lve_model_ecc_counts(0, &corrected_min, &corrected_max, &uncorrectable);
  uint32_t poison_max = lve_model_ecc_uncorrectable_max(0);
  ambiguous = lve_model_ecc_ambiguous();
  check(key_command(LVE_OP_KEY_LOAD, 0, 6, 0, 1, key_1, 0) == LVE_RES_OK &&
            lve_model_ecc_ambiguous() == ambiguous + 1,
        "reload of a doomed slot is a free order", ambiguous + 1, lve_model_ecc_ambiguous());
  outcome = row_state(0, 13, &flips0, &flips1, &valid, &poisoned);
  check(outcome == 0 && valid && !poisoned, "reload writes a clean row", 0, (uint64_t)outcome);
  check(lve_model_ecc_uncorrectable_max(0) == poison_max, "the lost poisoning stays possible",
        poison_max, lve_model_ecc_uncorrectable_max(0));
  uint32_t reload_min, reload_max, reload_uncorrectable;
  lve_model_ecc_counts(0, &reload_min, &reload_max, &reload_uncorrectable);
  check(reload_uncorrectable == uncorrectable, "reload does not count a poisoning", uncorrectable,
        reload_uncorrectable);

  /* zeroize disarms, clears poisoned and flips */
  lve_model_write(LVE_ECC_INJECT, (int)inject_word(0, 2, 1, 1, 0));
  ambiguous = lve_model_ecc_ambiguous();
  check(key_command(LVE_OP_ZEROIZE, 0, 0, 0, 0, key_2, 0) == LVE_RES_OK, "zeroize", 0, 1);
  check(!(lve_model_ecc_inject() >> 31), "zeroize disarms", 0, 1);
  check(lve_model_ecc_ambiguous() == ambiguous + 1, "zeroize of a doomed slot", ambiguous + 1,
        lve_model_ecc_ambiguous());
  int dirty = 0;
  for (int row = 0; row < 258; row++) {
    outcome = row_state(0, row, &flips0, &flips1, &valid, &poisoned);
    if (outcome != 0 || valid || poisoned) dirty++;
  }
  check(dirty == 0, "zeroize leaves clean empty rows", 0, (uint64_t)dirty);
  check(key_command(LVE_OP_KEY_LOAD, 0, 1, 0, 0, keys[1], 0) == LVE_RES_OK, "load after zeroize",
        0, 1);
  outcome = row_state(0, 2, &flips0, &flips1, &valid, &poisoned);
  check(outcome == 0, "no injection after zeroize", 0, (uint64_t)outcome);

  /* broadcast row in the flops, and a reuse error that may read it */
  lve_model_command(LVE_OP_INSERT, 0, 0x1FF, entry_word(0, 1, 1, 0), key_1, 0, &read_word);
  check(key_command(LVE_OP_KEY_LOAD, 0, 0, 1, 0, keys[0], 0) == LVE_RES_OK, "load broadcast A", 0,
        1);
  mark(0, 0, 21);
  mark(0, 0, 22);
  lve_model_key_flip(0, 256, 131);
  lve_model_ecc_counts(0, &corrected_min, &corrected_max, &uncorrectable);
  uint32_t base_min = corrected_min, base_max = corrected_max;
  out = 0;
  flags = fragment8(0, 0, 0x1FF, 64, 22, 0x77, &out);
  want = expected_lanes(keys[0], 22, 8, 0x77);
  check(flags_class(flags) == LVE_CLASS_NONE && out == want, "broadcast row corrected", want,
        out);
  mark(0, 0, 10);
  mark(0, 0, 11);
  flags = fragment8(0, 0, 0x1FF, 0, 11, 0x77, &out);
  lve_model_ecc_counts(0, &corrected_min, &corrected_max, &uncorrectable);
  check(flags_class(flags) == LVE_CLASS_REUSE && corrected_min == base_min + 1 &&
            corrected_max == base_max + 2,
        "counts after a second read", base_max + 2, corrected_max);
  check(lve_model_ecc_last_ok(0, (int)last_word(256, 2, 0, 0)), "ECC_LAST broadcast row", 1, 0);

  /* clearing IRQ 14 with an error still unsettled keeps it possible, not required */
  lve_model_write(LVE_IRQ_STATUS, 1 << 14);
  must = lve_model_ecc_irq(&may);
  check(!(must & (1 << 14)) && (may & (1 << 14)), "IRQ 14 after clear with a pending row",
        1 << 14, (uint64_t)may);
  lve_model_ecc_settle(0);
  must = lve_model_ecc_irq(&may);
  check(!(must & (1 << 14)), "settle of a row counted before the clear", 0, (uint64_t)must);
  lve_model_write(LVE_IRQ_STATUS, 3 << 14);
  must = lve_model_ecc_irq(&may);
  check(must == 0 && may == 0, "IRQ clear with nothing pending", 0, (uint64_t)may);
  lve_model_key_flip(0, 2, 77);
  lve_model_ecc_settle(0);
  must = lve_model_ecc_irq(&may);
  check(must == (1 << 14), "settle of a row flipped after the clear", 1 << 14, (uint64_t)must);

  /* US: an uncorrectable row of the active slot flags the fragment under class key */
  {
    uint64_t user;
    int keep, last;
    uint64_t burst = BURST | (64ull << BURST_LENGTH_SHIFT) | (1ull << BURST_OWNER_SHIFT);
    lve_model_command(LVE_OP_INSERT, 1, 0x101, entry_word(1, 0, 1, 0), key_1, 0, &read_word);
    mark(1, 1, 5);
    mark(1, 1, 6);
    beat64(1, 1, 0, 0, 1, burst, &out, &keep, &last, &user);
    uint64_t us_desc = desc(0x101, 8, 0, 6) | key_field(1);
    flags = beat64(1, 1, 0x99, 0xFF, 1, us_desc, &out, &keep, &last, &user);
    check(flags_class(flags) == LVE_CLASS_NONE && (flags & LVE_BEAT_CRYPT), "US clean read", 0,
          flags_class(flags));
    lve_model_key_flip(1, 2, 64);
    lve_model_key_flip(1, 2, 66);
    flags = beat64(1, 1, 0x99, 0xFF, 1, desc(0x101, 8, 8, 6) | key_field(1), &out, &keep,
                           &last, &user);
    check(flags_class(flags) == LVE_CLASS_KEY && !(flags & LVE_BEAT_DROPPED) && out == 0x99 &&
              ((user >> ERROR_SHIFT) & 0x1F) == (0x10 | LVE_CLASS_KEY) && ((user >> KEY_INDEX_SHIFT) & 3) == 1,
          "US uncorrectable read flagged", LVE_CLASS_KEY, flags_class(flags));
    outcome = row_state(1, 2, &flips0, &flips1, &valid, &poisoned);
    lve_model_ecc_counts(1, &corrected_min, &corrected_max, &uncorrectable);
    check(poisoned && !valid && uncorrectable == 1, "US read poisons", 1, uncorrectable);
  }

  /* reset */
  lve_model_write(LVE_ECC_INJECT, (int)inject_word(0, 2, 1, 1, 0));
  lve_model_reset();
  lve_model_ecc_counts(0, &corrected_min, &corrected_max, &uncorrectable);
  check(corrected_min == 0 && corrected_max == 0 && uncorrectable == 0, "counts reset", 0,
        corrected_max);
  check(lve_model_ecc_inject() == 0 && lve_model_ecc_ctrl() == 0x04000001u,
        "ECC registers reset", 0, lve_model_ecc_inject());
  must = lve_model_ecc_irq(&may);
  check(must == 0 && may == 0, "IRQ reset", 0, (uint64_t)may);
  check(lve_model_ecc_last_ok(0, 0) && !lve_model_ecc_last_ok(0, (int)last_word(2, 1, 0, 0)),
        "ECC_LAST reset", 1, 0);
}

/* ONU ROLE */
static uint64_t burst_word(uint32_t offset, uint32_t length, int owner) {
  return BURST | offset | ((uint64_t)length << BURST_LENGTH_SHIFT) |
         ((uint64_t)owner << BURST_OWNER_SHIFT);
}

static void burst(uint32_t offset, uint32_t length, int owner) {
  uint64_t data, user;
  int keep, last;
  beat64(0, 1, 0, 0, 1, burst_word(offset, length, owner), &data, &keep, &last, &user);
}

static void frames(int dir, uint64_t first, uint64_t last) {
  for (uint64_t count = first; count <= last; count++) mark(0, dir, count);
}

/* One-beat fragment of port 0 with a key index; returns the beat flags. */
static int beat8(int dir, int port_id, int offset, uint64_t fcnt, int key_index, uint64_t payload,
                 uint64_t *out, uint64_t *user) {
  int keep, last;
  uint64_t head = desc(port_id, 8, offset, (int)fcnt) | key_field(key_index);
  return beat64(0, dir, payload, 0xFF, 1, head, out, &keep, &last, user);
}

static int out_key_index(uint64_t user) { return (int)((user >> KEY_INDEX_SHIFT) & 3); }

static int out_error(uint64_t user) { return (int)((user >> ERROR_SHIFT) & 0x1F); }

static int passed_crypt(int flags) {
  return flags_class(flags) == LVE_CLASS_NONE && (flags & LVE_BEAT_CRYPT) &&
         (flags & LVE_BEAT_EMIT);
}

static int flagged(int flags, uint64_t user, int cls) {
  return flags_class(flags) == cls && !(flags & LVE_BEAT_DROPPED) && (flags & LVE_BEAT_EMIT) &&
         out_error(user) == (0x10 | cls);
}

static int dropped(int flags, int cls) {
  return flags_class(flags) == cls && (flags & LVE_BEAT_DROPPED) && !(flags & LVE_BEAT_EMIT);
}

static int insert_entry(int port_id, int onu, int bcast, int encrypt) {
  int read_word = 0;
  uint32_t unused[4] = {0, 0, 0, 0};
  return lve_model_command(LVE_OP_INSERT, 0, port_id, entry_word(onu, bcast, encrypt, 0), unused,
                           0, &read_word);
}

static void onu_cases(void) {
  const int unicast = 0x0123;
  const int broadcast = 0x0FFF;
  const int stranger = 0x0456;
  const uint64_t payload = 0x0011223344556677ull;
  uint32_t keys[16][4];
  uint64_t out, user, want, frags, bytes, frags_before, bytes_before, none_before;
  int flags, keep, last, read_word, result;
  int ds_active, us_active, record, target, ds_taken, us_taken;
  int flips0, flips1, valid, poisoned;
  uint64_t frame, end;

  for (int index = 0; index < 16; index++)
    for (int word = 0; word < 4; word++)
      keys[index][word] = 0x5A000000u + 0x100u * (uint32_t)index + (uint32_t)word;

  lve_model_init(1);
  lve_model_set_role(1);

  /* receive before ready */
  flags = beat64(0, 0, 0, 0, 1, 40, &out, &keep, &last, &user);
  check(!(flags & LVE_BEAT_EMIT), "ONU DS mark before ready discarded", 0, (uint64_t)flags);
  flags = beat8(0, unicast, 0, 40, 1, payload, &out, &user);
  check(dropped(flags, LVE_CLASS_INIT), "ONU DS fragment before ready is init", LVE_CLASS_INIT,
        flags_class(flags));
  lve_model_set_ready(1);

  /* classifier: way 0 of 0x0123 is 3a ^ c5 ^ b4 ^ 16 = 5d, so row d of 16 */
  check(insert_entry(unicast, 0, 0, 1) == LVE_RES_OK, "ONU insert ONU 0", 0, 1);
  lve_model_command(LVE_OP_READ, 0, unicast, 0, keys[0], 0, &read_word);
  check((((uint32_t)read_word >> 24) & 0xFF) == 0x0D && ((read_word >> 16) & 7) == 0,
        "ONU classifier row is the low four bits", 0x0D, ((uint32_t)read_word >> 24) & 0xFF);

  /* commands that name a unicast ONU other than 0 */
  check(insert_entry(0x0200, 1, 0, 1) == LVE_RES_BAD_ARGUMENT, "ONU insert of ONU 1",
        LVE_RES_BAD_ARGUMENT, 0);
  check(lve_model_command(LVE_OP_READ, 0, 0x0200, 0, keys[0], 0, &read_word) == LVE_RES_MISSING,
        "refused insert adds nothing", LVE_RES_MISSING, 0);
  check(lve_model_command(LVE_OP_MODIFY, 0, unicast, entry_word(1, 0, 1, 0), keys[0], 0,
                          &read_word) == LVE_RES_BAD_ARGUMENT,
        "ONU modify to ONU 1", LVE_RES_BAD_ARGUMENT, 0);
  result = key_command(LVE_OP_KEY_LOAD, 0, 1, 0, 0, keys[1], 0);
  check(result == LVE_RES_BAD_ARGUMENT, "ONU key load of ONU 1", LVE_RES_BAD_ARGUMENT,
        (uint64_t)result);
  result = key_command(LVE_OP_ANNOUNCE, 0, 127, 0, 1, keys[1], 50);
  check(result == LVE_RES_BAD_ARGUMENT, "ONU announce of ONU 127", LVE_RES_BAD_ARGUMENT,
        (uint64_t)result);

  /* the broadcast bit addresses the broadcast context whatever the ONU field */
  check(insert_entry(broadcast, 3, 1, 1) == LVE_RES_OK, "ONU broadcast insert", 0, 1);
  lve_model_command(LVE_OP_READ, 0, broadcast, 0, keys[0], 0, &read_word);
  check((read_word & 0x7F) == 0 && (read_word & (1 << 8)) && (read_word & (1 << 9)),
        "ONU broadcast entry holds ONU 0", 0x300, (uint64_t)(read_word & 0x37F));
  result = key_command(LVE_OP_KEY_LOAD, 0, 1, 1, 0, keys[10], 0);
  check(result == LVE_RES_OK, "ONU broadcast load A with ONU field 1", 0, (uint64_t)result);
  check(key_command(LVE_OP_KEY_LOAD, 0, 0, 0, 0, keys[1], 0) == LVE_RES_OK, "ONU load A", 0, 1);
  check(key_command(LVE_OP_KEY_LOAD, 0, 0, 0, 1, keys[2], 0) == LVE_RES_OK, "ONU load B", 0, 1);

  /* key rows 0, 1, 256 and 257 only */
  lve_model_key_flip(0, 2, 0);
  check(row_state(0, 2, &flips0, &flips1, &valid, &poisoned) == -1 &&
            row_state(0, 255, &flips0, &flips1, &valid, &poisoned) == -1 &&
            row_state(0, 1, &flips0, &flips1, &valid, &poisoned) == 0 && valid &&
            row_state(0, 256, &flips0, &flips1, &valid, &poisoned) == 0 && valid,
        "ONU key rows", 0, 1);

  /* transmit on US: active slot A, then B from frame F = 42, key index reported */
  frames(1, 40, 41);
  result = key_command(LVE_OP_ANNOUNCE, 0, 0, 0, 1, keys[0], 42);
  check(result == LVE_RES_OK, "ONU announce B at 42", 0, (uint64_t)result);
  burst(0, 64, 0);
  flags = beat8(1, unicast, 0, 41, 3, payload, &out, &user);
  want = keystream_lanes(1, keys[1], 41, 0, 0, payload);
  check(passed_crypt(flags) && out_key_index(user) == 1 && out == want,
        "ONU US transmit under A ignores the input key index", want, out);
  mark(0, 1, 42);
  burst(0, 64, 0);
  flags = beat8(1, unicast, 0, 42, 0, payload, &out, &user);
  want = keystream_lanes(1, keys[2], 42, 0, 0, payload);
  check(passed_crypt(flags) && out_key_index(user) == 2 && out == want,
        "ONU US transmit takes the switch at F", want, out);
  lve_model_context(0, 0, &ds_active, &us_active, &record, &target, &ds_taken, &us_taken, &frame,
                    &end);
  check(us_active == 1 && us_taken && ds_active == 0 && !ds_taken, "ONU US took, DS not yet", 1,
        (uint64_t)us_active);

  /* receive on DS: key index names the slot, old slot inside F <= f <= E = 43 */
  frames(0, 40, 41);
  flags = beat8(0, unicast, 0, 41, 2, payload, &out, &user);
  check(flagged(flags, user, LVE_CLASS_KEY) && out == payload && out_key_index(user) == 2,
        "ONU DS slot B before the switch is a flagged key error", LVE_CLASS_KEY,
        flags_class(flags));
  flags = beat8(0, unicast, 8, 41, 1, payload, &out, &user);
  want = keystream_lanes(0, keys[1], 41, 1, 0, payload);
  check(passed_crypt(flags) && out_key_index(user) == 1 && out == want, "ONU DS decrypts under A",
        want, out);
  mark(0, 0, 42);
  flags = beat8(0, unicast, 0, 42, 1, payload, &out, &user);
  want = keystream_lanes(0, keys[1], 42, 0, 0, payload);
  check(passed_crypt(flags) && out_key_index(user) == 1 && out == want,
        "ONU DS old slot in the grace window", want, out);
  lve_model_context(0, 0, &ds_active, &us_active, &record, &target, &ds_taken, &us_taken, &frame,
                    &end);
  check(ds_active == 1 && ds_taken && end == 43, "ONU DS took at its first fragment in F", 1,
        (uint64_t)ds_active);
  flags = beat8(0, unicast, 8, 42, 2, payload, &out, &user);
  want = keystream_lanes(0, keys[2], 42, 1, 0, payload);
  check(passed_crypt(flags) && out_key_index(user) == 2 && out == want, "ONU DS active slot B",
        want, out);
  mark(0, 0, 43);
  flags = beat8(0, unicast, 0, 43, 1, payload, &out, &user);
  want = keystream_lanes(0, keys[1], 43, 0, 0, payload);
  check(passed_crypt(flags) && out == want, "ONU DS old slot at E", want, out);
  mark(0, 0, 44);
  flags = beat8(0, unicast, 0, 44, 1, payload, &out, &user);
  check(flagged(flags, user, LVE_CLASS_KEY) && out == payload, "ONU DS old slot after E",
        LVE_CLASS_KEY, flags_class(flags));
  lve_model_write(LVE_RX_POLICY, (int)LVE_RX_POLICY_DROP(LVE_CLASS_KEY));
  flags = beat8(0, unicast, 8, 44, 1, payload, &out, &user);
  check(dropped(flags, LVE_CLASS_KEY), "RX_POLICY drops a key error on ONU DS", LVE_CLASS_KEY,
        flags_class(flags));
  lve_model_write(LVE_RX_POLICY, 0);

  /* the US take was the transmit take, so A lost its fresh bit */
  result = key_command(LVE_OP_ANNOUNCE, 0, 0, 0, 0, keys[0], 50);
  check(result == LVE_RES_STALE, "ONU announce back to A is stale", LVE_RES_STALE,
        (uint64_t)result);

  /* broadcast on DS by key index */
  check(key_command(LVE_OP_KEY_LOAD, 0, 0, 1, 1, keys[11], 0) == LVE_RES_OK,
        "ONU broadcast load B", 0, 1);
  flags = beat8(0, broadcast, 16, 44, 1, payload, &out, &user);
  want = keystream_lanes(0, keys[10], 44, 2, 0, payload);
  check(passed_crypt(flags) && out_key_index(user) == 1 && out == want,
        "ONU DS broadcast under broadcast A", want, out);
  flags = beat8(0, broadcast, 24, 44, 2, payload, &out, &user);
  check(flagged(flags, user, LVE_CLASS_KEY), "ONU DS broadcast B before its switch",
        LVE_CLASS_KEY, flags_class(flags));
  result = key_command(LVE_OP_ANNOUNCE, 0, 0, 1, 1, keys[0], 46);
  check(result == LVE_RES_OK, "ONU announce broadcast B at 46", 0, (uint64_t)result);
  frames(0, 45, 46);
  flags = beat8(0, broadcast, 0, 46, 2, payload, &out, &user);
  want = keystream_lanes(0, keys[11], 46, 0, 0, payload);
  check(passed_crypt(flags) && out_key_index(user) == 2 && out == want,
        "ONU DS broadcast B after its switch", want, out);
  flags = beat8(0, broadcast, 8, 46, 1, payload, &out, &user);
  want = keystream_lanes(0, keys[10], 46, 1, 0, payload);
  check(passed_crypt(flags) && out_key_index(user) == 1 && out == want,
        "ONU DS broadcast A in its grace window", want, out);
  lve_model_context(0, 128, &ds_active, &us_active, &record, &target, &ds_taken, &us_taken,
                    &frame, &end);
  check(ds_taken && !us_taken, "broadcast US half waits for US frames", 1, (uint64_t)us_taken);

  /* transmit on US drops every burst fault, whatever RX_POLICY says */
  lve_model_counter(0, 1, LVE_CLASS_BURST, &frags_before, &bytes_before);
  mark(0, 1, 43);
  burst(0, 64, 0);
  flags = beat8(1, broadcast, 0, 43, 0, payload, &out, &user);
  check(dropped(flags, LVE_CLASS_BURST), "ONU US broadcast port ID is a burst error",
        LVE_CLASS_BURST, flags_class(flags));
  flags = beat8(1, unicast, 64, 43, 0, payload, &out, &user);
  check(dropped(flags, LVE_CLASS_BURST), "ONU US fragment outside its window", LVE_CLASS_BURST,
        flags_class(flags));
  burst(64, 64, 5);
  flags = beat8(1, unicast, 72, 43, 0, payload, &out, &user);
  check(dropped(flags, LVE_CLASS_BURST), "ONU US burst of another owner", LVE_CLASS_BURST,
        flags_class(flags));
  lve_model_counter(0, 1, LVE_CLASS_BURST, &frags, &bytes);
  check(frags == frags_before + 3 && bytes == bytes_before + 24, "ONU US burst counts",
        bytes_before + 24, bytes);
  flags = beat64(0, 1, payload, 0xFF, 1, desc(unicast, 8, 80, 43) | HDR_ERR, &out,
                         &keep, &last, &user);
  check(dropped(flags, LVE_CLASS_HEADER), "ONU US header error dropped", LVE_CLASS_HEADER,
        flags_class(flags));

  /* port IDs of other ONUs on DS are port-ID errors by RX_POLICY */
  lve_model_counter(0, 0, LVE_CLASS_PORT_ID, &frags_before, &bytes_before);
  lve_model_counter(0, 0, LVE_CLASS_NONE, &frags, &none_before);
  flags = beat8(0, stranger, 16, 46, 1, payload, &out, &user);
  check(flagged(flags, user, LVE_CLASS_PORT_ID) && out == payload && out_key_index(user) == 1,
        "ONU DS unknown port ID flagged", LVE_CLASS_PORT_ID, flags_class(flags));
  lve_model_write(LVE_RX_POLICY, (int)LVE_RX_POLICY_DROP(LVE_CLASS_PORT_ID));
  flags = beat8(0, stranger, 24, 46, 0, payload, &out, &user);
  check(dropped(flags, LVE_CLASS_PORT_ID), "ONU DS unknown port ID dropped", LVE_CLASS_PORT_ID,
        flags_class(flags));
  lve_model_write(LVE_RX_POLICY, 0);
  lve_model_counter(0, 0, LVE_CLASS_PORT_ID, &frags, &bytes);
  check(frags == frags_before + 2 && bytes == bytes_before + 8, "ONU DS port-ID counts",
        bytes_before + 8, bytes);
  lve_model_counter(0, 0, LVE_CLASS_NONE, &frags, &bytes);
  check(bytes == none_before + 8, "flagged bytes count as sent", none_before + 8, bytes);

  /* three broadcast rekeys in a row with frame marks only on US */
  lve_model_init(1);
  lve_model_set_ready(1);
  insert_entry(broadcast, 0, 1, 1);
  check(key_command(LVE_OP_KEY_LOAD, 0, 0, 1, 0, keys[3], 0) == LVE_RES_OK, "rekey load A", 0, 1);
  frames(0, 9, 10);
  frames(1, 9, 10);
  for (int round = 1; round <= 3; round++) {
    int slot = round % 2;
    uint64_t switch_frame = 8 + 4 * (uint64_t)round;
    char what[64];
    result = key_command(LVE_OP_KEY_LOAD, 0, 0, 1, slot, keys[3 + round], 0);
    snprintf(what, sizeof(what), "broadcast rekey %d load", round);
    check(result == LVE_RES_OK, what, LVE_RES_OK, (uint64_t)result);
    result = key_command(LVE_OP_ANNOUNCE, 0, 0, 1, slot, keys[0], switch_frame);
    snprintf(what, sizeof(what), "broadcast rekey %d announce", round);
    check(result == LVE_RES_OK, what, LVE_RES_OK, (uint64_t)result);
    frames(0, switch_frame - 1, switch_frame);
    frames(1, switch_frame - 1, switch_frame);
    flags = beat8(0, broadcast, 0, switch_frame, slot + 1, payload, &out, &user);
    want = keystream_lanes(0, keys[3 + round], switch_frame, 0, 0, payload);
    snprintf(what, sizeof(what), "broadcast rekey %d DS traffic", round);
    check(passed_crypt(flags) && out == want, what, want, out);
    frames(0, switch_frame + 1, switch_frame + 2);
    frames(1, switch_frame + 1, switch_frame + 2);
  }

  /* without US frames the US half stays untaken and the next load is refused */
  check(key_command(LVE_OP_KEY_LOAD, 0, 0, 1, 0, keys[7], 0) == LVE_RES_OK, "rekey 4 load", 0, 1);
  check(key_command(LVE_OP_ANNOUNCE, 0, 0, 1, 0, keys[0], 24) == LVE_RES_OK, "rekey 4 announce",
        0, 1);
  frames(0, 23, 26);
  result = key_command(LVE_OP_KEY_LOAD, 0, 0, 1, 1, keys[8], 0);
  check(result == LVE_RES_IN_USE, "rekey 5 load waits for US frames", LVE_RES_IN_USE,
        (uint64_t)result);
  frames(1, 23, 24);
  result = key_command(LVE_OP_KEY_LOAD, 0, 0, 1, 1, keys[8], 0);
  check(result == LVE_RES_OK, "rekey 5 load after US frames", LVE_RES_OK, (uint64_t)result);

  /* reuse and retired-key bookkeeping in the ONU role */
  lve_model_init(1);
  lve_model_set_ready(1);
  insert_entry(unicast, 0, 0, 1);
  insert_entry(broadcast, 0, 1, 1);
  key_command(LVE_OP_KEY_LOAD, 0, 0, 0, 0, keys[12], 0);
  key_command(LVE_OP_KEY_LOAD, 0, 0, 1, 0, keys[12], 0);
  int violations = lve_model_violations();
  int blocks = lve_model_blocks();
  frames(0, 80, 81);
  flags = beat8(0, unicast, 0, 81, 1, payload, &out, &user);
  check(passed_crypt(flags) && lve_model_blocks() == blocks + 1 &&
            lve_model_violations() == violations,
        "ONU DS block recorded", (uint64_t)blocks + 1, (uint64_t)lve_model_blocks());
  frames(0, 80, 81);
  flags = beat8(0, broadcast, 0, 81, 1, payload, &out, &user);
  check(passed_crypt(flags) && lve_model_violations() == violations + 1,
        "one key in two contexts repeats a DS block", (uint64_t)violations + 1,
        (uint64_t)lve_model_violations());
  frames(1, 80, 81);
  burst(0, 64, 0);
  flags = beat8(1, unicast, 0, 81, 0, payload, &out, &user);
  check(passed_crypt(flags) && lve_model_blocks() == blocks + 2 &&
            lve_model_violations() == violations + 1,
        "the direction bit keeps US apart from DS", (uint64_t)blocks + 2,
        (uint64_t)lve_model_blocks());
  key_command(LVE_OP_KEY_LOAD, 0, 0, 0, 1, keys[13], 0);
  key_command(LVE_OP_ANNOUNCE, 0, 0, 0, 1, keys[0], 83);
  frames(0, 82, 83);
  flags = beat8(0, unicast, 0, 83, 2, payload, &out, &user);
  check(passed_crypt(flags), "ONU DS takes B first", 0, flags_class(flags));
  mark(0, 1, 82);
  burst(0, 64, 0);
  flags = beat8(1, unicast, 0, 82, 0, payload, &out, &user);
  check(passed_crypt(flags) && out_key_index(user) == 1 && lve_model_violations() == violations + 1,
        "the receive take retires no key", (uint64_t)violations + 1,
        (uint64_t)lve_model_violations());
  mark(0, 1, 83);
  burst(0, 64, 0);
  flags = beat8(1, unicast, 0, 83, 0, payload, &out, &user);
  check(passed_crypt(flags) && out_key_index(user) == 2, "ONU US switched to B", 2,
        (uint64_t)out_key_index(user));
  frames(0, 84, 85);
  result = key_command(LVE_OP_KEY_LOAD, 0, 0, 0, 0, keys[12], 0);
  check(result == LVE_RES_OK, "reload of the retired key into A", 0, (uint64_t)result);
  result = key_command(LVE_OP_ANNOUNCE, 0, 0, 0, 0, keys[0], 87);
  check(result == LVE_RES_OK, "announce A at 87", 0, (uint64_t)result);
  violations = lve_model_violations();
  frames(1, 84, 87);
  burst(0, 64, 0);
  flags = beat8(1, unicast, 0, 87, 0, payload, &out, &user);
  check(passed_crypt(flags) && lve_model_violations() == violations + 1,
        "ONU US transmit under a retired key is a violation", (uint64_t)violations + 1,
        (uint64_t)lve_model_violations());
  frames(0, 86, 87);
  flags = beat8(0, unicast, 0, 87, 1, payload, &out, &user);
  check(passed_crypt(flags) && lve_model_violations() == violations + 1,
        "ONU DS receive under that key is no transmit violation", (uint64_t)violations + 1,
        (uint64_t)lve_model_violations());

  /* keystream identity: ONU US transmit in instance 0, OLT US receive in instance 1 */
  {
    const uint64_t plain[4] = {0x0102030405060708ull, 0x1112131415161718ull,
                               0x2122232425262728ull, 0x3132333435363738ull};
    uint64_t cipher[4], back[4];
    int identical = 1, direct = 1;

    lve_model_init(1);
    lve_model_set_ready(1);
    insert_entry(unicast, 0, 0, 1);
    key_command(LVE_OP_KEY_LOAD, 0, 0, 0, 0, keys[14], 0);
    frames(1, 70, 71);
    burst(0, 256, 0);
    for (int beat = 0; beat < 4; beat++) {
      uint64_t head = beat == 0 ? desc(unicast, 32, 16, 71) : 0;
      beat64(0, 1, plain[beat], 0xFF, beat == 3, head, &cipher[beat], &keep, &last,
                     &user);
      if (cipher[beat] != keystream_lanes(1, keys[14], 71, 2 + beat / 2, beat % 2, plain[beat]))
        direct = 0;
    }
    check(direct, "ONU US keystream is AES of the US counter block", 1, 0);

    lve_model_select(1);
    lve_model_init(1);
    lve_model_set_ready(1);
    check(insert_entry(unicast, 9, 0, 1) == LVE_RES_OK &&
              key_command(LVE_OP_KEY_LOAD, 0, 9, 0, 0, keys[14], 0) == LVE_RES_OK,
          "OLT instance takes ONU 9", 0, 1);
    frames(1, 70, 71);
    burst(0, 256, 9);
    for (int beat = 0; beat < 4; beat++) {
      uint64_t head = beat == 0 ? desc(unicast, 32, 16, 71) | key_field(1) : 0;
      flags = beat64(0, 1, cipher[beat], 0xFF, beat == 3, head, &back[beat], &keep,
                             &last, &user);
      if (!(flags & LVE_BEAT_CRYPT) || back[beat] != plain[beat]) identical = 0;
    }
    check(identical, "OLT US receive inverts ONU US transmit", 1, 0);
    check(lve_model_blocks() == 2 && lve_model_violations() == 0,
          "each instance keeps its own reuse record", 2, (uint64_t)lve_model_blocks());
    lve_model_select(0);
    result = key_command(LVE_OP_KEY_LOAD, 0, 1, 0, 0, keys[15], 0);
    check(result == LVE_RES_BAD_ARGUMENT, "instance 0 keeps the ONU role", LVE_RES_BAD_ARGUMENT,
          (uint64_t)result);
  }
}

/* WIDE BEATS AND LONG FRAMES */
#define LAST_FRAG        (1ull << 49)
#define MAX_FRAME        524280u
#define MAX_FRAGMENT     16383
#define PID_WIDE         0x0321
#define ONU_WIDE         9
#define PID_FAR          0x0464
#define ONU_FAR          100

int lve_reg_config_beat_bytes(int word);

/* AES-128 of a counter block built from its field table, by OpenSSL alone */
static void keystream_block(const uint8_t *key, int dir, uint64_t fcnt, uint32_t index,
                            uint8_t *stream) {
  uint8_t counter[16] = {0};
  int length = 0;

  counter[0] = dir ? 0x80 : 0x00;
  for (int byte = 0; byte < 6; byte++) counter[7 + byte] = (uint8_t)(fcnt >> (40 - 8 * byte));
  for (int byte = 0; byte < 3; byte++) counter[13 + byte] = (uint8_t)(index >> (16 - 8 * byte));

  EVP_CIPHER_CTX *context = EVP_CIPHER_CTX_new();
  int ok = context != NULL && EVP_EncryptInit_ex(context, EVP_aes_128_ecb(), NULL, key, NULL) == 1 &&
           EVP_CIPHER_CTX_set_padding(context, 0) == 1 &&
           EVP_EncryptUpdate(context, stream, &length, counter, 16) == 1 && length == 16;
  check(ok, "OpenSSL keystream block", 1, 0);
  EVP_CIPHER_CTX_free(context);
}

/* payload byte j of a fragment at offset o takes keystream byte j % 16 of block o / 8 + j / 16 */
static void expected_payload(const uint8_t *key, int dir, uint64_t fcnt, uint32_t offset,
                             const uint8_t *plain, int length, uint8_t *cipher) {
  uint8_t stream[16];
  for (int byte = 0; byte < length; byte++) {
    if (byte % 16 == 0) keystream_block(key, dir, fcnt, offset / 8 + (uint32_t)byte / 16, stream);
    cipher[byte] = plain[byte] ^ stream[byte % 16];
  }
}

static void key_words(const uint8_t *key, uint32_t *words) {
  for (int word = 0; word < 4; word++)
    words[3 - word] = ((uint32_t)key[4 * word] << 24) | ((uint32_t)key[4 * word + 1] << 16) |
                      ((uint32_t)key[4 * word + 2] << 8) | key[4 * word + 3];
}

static void make_key(uint8_t seed, uint8_t *key) {
  for (int byte = 0; byte < 16; byte++) key[byte] = (uint8_t)(seed + 0x11 * byte);
}

static void make_payload(uint8_t seed, uint8_t *payload, int length) {
  for (int byte = 0; byte < length; byte++) payload[byte] = (uint8_t)(seed + 7 * byte + (byte >> 8));
}

typedef struct {
  int flags;          /* of the last input beat */
  int any_flags;      /* of every input beat */
  int beats;          /* input beats */
  int emitted;        /* output beats */
  int bytes;          /* output payload bytes */
  int last_keep;      /* of the last output beat */
  int last_out;       /* TLAST of the last output beat */
  int clean_lanes;    /* every lane outside TKEEP was zero */
  uint64_t first_user;
  uint64_t last_user;
  uint8_t data[MAX_FRAGMENT + 16];
} fragment_t;

/* One fragment of port 0 in beats of `width` bytes. A beat with a keep of -1 takes the length
   rule's mask, any other replaces it, and `end_beat` puts TLAST on that beat. */
static void send(int dir, int width, uint64_t head, const uint8_t *payload, int length,
                 int end_beat, int odd_beat, int odd_keep, fragment_t *result) {
  int beats = (length + width - 1) / width;
  if (end_beat < 0) end_beat = beats - 1;

  memset(result, 0, sizeof(*result));
  result->clean_lanes = 1;
  for (int beat = 0; beat <= end_beat; beat++) {
    uint64_t lanes[2] = {0, 0}, out[2] = {0, 0}, user = 0;
    int count = length - beat * width, keep, out_keep = 0, out_last = 0;
    if (count > width) count = width;
    if (count < 0) count = 0;
    keep = (1 << count) - 1;
    if (beat == odd_beat) keep = odd_keep;
    for (int lane = 0; lane < width && lane < count; lane++)
      lanes[lane / 8] |= (uint64_t)payload[beat * width + lane] << (8 * (lane % 8));
    result->flags = lve_model_beat(0, dir, lanes[0], lanes[1], keep, beat == end_beat,
                                   beat == 0 ? head : 0, &out[0], &out[1], &out_keep, &out_last,
                                   &user);
    result->any_flags |= result->flags;
    result->beats++;
    if (width == 8 && out[1] != 0) result->clean_lanes = 0;
    if (!(result->flags & LVE_BEAT_EMIT)) continue;
    for (int lane = 0; lane < 16; lane++) {
      uint8_t byte = (uint8_t)(out[lane / 8] >> (8 * (lane % 8)));
      if ((out_keep >> lane) & 1) result->data[result->bytes++] = byte;
      else if (byte != 0) result->clean_lanes = 0;
    }
    if (result->emitted++ == 0) result->first_user = user;
    result->last_user = user;
    result->last_keep = out_keep;
    result->last_out = out_last;
  }
}

static void wide_setup(int width, int instance, const uint8_t *key) {
  uint32_t words[4];
  key_words(key, words);
  lve_model_select(instance);
  lve_model_set_role(0);
  lve_model_init(1);
  lve_model_set_beat_bytes(width);
  lve_model_set_ready(1);
  check(insert_entry(PID_WIDE, ONU_WIDE, 0, 1) == LVE_RES_OK, "wide insert", LVE_RES_OK, 1);
  check(key_command(LVE_OP_KEY_LOAD, 0, ONU_WIDE, 0, 0, words, 0) == LVE_RES_OK, "wide key load",
        LVE_RES_OK, 1);
}

static int encrypted(const fragment_t *fragment, const uint8_t *expected, int length) {
  return flags_class(fragment->flags) == LVE_CLASS_NONE && (fragment->any_flags & LVE_BEAT_CRYPT) &&
         fragment->bytes == length && memcmp(fragment->data, expected, (size_t)length) == 0 &&
         fragment->clean_lanes && fragment->last_out;
}

static void wide_beat_cases(void) {
  static fragment_t wide, narrow, probe;
  uint8_t key[16], plain[64], cipher[64];
  uint64_t frags_before, bytes_before, frags, bytes, length_before, length_bytes;
  uint64_t head = desc(PID_WIDE, 40, 64, 41) | LAST_FRAG;
  int violations_before;

  make_key(0x10, key);
  make_payload(0x31, plain, 64);
  expected_payload(key, 0, 41, 64, plain, 40, cipher);

  /* the same fragment on 16-byte and on 8-byte beats */
  wide_setup(16, 0, key);
  violations_before = lve_model_violations();
  mark(0, 0, 40);
  mark(0, 0, 41);
  send(0, 16, head, plain, 40, -1, -1, 0, &wide);
  check(wide.beats == 3 && wide.emitted == 3 && wide.last_keep == 0x00FF,
        "40 bytes in three 16-byte beats", 0x00FF, (uint64_t)wide.last_keep);
  check(encrypted(&wide, cipher, 40), "16-byte beats encrypt block k in beat k", cipher[0],
        wide.data[0]);
  check(wide.first_user == (head | key_field(1)) && wide.last_user == wide.first_user,
        "16-byte beats keep the descriptor", head | key_field(1), wide.last_user);

  wide_setup(8, 1, key);
  mark(0, 0, 40);
  mark(0, 0, 41);
  send(0, 8, head, plain, 40, -1, -1, 0, &narrow);
  check(narrow.beats == 5 && narrow.last_keep == 0xFF, "40 bytes in five 8-byte beats", 5,
        (uint64_t)narrow.beats);
  check(encrypted(&narrow, cipher, 40), "8-byte beats encrypt the same", cipher[0],
        narrow.data[0]);
  check(memcmp(wide.data, narrow.data, 40) == 0, "same ciphertext on both widths", 1, 0);
  lve_model_select(0);

  /* partial last beats of 1 to 16 bytes, after one whole beat and alone */
  lve_model_counter(0, 0, LVE_CLASS_NONE, &frags_before, &bytes_before);
  uint32_t offset = 128;
  int sent = 0, good = 0, fragments = 0;
  for (int tail = 1; tail <= 16; tail++)
    for (int whole = 0; whole <= 1; whole++) {
      int length = 16 * whole + tail;
      make_payload((uint8_t)(tail + whole), plain, length);
      expected_payload(key, 0, 41, offset, plain, length, cipher);
      send(0, 16, desc(PID_WIDE, length, (int)offset, 41), plain, length, -1, -1, 0, &probe);
      if (probe.beats == whole + 1 && probe.last_keep == (1 << tail) - 1 &&
          encrypted(&probe, cipher, length))
        good++;
      sent += length;
      fragments++;
      offset += 64;
    }
  check(good == 32, "partial last beats of 1 to 16 bytes", 32, (uint64_t)good);
  lve_model_counter(0, 0, LVE_CLASS_NONE, &frags, &bytes);
  check(frags == frags_before + (uint64_t)fragments && bytes == bytes_before + (uint64_t)sent,
        "bytes of 16-byte beats counted", bytes_before + (uint64_t)sent, bytes);

  /* length rule: the last beat of 33 bytes is beat 2 with one lane */
  make_payload(0x77, plain, 48);
  send(0, 16, desc(PID_WIDE, 33, (int)offset, 41), plain, 33, -1, -1, 0, &probe);
  check(probe.beats == 3 && probe.last_keep == 0x0001 && probe.flags & LVE_BEAT_FRAGMENT_END &&
            flags_class(probe.flags) == LVE_CLASS_NONE,
        "33 bytes end on beat 2", 0x0001, (uint64_t)probe.last_keep);
  offset += 64;

  lve_model_counter(0, 0, LVE_CLASS_LENGTH, &length_before, &length_bytes);
  send(0, 16, desc(PID_WIDE, 33, (int)offset, 41), plain, 33, 1, -1, 0, &probe);
  check(flags_class(probe.flags) == LVE_CLASS_LENGTH && probe.emitted == 2 && probe.last_out &&
            out_error(probe.last_user) == (0x10 | LVE_CLASS_LENGTH),
        "TLAST on beat 1 of 33 bytes", LVE_CLASS_LENGTH, flags_class(probe.flags));
  offset += 64;

  send(0, 16, desc(PID_WIDE, 33, (int)offset, 41), plain, 33, -1, 2, 0x0003, &probe);
  check(flags_class(probe.flags) == LVE_CLASS_LENGTH && probe.emitted == 3 &&
            probe.last_keep == 0x0003,
        "wrong TKEEP on the last 16-byte beat", LVE_CLASS_LENGTH, flags_class(probe.flags));
  offset += 64;

  /* half a beat before the last: cut there, the rest dropped at intake */
  send(0, 16, desc(PID_WIDE, 33, (int)offset, 41), plain, 33, -1, 0, 0x00FF, &probe);
  check(flags_class(probe.flags) == LVE_CLASS_LENGTH && probe.emitted == 1 &&
            (probe.flags & LVE_BEAT_INTAKE) && probe.bytes == 8,
        "partial TKEEP on a 16-byte beat", LVE_CLASS_LENGTH, flags_class(probe.flags));
  lve_model_counter(0, 0, LVE_CLASS_LENGTH, &frags, &bytes);
  check(frags == length_before + 3 && bytes == length_bytes + 17, "16-byte beats under length",
        length_bytes + 17, bytes);
  offset += 64;

  /* a 16-byte beat past the length with TLAST missing */
  send(0, 16, desc(PID_WIDE, 16, (int)offset, 41), plain, 48, 2, -1, 0, &probe);
  check(flags_class(probe.flags) == LVE_CLASS_LENGTH && probe.emitted == 1 &&
            probe.last_keep == 0xFFFF && probe.last_out,
        "TLAST missing on a 16-byte beat", LVE_CLASS_LENGTH, flags_class(probe.flags));
  lve_model_counter(0, 0, LVE_CLASS_LENGTH, &frags, &bytes);
  check(frags == length_before + 4 && bytes == length_bytes + 17 + 32,
        "beats after a missing TLAST", length_bytes + 49, bytes);
  check(lve_model_violations() == violations_before, "no reuse on wide beats", 0,
        (uint64_t)(lve_model_violations() - violations_before));
}

/* Frames of 524,280 bytes, on either width */
static void long_frame_cases(int width, int instance) {
  static fragment_t probe;
  static uint8_t plain[MAX_FRAGMENT + 16], cipher[MAX_FRAGMENT + 16];
  uint8_t key[16], far_key[16];
  uint32_t value = 0, words[4];
  char name[96];
  int violations_before;

  make_key((uint8_t)(0x40 + width), key);
  make_key((uint8_t)(0x80 + width), far_key);
  wide_setup(width, instance, key);
  violations_before = lve_model_violations();
  check(lve_model_read(LVE_FRAME_LEN_DS, &value) && value == MAX_FRAME, "FRAME_LEN_DS reset",
        MAX_FRAME, value);
  check(lve_model_read(LVE_FRAME_LEN_US, &value) && value == MAX_FRAME, "FRAME_LEN_US reset",
        MAX_FRAME, value);

  /* a fragment of 16,383 bytes that ends one byte before the frame */
  mark(0, 0, 6);
  mark(0, 0, 7);
  make_payload(0x5C, plain, MAX_FRAGMENT);
  expected_payload(key, 0, 7, 507896, plain, MAX_FRAGMENT, cipher);
  send(0, width, desc(PID_WIDE, MAX_FRAGMENT, 507896, 7), plain, MAX_FRAGMENT, -1, -1, 0, &probe);
  snprintf(name, sizeof(name), "16,383 bytes at 507,896 on %d-byte beats", width);
  check(encrypted(&probe, cipher, MAX_FRAGMENT) &&
            probe.beats == (MAX_FRAGMENT + width - 1) / width &&
            probe.last_keep == (width == 16 ? 0x7FFF : 0x7F),
        name, 1, 0);

  /* the end of the frame: descriptor checks on the wider sums */
  mark(0, 0, 8);
  make_payload(0xA5, plain, 16);
  send(0, width, desc(PID_WIDE, 9, 524272, 8), plain, 9, -1, -1, 0, &probe);
  check(flags_class(probe.flags) == LVE_CLASS_DESCRIPTOR && probe.emitted == 0,
        "9 bytes at 524,272 overrun", LVE_CLASS_DESCRIPTOR, flags_class(probe.flags));
  send(0, width, desc(PID_WIDE, 8, 524280, 8), plain, 8, -1, -1, 0, &probe);
  check(flags_class(probe.flags) == LVE_CLASS_DESCRIPTOR, "8 bytes at 524,280 overrun",
        LVE_CLASS_DESCRIPTOR, flags_class(probe.flags));
  send(0, width, desc(PID_WIDE, MAX_FRAGMENT, 524272, 8), plain, 8, 0, -1, 0, &probe);
  check(flags_class(probe.flags) == LVE_CLASS_DESCRIPTOR, "longest sum 540,655 overruns",
        LVE_CLASS_DESCRIPTOR, flags_class(probe.flags));
  expected_payload(key, 0, 8, 524272, plain, 8, cipher);
  send(0, width, desc(PID_WIDE, 8, 524272, 8), plain, 8, -1, -1, 0, &probe);
  check(encrypted(&probe, cipher, 8) && probe.last_keep == 0xFF,
        "8 bytes at 524,272 use block index 65534", cipher[0], probe.data[0]);
  send(0, width, desc(PID_WIDE, 8, 524272, 8), plain, 8, -1, -1, 0, &probe);
  check(flags_class(probe.flags) == LVE_CLASS_DESCRIPTOR, "nothing after the frame end",
        LVE_CLASS_DESCRIPTOR, flags_class(probe.flags));

  /* replay of frame 8 after a framer restart */
  mark(0, 0, 7);
  mark(0, 0, 8);
  send(0, width, desc(PID_WIDE, 8, 0, 8), plain, 8, -1, -1, 0, &probe);
  check(flags_class(probe.flags) == LVE_CLASS_REUSE, "replay at 0 refused", LVE_CLASS_REUSE,
        flags_class(probe.flags));
  send(0, width, desc(PID_WIDE, 8, 524272, 8), plain, 8, -1, -1, 0, &probe);
  check(flags_class(probe.flags) == LVE_CLASS_REUSE && (probe.flags & LVE_BEAT_DROPPED) &&
            probe.emitted == 0,
        "replay at 524,272 refused", LVE_CLASS_REUSE, flags_class(probe.flags));
  mark(0, 0, 9);
  expected_payload(key, 0, 9, 0, plain, 8, cipher);
  send(0, width, desc(PID_WIDE, 8, 0, 9), plain, 8, -1, -1, 0, &probe);
  check(encrypted(&probe, cipher, 8), "frame 9 from index 0", cipher[0], probe.data[0]);

  /* burst fields at their limits, owner 100 in bits 44:38 */
  key_words(far_key, words);
  check(insert_entry(PID_FAR, ONU_FAR, 0, 1) == LVE_RES_OK, "far insert", LVE_RES_OK, 1);
  check(key_command(LVE_OP_KEY_LOAD, 0, ONU_FAR, 0, 0, words, 0) == LVE_RES_OK, "far key load",
        LVE_RES_OK, 1);
  uint64_t receive = desc(PID_FAR, 8, 524272, 21) | key_field(1);
  mark(0, 1, 20);
  mark(0, 1, 21);
  burst(0, MAX_FRAME, ONU_FAR);
  expected_payload(far_key, 1, 21, 524272, plain, 8, cipher);
  send(1, width, receive, plain, 8, -1, -1, 0, &probe);
  check(encrypted(&probe, cipher, 8) && probe.first_user == receive,
        "receive in a burst of 524,280 bytes", cipher[0], probe.data[0]);
  mark(0, 1, 22);
  burst(524272, 8, ONU_FAR);
  receive = desc(PID_FAR, 8, 524272, 22) | key_field(1);
  expected_payload(far_key, 1, 22, 524272, plain, 8, cipher);
  send(1, width, receive, plain, 8, -1, -1, 0, &probe);
  check(encrypted(&probe, cipher, 8), "burst of 8 bytes at 524,272", cipher[0], probe.data[0]);
  mark(0, 1, 23);
  burst(524272, 16, ONU_FAR);
  receive = desc(PID_FAR, 8, 524272, 23) | key_field(1);
  send(1, width, receive, plain, 8, -1, -1, 0, &probe);
  check(flags_class(probe.flags) == LVE_CLASS_BURST && probe.emitted == 1 &&
            memcmp(probe.data, plain, 8) == 0 &&
            probe.last_user == (receive | ERR | ((uint64_t)LVE_CLASS_BURST << ERROR_SHIFT)),
        "burst past the frame end", LVE_CLASS_BURST, flags_class(probe.flags));
  mark(0, 1, 24);
  burst(0, MAX_FRAME, 36);
  receive = desc(PID_FAR, 8, 0, 24) | key_field(1);
  send(1, width, receive, plain, 8, -1, -1, 0, &probe);
  check(flags_class(probe.flags) == LVE_CLASS_BURST, "owner bit 44 read", LVE_CLASS_BURST,
        flags_class(probe.flags));
  check(lve_model_violations() == violations_before, "no reuse on long frames", 0,
        (uint64_t)(lve_model_violations() - violations_before));
  lve_model_select(0);
}

/* A cleared mark (0, 0) admits the first use, and frame counts reach 2^48 - 1. */
static void cleared_mark_cases(void) {
  static fragment_t probe;
  uint8_t key[16], other[16], plain[16], cipher[16];
  uint32_t words[4];
  uint64_t count = 0;
  const uint64_t top = 0xFFFFFFFFFFFFull;

  make_key(0xC3, key);
  make_key(0xD7, other);
  make_payload(0x21, plain, 16);
  wide_setup(16, 0, key);

  mark(0, 0, top - 1);
  mark(0, 0, top);
  check(lve_model_confirmed(0, 0, &count) && count == top, "frame 2^48 - 1 confirmed", top,
        count);
  expected_payload(key, 0, top, 0, plain, 16, cipher);
  send(0, 16, desc(PID_WIDE, 16, 0, (int)(top & 0xF)), plain, 16, -1, -1, 0, &probe);
  check(encrypted(&probe, cipher, 16), "fragment in frame 2^48 - 1", cipher[0], probe.data[0]);
  mark(0, 0, 0);
  check(lve_model_confirmed(0, 0, &count) && count == 0, "frame 0 follows 2^48 - 1", 0, count);
  send(0, 16, desc(PID_WIDE, 16, 0, 0), plain, 16, -1, -1, 0, &probe);
  check(flags_class(probe.flags) == LVE_CLASS_REUSE, "no roll-over from 2^48 - 1 to 0",
        LVE_CLASS_REUSE, flags_class(probe.flags));

  /* zeroize and a new key: the mark is (0, 0) */
  int read_word = 0;
  check(lve_model_command(LVE_OP_ZEROIZE, 0, 0, 0, words, 0, &read_word) == LVE_RES_OK,
        "zeroize", LVE_RES_OK, 1);
  key_words(other, words);
  check(key_command(LVE_OP_KEY_LOAD, 0, ONU_WIDE, 0, 0, words, 0) == LVE_RES_OK,
        "load after zeroize", LVE_RES_OK, 1);
  mark(0, 0, top);
  mark(0, 0, 0);
  expected_payload(other, 0, 0, 0, plain, 16, cipher);
  send(0, 16, desc(PID_WIDE, 16, 0, 0), plain, 16, -1, -1, 0, &probe);
  check(encrypted(&probe, cipher, 16), "cleared mark admits frame 0 index 0", cipher[0],
        probe.data[0]);
  mark(0, 0, top);
  mark(0, 0, 0);
  send(0, 16, desc(PID_WIDE, 16, 0, 0), plain, 16, -1, -1, 0, &probe);
  check(flags_class(probe.flags) == LVE_CLASS_REUSE, "frame 0 index 0 once only",
        LVE_CLASS_REUSE, flags_class(probe.flags));

  /* the mark is now (0, 1), and block index 1 is still unused */
  mark(0, 0, top);
  mark(0, 0, 0);
  expected_payload(other, 0, 0, 8, plain, 16, cipher);
  send(0, 16, desc(PID_WIDE, 16, 8, 0), plain, 16, -1, -1, 0, &probe);
  check(encrypted(&probe, cipher, 16), "index 1 at the mark (0, 1)", cipher[0], probe.data[0]);

  /* A write of 524,287 keeps 524,280, so no fragment reaches index 2^16. */
  int violations_before = lve_model_violations();
  lve_model_write(LVE_FRAME_LEN_DS, 524287);
  mark(0, 0, 1);
  send(0, 16, desc(PID_WIDE, 7, 524280, 1), plain, 7, -1, -1, 0, &probe);
  check(flags_class(probe.flags) == LVE_CLASS_DESCRIPTOR &&
            lve_model_violations() == violations_before,
        "7 bytes at 524,280 overrun", LVE_CLASS_DESCRIPTOR, flags_class(probe.flags));
}

/* Fields of the new TUSER map, each moved by at least one bit */
static void field_map_cases(void) {
  static fragment_t probe;
  uint8_t key[16], plain[16], cipher[16];
  uint32_t words[4];
  uint64_t head;

  make_key(0xE1, key);
  make_payload(0x4B, plain, 16);
  wide_setup(8, 0, key);
  key_words(key, words);
  check(insert_entry(PID_FAR, ONU_FAR, 0, 1) == LVE_RES_OK, "map insert", LVE_RES_OK, 1);
  check(key_command(LVE_OP_KEY_LOAD, 0, ONU_FAR, 0, 0, words, 0) == LVE_RES_OK, "map key load",
        LVE_RES_OK, 1);
  mark(0, 0, 0x3E);
  mark(0, 0, 0x3F);
  mark(0, 1, 0x3E);
  mark(0, 1, 0x3F);
  burst(0, MAX_FRAME, ONU_FAR);

  /* transmit: input key_index, err and reserved bits ignored; last_frag passed */
  head = desc(PID_WIDE, 8, 0, 0xF) | LAST_FRAG;
  expected_payload(key, 0, 0x3F, 0, plain, 8, cipher);
  send(0, 8, head | key_field(3) | (3ull << 62) | (1ull << 58), plain, 8, -1, -1, 0, &probe);
  check(encrypted(&probe, cipher, 8) && probe.first_user == (head | key_field(1)),
        "transmit descriptor out with key_index in 51:50", head | key_field(1), probe.first_user);

  /* fcnt_low in 56:53 */
  send(0, 8, desc(PID_WIDE, 8, 8, 0x7), plain, 8, -1, -1, 0, &probe);
  check(flags_class(probe.flags) == LVE_CLASS_FRAME, "fcnt_low read from 56:53", LVE_CLASS_FRAME,
        flags_class(probe.flags));

  /* hdr_err in 52, and bit 51 only a key_index bit */
  send(0, 8, desc(PID_WIDE, 8, 16, 0xF) | HDR_ERR, plain, 8, -1, -1, 0, &probe);
  check(flags_class(probe.flags) == LVE_CLASS_HEADER, "hdr_err read from 52", LVE_CLASS_HEADER,
        flags_class(probe.flags));
  send(0, 8, desc(PID_WIDE, 8, 24, 0xF) | (1ull << 51), plain, 8, -1, -1, 0, &probe);
  check(flags_class(probe.flags) == LVE_CLASS_NONE, "bit 51 is no header error", LVE_CLASS_NONE,
        flags_class(probe.flags));

  /* offset bit 48 selects block index 32768 */
  expected_payload(key, 0, 0x3F, 262144, plain, 8, cipher);
  send(0, 8, desc(PID_WIDE, 8, 262144, 0xF), plain, 8, -1, -1, 0, &probe);
  check(encrypted(&probe, cipher, 8), "offset bit 48", cipher[0], probe.data[0]);

  /* receive: last_frag is no key index, key_index 1 in 50 */
  head = desc(PID_FAR, 8, 0, 0xF) | LAST_FRAG;
  send(1, 8, head, plain, 8, -1, -1, 0, &probe);
  check(flags_class(probe.flags) == LVE_CLASS_KEY && memcmp(probe.data, plain, 8) == 0 &&
            probe.last_user == (head | ERR | ((uint64_t)LVE_CLASS_KEY << ERROR_SHIFT)),
        "flagged receive: err in 61, err_class in 60:57", head | ERR, probe.last_user);
  expected_payload(key, 1, 0x3F, 8, plain, 8, cipher);
  head = desc(PID_FAR, 8, 8, 0xF) | LAST_FRAG | key_field(1);
  send(1, 8, head, plain, 8, -1, -1, 0, &probe);
  check(encrypted(&probe, cipher, 8) && probe.first_user == head,
        "receive key_index 1 from 51:50", head, probe.first_user);
  head = desc(PID_FAR, 8, 16, 0xF) | key_field(2);
  send(1, 8, head, plain, 8, -1, -1, 0, &probe);
  check(flags_class(probe.flags) == LVE_CLASS_KEY, "receive key_index 2 names slot B",
        LVE_CLASS_KEY, flags_class(probe.flags));

  /* marks leave as received */
  uint64_t data, user;
  int keep, last;
  uint64_t word = burst_word(524272, 8, ONU_FAR);
  beat64(0, 1, 0, 0, 1, word, &data, &keep, &last, &user);
  check(user == word && data == 0 && last, "burst mark passed", word, user);
}

static void register_cases(void) {
  uint32_t value = 0;

  lve_model_select(0);
  lve_model_set_role(0);
  lve_model_init(8);
  lve_model_set_beat_bytes(8);
  check(lve_model_read(LVE_VERSION, &value) && value == 0x00010601u, "VERSION", 0x00010601u,
        value);
  check(lve_model_read(LVE_ID, &value) && value == 0x4C564530u, "ID", 0x4C564530u, value);
  check(lve_model_read(LVE_CONFIG, &value) && value == 0x2048u, "CONFIG default", 0x2048u, value);
  lve_model_write(LVE_FRAME_LEN_DS, (int)0xFFFFFFFFu);
  check(lve_model_read(LVE_FRAME_LEN_DS, &value) && value == 0x7FFF8u, "FRAME_LEN bits 18:3",
        0x7FFF8u, value);
  lve_model_write(LVE_FRAME_LEN_DS, 1031);
  check(lve_model_read(LVE_FRAME_LEN_DS, &value) && value == 1024u, "FRAME_LEN bits 2:0 ignored",
        1024u, value);
  lve_model_write(LVE_FRAME_LEN_DS, 8);
  check(lve_model_read(LVE_FRAME_LEN_DS, &value) && value == 8u, "FRAME_LEN 8", 8u, value);
  lve_model_reset();
  check(lve_model_read(LVE_FRAME_LEN_DS, &value) && value == MAX_FRAME, "FRAME_LEN after reset",
        MAX_FRAME, value);
  check(!lve_model_read(LVE_CMD_STATUS, &value), "CMD_STATUS not predicted", 0, 1);

  /* the register header against the same values */
  check(LVE_VERSION_VALUE == 0x00010601u, "header VERSION", 0x00010601u, LVE_VERSION_VALUE);
  check(LVE_FRAME_LEN_RESET == MAX_FRAME && LVE_FRAME_LEN_MAX == MAX_FRAME &&
            LVE_FRAME_LEN_MIN == 8u && LVE_FRAME_LEN_MASK == 0x7FFF8u,
        "header frame length", MAX_FRAME, LVE_FRAME_LEN_RESET);
  check(LVE_CONFIG_BEAT_BYTES_MASK == 0x7C00u && LVE_CONFIG_BEAT_BYTES_SHIFT == 10u,
        "header CONFIG beat width", 0x7C00u, LVE_CONFIG_BEAT_BYTES_MASK);
  check(LVE_CONFIG_MASKED == 0x8000u, "header CONFIG masked", 0x8000u, LVE_CONFIG_MASKED);
  check(LVE_STATUS_SEEDED == 0x20u, "header STATUS seeded", 0x20u, LVE_STATUS_SEEDED);
  check(LVE_SEED(0) == 0x1B8u && LVE_SEED(3) == 0x1C4u && LVE_SEED_WORDS == 4u, "header SEED map",
        0x1B8u, LVE_SEED(0));
  check(LVE_RES_NOT_SEEDED == 19u, "header not seeded", 19, LVE_RES_NOT_SEEDED);

  lve_model_init(4);
  lve_model_set_beat_bytes(16);
  check(lve_model_read(LVE_CONFIG, &value) && value == 0x4054u, "CONFIG 25G", 0x4054u, value);
  check(lve_reg_config_beat_bytes((int)value) == 16, "CONFIG beat width decoded", 16,
        (uint64_t)lve_reg_config_beat_bytes((int)value));
  lve_model_set_beat_bytes(8);
  lve_model_set_role(1);
  lve_model_init(1);
  check(lve_model_read(LVE_CONFIG, &value) && value == 0x2111u, "CONFIG ONU", 0x2111u, value);
  check(lve_reg_config_beat_bytes((int)value) == 8, "CONFIG 8-byte beats decoded", 8,
        (uint64_t)lve_reg_config_beat_bytes((int)value));
  lve_model_set_masked(1);
  check(lve_model_read(LVE_CONFIG, &value) && value == 0xA111u, "CONFIG masked ONU", 0xA111u,
        value);
  lve_model_reset();
  check(lve_model_read(LVE_CONFIG, &value) && value == 0xA111u, "CONFIG masked after reset",
        0xA111u, value);
  lve_model_set_masked(0);
  lve_model_set_role(0);
}

/* INDEPENDENT AES-CMAC */
/* CMAC written out from AES-ECB, so that a misuse of the library's CMAC shows as a mismatch */
static void ecb_block(const uint8_t *key, const uint8_t *in, uint8_t *out) {
  EVP_CIPHER_CTX *context = EVP_CIPHER_CTX_new();
  int length = 0;
  uint8_t buffer[32];
  int ok = context != NULL && EVP_EncryptInit_ex(context, EVP_aes_128_ecb(), NULL, key, NULL) == 1 &&
           EVP_CIPHER_CTX_set_padding(context, 0) == 1 &&
           EVP_EncryptUpdate(context, buffer, &length, in, 16) == 1 && length == 16;
  check(ok, "AES-ECB of the independent CMAC", 1, (uint64_t)ok);
  memcpy(out, buffer, 16);
  EVP_CIPHER_CTX_free(context);
}

static void double_block(const uint8_t *in, uint8_t *out) {
  int carry = in[0] >> 7;
  for (int index = 0; index < 15; index++) out[index] = (uint8_t)((in[index] << 1) | (in[index + 1] >> 7));
  out[15] = (uint8_t)(in[15] << 1);
  if (carry) out[15] ^= 0x87;
}

static void hand_subkeys(const uint8_t *key, uint8_t *l, uint8_t *k1, uint8_t *k2) {
  const uint8_t zero[16] = {0};
  ecb_block(key, zero, l);
  double_block(l, k1);
  double_block(k1, k2);
}

static void hand_cmac(const uint8_t *key, const uint8_t *message, int length, uint8_t *tag) {
  uint8_t l[16], k1[16], k2[16], state[16] = {0}, last[16];
  int blocks = length == 0 ? 1 : (length + 15) / 16;
  int complete = length > 0 && length % 16 == 0;

  hand_subkeys(key, l, k1, k2);
  for (int block = 0; block < blocks - 1; block++) {
    for (int index = 0; index < 16; index++) state[index] ^= message[16 * block + index];
    ecb_block(key, state, state);
  }
  int tail = length - 16 * (blocks - 1);
  memset(last, 0, 16);
  memcpy(last, message + 16 * (blocks - 1), (size_t)tail);
  if (!complete) last[tail] = 0x80;
  for (int index = 0; index < 16; index++) last[index] ^= complete ? k1[index] : k2[index];
  for (int index = 0; index < 16; index++) state[index] ^= last[index];
  ecb_block(key, state, tag);
}

/* register words, byte 4n in [31:24] of word n */
static void words_bytes(const uint32_t *words, uint8_t *bytes) {
  for (int word = 0; word < 4; word++)
    for (int lane = 0; lane < 4; lane++) bytes[4 * word + lane] = (uint8_t)(words[word] >> (24 - 8 * lane));
}

static uint32_t bytes_word(const uint8_t *bytes) {
  return ((uint32_t)bytes[0] << 24) | ((uint32_t)bytes[1] << 16) | ((uint32_t)bytes[2] << 8) |
         bytes[3];
}

static void hand_derive(const uint32_t *session, const uint32_t *context, uint32_t *key) {
  uint8_t session_bytes[16], block[16], tag[16];
  words_bytes(session, session_bytes);
  words_bytes(context, block);
  block[0] = 0x01;
  hand_cmac(session_bytes, block, 16, tag);
  for (int word = 0; word < 4; word++) key[word] = bytes_word(tag + 4 * word);
}

static void hand_mic(const uint32_t *session, int dir, int length, const uint8_t *message,
                     uint32_t *mic) {
  static uint8_t text[16 + 2048];
  uint8_t session_bytes[16], block[16] = {0x02}, integrity[16], tag[16];
  words_bytes(session, session_bytes);
  hand_cmac(session_bytes, block, 16, integrity);
  memset(text, 0, 16);
  text[0] = (uint8_t)dir;
  text[1] = (uint8_t)(length >> 8);
  text[2] = (uint8_t)length;
  memcpy(text + 16, message, (size_t)length);
  hand_cmac(integrity, text, 16 + length, tag);
  mic[0] = bytes_word(tag);
  mic[1] = bytes_word(tag + 4);
}

/* RFC 4493 FIXTURE */
static int hex_bytes(const char *text, uint8_t *bytes, int limit) {
  int length = 0;
  if (strcmp(text, "-") == 0) return 0;
  while (text[0] && text[1] && length < limit) {
    unsigned value;
    if (sscanf(text, "%2x", &value) != 1) return -1;
    bytes[length++] = (uint8_t)value;
    text += 2;
  }
  return text[0] ? -1 : length;
}

static void fixture_cases(const char *path) {
  FILE *file = path ? fopen(path, "r") : NULL;
  char line[512], first[64], second[64], third[256], fourth[64];
  uint8_t key[16], message[64], tag[16], value[16], seen[16];
  uint8_t l[16], k1[16], k2[16];
  int have_key = 0, examples = 0, subkeys = 0;

  check(file != NULL, "RFC 4493 fixture opens", 1, 0);
  if (file == NULL) return;
  if (fgets(line, sizeof(line), file) == NULL) line[0] = 0;
  check(strncmp(line, "source RFC 4493", 15) == 0, "fixture names its source", 1, 0);

  while (fgets(line, sizeof(line), file) != NULL) {
    int fields = sscanf(line, "%63s %63s %255s %63s", first, second, third, fourth);
    if (fields <= 0) continue;
    if (strcmp(first, "key") == 0 && fields == 2) {
      have_key = hex_bytes(second, key, 16) == 16;
      check(have_key, "fixture key", 16, 0);
      if (have_key) hand_subkeys(key, l, k1, k2);
    } else if (strcmp(first, "subkey") == 0 && fields == 3 && have_key) {
      const uint8_t *mine = strcmp(second, "L") == 0 ? l : strcmp(second, "K1") == 0 ? k1 : k2;
      int ok = hex_bytes(third, value, 16) == 16 && memcmp(mine, value, 16) == 0;
      check(ok, second, value[0], mine[0]);
      subkeys++;
    } else if (strcmp(first, "example") == 0 && have_key) {
      char message_text[256], tag_text[64];
      int number = 0, length = 0;
      if (sscanf(line, "example %d %d %255s %63s", &number, &length, message_text, tag_text) != 4 ||
          hex_bytes(message_text, message, 64) != length || hex_bytes(tag_text, tag, 16) != 16) {
        check(0, "fixture example line", 0, 1);
        continue;
      }
      int status = lve_model_cmac(key, message, length, seen);
      check(status == 0 && memcmp(seen, tag, 16) == 0, "libcrypto CMAC against RFC 4493",
            tag[0], seen[0]);
      hand_cmac(key, message, length, seen);
      check(memcmp(seen, tag, 16) == 0, "independent CMAC against RFC 4493", tag[0], seen[0]);
      examples++;
    } else if (strcmp(first, "source") != 0) {
      check(0, "fixture line known", 0, 1);
    }
  }
  fclose(file);
  check(examples == 4, "RFC 4493 examples", 4, (uint64_t)examples);
  check(subkeys == 3, "RFC 4493 subkeys", 3, (uint64_t)subkeys);
}

/* MANAGEMENT CRYPTO */
#define SECURE      0x1
#define NON_SECURE  0x3
#define MC_TARGET   0x180
#define MC_MSG      0x184
#define MC_CTX(n)   (0x188 + 4 * (n))
#define MIC(n)      (0x198 + 4 * (n))
#define MC_RESULT   0x1A0
#define MIC_FAILS   0x1A4
#define SK_CORR     0x1A8
#define SK_LAST     0x1B0
#define BUFFER(w)   (0x800 + 4 * (w))
#define OP_SK_LOAD  8
#define OP_DERIVE   9
#define OP_MIC_GEN  10
#define OP_MIC_CHECK 11
#define RES_NO_SESSION 15
#define RES_SK_UNCORR 16
#define RES_MISMATCH 17
#define RES_ABORTED 18

static int put(int address, uint32_t data) {
  uint32_t value;
  return lve_model_access(1, address, data, SECURE, &value);
}

static uint32_t get(int address) {
  uint32_t value = 0xDEADBEEFu;
  int status = lve_model_access(0, address, 0, SECURE, &value);
  check(status == 0, "secure read completes", 0, (uint64_t)status);
  return value;
}

static uint32_t target_word(int port, int onu, int bcast, int slot) {
  return (uint32_t)port | ((uint32_t)onu << 8) | ((uint32_t)bcast << 15) | ((uint32_t)slot << 16);
}

static uint32_t msg_word(int length, int dir, int mic8) {
  return (uint32_t)length | ((uint32_t)dir << 16) | ((uint32_t)mic8 << 20);
}

static void put_key(const uint32_t *key) {
  for (int word = 0; word < 4; word++) put(LVE_KEY(word), key[word]);
}

/* CMD write, then the result from CMD_STATUS */
static int run(int opcode, int port) {
  int status = put(LVE_CMD, (uint32_t)opcode | ((uint32_t)port << 8));
  check(status == 0, "CMD write completes", 0, (uint64_t)status);
  uint32_t word = get(LVE_CMD_STATUS);
  check((word & 3u) == 2u, "CMD_STATUS done", 2, word & 3u);
  return (int)((word >> 8) & 0x1F);
}

static int session_load(int port, int onu, const uint32_t *key) {
  put(MC_TARGET, target_word(port, onu, 0, 0));
  put_key(key);
  return run(OP_SK_LOAD, 0);
}

static void put_message(const uint8_t *message, int length) {
  for (int word = 0; word < (length + 3) / 4; word++) {
    uint8_t bytes[4] = {0};
    for (int lane = 0; lane < 4 && 4 * word + lane < length; lane++) bytes[lane] = message[4 * word + lane];
    put(BUFFER(word), bytes_word(bytes));
  }
}

static void counts(uint32_t *values) {
  lve_model_sk_counts(&values[0], &values[1], &values[2], &values[3]);
}

static int counts_are(uint32_t corrected_min, uint32_t corrected_max, uint32_t uncorrectable_min,
                      uint32_t uncorrectable_max) {
  uint32_t values[4];
  counts(values);
  int same = values[0] == corrected_min && values[1] == corrected_max &&
             values[2] == uncorrectable_min && values[3] == uncorrectable_max;
  if (!same)
    printf("session-key counts %u %u %u %u, expected %u %u %u %u\n", values[0], values[1],
           values[2], values[3], corrected_min, corrected_max, uncorrectable_min, uncorrectable_max);
  return same;
}

static uint32_t sk_last(int row, int halves, int uncorrectable, int source) {
  return (1u << 31) | (uint32_t)row | ((uint32_t)halves << 10) | ((uint32_t)uncorrectable << 12) |
         ((uint32_t)source << 13);
}

static void crypto_function_cases(void) {
  uint32_t session[4] = {0x2b7e1516, 0x28aed2a6, 0xabf71588, 0x09cf4f3c};
  uint32_t context[4] = {0xFF010203, 0x04050607, 0x08090a0b, 0x0c0d0e0f};
  uint32_t seen[4], expected[4], mic[2], want[2];
  static uint8_t message[2048];
  const int lengths[] = {0, 1, 3, 15, 16, 17, 31, 32, 33, 48, 255, 256, 1000, 2047, 2048};

  for (int index = 0; index < 2048; index++) message[index] = (uint8_t)(index * 37 + 11);
  for (int round = 0; round < 4; round++) {
    lve_model_derive_key(session, context, seen);
    hand_derive(session, context, expected);
    check(memcmp(seen, expected, 16) == 0, "derived key", expected[0], seen[0]);
    context[0] ^= 0xA5000000u;
    lve_model_derive_key(session, context, expected);
    check(memcmp(seen, expected, 16) == 0, "MC_CTX0[31:24] ignored", expected[0], seen[0]);

    uint8_t session_bytes[16], block[16] = {0x02}, integrity[16];
    words_bytes(session, session_bytes);
    hand_cmac(session_bytes, block, 16, integrity);
    lve_model_mic_key(session, seen);
    for (int word = 0; word < 4; word++) expected[word] = bytes_word(integrity + 4 * word);
    check(memcmp(seen, expected, 16) == 0, "integrity key", expected[0], seen[0]);

    for (size_t index = 0; index < sizeof(lengths) / sizeof(lengths[0]); index++)
      for (int dir = 0; dir < 2; dir++) {
        lve_model_mic_value(session, dir, lengths[index], message, mic);
        hand_mic(session, dir, lengths[index], message, want);
        check(mic[0] == want[0] && mic[1] == want[1], "MIC value", want[0], mic[0]);
      }
    lve_model_mic_value(session, 0, 16, message, mic);
    lve_model_mic_value(session, 1, 16, message, want);
    check(mic[0] != want[0], "direction enters the MIC", want[0], mic[0]);

    for (int word = 0; word < 4; word++) {
      session[word] = session[word] * 2654435761u + 0x9e3779b9u;
      context[word] ^= session[word];
    }
  }
}

static void access_rule_cases(void) {
  uint32_t value;
  const int protected_registers[] = {MC_TARGET, MC_MSG, MC_CTX(0), MC_CTX(1), MC_CTX(2),
                                     MC_CTX(3), MIC(0), MIC(1), BUFFER(0), BUFFER(511)};

  lve_model_select(0);
  lve_model_set_role(0);
  lve_model_init(2);
  lve_model_set_beat_bytes(8);

  /* before ready */
  check(put(LVE_CMD, LVE_OP_INSERT) == 1, "CMD write before ready", 1, 0);
  check(lve_model_access(0, BUFFER(3), 0, SECURE, &value) == -1, "buffer before ready is free",
        (uint64_t)-1, 0);
  check(put(MC_TARGET, 0x101) == 0, "MC_TARGET write before ready", 0, 1);
  lve_model_set_ready(1);

  check(get(LVE_VERSION) == 0x00010601u, "VERSION 1.6.1", 0x00010601u, get(LVE_VERSION));
  check(lve_model_access(1, LVE_VERSION, 1, SECURE, &value) == 1, "VERSION read-only", 1, 0);
  const int unmapped[] = {0x028, 0x02C, 0x04C, 0x06C, 0x0C8, 0x1B8, 0x1BC, 0x400, 0x7FC};
  for (size_t index = 0; index < sizeof(unmapped) / sizeof(unmapped[0]); index++) {
    value = 1;
    int status = lve_model_access(0, unmapped[index], 0, SECURE, &value);
    check(status == 1 && value == 0, "unmapped read", (uint64_t)unmapped[index], (uint64_t)status);
    check(lve_model_access(1, unmapped[index], 0, SECURE, &value) == 1, "unmapped write",
          (uint64_t)unmapped[index], 0);
  }
  const int read_only[] = {MC_RESULT, MIC_FAILS, SK_CORR, 0x1AC, SK_LAST, 0x1B4, LVE_CMD_STATUS};
  for (size_t index = 0; index < sizeof(read_only) / sizeof(read_only[0]); index++)
    check(lve_model_access(1, read_only[index], 0, SECURE, &value) == 1, "read-only write",
          (uint64_t)read_only[index], 0);
  check(get(MC_RESULT) == 0 && get(MIC_FAILS) == 0, "MC_RESULT and MIC_FAILS out of reset", 0,
        get(MC_RESULT));

  /* secure privileged only, for each other PPROT */
  for (size_t index = 0; index < sizeof(protected_registers) / sizeof(protected_registers[0]); index++) {
    int address = protected_registers[index];
    check(put(address, 0x00FFFF07u) == 0, "secure privileged write", 0, 1);
    uint32_t before = get(address);
    for (int prot = 0; prot < 4; prot++) {
      if (prot == SECURE) continue;
      value = 7;
      check(lve_model_access(0, address, 0, prot, &value) == 1 && value == 0,
            "other PPROT read refused", (uint64_t)address, (uint64_t)prot);
      check(lve_model_access(1, address, 0x12345678u, prot, &value) == 1,
            "other PPROT write refused", (uint64_t)address, (uint64_t)prot);
    }
    check(get(address) == before, "refused write has no effect", before, get(address));
  }
  put(MC_TARGET, 0xFFFFFFFFu);
  check(get(MC_TARGET) == 0x1FF07u, "MC_TARGET fields", 0x1FF07u, get(MC_TARGET));
  put(MC_MSG, 0xFFFFFFFFu);
  check(get(MC_MSG) == 0x110FFFu, "MC_MSG fields", 0x110FFFu, get(MC_MSG));
  put(MC_CTX(0), 0xFFFFFFFFu);
  check(get(MC_CTX(0)) == 0x00FFFFFFu, "MC_CTX0 label byte reads 0", 0x00FFFFFFu, get(MC_CTX(0)));
  put(MC_CTX(3), 0xFFFFFFFFu);
  check(get(MC_CTX(3)) == 0xFFFFFFFFu, "MC_CTX3 whole", 0xFFFFFFFFu, get(MC_CTX(3)));

  for (int word = 0; word < 4; word++)
    for (int prot = 0; prot < 4; prot++) {
      int status = lve_model_access(1, LVE_KEY(word), 0x1111u, prot, &value);
      check(status == (prot == SECURE ? 0 : 1), "KEY write PPROT", prot == SECURE ? 0 : 1,
            (uint64_t)status);
      value = 5;
      status = lve_model_access(0, LVE_KEY(word), 0, prot, &value);
      check(status == 0 && value == 0, "KEY reads zero", 0, value);
    }

  /* CMD writes: opcodes 5 to 11 secure privileged only, 1 to 4 open */
  for (int opcode = 1; opcode <= 11; opcode++)
    for (int prot = 0; prot < 4; prot++) {
      if (prot == SECURE) continue;
      int status = lve_model_access(1, LVE_CMD, (uint32_t)opcode, prot, &value);
      int refused = opcode >= 5;
      check(status == refused, "CMD write PPROT", (uint64_t)refused, (uint64_t)status);
    }
  check(run(12, 0) == LVE_RES_BAD_ARGUMENT, "unknown opcode", LVE_RES_BAD_ARGUMENT, 0);
  check(run(0, 0) == LVE_RES_BAD_ARGUMENT, "opcode 0", LVE_RES_BAD_ARGUMENT, 0);
  check(lve_model_access(0, LVE_CMD, 0, SECURE, &value) == 0 && value == 0, "CMD reads zero", 0,
        value);
}

static void key_register_cases(void) {
  const uint32_t key[4] = {0x00112233, 0x44556677, 0x8899aabb, 0xccddeeff};
  int flips0, flips1, valid, poisoned;

  lve_model_select(0);
  lve_model_set_role(0);
  lve_model_init(2);
  lve_model_set_ready(1);

  /* key load: every key register written since it was last cleared */
  put(LVE_CMD_ENTRY, (uint32_t)entry_word(3, 0, 0, 0));
  for (int word = 0; word < 3; word++) put(LVE_KEY(word), key[word]);
  check(run(LVE_OP_KEY_LOAD, 0) == LVE_RES_BAD_ARGUMENT, "key load with KEY3 unwritten",
        LVE_RES_BAD_ARGUMENT, 0);
  lve_model_key_row(0, 6, &flips0, &flips1, &valid, &poisoned);
  check(!valid, "refused load writes nothing", 0, (uint64_t)valid);
  put(LVE_KEY(3), key[3]);
  check(run(LVE_OP_KEY_LOAD, 0) == LVE_RES_BAD_ARGUMENT, "key registers cleared by the refused load",
        LVE_RES_BAD_ARGUMENT, 0);
  put_key(key);
  check(run(LVE_OP_KEY_LOAD, 0) == LVE_RES_OK, "key load with all four written", 0, 1);
  lve_model_key_row(0, 6, &flips0, &flips1, &valid, &poisoned);
  check(valid, "key load writes the slot", 1, (uint64_t)valid);
  check(run(LVE_OP_KEY_LOAD, 0) == LVE_RES_BAD_ARGUMENT, "key registers cleared by the load",
        LVE_RES_BAD_ARGUMENT, 0);
  put_key(key);
  check(run(LVE_OP_KEY_LOAD, 5) == LVE_RES_BAD_ARGUMENT, "key load of an absent port",
        LVE_RES_BAD_ARGUMENT, 0);
  check(run(LVE_OP_KEY_LOAD, 0) == LVE_RES_BAD_ARGUMENT, "cleared by a bad port too",
        LVE_RES_BAD_ARGUMENT, 0);

  /* the same rule for the session-key load */
  put(MC_TARGET, target_word(1, 9, 0, 0));
  put(LVE_KEY(0), key[0]);
  put(LVE_KEY(2), key[2]);
  put(LVE_KEY(3), key[3]);
  check(run(OP_SK_LOAD, 0) == LVE_RES_BAD_ARGUMENT, "session load with KEY1 unwritten",
        LVE_RES_BAD_ARGUMENT, 0);
  check(get(MC_RESULT) == (0x100u | LVE_RES_BAD_ARGUMENT), "MC_RESULT bad argument",
        0x100u | LVE_RES_BAD_ARGUMENT, get(MC_RESULT));
  lve_model_sk_row(128 + 9, &flips0, &flips1, &valid, &poisoned);
  check(!valid, "refused session load writes nothing", 0, (uint64_t)valid);
  put(LVE_KEY(1), key[1]);
  check(run(OP_SK_LOAD, 0) == LVE_RES_BAD_ARGUMENT, "cleared by the refused session load",
        LVE_RES_BAD_ARGUMENT, 0);
  check(session_load(1, 9, key) == LVE_RES_OK, "session load", 0, 1);
  check(get(MC_RESULT) == 0x100u, "MC_RESULT ok", 0x100u, get(MC_RESULT));
  lve_model_sk_row(128 + 9, &flips0, &flips1, &valid, &poisoned);
  check(valid && !poisoned, "session row valid", 1, (uint64_t)valid);
  check(run(OP_SK_LOAD, 0) == LVE_RES_BAD_ARGUMENT, "cleared by the session load",
        LVE_RES_BAD_ARGUMENT, 0);

  /* target refusals */
  put(MC_TARGET, target_word(2, 1, 0, 0));
  put_key(key);
  check(run(OP_SK_LOAD, 0) == LVE_RES_BAD_ARGUMENT, "session load of an absent port",
        LVE_RES_BAD_ARGUMENT, 0);
  put(MC_TARGET, target_word(0, 1, 1, 0));
  put_key(key);
  check(run(OP_SK_LOAD, 0) == LVE_RES_BAD_ARGUMENT, "session load of the broadcast context",
        LVE_RES_BAD_ARGUMENT, 0);
  check(run(OP_DERIVE, 0) == LVE_RES_BAD_ARGUMENT, "derive of the broadcast context",
        LVE_RES_BAD_ARGUMENT, 0);

  /* the legacy command call keeps taking its key */
  int read_word;
  check(lve_model_command(LVE_OP_KEY_LOAD, 0, 0, entry_word(4, 0, 0, 0), key, 0, &read_word) ==
            LVE_RES_OK,
        "key load through lve_model_command", 0, 1);
  check(lve_model_command(LVE_OP_KEY_LOAD, 0, 0, entry_word(4, 0, 0, 1), NULL, 0, &read_word) ==
            LVE_RES_BAD_ARGUMENT,
        "key load of unwritten registers", LVE_RES_BAD_ARGUMENT, 0);
}

static void message_cases(void) {
  const uint32_t session[4] = {0x0f1e2d3c, 0x4b5a6978, 0x8796a5b4, 0xc3d2e1f0};
  static uint8_t message[2048];
  uint32_t want[2], value;

  lve_model_select(0);
  lve_model_set_role(0);
  lve_model_init(2);
  lve_model_set_ready(1);
  for (int index = 0; index < 2048; index++) message[index] = (uint8_t)(index * 91 + 5);

  check(session_load(1, 5, session) == LVE_RES_OK, "session load port 1 ONU 5", 0, 1);

  /* generate, 8 bytes, US */
  put_message(message, 48);
  put(MC_TARGET, target_word(1, 5, 0, 0));
  put(MC_MSG, msg_word(48, 1, 1));
  check(run(OP_MIC_GEN, 0) == LVE_RES_OK, "MIC generate", 0, 1);
  hand_mic(session, 1, 48, message, want);
  check(get(MIC(0)) == want[0] && get(MIC(1)) == want[1], "MIC0 and MIC1", want[0], get(MIC(0)));
  check(get(MC_RESULT) == 0x100u, "MC_RESULT after generate", 0x100u, get(MC_RESULT));
  check(get(BUFFER(0)) == bytes_word(message), "buffer byte order", bytes_word(message),
        get(BUFFER(0)));

  /* check it back, then a wrong MIC */
  check(run(OP_MIC_CHECK, 0) == LVE_RES_OK, "MIC check match", 0, 1);
  check(get(MIC_FAILS) == 0 && !lve_model_mic_irq(), "no failure counted", 0, get(MIC_FAILS));
  put(MIC(1), want[1] ^ 1u);
  check(run(OP_MIC_CHECK, 0) == RES_MISMATCH, "MIC check mismatch in MIC1", RES_MISMATCH, 0);
  check(get(MIC_FAILS) == 1 && lve_model_mic_irq(), "mismatch counted", 1, get(MIC_FAILS));
  check(get(MIC(1)) == (want[1] ^ 1u), "check leaves MIC1", want[1] ^ 1u, get(MIC(1)));
  check(get(MC_RESULT) == (0x100u | RES_MISMATCH), "MC_RESULT mismatch", 0x100u | RES_MISMATCH,
        get(MC_RESULT));
  put(LVE_IRQ_STATUS, 1u << 16);
  check(!lve_model_mic_irq(), "IRQ 16 cleared", 0, 1);

  /* 4-byte MIC: MIC1 zero after generate, not compared on check */
  put(MC_MSG, msg_word(48, 1, 0));
  check(run(OP_MIC_GEN, 0) == LVE_RES_OK, "4-byte MIC", 0, 1);
  check(get(MIC(0)) == want[0] && get(MIC(1)) == 0, "4-byte MIC is the first four bytes", want[0],
        get(MIC(0)));
  put(MIC(1), 0x5A5A5A5Au);
  check(run(OP_MIC_CHECK, 0) == LVE_RES_OK, "4-byte check ignores MIC1", 0, 1);
  put(MIC(0), want[0] ^ 0x80000000u);
  check(run(OP_MIC_CHECK, 0) == RES_MISMATCH, "4-byte check mismatch", RES_MISMATCH, 0);
  check(get(MIC_FAILS) == 2, "second failure", 2, get(MIC_FAILS));

  /* lengths 0 and 2,048, DS, and CMD[10:8] ignored */
  put_message(message, 2048);
  put(MC_MSG, msg_word(2048, 0, 1));
  check(run(OP_MIC_GEN, 7) == LVE_RES_OK, "2,048 bytes, CMD port bits ignored", 0, 1);
  hand_mic(session, 0, 2048, message, want);
  check(get(MIC(0)) == want[0] && get(MIC(1)) == want[1], "MIC of 2,048 bytes", want[0],
        get(MIC(0)));
  put(MC_MSG, msg_word(0, 0, 1));
  check(run(OP_MIC_GEN, 0) == LVE_RES_OK, "empty message", 0, 1);
  hand_mic(session, 0, 0, message, want);
  check(get(MIC(0)) == want[0] && get(MIC(1)) == want[1], "MIC of the header block alone", want[0],
        get(MIC(0)));

  /* refusals */
  put(MC_MSG, msg_word(2049, 0, 1));
  check(run(OP_MIC_GEN, 0) == LVE_RES_BAD_ARGUMENT, "length above 2,048", LVE_RES_BAD_ARGUMENT, 0);
  check(run(OP_MIC_CHECK, 0) == LVE_RES_BAD_ARGUMENT, "check length above 2,048",
        LVE_RES_BAD_ARGUMENT, 0);
  check(get(MIC(0)) == want[0], "refused generate leaves MIC0", want[0], get(MIC(0)));
  put(MC_MSG, msg_word(16, 0, 1));
  put(MC_TARGET, target_word(1, 6, 0, 0));
  check(run(OP_MIC_GEN, 0) == RES_NO_SESSION, "no session key", RES_NO_SESSION, 0);
  check(run(OP_DERIVE, 0) == RES_NO_SESSION, "derive without a session key", RES_NO_SESSION, 0);
  put(MC_TARGET, target_word(2, 5, 0, 0));
  check(run(OP_MIC_CHECK, 0) == LVE_RES_BAD_ARGUMENT, "MIC of an absent port",
        LVE_RES_BAD_ARGUMENT, 0);
  put(MC_TARGET, target_word(0, 5, 1, 0));
  check(run(OP_MIC_GEN, 0) == LVE_RES_BAD_ARGUMENT, "MIC of the broadcast context",
        LVE_RES_BAD_ARGUMENT, 0);
  put(MC_TARGET, target_word(0, 5, 0, 0));
  check(run(OP_MIC_GEN, 0) == RES_NO_SESSION, "other port has no session", RES_NO_SESSION, 0);

  /* zeroize clears the session rows of its port only */
  check(session_load(0, 5, session) == LVE_RES_OK, "session load port 0", 0, 1);
  check(run(LVE_OP_ZEROIZE, 1) == LVE_RES_OK, "zeroize port 1", 0, 1);
  put(MC_TARGET, target_word(1, 5, 0, 0));
  check(run(OP_MIC_GEN, 0) == RES_NO_SESSION, "zeroize cleared the session", RES_NO_SESSION, 0);
  put(MC_TARGET, target_word(0, 5, 0, 0));
  check(run(OP_MIC_GEN, 0) == LVE_RES_OK, "other port keeps its session", 0, 1);

  /* a zeroize while a MIC runs aborts it */
  uint32_t mic0 = get(MIC(0)), mic1 = get(MIC(1));
  put(MC_MSG, msg_word(1000, 1, 1));
  put(MIC(0), mic0 ^ 1u);
  mic0 ^= 1u;
  put(LVE_IRQ_STATUS, 1u << 16);
  check(run(OP_MIC_CHECK, 0) == RES_MISMATCH, "check to be aborted", RES_MISMATCH, 0);
  lve_model_set_busy(1);
  check(lve_model_access(0, BUFFER(1), 0, SECURE, &value) == 1, "buffer read during a MIC", 1, 0);
  check(put(BUFFER(1), 0) == 1, "buffer write during a MIC", 1, 0);
  check(put(MIC(0), 0) == 1 && put(MIC(1), 0) == 1, "MIC writes during a MIC", 1, 0);
  check(get(MIC(0)) == mic0, "MIC0 readable during a MIC", mic0, get(MIC(0)));
  check(put(MC_MSG, msg_word(4, 0, 0)) == 0, "MC_MSG write during a MIC", 0, 1);
  check(put(LVE_CMD, LVE_OP_INSERT) == 1, "CMD write while busy", 1, 0);
  check(lve_model_access(1, LVE_CMD, LVE_OP_ZEROIZE, NON_SECURE, &value) == 1,
        "non-secure zeroize during a MIC", 1, 0);
  check(put(LVE_CMD, LVE_OP_ZEROIZE | (1u << 8)) == 0, "zeroize during a MIC accepted", 0, 1);
  check(get(MC_RESULT) == (0x100u | RES_ABORTED), "MC_RESULT aborted", 0x100u | RES_ABORTED,
        get(MC_RESULT));
  check(get(MIC_FAILS) == 2 && !lve_model_mic_irq(), "abort undoes the mismatch", 2,
        get(MIC_FAILS));
  check(get(MIC(0)) == mic0 && get(MIC(1)) == mic1, "abort leaves MIC0 and MIC1", mic0,
        get(MIC(0)));
  check((get(LVE_CMD_STATUS) >> 8) == LVE_RES_OK, "CMD_STATUS shows the zeroize", 0,
        get(LVE_CMD_STATUS) >> 8);
  check(put(LVE_CMD, LVE_OP_ZEROIZE) == 1, "zeroize while a zeroize runs", 1, 0);
  lve_model_set_busy(0);
  check(put(BUFFER(1), 0x01020304u) == 0 && get(BUFFER(1)) == 0x01020304u, "buffer after the abort",
        0x01020304u, get(BUFFER(1)));

  /* abort through the call, after a generate */
  put(MC_MSG, msg_word(64, 0, 1));
  check(run(OP_MIC_GEN, 0) == LVE_RES_OK, "generate to be aborted", 0, 1);
  lve_model_mic_abort();
  check(get(MIC(0)) == mic0 && get(MIC(1)) == mic1, "aborted generate leaves MIC0 and MIC1", mic0,
        get(MIC(0)));
  check(get(MC_RESULT) == (0x100u | RES_ABORTED), "MC_RESULT aborted by the call",
        0x100u | RES_ABORTED, get(MC_RESULT));

  /* an abort of a refused MIC command changes only MC_RESULT */
  check(run(OP_MIC_GEN, 0) == LVE_RES_OK, "generate kept", 0, 1);
  mic0 = get(MIC(0));
  mic1 = get(MIC(1));
  put(MC_MSG, msg_word(2049, 0, 1));
  check(run(OP_MIC_GEN, 0) == LVE_RES_BAD_ARGUMENT, "refused generate", LVE_RES_BAD_ARGUMENT, 0);
  lve_model_mic_abort();
  check(get(MIC(0)) == mic0 && get(MIC(1)) == mic1 && get(MIC_FAILS) == 2,
        "abort of a refused command keeps the earlier MIC", mic0, get(MIC(0)));

  /* a session load while busy: a zeroize is refused */
  check(session_load(0, 7, session) == LVE_RES_OK, "session load", 0, 1);
  lve_model_set_busy(1);
  check(put(LVE_CMD, LVE_OP_ZEROIZE) == 1, "zeroize during another command", 1, 0);
  check(put(BUFFER(2), 0) == 0, "buffer open outside a message command", 0, 1);
  lve_model_set_busy(0);

  /* reset clears the valid bits */
  lve_model_reset();
  lve_model_set_ready(1);
  check(get(MC_TARGET) == 0 && get(BUFFER(1)) == 0, "registers and buffer out of reset", 0,
        get(BUFFER(1)));
  put(MC_TARGET, target_word(0, 7, 0, 0));
  check(run(OP_MIC_GEN, 0) == RES_NO_SESSION, "reset clears the session rows", RES_NO_SESSION, 0);
}

static void derive_cases(void) {
  const uint32_t session[4] = {0xa1a2a3a4, 0xb1b2b3b4, 0xc1c2c3c4, 0xd1d2d3d4};
  const uint32_t context[4] = {0x00c0ffee, 0x01234567, 0x89abcdef, 0x76543210};
  const uint32_t other[4] = {0x11111111, 0x22222222, 0x33333333, 0x44444444};
  uint32_t derived[4], bits[4];
  int flips0, flips1, valid, poisoned, read_word;
  uint64_t out;

  lve_model_select(0);
  lve_model_set_role(0);
  lve_model_init(2);
  lve_model_set_ready(1);

  lve_model_command(LVE_OP_INSERT, 1, 0x205, entry_word(5, 0, 1, 0), NULL, 0, &read_word);
  check(session_load(1, 5, session) == LVE_RES_OK, "session load", 0, 1);
  for (int word = 0; word < 4; word++) put(MC_CTX(word), context[word]);

  /* KEY0 to KEY3 stay written through a derive */
  put_key(other);
  put(MC_TARGET, target_word(1, 5, 0, 0));
  check(run(OP_DERIVE, 0) == LVE_RES_OK, "derive into slot A", 0, 1);
  check(get(MC_RESULT) == 0x100u, "MC_RESULT derive", 0x100u, get(MC_RESULT));
  lve_model_key_row(1, 10, &flips0, &flips1, &valid, &poisoned);
  check(valid && !poisoned, "derived slot valid", 1, (uint64_t)valid);
  put(LVE_CMD_ENTRY, (uint32_t)entry_word(6, 0, 0, 0));
  check(run(LVE_OP_KEY_LOAD, 1) == LVE_RES_OK, "key registers kept through the derive", 0, 1);

  /* traffic under the derived key */
  hand_derive(session, context, derived);
  for (int word = 0; word < 4; word++) bits[word] = derived[3 - word];
  mark(1, 0, 20);
  mark(1, 0, 21);
  int flags = fragment8(1, 0, 0x205, 0, 21, 0x0123456789abcdefull, &out);
  uint64_t want = expected_lanes(bits, 21, 0, 0x0123456789abcdefull);
  check(flags_class(flags) == LVE_CLASS_NONE && (flags & LVE_BEAT_CRYPT), "fragment encrypted",
        0, flags_class(flags));
  check(out == want, "fragment under the derived key", want, out);

  /* the key load's refusals */
  check(run(OP_DERIVE, 0) == LVE_RES_IN_USE, "derive into the active slot", LVE_RES_IN_USE, 0);
  put(MC_TARGET, target_word(1, 5, 0, 1));
  check(run(OP_DERIVE, 0) == LVE_RES_OK, "derive into slot B", 0, 1);
  check(lve_model_command(LVE_OP_ANNOUNCE, 1, 0, entry_word(5, 0, 0, 1), NULL, 40, &read_word) ==
            LVE_RES_OK,
        "announce slot B", 0, 1);
  check(run(OP_DERIVE, 0) == LVE_RES_PENDING, "derive into the pending slot", LVE_RES_PENDING, 0);

  /* a derive uses an armed key store injection, a refused one leaves it armed */
  put(LVE_ECC_INJECT, 0x81010000u | 4u);
  check(run(OP_DERIVE, 0) == LVE_RES_PENDING, "refused derive", LVE_RES_PENDING, 0);
  check((get(LVE_ECC_INJECT) >> 31) == 1, "refused derive leaves the injection armed", 1, 0);
  put(MC_TARGET, target_word(1, 7, 0, 0));
  check(session_load(1, 7, session) == LVE_RES_OK, "session load ONU 7", 0, 1);
  lve_model_sk_row(128 + 7, &flips0, &flips1, &valid, &poisoned);
  check(flips0 == 0 && flips1 == 0, "key store injection leaves the session row", 0,
        (uint64_t)flips0);
  put(MC_TARGET, target_word(1, 7, 0, 1));
  check(run(OP_DERIVE, 0) == LVE_RES_OK, "derive ONU 7 slot B", 0, 1);
  lve_model_key_row(1, 15, &flips0, &flips1, &valid, &poisoned);
  check(valid && flips0 == 1 && flips1 == 0, "derive used the injection", 1, (uint64_t)flips0);
  check((get(LVE_ECC_INJECT) >> 31) == 0, "derive disarmed it", 0, 1);

  /* session-key store injection arms the session load only */
  put(LVE_ECC_INJECT, 0x91010000u | (5u << 8) | 3u | (1u << 17));
  put(LVE_CMD_ENTRY, (uint32_t)entry_word(8, 0, 0, 0));
  put_key(other);
  check(run(LVE_OP_KEY_LOAD, 1) == LVE_RES_OK, "key load with a session injection armed", 0, 1);
  lve_model_key_row(1, 16, &flips0, &flips1, &valid, &poisoned);
  check(flips0 == 0 && flips1 == 0, "key load not flipped", 0, (uint64_t)flips1);
  check(session_load(1, 8, session) == LVE_RES_OK, "session load flipped", 0, 1);
  lve_model_sk_row(128 + 8, &flips0, &flips1, &valid, &poisoned);
  check(flips0 == 0 && flips1 == 2, "session row has both flips", 2, (uint64_t)flips1);
  check((get(LVE_ECC_INJECT) >> 31) == 0, "session load disarmed it", 0, 1);
  put(LVE_ECC_INJECT, 0x91010000u | 3u);
  check(run(LVE_OP_ZEROIZE, 1) == LVE_RES_OK, "zeroize", 0, 1);
  check((get(LVE_ECC_INJECT) >> 31) == 0, "zeroize disarms the session injection", 0, 1);
  put(LVE_ECC_INJECT, 0x97010000u);
  check((get(LVE_ECC_INJECT) >> 31) == 0, "absent port arms nothing", 0, 1);
}

static void session_ecc_cases(void) {
  const uint32_t session[4] = {0x01020304, 0x05060708, 0x090a0b0c, 0x0d0e0f10};
  int flips0, flips1, valid, poisoned, may, must, outcome;
  uint32_t mic[2];
  static uint8_t message[16];

  lve_model_select(0);
  lve_model_set_role(0);
  lve_model_init(2);
  lve_model_set_ready(1);
  check(lve_model_sk_last_ok(0), "SK_LAST zero with no event", 1, 0);

  /* one flip: the first read corrects, counts and repairs */
  check(session_load(0, 2, session) == LVE_RES_OK, "session load row 2", 0, 1);
  lve_model_sk_flip(2, 6);
  outcome = lve_model_sk_row(2, &flips0, &flips1, &valid, &poisoned);
  check(outcome == 1 && flips0 == 1, "one flip corrected", 1, (uint64_t)outcome);
  check(counts_are(0, 1, 0, 0), "count not yet certain", 1, 0);
  check(lve_model_sk_last_ok(sk_last(2, 1, 0, 1)), "SK_LAST scrub may come first", 1, 0);
  check(!lve_model_sk_last_ok(sk_last(2, 1, 0, 0)), "SK_LAST no command read yet", 0, 1);
  must = lve_model_ecc_irq(&may);
  check(must == 0 && (may & (1 << 14)), "IRQ 14 may", 1 << 14, (uint64_t)may);
  put(MC_TARGET, target_word(0, 2, 0, 0));
  put(MC_MSG, msg_word(16, 0, 1));
  put_message(message, 16);
  check(run(OP_MIC_GEN, 0) == LVE_RES_OK, "MIC over a corrected row", 0, 1);
  hand_mic(session, 0, 16, message, mic);
  check(get(MIC(0)) == mic[0], "corrected session key used", mic[0], get(MIC(0)));
  check(counts_are(1, 1, 0, 0), "corrected once", 1, 0);
  outcome = lve_model_sk_row(2, &flips0, &flips1, &valid, &poisoned);
  check(outcome == 0, "written back", 0, (uint64_t)outcome);
  must = lve_model_ecc_irq(&may);
  check(must & (1 << 14), "IRQ 14 must", 1 << 14, (uint64_t)must);
  check(lve_model_sk_last_ok(sk_last(2, 1, 0, 0)), "SK_LAST command half 0", 1, 0);
  check(lve_model_sk_last_ok(sk_last(2, 1, 0, 1)), "SK_LAST scrub half 0", 1, 0);
  check(!lve_model_sk_last_ok(sk_last(2, 2, 0, 0)), "SK_LAST wrong half", 0, 1);
  check(!lve_model_sk_last_ok(sk_last(3, 1, 0, 0)), "SK_LAST wrong row", 0, 1);
  check(!lve_model_sk_last_ok(sk_last(2, 1, 1, 0)), "SK_LAST wrong kind", 0, 1);
  check(!lve_model_sk_last_ok(0), "SK_LAST empty after an event", 0, 1);
  check(run(OP_MIC_GEN, 0) == LVE_RES_OK && counts_are(1, 1, 0, 0), "clean read counts nothing", 1,
        0);

  /* one flip in each half, counted once, by the scrub */
  check(session_load(0, 3, session) == LVE_RES_OK, "session load row 3", 0, 1);
  lve_model_sk_flip(3, 0);
  lve_model_sk_flip(3, 143);
  check(lve_model_sk_row(3, &flips0, &flips1, &valid, &poisoned) == 1 && flips0 == 1 && flips1 == 1,
        "a flip in each half corrected", 1, 0);
  put(LVE_IRQ_STATUS, 1u << 14);
  lve_model_sk_settle();
  check(counts_are(2, 2, 0, 0), "scrub counts the row once", 2, 0);
  must = lve_model_ecc_irq(&may);
  check(!(must & (1 << 14)), "IRQ 14 not required for an error older than the clear", 0,
        (uint64_t)must);
  check(lve_model_sk_row(3, &flips0, &flips1, &valid, &poisoned) == 0, "scrub repaired", 0, 1);
  check(lve_model_sk_last_ok(sk_last(3, 3, 0, 1)), "SK_LAST both halves", 1, 0);

  /* two flips in one half: poisoned by the first read, counted once */
  check(session_load(0, 4, session) == LVE_RES_OK, "session load row 4", 0, 1);
  lve_model_sk_flip(4, 10);
  lve_model_sk_flip(4, 12);
  check(lve_model_sk_row(4, &flips0, &flips1, &valid, &poisoned) == 2, "double flip uncorrectable",
        2, 0);
  check(counts_are(2, 2, 0, 1), "poisoning not yet certain", 1, 0);
  put(MC_TARGET, target_word(0, 4, 0, 0));
  check(run(OP_MIC_CHECK, 0) == RES_SK_UNCORR, "MIC on an uncorrectable row", RES_SK_UNCORR, 0);
  check(counts_are(2, 2, 1, 1), "poisoning counted", 1, 0);
  lve_model_sk_row(4, &flips0, &flips1, &valid, &poisoned);
  check(valid && poisoned, "row poisoned", 1, (uint64_t)poisoned);
  must = lve_model_ecc_irq(&may);
  check(must & (1 << 15), "IRQ 15 must", 1 << 15, (uint64_t)must);
  check(run(OP_DERIVE, 0) == RES_SK_UNCORR, "derive on a poisoned row", RES_SK_UNCORR, 0);
  check(counts_are(2, 2, 1, 1), "poisoned row not counted again", 1, 0);
  check(lve_model_sk_last_ok(sk_last(4, 1, 1, 0)), "SK_LAST poisoning by command", 1, 0);
  check(lve_model_sk_last_ok(sk_last(4, 1, 1, 1)), "SK_LAST poisoning by scrub", 1, 0);
  check(session_load(0, 4, session) == LVE_RES_OK, "session load repairs", 0, 1);
  check(run(OP_MIC_GEN, 0) == LVE_RES_OK, "row usable after the load", 0, 1);

  /* found by the scrub: the same result, one count */
  check(session_load(0, 5, session) == LVE_RES_OK, "session load row 5", 0, 1);
  lve_model_sk_flip(5, 1);
  lve_model_sk_flip(5, 3);
  lve_model_sk_settle();
  check(counts_are(2, 2, 2, 2), "scrub poisoned", 2, 0);
  put(MC_TARGET, target_word(0, 5, 0, 0));
  check(run(OP_MIC_GEN, 0) == RES_SK_UNCORR && counts_are(2, 2, 2, 2),
        "command after the scrub's poisoning", RES_SK_UNCORR, 0);

  /* rewrites before a read leave the count open */
  int ambiguous = lve_model_ecc_ambiguous();
  check(session_load(0, 6, session) == LVE_RES_OK, "session load row 6", 0, 1);
  lve_model_sk_flip(6, 20);
  lve_model_sk_flip(6, 22);
  check(session_load(0, 6, session) == LVE_RES_OK, "reload the doomed row", 0, 1);
  check(counts_are(2, 2, 2, 3), "poisoning before the reload is free", 3, 0);
  check(lve_model_ecc_ambiguous() == ambiguous, "session rows leave command results decided",
        (uint64_t)ambiguous, (uint64_t)lve_model_ecc_ambiguous());
  lve_model_sk_flip(6, 7);
  check(run(LVE_OP_ZEROIZE, 0) == LVE_RES_OK, "zeroize", 0, 1);
  check(counts_are(2, 3, 2, 3), "correction before the zeroize is free", 3, 0);
  lve_model_sk_row(6, &flips0, &flips1, &valid, &poisoned);
  check(!valid && !poisoned && flips1 == 0, "zeroize overwrote the row", 0, (uint64_t)valid);
  lve_model_sk_row(4, &flips0, &flips1, &valid, &poisoned);
  check(!valid, "zeroize cleared every row of the port", 0, (uint64_t)valid);

  /* abort restores the row's open count */
  check(session_load(1, 2, session) == LVE_RES_OK, "session load port 1", 0, 1);
  lve_model_sk_flip(128 + 2, 9);
  put(MC_TARGET, target_word(1, 2, 0, 0));
  check(run(OP_MIC_GEN, 0) == LVE_RES_OK && counts_are(3, 4, 2, 3), "read counted", 3, 0);
  lve_model_set_busy(1);
  check(put(LVE_CMD, LVE_OP_ZEROIZE) == 0, "zeroize of port 0 during the MIC", 0, 1);
  lve_model_set_busy(0);
  check(counts_are(2, 4, 2, 3), "aborted read may not have counted", 2, 0);
  lve_model_sk_settle();
  check(counts_are(3, 4, 2, 3), "scrub counts it then", 3, 0);

  /* flips in one cycle make one error state, flips at two times may make two */
  check(session_load(1, 3, session) == LVE_RES_OK, "session load port 1 ONU 3", 0, 1);
  lve_model_sk_flip(128 + 3, 30);
  lve_model_sk_flip(128 + 3, 30);
  check(lve_model_sk_row(128 + 3, &flips0, &flips1, &valid, &poisoned) == 0 &&
            counts_are(3, 4, 2, 3),
        "a bit flipped back in the same cycle", 0, 1);
  lve_model_sk_flip(128 + 3, 30);
  lve_model_sk_flip(128 + 3, 32);
  lve_model_sk_flip(128 + 3, 32);
  check(lve_model_sk_row(128 + 3, &flips0, &flips1, &valid, &poisoned) == 1 &&
            counts_are(3, 5, 2, 3),
        "a double flip undone in the same cycle", 1, 0);
  check(!lve_model_sk_last_ok(sk_last(128 + 3, 1, 1, 1)), "SK_LAST of a state that lasted no cycle",
        0, 1);
  check(lve_model_sk_last_ok(sk_last(128 + 3, 1, 0, 1)), "SK_LAST of the lasting state", 1, 0);
  put(MC_TARGET, target_word(1, 3, 0, 0));
  lve_model_sk_flip(128 + 3, 31);
  check(counts_are(3, 6, 2, 3), "a later flip may meet a repaired row", 6, 0);
  check(run(OP_MIC_GEN, 0) == LVE_RES_OK && counts_are(4, 6, 2, 3), "one flip per half read", 4, 0);

  /* flips on rows that are not valid count nothing */
  lve_model_sk_flip(100, 0);
  lve_model_sk_flip(100, 2);
  lve_model_sk_settle();
  check(counts_are(4, 6, 2, 3), "invalid row not counted", 4, 0);
  check(lve_model_sk_row(256, &flips0, &flips1, &valid, &poisoned) == -1, "row past the build", 0,
        1);
}

static void build_cases(void) {
  const uint32_t session[4] = {1, 2, 3, 4};
  int flips0, flips1, valid, poisoned;

  lve_model_set_role(0);
  lve_model_init(8);
  check(lve_model_sk_rows() == 1024, "rows default", 1024, (uint64_t)lve_model_sk_rows());
  lve_model_init(2);
  check(lve_model_sk_rows() == 256, "rows layout", 256, (uint64_t)lve_model_sk_rows());
  lve_model_init(1);
  check(lve_model_sk_rows() == 128, "rows smoke", 128, (uint64_t)lve_model_sk_rows());
  lve_model_init(4);
  check(lve_model_sk_rows() == 512, "rows 25G", 512, (uint64_t)lve_model_sk_rows());

  lve_model_init(8);
  lve_model_set_ready(1);
  check(session_load(7, 127, session) == LVE_RES_OK, "last row of the default build", 0, 1);
  lve_model_sk_row(7 * 128 + 127, &flips0, &flips1, &valid, &poisoned);
  check(valid, "row 1023", 1, (uint64_t)valid);

  lve_model_set_role(1);
  lve_model_init(1);
  lve_model_set_ready(1);
  check(lve_model_sk_rows() == 1, "rows ONU", 1, (uint64_t)lve_model_sk_rows());
  check(session_load(0, 1, session) == LVE_RES_BAD_ARGUMENT, "ONU build names ONU 0 only",
        LVE_RES_BAD_ARGUMENT, 0);
  check(session_load(0, 0, session) == LVE_RES_OK, "ONU build session load", 0, 1);
  put(MC_MSG, msg_word(0, 1, 1));
  check(run(OP_MIC_GEN, 0) == LVE_RES_OK, "ONU build MIC", 0, 1);
  lve_model_set_role(0);
}


/* SEEDING */
#define SEED(n)        (0x1B8 + 4 * (n))
#define RES_NOT_SEEDED 19
#define STATUS_SEEDED  (1u << 5)

static int seed_put(int word, uint32_t data, int prot) {
  uint32_t value;
  return lve_model_access(1, SEED(word), data, prot, &value);
}

/* SEED0 to SEED3 in order; returns the status of the SEED3 write */
static int seed_all(uint32_t base) {
  for (int word = 0; word < 3; word++)
    check(seed_put(word, base + (uint32_t)word, SECURE) == 0, "SEED write completes", 0, 1);
  return seed_put(3, base + 3u, SECURE);
}

static int seeded_now(int *may) { return lve_model_seeded(may); }

static void seeding_cases(void) {
  const uint32_t key[4] = {0x0f1e2d3c, 0x4b5a6978, 0x8796a5b4, 0xc3d2e1f0};
  const uint32_t session[4] = {0x13579bdf, 0x2468ace0, 0x0badf00d, 0xfeedface};
  uint32_t value;
  int flips0, flips1, valid, poisoned, may, read_word;

  /* unmasked: the SEED words are unmapped, nothing is refused as not seeded */
  lve_model_select(0);
  lve_model_set_role(0);
  lve_model_set_masked(0);
  lve_model_init(1);
  lve_model_set_ready(1);
  check(lve_model_read(LVE_CONFIG, &value) && !(value & 0x8000u), "CONFIG[15] unmasked", 0,
        value);
  for (int word = 0; word < 4; word++)
    for (int prot = 0; prot < 4; prot++) {
      value = 9;
      check(lve_model_access(0, SEED(word), 0, prot, &value) == 1 && value == 0,
            "unmasked SEED read", 1, (uint64_t)word);
      check(seed_put(word, 0x5555u, prot) == 1, "unmasked SEED write", 1, (uint64_t)word);
    }
  check(!seeded_now(&may) && !may, "unmasked never seeded", 0, (uint64_t)may);
  put(LVE_CMD_ENTRY, (uint32_t)entry_word(2, 0, 0, 0));
  put_key(key);
  check(run(LVE_OP_KEY_LOAD, 0) == LVE_RES_OK, "unmasked key load", 0, 1);
  check(session_load(0, 2, session) == LVE_RES_OK, "unmasked session load", 0, 1);

  /* masked, before any seed */
  lve_model_set_masked(1);
  lve_model_init(1);
  lve_model_set_ready(1);
  check(lve_model_read(LVE_CONFIG, &value) && (value & 0x8000u), "CONFIG[15] masked", 0x8000u,
        value);
  check(!seeded_now(&may) && !may, "not seeded out of reset", 0, (uint64_t)may);
  check(lve_model_access(0, LVE_STATUS, 0, SECURE, &value) == 2, "STATUS left to the testbench",
        2, 0);
  put(LVE_ECC_INJECT, inject_word(4, 5, 1, 0, 0));
  put(LVE_CMD_ENTRY, (uint32_t)entry_word(2, 0, 0, 0));
  put_key(key);
  check(run(LVE_OP_KEY_LOAD, 0) == RES_NOT_SEEDED, "key load before the seed", RES_NOT_SEEDED, 0);
  check(get(MC_RESULT) == 0, "MC_RESULT skips a key load", 0, get(MC_RESULT));
  lve_model_key_row(0, 4, &flips0, &flips1, &valid, &poisoned);
  check(!valid, "refused key load leaves the slot empty", 0, (uint64_t)valid);
  check(lve_model_ecc_inject() & LVE_ECC_INJECT_ARMED, "refused key load leaves the port armed",
        LVE_ECC_INJECT_ARMED, lve_model_ecc_inject());
  check(run(LVE_OP_KEY_LOAD, 1) == RES_NOT_SEEDED, "not seeded before bad argument (port)",
        RES_NOT_SEEDED, 0);
  put(LVE_CMD_ENTRY, (uint32_t)entry_word(2, 0, 1, 1));
  check(run(LVE_OP_ANNOUNCE, 0) == LVE_RES_EMPTY, "announce judged as unmasked", LVE_RES_EMPTY, 0);
  check(run(LVE_OP_INSERT, 0) == LVE_RES_OK, "insert before the seed", 0, 1);
  check(run(LVE_OP_READ, 0) == LVE_RES_OK, "read before the seed", 0, 1);

  check(session_load(0, 2, session) == RES_NOT_SEEDED, "session load before the seed",
        RES_NOT_SEEDED, 0);
  check(get(MC_RESULT) == (0x100u | RES_NOT_SEEDED), "MC_RESULT of a refused session load",
        0x100u | RES_NOT_SEEDED, get(MC_RESULT));
  lve_model_sk_row(2, &flips0, &flips1, &valid, &poisoned);
  check(!valid, "refused session load leaves the row empty", 0, (uint64_t)valid);
  put(MC_TARGET, target_word(0, 2, 1, 0));
  check(run(OP_SK_LOAD, 0) == RES_NOT_SEEDED, "not seeded before bad argument (keys, target)",
        RES_NOT_SEEDED, 0);
  put(MC_TARGET, target_word(0, 2, 0, 1));
  check(run(OP_DERIVE, 0) == RES_NOT_SEEDED, "derive before the seed", RES_NOT_SEEDED, 0);
  check(get(MC_RESULT) == (0x100u | RES_NOT_SEEDED), "MC_RESULT of a refused derive",
        0x100u | RES_NOT_SEEDED, get(MC_RESULT));
  put(MC_MSG, msg_word(16, 0, 0));
  check(run(OP_MIC_GEN, 0) == RES_NO_SESSION, "MIC generate judged as unmasked", RES_NO_SESSION,
        0);
  check(run(LVE_OP_ZEROIZE, 0) == LVE_RES_OK, "zeroize before the seed", 0, 1);

  /* SEED reads give zero, other PPROTs are refused and set no written bit */
  for (int word = 0; word < 4; word++)
    for (int prot = 0; prot < 4; prot++) {
      value = 9;
      check(lve_model_access(0, SEED(word), 0, prot, &value) == 0 && value == 0, "SEED reads zero",
            0, value);
      if (prot == SECURE) continue;
      check(seed_put(word, 0x1234u, prot) == 1, "SEED write PPROT refused", 1, (uint64_t)prot);
      check(!lve_model_seed_written(word), "refused SEED write sets no written bit", 0, 1);
    }

  /* a SEED3 write without SEED0 to SEED2 */
  check(seed_put(3, 1, SECURE) == 1, "SEED3 alone", 1, 0);
  check(seed_put(0, 10, SECURE) == 0 && seed_put(1, 11, SECURE) == 0, "SEED0 and SEED1", 0, 1);
  check(seed_put(3, 13, SECURE) == 1, "SEED3 without SEED2", 1, 0);
  check(lve_model_seed_written(0) && lve_model_seed_written(1) && !lve_model_seed_written(2) &&
            lve_model_seed_takes() == 0,
        "refused SEED3 changes nothing", 0, (uint64_t)lve_model_seed_takes());
  check(seed_put(2, 0x1234u, NON_SECURE) == 1, "non-secure SEED2", 1, 0);
  check(seed_put(3, 13, SECURE) == 1, "non-secure SEED2 does not count", 1, 0);
  check(seed_put(2, 12, SECURE) == 0 && seed_put(3, 13, SECURE) == 0, "SEED3 takes", 0, 1);
  check(lve_model_seed_takes() == 1 && !lve_model_seed_written(0) && !lve_model_seed_written(1) &&
            !lve_model_seed_written(2),
        "a take clears the written bits", 1, (uint64_t)lve_model_seed_takes());

  /* warming: STATUS[5] may rise, the commands are still refused */
  check(!seeded_now(&may) && may, "seeded may rise while warming", 1, (uint64_t)may);
  put(LVE_CMD_ENTRY, (uint32_t)entry_word(2, 0, 0, 0));
  put_key(key);
  check(run(LVE_OP_KEY_LOAD, 0) == RES_NOT_SEEDED, "key load while warming", RES_NOT_SEEDED, 0);
  lve_model_seed_warm();
  check(seeded_now(&may) && may, "seeded after the warm-up", 1, 0);
  check(run(LVE_OP_KEY_LOAD, 0) == LVE_RES_BAD_ARGUMENT, "refused load cleared the key registers",
        LVE_RES_BAD_ARGUMENT, 0);
  put_key(key);
  check(run(LVE_OP_KEY_LOAD, 0) == LVE_RES_OK, "key load after seeding", 0, 1);
  check(session_load(0, 2, session) == LVE_RES_OK, "session load after seeding", 0, 1);
  put(MC_TARGET, target_word(0, 2, 0, 1));
  check(run(OP_DERIVE, 0) == LVE_RES_OK, "derive after seeding", 0, 1);
  check(get(MC_RESULT) == 0x100u, "MC_RESULT of the derive", 0x100u, get(MC_RESULT));
  put(MC_TARGET, target_word(0, 2, 1, 0));
  check(run(OP_SK_LOAD, 0) == LVE_RES_BAD_ARGUMENT, "bad argument once seeded",
        LVE_RES_BAD_ARGUMENT, 0);

  /* partial seeds after a take, and a reseed: seeded stays */
  for (int missing = 0; missing < 3; missing++) {
    for (int word = 0; word < 3; word++)
      if (word != missing) seed_put(word, 0x100u + (uint32_t)word, SECURE);
    check(seed_put(3, 0x103u, SECURE) == 1, "partial seed after a take", 1, (uint64_t)missing);
    check(seeded_now(&may), "refused reseed keeps seeded", 1, 0);
    check(seed_put(missing, 0x200u, SECURE) == 0 && seed_put(3, 0x203u, SECURE) == 0,
          "the missing word completes it", 0, (uint64_t)missing);
  }
  check(lve_model_seed_takes() == 4, "takes counted", 4, (uint64_t)lve_model_seed_takes());
  check(seed_all(0x300u) == 0 && seed_all(0x400u) == 0, "reseed during a warm-up", 0, 1);
  check(seeded_now(&may) && may, "seeded through reseeds", 1, 0);
  put(LVE_CMD_ENTRY, (uint32_t)entry_word(3, 0, 0, 0));
  put_key(key);
  check(run(LVE_OP_KEY_LOAD, 0) == LVE_RES_OK, "key load during a reseed's warm-up", 0, 1);
  lve_model_seed_warm();

  /* secure writes through lve_model_write take as well */
  for (int word = 0; word < 4; word++) lve_model_write(SEED(word), word);
  check(lve_model_seed_takes() == 7, "take by model writes", 7, (uint64_t)lve_model_seed_takes());

  /* reset clears seeded, the words and the written bits */
  seed_put(0, 1, SECURE);
  seed_put(1, 1, SECURE);
  seed_put(2, 1, SECURE);
  lve_model_reset();
  lve_model_set_ready(1);
  check(!seeded_now(&may) && !may && lve_model_seed_takes() == 0 && !lve_model_seed_written(0) &&
            !lve_model_seed_written(2),
        "reset clears the seed state", 0, (uint64_t)may);
  check(seed_put(3, 1, SECURE) == 1, "SEED3 after reset finds the bits clear", 1, 0);
  lve_model_seed_warm();
  check(!seeded_now(&may), "no warm-up without a take", 0, 1);
  put(LVE_CMD_ENTRY, (uint32_t)entry_word(2, 0, 0, 0));
  put_key(key);
  check(run(LVE_OP_KEY_LOAD, 0) == RES_NOT_SEEDED, "key load after reset", RES_NOT_SEEDED, 0);
  check(lve_model_command(LVE_OP_KEY_LOAD, 0, 0, entry_word(2, 0, 0, 0), key, 0, &read_word) ==
            RES_NOT_SEEDED,
        "key load with its key given", RES_NOT_SEEDED, 0);

  /* a second instance is a build of its own */
  lve_model_select(1);
  lve_model_set_role(1);
  lve_model_init(1);
  lve_model_set_ready(1);
  check(lve_model_read(LVE_CONFIG, &value) && !(value & 0x8000u), "new instance unmasked", 0,
        value);
  lve_model_set_masked(1);
  put(MC_TARGET, target_word(0, 0, 0, 0));
  check(run(OP_DERIVE, 0) == RES_NOT_SEEDED, "ONU derive before the seed", RES_NOT_SEEDED, 0);
  check(seed_all(0x500u) == 0, "ONU seed", 0, 1);
  lve_model_seed_warm();
  check(session_load(0, 0, session) == LVE_RES_OK, "ONU session load after seeding", 0, 1);
  lve_model_select(0);
  check(lve_model_read(LVE_CONFIG, &value) && (value & 0x8000u), "instance 0 still masked",
        0x8000u, value);
  check(!seeded_now(&may), "instance 0 still not seeded", 0, 1);
  lve_model_set_masked(0);
  lve_model_select(1);
  lve_model_set_masked(0);
  lve_model_set_role(0);
  lve_model_select(0);
  lve_model_init(1);
}

static void management_cases(const char *fixture) {
  fixture_cases(fixture);
  crypto_function_cases();
  access_rule_cases();
  key_register_cases();
  message_cases();
  derive_cases();
  session_ecc_cases();
  build_cases();
  seeding_cases();
}

int main(int argc, char **argv) {
  /* FIPS-197 appendix C.1 */
  const uint32_t kat_key[4] = {0x0c0d0e0f, 0x08090a0b, 0x04050607, 0x00010203};
  const uint32_t kat_plain[4] = {0xccddeeff, 0x8899aabb, 0x44556677, 0x00112233};
  const uint32_t kat_cipher[4] = {0x70b4c55a, 0xd8cdb780, 0x6a7b0430, 0x69c4e0d8};
  uint32_t cipher[4];
  check(lve_model_aes(kat_key, kat_plain, cipher) == 0, "AES call", 0, 1);
  check_words("FIPS-197 C.1", kat_cipher, cipher);

  /* counter block layout */
  const uint32_t expected_block[4] = {0xbcdef012, 0x3456789a, 0x00000012, 0x80000000};
  uint32_t block[4];
  lve_model_counter_block(1, 0x123456789abcull, 0xdef012, block);
  check_words("counter block US", expected_block, block);
  lve_model_counter_block(0, 0x123456789abcull, 0xdef012, block);
  check(block[3] == 0, "counter block DS bit 127", 0, block[3]);

  /* H3 rows */
  check(lve_model_h3(0, 0x0001) == 0x3a, "H3 way 0 bit 0", 0x3a, lve_model_h3(0, 1));
  check(lve_model_h3(3, 0x8001) == (0x94 ^ 0x79), "H3 way 3 bits 0 and 15", 0x94 ^ 0x79,
        lve_model_h3(3, 0x8001));
  check(lve_model_h3(1, 0) == 0, "H3 of zero", 0, lve_model_h3(1, 0));

  /* classifier placement */
  lve_model_init(1);
  lve_model_set_ready(1);
  int read_word = 0;
  uint32_t key_a[4] = {0x11111111, 0x22222222, 0x33333333, 0x44444444};
  int first = 0x0100;
  int second = -1;
  for (int candidate = 0x0101; candidate < 0x10000 && second < 0; candidate++)
    if (lve_model_h3(0, candidate) == lve_model_h3(0, first)) second = candidate;
  int third = -1;
  for (int candidate = second + 1; candidate < 0x10000 && third < 0; candidate++)
    if (lve_model_h3(0, candidate) == lve_model_h3(0, first) &&
        lve_model_h3(1, candidate) == lve_model_h3(1, second))
      third = candidate;
  check(lve_model_command(LVE_OP_INSERT, 0, first, 0x200, key_a, 0, &read_word) == LVE_RES_OK,
        "insert first", 0, 1);
  check(lve_model_command(LVE_OP_INSERT, 0, first, 0x200, key_a, 0, &read_word) ==
            LVE_RES_DUPLICATE,
        "insert duplicate", LVE_RES_DUPLICATE, 0);
  lve_model_command(LVE_OP_INSERT, 0, second, 0x200, key_a, 0, &read_word);
  lve_model_command(LVE_OP_READ, 0, second, 0, key_a, 0, &read_word);
  check(((read_word >> 16) & 3) == 1, "least-loaded way", 1, (read_word >> 16) & 3);
  if (third >= 0) {
    lve_model_command(LVE_OP_INSERT, 0, third, 0x200, key_a, 0, &read_word);
    lve_model_command(LVE_OP_READ, 0, third, 0, key_a, 0, &read_word);
    check(((read_word >> 16) & 3) == 2, "tie goes to the lowest way", 2, (read_word >> 16) & 3);
  }
  check(lve_model_command(LVE_OP_READ, 0, 0x7777, 0, key_a, 0, &read_word) == LVE_RES_MISSING,
        "read missing", LVE_RES_MISSING, 0);
  check(lve_model_command(12, 0, 0, 0, key_a, 0, &read_word) == LVE_RES_BAD_ARGUMENT,
        "unknown opcode", LVE_RES_BAD_ARGUMENT, 0);
  check(lve_model_command(LVE_OP_READ, 1, first, 0, key_a, 0, &read_word) == LVE_RES_BAD_ARGUMENT,
        "port above CONFIG.ports", LVE_RES_BAD_ARGUMENT, 0);

  /* high-water index past 2^15, with no roll-over to the next frame */
  uint64_t out = 0;
  int flags;
  check(lve_model_command(LVE_OP_KEY_LOAD, 0, 0, 0x000, key_a, 0, &read_word) == LVE_RES_OK,
        "key load A", 0, 1);
  mark(0, 0, 5);
  mark(0, 0, 6);
  flags = fragment8(0, 0, first, 262136, 6, 0, &out);
  check(flags_class(flags) == LVE_CLASS_NONE && (flags & LVE_BEAT_CRYPT), "block index 32767",
        LVE_CLASS_NONE, (uint64_t)flags);
  mark(0, 0, 5);
  mark(0, 0, 6);
  flags = fragment8(0, 0, first, 0, 6, 0, &out);
  check(flags_class(flags) == LVE_CLASS_REUSE, "replay below index 32768", LVE_CLASS_REUSE,
        flags_class(flags));
  flags = fragment8(0, 0, first, 262144, 6, 0, &out);
  check(flags_class(flags) == LVE_CLASS_NONE, "index 32768 in the same frame", 0,
        flags_class(flags));
  mark(0, 0, 7);
  flags = fragment8(0, 0, first, 0, 7, 0, &out);
  check(flags_class(flags) == LVE_CLASS_NONE, "next frame from index 0", 0, flags_class(flags));

  /* keystream of that fragment */
  uint32_t counter[4], stream[4];
  uint64_t expected_out;
  mark(0, 0, 8);
  flags = fragment8(0, 0, first, 16, 8, 0x0123456789abcdefull, &out);
  lve_model_counter_block(0, 8, 2, counter);
  lve_model_aes(key_a, counter, stream);
  expected_out = 0x0123456789abcdefull;
  for (int lane = 0; lane < 8; lane++) {
    int bit = 127 - 8 * lane;
    expected_out ^= (uint64_t)((stream[bit / 32] >> (bit % 32 - 7)) & 0xFF) << (8 * lane);
  }
  check(out == expected_out, "keystream lanes", expected_out, out);

  /* announcement order */
  check(lve_model_command(LVE_OP_ANNOUNCE, 0, 0, 0x1000, key_a, 8, &read_word) == LVE_RES_PAST,
        "announce past", LVE_RES_PAST, 0);
  check(lve_model_command(LVE_OP_ANNOUNCE, 0, 0, 0x1000, key_a, 20, &read_word) == LVE_RES_EMPTY,
        "announce empty", LVE_RES_EMPTY, 0);
  check(lve_model_command(LVE_OP_ANNOUNCE, 0, 0, 0x0000, key_a, 20, &read_word) ==
            LVE_RES_ACTIVE,
        "announce active", LVE_RES_ACTIVE, 0);
  check(lve_model_command(LVE_OP_KEY_LOAD, 0, 0, 0x0000, key_a, 0, &read_word) == LVE_RES_IN_USE,
        "key load in use", LVE_RES_IN_USE, 0);

  /* length rule: TLAST early on a two-beat fragment */
  {
    uint64_t user;
    int keep, last;
    mark(0, 0, 9);
    flags = beat64(0, 0, 0, 0xFF, 1, desc(first, 16, 0, 9), &out, &keep, &last, &user);
    check(flags_class(flags) == LVE_CLASS_LENGTH && last && (user & ERR),
          "TLAST early", LVE_CLASS_LENGTH, flags_class(flags));
  }

  /* missing TLAST on a frame-error fragment: the overrun goes to class length */
  {
    uint64_t user, frags_before, bytes_before, frags, bytes, length_before, length_bytes;
    int keep, last;
    lve_model_counter(0, 0, LVE_CLASS_FRAME, &frags_before, &bytes_before);
    lve_model_counter(0, 0, LVE_CLASS_LENGTH, &frags, &length_before);
    mark(0, 0, 10);
    beat64(0, 0, 0, 0xFF, 0, desc(first, 16, 0, 3), &out, &keep, &last, &user);
    beat64(0, 0, 0, 0xFF, 0, 0, &out, &keep, &last, &user);
    beat64(0, 0, 0, 0xFF, 0, 0, &out, &keep, &last, &user);
    flags = beat64(0, 0, 0, 0x07, 1, 0, &out, &keep, &last, &user);
    lve_model_counter(0, 0, LVE_CLASS_FRAME, &frags, &bytes);
    check(flags_class(flags) == LVE_CLASS_FRAME && frags == frags_before + 1 &&
              bytes == bytes_before + 16,
          "frame error keeps its own bytes", bytes_before + 16, bytes);
    lve_model_counter(0, 0, LVE_CLASS_LENGTH, &frags, &length_bytes);
    check(length_bytes == length_before + 11, "overrun bytes under length", length_before + 11,
          length_bytes);
  }

  /* a skip candidate is confirmed only by a fragment that passes checks 1 and 2 */
  {
    uint64_t user, count;
    int keep, last;
    mark(0, 1, 100);
    mark(0, 1, 101);
    mark(0, 1, 103);
    flags = beat64(0, 1, 0, 0xFF, 1, desc(first, 8, 0, 103) | HDR_ERR, &out, &keep,
                           &last, &user);
    check(lve_model_confirmed(0, 1, &count) && count == 101, "header error confirms no skip", 101,
          count);
    flags = beat64(0, 1, 0, 0xFF, 1, desc(first, 8, 3, 103), &out, &keep, &last, &user);
    check(lve_model_confirmed(0, 1, &count) && count == 101, "descriptor error confirms no skip",
          101, count);
    flags = beat64(0, 1, 0, 0xFF, 1, desc(first, 8, 8, 103), &out, &keep, &last, &user);
    check(lve_model_confirmed(0, 1, &count) && count == 103, "good fragment confirms the skip",
          103, count);
  }

  /* partial TKEEP before the last beat: later beats dropped at intake, counted as length */
  {
    uint64_t user, frags, bytes, length_frags, length_bytes, port_frags, port_bytes, none_bytes;
    int keep, last;
    lve_model_counter(0, 0, LVE_CLASS_LENGTH, &length_frags, &length_bytes);
    lve_model_counter(0, 0, LVE_CLASS_PORT_ID, &port_frags, &port_bytes);
    mark(0, 0, 11);
    beat64(0, 0, 0, 0xFF, 0, desc(0x7777, 32, 0, 11), &out, &keep, &last, &user);
    flags = beat64(0, 0, 0, 0x0F, 0, 0, &out, &keep, &last, &user);
    check((flags & LVE_BEAT_DROPPED) && !(flags & LVE_BEAT_INTAKE), "dropped faulty beat queued",
          LVE_BEAT_DROPPED, (uint64_t)flags);
    flags = beat64(0, 0, 0, 0xFF, 0, 0, &out, &keep, &last, &user);
    check((flags & LVE_BEAT_INTAKE) != 0, "beat after partial TKEEP at intake", LVE_BEAT_INTAKE,
          (uint64_t)flags);
    flags = beat64(0, 0, 0, 0xFF, 1, 0, &out, &keep, &last, &user);
    check(flags_class(flags) == LVE_CLASS_PORT_ID, "dropped fragment keeps its class",
          LVE_CLASS_PORT_ID, flags_class(flags));
    lve_model_counter(0, 0, LVE_CLASS_PORT_ID, &frags, &bytes);
    check(frags == port_frags + 1 && bytes == port_bytes + 12, "port ID bytes up to the fault",
          port_bytes + 12, bytes);
    lve_model_counter(0, 0, LVE_CLASS_LENGTH, &frags, &bytes);
    check(frags == length_frags && bytes == length_bytes + 16, "intake bytes under length",
          length_bytes + 16, bytes);

    lve_model_counter(0, 0, LVE_CLASS_LENGTH, &length_frags, &length_bytes);
    lve_model_counter(0, 0, LVE_CLASS_NONE, &frags, &none_bytes);
    beat64(0, 0, 0, 0xFF, 0, desc(first, 32, 32, 11), &out, &keep, &last, &user);
    flags = beat64(0, 0, 0, 0x0F, 0, 0, &out, &keep, &last, &user);
    check((flags & LVE_BEAT_FRAGMENT_END) && flags_class(flags) == LVE_CLASS_LENGTH && last &&
              ((user >> ERROR_SHIFT) & 0x1F) == (0x10 | LVE_CLASS_LENGTH),
          "partial TKEEP ends the fragment", LVE_CLASS_LENGTH, flags_class(flags));
    flags = beat64(0, 0, 0, 0xFF, 0, 0, &out, &keep, &last, &user);
    check((flags & LVE_BEAT_INTAKE) && !(flags & LVE_BEAT_EMIT), "cut fragment beat at intake",
          LVE_BEAT_INTAKE, (uint64_t)flags);
    beat64(0, 0, 0, 0xFF, 1, 0, &out, &keep, &last, &user);
    lve_model_counter(0, 0, LVE_CLASS_LENGTH, &frags, &bytes);
    check(frags == length_frags + 1 && bytes == length_bytes + 16, "cut fragment under length",
          length_bytes + 16, bytes);
    lve_model_counter(0, 0, LVE_CLASS_NONE, &frags, &bytes);
    check(bytes == none_bytes + 12, "bytes sent up to the fault", none_bytes + 12, bytes);
  }

  ecc_cases();
  onu_cases();
  wide_beat_cases();
  long_frame_cases(16, 0);
  long_frame_cases(8, 1);
  cleared_mark_cases();
  field_map_cases();
  register_cases();
  management_cases(argc > 1 ? argv[1] : NULL);

  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0 || passed == 0;
}
