// Read chain from ADC words to committed status

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_be.h"
#include "mk_model_dadapt.h"
#include "mk_model_det.h"
#include "mk_model_eng.h"
#include "mk_model_front.h"
#include "mk_model_itrx.h"
#include "mk_model_ldpc.h"
#include "mk_model_w.h"

#define GATES_MAX 64
#define SETS 16
#define WORDS_MAX 800000
#define RESET_CYCLES 4
#define BEATS_MAX 6000
#define PAYLOAD 32800
#define LINE_CHARS 512

// Read path timing of the slot store specification, in cycles after the pin cycle of the ADC
// word that a step of the chain takes: the word reaches conditioning after 4, timing recovery
// after 11, and its timing recovery output register after 12. A framing output of the step
// leaves 11 cycles later, and a line end comes 129 cycles after the stop beat leaves framing.
// The equalizer capture request of a stop beat goes out two cycles before its line end.
#define PIN_TO_COND 4
#define PIN_TO_ITR 11
#define PIN_TO_EQ 12
#define PIN_TO_FRAME 23
#define LINE_LATENCY 129
#define CAP_REQUEST_LEAD 2
#define ROW_TO_ITR 9
#define EQ_CAP_DELAY 14
#define DET_CAP_DELAY 3
#define ENGINE_ABORT_SEED 4102
#define WRITEBACK_MAX 4096
#define RESET_LEAD_MAX 1000000

typedef struct {
  long first;
  long last;
  int set;
  int tag;
  int limit_override;

  // Results
  int sync;
  int trunc;
  int beats;
  long slot[BEATS_MAX];
  det_beat_t det[BEATS_MAX];
  int energy;
  int energy_known;
  int status;
  int iterations;
  int converged;
  long decoder_cycles;
  int corrected;
  int crc_ok;
  long sync_index;
  long stop_index;
  long nosync_index;
  long trunc_index;
  long closing_stop_index;
  eng_samples_t samples;
  eng_area_t area;
  int *llr;

  // Broadcast rows with their copy flags, and the captures of both adaptive units
  front_row_t bcast[FRONT_ROWS];
  int bcast_work[FRONT_ROWS];
  int eq_cap_valid;
  int eq_cap_request;
  long cap_request_cycle;
  long close_event_cycle;
  front_eq_cap_t eq_cap;
  int det_cap_valid;
  dadapt_cap_t det_cap;
} gate_t;

// Write-back row waiting for the registers, with the cycle it reaches them
typedef struct {
  long cycle;
  int gate;
  int set;
  int row;
  int state;  // 0 pending, 1 landed, 2 dropped
  front_row_t value;
} writeback_t;

static front_row_t rows[SETS][FRONT_ROWS];
static int row_seen[SETS][FRONT_ROWS];
static uint64_t words[WORDS_MAX];
static gate_t gates[GATES_MAX];
static int gate_count;
static ldpc_code_t code;
static mkw_code_t wcode;

// Working copy and software-write marks of the adaptive rows
static front_row_t work_rows[SETS][FRONT_ROWS];
static int row_marked[SETS][FRONT_ROWS];
static writeback_t writebacks[WRITEBACK_MAX];
static int writeback_count;
static int adapt_ctrl;
static int adapt_from;

// Equalizer capture requests of the stop beats, in the order framing presents them
typedef struct {
  long cycle;
  int record;
} cap_request_t;

static cap_request_t cap_requests[2 * GATES_MAX];
static int cap_request_count;
static int cap_request_next;

static void fail(const char *text) {
  printf("read_chain: FAIL %s\n", text);
  exit(1);
}

static int row_adaptive(int row) { return (row >= 4 && row <= 7) || (row >= 12 && row <= 21); }

// ADAPT_CTRL as the units sample it when they load the gate
static int adapt_of(int g) { return g >= adapt_from ? adapt_ctrl : 0; }

static void queue_writeback(long cycle, int g, int set, int row, const uint32_t word[4]) {
  if (writeback_count >= WRITEBACK_MAX) fail("too many write-back rows");
  writeback_t *entry = &writebacks[writeback_count++];
  entry->cycle = cycle;
  entry->gate = g;
  entry->set = set;
  entry->row = row;
  entry->state = 0;
  memcpy(entry->value.word, word, sizeof(entry->value.word));
}

// Request a capture in the pin-based cycle that is two cycles before the stop beat's line end
static void queue_cap_request(long frame_cycle, int record) {
  long cycle = frame_cycle + LINE_LATENCY - CAP_REQUEST_LEAD;
  if (cap_request_count >= 2 * GATES_MAX) fail("too many capture requests");
  if (cap_request_count > 0 && cycle < cap_requests[cap_request_count - 1].cycle) {
    fail("capture requests out of order");
  }
  if (record >= 0 && record < gate_count && gates[record].cap_request_cycle < 0) {
    gates[record].cap_request_cycle = cycle;
  }
  cap_requests[cap_request_count++] = (cap_request_t){cycle, record};
}

// A sector's area takes the equalizer capture of its own gate, at a request or at the close
static void take_eq_capture(const front_eq_cap_t *cap, int by_request) {
  if (cap->record < 0 || cap->record >= gate_count) return;
  if (adapt_of(cap->record) && !cap->known) fail("an equalizer capture depends on state before the first gate");
  gates[cap->record].eq_cap_valid = 1;
  gates[cap->record].eq_cap_request = by_request;
  gates[cap->record].eq_cap = *cap;
}

// Settle the write-backs of rows first to last against a broadcast of set whose row first leaves
// the registers in cycle edge. A row that arrives earlier lands unless software marked it; a
// pending row of the same set is dropped, because its unit has seen the later broadcast.
static void settle_writebacks(int first, int last, int set, long edge) {
  for (int i = 0; i < writeback_count; i++) {
    writeback_t *entry = &writebacks[i];
    if (entry->state != 0 || entry->row < first || entry->row > last) continue;
    if (entry->cycle < edge) {
      entry->state = row_marked[entry->set][entry->row] ? 2 : 1;
      if (entry->state == 1) work_rows[entry->set][entry->row] = entry->value;
    } else if (entry->set == set) {
      entry->state = 2;
    }
  }
}

// Broadcast of rows first to last of a gate's set from the working or the programmed copy
static void broadcast(gate_t *gate, int first, int last) {
  for (int r = first; r <= last; r++) {
    if (!row_adaptive(r)) {
      gate->bcast[r] = rows[gate->set][r];
      gate->bcast_work[r] = 0;
    } else if (row_marked[gate->set][r]) {
      work_rows[gate->set][r] = rows[gate->set][r];
      row_marked[gate->set][r] = 0;
      gate->bcast[r] = rows[gate->set][r];
      gate->bcast_work[r] = 0;
    } else {
      gate->bcast[r] = work_rows[gate->set][r];
      gate->bcast_work[r] = 1;
    }
  }
}

