// Double-precision read chain: timing recovery, detector, adaptation and engine

#include <complex.h>
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_acc.h"
#include "mk_model_eng.h"
#include "mk_model_itrx.h"

#define PI 3.14159265358979323846
#define LANES 8
#define START_PENALTY 1024.0
#define PAD_PENALTY 1024.0

// Interpolate at gate sample time t with the exact fraction, the raised-cosine windowed sinc of
// the timing recovery study normalized to unit DC gain
static double interpolate(const double *samples, int count, double t) {
  double base = floor(t);
  double frac = t - base;
  double weight[6];
  double sum = 0.0;
  double y = 0.0;
  for (int i = 0; i < 6; i++) {
    double d = (double)(i - 2) - frac;
    double s = fabs(d) < 1e-12 ? 1.0 : sin(PI * d) / (PI * d);
    weight[i] = s * 0.5 * (1.0 + cos(PI * d / 3.0));
    sum += weight[i];
  }
  for (int i = 0; i < 6; i++) {
    int n = (int)base - 2 + i;
    if (n < count) y += weight[i] / sum * samples[n];
  }
  return y;
}

static double wrap(double x, double range) { return x - range * floor(x / range + 0.5); }

// Hann-weighted correlation with the preamble fundamental
static double complex correlate(const double *samples, int low, int high, double start, double ratio) {
  double complex sum = 0.0;
  for (int n = low; n < high; n++) {
    double w = sin(PI * (n - start) / (16.0 * ratio));
    sum += w * w * samples[n] * cexp(-2.0 * PI * I * n / (4.0 * ratio));
  }
  return sum;
}

static double peak_bits(double complex c) { return -carg(c) / (2.0 * PI) * 4.0; }

