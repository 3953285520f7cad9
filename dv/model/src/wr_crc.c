// Sector CRC and scrambler

#include "mk_model_w.h"

uint32_t mkw_crc32(const uint8_t *data, size_t count) {
  uint32_t crc = 0xffffffffu;
  for (size_t i = 0; i < count; i++) {
    crc ^= data[i];
    for (int b = 0; b < 8; b++) crc = (crc >> 1) ^ (0xedb88320u & (0u - (crc & 1u)));
  }
  return crc ^ 0xffffffffu;
}

void mkw_scramble(uint16_t seed, uint8_t *bits, int count) {
  uint32_t state = seed ? seed : 0xffffu;
  for (int i = 0; i < count; i++) {
    uint32_t out = (state >> 15) & 1u;
    uint32_t feedback = ((state >> 15) ^ (state >> 14) ^ (state >> 12) ^ (state >> 3)) & 1u;
    bits[i] ^= (uint8_t)out;
    state = ((state << 1) | feedback) & 0xffffu;
  }
}

void mkw_payload(const uint8_t *user, uint8_t *payload) {
  for (int byte = 0; byte < MKW_USER_BYTES; byte++)
    for (int bit = 0; bit < 8; bit++) payload[8 * byte + bit] = (user[byte] >> bit) & 1u;
  uint32_t crc = mkw_crc32(user, MKW_USER_BYTES);
  for (int bit = 0; bit < 32; bit++) payload[8 * MKW_USER_BYTES + bit] = (crc >> bit) & 1u;
}

void mkw_rng_seed(mkw_rng_t *rng, uint64_t seed) { rng->state = seed; }

// Draw with splitmix64
uint64_t mkw_rng_next(mkw_rng_t *rng) {
  rng->state += 0x9e3779b97f4a7c15ull;
  uint64_t value = rng->state;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}