// Rows file: SET ROW HEX with the 128-bit row, word 0 in the last eight digits
static void read_rows(const char *path) {
  FILE *file = fopen(path, "r");
  char line[LINE_CHARS];
  if (!file) fail("cannot read the rows file");
  while (fgets(line, sizeof line, file)) {
    int set, row;
    char hex[64];
    if (line[0] == '#' || sscanf(line, "%d %d %63s", &set, &row, hex) != 3) continue;
    if (set < 0 || set >= SETS || row < 0 || row >= FRONT_ROWS || front_row_parse(&rows[set][row], hex)) {
      fail("bad row line");
    }
    row_seen[set][row] = 1;
  }
  fclose(file);
}

// Samples file of the channel generator: one hex word per cycle, 8-bit samples of ADC code x 4
static long read_samples(const char *path) {
  FILE *file = fopen(path, "r");
  char line[LINE_CHARS];
  long count = 0;
  if (!file) fail("cannot read the samples file");
  while (fgets(line, sizeof line, file)) {
    if (line[0] == '#' || line[0] == '\n') continue;
    if (count >= WORDS_MAX) fail("too many sample words");
    words[count++] = strtoull(line, NULL, 16);
  }
  fclose(file);
  return count;
}

// Second reader of the TDMR build. Its words sit beside reader 0's in the samples file, it has
// its own conditioning unit on the same rows, and the two readers' erasure flags are ORed ahead
// of the equalizer, as the slot store specification and ERASE_STAT state.
static int readers = 1;
static uint64_t words1[WORDS_MAX];
static uint64_t *conditioned1;
static uint8_t *erase_flags1;

// Reader 1's word of every line: the second hex word, which must be present on each line
static long read_second_reader(const char *path) {
  FILE *file = fopen(path, "r");
  char line[LINE_CHARS];
  long count = 0;
  if (!file) fail("cannot read the samples file");
  while (fgets(line, sizeof line, file)) {
    char *rest;
    if (line[0] == '#' || line[0] == '\n') continue;
    if (count >= WORDS_MAX) fail("too many sample words");
    strtoull(line, &rest, 16);
    char *end;
    words1[count] = strtoull(rest, &end, 16);
    if (end == rest) fail("a sample line has no word for reader 1");
    count++;
  }
  fclose(file);
  return count;
}

// Condition reader 1's words with the rows of each gate's set, as for reader 0, indexed by the
// step from the first cycle of timing recovery
static void condition_second_reader(long word_count, long cond_first, long itr_first, long cycles) {
  static front_cond_t cond;
  conditioned1 = calloc((size_t)(cycles - itr_first), sizeof(uint64_t));
  erase_flags1 = calloc((size_t)(cycles - itr_first), sizeof(uint8_t));
  if (!conditioned1 || !erase_flags1) fail("out of memory");
  front_cond_reset(&cond);
  for (long c = cond_first; c < cycles; c++) {
    int adc[FRONT_LANES], out[FRONT_LANES], flag, flag_valid;
    front_mark_t mark = {0, 0, 0, 0, 0};
    uint64_t word = c >= 0 && c < word_count ? words1[c] : 0;
    for (int g = 0; g < gate_count; g++) {
      if (gates[g].first == c) {
        mark.start = 1;
        mark.set = gates[g].set;
        mark.tag = gates[g].tag;
        mark.record = g;
        for (int r = 0; r < FRONT_ROWS; r++) front_cond_row(&cond, r, &rows[gates[g].set][r]);
      }
      if (gates[g].last + 1 == c) mark.stop = 1;
    }
    for (int l = 0; l < FRONT_LANES; l++) adc[l] = (int8_t)(word >> (8 * l)) >> 2;
    front_cond_word(&cond, adc, &mark, out, &flag, &flag_valid);
    uint64_t packed = 0;
    for (int l = 0; l < FRONT_LANES; l++) packed |= (uint64_t)(out[l] & 0xff) << (8 * l);
    conditioned1[c - itr_first] = packed;
    if (flag_valid && c - 3 >= cond_first) erase_flags1[c - 3 - itr_first] = (uint8_t)flag;
  }
}

// Reader 1's conditioned word into timing recovery
static void second_reader_in(itrx_in_t *in, long step) {
  if (readers < 2) return;
  in->data[1] = conditioned1[step];
  in->erase[1] = erase_flags1[step] ? 0xff : 0;
}

// Reader 1's baud samples into the equalizer, returning the flags of both readers
static int second_reader_beat(const itrx_t *itr, int x[FRONT_READERS][FRONT_LANES]) {
  if (readers < 2) return itr->out.erase[0];
  for (int l = 0; l < FRONT_LANES; l++) x[1][l] = (int8_t)(itr->out.data[1] >> (8 * l));
  return itr->out.erase[0] | itr->out.erase[1];
}

// Reader 1's kept sample of a codeword beat for the engines
static void second_reader_keep(gate_t *gate, const front_cw_beat_t *beat) {
  if (readers < 2 || gate->beats >= ENG_BEATS_MAX) return;
  for (int l = 0; l < FRONT_LANES; l++) gate->samples.x[gate->beats][1][l] = (int8_t)beat->x[1][l];
}

// Detector parameters of a gate's broadcast
static void det_param_of(const gate_t *gate, det_param_t *param) {
  if (front_det_zone(param, gate->bcast)) fail("the chain handles SM1 without gap or SM2 only");
}

// Commit checks: corrected bits against the first-pass signs, then descramble and check the CRC
static void commit_of(const gate_t *gate, const uint8_t *decision, int *corrected, int *crc_ok) {
  static uint8_t payload[PAYLOAD];
  uint8_t bytes[4096];
  uint32_t crc = 0;

  *corrected = 0;
  for (int j = 0; j < PAYLOAD; j++) {
    payload[j] = decision[j];
    *corrected += decision[j] != (gate->llr[j] < 0);
  }
  if (*corrected > 65535) *corrected = 65535;
  mkw_scramble((uint16_t)gate->area.seed, payload, PAYLOAD);
  memset(bytes, 0, sizeof bytes);
  for (int j = 0; j < 32768; j++) bytes[j / 8] |= (uint8_t)(payload[j] << (j % 8));
  for (int j = 0; j < 32; j++) crc |= (uint32_t)payload[32768 + j] << j;
  *crc_ok = mkw_crc32(bytes, sizeof bytes) == crc;
}

