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

/* DESCRIPTORS */
static uint64_t desc(int port_id, int length, int offset, int fcnt_low) {
  return (uint64_t)port_id | ((uint64_t)length << 16) | ((uint64_t)offset << 30) |
         ((uint64_t)(fcnt_low & 0xF) << 52);
}

static void mark(int port, int dir, uint64_t fcnt) {
  uint64_t data, user;
  int keep, last;
  lve_model_beat(port, dir, 0, 0, 1, fcnt, &data, &keep, &last, &user);
}

/* One-beat fragment; returns the class flags of its last beat. */
static int fragment8(int port, int dir, int port_id, int offset, uint64_t fcnt, uint64_t payload,
                     uint64_t *out) {
  uint64_t user;
  int keep, last;
  int flags = lve_model_beat(port, dir, payload, 0xFF, 1, desc(port_id, 8, offset, (int)fcnt),
                             out, &keep, &last, &user);
  return flags;
}

static int flags_class(int flags) { return (flags & LVE_BEAT_CLASS_MASK) >> LVE_BEAT_CLASS_SHIFT; }

int main(void) {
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
  check(lve_model_command(9, 0, 0, 0, key_a, 0, &read_word) == LVE_RES_BAD_ARGUMENT,
        "unknown opcode", LVE_RES_BAD_ARGUMENT, 0);
  check(lve_model_command(LVE_OP_READ, 1, first, 0, key_a, 0, &read_word) == LVE_RES_BAD_ARGUMENT,
        "port above CONFIG.ports", LVE_RES_BAD_ARGUMENT, 0);

  /* high-water carry at the end of a maximum frame */
  uint64_t out = 0;
  int flags;
  check(lve_model_command(LVE_OP_KEY_LOAD, 0, 0, 0x000, key_a, 0, &read_word) == LVE_RES_OK,
        "key load A", 0, 1);
  mark(0, 0, 5);
  mark(0, 0, 6);
  flags = fragment8(0, 0, first, 262136, 6, 0, &out);
  check(flags_class(flags) == LVE_CLASS_NONE && (flags & LVE_BEAT_CRYPT), "last block of frame",
        LVE_CLASS_NONE, (uint64_t)flags);
  mark(0, 0, 5);
  mark(0, 0, 6);
  flags = fragment8(0, 0, first, 0, 6, 0, &out);
  check(flags_class(flags) == LVE_CLASS_REUSE, "replay after carry", LVE_CLASS_REUSE,
        flags_class(flags));
  mark(0, 0, 7);
  flags = fragment8(0, 0, first, 0, 7, 0, &out);
  check(flags_class(flags) == LVE_CLASS_NONE, "next frame after carry", 0, flags_class(flags));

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
    flags = lve_model_beat(0, 0, 0, 0xFF, 1, desc(first, 16, 0, 9), &out, &keep, &last, &user);
    check(flags_class(flags) == LVE_CLASS_LENGTH && last && ((user >> 60) & 1),
          "TLAST early", LVE_CLASS_LENGTH, flags_class(flags));
  }

  /* missing TLAST on a frame-error fragment: the overrun goes to class length */
  {
    uint64_t user, frags_before, bytes_before, frags, bytes, length_before, length_bytes;
    int keep, last;
    lve_model_counter(0, 0, LVE_CLASS_FRAME, &frags_before, &bytes_before);
    lve_model_counter(0, 0, LVE_CLASS_LENGTH, &frags, &length_before);
    mark(0, 0, 10);
    lve_model_beat(0, 0, 0, 0xFF, 0, desc(first, 16, 0, 3), &out, &keep, &last, &user);
    lve_model_beat(0, 0, 0, 0xFF, 0, 0, &out, &keep, &last, &user);
    lve_model_beat(0, 0, 0, 0xFF, 0, 0, &out, &keep, &last, &user);
    flags = lve_model_beat(0, 0, 0, 0x07, 1, 0, &out, &keep, &last, &user);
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
    flags = lve_model_beat(0, 1, 0, 0xFF, 1, desc(first, 8, 0, 103) | (1ull << 51), &out, &keep,
                           &last, &user);
    check(lve_model_confirmed(0, 1, &count) && count == 101, "header error confirms no skip", 101,
          count);
    flags = lve_model_beat(0, 1, 0, 0xFF, 1, desc(first, 8, 3, 103), &out, &keep, &last, &user);
    check(lve_model_confirmed(0, 1, &count) && count == 101, "descriptor error confirms no skip",
          101, count);
    flags = lve_model_beat(0, 1, 0, 0xFF, 1, desc(first, 8, 8, 103), &out, &keep, &last, &user);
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
    lve_model_beat(0, 0, 0, 0xFF, 0, desc(0x7777, 32, 0, 11), &out, &keep, &last, &user);
    flags = lve_model_beat(0, 0, 0, 0x0F, 0, 0, &out, &keep, &last, &user);
    check((flags & LVE_BEAT_DROPPED) && !(flags & LVE_BEAT_INTAKE), "dropped faulty beat queued",
          LVE_BEAT_DROPPED, (uint64_t)flags);
    flags = lve_model_beat(0, 0, 0, 0xFF, 0, 0, &out, &keep, &last, &user);
    check((flags & LVE_BEAT_INTAKE) != 0, "beat after partial TKEEP at intake", LVE_BEAT_INTAKE,
          (uint64_t)flags);
    flags = lve_model_beat(0, 0, 0, 0xFF, 1, 0, &out, &keep, &last, &user);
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
    lve_model_beat(0, 0, 0, 0xFF, 0, desc(first, 32, 32, 11), &out, &keep, &last, &user);
    flags = lve_model_beat(0, 0, 0, 0x0F, 0, 0, &out, &keep, &last, &user);
    check((flags & LVE_BEAT_FRAGMENT_END) && flags_class(flags) == LVE_CLASS_LENGTH && last &&
              ((user >> 56) & 0x1F) == (0x10 | LVE_CLASS_LENGTH),
          "partial TKEEP ends the fragment", LVE_CLASS_LENGTH, flags_class(flags));
    flags = lve_model_beat(0, 0, 0, 0xFF, 0, 0, &out, &keep, &last, &user);
    check((flags & LVE_BEAT_INTAKE) && !(flags & LVE_BEAT_EMIT), "cut fragment beat at intake",
          LVE_BEAT_INTAKE, (uint64_t)flags);
    lve_model_beat(0, 0, 0, 0xFF, 1, 0, &out, &keep, &last, &user);
    lve_model_counter(0, 0, LVE_CLASS_LENGTH, &frags, &bytes);
    check(frags == length_frags + 1 && bytes == length_bytes + 16, "cut fragment under length",
          length_bytes + 16, bytes);
    lve_model_counter(0, 0, LVE_CLASS_NONE, &frags, &bytes);
    check(bytes == none_bytes + 12, "bytes sent up to the fault", none_bytes + 12, bytes);
  }

  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0 || passed == 0;
}
