// Engine model

#include <stdlib.h>
#include <string.h>

#include "mk_model_eng.h"

#define PAYLOAD_BEATS 4100
#define COLUMN_BEATS 32
#define KNOWN_ZERO 31

static int clamp(int value, int low, int high) { return value < low ? low : value > high ? high : value; }

int eng_beats(const ldpc_code_t *code) { return PAYLOAD_BEATS + 1 + COLUMN_BEATS * code->mb; }

int eng_bit_of(const ldpc_code_t *code, int beat, int lane) {
  int t = ENG_LANES * beat + lane;
  int payload = ldpc_payload_bits(code);
  return beat < PAYLOAD_BEATS ? t : t + code->k * code->z - payload;
}

// Put a field into the area bit vector
static void put(uint32_t words[ENG_AREA_WORDS][8], int low, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    if ((value >> i) & 1) words[bit / 256][(bit % 256) / 32] |= 1u << (bit % 32);
  }
}

void eng_area_pack(const eng_area_t *area, uint32_t words[ENG_AREA_WORDS][8]) {
  memset(words, 0, sizeof(uint32_t) * ENG_AREA_WORDS * 8);
  put(words, 0, 16, (uint32_t)area->seed);
  put(words, 16, 8, (uint32_t)area->iter_limit);
  put(words, 24, 3, (uint32_t)area->global_limit);
  put(words, 28, 4, (uint32_t)area->set);
  put(words, 32, 16, (uint32_t)area->tag);
  put(words, 48, 2, (uint32_t)area->erase_mode);
  put(words, 64, 16, (uint32_t)area->erase_start);
  put(words, 80, 16, (uint32_t)area->erase_length);
  put(words, 96, 8, (uint32_t)area->det.g1);
  put(words, 104, 8, (uint32_t)area->det.g2);
  put(words, 112, 1, (uint32_t)area->det.head_known);
  put(words, 113, 1, (uint32_t)area->det.pad_known);
  put(words, 116, 4, (uint32_t)area->det.head);
  put(words, 120, 8, (uint32_t)area->det.pad);
  for (int r = 0; r < ENG_READERS; r++) {
    for (int j = 0; j < ENG_TAPS; j++) put(words, 256 + 12 * (16 * r + j), 12, (uint32_t)area->tap[r][j]);
  }
  for (int c = 0; c < DET_CONDITIONS; c++) {
    const det_cond_t *cond = &area->det.cond[c];
    int low = 768 + 40 * c;
    put(words, low, 7, (uint32_t)cond->p1);
    put(words, low + 7, 7, (uint32_t)cond->p2);
    put(words, low + 14, 7, (uint32_t)cond->p3);
    put(words, low + 21, 6, (uint32_t)cond->bias);
    put(words, low + 27, 8, (uint32_t)cond->weight);
    put(words, low + 35, 5, (uint32_t)cond->offset);
  }
}

// Erasure flag of bit j of beat b under the area's mode
static int erased(const eng_area_t *area, const eng_samples_t *samples, int beat, int lane, int j) {
  switch (area->erase_mode) {
    case 1:
      return 0;
    case 2:
      return j >= area->erase_start && j < area->erase_start + area->erase_length;
    default:
      return (samples->erase[beat] >> lane) & 1;
  }
}

// Equalized sample n of the sector, with samples outside the sector taken as zero
static int fir(const eng_samples_t *samples, const eng_area_t *area, int n) {
  long sum = 0;
  int count = ENG_LANES * samples->beats;
  for (int r = 0; r < samples->readers; r++) {
    for (int j = 0; j < ENG_TAPS; j++) {
      int m = n + 8 - j;
      if (m < 0 || m >= count) continue;
      sum += (long)area->tap[r][j] * samples->x[m / ENG_LANES][r][m % ENG_LANES];
    }
  }
  sum += 128;
  long y = sum >= 0 ? sum / 256 : -((-sum + 255) / 256);
  return clamp((int)y, -128, 127);
}

// One detector pass over the sector: a priori from P - L, new channel LLRs out
static int detector_pass(const ldpc_code_t *code, const eng_samples_t *samples, const eng_area_t *area,
                         const ldpc_fixed_state_t *state, const int *channel, int zero_apriori, int *fresh) {
  int beats = samples->beats;
  det_beat_t *stream = calloc((size_t)beats, sizeof(det_beat_t));
  int *out = calloc((size_t)beats * ENG_LANES, sizeof(int));
  int payload = ldpc_payload_bits(code);
  if (!stream || !out) return -1;

  for (int b = 0; b < beats; b++) {
    det_beat_t *beat = &stream[b];
    beat->valid = 1;
    beat->start = b == 0;
    beat->stop = b == beats - 1;
    for (int l = 0; l < ENG_LANES; l++) {
      int j = eng_bit_of(code, b, l);
      beat->y[l] = fir(samples, area, ENG_LANES * b + l);
      beat->erase[l] = erased(area, samples, b, l, j);
      beat->apriori[l] = (zero_apriori || beat->stop) ? 0 : clamp(state->app[j] - channel[j], -32, 31);
    }
  }
  if (det_fixed_run(stream, beats, &area->det, 1, out)) {
    free(stream);
    free(out);
    return -1;
  }

  // Collect the columns, lanes that no beat covers as known zeros
  for (int j = 0; j < code->nb * code->z; j++) fresh[j] = KNOWN_ZERO;
  for (int b = 0; b + 1 < beats; b++) {
    for (int l = 0; l < ENG_LANES; l++) fresh[eng_bit_of(code, b, l)] = out[ENG_LANES * b + l];
  }
  (void)payload;
  free(stream);
  free(out);
  return 0;
}

