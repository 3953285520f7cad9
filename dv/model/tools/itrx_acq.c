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

// Diagnosis options
static int detail;
static int threshold_override = -1;
static int tap_override = -999;
static double sample_gain = 1.0;
static int field_count;
static int field_low[8], field_width[8];
static unsigned field_value[8];
static int oracle;
static double oracle_bias;
static double estimate_square;
static double estimate_worst;
static int estimate_over;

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
static double run_case(const char *prefix, int readers, int both, int *measured, int *slips) {
  char name[1024];
  char line[4096];
  FILE *file;
  int cycles = 0, gate = -1, stop = -1, bits = 0;
  double period = 0.0;
  uint32_t row[4] = {0, 0, 0, 0};
  int estimated = 0;
  long long estimate_d = 0;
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
  for (int f = 0; f < field_count; f++) set_field(row, field_low[f], field_width[f], field_value[f]);
  if (threshold_override >= 0) set_field(row, 73, 8, (unsigned)threshold_override);
  if (tap_override != -999) set_field(row, 65, 8, (unsigned)tap_override & 0xffu);

  // Scale both readers' samples as a fixed gain in front of the timing loop would
  if (sample_gain != 1.0) {
    for (int c = 0; c < cycles; c++) {
      for (int r = 0; r < ITRX_READERS; r++) {
        uint64_t word = 0;
        for (int lane = 0; lane < ITRX_LANES; lane++) {
          int x = (int8_t)((data[c][r] >> (8 * lane)) & 0xff);
          long y = lround(sample_gain * x);
          if (y > 127) y = 127;
          if (y < -128) y = -128;
          word |= (uint64_t)(y & 0xff) << (8 * lane);
        }
        data[c][r] = word;
      }
    }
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

    // Keep the estimator's frequency, then replace the estimate by the truth when asked
    if (!estimated && model.gate_count > 0 && model.gates[0].issue >= 0) {
      itrx_gate_t *first = &model.gates[0];
      double ratio = ldexp((double)get_field(row, 0, 24), -22);
      long long frequency = llround(ldexp(period / ratio - 1.0 + oracle_bias, 22));
      estimate_d = first->error_d;
      if (oracle & 1) {
        first->error_d = frequency;
        first->freq = itrx_round_shift((long long)(first->row.ratio >> 8) * frequency, 14);
      }
      if (oracle & 2) first->phase_e = llround(ldexp(fmod(centre[ITRX_PHASE_BIT] / ratio, 1.0), 16)) & 0xffff;
      estimated = 1;
    }
  }

  if ((oracle || detail) && !estimated) fail("no estimate formed in", prefix);

  // Measure every instant whose nearest centre is in the span
  {
    double square = 0.0;
    double block_square[4] = {0.0, 0.0, 0.0, 0.0};
    int block_count[4] = {0, 0, 0, 0};
    int n = 0;
    long lead = 0;
    *slips = 0;
    for (long i = 0; i < model.trace_count; i++) {
      double t = ldexp((double)model.trace[i], -ITRX_FRAC);
      long k = lround((t - centre[0]) / period);
      double error;
      if (k < FIRST_BIT || k > LAST_BIT) continue;

      // Count a slip where the instant's index less its nearest centre's changes
      if (n > 0 && i - k != lead) (*slips)++;
      lead = i - k;
      error = (t - centre[k]) / period;
      square += error * error;
      block_square[(k - FIRST_BIT) / 256] += error * error;
      block_count[(k - FIRST_BIT) / 256]++;
      n++;
    }
    *measured = n;

    // Print the estimate against the truth and the rms of four spans of 256 bits
    if (detail) {
      const itrx_gate_t *first = &model.gates[0];
      double ratio = ldexp((double)get_field(row, 0, 24), -22);
      double truth = ratio / period - 1.0;
      double phase = ldexp((double)first->phase_e, -16);
      double estimate_error = fabs(ldexp((double)estimate_d, -22) - (period / ratio - 1.0));
      estimate_square += estimate_error * estimate_error;
      if (estimate_error > estimate_worst) estimate_worst = estimate_error;
      estimate_over += estimate_error > 0.001;
      printf("itrx_acq: %s estimate %+.3f%% truth %+.3f%% phase %.3f first %.3f final loop %+.3f%% "
             "spans %.2f%% %.2f%% %.2f%% %.2f%%\n",
             prefix, 100.0 * ldexp((double)estimate_d, -22), 100.0 * truth, phase,
             fmod(centre[ITRX_PHASE_BIT] / ratio, 1.0), 100.0 * ldexp((double)model.freq, -22) / ratio,
             100.0 * sqrt(block_square[0] / (block_count[0] ? block_count[0] : 1)),
             100.0 * sqrt(block_square[1] / (block_count[1] ? block_count[1] : 1)),
             100.0 * sqrt(block_square[2] / (block_count[2] ? block_count[2] : 1)),
             100.0 * sqrt(block_square[3] / (block_count[3] ? block_count[3] : 1)));
    }
    return n ? sqrt(square / n) : 1.0;
  }
}

