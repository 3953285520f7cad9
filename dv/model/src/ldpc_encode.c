// LDPC encoder and parity check

#include <string.h>

#include "mk_model_ldpc.h"

// Add block (r, c, s) of a vector into a layer's checks
static void add_block(const ldpc_code_t *code, int block, const uint8_t *codeword, uint8_t *checks) {
  int z = code->z;
  const uint8_t *column = codeword + code->column[block] * z;
  int shift = code->shift[block];

  for (int i = 0; i < z; i++) checks[i] ^= column[(i + shift) % z];
}

// Solve the dual-diagonal parity part layer by layer
void ldpc_encode(const ldpc_code_t *code, const uint8_t *info, uint8_t *codeword) {
  static uint8_t lambda[LDPC_MB_MAX][LDPC_Z_MAX];
  int z = code->z;
  int k = code->k;
  uint8_t *head = codeword + k * z;

  memset(codeword, 0, (size_t)(code->nb * z));
  memcpy(codeword, info, (size_t)(k * z));
  memset(lambda, 0, sizeof(lambda));

  // Sum the information blocks of each layer
  for (int b = 0; b < code->blocks; b++) {
    if (code->column[b] < k) add_block(code, b, codeword, lambda[code->layer[b]]);
  }

  // Sum every layer to get the head column
  for (int r = 0; r < code->mb; r++) {
    for (int i = 0; i < z; i++) head[i] ^= lambda[r][i];
  }

  // Walk down the diagonal
  for (int r = 0; r + 1 < code->mb; r++) {
    uint8_t checks[LDPC_Z_MAX];
    uint8_t *next = codeword + (k + r + 1) * z;
    memcpy(checks, lambda[r], (size_t)z);
    for (int b = code->layer_start[r]; b < code->layer_start[r + 1]; b++) {
      int c = code->column[b];
      if (c == k || (c > k && c != k + r + 1)) add_block(code, b, codeword, checks);
    }
    memcpy(next, checks, (size_t)z);
  }
}

int ldpc_syndrome_weight(const ldpc_code_t *code, const uint8_t *codeword) {
  int weight = 0;

  for (int r = 0; r < code->mb; r++) {
    uint8_t checks[LDPC_Z_MAX];
    memset(checks, 0, sizeof(checks));
    for (int b = code->layer_start[r]; b < code->layer_start[r + 1]; b++) {
      add_block(code, b, codeword, checks);
    }
    for (int i = 0; i < code->z; i++) weight += checks[i];
  }
  return weight;
}