// First-pass LLRs in the column format of the decoder vectors
static void write_llr(const char *prefix, int index, const gate_t *gate) {
  char path[1024];
  snprintf(path, sizeof path, "%s%d.llr", prefix, index);
  FILE *file = fopen(path, "w");
  if (!file) fail("cannot write an LLR file");
  fprintf(file, "# first-pass LLRs of gate %d, tag 0x%04x, generated by read_chain\n", index, gate->tag);
  for (int column = 0; column < code.nb; column++) {
    fputs("l ", file);
    for (int d = code.z * 6 / 4 - 1; d >= 0; d--) {
      int nibble = 0;
      for (int bit = 3; bit >= 0; bit--) {
        int position = 4 * d + bit;
        int value = gate->llr[column * code.z + position / 6] & 0x3f;
        nibble = (nibble << 1) | ((value >> (position % 6)) & 1);
      }
      fputc("0123456789abcdef"[nibble], file);
    }
    fputc('\n', file);
  }
  fclose(file);
}

// Hex of count fields of width bits, field 0 in the low bits
static void put_hex(FILE *file, const char *key, const int *values, int count, int width) {
  int digits = (count * width + 3) / 4;
  fprintf(file, "%s ", key);
  for (int d = digits - 1; d >= 0; d--) {
    int nibble = 0;
    for (int b = 3; b >= 0; b--) {
      int position = 4 * d + b;
      int field = position / width;
      int bit = field < count ? (values[field] >> (position % width)) & 1 : 0;
      nibble = (nibble << 1) | bit;
    }
    fputc("0123456789abcdef"[nibble], file);
  }
  fputc('\n', file);
}

// One engine case: slot contents in, engine outputs expected
static void engine_case(FILE *file, int index, const gate_t *gate, int from_samples, int grant, long abort_offset) {
  static int values[ENG_BEATS_MAX];
  static uint8_t decision[LDPC_NB_MAX * LDPC_Z_MAX];
  uint32_t area[ENG_AREA_WORDS][8];
  eng_result_t run;
  int words = 129 + code.mb;

  if (eng_run(&code, gate->llr, &gate->samples, &gate->area, from_samples, grant, abort_offset, &run, decision)) {
    fail("engine model failed");
  }
  fprintf(file, "case %d %d %d %ld\n", index, from_samples, grant, abort_offset);
  eng_area_pack(&gate->area, area);
  for (int w = 0; w < ENG_AREA_WORDS; w++) {
    fputs("a ", file);
    for (int k = 7; k >= 0; k--) fprintf(file, "%08x", area[w][k]);
    fputc('\n', file);
  }
  for (int w = 0; w < words; w++) {
    int column = w <= 128 ? w : code.k + w - 129;
    for (int i = 0; i < code.z; i++) values[i] = gate->llr[column * code.z + i] & 0x3f;
    put_hex(file, "l", values, code.z, 6);
  }
  for (int b = 0; b < gate->samples.beats; b++) {
    for (int l = 0; l < 8; l++) values[l] = (uint8_t)gate->samples.x[b][0][l];
    values[8] = gate->samples.erase[b];
    put_hex(file, "s", values, 9, 8);
  }
  if (abort_offset > 0) {
    fprintf(file, "x %ld\n", run.abort_done);
    return;
  }
  int iterations = 0;
  for (int r = 0; r < run.runs; r++) {
    iterations += run.iterations[r];
    fprintf(file, "# run %d: start %ld, decoder cycles %ld, iterations %d, converged %d\n", r, run.start[r],
            run.cycles[r], run.iterations[r], run.converged[r]);
  }
  for (int c = 0; c <= 128; c++) {
    for (int i = 0; i < code.z; i++) values[i] = decision[c * code.z + i];
    put_hex(file, "d", values, code.z, 1);
  }
  long cycles = run.done[run.runs - 1];
  fprintf(file, "r %d %d %d %ld\n", run.converged[run.runs - 1] ? 0 : 1, iterations > 255 ? 255 : iterations,
          run.runs - 1, cycles > 65535 ? 65535 : cycles);
}

// Recovery jobs: each line re-decodes a gate's kept samples with the area that the
// recovery unit leaves after its command, and prints the result record's fields
static void recovery_jobs(const char *path, const char *prefix) {
  static char line[LINE_CHARS];
  static uint8_t decision[LDPC_NB_MAX * LDPC_Z_MAX];
  static uint8_t payload[PAYLOAD];
  static eng_area_t area[GATES_MAX];
  static int rewritten[GATES_MAX];
  FILE *file = fopen(path, "r");
  int index = 0;

  if (!file) fail("cannot read the recovery jobs");
  while (fgets(line, sizeof line, file)) {
    be_rec_settings_t settings;
    int g, set_bits;
    char taps[128] = "";
    if (line[0] == '#' || line[0] == '\n') continue;
    memset(&settings, 0, sizeof(settings));
    if (sscanf(line, "job %d %x %d %d %d %d %d %d %d %127s", &g, &set_bits, &settings.iter_limit,
               &settings.global_limit, &settings.erase_mode, &settings.erase_start, &settings.erase_length,
               &settings.g1, &settings.g2, taps) != 10 ||
        strlen(taps) != 96 || g < 0 || g >= gate_count) {
      fail("unparsed recovery job line");
    }

    // Taps from 96 hex digits, tap 16r + j in bits 12(16r + j) up, sign-extended
    for (int k = 0; k < 2 * ENG_TAPS; k++) {
      int value = 0;
      for (int d = 2; d >= 0; d--) {
        char c = taps[95 - (3 * k + d)];
        value = (value << 4) | (c <= '9' ? c - '0' : (c | 0x20) - 'a' + 10);
      }
      settings.tap[k / ENG_TAPS][k % ENG_TAPS] = value >= 2048 ? value - 4096 : value;
    }
    if (settings.g1 >= 128) settings.g1 -= 256;
    if (settings.g2 >= 128) settings.g2 -= 256;

    gate_t *gate = &gates[g];
    if (!gate->llr) fail("a recovery job for a gate without a buffer");
    if (!rewritten[g]) area[g] = gate->area;
    be_job_area(&area[g], set_bits, &settings, &area[g]);
    rewritten[g] = 1;

    eng_result_t run;
    if (eng_run(&code, gate->llr, &gate->samples, &area[g], 1, area[g].global_limit, 0, &run, decision)) {
      fail("engine model failed on a recovery job");
    }
    int iterations = 0;
    for (int r = 0; r < run.runs; r++) iterations += run.iterations[r];
    if (iterations > 255) iterations = 255;
    int corrected, crc_ok;
    int converged = run.converged[run.runs - 1];
    commit_of(gate, decision, &corrected, &crc_ok);
    int status = !converged ? 1 : crc_ok ? 0 : 3;
    int has_data = converged;
    long cycles = run.done[run.runs - 1];
    printf("rec job %d gate %d status %d iterations %d globals %d corrected %d cycles %ld data %d\n", index, g,
           status, iterations, run.runs - 1, has_data ? corrected : 0, cycles > 65535 ? 65535 : cycles, has_data);

    // Data beats as the commit unit sends them, descrambled
    if (has_data && prefix) {
      char name[1024];
      snprintf(name, sizeof name, "%s%d.data", prefix, index);
      FILE *out = fopen(name, "w");
      if (!out) fail("cannot write recovery data");
      fprintf(out, "# recovery job %d of gate %d, generated by read_chain\n", index, g);
      memcpy(payload, decision, PAYLOAD);
      mkw_scramble((uint16_t)area[g].seed, payload, PAYLOAD);
      for (int w = 0; w < 512; w++) {
        uint64_t word = 0;
        for (int b = 0; b < 64; b++) word |= (uint64_t)payload[64 * w + b] << b;
        fprintf(out, "%016llx\n", (unsigned long long)word);
      }
      fclose(out);
    }
    index++;
  }
  fclose(file);
}

