// Timing recovery model, one call per clock cycle

#include <string.h>

#include "mk_model_itrx.h"

#define ONE (1LL << ITRX_FRAC)
#define MU_MAX ((1LL << 26) - 1)
#define PERIOD_MAX ((1LL << 24) - 1)
#define FREQ_MAX ((1LL << 23) - 1)
#define PHASE_MAX ((1LL << 26) - 1)
#define BIT_MAX 65535
#define PIPE (ITRX_INTERP_LATENCY + 1)

static long long clamp(long long value, long long low, long long high) {
  return value < low ? low : (value > high ? high : value);
}

static long long wrap_signed(long long value, int width) {
  long long mask = (1LL << width) - 1;
  value &= mask;
  return (value & (1LL << (width - 1))) ? value - (1LL << width) : value;
}

// Loop gain of (4 + mantissa) / 4 times 2^-shift on the error, in Q.22
static long long gain(long long error, int shift, int mantissa) {
  return itrx_floor_shift(error * (4 + mantissa) * ONE + (1LL << (shift + 1)), shift + 2);
}

// Samples per bit times a bit count, rounded up
static long long ratio_ceil(uint32_t ratio, long long bits) {
  return (bits * (long long)ratio + ONE - 1) >> ITRX_FRAC;
}

static itrx_gate_t *gate_at(itrx_t *model, long long index) {
  return index < 0 ? NULL : &model->gates[index % ITRX_GATES];
}

// Row in use on the NCO side in a cycle, which may be a few cycles ahead
static const itrx_row_t *row_in_use(itrx_t *model, long long cycle) {
  itrx_gate_t *next = gate_at(model, model->est_gate);
  if (next != NULL && model->est_gate != model->nco_gate)
    return cycle >= next->nco_start ? &next->row : &model->nco_row;
  return cycle >= model->row_from ? &model->nco_row : &model->old_row;
}

static void reset_state(itrx_t *model) {
  model->known_from = model->cycle;
  memset(&model->nco_row, 0, sizeof model->nco_row);
  memset(&model->old_row, 0, sizeof model->old_row);
  model->row_from = 0;
  model->est_gate = -1;
  model->nco_gate = -1;
  model->mu = 0;
  model->bit_count = 0;
  model->period = ONE;
  model->freq = 0;
  model->phase = 0;
  model->error = 0;
  model->error_acq = 0;
  model->acq_end = 0;
  memset(model->pipe_count, 0, sizeof model->pipe_count);
  model->stream_fill = 0;
  memset(model->stream_z_prev, 0, sizeof model->stream_z_prev);
  memset(model->stream_d_prev, 0, sizeof model->stream_d_prev);
  memset(model->error_due, 0, sizeof model->error_due);
  memset(model->acq_due, 0, sizeof model->acq_due);
  model->level = 0;
  model->stop_held = 0;
  model->out.valid = 0;
  model->out.start = 0;
  model->out.stop = 0;
}

void itrx_init(itrx_t *model, int readers) {
  memset(model, 0, sizeof *model);
  itrx_tables_init();
  model->readers = readers;
  model->cycle = 0;
  reset_state(model);

  // Nothing is known before the first reset
  model->known_from = 1LL << 62;
  for (int i = 0; i < ITRX_HISTORY; i++) model->history[i].cycle = -1;
}

// Conditioned sample of a reader, by word cycle and lane
static int sample(const itrx_t *model, long long word, int lane, int reader, int *known,
                  int *erase) {
  const itrx_word_t *entry = &model->history[word % ITRX_HISTORY];
  if (word < model->known_from || entry->cycle != word) {
    *known = 0;
    *erase = 0;
    return 0;
  }
  *known = 1;
  *erase = (entry->erase[reader] >> lane) & 1;
  return (int)(int8_t)(entry->data[reader] >> (8 * lane));
}