static int transmitted_column(const ldpc_code_t *code, int column) {
  return column <= (PAYLOAD_BEATS * ENG_LANES - 1) / code->z || column >= code->k;
}

int eng_run(const ldpc_code_t *code, const int *slot_llr, const eng_samples_t *samples,
            const eng_area_t *area, int from_samples, int max_globals, long abort_offset,
            eng_result_t *result, uint8_t *decision) {
  int n = code->nb * code->z;
  int beats = eng_beats(code);
  int limit = area->iter_limit < 1 ? 1 : area->iter_limit;
  int globals = max_globals < area->global_limit ? max_globals : area->global_limit;
  ldpc_fixed_state_t *state = ldpc_fixed_state_new();
  int *channel = malloc(sizeof(int) * (size_t)n);
  int *fresh = malloc(sizeof(int) * (size_t)n);
  int *app = malloc(sizeof(int) * (size_t)n);
  long start;
  int status = 0;

  memset(result, 0, sizeof(*result));
  result->abort_done = -1;
  if (!state || !channel || !fresh || !app || (samples && samples->beats != beats) ||
      ((from_samples || globals > 0) && !samples)) {
    status = -1;
    goto finished;
  }
  if (globals > ENG_RUNS_MAX - 1) globals = ENG_RUNS_MAX - 1;

  // Load the first-pass LLRs, or run a pass from the samples with a zero a priori
  if (from_samples) {
    for (int j = 0; j < n; j++) channel[j] = 0;
    ldpc_fixed_load(code, state, channel);
    if (detector_pass(code, samples, area, state, channel, 1, fresh)) {
      status = -1;
      goto finished;
    }
    for (int j = 0; j < n; j++) channel[j] = transmitted_column(code, j / code->z) ? fresh[j] : 0;
    start = 9 + beats + ENG_PASS_START - 1;
  } else {
    for (int j = 0; j < n; j++) channel[j] = transmitted_column(code, j / code->z) ? slot_llr[j] : 0;
    start = code->nb + 3;
  }
  ldpc_fixed_load(code, state, channel);

  for (int run = 0;; run++) {
    ldpc_fixed_cfg_t cfg = {limit, 0, NULL, 0};
    int resume = run > 0;

    // Abort inside this run's window
    if (abort_offset > 0 && result->abort_done < 0 && abort_offset < start) {
      result->abort_done = abort_offset + 4;
    }
    ldpc_fixed_result_t decode;
    if (abort_offset > start && result->abort_done < 0) {
      ldpc_fixed_state_t *copy = ldpc_fixed_state_new();
      memcpy(copy, state, sizeof(*copy));
      cfg.abort_cycle = abort_offset - start;
      decode = ldpc_fixed_run(code, &cfg, copy, resume, NULL);
      ldpc_fixed_state_free(copy);
      if (decode.aborted) result->abort_done = start + decode.abort_done_cycle + 2;
      cfg.abort_cycle = 0;
    } else if (abort_offset == start && result->abort_done < 0) {
      result->abort_done = abort_offset + 4;
    }
    decode = ldpc_fixed_run(code, &cfg, state, resume, decision);

    result->start[run] = start;
    result->cycles[run] = decode.done_cycle;
    result->decide[run] = start + decode.done_cycle;
    result->done[run] = result->decide[run] + ENG_WRITE_TAIL;
    result->iterations[run] = decode.iterations;
    result->converged[run] = decode.converged;
    result->runs = run + 1;
    if (decode.converged || run >= globals) break;

    // Global iteration: new channel LLRs, APP - L + L', resume
    if (detector_pass(code, samples, area, state, channel, 0, fresh)) {
      status = -1;
      goto finished;
    }
    for (int j = 0; j < n; j++) {
      if (!transmitted_column(code, j / code->z)) {
        app[j] = state->app[j];
        continue;
      }
      app[j] = clamp(state->app[j] - channel[j] + fresh[j], -LDPC_APP_MAX, LDPC_APP_MAX);
      channel[j] = fresh[j];
    }
    ldpc_fixed_write_app(code, state, app);
    start = result->decide[run] + beats + ENG_PASS_START;
  }

  // Abort after the last run: the decoder is idle
  if (abort_offset > 0 && result->abort_done < 0) result->abort_done = abort_offset + 4;

finished:
  ldpc_fixed_state_free(state);
  free(channel);
  free(fresh);
  free(app);
  return status;
}
