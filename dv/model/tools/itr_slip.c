// Timing loop slips on the accuracy run's sectors

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_acc.h"
#include "mk_model_chan.h"
#include "mk_model_front.h"
#include "mk_model_itrx.h"
#include "mk_model_w.h"

#define LINE_CHARS 512
#define RESET_CYCLES 4
#define ROW_LEAD 3
#define FLUSH_WORDS 400
#define WORDS_MAX 8000
#define BAUD_MAX (8 * WORDS_MAX)
#define TRACE_MAX (8 * (WORDS_MAX + FLUSH_WORDS))

// Channel of the accuracy run
#define LEAD_WORDS 8
#define TAIL_WORDS 40
#define GATE_TAIL 24
#define PRE_GATE_BITS 48
#define ADC_SCALE 24.0
#define CHAN_RATIO 1.02
#define CHAN_OFFSET 0.003
#define CHAN_PW50 2.5
#define CHAN_JITTER 0.02
#define CHAN_ASYM 0.05
#define CHAN_PHASE 0.5

// Zone settings of the accuracy run on top of the round-trip rows
#define BLR_SHIFT 6
#define AGC_TARGET 30
#define AGC_SHIFT 10
#define SM1_TOL 6

// Slip window: from the first clear word boundary after bit 256 to the last one 16 bits before
// the written bits end; a boundary is clear when no bit centre lies within a quarter bit of it
#define SLIP_FROM_BIT 256
#define SLIP_END_MARGIN 16
#define SLIP_CLEAR 0.25

static int fresh_noise;
static front_row_t rows[32];
static int row_seen[32];
static mkw_run_t wrun;

typedef struct {
  uint8_t bits[48000];
  int count;
} written_t;

static void fail(const char *text) {
  printf("itr_slip: FAIL %s\n", text);
  exit(1);
}

// Rows file of set 0: SET ROW HEX, word 0 in the last eight digits
static void read_rows(const char *path) {
  FILE *file = fopen(path, "r");
  char line[LINE_CHARS];
  if (!file) fail("cannot read the rows file");
  while (fgets(line, sizeof line, file)) {
    int set, row;
    char hex[64];
    if (line[0] == '#' || sscanf(line, "%d %d %63s", &set, &row, hex) != 3) continue;
    if (set != 0 || row < 0 || row >= 32 || front_row_parse(&rows[row], hex)) fail("bad row line");
    row_seen[row] = 1;
  }
  fclose(file);
  for (int r = 0; r < 26; r++) {
    if ((r <= 7 || (r >= 12 && r <= 22) || r >= 24) && !row_seen[r]) fail("a row of set 0 is missing");
  }
}

static void put_field(front_row_t *row, int low, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) row->word[bit / 32] |= mask;
    else row->word[bit / 32] &= ~mask;
  }
}

// Turn on the conditioning loops as the accuracy run does
static void set_zone(void) {
  put_field(&rows[1], 0, 4, BLR_SHIFT);
  put_field(&rows[1], 4, 1, 1);
  put_field(&rows[1], 24, 7, AGC_TARGET);
  put_field(&rows[1], 32, 4, AGC_SHIFT);
  put_field(&rows[1], 36, 1, 1);
  put_field(&rows[1], 56, 2, 0);
  put_field(&rows[3], 104, 4, SM1_TOL);
}

// Bits at the write pins for one sector seed
static void write_sector(uint64_t seed, written_t *out) {
  static uint32_t row_words[32][4];
  char message[256];
  mkw_rng_t rng;
  for (int r = 0; r < 32; r++) memcpy(row_words[r], rows[r].word, sizeof(row_words[r]));
  mkw_run_free(&wrun);
  memset(&wrun.gate, 0, sizeof(wrun.gate));
  mkw_gate_t *gate = &wrun.gate[0];
  mkw_zone_from_rows(&gate->zone, (const uint32_t(*)[4])row_words);
  gate->t = 0;
  gate->f = MKW_NEVER;
  gate->accepted = 1;
  gate->tag = 0x4800;
  wrun.gate_count = 1;
  mkw_rng_seed(&rng, seed);
  for (int k = 0; k < MKW_DATA_BEATS; k++) {
    mkw_beat_t *beat = &wrun.beat[k];
    beat->cycle = 2 + k;
    beat->data = mkw_rng_next(&rng);
    beat->user = k == 0 ? gate->tag : 0;
    beat->last = k == MKW_DATA_BEATS - 1;
  }
  wrun.beat_count = MKW_DATA_BEATS;
  if (mkw_run(&wrun, message, sizeof message)) fail(message);
  const mkw_sector_t *sector = &wrun.sector[0];
  out->count = 0;
  for (int64_t c = sector->t0; c < sector->t0 + sector->cycles; c++) {
    mkw_pins_t pins;
    mkw_pins_at(&wrun, c, &pins);
    for (int i = 0; i < pins.count; i++) {
      if (out->count >= (int)sizeof(out->bits)) fail("sector longer than expected");
      out->bits[out->count++] = (uint8_t)((pins.bits >> i) & 1);
    }
  }
}