// Correction from a line fitted through the angles of the windows with few erased samples
static void estimate(itrx_gate_t *gate, int both) {
  int erased_max = both ? ITRX_WINDOW_ERASED_MAX_BOTH : ITRX_WINDOW_ERASED_MAX;
  long long ratio = gate->row.ratio >> 8;
  long long count = 0, sum_t = 0, sum_tt = 0, sum_r = 0, sum_tr = 0;
  long long weight = 0;
  int reference = -1;

  gate->window_mask = 0;
  for (int w = 0; w < ITRX_WINDOWS; w++) {
    if (gate->window_erased[w] > erased_max) continue;
    gate->window_mask |= 1 << w;
    if (reference < 0) reference = w;
    long long t = 2 * w - 5;
    long long r = wrap_signed(gate->angle[w] - gate->angle[reference], 18);
    count++;
    sum_t += t;
    sum_tt += t * t;
    sum_r += r;
    sum_tr += t * r;
  }

  // Reciprocal of the fit's determinant, as the constant table holds it
  if (count >= 2) {
    long long determinant = count * sum_tt - sum_t * sum_t;
    weight = ((1LL << 21) + determinant) / (2 * determinant);
  }

  gate->error_d = itrx_floor_shift(8 * (count * sum_tr - sum_t * sum_r) * weight + (1LL << 19), 20);
  if (reference < 0) {
    gate->phase_e = 0;
  } else {
    long long offset = itrx_floor_shift((sum_tt * sum_r - sum_t * sum_tr) * weight + (1LL << 19), 20);
    gate->phase_e = (gate->angle[reference] + (1LL << 15) + offset) & 0xffff;
  }
  gate->freq = clamp(itrx_round_shift(ratio * gate->error_d, 14), -FREQ_MAX - 1, FREQ_MAX);
}

// Feed one registered word to the estimator of the newest gate
static void estimator_word(itrx_t *model, const itrx_in_t *in) {
  itrx_gate_t *gate = gate_at(model, model->est_gate);
  long long word;
  long long low[ITRX_WINDOWS];
  long long high[ITRX_WINDOWS];
  long long f;
  long long delta;
  int both;

  if (gate == NULL) return;
  word = model->cycle - gate->first_word;
  f = gate->row.pre_freq >> 2;
  both = model->readers == 2 && gate->row.both_readers;
  delta = itrx_floor_shift((long long)gate->row.reader_delay * f, 5);
  for (int w = 0; w < ITRX_WINDOWS; w++) {
    low[w] = ratio_ceil(gate->row.ratio, ITRX_WINDOW_BITS * w);
    high[w] = ratio_ceil(gate->row.ratio, ITRX_WINDOW_BITS * (w + 1));
  }

  // Accumulate every unerased lane into its window, reader 1 at its own reference phase
  for (int lane = 0; lane < ITRX_LANES; lane++) {
    long long index = 8 * word + lane;
    long long theta0 = ((((8 * word) & 0xffffff) * f) + lane * f) & 0xffffff;
    for (int r = 0; r < (both ? 2 : 1); r++) {
      long long theta = (theta0 - (r == 1 ? delta : 0)) & 0xffffff;
      int s = (int)(((theta + (1LL << 15)) >> 16) & 63);
      int h = (int)(((theta + (1LL << 17)) >> 18) & 63);
      int x = (int)(int8_t)(in->data[r] >> (8 * lane));
      int erased = (in->erase[r] >> lane) & 1;
      long long v = erased ? 0 : itrx_floor_shift((long long)x * itrx_hann[h] + 128, 8);
      for (int w = 0; w < ITRX_WINDOWS; w++) {
        if (index < low[w] || index >= high[w]) continue;
        gate->window_erased[w] += erased;
        gate->accum_c[w] = wrap_signed(gate->accum_c[w] + v * itrx_sine[(s + 16) & 63], 24);
        gate->accum_s[w] = wrap_signed(gate->accum_s[w] + v * itrx_sine[s], 24);
      }
    }
  }

  // Close the windows whose last sample is in this word
  for (int w = 0; w < ITRX_WINDOWS; w++) {
    if (gate->window_done[w] || ((high[w] - 1) >> 3) != word) continue;
    gate->angle[w] = itrx_cordic(gate->accum_c[w], gate->accum_s[w]);
    gate->window_done[w] = 1;
    if (w == ITRX_WINDOWS - 1) {
      long long issue = model->cycle + 1 + ITRX_ISSUE_DELAY;
      estimate(gate, both);
      gate->issue = issue > gate->nco_start + 1 ? issue : gate->nco_start + 1;
    }
  }
}

