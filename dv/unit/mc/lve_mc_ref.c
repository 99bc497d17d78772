#include <stdint.h>
#include <string.h>

#include "lve_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* A 128-bit DPI vector arrives as four words with bits [31:0] in word 0. The model takes words
 * in register order, byte 0 in [31:24] of word 0, so the word order is reversed here. */
static uint8_t message[2048];

static void vector_to_register(const uint32_t *vector, uint32_t *words) {
  for (int word = 0; word < 4; word++) words[word] = vector[3 - word];
}

static void register_to_vector(const uint32_t *words, uint32_t *vector) {
  for (int word = 0; word < 4; word++) vector[word] = words[3 - word];
}

static void vector_to_bytes(const uint32_t *vector, uint8_t *bytes) {
  for (int index = 0; index < 16; index++) {
    int bit = 127 - 8 * index;
    bytes[index] = (uint8_t)(vector[bit / 32] >> (bit % 32 - 7));
  }
}

static void bytes_to_vector(const uint8_t *bytes, uint32_t *vector) {
  memset(vector, 0, 16);
  for (int index = 0; index < 16; index++) {
    int bit = 127 - 8 * index;
    vector[bit / 32] |= (uint32_t)bytes[index] << (bit % 32 - 7);
  }
}

void mc_ref_message_byte(int index, int value) {
  if (index >= 0 && index < (int)sizeof message) message[index] = (uint8_t)value;
}

int mc_ref_cmac(const uint32_t *key, int length, uint32_t *tag) {
  uint8_t key_bytes[16];
  uint8_t tag_bytes[16];

  if (length < 0 || length > (int)sizeof message) return 1;
  vector_to_bytes(key, key_bytes);
  if (lve_model_cmac(key_bytes, message, length, tag_bytes) != 0) return 1;
  bytes_to_vector(tag_bytes, tag);
  return 0;
}

/* Block bytes 1 to 15 in [119:0], byte 0 (the label's place) in [127:120] */
void mc_ref_derive(const uint32_t *session, const uint32_t *block, uint32_t *key) {
  uint32_t session_words[4];
  uint32_t context_words[4];
  uint32_t key_words[4];

  vector_to_register(session, session_words);
  vector_to_register(block, context_words);
  lve_model_derive_key(session_words, context_words, key_words);
  register_to_vector(key_words, key);
}

void mc_ref_mic_key(const uint32_t *session, uint32_t *key) {
  uint32_t session_words[4];
  uint32_t key_words[4];

  vector_to_register(session, session_words);
  lve_model_mic_key(session_words, key_words);
  register_to_vector(key_words, key);
}

/* All eight MIC bytes, byte 0 in [63:56] */
int mc_ref_mic(const uint32_t *session, int dir, int length, uint32_t *mic) {
  uint32_t session_words[4];
  uint32_t value[2] = {0, 0};

  if (length < 0 || length > (int)sizeof message) return 1;
  vector_to_register(session, session_words);
  lve_model_mic_value(session_words, dir, length, message, value);
  mic[1] = value[0];
  mic[0] = value[1];
  return 0;
}

/* The same keys and MIC composed from the specification's formulas on the model's CMAC, to
 * check the model's own composition. */
int mc_ref_spec_derive(const uint32_t *session, const uint32_t *block, uint32_t *key) {
  uint8_t session_bytes[16];
  uint8_t block_bytes[16];
  uint8_t key_bytes[16];

  vector_to_bytes(session, session_bytes);
  vector_to_bytes(block, block_bytes);
  block_bytes[0] = 0x01;
  if (lve_model_cmac(session_bytes, block_bytes, 16, key_bytes) != 0) return 1;
  bytes_to_vector(key_bytes, key);
  return 0;
}

int mc_ref_spec_mic(const uint32_t *session, int dir, int length, uint32_t *mic) {
  static uint8_t header_message[16 + sizeof message];
  uint8_t session_bytes[16];
  uint8_t label[16];
  uint8_t integrity_key[16];
  uint8_t tag[16];

  if (length < 0 || length > (int)sizeof message) return 1;
  vector_to_bytes(session, session_bytes);
  memset(label, 0, sizeof label);
  label[0] = 0x02;
  if (lve_model_cmac(session_bytes, label, 16, integrity_key) != 0) return 1;

  memset(header_message, 0, 16);
  header_message[0] = (uint8_t)(dir & 1);
  header_message[1] = (uint8_t)(length >> 8);
  header_message[2] = (uint8_t)length;
  memcpy(header_message + 16, message, (size_t)length);
  if (lve_model_cmac(integrity_key, header_message, 16 + length, tag) != 0) return 1;

  mic[1] = (uint32_t)tag[0] << 24 | (uint32_t)tag[1] << 16 | (uint32_t)tag[2] << 8 | tag[3];
  mic[0] = (uint32_t)tag[4] << 24 | (uint32_t)tag[5] << 16 | (uint32_t)tag[6] << 8 | tag[7];
  return 0;
}

#ifdef __cplusplus
}
#endif
