// Servo demodulator model

#include <math.h>
#include <stdlib.h>

#include "mk_model_servo.h"

static const double pi = 3.14159265358979323846;

static const int dft_cos[MKS_LANES] = {127, 117, 90, 49, 0, -49, -90, -117};
static const int dft_sin[MKS_LANES] = {0, 49, 90, 117, 127, 117, 90, 49};

// Floor shift of a signed value
static int64_t shift_down(int64_t value, int amount) {
  int64_t unit = (int64_t)1 << amount;
  if (value >= 0) return value / unit;
  return -((-value + unit - 1) / unit);
}

static int sample(const mks_input_t *input, long g, int lane) {
  long index = input->start + g;
  if (index < 0 || index >= input->count) return 0;
  return input->x[index][lane];
}

// Filtered sample of phase p over words g - 1 and g
static int filtered(const mks_input_t *input, long g, int p) {
  int w[2 * MKS_LANES];
  for (int i = 0; i < MKS_LANES; i++) {
    w[i] = sample(input, g - 1, i);
    w[MKS_LANES + i] = sample(input, g, i);
  }
  return w[p + 3] + 2 * w[p + 4] + w[p + 5];
}

void mks_fields_unpack(mks_fields_t *fields, const uint64_t row28[2], const uint64_t row29[2]) {
  fields->sam_pattern = (uint16_t)(row28[0] & 0xffff);
  fields->sam_tol = (int)((row28[0] >> 16) & 0xf);
  fields->burst_shift = (int)((row28[0] >> 20) & 0xf);
  fields->acq_delay = (int)((row28[0] >> 24) & 0xff);
  fields->threshold = (int)((row28[0] >> 32) & 0x3ff);
  fields->reference = (int)((row28[0] >> 48) & 0x3ff);
  fields->sam_limit = (int)(row28[1] & 0x3ff);
  for (int x = 0; x < MKS_BURSTS; x++) fields->offset[x] = (int)((row29[0] >> (16 * x)) & 0x3ff);
  fields->burst_len = (int)(row29[1] & 0xff);
}

uint32_t mks_rec(int k) {
  uint64_t d = 513u + 2u * (uint64_t)k;
  return (uint32_t)((((uint64_t)1 << 26) + d) / (2 * d));
}

int16_t mks_ratio(uint32_t p, uint32_t q) {
  int64_t s = (int64_t)p + q;
  int64_t d = (int64_t)p - q;
  if (s == 0) return 0;

  // Normalize the sum to a 9-bit mantissa
  int lead = 0;
  while ((s >> (lead + 1)) != 0) lead++;
  int64_t mantissa = lead >= 8 ? s >> (lead - 8) : s << (8 - lead);
  int64_t rec = mks_rec((int)(mantissa - 256));

  // Scale and round
  int64_t value = shift_down(d * rec + ((int64_t)1 << (lead + 1)), lead + 2);
  return (int16_t)(uint16_t)(value & 0xffff);
}

static uint32_t burst_amplitude(const mks_fields_t *fields, const mks_input_t *input, long first) {
  int64_t in_phase = 0;
  int64_t quadrature = 0;
  for (int j = 0; j < fields->burst_len; j++) {
    int64_t c = 0;
    int64_t s = 0;
    for (int i = 0; i < MKS_LANES; i++) {
      c += (int64_t)sample(input, first + j, i) * dft_cos[i];
      s += (int64_t)sample(input, first + j, i) * dft_sin[i];
    }
    in_phase += (j & 1) ? -c : c;
    quadrature += (j & 1) ? -s : s;
  }

  // Vector the magnitude with ten CORDIC steps
  int64_t x = llabs(in_phase);
  int64_t y = llabs(quadrature);
  for (int k = 0; k < MKS_CORDIC_STEPS; k++) {
    int64_t x_next = y >= 0 ? x + shift_down(y, k) : x - shift_down(y, k);
    int64_t y_next = y >= 0 ? y - shift_down(x, k) : y + shift_down(x, k);
    x = x_next;
    y = y_next;
  }
  int64_t magnitude = x >> fields->burst_shift;
  return magnitude > 65535 ? 65535u : (uint32_t)magnitude;
}