int itr_chain_double(const itr_chain_cfg_t *cfg, const double *samples, int words, double *baud, int max_baud) {
  double ratio = cfg->ratio;
  int count = LANES * words;
  double *phase_add = calloc((size_t)words + 64, sizeof(double));
  double *freq_add = calloc((size_t)words + 64, sizeof(double));
  double *position_add = calloc((size_t)words + 64, sizeof(double));
  double kp_gain = ldexp((4.0 + cfg->kp_frac) / 4.0, -cfg->kp);
  double ki_gain = ldexp((4.0 + cfg->ki_frac) / 4.0, -cfg->ki);
  double kp_acq_gain = ldexp((4.0 + cfg->kp_acq_frac) / 4.0, -cfg->kp_acq);
  double ki_acq_gain = ldexp((4.0 + cfg->ki_acq_frac) / 4.0, -cfg->ki_acq);
  int acq_end = -1;
  double mu = 0.0;
  double freq = 0.0;
  double step_samples = 0.0;
  double hist[3] = {0.0, 0.0, 0.0};
  double prev_y = 0.0;
  int prev_d = 0;
  int prev_valid = 0;
  int instants = 0;
  int tracking = 0;

#ifdef ITRX_WINDOWS
  // Fit a line through the phases of six contiguous preamble windows, relative to window 2
  double peak[ITRX_WINDOWS];
  double slope = 0.0;
  double mean = 0.0;
  for (int w = 0; w < ITRX_WINDOWS; w++) {
    int low = (int)ceil(16.0 * w * ratio);
    int high = (int)ceil(16.0 * (w + 1) * ratio);
    peak[w] = peak_bits(correlate(samples, low, high, 16.0 * w * ratio, ratio));
  }
  for (int w = 0; w < ITRX_WINDOWS; w++) {
    double relative = wrap(peak[w] - peak[2], 4.0);
    slope += (2 * w - 5) * relative;
    mean += relative;
  }
  double delta = slope / 560.0;
  double est_b = peak[2] + mean / ITRX_WINDOWS;
  double centre = ITRX_PHASE_BIT;
  int last_sample = (int)ceil(96.0 * ratio) - 1;
#else
  // Estimate phase and frequency from three preamble windows of the raw samples
  int a_high = (int)ceil(16.0 * ratio);
  int b_low = (int)ceil(32.0 * ratio);
  int b_high = (int)ceil(48.0 * ratio);
  int c_low = (int)ceil(64.0 * ratio);
  int c_high = (int)ceil(80.0 * ratio);
  double est_a = peak_bits(correlate(samples, 0, a_high, 0.0, ratio));
  double est_b = peak_bits(correlate(samples, b_low, b_high, 32.0 * ratio, ratio));
  double est_c = peak_bits(correlate(samples, c_low, c_high, 64.0 * ratio, ratio));
  double from_a = wrap(est_a - est_b, 4.0);
  double from_c = wrap(est_c - est_b, 4.0);
  double delta = (from_c - from_a) / 64.0;
  double centre = 40.0;
  int last_sample = c_high - 1;
  est_b += (from_a + from_c) / 3.0;
#endif

  // Issue at the fixed path's cycle, relative to the gate's first window
  int issue = last_sample / LANES + 1 + ITRX_ISSUE_DELAY - ITRX_LINE_LATENCY;
  if (issue < 1) issue = 1;

  for (int c = 0; c < words && instants < max_baud - LANES; c++) {
    double p[LANES + 1];
    double period = ratio + freq;
    double error_sum = 0.0;
    int first_index = instants;
    int n = 0;

    if (period < 1.0) period = 1.0;
    for (int k = 0; k <= LANES; k++) p[k] = mu + k * period;
    while (n < LANES && p[n] < LANES) n++;

    for (int k = 0; k < n; k++) {
      double y = interpolate(samples, count, LANES * c + p[k] + position_add[c]);
      int index = instants + k;
      baud[index] = y;

      // Mueller-Muller error on tracked samples
      if (tracking && index >= cfg->handover) {
        hist[0] = hist[1];
        hist[1] = hist[2];
        hist[2] = y;
        prev_valid++;
        if (prev_valid >= 3) {
          double z = hist[1] + cfg->tap / 64.0 * (hist[0] + hist[2]);
          int d = (z > cfg->threshold) - (z < -cfg->threshold);
          if (prev_valid >= 4) error_sum += z * prev_d - prev_y * d;
          prev_y = z;
          prev_d = d;
        }
      }
    }
    instants += n;

    // Offset the two windows already laid, then take the phase into mu and the frequency a cycle later
    if (tracking) {
      int acquiring = first_index < acq_end;
      double phase = error_sum * (acquiring ? kp_acq_gain : kp_gain);
      position_add[c + 5] += phase;
      position_add[c + 6] += phase;
      phase_add[c + 6] += phase;
      freq_add[c + 7] += error_sum * (acquiring ? ki_acq_gain : ki_gain);
    }

    // Load the frequency so that it first shapes window issue + 2, as the bit-exact loop does,
    // then take the phase step
    if (c == issue + 1) freq = ratio * delta;
    if (c == issue + 2) {
      double e_now = wrap(est_b + 0.5, 1.0) + delta * ((double)(instants - n) - centre);
      step_samples = (e_now - floor(e_now)) * ratio;
    }
    mu = p[n] - LANES + phase_add[c];
    if (c == issue + 6) {
      mu += step_samples;
      tracking = 1;

      // Use the acquisition gains up to 8 * ACQ_LEN bits from the first bit of the step window
      acq_end = first_index + 8 * cfg->acq_len;
    }
    if (mu < 0.0) mu = 0.0;
    freq += freq_add[c];
  }
  free(phase_add);
  free(freq_add);
  free(position_add);
  return instants;
}

void det_real_from_fixed(det_real_param_t *real, const det_param_t *param) {
  memset(real, 0, sizeof(*real));
  real->g1 = param->g1;
  real->g2 = param->g2;
  real->head_known = param->head_known;
  real->pad_known = param->pad_known;
  real->head = param->head;
  real->pad = param->pad;
  for (int c = 0; c < DET_CONDITIONS; c++) {
    real->p[c][0] = param->cond[c].p1;
    real->p[c][1] = param->cond[c].p2;
    real->p[c][2] = param->cond[c].p3;
    real->bias[c] = param->cond[c].bias;
    real->weight[c] = param->cond[c].weight;
    real->offset[c] = param->cond[c].offset;
  }
}

