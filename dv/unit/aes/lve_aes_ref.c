#include <openssl/evp.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

/* A 128-bit DPI vector arrives as four 32-bit words, word 0 holding bits [31:0]. Byte 0 of
 * the AES block is bits [127:120], the top byte of word 3. */
static void words_to_bytes(const uint32_t *words, unsigned char *bytes) {
  for (int index = 0; index < 16; index++) {
    int bit = 127 - 8 * index;
    bytes[index] = (unsigned char)(words[bit / 32] >> (bit % 32 - 7));
  }
}

static void bytes_to_words(const unsigned char *bytes, uint32_t *words) {
  memset(words, 0, 4 * sizeof(uint32_t));
  for (int index = 0; index < 16; index++) {
    int bit = 127 - 8 * index;
    words[bit / 32] |= (uint32_t)bytes[index] << (bit % 32 - 7);
  }
}

int lve_aes_ref_encrypt(const uint32_t *key, const uint32_t *block, uint32_t *cipher) {
  static EVP_CIPHER_CTX *context;
  unsigned char key_bytes[16];
  unsigned char block_bytes[16];
  unsigned char cipher_bytes[32];
  int length = 0;

  if (context == NULL) {
    context = EVP_CIPHER_CTX_new();
    if (context == NULL) return 1;
  }

  words_to_bytes(key, key_bytes);
  words_to_bytes(block, block_bytes);

  if (EVP_EncryptInit_ex(context, EVP_aes_128_ecb(), NULL, key_bytes, NULL) != 1) return 1;
  if (EVP_CIPHER_CTX_set_padding(context, 0) != 1) return 1;
  if (EVP_EncryptUpdate(context, cipher_bytes, &length, block_bytes, 16) != 1) return 1;
  if (length != 16) return 1;

  bytes_to_words(cipher_bytes, cipher);
  return 0;
}

#ifdef __cplusplus
}
#endif
