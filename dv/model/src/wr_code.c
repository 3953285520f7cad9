// Write path code lists

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_w.h"

#define CHECKSUM_MULT 2654435761u

// Read hex entries, skipping comment lines
static int read_list(const char *path, uint32_t *entries, int max) {
  FILE *file = fopen(path, "r");
  if (!file) {
    fprintf(stderr, "mkw_code_read: cannot open %s\n", path);
    return -1;
  }
  char line[256];
  int count = 0;
  while (fgets(line, sizeof line, file)) {
    if (line[0] == '/' || line[0] == '\n' || line[0] == '\r') continue;
    if (count >= max) {
      fprintf(stderr, "mkw_code_read: %s has more than %d entries\n", path, max);
      fclose(file);
      return -1;
    }
    char *end;
    entries[count++] = (uint32_t)strtoul(line, &end, 16);
    if (end == line) {
      fprintf(stderr, "mkw_code_read: bad line in %s: %s", path, line);
      fclose(file);
      return -1;
    }
  }
  fclose(file);
  return count;
}

int mkw_code_read(mkw_code_t *code, const char *dir, const char *name) {
  char path[1024];
  memset(code, 0, sizeof *code);

  // Read the shape
  snprintf(path, sizeof path, "%s/%s.txt", dir, name);
  FILE *file = fopen(path, "r");
  if (!file) {
    fprintf(stderr, "mkw_code_read: cannot open %s\n", path);
    return -1;
  }
  char line[256];
  while (fgets(line, sizeof line, file)) {
    char key[64];
    long value;
    if (line[0] == '/') continue;
    if (sscanf(line, "%63s %li", key, &value) != 2) continue;
    if (!strcmp(key, "MB")) code->mb = (int)value;
    if (!strcmp(key, "NB")) code->nb = (int)value;
  }
  fclose(file);
  code->k = code->nb - code->mb;

  // Read both lists
  snprintf(path, sizeof path, "%s/%s_dec.hex", dir, name);
  code->dec_count = read_list(path, code->dec, MKW_NNZ_MAX);
  snprintf(path, sizeof path, "%s/%s_enc.hex", dir, name);
  code->enc_count = read_list(path, code->enc, MKW_NNZ_MAX);
  if (code->dec_count < 0 || code->enc_count < 0 || code->mb <= 0 || code->nb <= 0) return -1;
  return 0;
}

// Mix one product so that the sum depends on more than the sum of the block keys
static uint32_t checksum_term(uint32_t key) {
  uint32_t p = key * CHECKSUM_MULT;
  return p ^ ((p << 13) | (p >> 19)) ^ ((p << 27) | (p >> 5));
}

uint32_t mkw_checksum_dec(const mkw_code_t *code) {
  uint32_t sum = 0;
  int layer = 0;
  for (int i = 0; i < code->dec_count; i++) {
    uint32_t column = code->dec[i] & 0xff;
    uint32_t shift = (code->dec[i] >> 8) & 0xff;
    if ((int)column < code->k)
      sum += checksum_term(((uint32_t)layer * 152u + column) * 256u + shift);
    if ((code->dec[i] >> 16) & 1) layer++;
  }
  return sum;
}

uint32_t mkw_checksum_enc(const mkw_code_t *code) {
  uint32_t sum = 0;
  int column = 0;
  for (int i = 0; i < code->enc_count; i++) {
    uint32_t layer = code->enc[i] & 0x1f;
    uint32_t shift = (code->enc[i] >> 8) & 0xff;
    sum += checksum_term((layer * 152u + (uint32_t)column) * 256u + shift);
    if ((code->enc[i] >> 16) & 1) column++;
  }
  return sum;
}