// Line detector input of every gate that reached it: its fields and its codeword beats
static void write_det_input(const char *prefix) {
  for (int g = 0; g < gate_count; g++) {
    const gate_t *gate = &gates[g];
    const det_param_t *param = &gate->area.det;
    char name[1024];
    if (!gate->llr) continue;
    snprintf(name, sizeof name, "%s%d.det", prefix, g);
    FILE *file = fopen(name, "w");
    if (!file) fail("cannot write a detector input file");
    fprintf(file, "# detector input of gate %d, tag 0x%04x, generated by read_chain\n", g, gate->tag);
    fprintf(file, "par %d %d %d %d %d %d\n", param->g1, param->g2, param->head_known, param->pad_known,
            param->head, param->pad);
    for (int c = 0; c < DET_CONDITIONS; c++) {
      const det_cond_t *cond = &param->cond[c];
      fprintf(file, "cond %d %d %d %d %d %d\n", cond->p1, cond->p2, cond->p3, cond->bias, cond->weight,
              cond->offset);
    }
    for (int b = 0; b < gate->beats; b++) {
      const det_beat_t *beat = &gate->det[b];
      fprintf(file, "beat %d %d", beat->start, beat->stop);
      for (int l = 0; l < DET_LANES; l++) fprintf(file, " %d:%d", beat->y[l], beat->erase[l]);
      fputc('\n', file);
    }
    fclose(file);
  }
}

static void usage(void) {
  fprintf(stderr,
          "usage: read_chain --code DIR NAME --rows FILE --samples FILE (--gate FIRST LAST SET TAG | --gates FILE) ...\n"
          "                  [--reset-lead CYCLES] [--llr-out PREFIX] [--backend SLOTS ENGINES RECOVERY_SLOTS]\n"
          "                  [--trace]\n"
          "                  [--ready MODE PERIOD HOLD] [--credit-cap CAP]\n"
          "                  [--engine-vectors FILE CASES] [--adapt ADAPT_CTRL FROM_GATE]\n"
          "                  [--rec-jobs FILE DATA_PREFIX] [--det-in PREFIX]\n"
          "                  [--readers 1|2]\n"
          "  FIRST and LAST are the first and last sample words inside a read gate. Word 0 is at\n"
          "  the pins CYCLES cycles after the cycle in which reset rises (0 by default). Without\n"
          "  --backend every engine run may take GLOBAL_LIMIT global iterations. ADAPT_CTRL applies\n"
          "  from gate FROM_GATE on and is 0 before it. --trace prints the back end's event lines.\n");
  exit(2);
}

