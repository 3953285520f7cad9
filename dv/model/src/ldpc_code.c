// LDPC code lists

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_ldpc.h"

#define ENTRY_COLUMN(e) ((int)((e) & 0xffu))
#define ENTRY_SHIFT(e) ((int)(((e) >> 8) & 0xffu))
#define ENTRY_LAST(e) ((int)(((e) >> 16) & 1u))

int ldpc_info_bits(const ldpc_code_t *code) {
  return code->k * code->z;
}

int ldpc_payload_bits(const ldpc_code_t *code) {
  return code->payload;
}

int ldpc_transmitted_bits(const ldpc_code_t *code) {
  return code->nb * code->z - (ldpc_info_bits(code) - code->payload);
}

// Build the code from decoder list entries in processing order
int ldpc_code_from_entries(ldpc_code_t *code, int z, const uint32_t *entries, int count) {
  int layer = 0;
  int max_column = -1;

  memset(code, 0, sizeof(*code));
  if (count < 1 || count > LDPC_NNZ_MAX || z < 2 || z > LDPC_Z_MAX) return -1;
  code->z = z;
  code->blocks = count;
  code->layer_start[0] = 0;
  for (int i = 0; i < count; i++) {
    if (entries[i] >> 17) return -1;
    if (layer >= LDPC_MB_MAX) return -1;
    code->layer[i] = layer;
    code->column[i] = ENTRY_COLUMN(entries[i]);
    code->shift[i] = ENTRY_SHIFT(entries[i]) % z;
    if (ENTRY_SHIFT(entries[i]) >= z) return -1;
    if (code->column[i] > max_column) max_column = code->column[i];
    if (ENTRY_LAST(entries[i])) {
      layer++;
      code->layer_start[layer] = i + 1;
    }
  }
  if (!ENTRY_LAST(entries[count - 1])) return -1;
  code->mb = layer;
  code->nb = max_column + 1;
  code->k = code->nb - code->mb;
  if (code->k < 1) return -1;

  // Shorten to the sector payload only at full circulant size
  code->payload = ldpc_info_bits(code);
  if (z == LDPC_Z_MAX && code->payload > LDPC_PAYLOAD_BITS) code->payload = LDPC_PAYLOAD_BITS;
  return 0;
}

// Read one hex entry per line, skipping comments and blank lines
int ldpc_code_read(ldpc_code_t *code, int z, const char *path) {
  FILE *file = fopen(path, "r");
  char line[256];
  uint32_t entries[LDPC_NNZ_MAX];
  int count = 0;

  if (!file) return -1;
  while (fgets(line, sizeof(line), file)) {
    char *text = line;
    char *end;
    while (*text == ' ' || *text == '\t') text++;
    if (*text == '#' || *text == '\n' || *text == '\r' || *text == 0) continue;
    if (text[0] == '/' && text[1] == '/') continue;
    unsigned long value = strtoul(text, &end, 16);
    if (end == text || count >= LDPC_NNZ_MAX) {
      fclose(file);
      return -1;
    }
    entries[count++] = (uint32_t)value;
  }
  fclose(file);
  return ldpc_code_from_entries(code, z, entries, count);
}

int ldpc_code_write(const ldpc_code_t *code, const char *path, const char *title) {
  FILE *file = fopen(path, "w");

  if (!file) return -1;
  fprintf(file, "# %s\n", title);
  for (int i = 0; i < code->blocks; i++) {
    int last = (i + 1 == code->blocks) || (code->layer[i + 1] != code->layer[i]);
    fprintf(file, "%05x\n", (unsigned)(code->column[i] | (code->shift[i] << 8) | (last << 16)));
  }
  fclose(file);
  return 0;
}