// Interpolate one instant for one reader
static void interpolate(itrx_t *model, long long position, int reader, itrx_baud_t *baud) {
  long long delay =
      (reader == 1) ? row_in_use(model, model->cycle + ITRX_POSITION_STAGE)->reader_delay : 0;
  long long q = position + delay * (1LL << 17) + (1LL << 16);
  int phase = (int)(itrx_floor_shift(q, 17) & 31);
  long long base = clamp(itrx_floor_shift(q, ITRX_FRAC), ITRX_BASE_MIN, ITRX_BASE_MAX);
  if (itrx_floor_shift(q, ITRX_FRAC) > ITRX_BASE_MAX) model->base_clamped[reader]++;
  long long window = model->cycle - ITRX_LINE_LATENCY;
  long long sum = 0;
  int known = 1;
  int erase = 0;
  int erase_known = 1;

  for (int t = 0; t < ITRX_TAPS; t++) {
    long long index = base - 2 + t;
    long long word = window + itrx_floor_shift(index, 3);
    int flag;
    int tap_known;
    int x = sample(model, word, (int)(index & 7), reader, &tap_known, &flag);
    known &= tap_known;
    sum += (long long)x * itrx_coef[phase][t];
    if (t == 2 || t == 3) {
      erase |= flag;
      erase_known &= tap_known;
    }
  }
  sum = itrx_floor_shift(sum + 128, 8);
  baud->value[reader] = (int)clamp(sum, -128, 127);
  baud->data_known[reader] = known;
  baud->erase[reader] = erase;
  baud->erase_known[reader] = erase_known;
}

// Weighted stream of both readers, or 0 when the row of its cycle does not combine them
static int combined(const itrx_t *model, const itrx_row_t *row) {
  return model->readers == 2 && row->both_readers && (row->weight0 != 0 || row->weight1 != 0);
}

// Short path and Mueller-Muller terms of one baud sample of each reader
static void track_sample(itrx_t *model, const int x[ITRX_READERS], int tracked,
                         long long term[ITRX_READERS]) {
  const itrx_row_t *row = row_in_use(model, model->cycle + ITRX_TAP_STAGE);
  long long tap = row->tap;
  long long threshold = row_in_use(model, model->cycle + ITRX_THRESHOLD_STAGE)->threshold;
  int counted = model->stream_fill >= 3 && model->stream_tracked[0] && model->stream_tracked[1] &&
                model->stream_tracked[2] && tracked;
  int stream[ITRX_READERS] = {x[0], x[1]};

  // Replace reader 0's stream by the weighted sum of both when the row of this cycle asks for it.
  // Reader 1's own stream runs on, so its history is current when a later row sums the terms.
  if (combined(model, row)) {
    long long w0 = row->weight0 < ITRX_WEIGHT_ONE ? row->weight0 : ITRX_WEIGHT_ONE;
    long long w1 = row->weight1 < ITRX_WEIGHT_ONE ? row->weight1 : ITRX_WEIGHT_ONE;
    stream[0] = (int)itrx_floor_shift(w0 * x[0] + w1 * x[1] + 2, 2);
    model->combined_samples++;
  }

  // Short path and terms of each stream, both under reader 0's tracked flags
  for (int r = 0; r < ITRX_READERS; r++) {
    int *history = model->stream_x[r];
    term[r] = 0;
    if (model->stream_fill >= 2) {
      long long z = history[2] + itrx_floor_shift(tap * (history[1] + stream[r]) + 32, 6);
      int d = (z > threshold) ? 1 : ((z < -threshold) ? -1 : 0);
      if (counted) term[r] = z * model->stream_d_prev[r] - model->stream_z_prev[r] * d;
      model->stream_z_prev[r] = z;
      model->stream_d_prev[r] = d;
    }
    history[0] = history[1];
    history[1] = history[2];
    history[2] = stream[r];
  }
  model->stream_tracked[0] = model->stream_tracked[1];
  model->stream_tracked[1] = model->stream_tracked[2];
  model->stream_tracked[2] = tracked;
  if (model->stream_fill < 3) model->stream_fill++;
}