int main(int argc, char **argv) {
  const char *code_dir = NULL, *code_name = NULL, *rows_path = NULL, *samples_path = NULL;
  const char *llr_prefix = NULL;
  const char *engine_path = NULL;
  const char *rec_path = NULL, *rec_prefix = NULL, *det_prefix = NULL;
  int engine_cases = 0;
  long reset_lead = 0;
  int backend = 0, be_slots = 8, be_engines = 2, be_recovery = 2, be_trace = 0;
  int ready_mode = 0, ready_period = 0;
  long ready_hold = 0, credit_cap = 0;
  static char path[1024];

  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--code") && i + 2 < argc) {
      code_dir = argv[++i];
      code_name = argv[++i];
    } else if (!strcmp(argv[i], "--rows") && i + 1 < argc) {
      rows_path = argv[++i];
    } else if (!strcmp(argv[i], "--samples") && i + 1 < argc) {
      samples_path = argv[++i];
    } else if (!strcmp(argv[i], "--gate") && i + 4 < argc && gate_count < GATES_MAX) {
      gate_t *gate = &gates[gate_count++];
      gate->first = atol(argv[++i]);
      gate->last = atol(argv[++i]);
      gate->set = atoi(argv[++i]);
      gate->tag = (int)strtol(argv[++i], NULL, 0);
    } else if (!strcmp(argv[i], "--gates") && i + 1 < argc) {
      FILE *file = fopen(argv[++i], "r");
      char line[LINE_CHARS];
      if (!file) fail("cannot read the gates file");
      while (fgets(line, sizeof line, file)) {
        long first, last;
        int set;
        unsigned tag;
        if (line[0] == '#' || sscanf(line, "%ld %ld %d %x", &first, &last, &set, &tag) != 4) continue;
        if (gate_count >= GATES_MAX) fail("too many gates");
        gates[gate_count].first = first;
        gates[gate_count].last = last;
        gates[gate_count].set = set;
        gates[gate_count].tag = (int)tag;
        gate_count++;
      }
      fclose(file);
    } else if (!strcmp(argv[i], "--reset-lead") && i + 1 < argc) {
      reset_lead = atol(argv[++i]);
      if (reset_lead < 0 || reset_lead > RESET_LEAD_MAX) usage();
    } else if (!strcmp(argv[i], "--backend") && i + 3 < argc) {
      backend = 1;
      be_slots = atoi(argv[++i]);
      be_engines = atoi(argv[++i]);
      be_recovery = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--trace")) {
      be_trace = 1;
    } else if (!strcmp(argv[i], "--ready") && i + 3 < argc) {
      ready_mode = atoi(argv[++i]);
      ready_period = atoi(argv[++i]);
      ready_hold = atol(argv[++i]);
    } else if (!strcmp(argv[i], "--credit-cap") && i + 1 < argc) {
      credit_cap = atol(argv[++i]);
    } else if (!strcmp(argv[i], "--engine-vectors") && i + 2 < argc) {
      engine_path = argv[++i];
      engine_cases = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--adapt") && i + 2 < argc) {
      adapt_ctrl = (int)strtol(argv[++i], NULL, 0) & 3;
      adapt_from = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--det-in") && i + 1 < argc) {
      det_prefix = argv[++i];
    } else if (!strcmp(argv[i], "--rec-jobs") && i + 2 < argc) {
      rec_path = argv[++i];
      rec_prefix = argv[++i];
    } else if (!strcmp(argv[i], "--readers") && i + 1 < argc) {
      readers = atoi(argv[++i]);
      if (readers < 1 || readers > 2) fail("--readers takes 1 or 2");
    } else if (!strcmp(argv[i], "--llr-out") && i + 1 < argc) {
      llr_prefix = argv[++i];
    } else {
      usage();
    }
  }
  if (!code_dir || !rows_path || !samples_path || gate_count == 0) usage();
  for (int g = 0; g < gate_count; g++) {
    gates[g].nosync_index = -1;
    gates[g].trunc_index = -1;
    gates[g].closing_stop_index = -1;
    gates[g].cap_request_cycle = -1;
    gates[g].close_event_cycle = -1;
  }

  // Code for the decoder and for the scrambler and CRC helpers
  snprintf(path, sizeof path, "%s/%s_dec.hex", code_dir, code_name);
  if (ldpc_code_read(&code, 256, path)) fail("cannot read the decoder list");
  if (ldpc_code_check(&code, path, sizeof path)) fail("decoder list rejected");
  code.payload = PAYLOAD;
  if (mkw_code_read(&wcode, code_dir, code_name) || mkw_code_check(&wcode)) fail("cannot read the code");
  read_rows(rows_path);
  long word_count = read_samples(samples_path);
  if (readers == 2 && read_second_reader(samples_path) != word_count) fail("reader 1 has fewer words");
  for (int g = 0; g < gate_count; g++) {
    if (gates[g].last >= word_count || gates[g].first > gates[g].last) fail("gate outside the samples");
    if (g > 0 && gates[g].first <= gates[g - 1].last) fail("gates overlap");
    for (int r = 0; r < 26; r++) {
      if ((r <= 8 || (r >= 12 && r <= 22) || r >= 24) && !row_seen[gates[g].set][r]) fail("a row of a gate's set is missing");
    }
  }

  // Reset marks every adaptive row as written, so the first gate on a set loads its programmed copy
  for (int set = 0; set < SETS; set++) {
    for (int r = 0; r < FRONT_ROWS; r++) row_marked[set][r] = row_adaptive(r);
  }

  static front_cond_t cond;
  static itrx_t itr;
  static front_eq_t eq;
  static front_frame_t frame;
  front_cond_reset(&cond);
  itrx_tables_init();
  itrx_init(&itr, readers);
  front_eq_reset(&eq, readers);
  front_frame_reset(&frame);

  // Condition every word first, because a word's erasure flag needs the three words after it.
  // Words before word 0 are the zeros that the pins carry after reset.
  long cond_first = -(reset_lead + PIN_TO_COND);
  long itr_first = -(reset_lead + PIN_TO_ITR);
  long cycles = word_count + 400;
  long steps = cycles - itr_first;
  uint64_t *conditioned = calloc((size_t)steps, sizeof(uint64_t));
  uint8_t *erase_flags = calloc((size_t)steps, sizeof(uint8_t));
  if (!conditioned || !erase_flags) fail("out of memory");
  for (long c = cond_first; c < cycles; c++) {
    int adc[FRONT_LANES], out[FRONT_LANES], flag, flag_valid;
    front_mark_t mark = {0, 0, 0, 0, 0};
    uint64_t word = c >= 0 && c < word_count ? words[c] : 0;
    for (int g = 0; g < gate_count; g++) {
      if (gates[g].first == c) {
        mark.start = 1;
        mark.set = gates[g].set;
        mark.tag = gates[g].tag;
        mark.record = g;
        for (int r = 0; r < FRONT_ROWS; r++) front_cond_row(&cond, r, &rows[gates[g].set][r]);
      }
      if (gates[g].last + 1 == c) mark.stop = 1;
    }
    for (int l = 0; l < FRONT_LANES; l++) adc[l] = (int8_t)(word >> (8 * l)) >> 2;
    front_cond_word(&cond, adc, &mark, out, &flag, &flag_valid);
    uint64_t packed = 0;
    for (int l = 0; l < FRONT_LANES; l++) packed |= (uint64_t)(out[l] & 0xff) << (8 * l);
    conditioned[c - itr_first] = packed;
    if (flag_valid && c - 3 >= cond_first) erase_flags[c - 3 - itr_first] = (uint8_t)flag;
  }
  if (readers == 2) condition_second_reader(word_count, cond_first, itr_first, cycles);

  int beat_gate = -1;
  int open_gate = -1;
  front_energy_t energy[8];
  int energy_count = 0;

  for (long c = itr_first - RESET_CYCLES; c < cycles; c++) {
    itrx_in_t in;
    memset(&in, 0, sizeof(in));
    in.rst_n = c >= itr_first;

    // Conditioned word and marks of this cycle, with the word's erasure flag
    if (c >= itr_first) {
      front_mark_t mark = {0, 0, 0, 0, 0};
      for (int g = 0; g < gate_count; g++) {
        if (gates[g].first == c) {
          mark.start = 1;
          mark.set = gates[g].set;
          mark.tag = gates[g].tag;
          mark.record = g;
        }
        if (gates[g].last + 1 == c) mark.stop = 1;
      }
      in.data[0] = conditioned[c - itr_first];
      in.erase[0] = erase_flags[c - itr_first] ? 0xff : 0;
      second_reader_in(&in, c - itr_first);
      in.start = mark.start;
      in.stop = mark.stop;
      in.set = (unsigned)mark.set;
      in.tag = (unsigned)mark.tag;
      in.record = (unsigned)mark.record;

      // Row 0 of a gate reaches timing recovery in the cycle its first word enters conditioning
      for (int g = 0; g < gate_count; g++) {
        if (gates[g].first - ROW_TO_ITR == c || (c == itr_first && gates[g].first - ROW_TO_ITR < itr_first)) {
          in.zrow_valid = 1;
          in.zrow_set = (unsigned)gates[g].set;
          in.zrow_index = 0;
          memcpy(in.zrow_word, rows[gates[g].set][0].word, sizeof(in.zrow_word));
        }
      }
    }
    itrx_step(&itr, &in);
    if (c < itr_first || !itr.out.valid) continue;

    // Equalizer beat, with the gate's rows taken at its start marker
    int x[FRONT_READERS][FRONT_LANES] = {{0}};
    front_mark_t mark = {itr.out.start, itr.out.stop, (int)itr.out.set, (int)itr.out.tag, (int)itr.out.record};
    for (int l = 0; l < FRONT_LANES; l++) x[0][l] = (int8_t)(itr.out.data[0] >> (8 * l));
    int beat_erase = second_reader_beat(&itr, x);
    if (mark.start) {
      beat_gate = mark.record;
      gate_t *gate = &gates[beat_gate];
      settle_writebacks(FRONT_ROW_FIR, FRONT_ROW_TARGET, gate->set, gate->first + 2 + FRONT_ROW_FIR);
      broadcast(gate, 0, 11);
      eq.adapt_enable = adapt_of(beat_gate) & 1;
      for (int r = 0; r < FRONT_ROWS; r++) {
        front_eq_row_from(&eq, r, r < 12 ? &gate->bcast[r] : &rows[gate->set][r], gate->set,
                          r < 12 && gate->bcast_work[r]);
        front_frame_row(&frame, r, &rows[gate->set][r]);
      }
    }

    // Capture requests whose cycle comes by this beat's FIR event take the values before it
    while (cap_request_next < cap_request_count && cap_requests[cap_request_next].cycle <= c + PIN_TO_EQ + 1) {
      front_eq_cap_t taken;
      if (front_eq_request(&eq, cap_requests[cap_request_next].record, &taken)) take_eq_capture(&taken, 1);
      cap_request_next++;
    }

    front_eq_beat_t eq_out;
    energy_count = 0;
    int eq_beat = front_eq_beat(&eq, x, beat_erase, &mark, &eq_out, energy, &energy_count);

    // Equalizer capture at the close into the sector's area, and its write-back rows
    if (eq.cap.closed && eq.cap.record >= 0 && eq.cap.record < gate_count) {
      gates[eq.cap.record].close_event_cycle = c + PIN_TO_EQ + 1;
      if (eq.cap.valid) {
        take_eq_capture(&eq.cap, 0);
      } else if (adapt_of(eq.cap.record) && !eq.cap.known) {
        fail("an equalizer write-back depends on state before the first gate");
      }
      long cycle = c + EQ_CAP_DELAY;
      for (int k = 0; eq.cap.writeback && k < FRONT_EQ_ROWS; k++) {
        queue_writeback(cycle + 1 + k, eq.cap.record, eq.cap.set, FRONT_ROW_FIR + k, eq.cap.rows[k].word);
      }
    }
    if (!eq_beat) continue;
    for (int e = 0; e < energy_count; e++) {
      if (energy[e].record >= 0 && energy[e].record < gate_count) {
        gates[energy[e].record].energy = energy[e].value;
        gates[energy[e].record].energy_known = energy[e].known;
      }
    }

    // Framing, codeword beats to the line detector
    front_cw_beat_t cw[2];
    front_event_t events[2];
    int emitted = 0;
    int event_count = front_frame_beat(&frame, &eq_out, code.mb, cw, &emitted, events);
    for (int e = 0; e < event_count; e++) {
      int g = events[e].record;
      if (g < 0 || g >= gate_count) continue;
      if (events[e].kind == FRONT_EVENT_SYNC) {
        gates[g].sync = 1;
        gates[g].beats = 0;
        gates[g].sync_index = c;
        open_gate = g;
      }
      if (events[e].kind == FRONT_EVENT_NOSYNC) gates[g].nosync_index = c;
      if (events[e].kind == FRONT_EVENT_TRUNC) {
        gates[g].trunc = 1;
        gates[g].trunc_index = c;
      }
    }
    for (int k = 0; k < emitted; k++) {
      if (open_gate >= 0 && cw[k].last) queue_cap_request(c + cw[k].delay + PIN_TO_FRAME, open_gate);
      if (open_gate >= 0 && cw[k].closing && cw[k].last) gates[open_gate].closing_stop_index = c + cw[k].delay;
      if (open_gate < 0 || cw[k].closing) continue;
      gate_t *gate = &gates[open_gate];
      if (cw[k].first) gate->beats = 0;
      if (gate->beats >= BEATS_MAX) fail("too many codeword beats");
      det_beat_t *beat = &gate->det[gate->beats];
      memset(beat, 0, sizeof(*beat));
      beat->valid = 1;
      beat->start = cw[k].first;
      beat->stop = cw[k].last;
      for (int l = 0; l < FRONT_LANES; l++) {
        beat->y[l] = cw[k].y[l];
        beat->erase[l] = (cw[k].erase >> l) & 1;
        if (gate->beats < ENG_BEATS_MAX) gate->samples.x[gate->beats][0][l] = (int8_t)cw[k].x[0][l];
      }
      if (gate->beats < ENG_BEATS_MAX) gate->samples.erase[gate->beats] = (uint8_t)cw[k].erase;
      second_reader_keep(gate, &cw[k]);
      if (cw[k].last) gate->stop_index = c;
      gate->slot[gate->beats] = c + reset_lead + PIN_TO_FRAME - 1;
      gate->beats++;
    }
  }

  // A request after the last modeled beat would take values the model does not have
  if (cap_request_next < cap_request_count) fail("a capture request comes after the last modeled beat");

  // Line detector, slot store and first decode of each gate
  int transmitted = mkw_transmitted_bits(&wcode);
  int expected_beats = transmitted / 8 + 1;
  int k_bits = code.k * code.z;
  uint8_t *decision = malloc((size_t)(code.nb * code.z));

  static dadapt_t dadapt;
  dadapt_reset(&dadapt);

  for (int g = 0; g < gate_count; g++) {
    gate_t *gate = &gates[g];

    // Detector rows of the broadcast, after the write-backs that reach the registers first
    settle_writebacks(DADAPT_ROW_FIRST, DADAPT_ROW_FIRST + DADAPT_ROWS - 1, gate->set,
                      gate->first + 2 + DADAPT_ROW_FIRST);
    broadcast(gate, 12, FRONT_ROWS - 1);
    dadapt_rows_t det_rows;
    for (int r = 0; r < DADAPT_ROWS; r++) {
      const front_row_t *row = &gate->bcast[DADAPT_ROW_FIRST + r];
      memcpy(&det_rows.word[4 * r], row->word, sizeof(row->word));
      dadapt_row(&dadapt, DADAPT_ROW_FIRST + r, row->word, gate->set, gate->bcast_work[DADAPT_ROW_FIRST + r]);
    }
    dadapt_row(&dadapt, DADAPT_ROW_CTRL, gate->bcast[DADAPT_ROW_CTRL].word, gate->set, 0);
    dadapt_mark(&dadapt, gate->set, &det_rows, gate->bcast[FRONT_ROW_TARGET].word);

    if (!gate->sync) {
      gate->status = 5;
      continue;
    }
    if (gate->trunc || gate->beats != expected_beats) {
      if (adapt_of(g) & 2) fail("detector adaptation over a truncated sector is not modeled");
      gate->status = 6;
      continue;
    }

    // Place the beats on their slots, holes in between
    long base = gate->slot[0] - (gate->slot[0] & 3);
    long span = gate->slot[gate->beats - 1] - base + 1;
    det_beat_t *stream = calloc((size_t)span, sizeof(det_beat_t));
    int *out = calloc((size_t)span * 8, sizeof(int));
    det_param_t line_param;
    det_param_of(gate, &line_param);
    for (int b = 0; b < gate->beats; b++) stream[gate->slot[b] - base] = gate->det[b];
    if (det_fixed_run(stream, (int)span, &line_param, 1, out)) fail("detector model failed");

    // Detector adaptation on the line detector's output beats
    for (int b = 0; b < gate->beats; b++) {
      dadapt_beat_t beat;
      beat.start = gate->det[b].start;
      beat.stop = gate->det[b].stop;
      beat.record = g;
      beat.erase = 0;
      for (int l = 0; l < 8; l++) {
        beat.llr[l] = out[8 * (gate->slot[b] - base) + l];
        beat.y[l] = gate->det[b].y[l];
        beat.erase |= gate->det[b].erase[l] << l;
      }
      dadapt_beat(&dadapt, &beat, (adapt_of(g) >> 1) & 1);
      if (dadapt.cap.valid) {
        gate->det_cap_valid = 1;
        gate->det_cap = dadapt.cap;
        long cycle = gate->stop_index + PIN_TO_FRAME + LINE_LATENCY + DET_CAP_DELAY - 1;
        for (int r = 0; dadapt.cap.writeback && r < DADAPT_ROWS; r++) {
          queue_writeback(cycle + 1 + r, g, gate->set, DADAPT_ROW_FIRST + r, &dadapt.cap.rows.word[4 * r]);
        }
      }
    }
    if (!gate->det_cap_valid || !gate->eq_cap_valid) fail("a sector closed without a capture");

    // Slot words: beats to columns, the partly shortened column padded with known zeros
    gate->llr = malloc(sizeof(int) * (size_t)(code.nb * code.z));
    for (int j = 0; j < code.nb * code.z; j++) gate->llr[j] = 31;
    for (int b = 0; b + 1 < gate->beats; b++) {
      for (int l = 0; l < 8; l++) {
        int t = 8 * b + l;
        int j = t < PAYLOAD ? t : t + k_bits - PAYLOAD;
        gate->llr[j] = out[8 * (gate->slot[b] - base) + l];
      }
    }
    free(stream);
    free(out);

    // Parameter area from the two captures, kept samples from framing
    gate->area.det = line_param;
    gate->area.det.g1 = gate->eq_cap.g1;
    gate->area.det.g2 = gate->eq_cap.g2;
    for (int c = 0; c < DET_CONDITIONS; c++) {
      dadapt_cond_t cond;
      dadapt_cond_get(&gate->det_cap.rows, c, &cond);
      gate->area.det.cond[c] = (det_cond_t){cond.p[0], cond.p[1], cond.p[2], cond.bias, cond.weight, cond.offset};
    }
    memcpy(gate->area.tap, gate->eq_cap.tap, sizeof(gate->area.tap));
    gate->area.seed = (int)front_row_field(&rows[gate->set][24], 0, 16);
    gate->area.iter_limit = (int)front_row_field(&rows[gate->set][25], 0, 8);
    gate->area.global_limit = (int)front_row_field(&rows[gate->set][25], 76, 3);
    gate->area.set = gate->set;
    gate->area.tag = gate->tag;
    gate->samples.readers = readers;
    gate->samples.beats = gate->beats;

    if (llr_prefix) write_llr(llr_prefix, g, gate);
  }

  // Write-backs after the last broadcast land
  for (int i = 0; i < writeback_count; i++) {
    writeback_t *entry = &writebacks[i];
    if (entry->state != 0) continue;
    entry->state = row_marked[entry->set][entry->row] ? 2 : 1;
  }

  // Erased-bit count of every gate whose pad beat passed framing, pad excluded
  for (int g = 0; g < gate_count; g++) {
    const gate_t *gate = &gates[g];
    int erased = 0;
    if (!gate->sync || gate->trunc || gate->beats != expected_beats) continue;
    for (int b = 0; b + 1 < gate->beats; b++) erased += __builtin_popcount(gate->samples.erase[b]);
    printf("erase gate %d tag 0x%04x count %d\n", g, gate->tag, erased > 32767 ? 32767 : erased);
  }

  if (rec_path) recovery_jobs(rec_path, rec_prefix);
  if (det_prefix) write_det_input(det_prefix);

  // Engine vectors: every granted global, none granted, a dispatch from samples and aborts
  if (engine_path) {
    FILE *file = fopen(engine_path, "w");
    chan_rng_t rng;
    int written = 0;
    if (!file) fail("cannot write the engine vectors");
    chan_rng_seed(&rng, ENGINE_ABORT_SEED);
    fprintf(file, "# engine vectors generated by read_chain, do not edit\n");
    fprintf(file, "code %d %d %d %d %d\n", code.z, code.mb, code.nb, PAYLOAD, code.blocks);
    for (int b = 0; b < code.blocks; b++) {
      int last = b + 1 == code.blocks || code.layer[b + 1] != code.layer[b];
      fprintf(file, "e %05x\n", (unsigned)(code.column[b] | (code.shift[b] << 8) | (last << 16)));
    }
    for (int g = 0; g < gate_count && written < engine_cases; g++) {
      gate_t *gate = &gates[g];
      eng_result_t probe;
      if (!gate->llr) continue;
      eng_run(&code, gate->llr, &gate->samples, &gate->area, 0, gate->area.global_limit, 0, &probe, NULL);
      int kind = written % 4;
      if (kind == 0 || probe.runs == 1) {
        engine_case(file, written++, gate, 0, gate->area.global_limit, 0);
      } else if (kind == 1) {
        engine_case(file, written++, gate, 0, 0, 0);
      } else if (kind == 2) {
        engine_case(file, written++, gate, 1, gate->area.global_limit, 0);
      } else {
        long total = probe.done[probe.runs - 1];
        long abort_offset = 1 + (long)(chan_rng_next(&rng) % (uint64_t)(total - 1));
        engine_case(file, written++, gate, 0, gate->area.global_limit, abort_offset);
      }
      printf("read_chain: engine case %d from gate %d\n", written - 1, g);
    }
    fprintf(file, "end %d\n", written);
    fclose(file);
  }

  // Back end: every gate through the scheduler and the engines, or each engine run alone
  static be_sector_t sectors[GATES_MAX];
  be_result_t be_result;
  if (backend) {
    be_cfg_t cfg;
    memset(&cfg, 0, sizeof(cfg));
    cfg.slots = be_slots;
    cfg.engines = be_engines;
    cfg.recovery_slots = be_recovery;
    cfg.trace = be_trace;
    cfg.param_latency = 8;
    cfg.commit_lead = 6;
    cfg.commit_queue = 4;
    cfg.ready.mode = ready_mode;
    cfg.ready.period = ready_period;
    cfg.ready.seed = 1;
    cfg.ready.hold_until = ready_hold;
    cfg.code = &code;
    cfg.max_cycles = 50000000;
    for (int g = 0; g < gate_count; g++) {
      gate_t *gate = &gates[g];
      be_sector_t *sector = &sectors[g];
      const front_row_t *back = &rows[gate->set][25];
      memset(sector, 0, sizeof(*sector));
      sector->gate_cycle = gate->first;
      sector->gate_last = gate->last;
      // Scheduler events in the cycles framing presents them; a line end 129 cycles after the stop beat
      if (gate->status == 5) {
        if (gate->nosync_index < 0) fail("a gate without a sync mark has no nosync event");
        sector->sync_cycle = -1;
        sector->line_end_cycle = gate->nosync_index + PIN_TO_FRAME;
        sector->trunc_cycle = -1;
      } else if (gate->trunc) {
        if (gate->closing_stop_index < 0) fail("a truncated sector has no closing stop beat");
        sector->sync_cycle = gate->sync_index + PIN_TO_FRAME;
        sector->line_end_cycle = gate->closing_stop_index + PIN_TO_FRAME + LINE_LATENCY;
        sector->trunc_cycle = gate->trunc_index + PIN_TO_FRAME;
      } else {
        if (gate->status == 6) fail("a sector with a wrong beat count and no truncation");
        sector->sync_cycle = gate->sync_index + PIN_TO_FRAME;
        sector->line_end_cycle = gate->stop_index + PIN_TO_FRAME + LINE_LATENCY;
        sector->trunc_cycle = -1;
      }
      sector->tag = gate->tag;
      sector->set = gate->set;
      sector->zone.iter_limit = (int)front_row_field(back, 0, 8);
      sector->zone.budget = front_row_field(back, 8, 20);
      sector->zone.sector_time = front_row_field(back, 28, 16);
      sector->zone.commit_time = front_row_field(back, 44, 16);
      sector->zone.global_cost = front_row_field(back, 60, 16);
      sector->zone.global_limit = (int)front_row_field(back, 76, 3);
      sector->zone.credit_cap = credit_cap;
      sector->llr = gate->llr;
      sector->samples = gate->llr ? &gate->samples : NULL;
      sector->area = gate->area;
    }
    if (be_run(&cfg, sectors, gate_count, &be_result)) fail("back-end model did not finish");
  }

  // Final decisions, commit checks and one result line per gate
  int failures = 0;
  for (int g = 0; g < gate_count; g++) {
    gate_t *gate = &gates[g];
    eng_result_t run;
    int globals = gate->area.global_limit;
    int first_iterations = 0, first_converged = 0;
    long first_cycles = 0;
    int status = gate->status;
    int iterations = 0, corrected = 0, has_data = 0;
    long cycles = 0;

    if (gate->llr) {
      if (eng_run(&code, gate->llr, &gate->samples, &gate->area, 0, 0, 0, &run, NULL)) fail("engine model failed");
      first_iterations = run.iterations[0];
      first_converged = run.converged[0];
      first_cycles = run.cycles[0];
    }
    if (backend) {
      be_sector_t *sector = &sectors[g];
      status = sector->status;
      globals = sector->globals;
      has_data = sector->has_data;
      if (!sector->decoded) globals = 0;
    } else if (gate->llr) {
      has_data = 1;
    }
    if (has_data && gate->llr && (!backend || sectors[g].decoded)) {
      if (eng_run(&code, gate->llr, &gate->samples, &gate->area, 0, globals, 0, &run, decision)) {
        fail("engine model failed");
      }
      int crc_ok;
      for (int r = 0; r < run.runs; r++) iterations += run.iterations[r];
      if (iterations > 255) iterations = 255;
      globals = run.runs - 1;
      cycles = run.done[run.runs - 1];
      commit_of(gate, decision, &corrected, &crc_ok);
      if (!backend) status = !run.converged[run.runs - 1] ? 1 : crc_ok ? 0 : 3;
    } else if (backend && has_data) {
      globals = 0;
    }
    failures += status != 0;
    printf("gate %d tag 0x%04x status %d iterations %d globals %d corrected %d energy %d energy_known %d "
           "first_iterations %d first_converged %d first_cycles %ld cycles %ld",
           g, gate->tag, status, iterations, globals, corrected, has_data ? gate->energy : 0, gate->energy_known,
           first_iterations, first_converged, first_cycles, cycles);
    if (backend) {
      be_sector_t *sector = &sectors[g];
      printf(" sync %ld line_end %ld dispatch %ld engine %d done %ld deadline %ld commit %ld busy %ld%s",
             sector->sync_cycle, sector->line_end_cycle, sector->dispatch_cycle, sector->dispatch_engine,
             sector->done_cycle, sector->deadline, sector->commit_done, sector->busy_cycles,
             sector->forced ? " forced" : "");
    }
    printf("\n");
  }
  if (backend) {
    printf("read_chain: back end %ld cycles, %d committed, %d forced, %d refused, OK %d, ITER %d, DEADLINE %d, "
           "pool %ld to %ld, %ld engine cycles per sector\n",
           be_result.cycles, be_result.committed, be_result.forced, be_result.refused, be_result.status_count[0],
           be_result.status_count[1], be_result.status_count[2], be_result.pool_min, be_result.pool_max,
           be_result.committed ? be_result.engine_busy / be_result.committed : 0);
    printf("read_chain: back end %d buffers passed to recovery\n", be_result.rec_handovers);
    if (be_result.out_of_order) fail("back end committed out of order");
  }

  // How each gate's equalizer capture was taken, and the close event's cycles after the request
  for (int g = 0; g < gate_count; g++) {
    const gate_t *gate = &gates[g];
    if (!gate->eq_cap_valid) continue;
    printf("eqcap %d %s", g, gate->eq_cap_request ? "request" : "close");
    if (gate->cap_request_cycle >= 0 && gate->close_event_cycle >= 0) {
      printf(" margin %ld", gate->close_event_cycle - gate->cap_request_cycle);
    }
    printf("\n");
  }

  // Adapted rows that reach the working copy, by the gate that wrote them
  for (int i = 0; i < writeback_count; i++) {
    const writeback_t *entry = &writebacks[i];
    if (entry->state != 1) continue;
    printf("wb %d %d %d %08x%08x%08x%08x\n", entry->gate, entry->set, entry->row, entry->value.word[3],
           entry->value.word[2], entry->value.word[1], entry->value.word[0]);
  }
  printf("read_chain: %d gates, %d not OK\n", gate_count, failures);
  free(decision);
  return 0;
}