// Two-state Viterbi over the 24 Manchester bits after the mark
static uint32_t decode_bits(const mks_fields_t *fields, const mks_input_t *input, long m,
                            const int *y, long y_first) {
  const int ref = fields->reference;
  int64_t gamma[2];
  uint32_t path[2] = {0, 0};
  int ym = y[m - y_first];
  gamma[0] = abs(ym) < abs(ym + ref) ? abs(ym) : abs(ym + ref);
  gamma[1] = abs(ym) < abs(ym - ref) ? abs(ym) : abs(ym - ref);
  (void)input;

  for (int i = 0; i < MKS_CODE_BITS; i++) {
    int u = y[m + 1 + 2 * i - y_first];
    int v = y[m + 2 + 2 * i - y_first];
    int64_t next_gamma[2];
    uint32_t next_path[2];
    for (int n = 0; n < 2; n++) {
      int b = 1 - n;
      int64_t cand[2];
      for (int s = 0; s < 2; s++) cand[s] = gamma[s] + abs(u - (b - s) * ref);
      int survivor = cand[0] <= cand[1] ? 0 : 1;
      next_gamma[n] = cand[survivor] + abs(v - (1 - 2 * b) * ref);
      next_path[n] = (path[survivor] << 1) | (uint32_t)b;
    }
    gamma[0] = next_gamma[0];
    gamma[1] = next_gamma[1];
    path[0] = next_path[0];
    path[1] = next_path[1];
  }

  // Close on the boundary into the level-0 gap
  int y_close = y[m + 49 - y_first];
  int64_t end0 = gamma[0] + abs(y_close);
  int64_t end1 = gamma[1] + abs(y_close + ref);
  return end0 <= end1 ? path[0] : path[1];
}

void mks_demod(const mks_fields_t *fields, const mks_input_t *input, long g_end, uint16_t tag,
               int set, uint32_t stamp, mks_result_t *result) {
  long a0 = MKS_FIELDS_AT + fields->acq_delay;
  long b0 = a0 + MKS_BOUNDARY_AFTER;
  result->kind = MKS_MISS;
  result->mark = -1;
  result->last = -1;
  result->track = 0;
  result->sector = 0;
  result->pes = 0;
  result->qpes = 0;
  for (int x = 0; x < MKS_BURSTS; x++) result->amp[x] = 0;
  for (int w = 0; w < MKS_FRAME_WORDS; w++) result->word[w] = 0;

  // Pick the cell phase
  int64_t energy[MKS_LANES] = {0};
  for (long g = a0; g < a0 + MKS_ACQ_WORDS; g++) {
    for (int p = 0; p < MKS_LANES; p++) energy[p] += abs(filtered(input, g, p));
  }
  int phase = 0;
  for (int p = 1; p < MKS_LANES; p++) {
    if (energy[p] > energy[phase]) phase = p;
  }
  result->phase = phase;

  // Boundary samples from B0 up to the last word any later step reads
  long y_last = fields->sam_limit + 49;
  if (y_last < b0) y_last = b0;
  long y_count = y_last - b0 + 1;
  int *y = malloc(sizeof(int) * (size_t)y_count);
  if (y == NULL) abort();
  for (long g = b0; g <= y_last; g++) y[g - b0] = filtered(input, g, phase);

  // Search the mark
  long m = -1;
  for (long g = b0 + MKS_MARK_LEN - 1; g <= fields->sam_limit && g < g_end; g++) {
    int errors = 0;
    for (int i = 0; i < MKS_MARK_LEN; i++) {
      int flag = abs(y[g - (MKS_MARK_LEN - 1) + i - b0]) >= fields->threshold;
      errors += flag ^ ((fields->sam_pattern >> i) & 1);
    }
    if (errors <= fields->sam_tol) {
      m = g;
      break;
    }
  }
  if (m < 0) {
    free(y);
    return;
  }
  result->mark = (int)m;

  // Check the frame fits in the gate
  int span = 50;
  for (int x = 0; x < MKS_BURSTS; x++) {
    if (fields->offset[x] + fields->burst_len > span) span = fields->offset[x] + fields->burst_len;
  }
  result->last = (int)(m + span - 1);
  if (g_end <= result->last) {
    result->kind = MKS_TRUNC;
    free(y);
    return;
  }
  result->kind = MKS_FRAME;

  // Decode track and sector
  uint32_t bits = decode_bits(fields, input, m, y, b0);
  free(y);
  uint32_t gray = (bits >> 8) & 0xffff;
  uint32_t track = gray;
  for (int k = 14; k >= 0; k--) {
    uint32_t above = (track >> (k + 1)) & 1;
    track = (track & ~(1u << k)) | ((above ^ ((gray >> k) & 1)) << k);
  }
  result->track = track;
  result->sector = bits & 0xff;

  // Measure the bursts and normalize
  for (int x = 0; x < MKS_BURSTS; x++) {
    result->amp[x] = burst_amplitude(fields, input, m + fields->offset[x]);
  }
  result->pes = mks_ratio(result->amp[0], result->amp[1]);
  result->qpes = mks_ratio(result->amp[2], result->amp[3]);

  // Pack the frame
  result->word[0] = (uint32_t)tag | ((uint32_t)(set & 0xf) << 16);
  result->word[1] = stamp + (uint32_t)m;
  result->word[2] = result->track | (result->sector << 16);
  result->word[3] = result->amp[0] | (result->amp[1] << 16);
  result->word[4] = result->amp[2] | (result->amp[3] << 16);
  result->word[5] = (uint32_t)(uint16_t)result->pes | ((uint32_t)(uint16_t)result->qpes << 16);
}