// Fill the output register from the oldest eight entries
static void read_beat(itrx_t *model) {
  itrx_out_t *out = &model->out;
  int start_lane = -1;
  out->valid = 1;
  out->start = 0;
  out->stop = 0;
  for (int r = 0; r < ITRX_READERS; r++) {
    out->data[r] = 0;
    out->erase[r] = 0;
    out->data_known[r] = 0;
    out->erase_known[r] = 0;
  }
  for (int lane = 0; lane < ITRX_LANES; lane++) {
    if (model->fifo[lane].start) start_lane = lane;
  }
  for (int lane = 0; lane < ITRX_LANES; lane++) {
    const itrx_baud_t *baud = &model->fifo[lane];
    out->window[lane] = baud->window;
    for (int r = 0; r < ITRX_READERS; r++) {
      out->data[r] |= (uint64_t)(uint8_t)baud->value[r] << (8 * lane);
      out->erase[r] |= (uint8_t)(baud->erase[r] << lane);
      out->data_known[r] |= (uint8_t)(baud->data_known[r] << lane);
      out->erase_known[r] |= (uint8_t)(baud->erase_known[r] << lane);
    }
    if (baud->start) {
      const itrx_gate_t *gate = &model->gates[baud->gate % ITRX_GATES];
      out->start = 1;
      out->start_lane = (unsigned)lane;
      out->set = gate->set;
      out->tag = gate->tag;
      out->record = gate->record;
    }

    // Leave unmarked a stop at or before the start lane, because the start ends its gate
    if (baud->stop) {
      if (lane > start_lane) out->stop = 1;
      out->stop_lane = (unsigned)lane;
    }
  }
  memmove(&model->fifo[0], &model->fifo[ITRX_LANES],
          sizeof(itrx_baud_t) * (ITRX_DEPTH - ITRX_LANES));
  model->level -= ITRX_LANES;
}

