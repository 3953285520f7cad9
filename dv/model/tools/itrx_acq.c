// Acquisition of the bit-exact timing model on generated channel cases

#include <inttypes.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_itrx.h"

#define CYCLES_MAX 20000
#define TRACE_MAX (8 * CYCLES_MAX)
#define ROW_LEAD 3
#define FIRST_BIT 96
#define LAST_BIT 1119
#define TARGET 0.04

static uint64_t data[CYCLES_MAX][ITRX_READERS];
static long long trace[TRACE_MAX];
static double centre[LAST_BIT + 2];

static void fail(const char *text, const char *name) {
  printf("itrx_acq: FAIL %s %s\n", text, name);
  exit(1);
}

static void parse_row(const char *text, uint32_t row[4]) {
  char digits[33];
  size_t length = strlen(text);
  memset(digits, '0', 32);
  digits[32] = 0;
  if (length > 32) length = 32;
  memcpy(digits + 32 - length, text, length);
  for (int w = 0; w < 4; w++) {
    char chunk[9];
    memcpy(chunk, digits + 8 * (3 - w), 8);
    chunk[8] = 0;
    row[w] = (uint32_t)strtoul(chunk, NULL, 16);
  }
}

// Field of a 128-bit row, least significant word first
static unsigned get_field(const uint32_t row[4], int low, int width) {
  unsigned value = 0;
  for (int i = 0; i < width; i++) value |= ((row[(low + i) / 32] >> ((low + i) % 32)) & 1u) << i;
  return value;
}

static void set_field(uint32_t row[4], int low, int width, unsigned value) {
  for (int i = 0; i < width; i++) {
    uint32_t bit = 1u << ((low + i) % 32);
    row[(low + i) / 32] = (row[(low + i) / 32] & ~bit) | (((value >> i) & 1u) ? bit : 0u);
  }
}

// Rms distance of the first gate's instants to their nearest true centres, bits 96 to 1119
static double run_case(const char *prefix, int readers, int both, int *measured) {
  char name[1024];
  char line[4096];
  FILE *file;
  int cycles = 0, gate = -1, stop = -1, bits = 0;
  double period = 0.0;
  uint32_t row[4] = {0, 0, 0, 0};
  static itrx_t model;

  // Samples of the case
  snprintf(name, sizeof name, "%s.samples", prefix);
  if (!(file = fopen(name, "r"))) fail("cannot open", name);
  while (fgets(line, sizeof line, file)) {
    int n;
    if (line[0] == '#') {
      sscanf(line, "# cycles %d readers %d gate %d stop %d", &n, &n, &gate, &stop);
      continue;
    }
    if (cycles >= CYCLES_MAX) fail("too long", name);
    n = sscanf(line, "%" SCNx64 " %" SCNx64, &data[cycles][0], &data[cycles][1]);
    if (n < readers) fail("too few readers in", name);
    if (n < 2) data[cycles][1] = 0;
    cycles++;
  }
  fclose(file);
  if (gate < ROW_LEAD) fail("no gate line or no room for the row in", name);

  // Row 0 of the first gate, with the requested BOTH_READERS
  snprintf(name, sizeof name, "%s.zone", prefix);
  if (!(file = fopen(name, "r"))) fail("cannot open", name);
  while (fgets(line, sizeof line, file)) {
    char text[64];
    if (line[0] == '#' || sscanf(line, "%63s", text) != 1) continue;
    parse_row(text, row);
    break;
  }
  fclose(file);
  // Raise every gain exponent by one with both readers, because the summed terms double the
  // loop gain
  if (both >= 0) set_field(row, 93, 1, (unsigned)both);
  if (both == 1) {
    static const int exponents[] = {48, 53, 94, 99};
    for (int e = 0; e < 4; e++) set_field(row, exponents[e], 5, get_field(row, exponents[e], 5) + 1);
  }

  // True bit centres of the first gate
  snprintf(name, sizeof name, "%s.truth", prefix);
  if (!(file = fopen(name, "r"))) fail("cannot open", name);
  while (fgets(line, sizeof line, file)) {
    if (line[0] == '#') {
      sscanf(line, "# bits %*d period %lf", &period);
      continue;
    }
    if (bits <= LAST_BIT + 1) centre[bits++] = atof(line);
  }
  fclose(file);
  if (bits <= LAST_BIT + 1 || period <= 0.0) fail("too few bit centres in", name);

  // Run the model with its instant trace
  itrx_init(&model, readers);
  model.trace = trace;
  model.trace_max = TRACE_MAX;
  for (int c = -1; c < cycles; c++) {
    itrx_in_t in;
    memset(&in, 0, sizeof in);
    in.rst_n = c >= 0;
    if (c >= 0) {
      in.data[0] = data[c][0];
      in.data[1] = readers == 2 ? data[c][1] : 0;
      in.start = c == gate;
      in.stop = c == stop;
      if (c == gate - ROW_LEAD) {
        in.zrow_valid = 1;
        memcpy(in.zrow_word, row, sizeof row);
      }
    }
    itrx_step(&model, &in);
  }

  // Measure every instant whose nearest centre is in the span
  {
    double square = 0.0;
    int n = 0;
    for (long i = 0; i < model.trace_count; i++) {
      double t = ldexp((double)model.trace[i], -ITRX_FRAC);
      long k = lround((t - centre[0]) / period);
      if (k < FIRST_BIT || k > LAST_BIT) continue;
      square += ((t - centre[k]) / period) * ((t - centre[k]) / period);
      n++;
    }
    *measured = n;
    return n ? sqrt(square / n) : 1.0;
  }
}