// Check the loader rules that the model relies on and find x and m
int ldpc_code_check(ldpc_code_t *code, char *message, int length) {
  int count[LDPC_NB_MAX];
  static int seen[LDPC_MB_MAX][LDPC_NB_MAX];
  static int shift_at[LDPC_MB_MAX][LDPC_NB_MAX];
  int k = code->k;

  memset(count, 0, sizeof(count));
  memset(seen, 0, sizeof(seen));
  if (code->mb < 1 || code->mb > LDPC_MB_MAX || code->nb > LDPC_NB_MAX) {
    snprintf(message, length, "shape %d x %d out of range", code->mb, code->nb);
    return -1;
  }
  for (int i = 0; i < code->blocks; i++) {
    int r = code->layer[i];
    int c = code->column[i];
    if (seen[r][c]) {
      snprintf(message, length, "column %d twice in layer %d", c, r);
      return -1;
    }
    seen[r][c] = 1;
    shift_at[r][c] = code->shift[i];
    count[c]++;
  }

  // Check the dual-diagonal parity part
  code->middle = -1;
  if (count[k] != 3 || !seen[0][k] || !seen[code->mb - 1][k] || code->mb < 3) {
    snprintf(message, length, "column %d is not the dual-diagonal head", k);
    return -1;
  }
  code->x_shift = shift_at[0][k];
  if (code->x_shift == 0 || shift_at[code->mb - 1][k] != code->x_shift) {
    snprintf(message, length, "column %d shifts differ or are zero", k);
    return -1;
  }
  for (int r = 1; r < code->mb - 1; r++) {
    if (seen[r][k]) {
      code->middle = r;
      if (shift_at[r][k] != 0) {
        snprintf(message, length, "middle block of column %d has a shift", k);
        return -1;
      }
    }
  }
  for (int j = 1; j < code->mb; j++) {
    int c = k + j;
    if (count[c] != 2 || !seen[j - 1][c] || !seen[j][c] || shift_at[j - 1][c] || shift_at[j][c]) {
      snprintf(message, length, "parity column %d is not on the diagonal", c);
      return -1;
    }
  }
  for (int c = 0; c < k; c++) {
    if (count[c] < 1) {
      snprintf(message, length, "info column %d is empty", c);
      return -1;
    }
  }
  snprintf(message, length, "ok");
  return 0;
}

// Make a small random code with the shape rules, avoiding 4-cycles where it can
int ldpc_code_random(ldpc_code_t *code, int z, int mb, int nb, int weight_low, int weight_high,
                     uint64_t seed) {
  static int shift_at[LDPC_MB_MAX][LDPC_NB_MAX];
  uint32_t entries[LDPC_NNZ_MAX];
  chan_rng_t rng;
  int k = nb - mb;
  int count = 0;

  if (weight_high > mb) weight_high = mb;
  if (mb < 3 || mb > LDPC_MB_MAX || nb > LDPC_NB_MAX || k < 1 || weight_low > weight_high) return -1;
  chan_rng_seed(&rng, seed);
  for (int r = 0; r < mb; r++) {
    for (int c = 0; c < nb; c++) shift_at[r][c] = -1;
  }

  // Place the information blocks
  for (int c = 0; c < k; c++) {
    int weight = weight_low + (int)(chan_rng_next(&rng) % (uint64_t)(weight_high - weight_low + 1));
    for (int attempt = 0; attempt < 200; attempt++) {
      int layers[LDPC_MB_MAX];
      int shifts[LDPC_MB_MAX];
      int cycle = 0;
      for (int i = 0; i < mb; i++) layers[i] = i;
      for (int i = 0; i < weight; i++) {
        int j = i + (int)(chan_rng_next(&rng) % (uint64_t)(mb - i));
        int t = layers[i];
        layers[i] = layers[j];
        layers[j] = t;
        shifts[i] = (int)(chan_rng_next(&rng) % (uint64_t)z);
      }
      for (int i = 0; i < weight && !cycle; i++) {
        for (int j = i + 1; j < weight && !cycle; j++) {
          for (int d = 0; d < c && !cycle; d++) {
            int a = shift_at[layers[i]][d];
            int b = shift_at[layers[j]][d];
            if (a < 0 || b < 0) continue;
            cycle = ((shifts[i] - a + b - shifts[j]) % z + z) % z == 0;
          }
        }
      }
      if (cycle && attempt < 199) continue;
      for (int i = 0; i < weight; i++) shift_at[layers[i]][c] = shifts[i];
      break;
    }
  }

  // Place the dual-diagonal parity part
  int x = 1 + (int)(chan_rng_next(&rng) % (uint64_t)(z - 1));
  shift_at[0][k] = x;
  shift_at[mb / 2][k] = 0;
  shift_at[mb - 1][k] = x;
  for (int j = 1; j < mb; j++) {
    shift_at[j - 1][k + j] = 0;
    shift_at[j][k + j] = 0;
  }

  // List each layer in column order
  for (int r = 0; r < mb; r++) {
    int last = -1;
    for (int c = 0; c < nb; c++) {
      if (shift_at[r][c] < 0) continue;
      if (count >= LDPC_NNZ_MAX) return -1;
      entries[count] = (uint32_t)(c | (shift_at[r][c] << 8));
      last = count++;
    }
    if (last < 0) return -1;
    entries[last] |= 1u << 16;
  }
  return ldpc_code_from_entries(code, z, entries, count);
}