// Lay the instants of this cycle's window and run the loop
static void nco_cycle(itrx_t *model) {
  long long c = model->cycle;
  itrx_gate_t *gate;
  itrx_gate_t *ending;
  int switching;
  long long mu;
  long long bits;
  long long phase = model->phase;
  long long phase_next;
  long long freq = model->freq;
  long long error;
  int acq;
  int acquiring;
  long long terms = 0;
  long long position;
  int count = 0;
  itrx_baud_t *window = model->pipe[c % PIPE];
  int arriving = (int)((c + 1) % PIPE);

  // Take the next gate's row and clear the loop
  ending = gate_at(model, model->nco_gate);
  gate = gate_at(model, model->est_gate);
  switching = gate != NULL && c == gate->nco_start - 1;
  if (switching) {
    model->old_row = model->nco_row;
    model->row_from = c + 1;
    model->nco_gate = model->est_gate;
    model->nco_row = gate->row;
    freq = 0;
  }
  gate = gate_at(model, model->nco_gate);

  // Form the next phase correction and error from the window five cycles back, on the gain pair
  // that its acquisition flag chooses
  error = model->error_due[c % 8];
  acq = model->acq_due[c % 8];
  model->error_due[c % 8] = 0;
  model->acq_due[c % 8] = 0;
  {
    const itrx_row_t *row = row_in_use(model, c);
    long long value =
        acq ? gain(error, row->kp_acq, row->kp_acq_frac) : gain(error, row->kp, row->kp_frac);
    if (value < -PHASE_MAX - 1 || value > PHASE_MAX) model->phase_saturated++;
    phase_next = switching ? 0 : clamp(value, -PHASE_MAX - 1, PHASE_MAX);
  }

  // Start the gate at zero phase
  mu = model->mu;
  bits = model->bit_count;
  if (gate != NULL && c == gate->nco_start) {
    mu = 0;
    bits = 0;
  }

  // Flag the windows after the step and before the stop whose bit count is below the span end
  acquiring = gate != NULL && c >= gate->nco_start && c < gate->nco_stop && gate->step_cycle >= 0 &&
              c > gate->step_cycle && bits < model->acq_end;
  if (acquiring) gate->acq_windows++;
  if (gate != NULL && c >= gate->nco_start && c < gate->nco_stop) gate->acq_last = acquiring;

  // Hold the stop for the first instant laid, which can be the next gate's first instant
  if (ending != NULL && c >= ending->nco_stop && !ending->stop_marked) {
    model->stop_held = 1;
    ending->stop_marked = 1;
  }

  // Lay the instants
  position = mu;
  while (count < ITRX_LANES && position < 8 * ONE) {
    itrx_baud_t *baud = &window[count];
    int tracked;
    memset(baud, 0, sizeof *baud);
    for (int r = 0; r < ITRX_READERS; r++) interpolate(model, position + phase + phase_next, r, baud);
    baud->gate = (int)(gate != NULL ? model->nco_gate : 0);
    baud->window = c;
    baud->start = (gate != NULL && c == gate->nco_start && count == 0);
    if (model->stop_held) {
      baud->stop = 1;
      model->stop_held = 0;
    }

    // Track inside the gate once the step has been taken
    tracked = gate != NULL && c >= gate->nco_start && c < gate->nco_stop && gate->issue >= 0 &&
              c >= gate->issue + 7 && bits + count >= gate->row.handover;
    if (tracked && !baud->data_known[0]) model->unknown_tracked++;
    if (model->trace != NULL && gate != NULL && c >= gate->nco_start && c < gate->nco_stop &&
        model->trace_count < model->trace_max)
      model->trace[model->trace_count++] =
          8 * (c - gate->nco_start) * ONE + position + phase + phase_next;
    {
      long long term[ITRX_READERS];
      int x[ITRX_READERS] = {baud->value[0], baud->value[1]};
      const itrx_row_t *row = row_in_use(model, c + ITRX_THRESHOLD_STAGE);
      int both = model->readers == 2 && row->both_readers && row->weight0 == 0 && row->weight1 == 0;
      track_sample(model, x, tracked, term);
      if (term[0] != 0 && gate != NULL) gate->terms++;
      terms += term[0] + (both ? term[1] : 0);
    }
    count++;
    position = mu + count * model->period;
  }
  model->pipe_count[c % PIPE] = count;
  model->window_sizes[count]++;
  model->error_due[(c + ITRX_ERROR_LATENCY) % 8] = wrap_signed(terms, 16);
  model->acq_due[(c + ITRX_ERROR_LATENCY) % 8] = acquiring;

  // Sample the bit count for the step
  if (gate != NULL && gate->issue >= 0 && c == gate->issue + 2) {
    long long ratio = gate->row.ratio >> 8;
    long long delay = 64 * gate->phase_e + gate->error_d * (bits - ITRX_PHASE_BIT);
    long long span = 1LL << ITRX_FRAC;
    delay = ((delay % span) + span) % span;
    gate->step_bit = bits;
    gate->step = itrx_round_shift(ratio * delay, 14);
  }

  // Advance the phase and the bit count
  {
    long long next = position - 8 * ONE + phase;
    if (gate != NULL && gate->issue >= 0 && c == gate->issue + 6) {
      if (c < gate->nco_stop) {
        next += gate->step;
        gate->step_cycle = c;
        model->acq_end = (bits + 8LL * row_in_use(model, c)->acq_len) & ((1LL << 17) - 1);
      } else {
        gate->step_dropped = 1;
      }
    }
    if (next < 0) model->mu_clamped++;
    model->mu = clamp(next, 0, MU_MAX);
    model->bit_count = bits + count > BIT_MAX ? BIT_MAX : bits + count;
  }

  // Form the period for the next window
  {
    long long period = (long long)model->nco_row.ratio + freq;
    if (gate != NULL && (period < ONE || period > PERIOD_MAX)) model->period_clamped++;
    model->period = clamp(period, ONE, PERIOD_MAX);
  }

  // Integrate the registered error on its window's gain pair, then register the next phase
  // correction, error and flag
  {
    const itrx_row_t *row = row_in_use(model, c);
    long long update = model->error_acq ? gain(model->error, row->ki_acq, row->ki_acq_frac)
                                        : gain(model->error, row->ki, row->ki_frac);
    long long sum = freq + update;
    if (sum < -FREQ_MAX - 1 || sum > FREQ_MAX) model->freq_saturated++;
    model->freq = clamp(sum, -FREQ_MAX - 1, FREQ_MAX);
  }
  model->phase = phase_next;
  model->error = error;
  model->error_acq = acq;

  // Load the estimate only while the gate is open at the NCO
  if (gate != NULL && c == gate->issue) {
    if (c < gate->nco_stop) model->freq = gate->freq;
    else gate->freq_dropped = 1;
  }

  // Let the clear win over this cycle's update
  if (switching) {
    model->phase = 0;
    model->error = 0;
    model->freq = 0;
  }

  // Elastic buffer, read first and then write
  if (model->level >= ITRX_LANES) read_beat(model);
  else model->out.valid = 0;
  for (int i = 0; i < model->pipe_count[arriving]; i++) {
    if (model->level >= ITRX_DEPTH) {
      model->overflow++;
      break;
    }
    model->fifo[model->level++] = model->pipe[arriving][i];
  }
  model->pipe_count[arriving] = 0;
  if (model->level == ITRX_DEPTH - 1) model->full_levels++;
  if (gate != NULL && c >= gate->nco_start && c < gate->nco_stop) {
    if (model->level < gate->level_min) gate->level_min = model->level;
    if (model->level > gate->level_max) gate->level_max = model->level;
  }
}