int mkw_code_check(mkw_code_t *code) {
  int mb = code->mb;
  int nb = code->nb;
  int k = nb - mb;
  static int dec_layer_count[MKW_MB_MAX + 1];
  static int dec_column_count[256];
  static int enc_layer_count[MKW_MB_MAX + 1];
  static int enc_column_count[256];
  static int present[MKW_MB_MAX][256];
  static int shift_of[MKW_MB_MAX][256];
  memset(dec_layer_count, 0, sizeof dec_layer_count);
  memset(dec_column_count, 0, sizeof dec_column_count);
  memset(enc_layer_count, 0, sizeof enc_layer_count);
  memset(enc_column_count, 0, sizeof enc_column_count);
  memset(present, 0, sizeof present);
  memset(shift_of, 0, sizeof shift_of);

  // Check 1, shape
  if (mb < 1 || mb > MKW_MB_MAX || nb > MKW_NB_MAX || k * MKW_Z < MKW_PAYLOAD_BITS) return 1;

  // Check 2, decoder list framing
  int ends = 0;
  for (int i = 0; i < code->dec_count; i++) {
    if ((code->dec[i] & 0xff) >= (uint32_t)nb) return 2;
    ends += (code->dec[i] >> 16) & 1;
  }
  if (code->dec_count > MKW_NNZ_MAX || code->dec_count == 0 || ends != mb ||
      !((code->dec[code->dec_count - 1] >> 16) & 1))
    return 2;

  // Check 3, one block per column and layer
  int layer = 0;
  for (int i = 0; i < code->dec_count; i++) {
    int column = code->dec[i] & 0xff;
    if (present[layer][column]) return 3;
    present[layer][column] = 1;
    shift_of[layer][column] = (code->dec[i] >> 8) & 0xff;
    dec_layer_count[layer] += column < k;
    dec_column_count[column]++;
    if ((code->dec[i] >> 16) & 1) layer++;
  }

  // Check 4, dual-diagonal parity part
  int x = shift_of[0][k];
  int middle = -1;
  if (!present[0][k] || !present[mb - 1][k] || x == 0 || shift_of[mb - 1][k] != x ||
      dec_column_count[k] != 3 || mb < 3)
    return 4;
  for (int r = 1; r < mb - 1; r++)
    if (present[r][k]) middle = r;
  if (middle < 0 || shift_of[middle][k] != 0) return 4;
  for (int j = 1; j < mb; j++) {
    int column = k + j;
    if (dec_column_count[column] != 2 || !present[j - 1][column] || !present[j][column] ||
        shift_of[j - 1][column] != 0 || shift_of[j][column] != 0)
      return 4;
  }
  code->x = x;
  code->m = middle;

  // Check 5, encoder list framing and zero bits 7:5
  ends = 0;
  for (int i = 0; i < code->enc_count; i++) {
    if ((int)(code->enc[i] & 0x1f) >= mb || (code->enc[i] & 0xe0)) return 5;
    ends += (code->enc[i] >> 16) & 1;
  }
  if (code->enc_count == 0 || ends != k || !((code->enc[code->enc_count - 1] >> 16) & 1)) return 5;

  // Check 6, information column weights
  for (int c = 0; c < k; c++)
    if (dec_column_count[c] < 3 || dec_column_count[c] > 5) return 6;

  // Check 7, counts per column and layer
  int column = 0;
  for (int i = 0; i < code->enc_count; i++) {
    enc_layer_count[code->enc[i] & 0x1f]++;
    enc_column_count[column]++;
    if ((code->enc[i] >> 16) & 1) column++;
  }
  for (int c = 0; c < k; c++)
    if (enc_column_count[c] != dec_column_count[c]) return 7;
  for (int r = 0; r < mb; r++)
    if (enc_layer_count[r] != dec_layer_count[r]) return 7;

  // Check 8, checksums
  if (mkw_checksum_dec(code) != mkw_checksum_enc(code)) return 8;

  // Check 9, at most 64 blocks in a decoder layer
  int blocks = 0;
  for (int i = 0; i < code->dec_count; i++) {
    if (++blocks > MKW_LAYER_BLOCKS_MAX) return 9;
    if ((code->dec[i] >> 16) & 1) blocks = 0;
  }
  return 0;
}

int mkw_shortened_bits(const mkw_code_t *code) { return code->k * MKW_Z - MKW_PAYLOAD_BITS; }

int mkw_transmitted_bits(const mkw_code_t *code) {
  return code->nb * MKW_Z - mkw_shortened_bits(code);
}