static double symbol(int condition, int age) { return ((condition >> age) & 1) ? 1.0 : -1.0; }

// Target levels in quarter LSBs for the branch bits of condition c
static void levels(const det_real_param_t *param, int c, double level[4]) {
  level[0] = 64.0 * symbol(c, 0) + param->g1 * symbol(c, 1) + param->g2 * symbol(c, 2) + 4.0 * param->bias[c];
  level[1] = 64.0 * symbol(c, 1) + param->g1 * symbol(c, 2) + param->g2 * symbol(c, 3);
  level[2] = 64.0 * symbol(c, 2) + param->g1 * symbol(c, 3) + param->g2 * symbol(c, 4);
  level[3] = 64.0 * symbol(c, 3) + param->g1 * symbol(c, 4);
}

void det_real_run(const det_real_param_t *param, const double *y, const double *apriori, int beats,
                  double *llr) {
  long positions = (long)beats * LANES;
  double (*metric)[DET_CONDITIONS] = malloc(sizeof(*metric) * (size_t)positions);
  double (*gamma)[DET_CONDITIONS] = malloc(sizeof(*gamma) * (size_t)positions);
  double (*alpha)[DET_STATES] = malloc(sizeof(*alpha) * (size_t)(positions + 1));
  double history[3] = {0.0, 0.0, 0.0};
  int known[3] = {0, 0, 0};
  double level[DET_CONDITIONS][4];

  for (int c = 0; c < DET_CONDITIONS; c++) levels(param, c, level[c]);

  // Branch metrics in stream order, the noise history cleared at the start
  for (long k = 0; k < positions; k++) {
    int lane = (int)(k % LANES);
    int pad_bit = k / LANES == beats - 1 && param->pad_known;
    int pad_value = (param->pad >> lane) & 1;
    double prior = apriori ? apriori[k] : 0.0;
    for (int c = 0; c < DET_CONDITIONS; c++) {
      double noise[4];
      noise[0] = 4.0 * y[k] - level[c][0];
      for (int j = 1; j <= 3; j++) noise[j] = known[j - 1] ? 4.0 * history[j - 1] - level[c][j] : 0.0;
      double prediction = (param->p[c][0] * noise[1] + param->p[c][1] * noise[2] + param->p[c][2] * noise[3]) / 64.0;
      double error = noise[0] - prediction;
      metric[k][c] = error * error * param->weight[c] / 4096.0 + param->offset[c];
      gamma[k][c] = metric[k][c] + ((c & 1) ? 4.0 * (prior > 0.0 ? prior : 0.0) : 4.0 * (prior < 0.0 ? -prior : 0.0));
      if (pad_bit && (c & 1) != pad_value) gamma[k][c] += PAD_PENALTY;
    }
    history[2] = history[1];
    known[2] = known[1];
    history[1] = history[0];
    known[1] = known[0];
    history[0] = y[k];
    known[0] = 1;
  }

  // Forward recursion over the whole sector
  for (int s = 0; s < DET_STATES; s++) alpha[0][s] = (!param->head_known || s == param->head) ? 0.0 : START_PENALTY;
  for (long k = 0; k < positions; k++) {
    for (int s = 0; s < DET_STATES; s++) {
      double low = alpha[k][s >> 1] + gamma[k][s];
      double high = alpha[k][(s + DET_CONDITIONS / 2) >> 1] + gamma[k][s + DET_CONDITIONS / 2];
      alpha[k + 1][s] = low < high ? low : high;
    }
  }

  // Backward recursion with the decisions' LLRs, own terms left out
  double beta[DET_STATES] = {0.0};
  for (long k = positions - 1; k >= 0; k--) {
    double best[2] = {HUGE_VAL, HUGE_VAL};
    double next[DET_STATES];
    for (int c = 0; c < DET_CONDITIONS; c++) {
      double sum = alpha[k][c >> 1] + metric[k][c] + beta[c % DET_STATES];
      if (sum < best[c & 1]) best[c & 1] = sum;
    }
    int silent = k / LANES == beats - 1 && param->pad_known;
    llr[k] = silent ? 0.0 : (best[1] - best[0]) / 4.0;
    for (int s = 0; s < DET_STATES; s++) {
      double zero = gamma[k][2 * s] + beta[(2 * s) % DET_STATES];
      double one = gamma[k][2 * s + 1] + beta[(2 * s + 1) % DET_STATES];
      next[s] = zero < one ? zero : one;
    }
    memcpy(beta, next, sizeof(beta));
  }
  free(metric);
  free(gamma);
  free(alpha);
}