void itrx_step(itrx_t *model, const itrx_in_t *in) {
  itrx_word_t *entry = &model->history[model->cycle % ITRX_HISTORY];

  // Hold the word in the delay line
  entry->cycle = model->cycle;
  for (int r = 0; r < ITRX_READERS; r++) {
    entry->data[r] = in->data[r];
    entry->erase[r] = in->erase[r];
  }

  if (!in->rst_n) {
    reset_state(model);
    model->cycle++;
    return;
  }

  // Open a gate at its first word
  if (in->start) {
    itrx_gate_t *gate = &model->gates[model->gate_count % ITRX_GATES];
    memset(gate, 0, sizeof *gate);
    gate->first_word = model->cycle;
    gate->nco_start = model->cycle + ITRX_LINE_LATENCY;
    gate->nco_stop = 1LL << 62;
    gate->row = model->next_row;
    gate->set = in->set;
    gate->tag = in->tag;
    gate->record = in->record;
    gate->issue = -1;
    gate->step_bit = -1;
    gate->step_cycle = -1;
    gate->level_min = ITRX_DEPTH;
    gate->level_max = -1;
    model->est_gate = model->gate_count++;
  } else if (in->stop && model->est_gate >= 0) {
    itrx_gate_t *gate = gate_at(model, model->est_gate);
    if (gate->nco_stop > model->cycle + ITRX_LINE_LATENCY)
      gate->nco_stop = model->cycle + ITRX_LINE_LATENCY;
  }

  estimator_word(model, in);
  nco_cycle(model);

  // Take row 0 into the next copy
  if (in->zrow_valid && in->zrow_index == 0) model->next_row = itrx_row_decode(in->zrow_word);
  model->cycle++;
}
