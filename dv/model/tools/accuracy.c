// Whole-chain accuracy: bit-exact read chain against the double-precision chain

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_acc.h"
#include "mk_model_chan.h"
#include "mk_model_dadapt.h"
#include "mk_model_det.h"
#include "mk_model_eng.h"
#include "mk_model_front.h"
#include "mk_model_itrx.h"
#include "mk_model_ldpc.h"
#include "mk_model_lms.h"
#include "mk_model_w.h"

#define SETS 1
#define PAYLOAD 32800
#define LINE_CHARS 512
#define RESET_CYCLES 4
#define ROW_LEAD 3
#define FLUSH_WORDS 400
#define WORDS_MAX 8000
#define BAUD_MAX (8 * WORDS_MAX)
#define BEATS_MAX 6000
#define KNOWN_ZERO 1e4

// Channel generator settings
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

// Zone settings on top of the round-trip rows
#define BLR_SHIFT 6
#define AGC_TARGET 30
#define AGC_SHIFT 10
#define MU_FIR 8
#define MU_TARGET 8
#define G_LIMIT 127
#define MU_PRED 10
#define MU_BIAS 10
#define SM1_TOL 6
#define QUAL_BREAKS 4
#define QUAL_EXT 16

enum { NOT_RUN = -1, OK = 0, NOT_CONVERGED = 1, CRC_BAD = 3, WRONG_DATA = 4, NO_SYNC = 5, SHORT = 6 };

static front_row_t rows[32];
static int row_seen[32];
static ldpc_code_t code;
static mkw_code_t wcode;
static mkw_run_t wrun;
static int transmitted;
static int k_bits;
static int verbose;

static void fail(const char *text) {
  printf("accuracy: FAIL %s\n", text);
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

// Turn on the conditioning loops and both adaptation loops
static void set_zone(void) {
  put_field(&rows[1], 0, 4, BLR_SHIFT);
  put_field(&rows[1], 4, 1, 1);
  put_field(&rows[1], 24, 7, AGC_TARGET);
  put_field(&rows[1], 32, 4, AGC_SHIFT);
  put_field(&rows[1], 36, 1, 1);
  put_field(&rows[1], 56, 2, 0);
  put_field(&rows[3], 104, 4, SM1_TOL);
  put_field(&rows[3], 112, 4, QUAL_BREAKS);
  put_field(&rows[3], 120, 5, QUAL_EXT);
  rows[8].word[0] = rows[8].word[1] = rows[8].word[2] = rows[8].word[3] = 0;
  put_field(&rows[8], 0, 4, MU_FIR);
  put_field(&rows[8], 4, 4, MU_TARGET);
  put_field(&rows[8], 10, 7, G_LIMIT);
  put_field(&rows[8], 17, 7, G_LIMIT);
  rows[23].word[0] = rows[23].word[1] = rows[23].word[2] = rows[23].word[3] = 0;
  put_field(&rows[23], 0, 4, MU_PRED);
  put_field(&rows[23], 4, 4, MU_BIAS);
}

// Detector parameters of the set, SM1 without gap or SM2
static void det_param_of(det_param_t *param) {
  if (front_det_zone(param, rows)) fail("the chain handles SM1 without gap or SM2 only");
}

// Sector written by the write path model: payload words and the bits at the pins
typedef struct {
  uint8_t bits[48000];
  int count;
  int header;
  uint16_t seed;
} written_t;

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
  out->header = sector->header_bits;
  out->seed = gate->zone.seed;
}

// Channel generator's read-back of one sector, rendered with the model's own generator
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
  // Start each sector at its own point of the generator, because consecutive seeds of the
  // splitmix sequence otherwise draw the same noise shifted by one draw
  chan_rng_seed(&rng, chan_rng_next(&rng));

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

// Descramble and check the CRC, and compare the payload with what was written
static int commit_status(const written_t *written, const uint8_t *decision, int converged) {
  static uint8_t payload[PAYLOAD];
  uint8_t bytes[4096];
  uint32_t crc = 0;
  int wrong = 0;
  for (int j = 0; j < PAYLOAD; j++) {
    payload[j] = decision[j];
    wrong |= decision[j] != written->bits[written->header + j];
  }
  mkw_scramble(written->seed, payload, PAYLOAD);
  memset(bytes, 0, sizeof bytes);
  for (int j = 0; j < 32768; j++) bytes[j / 8] |= (uint8_t)(payload[j] << (j % 8));
  for (int j = 0; j < 32; j++) crc |= (uint32_t)payload[32768 + j] << j;
  if (!converged) return NOT_CONVERGED;
  if (mkw_crc32(bytes, sizeof bytes) != crc) return CRC_BAD;
  return wrong ? WRONG_DATA : OK;
}

static int bit_of(int t) { return t < PAYLOAD ? t : t + k_bits - PAYLOAD; }

typedef struct {
  int status;
  int runs;
  int iterations;
} outcome_t;

// Frame one beat: follow sync and truncation, and return the codeword beats kept with their indices
static int frame_beat(front_frame_t *frame, const front_eq_beat_t *in, int *sync, int *trunc, int *beats,
                      front_cw_beat_t kept[2], int at[2]) {
  front_cw_beat_t cw[2];
  front_event_t events[2];
  int emitted = 0;
  int taken = 0;
  int event_count = front_frame_beat(frame, in, code.mb, cw, &emitted, events);
  for (int e = 0; e < event_count; e++) {
    if (events[e].kind == FRONT_EVENT_SYNC) {
      *sync = 1;
      *beats = 0;
    }
    if (events[e].kind == FRONT_EVENT_TRUNC) *trunc = 1;
  }
  for (int k = 0; k < emitted; k++) {
    if (!*sync || cw[k].closing) continue;
    if (cw[k].first) *beats = 0;
    if (*beats >= BEATS_MAX) fail("too many codeword beats");
    kept[taken] = cw[k];
    at[taken++] = (*beats)++;
  }
  return taken;
}