// Read-back of one sector with the accuracy run's generator and seeds
static int render(const written_t *written, double snr, uint64_t seed, uint64_t *words, long *first, long *last) {
  static double wave[8 * WORDS_MAX];
  chan_rng_t rng;
  double period = CHAN_RATIO / (1.0 + CHAN_OFFSET);
  double sigma = pow(10.0, -snr / 20.0);
  int count = written->count - PRE_GATE_BITS;
  int length = (int)ceil(count * period / 8.0);
  int cycles = LEAD_WORDS + length + TAIL_WORDS;
  int samples = 8 * cycles;
  if (cycles > WORDS_MAX) fail("sector does not fit");
  chan_rng_seed(&rng, seed * 0x9E3779B97F4A7C15ull + 0x5EC7);

  // Start each sector at a hashed point of the generator. The accuracy run's seeding starts sector
  // s + 1 one draw after sector s, so its sectors share one noise sequence, shifted.
  if (fresh_noise) chan_rng_seed(&rng, chan_rng_next(&rng));
  memset(wave, 0, sizeof(double) * (size_t)samples);

  // Sum jittered Lorentzian transitions
  for (int i = 1; i < written->count; i++) {
    double amp = 0.5 * ((2.0 * written->bits[i] - 1.0) - (2.0 * written->bits[i - 1] - 1.0));
    double jitter = CHAN_JITTER * chan_rng_gauss(&rng);
    if (amp == 0.0) continue;
    int k = i - PRE_GATE_BITS;
    double where = (CHAN_PHASE + k - 0.5 + jitter) * period + 8.0 * LEAD_WORDS;
    int low = (int)floor(where - 40.0 * period);
    int high = (int)ceil(where + 40.0 * period) + 1;
    if (low < 0) low = 0;
    if (high > samples) high = samples;
    for (int n = low; n < high; n++) {
      double u = 2.0 * ((n - where) / period) / CHAN_PW50;
      wave[n] += amp / (1.0 + u * u);
    }
  }

  // Asymmetry, noise and the 6-bit ADC
  for (int c = 0; c < cycles; c++) {
    uint64_t word = 0;
    for (int lane = 0; lane < 8; lane++) {
      double w = wave[8 * c + lane];
      double y = w + CHAN_ASYM * w * w + sigma * chan_rng_gauss(&rng);
      double q = floor(ADC_SCALE * y + 0.5);
      if (q > 31) q = 31;
      if (q < -32) q = -32;
      word |= (uint64_t)((int)(4 * q) & 0xff) << (8 * lane);
    }
    words[c] = word;
  }
  *first = LEAD_WORDS;
  *last = LEAD_WORDS + length + GATE_TAIL - 1;
  return cycles;
}

// Bit centres of the gate before sample time t
static long centres_before(double t) {
  double period = CHAN_RATIO / (1.0 + CHAN_OFFSET);
  return (long)floor(t / period - CHAN_PHASE) + 1;
}

// Whether word boundary w of the gate lies clear of every bit centre
static int clear_boundary(long w) {
  double period = CHAN_RATIO / (1.0 + CHAN_OFFSET);
  double bits = 8.0 * w / period - CHAN_PHASE;
  return fabs(bits - floor(bits + 0.5)) >= SLIP_CLEAR;
}

// Net slip of the bit-exact loop: instants less bit centres, end against start
static long fixed_slip(const long long *trace, long count, long w1, long w2, double *rms, long *measured,
                       long *longest) {
  long before[2] = {0, 0};
  long w[2] = {w1, w2};
  double period = CHAN_RATIO / (1.0 + CHAN_OFFSET);
  double square = 0.0;
  long offset = 0;
  long n = 0;
  long run = 0;
  *longest = 0;
  for (int k = 0; k < 2; k++) {
    long long limit = (long long)(8 * w[k]) << ITRX_FRAC;
    for (long i = 0; i < count; i++) before[k] += trace[i] < limit;
  }

  // Timing error against the centre that the instant index names after the start boundary
  offset = centres_before(8.0 * w1) - before[0];
  for (long i = before[0]; i < before[1]; i++) {
    double t = ldexp((double)trace[i], -ITRX_FRAC);
    double centre = (CHAN_PHASE + (double)(i + offset)) * period;
    double error = (t - centre) / period;
    square += error * error;
    n++;

    // Longest run of instants nearer to another centre than the one they started on
    run = fabs(error) > 0.5 ? run + 1 : 0;
    if (run > *longest) *longest = run;
  }
  *rms = n ? sqrt(square / n) : 0.0;
  *measured = n;
  return (before[1] - centres_before(8.0 * w2)) - (before[0] - centres_before(8.0 * w1));
}

