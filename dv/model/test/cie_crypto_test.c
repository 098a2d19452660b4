/* Caen-IME model cryptography known-answer tests */

#include <stdio.h>
#include <string.h>

#include "cie_crypto.h"

static int passed;
static int failed;

static void expect(const char *name, int condition)
{
  if (condition) {
    passed++;
    printf("PASS %s\n", name);
  } else {
    failed++;
    printf("FAIL %s\n", name);
  }
}

static size_t from_hex(const char *text, uint8_t *out)
{
  size_t count = 0;

  while (text[0] && text[1]) {
    unsigned value;

    sscanf(text, "%2x", &value);
    out[count++] = (uint8_t)value;
    text += 2;
  }
  return count;
}

/* FIPS 197, Appendix C.3 (AES-256) */
static void test_aes256(void)
{
  uint8_t key[32];
  uint8_t plain[16];
  uint8_t cipher[16];
  uint8_t out[16];

  from_hex("000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f", key);
  from_hex("00112233445566778899aabbccddeeff", plain);
  from_hex("8ea2b7ca516745bfeafc49904b496089", cipher);
  expect("FIPS 197 C.3 encrypt",
         cie_aes256_encrypt_block(key, plain, out) == 0 && memcmp(out, cipher, 16) == 0);
  expect("FIPS 197 C.3 decrypt",
         cie_aes256_decrypt_block(key, cipher, out) == 0 && memcmp(out, plain, 16) == 0);
}

/* IEEE Std 1619-2007, Annex B, XTS-AES-256 vector 10 (data unit sequence number 0xff) */
static const char *const ieee1619_vector10_cipher =
  "1c3b3a102f770386e4836c99e370cf9bea00803f5e482357a4ae12d414a3e63b"
  "5d31e276f8fe4a8d66b317f9ac683f44680a86ac35adfc3345befecb4bb188fd"
  "5776926c49a3095eb108fd1098baec70aaa66999a72a82f27d848b21d4a741b0"
  "c5cd4d5fff9dac89aeba122961d03a757123e9870f8acf1000020887891429ca"
  "2a3e7a7d7df7b10355165c8b9a6d0a7de8b062c4500dc4cd120c0f7418dae3d0"
  "b5781c34803fa75421c790dfe1de1834f280d7667b327f6c8cd7557e12ac3a0f"
  "93ec05c52e0493ef31a12d3d9260f79a289d6a379bc70c50841473d1a8cc81ec"
  "583e9645e07b8d9670655ba5bbcfecc6dc3966380ad8fecb17b6ba02469a020a"
  "84e18e8f84252070c13e9f1f289be54fbc481457778f616015e1327a02b140f1"
  "505eb309326d68378f8374595c849d84f4c333ec4423885143cb47bd71c5edae"
  "9be69a2ffeceb1bec9de244fbe15992b11b77c040f12bd8f6a975a44a0f90c29"
  "a9abc3d4d893927284c58754cce294529f8614dcd2aba991925fedc4ae74ffac"
  "6e333b93eb4aff0479da9a410e4450e0dd7ae4c6e2910900575da401fc07059f"
  "645e8b7e9bfdef33943054ff84011493c27b3429eaedb4ed5376441a77ed4385"
  "1ad77f16f541dfd269d50d6a5f14fb0aab1cbb4c1550be97f7ab4066193c4caa"
  "773dad38014bd2092fa755c824bb5e54c4f36ffda9fcea70b9c6e693e148c151";