// Errors of one beat with the values in use, summed per condition
static void adapt_errors(const det_real_param_t *param, const double *y, const double *llr, int beat, int eligible,
                         int *history_bits, double history_y[4], int history_ok[4], int *codeword_bits,
                         double d[DET_CONDITIONS][3], double e[DET_CONDITIONS]) {
  for (int lane = 0; lane < LANES; lane++) {
    long k = (long)beat * LANES + lane;
    int bits[5];
    bits[0] = llr[k] < 0.0;
    for (int j = 1; j <= 4; j++) bits[j] = (*history_bits >> (j - 1)) & 1;
    int c = 16 * bits[4] + 8 * bits[3] + 4 * bits[2] + 2 * bits[1] + bits[0];
    double level[4];
    double noise[4];
    levels(param, c, level);
    noise[0] = 4.0 * y[k] - level[0];
    for (int j = 1; j <= 3; j++) noise[j] = history_ok[j - 1] ? 4.0 * history_y[j - 1] - level[j] : 0.0;
    double predicted = 0.0;
    for (int j = 1; j <= 3; j++) predicted += param->p[c][j - 1] * noise[j] / 64.0;
    double error = noise[0] - predicted;
    if (eligible && *codeword_bits >= 4) {
      for (int j = 1; j <= 3; j++) d[c][j - 1] += error * noise[j];
      e[c] += error;
    }
    *history_bits = ((*history_bits << 1) | bits[0]) & 0xf;
    for (int j = 3; j > 0; j--) {
      history_y[j] = history_y[j - 1];
      history_ok[j] = history_ok[j - 1];
    }
    history_y[0] = y[k];
    history_ok[0] = 1;
    (*codeword_bits)++;
  }
}

void det_adapt_real_sector(det_real_param_t *param, const det_adapt_real_ctrl_t *ctrl, const double *y,
                           const double *llr, int beats) {
  enum { LAG = 7, RING = 16 };
  static double d[RING][DET_CONDITIONS][3];
  static double e[RING][DET_CONDITIONS];
  double pred_step = 1.0 / (double)(1 << (15 - ctrl->mu_pred)) / 256.0;
  double bias_step = 1.0 / (double)(1 << (15 - ctrl->mu_bias)) / 256.0;
  int history_bits = 0;
  double history_y[4] = {0.0, 0.0, 0.0, 0.0};
  int history_ok[4] = {0, 0, 0, 0};
  int codeword_bits = 0;

  // Beat 0 loads, the stop beat closes, the others apply the gradients of beat q - 7
  for (int q = 0; q < beats; q++) {
    if (q > 0 && q < beats - 1 && q - LAG >= 0) {
      for (int c = 0; c < DET_CONDITIONS; c++) {
        if (!ctrl->freeze_pred) {
          for (int j = 0; j < 3; j++) param->p[c][j] += pred_step * d[(q - LAG) % RING][c][j];
        }
        if (!ctrl->freeze_bias) param->bias[c] += bias_step * e[(q - LAG) % RING][c];
      }
    }
    if (q == beats - 1) break;

    // Errors of beat q - 1 with the values after beat q's action
    if (q > 0) {
      memset(d[(q - 1) % RING], 0, sizeof(d[0]));
      memset(e[(q - 1) % RING], 0, sizeof(e[0]));
      adapt_errors(param, y, llr, q - 1, 1, &history_bits, history_y, history_ok, &codeword_bits,
                   d[(q - 1) % RING], e[(q - 1) % RING]);
    }
  }
}

