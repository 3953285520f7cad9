// Parity check of a codeword against a decoder list

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define Z 256
#define NB_LIMIT 152
#define PAYLOAD_BITS 32800
#define ENTRY_LIMIT 768

static uint32_t entries[ENTRY_LIMIT];
static uint8_t word[NB_LIMIT * Z];

static void usage(void) {
  fprintf(stderr, "usage: parity_check [-t] [-n NB] DECODER_LIST BITS_FILE\n");
  exit(2);
}

// Read hex lines after comment lines into 64-bit words
static int read_hex(const char *path, int is_list, uint8_t *bits, int bit_limit) {
  FILE *file = fopen(path, "r");
  if (!file) {
    fprintf(stderr, "parity_check: cannot open %s\n", path);
    exit(2);
  }
  char line[256];
  int count = 0;
  while (fgets(line, sizeof line, file)) {
    if (line[0] == '/' || line[0] == '\n') continue;
    char *end;
    unsigned long long value = strtoull(line, &end, 16);
    if (end == line) {
      fprintf(stderr, "parity_check: unparsed line in %s: %s", path, line);
      exit(2);
    }
    if (is_list) {
      if (count >= ENTRY_LIMIT) {
        fprintf(stderr, "parity_check: %s has too many entries\n", path);
        exit(2);
      }
      entries[count++] = (uint32_t)value;
    } else {
      for (int j = 0; j < 64; j++) {
        if (count >= bit_limit) {
          fprintf(stderr, "parity_check: %s is longer than %d bits\n", path, bit_limit);
          exit(2);
        }
        bits[count++] = (value >> j) & 1u;
      }
    }
  }
  fclose(file);
  return count;
}

int main(int argc, char **argv) {
  int transmitted = 0;
  int nb = NB_LIMIT;
  int opt = 1;
  while (opt < argc && argv[opt][0] == '-') {
    if (!strcmp(argv[opt], "-t")) {
      transmitted = 1;
      opt++;
    } else if (!strcmp(argv[opt], "-n") && opt + 1 < argc) {
      nb = atoi(argv[opt + 1]);
      opt += 2;
    } else {
      usage();
    }
  }
  if (argc - opt != 2 || nb < 1 || nb > NB_LIMIT) usage();

  // Read the list and count the layers
  int count = read_hex(argv[opt], 1, NULL, 0);
  int mb = 0;
  for (int i = 0; i < count; i++) mb += (entries[i] >> 16) & 1u;
  int k = nb - mb;
  int length = nb * Z;

  // Read the codeword and put back the shortened zeros
  static uint8_t raw[NB_LIMIT * Z + 64];
  int bits = read_hex(argv[opt + 1], 0, raw, (int)sizeof raw);
  memset(word, 0, sizeof word);
  if (transmitted) {
    int shortened = k * Z - PAYLOAD_BITS;
    int expected = length - shortened;
    if (bits < expected || bits >= expected + 64) {
      fprintf(stderr, "parity_check: %d bits read, %d transmitted bits expected\n", bits, expected);
      return 2;
    }
    for (int t = 0; t < expected; t++) word[t < PAYLOAD_BITS ? t : t + shortened] = raw[t];
  } else {
    if (bits < length || bits >= length + 64) {
      fprintf(stderr, "parity_check: %d bits read, %d codeword bits expected\n", bits, length);
      return 2;
    }
    memcpy(word, raw, (size_t)length);
  }

  // Sum every check of every layer
  static uint8_t syndrome[32][Z];
  memset(syndrome, 0, sizeof syndrome);
  int layer = 0;
  for (int i = 0; i < count; i++) {
    int column = entries[i] & 0xff;
    int shift = (entries[i] >> 8) & 0xff;
    if (column >= nb || layer >= 32) {
      fprintf(stderr, "parity_check: entry %d is outside the code\n", i);
      return 2;
    }
    for (int check = 0; check < Z; check++) syndrome[layer][check] ^= word[column * Z + (check + shift) % Z];
    if ((entries[i] >> 16) & 1u) layer++;
  }

  // Report failing checks
  int failing = 0;
  for (int r = 0; r < mb; r++)
    for (int check = 0; check < Z; check++)
      if (syndrome[r][check]) {
        if (failing < 8) printf("parity_check: layer %d check %d fails\n", r, check);
        failing++;
      }
  printf("parity_check: %d layers, %d blocks, %d of %d checks fail\n", mb, count, failing, mb * Z);
  return failing ? 1 : 0;
}