// Bit-exact chain: conditioning, timing recovery, equalizer with LMS, framing, line detector
// with its adaptation, and the engine with one global allowance
static void fixed_chain(const uint64_t *words, int word_count, long first, long last, const written_t *written,
                        outcome_t *result) {
  static front_cond_t cond;
  static itrx_t itr;
  static front_eq_t eq;
  static front_frame_t frame;
  static dadapt_t adapt;
  static uint64_t conditioned[WORDS_MAX + FLUSH_WORDS];
  static det_beat_t det[BEATS_MAX];
  static long slot[BEATS_MAX];
  static eng_samples_t kept;
  static int llr[LDPC_NB_MAX * LDPC_Z_MAX];
  static uint8_t decision[LDPC_NB_MAX * LDPC_Z_MAX];
  static det_beat_t stream[2 * BEATS_MAX];
  static int out[16 * BEATS_MAX];
  long cycles = word_count + FLUSH_WORDS;
  int sync = 0, trunc = 0, beats = 0, cap_taken = 0;
  front_eq_cap_t cap;
  memset(&cap, 0, sizeof(cap));

  front_cond_reset(&cond);
  itrx_init(&itr, 1);
  front_eq_reset(&eq, 1);
  eq.adapt_enable = 1;
  front_frame_reset(&frame);
  memset(&kept, 0, sizeof(kept));

  // Condition every word
  for (long c = 0; c < cycles; c++) {
    int adc[FRONT_LANES], conditioned_lanes[FRONT_LANES], flag, flag_valid;
    front_mark_t mark = {c == first, c == last + 1, 0, 0x4800, 0};
    uint64_t word = c < word_count ? words[c] : 0;
    if (c == first) {
      for (int r = 0; r < FRONT_ROWS; r++) front_cond_row(&cond, r, &rows[r]);
    }
    for (int l = 0; l < FRONT_LANES; l++) adc[l] = (int8_t)(word >> (8 * l)) >> 2;
    front_cond_word(&cond, adc, &mark, conditioned_lanes, &flag, &flag_valid);
    conditioned[c] = 0;
    for (int l = 0; l < FRONT_LANES; l++) conditioned[c] |= (uint64_t)(conditioned_lanes[l] & 0xff) << (8 * l);
  }

  // Timing recovery, equalizer and framing cycle by cycle
  for (long c = -RESET_CYCLES; c < cycles; c++) {
    itrx_in_t in;
    memset(&in, 0, sizeof(in));
    in.rst_n = c >= 0;
    if (c >= 0) {
      in.data[0] = conditioned[c];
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
    if (c < 0 || !itr.out.valid) continue;

    int x[FRONT_READERS][FRONT_LANES] = {{0}};
    front_mark_t mark = {itr.out.start, itr.out.stop, (int)itr.out.set, (int)itr.out.tag, (int)itr.out.record};
    for (int l = 0; l < FRONT_LANES; l++) x[0][l] = (int8_t)(itr.out.data[0] >> (8 * l));
    if (mark.start) {
      for (int r = 0; r < FRONT_ROWS; r++) {
        front_eq_row(&eq, r, &rows[r]);
        front_frame_row(&frame, r, &rows[r]);
      }
    }
    front_eq_beat_t eq_out;
    front_energy_t energy[8];
    int energy_count = 0;
    if (!front_eq_beat(&eq, x, itr.out.erase[0], &mark, &eq_out, energy, &energy_count)) continue;
    if (eq.cap.valid && !cap_taken) {
      cap = eq.cap;
      cap_taken = 1;
    }

    front_cw_beat_t cw[2];
    int at[2];
    int taken = frame_beat(&frame, &eq_out, &sync, &trunc, &beats, cw, at);
    for (int k = 0; k < taken; k++) {
      det_beat_t *beat = &det[at[k]];
      memset(beat, 0, sizeof(*beat));
      beat->valid = 1;
      beat->start = cw[k].first;
      beat->stop = cw[k].last;
      for (int l = 0; l < FRONT_LANES; l++) {
        beat->y[l] = cw[k].y[l];
        beat->erase[l] = (cw[k].erase >> l) & 1;
        if (at[k] < ENG_BEATS_MAX) kept.x[at[k]][0][l] = (int8_t)cw[k].x[0][l];
      }
      if (at[k] < ENG_BEATS_MAX) kept.erase[at[k]] = (uint8_t)cw[k].erase;
      slot[at[k]] = c;
    }
  }
  memset(result, 0, sizeof(*result));
  if (verbose) {
    printf("  fixed framing: qualified beat %d, found %d, mark %d, position %d, mismatches %d, beats %d\n",
           frame.info.qualified_beat, frame.info.found, frame.info.mark, frame.info.position, frame.info.mismatches,
           beats);
  }
  if (!sync) {
    result->status = NO_SYNC;
    return;
  }
  if (trunc || beats != eng_beats(&code)) {
    result->status = SHORT;
    return;
  }
  if (!cap_taken) fail("the equalizer closed no gate");

  // Line detector on the slots, holes in between
  eng_area_t area;
  memset(&area, 0, sizeof(area));
  det_param_of(&area.det);
  long base = slot[0] - (slot[0] & 3);
  long span = slot[beats - 1] - base + 1;
  if (span > 2 * BEATS_MAX) fail("detector span too long");
  memset(stream, 0, sizeof(det_beat_t) * (size_t)span);
  for (int b = 0; b < beats; b++) stream[slot[b] - base] = det[b];
  if (det_fixed_run(stream, (int)span, &area.det, 1, out)) fail("detector model failed");
  for (int j = 0; j < code.nb * code.z; j++) llr[j] = 31;
  for (int b = 0; b + 1 < beats; b++) {
    for (int l = 0; l < 8; l++) llr[bit_of(8 * b + l)] = out[8 * (slot[b] - base) + l];
  }

  if (verbose) {
    int errors = 0;
    double magnitude = 0.0;
    for (int t = 0; t < 8 * (beats - 1); t++) {
      errors += (llr[bit_of(t)] < 0) != written->bits[written->header + t];
      magnitude += abs(llr[bit_of(t)]);
    }
    printf("  fixed line detector: %d bit errors, mean |LLR| %.2f\n", errors, magnitude / (8.0 * (beats - 1)));
  }

  // Detector adaptation on the line detector's beats
  dadapt_rows_t det_rows;
  dadapt_reset(&adapt);
  for (int r = 0; r < DADAPT_ROWS; r++) {
    dadapt_row(&adapt, DADAPT_ROW_FIRST + r, rows[DADAPT_ROW_FIRST + r].word, 0, 0);
    memcpy(&det_rows.word[4 * r], rows[DADAPT_ROW_FIRST + r].word, sizeof(uint32_t) * 4);
  }
  dadapt_row(&adapt, DADAPT_ROW_CTRL, rows[DADAPT_ROW_CTRL].word, 0, 0);
  dadapt_mark(&adapt, 0, &det_rows, rows[DADAPT_ROW_TARGET].word);
  for (int b = 0; b < beats; b++) {
    dadapt_beat_t beat;
    memset(&beat, 0, sizeof(beat));
    beat.start = b == 0;
    beat.stop = b == beats - 1;
    for (int l = 0; l < 8; l++) {
      beat.llr[l] = out[8 * (slot[b] - base) + l];
      beat.y[l] = det[b].y[l];
    }
    dadapt_beat(&adapt, &beat, 1);
    if (beat.stop && !adapt.cap.valid) fail("the detector adaptation captured nothing");
  }
  for (int c = 0; c < DET_CONDITIONS; c++) {
    dadapt_cond_t value;
    dadapt_cond_get(&adapt.cap.rows, c, &value);
    area.det.cond[c] = (det_cond_t){value.p[0], value.p[1], value.p[2], value.bias, value.weight, value.offset};
  }

  // Parameter area from the captures, then the engine
  memcpy(area.tap, cap.tap, sizeof(area.tap));
  area.det.g1 = cap.g1;
  area.det.g2 = cap.g2;
  area.seed = (int)front_row_field(&rows[24], 0, 16);
  area.iter_limit = (int)front_row_field(&rows[25], 0, 8);
  area.global_limit = (int)front_row_field(&rows[25], 76, 3);
  kept.readers = 1;
  kept.beats = beats;
  eng_result_t run;
  if (eng_run(&code, llr, &kept, &area, 0, area.global_limit, 0, &run, decision)) fail("engine model failed");
  result->runs = run.runs;
  for (int r = 0; r < run.runs; r++) result->iterations += run.iterations[r];
  result->status = commit_status(written, decision, run.converged[run.runs - 1]);
}

// Double-precision chain of the same algorithms
static void double_chain(const uint64_t *words, int word_count, long first, long last, const written_t *written,
                         outcome_t *result) {
  static double conditioned[8 * (WORDS_MAX + FLUSH_WORDS)];
  static double baud[BAUD_MAX + 64];
  static double equalized[BAUD_MAX + 64];
  static int bits_of_beat[BAUD_MAX / 8 + 8];
  static front_mark_t marks[BAUD_MAX / 8 + 8];
  static long index[8 * BEATS_MAX];
  static double y_cw[8 * BEATS_MAX];
  static double x_cw[8 * BEATS_MAX];
  static double llr[8 * BEATS_MAX];
  static double channel[LDPC_NB_MAX * LDPC_Z_MAX];
  static uint8_t decision[LDPC_NB_MAX * LDPC_Z_MAX];
  static lms_eq_double_t eq;
  static front_frame_t frame;
  cond_double_t cond;
  front_cond_zone_t zone;
  memset(result, 0, sizeof(*result));

  // Conditioning over every word, the gate's fields from its first word
  cond_double_reset(&cond);
  front_cond_zone(&zone, &rows[FRONT_ROW_COND]);
  if (zone.ta_en || zone.drop_en) fail("the double-precision chain has no erasure detectors");
  for (long c = 0; c < word_count; c++) {
    int adc[FRONT_LANES];
    for (int l = 0; l < FRONT_LANES; l++) adc[l] = (int8_t)(words[c] >> (8 * l)) >> 2;
    cond_double_word(&cond, c == first ? &zone : NULL, adc, &conditioned[8 * c]);
  }

  // Timing recovery over the gate
  itr_chain_cfg_t itr;
  itr.ratio = front_row_field(&rows[0], 0, 24) / 4194304.0;
  itr.kp = (int)front_row_field(&rows[0], 48, 5);
  itr.ki = (int)front_row_field(&rows[0], 53, 5);
  itr.kp_frac = (int)front_row_field(&rows[0], 89, 2);
  itr.ki_frac = (int)front_row_field(&rows[0], 91, 2);
  itr.kp_acq = (int)front_row_field(&rows[0], 94, 5);
  itr.ki_acq = (int)front_row_field(&rows[0], 99, 5);
  itr.kp_acq_frac = (int)front_row_field(&rows[0], 104, 2);
  itr.ki_acq_frac = (int)front_row_field(&rows[0], 106, 2);
  itr.acq_len = (int)front_row_field(&rows[0], 108, 8);
  itr.handover = (int)front_row_field(&rows[0], 58, 7);
  itr.tap = front_row_signed(&rows[0], 65, 8);
  itr.threshold = (int)front_row_field(&rows[0], 73, 8);
  int count = itr_chain_double(&itr, &conditioned[8 * first], (int)(last - first + 1), baud, BAUD_MAX);
  int in_beats = (count + 7) / 8;
  for (int i = count; i < 8 * in_beats + 8; i++) baud[i] = 0.0;

  // Equalizer with LMS, a flush beat after the stop beat
  lms_eq_load_t load;
  memset(&load, 0, sizeof(load));
  front_eq_zone(&load.zone, &rows[FRONT_ROW_FIR]);
  front_lms_zone(&load.lms, &rows[FRONT_ROW_EQ_ADAPT]);
  load.adapt = 1;
  lms_eq_double_reset(&eq, 1);
  int out_beats = 0;
  for (int b = 0; b <= in_beats; b++) {
    double x[FRONT_READERS][FRONT_LANES] = {{0.0}};
    front_mark_t mark = {b == 0, b == in_beats - 1, 0, 0x4800, 0};
    if (b == in_beats) mark.stop = 0;
    for (int l = 0; l < FRONT_LANES; l++) x[0][l] = baud[8 * b + l];
    marks[b] = mark;
    double y[FRONT_LANES];
    int bits;
    if (lms_eq_double_beat(&eq, x, &mark, &load, y, &bits)) {
      for (int l = 0; l < FRONT_LANES; l++) equalized[8 * out_beats + l] = y[l];
      bits_of_beat[out_beats] = bits;
      out_beats++;
    }
  }
  if (eq.gate_open) fail("the double-precision equalizer did not close");

  // Framing on the double-precision decisions, carrying sample indices in place of samples
  front_frame_reset(&frame);
  for (int r = 0; r < FRONT_ROWS; r++) front_frame_row(&frame, r, &rows[r]);
  int sync = 0, trunc = 0, beats = 0;
  for (int b = 0; b < out_beats; b++) {
    front_eq_beat_t in;
    memset(&in, 0, sizeof(in));
    for (int l = 0; l < FRONT_LANES; l++) in.y[l] = 8 * b + l;
    in.y_known = 1;
    in.bits = bits_of_beat[b];
    in.bits_known = 0xff;
    in.mark = marks[b];
    front_cw_beat_t cw[2];
    int at[2];
    int taken = frame_beat(&frame, &in, &sync, &trunc, &beats, cw, at);
    for (int k = 0; k < taken; k++) {
      for (int l = 0; l < FRONT_LANES; l++) index[8 * at[k] + l] = cw[k].y[l];
    }
  }
  if (verbose) {
    printf("  double framing: qualified beat %d, found %d, mark %d, position %d, mismatches %d, beats %d, baud %d\n",
           frame.info.qualified_beat, frame.info.found, frame.info.mark, frame.info.position, frame.info.mismatches,
           beats, count);
  }
  if (!sync) {
    result->status = NO_SYNC;
    return;
  }
  if (trunc || beats != eng_beats(&code)) {
    result->status = SHORT;
    return;
  }
  for (long k = 0; k < 8L * beats; k++) {
    if (index[k] < 0 || index[k] >= 8L * out_beats || (k > 0 && index[k] != index[k - 1] + 1)) {
      fail("framing did not carry consecutive sample indices");
    }
    y_cw[k] = equalized[index[k]];
    x_cw[k] = baud[index[k]];
  }

  // Line detector with the programmed fields, then its adaptation
  det_param_t fixed_param;
  det_real_param_t line, adapted;
  det_param_of(&fixed_param);
  det_real_from_fixed(&line, &fixed_param);
  det_real_run(&line, y_cw, NULL, beats, llr);
  adapted = line;
  if (verbose) {
    int errors = 0;
    double magnitude = 0.0;
    for (int t = 0; t < 8 * (beats - 1); t++) {
      errors += (llr[t] < 0) != written->bits[written->header + t];
      magnitude += fabs(llr[t]);
    }
    printf("  double line detector: %d bit errors, mean |LLR| %.2f\n", errors, magnitude / (8.0 * (beats - 1)));
  }
  det_adapt_real_ctrl_t ctrl = {(int)front_row_field(&rows[23], 0, 4), (int)front_row_field(&rows[23], 4, 4),
                                (int)front_row_field(&rows[23], 8, 1), (int)front_row_field(&rows[23], 9, 1)};
  det_adapt_real_sector(&adapted, &ctrl, y_cw, llr, beats);
  adapted.g1 = eq.closed_g[0];
  adapted.g2 = eq.closed_g[1];

  // Engine with the sector's captured values
  for (int j = 0; j < code.nb * code.z; j++) channel[j] = KNOWN_ZERO;
  for (int b = 0; b + 1 < beats; b++) {
    for (int l = 0; l < 8; l++) channel[bit_of(8 * b + l)] = llr[8 * b + l];
  }
  eng_real_result_t run;
  int limit = (int)front_row_field(&rows[25], 0, 8);
  int globals = (int)front_row_field(&rows[25], 76, 3);
  if (eng_real_run(&code, channel, x_cw, beats, eq.closed_h[0], &adapted, limit < 1 ? 1 : limit, globals, &run,
                   decision)) {
    fail("double-precision engine failed");
  }
  result->runs = run.runs;
  result->iterations = run.iterations;
  result->status = commit_status(written, decision, run.converged);
}

// Merge result lines and find each path's crossing of the target failure rate
#define POINTS_MAX 32

typedef struct {
  double snr;
  long sectors;
  long failed[2];
  long sync_missed[2];
  long both_synced;
  long failed_synced[2];
  long global_ok[2];
  uint8_t *flags;
  int8_t *status[2];
  int8_t *runs[2];
} point_t;

// Flags of one sector in the merge
#define FLAG_FIXED_FAILED 1
#define FLAG_DOUBLE_FAILED 2
#define FLAG_BOTH_SYNCED 4
#define RESAMPLES 1000

static int crossing(const point_t *points, int count, int path, int synced, double target, double *snr,
                    int *half, int *below, int *above) {
  for (int i = 0; i + 1 < count; i++) {
    double n0 = synced ? points[i].both_synced : points[i].sectors;
    double n1 = synced ? points[i + 1].both_synced : points[i + 1].sectors;
    double f0 = synced ? points[i].failed_synced[path] : points[i].failed[path];
    double f1 = synced ? points[i + 1].failed_synced[path] : points[i + 1].failed[path];
    if (n0 <= 0 || n1 <= 0) return -1;
    double r0 = f0 / n0;
    double r1 = (f1 > 0 ? f1 : 0.5) / n1;
    if (!(r0 >= target && r1 < target)) continue;
    *half = f1 == 0;
    *below = i + 1;
    *above = count - i - 1;
    *snr = points[i].snr + (log10(target) - log10(r0)) / (log10(r1) - log10(r0)) * (points[i + 1].snr - points[i].snr);
    return 0;
  }
  return -1;
}

static int merge(int argc, char **argv) {
  double target = atof(argv[2]);
  double limit = atof(argv[3]);
  long expected = atol(argv[4]);
  point_t points[POINTS_MAX];
  int count = 0;
  long lines = 0;
  memset(points, 0, sizeof(points));
  for (int f = 5; f < argc; f++) {
    FILE *file = fopen(argv[f], "r");
    char line[LINE_CHARS];
    if (!file) fail("cannot read a result file");
    while (fgets(line, sizeof line, file)) {
      double snr;
      long sector;
      int status[2], runs[2], iterations[2];
      if (line[0] == '#') continue;
      if (sscanf(line, "sector %ld snr %lf fixed %d %d %d double %d %d %d", &sector, &snr, &status[0], &runs[0],
                 &iterations[0], &status[1], &runs[1], &iterations[1]) != 8) {
        fail("unparsed result line");
      }
      int p = 0;
      while (p < count && fabs(points[p].snr - snr) > 1e-9) p++;
      if (p == count) {
        if (count == POINTS_MAX) fail("too many SNR points");
        points[count].flags = calloc((size_t)expected, 1);
        for (int path = 0; path < 2; path++) {
          points[count].status[path] = malloc((size_t)expected);
          points[count].runs[path] = calloc((size_t)expected, 1);
          if (!points[count].status[path] || !points[count].runs[path]) fail("no memory");
          memset(points[count].status[path], NOT_RUN, (size_t)expected);
        }
        if (!points[count].flags) fail("no memory");
        points[count++].snr = snr;
      }

      // Take each chain's outcome from the last file that gives it
      if (sector < 0 || sector >= expected) fail("sector number outside the run");
      for (int path = 0; path < 2; path++) {
        if (status[path] == NOT_RUN) continue;
        points[p].status[path][sector] = (int8_t)status[path];
        points[p].runs[path][sector] = (int8_t)runs[path];
      }
      lines++;
    }
    fclose(file);
  }

  // Count every sector that has both outcomes
  for (int p = 0; p < count; p++) {
    point_t *point = &points[p];
    for (long sector = 0; sector < expected; sector++) {
      int status[2] = {point->status[0][sector], point->status[1][sector]};
      if (status[0] == NOT_RUN || status[1] == NOT_RUN) continue;
      int both = status[0] != NO_SYNC && status[1] != NO_SYNC;
      point->flags[sector] = (uint8_t)((status[0] != OK ? FLAG_FIXED_FAILED : 0) |
                                       (status[1] != OK ? FLAG_DOUBLE_FAILED : 0) | (both ? FLAG_BOTH_SYNCED : 0));
      point->sectors++;
      point->both_synced += both;
      for (int path = 0; path < 2; path++) {
        point->failed[path] += status[path] != OK;
        point->sync_missed[path] += status[path] == NO_SYNC;
        if (both) point->failed_synced[path] += status[path] != OK;
        point->global_ok[path] += status[path] == OK && point->runs[path][sector] > 1;
      }
    }
  }
  if (count < 2) fail("fewer than two SNR points");

  // Sort the points by SNR
  for (int i = 1; i < count; i++) {
    for (int j = i; j > 0 && points[j].snr < points[j - 1].snr; j--) {
      point_t swap = points[j];
      points[j] = points[j - 1];
      points[j - 1] = swap;
    }
  }
  printf("accuracy: %ld result lines in %d points\n", lines, count);
  printf("accuracy: SNR sectors, then failed, sync missed and delivered after the global iteration, bit-exact "
         "and double\n");
  for (int i = 0; i < count; i++) {
    printf("accuracy: %.3f %ld  %ld %ld %ld  %ld %ld %ld\n", points[i].snr, points[i].sectors, points[i].failed[0],
           points[i].sync_missed[0], points[i].global_ok[0], points[i].failed[1], points[i].sync_missed[1],
           points[i].global_ok[1]);
  }

  int errors = 0;
  int partial = 0;
  for (int i = 0; i < count; i++) {
    if (points[i].sectors != expected) {
      partial++;
      printf("accuracy: FAIL partial run, %ld of %ld sectors at %.3f dB\n", points[i].sectors, expected, points[i].snr);
      errors++;
    }
  }
  for (int synced = 0; synced < 2; synced++) {
    double snr[2];
    int half[2] = {0, 0};
    int below[2], above[2];
    const char *label = synced ? "synced sectors only" : "every sector";
    if (crossing(points, count, 0, synced, target, &snr[0], &half[0], &below[0], &above[0]) ||
        crossing(points, count, 1, synced, target, &snr[1], &half[1], &below[1], &above[1])) {
      printf("accuracy: FAIL %s, no pair of points brackets the failure rate %g for both paths\n", label, target);
      errors++;
      continue;
    }

    // Require two points on either side of each crossing
    for (int path = 0; path < 2; path++) {
      if (synced || (below[path] >= 2 && above[path] >= 2)) continue;
      printf("accuracy: FAIL %s, %s crossing has %d points below and %d above, fewer than two on a side\n", label,
             path ? "double" : "bit-exact", below[path], above[path]);
      errors++;
    }
    double gap = snr[0] - snr[1];
    printf("accuracy: %s, double %.3f dB%s, fixed %.3f dB%s, gap %.3f dB, limit %.2f dB, %s\n", label, snr[1],
           half[1] ? " (upper point without failure)" : "", snr[0], half[0] ? " (upper point without failure)" : "",
           gap, limit, gap <= limit ? "within" : "MISSED");
    if (!synced && gap > limit) errors++;
  }

  // Resample the sectors, the same draw at every point, for the spread of each gap
  if (!partial) {
    chan_rng_t rng;
    static point_t draw[POINTS_MAX];
    static long *picks;
    chan_rng_seed(&rng, 2718);
    picks = malloc(sizeof(long) * (size_t)expected);
    if (!picks) fail("no memory");
    for (int synced = 0; synced < 2; synced++) {
      double sum = 0.0, square = 0.0;
      double *gaps = malloc(sizeof(double) * RESAMPLES);
      int found = 0;
      for (int r = 0; r < RESAMPLES; r++) {
        for (long k = 0; k < expected; k++) picks[k] = (long)(chan_rng_next(&rng) % (uint64_t)expected);
        for (int i = 0; i < count; i++) {
          memset(&draw[i], 0, sizeof(draw[i]));
          draw[i].snr = points[i].snr;
          for (long k = 0; k < expected; k++) {
            uint8_t flag = points[i].flags[picks[k]];
            int both = (flag & FLAG_BOTH_SYNCED) != 0;
            draw[i].sectors++;
            draw[i].both_synced += both;
            draw[i].failed[0] += (flag & FLAG_FIXED_FAILED) != 0;
            draw[i].failed[1] += (flag & FLAG_DOUBLE_FAILED) != 0;
            draw[i].failed_synced[0] += both && (flag & FLAG_FIXED_FAILED);
            draw[i].failed_synced[1] += both && (flag & FLAG_DOUBLE_FAILED);
          }
        }
        double snr[2];
        int half[2], below[2], above[2];
        if (crossing(draw, count, 0, synced, target, &snr[0], &half[0], &below[0], &above[0]) ||
            crossing(draw, count, 1, synced, target, &snr[1], &half[1], &below[1], &above[1])) {
          continue;
        }
        gaps[found++] = snr[0] - snr[1];
        sum += snr[0] - snr[1];
        square += (snr[0] - snr[1]) * (snr[0] - snr[1]);
      }
      for (int i = 1; i < found; i++) {
        for (int j = i; j > 0 && gaps[j] < gaps[j - 1]; j--) {
          double swap = gaps[j];
          gaps[j] = gaps[j - 1];
          gaps[j - 1] = swap;
        }
      }
      if (found > 1) {
        double mean = sum / found;
        printf("accuracy: %s, gap over %d of %d resamples: standard deviation %.3f dB, 5 %% to 95 %% %.3f to %.3f dB\n",
               synced ? "synced sectors only" : "every sector", found, RESAMPLES,
               sqrt(square / found - mean * mean), gaps[found / 20], gaps[found - 1 - found / 20]);
      }
      free(gaps);
    }
    free(picks);
  }
  printf("PASS: %d\n", errors);
  return errors ? 1 : 0;
}

// Failures by kind from verbose result files: missed sync mark, slip of the timing loop, or other
#define SLIP_ERRORS 5000
#define KIND_POINTS 8

typedef struct {
  double snr;
  long sectors;
  long failed[2];
  long missed[2];
  long unqualified[2];
  long slipped[2];
  long other[2][8];
} kind_point_t;

static int kinds(int argc, char **argv) {
  long expected = atol(argv[2]);
  kind_point_t points[KIND_POINTS];
  int count = 0;
  int errors = 0;
  static const char *names[8] = {"OK", "not converged", "", "CRC", "wrong data", "no sync", "wrong length", ""};
  memset(points, 0, sizeof(points));
  for (int f = 3; f < argc; f++) {
    FILE *file = fopen(argv[f], "r");
    char line[LINE_CHARS];
    long detector[2] = {-1, -1};
    int qualified[2] = {-1, -1};
    if (!file) fail("cannot read a result file");
    while (fgets(line, sizeof line, file)) {
      double snr, magnitude;
      long sector, errors_seen;
      int status[2], runs[2], iterations[2];

      // Keep the line detector errors of each chain until the sector line
      if (sscanf(line, "  fixed line detector: %ld bit errors, mean |LLR| %lf", &errors_seen, &magnitude) == 2) {
        detector[0] = errors_seen;
        continue;
      }
      if (sscanf(line, "  double line detector: %ld bit errors, mean |LLR| %lf", &errors_seen, &magnitude) == 2) {
        detector[1] = errors_seen;
        continue;
      }
      // Keep whether each chain qualified the preamble
      int beat;
      if (sscanf(line, "  fixed framing: qualified beat %d", &beat) == 1) {
        qualified[0] = beat >= 0;
        continue;
      }
      if (sscanf(line, "  double framing: qualified beat %d", &beat) == 1) {
        qualified[1] = beat >= 0;
        continue;
      }
      if (sscanf(line, "sector %ld snr %lf fixed %d %d %d double %d %d %d", &sector, &snr, &status[0], &runs[0],
                 &iterations[0], &status[1], &runs[1], &iterations[1]) != 8) {
        fail("unparsed line in a verbose result file");
      }

      // Count the sector at its point
      int p = 0;
      while (p < count && fabs(points[p].snr - snr) > 1e-9) p++;
      if (p == count) {
        if (count == KIND_POINTS) fail("too many SNR points");
        points[count++].snr = snr;
      }
      points[p].sectors++;
      for (int path = 0; path < 2; path++) {
        if (status[path] < OK || status[path] > SHORT) fail("sector without both outcomes in a verbose file");
        if (status[path] == OK) continue;
        points[p].failed[path]++;
        if (status[path] == NO_SYNC) {
          if (qualified[path] < 0) fail("sector without its framing line in a verbose file");
          points[p].missed[path]++;
          points[p].unqualified[path] += !qualified[path];
        }
        else if (detector[path] > SLIP_ERRORS) points[p].slipped[path]++;
        else points[p].other[path][status[path]]++;
      }
      detector[0] = detector[1] = -1;
      qualified[0] = qualified[1] = -1;
    }
    fclose(file);
  }
  if (!count) fail("no sector in the verbose result files");

  // Print each point with both chains
  for (int i = 1; i < count; i++) {
    for (int j = i; j > 0 && points[j].snr < points[j - 1].snr; j--) {
      kind_point_t swap = points[j];
      points[j] = points[j - 1];
      points[j - 1] = swap;
    }
  }
  for (int p = 0; p < count; p++) {
    if (points[p].sectors != expected) {
      printf("accuracy: FAIL partial run, %ld of %ld sectors at %.3f dB\n", points[p].sectors, expected,
             points[p].snr);
      errors++;
    }
    for (int path = 0; path < 2; path++) {
      long failed = points[p].failed[path];
      long others = failed - points[p].missed[path] - points[p].slipped[path];
      printf("accuracy: kinds %.3f dB %s, %ld of %ld failed: missed sync %ld (%.1f %%, %ld with the preamble "
             "not qualified), slip %ld (%.1f %%), other %ld (%.1f %%)",
             points[p].snr, path ? "double" : "bit-exact", failed, points[p].sectors, points[p].missed[path],
             failed ? 100.0 * points[p].missed[path] / failed : 0.0, points[p].unqualified[path],
             points[p].slipped[path],
             failed ? 100.0 * points[p].slipped[path] / failed : 0.0, others,
             failed ? 100.0 * others / failed : 0.0);
      for (int s = 0; s < 8; s++) {
        if (points[p].other[path][s]) printf(", %s %ld", names[s], points[p].other[path][s]);
      }
      printf("\n");
    }
  }
  printf("PASS: %d\n", errors);
  return errors ? 1 : 0;
}

// Checks of the double-precision stages against the model's own references
static int check(void) {
  int errors = 0;
  chan_rng_t rng;
  chan_rng_seed(&rng, 4242);

  // Kept-state min-sum against the one-shot decoder on the same LLRs, at 3.0 and 4.0 dB. Both run
  // the same layered loop, so this checks the loading and clearing of the kept state.
  {
    int n = code.nb * code.z;
    uint8_t *info = calloc((size_t)k_bits, 1);
    uint8_t *codeword = malloc((size_t)n);
    uint8_t *first = malloc((size_t)n);
    uint8_t *second = malloc((size_t)n);
    double *channel = malloc(sizeof(double) * (size_t)n);
    ldpc_double_cfg_t cfg = {LDPC_DOUBLE_MINSUM, 0.75, 20};
    ldpc_real_state_t state;
    int differ = 0, converged = 0;
    if (ldpc_real_new(&state, &code, 0.75)) fail("no memory");
    for (int frame = 0; frame < 20; frame++) {
      for (int j = 0; j < PAYLOAD; j++) info[j] = (uint8_t)(chan_rng_next(&rng) & 1);
      ldpc_encode(&code, info, codeword);
      ldpc_awgn_llr(&code, &rng, ldpc_sigma_for_ebn0(&code, frame < 10 ? 3.0 : 4.0), codeword, channel);
      ldpc_result_t reference = ldpc_decode_double(&code, &cfg, channel, first);
      ldpc_real_load(&state, channel);
      ldpc_result_t result = ldpc_real_run(&state, 20, second);
      converged += result.converged;
      if (reference.iterations != result.iterations || reference.converged != result.converged ||
          memcmp(first, second, (size_t)n)) {
        differ++;
      }
    }
    printf("accuracy: check min-sum, %d of 20 frames differ from ldpc_decode_double, %d converged\n", differ,
           converged);
    errors += differ > 0;
    ldpc_real_free(&state);
    free(info);
    free(codeword);
    free(first);
    free(second);
    free(channel);
  }

  // Real-valued detector against the bit-exact detector on the same quantized samples
  {
    enum { BITS = 40000, BEATS = BITS / 8 };
    static uint8_t bits[BITS];
    static int y[BITS];
    static double y_real[BITS];
    static double llr[BITS];
    static int out[BITS];
    static det_beat_t beats[BEATS];
    chan_pr_t pr = {38, 12, 0.40, 0.5, 0.40};
    uint8_t prefix[2] = {0, 0};
    det_param_t param;
    det_real_param_t real;
    memset(&param, 0, sizeof(param));
    param.g1 = pr.g1;
    param.g2 = pr.g2;
    for (int pass = 0; pass < 2; pass++) {
      for (int k = 0; k < BITS; k++) bits[k] = (uint8_t)(chan_rng_next(&rng) & 1);
      chan_pr_run(&pr, &rng, bits, BITS, prefix, NULL, y);
      if (pass == 0) det_fixed_fit(&param, y, bits, BITS);
    }
    memset(beats, 0, sizeof(beats));
    for (int b = 0; b < BEATS; b++) {
      beats[b].valid = 1;
      beats[b].start = b == 0;
      beats[b].stop = b == BEATS - 1;
      for (int l = 0; l < 8; l++) beats[b].y[l] = y[8 * b + l];
    }
    for (int k = 0; k < BITS; k++) y_real[k] = y[k];
    if (det_fixed_run(beats, BEATS, &param, 1, out)) fail("detector model failed");
    det_real_from_fixed(&real, &param);
    det_real_run(&real, y_real, NULL, BEATS, llr);
    int fixed_errors = 0, real_errors = 0, close = 0;
    for (int k = 0; k < BITS; k++) {
      double clamped = llr[k] > DET_LLR_MAX ? DET_LLR_MAX : llr[k] < -DET_LLR_MAX ? -DET_LLR_MAX : llr[k];
      fixed_errors += (out[k] < 0) != bits[k];
      real_errors += (llr[k] < 0.0) != bits[k];
      close += fabs(out[k] - clamped) <= 1.0;
    }
    printf("accuracy: check detector, %d of %d LLRs within 1 of the clamped real-valued LLR\n", close, BITS);
    int ok = fixed_errors > 0 && real_errors > 0 && 2 * real_errors <= 3 * fixed_errors &&
             2 * fixed_errors <= 3 * real_errors && 100 * close >= 99 * BITS;
    printf("accuracy: check detector, bit-exact %d and real-valued %d errors in %d bits, %s\n", fixed_errors,
           real_errors, BITS, ok ? "within a factor of 1.5" : "FAIL");
    errors += !ok;
  }
  printf("PASS: %d\n", errors);
  return errors ? 1 : 0;
}

static void usage(void) {
  fprintf(stderr,
          "usage: accuracy --code DIR NAME --rows FILE --snr SNR --first N --count N --seed SEED [--require-ok]\n"
          "       accuracy --code DIR NAME --check\n"
          "       accuracy merge TARGET LIMIT SECTORS FILES...\n"
          "       accuracy kinds SECTORS VERBOSE_FILES...\n"
          "  --double-only runs the double-precision chain alone. The merge takes each chain's outcome\n"
          "  of a sector from the last file that gives it.\n"
          "  The first form runs sectors FIRST to FIRST + COUNT - 1 through both chains and prints\n"
          "  one line per sector; the second finds the crossings and the gap.\n");
  exit(2);
}

int main(int argc, char **argv) {
  const char *code_dir = NULL, *code_name = NULL, *rows_path = NULL;
  double snr = 0.0;
  long first_sector = 0, sectors = 0;
  uint64_t seed = 0;
  int checks = 0, require_ok = 0, not_ok = 0, double_only = 0;
  char path[1024];
  static uint64_t words[WORDS_MAX];
  static written_t written;

  if (argc >= 6 && !strcmp(argv[1], "merge")) return merge(argc, argv);
  if (argc >= 4 && !strcmp(argv[1], "kinds")) return kinds(argc, argv);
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
    } else if (!strcmp(argv[i], "--double-only")) {
      double_only = 1;
    } else if (!strcmp(argv[i], "--check")) {
      checks = 1;
    } else if (!strcmp(argv[i], "--require-ok")) {
      require_ok = 1;
    } else if (!strcmp(argv[i], "--verbose")) {
      verbose = 1;
    } else if (!strcmp(argv[i], "--seed") && i + 1 < argc) {
      seed = strtoull(argv[++i], NULL, 0);
    } else {
      usage();
    }
  }
  if (!code_dir || (!checks && (!rows_path || sectors <= 0))) usage();

  // Code, rows and zone
  snprintf(path, sizeof path, "%s/%s_dec.hex", code_dir, code_name);
  if (ldpc_code_read(&code, 256, path)) fail("cannot read the decoder list");
  if (ldpc_code_check(&code, path, sizeof path)) fail("decoder list rejected");
  code.payload = PAYLOAD;
  k_bits = code.k * code.z;
  if (mkw_code_read(&wrun.code, code_dir, code_name) || mkw_code_check(&wrun.code)) fail("cannot read the code");
  wcode = wrun.code;
  transmitted = mkw_transmitted_bits(&wcode);
  if (checks) return check();
  read_rows(rows_path);
  set_zone();
  itrx_tables_init();

  for (long s = first_sector; s < first_sector + sectors; s++) {
    long first, last;
    outcome_t fixed, real;
    uint64_t sector_seed = seed + (uint64_t)s;
    write_sector(sector_seed, &written);
    if (written.count - written.header < transmitted) fail("written sector shorter than its codeword");
    if (commit_status(&written, &written.bits[written.header], 1) != OK) fail("written sector fails its own CRC");
    int word_count = render(&written, snr, sector_seed, words, &first, &last);
    if (double_only) {
      fixed = (outcome_t){NOT_RUN, 0, 0};
    } else {
      fixed_chain(words, word_count, first, last, &written, &fixed);
    }
    double_chain(words, word_count, first, last, &written, &real);
    printf("sector %ld snr %.3f fixed %d %d %d double %d %d %d\n", s, snr, fixed.status, fixed.runs,
           fixed.iterations, real.status, real.runs, real.iterations);
    fflush(stdout);
    not_ok += (fixed.status != OK && fixed.status != NOT_RUN) || real.status != OK;
  }
  if (require_ok && not_ok) {
    printf("accuracy: FAIL %d sectors not delivered OK by both chains\n", not_ok);
    return 1;
  }
  return 0;
}