int ldpc_real_new(ldpc_real_state_t *state, const ldpc_code_t *code, double alpha) {
  size_t n = (size_t)code->nb * (size_t)code->z;
  size_t m = (size_t)code->blocks * (size_t)code->z;
  state->code = code;
  state->alpha = alpha;
  state->app = malloc(sizeof(double) * n);
  state->message = calloc(m, sizeof(double));
  state->q = malloc(sizeof(double) * m);
  return state->app && state->message && state->q ? 0 : -1;
}

void ldpc_real_free(ldpc_real_state_t *state) {
  free(state->app);
  free(state->message);
  free(state->q);
}

void ldpc_real_load(ldpc_real_state_t *state, const double *channel) {
  const ldpc_code_t *code = state->code;
  memcpy(state->app, channel, sizeof(double) * (size_t)(code->nb * code->z));
  memset(state->message, 0, sizeof(double) * (size_t)(code->blocks * code->z));
}

ldpc_result_t ldpc_real_run(ldpc_real_state_t *state, int limit, uint8_t *decision) {
  const ldpc_code_t *code = state->code;
  ldpc_double_cfg_t cfg = {LDPC_DOUBLE_MINSUM, state->alpha, limit};
  ldpc_result_t result = ldpc_layers_double(code, &cfg, state->app, state->message, state->q);
  if (decision) {
    for (int j = 0; j < code->nb * code->z; j++) decision[j] = state->app[j] < 0.0;
  }
  return result;
}

int eng_real_run(const ldpc_code_t *code, const double *channel_in, const double *samples, int beats,
                 const double taps[FRONT_TAPS], const det_real_param_t *det, int limit, int globals,
                 eng_real_result_t *result, uint8_t *decision) {
  int n = code->nb * code->z;
  long count = (long)beats * LANES;
  double *channel = malloc(sizeof(double) * (size_t)n);
  double *y = malloc(sizeof(double) * (size_t)count);
  double *apriori = malloc(sizeof(double) * (size_t)count);
  double *fresh = malloc(sizeof(double) * (size_t)count);
  ldpc_real_state_t state;
  int status = 0;

  memset(result, 0, sizeof(*result));
  if (!channel || !y || !apriori || !fresh || ldpc_real_new(&state, code, 0.75)) {
    status = -1;
    goto finished;
  }
  memcpy(channel, channel_in, sizeof(double) * (size_t)n);
  ldpc_real_load(&state, channel);

  // Global iterations equalize the kept samples with the sector's taps, zero outside the sector
  for (long k = 0; k < count; k++) {
    double sum = 0.0;
    for (int j = 0; j < FRONT_TAPS; j++) {
      long m = k + 8 - j;
      if (m >= 0 && m < count) sum += taps[j] * samples[m];
    }
    y[k] = sum / 256.0;
  }

  for (int run = 0;; run++) {
    ldpc_result_t decode = ldpc_real_run(&state, limit, decision);
    result->runs = run + 1;
    result->iterations += decode.iterations;
    result->converged = decode.converged;
    if (decode.converged || run >= globals) break;

    // Detector pass with the a priori P - L, then APP - L + L'
    for (int b = 0; b < beats; b++) {
      for (int l = 0; l < LANES; l++) {
        long k = (long)b * LANES + l;
        int j = eng_bit_of(code, b, l);
        apriori[k] = b == beats - 1 ? 0.0 : state.app[j] - channel[j];
      }
    }
    det_real_run(det, y, apriori, beats, fresh);
    for (int b = 0; b + 1 < beats; b++) {
      for (int l = 0; l < LANES; l++) {
        int j = eng_bit_of(code, b, l);
        double value = fresh[(long)b * LANES + l];
        state.app[j] += value - channel[j];
        channel[j] = value;
      }
    }
  }

finished:
  if (status == 0) ldpc_real_free(&state);
  free(channel);
  free(y);
  free(apriori);
  free(fresh);
  return status;
}