static void test_xts(void)
{
  uint8_t key1[32];
  uint8_t key2[32];
  uint8_t tweak[16];
  uint8_t plain[512];
  uint8_t cipher[512];
  uint8_t out[512];
  unsigned i;

  from_hex("2718281828459045235360287471352662497757247093699959574966967627", key1);
  from_hex("3141592653589793238462643383279502884197169399375105820974944592", key2);
  from_hex(ieee1619_vector10_cipher, cipher);
  for (i = 0; i < 512; i++) {
    plain[i] = (uint8_t)i;
  }
  cie_xts_line_tweak(0xff, tweak);

  expect("IEEE 1619 vector 10 encrypt",
         cie_xts(1, key1, key2, tweak, plain, 512, out) == 0 && memcmp(out, cipher, 512) == 0);
  expect("IEEE 1619 vector 10 decrypt",
         cie_xts(0, key1, key2, tweak, cipher, 512, out) == 0 && memcmp(out, plain, 512) == 0);

  /* a 64-byte data unit gives the first four blocks of the 512-byte one */
  expect("IEEE 1619 vector 10 as one line",
         cie_xts_line(1, key1, key2, 0xff, plain, out) == 0 && memcmp(out, cipher, 64) == 0);
  expect("XTS line round trip",
         cie_xts_line(0, key1, key2, 0xff, cipher, out) == 0 && memcmp(out, plain, 64) == 0);
}

/* GCM multiply in GF(2^128), bit by bit as in NIST SP 800-38D, Algorithm 1 */
static void gf_multiply(const uint8_t x[16], const uint8_t y[16], uint8_t out[16])
{
  uint8_t z[16];
  uint8_t v[16];
  int bit;
  int i;

  memset(z, 0, 16);
  memcpy(v, y, 16);
  for (bit = 0; bit < 128; bit++) {
    int carry;

    if ((x[bit / 8] >> (7 - bit % 8)) & 1) {
      for (i = 0; i < 16; i++) {
        z[i] ^= v[i];
      }
    }
    carry = v[15] & 1;
    for (i = 15; i > 0; i--) {
      v[i] = (uint8_t)((v[i] >> 1) | (v[i - 1] << 7));
    }
    v[0] >>= 1;
    if (carry) {
      v[0] ^= 0xe1;
    }
  }
  memcpy(out, z, 16);
}

static void ghash_absorb(const uint8_t h[16], uint8_t y[16], const uint8_t *data, size_t length)
{
  size_t offset;
  size_t i;

  for (offset = 0; offset < length; offset += 16) {
    for (i = 0; i < 16 && offset + i < length; i++) {
      y[i] ^= data[offset + i];
    }
    gf_multiply(y, h, y);
  }
}

/* GCM tag computed from AES blocks and the bitwise GHASH, independent of EVP GCM */
static void reference_tag(const uint8_t key[32], const uint8_t iv[12], const uint8_t *aad,
                          size_t aad_length, const uint8_t *cipher, size_t cipher_length,
                          uint8_t tag[16])
{
  uint8_t zero[16];
  uint8_t h[16];
  uint8_t j0[16];
  uint8_t y[16];
  uint8_t lengths[16];
  int i;

  memset(zero, 0, 16);
  cie_aes256_encrypt_block(key, zero, h);
  memset(y, 0, 16);
  ghash_absorb(h, y, aad, aad_length);
  ghash_absorb(h, y, cipher, cipher_length);
  for (i = 0; i < 8; i++) {
    lengths[i] = (uint8_t)((uint64_t)aad_length * 8 >> (56 - 8 * i));
    lengths[8 + i] = (uint8_t)((uint64_t)cipher_length * 8 >> (56 - 8 * i));
  }
  ghash_absorb(h, y, lengths, 16);
  memcpy(j0, iv, 12);
  j0[12] = 0;
  j0[13] = 0;
  j0[14] = 0;
  j0[15] = 1;
  cie_aes256_encrypt_block(key, j0, tag);
  for (i = 0; i < 16; i++) {
    tag[i] ^= y[i];
  }
}

