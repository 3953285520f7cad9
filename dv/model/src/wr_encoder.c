// Systematic encoder for dual-diagonal codes

#include <string.h>

#include "mk_model_w.h"

void mkw_encode(const mkw_code_t *code, const uint8_t *info, uint8_t *codeword) {
  static uint8_t lambda[MKW_MB_MAX][MKW_Z];
  static uint8_t parity[MKW_MB_MAX][MKW_Z];
  const int z = MKW_Z;
  int mb = code->mb;
  int k = code->k;
  memset(lambda, 0, sizeof lambda);

  // Accumulate layer parities column by column
  int column = 0;
  for (int i = 0; i < code->enc_count; i++) {
    int layer = code->enc[i] & 0x1f;
    int shift = (code->enc[i] >> 8) & 0xff;
    for (int lane = 0; lane < z; lane++) lambda[layer][lane] ^= info[column * z + (lane + shift) % z];
    if ((code->enc[i] >> 16) & 1) column++;
  }

  // Solve the first parity column
  for (int lane = 0; lane < z; lane++) {
    uint8_t sum = 0;
    for (int r = 0; r < mb; r++) sum ^= lambda[r][lane];
    parity[0][lane] = sum;
  }

  // Back-substitute the diagonal
  for (int lane = 0; lane < z; lane++) parity[1][lane] = lambda[0][lane] ^ parity[0][(lane + code->x) % z];
  for (int j = 1; j < mb - 1; j++)
    for (int lane = 0; lane < z; lane++)
      parity[j + 1][lane] = lambda[j][lane] ^ parity[j][lane] ^ (j == code->m ? parity[0][lane] : 0);

  // Place information and parity
  memcpy(codeword, info, (size_t)k * z);
  for (int j = 0; j < mb; j++) memcpy(codeword + (size_t)(k + j) * z, parity[j], z);
}

int mkw_sector_bits(const mkw_code_t *code, const uint8_t *user, uint16_t seed, uint8_t *bits) {
  static uint8_t info[MKW_CODEWORD_MAX];
  static uint8_t codeword[MKW_CODEWORD_MAX];
  int k_bits = code->k * MKW_Z;

  // Build the scrambled payload and shortened zeros
  memset(info, 0, sizeof info);
  mkw_payload(user, info);
  mkw_scramble(seed, info, MKW_PAYLOAD_BITS);
  mkw_encode(code, info, codeword);

  // Drop the shortened bits
  int count = 0;
  for (int t = 0; t < MKW_PAYLOAD_BITS; t++) bits[count++] = codeword[t];
  for (int j = k_bits; j < code->nb * MKW_Z; j++) bits[count++] = codeword[j];
  return count;
}