static void usage(void) {
  fprintf(stderr,
          "usage: itrx_acq --readers N [--both 0|1] [--group G] PREFIX...\n"
          "  PREFIX names the .samples, .zone and .truth files of dv/gen/channel.py. --both\n"
          "  overrides BOTH_READERS in row 0, and --both 1 also raises KP, KI, KP_ACQ and\n"
          "  KI_ACQ by one.\n"
          "  Each gate is judged on its own rms over bits 96 to 1119. --group G takes every G\n"
          "  consecutive gates as one point and prints its worst gate, its gates at or above\n"
          "  4%% and its pooled rms.\n");
  exit(2);
}

// Name of a point: the prefix of its first gate without the gate suffix
static void point_name(const char *prefix, char *name, size_t size) {
  const char *slash = strrchr(prefix, '/');
  const char *suffix;
  snprintf(name, size, "%s", slash ? slash + 1 : prefix);
  suffix = strrchr(name, '_');
  if (suffix != NULL && suffix[1] == 'g') name[suffix - name] = 0;
}

int main(int argc, char **argv) {
  int readers = 1, both = -1, group = 0, over = 0, cases = 0;
  int points = 0, points_missed = 0, point_gates = 0, point_over = 0;
  double worst = 0.0, point_worst = 0.0, point_square = 0.0;
  long point_instants = 0;
  char name[256] = "";
  itrx_tables_init();
  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--readers") && i + 1 < argc) {
      readers = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--both") && i + 1 < argc) {
      both = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--group") && i + 1 < argc) {
      group = atoi(argv[++i]);
      if (group < 1) usage();
    } else if (argv[i][0] == '-') {
      usage();
    } else {
      int measured;
      double rms;
      if (readers < 1 || readers > 2) usage();
      rms = run_case(argv[i], readers, both, &measured);
      if (measured < 900) fail("too few instants measured in", argv[i]);
      printf("itrx_acq: %s rms %.2f%% of a bit over %d instants%s\n", argv[i], 100.0 * rms, measured,
             rms >= TARGET ? " OVER" : "");
      fflush(stdout);
      over += rms >= TARGET;
      if (rms > worst) worst = rms;
      cases++;

      // Close a point after its last gate
      if (group == 0) continue;
      if (point_gates == 0) point_name(argv[i], name, sizeof name);
      point_gates++;
      point_over += rms >= TARGET;
      if (rms > point_worst) point_worst = rms;
      point_square += rms * rms * measured;
      point_instants += measured;
      if (point_gates < group) continue;
      printf("itrx_acq: point %s worst %.2f%% over %d of %d pooled %.2f%%%s\n", name,
             100.0 * point_worst, point_over, point_gates, 100.0 * sqrt(point_square / point_instants),
             point_over ? " MISSED" : "");
      fflush(stdout);
      points++;
      points_missed += point_over != 0;
      point_gates = 0;
      point_over = 0;
      point_worst = 0.0;
      point_square = 0.0;
      point_instants = 0;
    }
  }
  if (readers < 1 || readers > 2 || cases == 0) usage();
  if (point_gates != 0) fail("gates left over after the last point, last gate", argv[argc - 1]);
  printf("itrx_acq: %d gates, worst %.2f%%, %d at or above %.0f%%\n", cases, 100.0 * worst, over, 100.0 * TARGET);
  if (group != 0) printf("itrx_acq: %d points of %d gates, %d missed\n", points, group, points_missed);
  return 0;
}