// Net slip of the double-precision loop from the instants of two gate prefixes
static long double_slip(const itr_chain_cfg_t *cfg, const double *samples, long w1, long w2) {
  static double baud[BAUD_MAX];
  long n1 = itr_chain_double(cfg, samples, (int)w1, baud, BAUD_MAX);
  long n2 = itr_chain_double(cfg, samples, (int)w2, baud, BAUD_MAX);
  return (n2 - centres_before(8.0 * w2)) - (n1 - centres_before(8.0 * w1));
}

static void usage(void) {
  fprintf(stderr,
          "usage: itr_slip --code DIR NAME --rows FILE --snr SNR --first N --count N --seed SEED\n"
          "                [--fresh-noise]\n"
          "  Runs sectors FIRST to FIRST + COUNT - 1 of the accuracy run through the bit-exact\n"
          "  conditioning and timing loop, the double-precision conditioning and loop, and the\n"
          "  double-precision loop on the bit-exact conditioning, and counts each loop's slips.\n"
          "  --fresh-noise draws each sector's jitter and noise from its own point of the generator.\n");
  exit(2);
}

int main(int argc, char **argv) {
  const char *code_dir = NULL, *code_name = NULL, *rows_path = NULL;
  double snr = 0.0;
  long first_sector = 0, sectors = 0;
  uint64_t seed = 0;
  static uint64_t words[WORDS_MAX];
  static written_t written;
  static itrx_t itr;
  static long long trace[TRACE_MAX];
  static double fixed_samples[8 * (WORDS_MAX + FLUSH_WORDS)];
  static double real_samples[8 * (WORDS_MAX + FLUSH_WORDS)];
  long slipped[3] = {0, 0, 0};
  double rms_sum = 0.0;
  long rms_count = 0;

  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--code") && i + 2 < argc) {
      code_dir = argv[++i];
      code_name = argv[++i];
    } else if (!strcmp(argv[i], "--rows") && i + 1 < argc) {
      rows_path = argv[++i];
    } else if (!strcmp(argv[i], "--snr") && i + 1 < argc) {
      snr = atof(argv[++i]);
    } else if (!strcmp(argv[i], "--first") && i + 1 < argc) {
      first_sector = atol(argv[++i]);
    } else if (!strcmp(argv[i], "--count") && i + 1 < argc) {
      sectors = atol(argv[++i]);
    } else if (!strcmp(argv[i], "--seed") && i + 1 < argc) {
      seed = strtoull(argv[++i], NULL, 0);
    } else if (!strcmp(argv[i], "--fresh-noise")) {
      fresh_noise = 1;
    } else {
      usage();
    }
  }
  if (!code_dir || !rows_path || sectors <= 0) usage();
  if (mkw_code_read(&wrun.code, code_dir, code_name) || mkw_code_check(&wrun.code)) fail("cannot read the code");
  read_rows(rows_path);
  set_zone();
  itrx_tables_init();

  itr_chain_cfg_t cfg;
  cfg.ratio = front_row_field(&rows[0], 0, 24) / 4194304.0;
  cfg.kp = (int)front_row_field(&rows[0], 48, 5);
  cfg.ki = (int)front_row_field(&rows[0], 53, 5);
  cfg.kp_frac = (int)front_row_field(&rows[0], 89, 2);
  cfg.ki_frac = (int)front_row_field(&rows[0], 91, 2);
  cfg.kp_acq = (int)front_row_field(&rows[0], 94, 5);
  cfg.ki_acq = (int)front_row_field(&rows[0], 99, 5);
  cfg.kp_acq_frac = (int)front_row_field(&rows[0], 104, 2);
  cfg.ki_acq_frac = (int)front_row_field(&rows[0], 106, 2);
  cfg.acq_len = (int)front_row_field(&rows[0], 108, 8);
  cfg.handover = (int)front_row_field(&rows[0], 58, 7);
  cfg.tap = front_row_signed(&rows[0], 65, 8);
  cfg.threshold = (int)front_row_field(&rows[0], 73, 8);
  printf("itr_slip: code %s, SNR %.3f dB, sectors %ld to %ld, KP %d, KI %d, %s noise\n", code_name, snr,
         first_sector, first_sector + sectors - 1, cfg.kp, cfg.ki, fresh_noise ? "fresh" : "accuracy run");

  for (long s = first_sector; s < first_sector + sectors; s++) {
    long first, last;
    uint64_t sector_seed = seed + (uint64_t)s;
    write_sector(sector_seed, &written);
    int word_count = render(&written, snr, sector_seed, words, &first, &last);
    long cycles = word_count + FLUSH_WORDS;

    // Bit-exact and double-precision conditioning of every word
    front_cond_t cond;
    cond_double_t cond_real;
    front_cond_zone_t zone;
    front_cond_reset(&cond);
    cond_double_reset(&cond_real);
    front_cond_zone(&zone, &rows[FRONT_ROW_COND]);
    for (long c = 0; c < cycles; c++) {
      int adc[FRONT_LANES], out[FRONT_LANES], flag, flag_valid;
      front_mark_t mark = {c == first, c == last + 1, 0, 0x4800, 0};
      uint64_t word = c < word_count ? words[c] : 0;
      if (c == first) {
        for (int r = 0; r < FRONT_ROWS; r++) front_cond_row(&cond, r, &rows[r]);
      }
      for (int l = 0; l < FRONT_LANES; l++) adc[l] = (int8_t)(word >> (8 * l)) >> 2;
      front_cond_word(&cond, adc, &mark, out, &flag, &flag_valid);
      for (int l = 0; l < FRONT_LANES; l++) fixed_samples[8 * c + l] = out[l];
      if (c < word_count) cond_double_word(&cond_real, c == first ? &zone : NULL, adc, &real_samples[8 * c]);
      else memset(&real_samples[8 * c], 0, sizeof(double) * FRONT_LANES);
    }

    // Bit-exact loop, tracing the gate's instants
    itrx_init(&itr, 1);
    itr.trace = trace;
    itr.trace_max = TRACE_MAX;
    for (long c = -RESET_CYCLES; c < cycles; c++) {
      itrx_in_t in;
      memset(&in, 0, sizeof(in));
      in.rst_n = c >= 0;
      if (c >= 0) {
        for (int l = 0; l < FRONT_LANES; l++)
          in.data[0] |= (uint64_t)((int)fixed_samples[8 * c + l] & 0xff) << (8 * l);
        in.start = c == first;
        in.stop = c == last + 1;
        in.tag = 0x4800;
        if (c == first - ROW_LEAD) {
          in.zrow_valid = 1;
          in.zrow_index = 0;
          memcpy(in.zrow_word, rows[0].word, sizeof(in.zrow_word));
        }
      }
      itrx_step(&itr, &in);
    }

    // Clear word boundaries after bit 256 and before the end of the written bits
    double period = CHAN_RATIO / (1.0 + CHAN_OFFSET);
    long end_bit = written.count - PRE_GATE_BITS - SLIP_END_MARGIN;
    long w1 = (long)ceil(SLIP_FROM_BIT * period / 8.0);
    long w2 = (long)floor((CHAN_PHASE + end_bit) * period / 8.0);
    while (!clear_boundary(w1)) w1++;
    while (!clear_boundary(w2)) w2--;
    if (w2 <= w1 || w2 > last - first + 1) fail("no slip window in the gate");

    double rms;
    long measured;
    long longest;
    long slip[3];
    slip[0] = fixed_slip(trace, itr.trace_count, w1, w2, &rms, &measured, &longest);
    slip[1] = double_slip(&cfg, &real_samples[8 * first], w1, w2);
    slip[2] = double_slip(&cfg, &fixed_samples[8 * first], w1, w2);
    for (int k = 0; k < 3; k++) slipped[k] += slip[k] != 0;
    if (slip[0] == 0) {
      rms_sum += rms * rms * measured;
      rms_count += measured;
    }
    printf("sector %ld snr %.3f slip fixed %ld double %ld double_on_fixed %ld rms_fixed %.5f away_fixed %ld\n", s,
           snr, slip[0], slip[1], slip[2], rms, longest);
    fflush(stdout);
  }
  printf("itr_slip: %ld sectors, slipped: bit-exact %ld, double %ld, double on bit-exact conditioning %ld, "
         "bit-exact rms %.4f bit over the sectors it did not slip\n",
         sectors, slipped[0], slipped[1], slipped[2], rms_count ? sqrt(rms_sum / rms_count) : 0.0);
  return 0;
}