/* The Galois/Counter Mode of Operation (GCM), McGrew and Viega, Test Case 16 */
static void test_gcm(void)
{
  uint8_t key[32];
  uint8_t iv[12];
  uint8_t plain[64];
  uint8_t cipher[64];
  uint8_t aad[20];
  uint8_t tag[16];
  uint8_t keystream[64];
  uint8_t out[16];
  int match = 1;
  int i;

  from_hex("feffe9928665731c6d6a8f9467308308feffe9928665731c6d6a8f9467308308", key);
  from_hex("cafebabefacedbaddecaf888", iv);
  from_hex("d9313225f88406e5a55909c5aff5269a86a7a9531534f7da2e4c303d8a318a72"
           "1c3c0c95956809532fcf0e2449a6b525b16aedf5aa0de657ba637b39",
           plain);
  from_hex("522dc1f099567d07f47f37a32a84427d643a8cdcbfe5c0c97598a2bd2555d1aa"
           "8cb08e48590dbb3da7b08b1056828838c5f61e6393ba7a0abcc9f662",
           cipher);
  from_hex("feedfacedeadbeeffeedfacedeadbeefabaddad2", aad);
  from_hex("76fc6ece0f4e1768cddf8853bb2d551b", tag);

  cie_ctr_keystream(key, iv, keystream);
  for (i = 0; i < 60; i++) {
    match &= (plain[i] ^ keystream[i]) == cipher[i];
  }
  expect("GCM test case 16 keystream", match);

  reference_tag(key, iv, aad, 20, cipher, 60, out);
  expect("GCM test case 16 tag from the bitwise GHASH", memcmp(out, tag, 16) == 0);
}

/* line and metadata tags against the bitwise construction */
static void test_line_tags(void)
{
  uint8_t key[32];
  uint8_t iv[12];
  uint8_t line[64];
  uint8_t tag[8];
  uint8_t meta[7];
  uint8_t reference[16];
  int i;

  for (i = 0; i < 32; i++) {
    key[i] = (uint8_t)(0xc0 + i);
  }
  for (i = 0; i < 64; i++) {
    line[i] = (uint8_t)(i * 37 + 11);
  }

  cie_iv_data_line(5, 1, iv);
  cie_data_tag(key, iv, line, tag);
  reference_tag(key, iv, line, 64, NULL, 0, reference);
  expect("data line tag is the truncated GCM tag over empty plaintext", memcmp(tag, reference, 8) == 0);

  cie_iv_counter_block(300, iv);
  cie_meta_tag(key, iv, line, meta);
  reference_tag(key, iv, line, 64, NULL, 0, reference);
  expect("counter block tag is the 7-byte GCM tag", memcmp(meta, reference, 7) == 0);

  cie_iv_tree_node(0x1234, iv);
  expect("tree node IV", iv[0] == 0x03 && iv[1] == 0x34 && iv[2] == 0);
  cie_iv_data_line(63, 127, iv);
  expect("data line IV", iv[0] == 0x01 && iv[1] == 63 && iv[2] == 127 && iv[11] == 0);
}

static void test_nonce_set(void)
{
  uint8_t key[32];
  uint8_t nonce[16];
  int repeats = 0;
  unsigned i;

  memset(key, 0x11, sizeof key);
  memset(nonce, 0, sizeof nonce);
  for (i = 0; i < 20000; i++) {
    nonce[0] = (uint8_t)i;
    nonce[1] = (uint8_t)(i >> 8);
    repeats += cie_nonce_set_add(key, nonce);
  }
  expect("nonce set takes 20000 distinct pairs", repeats == 0 && cie_nonce_set_size() >= 20000);

  nonce[0] = 7;
  nonce[1] = 0;
  expect("nonce set flags a repeated pair", cie_nonce_set_add(key, nonce) == 1);
  key[31] ^= 1;
  expect("nonce set keeps pairs of another key apart", cie_nonce_set_add(key, nonce) == 0);
}

int main(void)
{
  printf("cryptography known answers\n");
  test_aes256();
  test_xts();
  test_gcm();
  test_line_tags();
  test_nonce_set();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