static void usage(void) {
  fprintf(stderr,
          "usage: itrx_acq --readers N [--both 0|1] [--group G] [diagnosis options] PREFIX...\n"
          "  PREFIX names the .samples, .zone and .truth files of dv/gen/channel.py. --both\n"
          "  overrides BOTH_READERS in row 0, and --both 1 also raises KP, KI, KP_ACQ and\n"
          "  KI_ACQ by one.\n"
          "  Each gate is judged on its own rms over bits 96 to 1119 and slips where the index of\n"
          "  an instant less that of its nearest centre changes. --group G takes every G\n"
          "  consecutive gates as one point and prints its worst gate, its gates at or above\n"
          "  4%% and its pooled rms.\n"
          "Diagnosis options, which change what the model sees and never its algorithm:\n"
          "  --detail          print each gate's estimate against the truth and the rms of four\n"
          "                    spans of 256 bits, and the estimator's frequency error at the end\n"
          "  --threshold T     write THRESHOLD T into row 0\n"
          "  --tap T           write TAP T into row 0\n"
          "  --field L:W:V     write V into bits L to L + W - 1 of row 0, after --both (up to 8)\n"
          "  --gain X          scale every sample by X before the model, saturating to 8 bits\n"
          "  --oracle WHAT     replace the estimator's frequency, phase or both by the truth\n"
          "  --oracle-bias P   add P%% of the bit rate to the oracle frequency\n");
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
  int readers = 1, both = -1, group = 0, over = 0, cases = 0, slipped = 0;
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
    } else if (!strcmp(argv[i], "--oracle") && i + 1 < argc) {
      i++;
      oracle = !strcmp(argv[i], "frequency") ? 1 : !strcmp(argv[i], "phase") ? 2 : !strcmp(argv[i], "both") ? 3 : 0;
      if (oracle == 0) usage();
    } else if (!strcmp(argv[i], "--oracle-bias") && i + 1 < argc) {
      oracle_bias = atof(argv[++i]) / 100.0;
    } else if (!strcmp(argv[i], "--field") && i + 1 < argc) {
      if (field_count == 8 ||
          sscanf(argv[++i], "%d:%d:%u", &field_low[field_count], &field_width[field_count],
                 &field_value[field_count]) != 3 ||
          field_low[field_count] < 0 || field_width[field_count] < 1 ||
          field_low[field_count] + field_width[field_count] > 128)
        usage();
      field_count++;
    } else if (!strcmp(argv[i], "--detail")) {
      detail = 1;
    } else if (!strcmp(argv[i], "--threshold") && i + 1 < argc) {
      threshold_override = atoi(argv[++i]);
      if (threshold_override < 0 || threshold_override > 255) usage();
    } else if (!strcmp(argv[i], "--tap") && i + 1 < argc) {
      tap_override = atoi(argv[++i]);
      if (tap_override < -128 || tap_override > 127) usage();
    } else if (!strcmp(argv[i], "--gain") && i + 1 < argc) {
      sample_gain = atof(argv[++i]);
      if (sample_gain <= 0.0) usage();
    } else if (!strcmp(argv[i], "--group") && i + 1 < argc) {
      group = atoi(argv[++i]);
      if (group < 1) usage();
    } else if (argv[i][0] == '-') {
      usage();
    } else {
      int measured, slips;
      double rms;
      if (readers < 1 || readers > 2) usage();
      rms = run_case(argv[i], readers, both, &measured, &slips);
      if (measured < 900) fail("too few instants measured in", argv[i]);
      printf("itrx_acq: %s rms %.2f%% of a bit over %d instants, slips %d%s%s\n", argv[i], 100.0 * rms,
             measured, slips, rms >= TARGET ? " OVER" : "", slips ? " SLIPPED" : "");
      fflush(stdout);
      over += rms >= TARGET;
      slipped += slips != 0;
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
  printf("itrx_acq: %d gates, worst %.2f%%, %d at or above %.0f%%, %d slipped\n", cases, 100.0 * worst, over,
         100.0 * TARGET, slipped);
  if (group != 0) printf("itrx_acq: %d points of %d gates, %d missed\n", points, group, points_missed);
  if (detail) {
    printf("itrx_acq: estimator frequency error rms %.3f%%, worst %.3f%%, %d gates above 0.1%%\n",
           100.0 * sqrt(estimate_square / cases), 100.0 * estimate_worst, estimate_over);
  }
  return 0;
}