void mks_exact_ratios(const mks_fields_t *fields, const mks_input_t *input, int mark,
                      double *pes, double *qpes) {
  double amp[MKS_BURSTS];
  for (int x = 0; x < MKS_BURSTS; x++) {
    double re = 0.0;
    double im = 0.0;
    for (int j = 0; j < fields->burst_len; j++) {
      for (int i = 0; i < MKS_LANES; i++) {
        double angle = pi * (double)(j * MKS_LANES + i) / 8.0;
        double value = sample(input, mark + fields->offset[x] + j, i);
        re += value * cos(angle);
        im += value * sin(angle);
      }
    }
    amp[x] = sqrt(re * re + im * im);
  }
  *pes = amp[0] + amp[1] > 0.0 ? (amp[0] - amp[1]) / (amp[0] + amp[1]) : 0.0;
  *qpes = amp[2] + amp[3] > 0.0 ? (amp[2] - amp[3]) / (amp[2] + amp[3]) : 0.0;
}

int mks_stream(mks_offer_t *offers, int count, int (*ready)(long cycle, void *context),
               void *context, long until) {
  int fifo[MKS_FIFO_FRAMES];
  int fifo_count = 0;
  int head_word = 0;
  int out_valid = 0;
  int out_frame = -1;
  int out_word = 0;
  int next_offer = 0;
  int drops = 0;
  int pending = 0;

  for (int i = 0; i < count; i++) {
    offers[i].dropped = 0;
    offers[i].first_word = -1;
    offers[i].last_word = -1;
  }
  long start = count > 0 ? offers[0].offer : 0;
  for (long cycle = start; cycle < until; cycle++) {
    int count_at_start = fifo_count;

    // Transfer the output word
    int accepted = out_valid && ready(cycle, context);
    if (accepted) {
      if (out_word == 0) offers[out_frame].first_word = cycle;
      if (out_word == MKS_FRAME_WORDS - 1) offers[out_frame].last_word = cycle;
    }

    // Load the next word from the head frame
    if (!out_valid || accepted) {
      if (fifo_count > 0) {
        out_valid = 1;
        out_frame = fifo[0];
        out_word = head_word;
        if (head_word == MKS_FRAME_WORDS - 1) {
          for (int i = 1; i < fifo_count; i++) fifo[i - 1] = fifo[i];
          fifo_count--;
          head_word = 0;
        } else {
          head_word++;
        }
      } else {
        out_valid = 0;
      }
    }

    // Offer frames of this cycle
    while (next_offer < count && offers[next_offer].offer == cycle) {
      if (count_at_start >= MKS_FIFO_FRAMES) {
        offers[next_offer].dropped = 1;
        drops++;
      } else {
        fifo[fifo_count++] = next_offer;
      }
      next_offer++;
    }

    // Stop once everything offered has left
    pending = next_offer < count || fifo_count > 0 || out_valid;
    if (!pending) break;
  }
  return drops;
}
