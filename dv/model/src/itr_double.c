// Timing recovery double-precision loop model

#include <complex.h>
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_itr.h"

#define ITR_PI 3.14159265358979323846
#define ITR_TAPS 6
#define ITR_LANES 8
#define ITR_PRE_GATE_BITS 48

// Generator private to this model
typedef struct {
  uint64_t state;
} itr_rng_t;

static uint64_t itr_rng_next(itr_rng_t *rng) {
  uint64_t z = (rng->state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static double itr_rng_uniform(itr_rng_t *rng) {
  return (double)(itr_rng_next(rng) >> 11) * (1.0 / 9007199254740992.0);
}

static double itr_rng_gauss(itr_rng_t *rng) {
  double u1 = itr_rng_uniform(rng);
  double u2 = itr_rng_uniform(rng);
  if (u1 < 1e-300) u1 = 1e-300;
  return sqrt(-2.0 * log(u1)) * cos(2.0 * ITR_PI * u2);
}

void itr_chan_default(itr_chan_t *chan) {
  memset(chan, 0, sizeof(*chan));
  chan->ratio = 1.5;
  chan->offset = 0.0;
  chan->pw50 = 2.5;
  chan->jitter = 0.02;
  chan->snr_db = 26.0;
  chan->asym = 0.05;
  chan->phase = 0.0;
  chan->pattern = 0;
  chan->pre_bits = 96;
  chan->bits = 1200;
  chan->seed = 1;
}

void itr_loop_default(itr_loop_t *loop) {
  memset(loop, 0, sizeof(*loop));
  loop->est = ITR_EST_ADC;
  loop->delay = 34;
  loop->est_latency = 22;
  loop->step_latency = 5;
  loop->interp_latency = 4;
  loop->review_latency = 3;
  loop->phase_latency = 6;
  loop->phase_windows = 2;
  loop->freq_latency = 7;
  loop->handover = 48;
  loop->windows = 6;
  loop->kp_gain = itr_gain(11, 0);
  loop->ki_gain = itr_gain(19, 0);
  loop->threshold = 18;
  loop->tap = -25;
  loop->phases = 32;
}

double itr_gain(int shift, int fraction) { return ldexp((4.0 + fraction) / 4.0, -shift); }

// Raised-cosine windowed sinc over six taps, normalized to unit DC gain
double itr_interp_coef(double frac, int tap) {
  double sum = 0.0;
  double value = 0.0;

  for (int i = 0; i < ITR_TAPS; i++) {
    double d = (double)(i - 2) - frac;
    double s = (fabs(d) < 1e-12) ? 1.0 : sin(ITR_PI * d) / (ITR_PI * d);
    double w = 0.5 * (1.0 + cos(ITR_PI * d / 3.0));
    sum += s * w;
    if (i == tap) value = s * w;
  }
  return value / sum;
}

static double itr_lorentz(double x, double pw50) {
  double u = 2.0 * x / pw50;
  return 1.0 / (1.0 + u * u);
}

int itr_chan_samples(const itr_chan_t *chan, int *samples, int max_samples,
                     double *bit_centre, int max_bits) {
  static const int pattern[4] = {1, 1, 0, 0};
  itr_rng_t rng = {chan->seed * 0x2545F4914F6CDD1Dull + 7};
  double period = chan->ratio / (1.0 + chan->offset);
  double sigma = pow(10.0, -chan->snr_db / 20.0);
  int total_bits = ITR_PRE_GATE_BITS + chan->bits;
  int count = (int)ceil(chan->bits * period) + ITR_LEAD;
  double *wave;
  int *symbol;

  if (count > max_samples) count = max_samples;
  wave = calloc((size_t)count, sizeof(double));
  symbol = calloc((size_t)total_bits, sizeof(int));

  // Draw the bits, the preamble running from before the gate
  for (int i = 0; i < total_bits; i++) {
    int k = i - ITR_PRE_GATE_BITS;
    int b = (k < chan->pre_bits) ? pattern[((k + chan->pattern) % 4 + 4) % 4]
                                  : (int)(itr_rng_next(&rng) >> 63);
    symbol[i] = 2 * b - 1;
  }

  // Sum Lorentzian transitions with jittered positions
  for (int i = 1; i < total_bits; i++) {
    int k = i - ITR_PRE_GATE_BITS;
    double amp = 0.5 * (symbol[i] - symbol[i - 1]);
    double jitter = chan->jitter * itr_rng_gauss(&rng);
    double where = (chan->phase + k - 0.5 + jitter) * period;
    int lo, hi;
    if (amp == 0.0) continue;
    lo = (int)floor(where - 40.0 * period) + ITR_LEAD;
    hi = (int)ceil(where + 40.0 * period) + ITR_LEAD;
    if (lo < 0) lo = 0;
    if (hi > count) hi = count;
    for (int n = lo; n < hi; n++) {
      wave[n] += amp * itr_lorentz(((double)(n - ITR_LEAD) - where) / period, chan->pw50);
    }
  }

  // Add asymmetry and noise, then quantize to 6 bits and scale to 8
  for (int n = 0; n < count; n++) {
    double y = wave[n] + chan->asym * wave[n] * wave[n];
    long q = lround(24.0 * (y + sigma * itr_rng_gauss(&rng)));
    if (q > 31) q = 31;
    if (q < -32) q = -32;
    samples[n] = (int)(4 * q);
  }

  for (int k = 0; k < max_bits; k++) bit_centre[k] = (chan->phase + k) * period;

  free(wave);
  free(symbol);
  return count;
}

// Interpolate at absolute sample time t
static double itr_interp(const int *samples, int count, double t, int phases) {
  double base = floor(t);
  double frac = t - base;
  double y = 0.0;
  int index;

  if (phases > 0) {
    double q = floor(t * phases + 0.5) / phases;
    base = floor(q);
    frac = q - base;
  }
  index = (int)base + ITR_LEAD;
  for (int i = 0; i < ITR_TAPS; i++) {
    int n = index - 2 + i;
    double x = (n >= 0 && n < count) ? samples[n] : 0.0;
    y += itr_interp_coef(frac, i) * x;
  }
  if (y > 127.0) y = 127.0;
  if (y < -128.0) y = -128.0;
  return y;
}

static double itr_wrap(double x, double range) {
  return x - range * floor(x / range + 0.5);
}

// Correlate n in [lo, hi) against the preamble fundamental
static double complex itr_correlate(const int *samples, int lo, int hi, double start,
                                    double ratio) {
  double complex sum = 0.0;
  for (int n = lo; n < hi; n++) {
    double w = sin(ITR_PI * (n - start) / (16.0 * ratio));
    sum += w * w * samples[n + ITR_LEAD] * cexp(-2.0 * ITR_PI * I * n / (4.0 * ratio));
  }
  return sum;
}

// Bit position of a fundamental peak, relative to the nominal bit grid
static double itr_peak_bits(double complex c) { return -carg(c) / (2.0 * ITR_PI) * 4.0; }

void itr_double_run(const itr_chan_t *chan, const itr_loop_t *loop, int first, int span,
                    itr_result_t *result) {
  int max_samples = (int)ceil(chan->bits * chan->ratio * 1.01) + 2 * ITR_LEAD;
  int *samples = calloc((size_t)max_samples, sizeof(int));
  double *centre = calloc((size_t)chan->bits + 8, sizeof(double));
  int count = itr_chan_samples(chan, samples, max_samples, centre, chan->bits + 8);
  double ratio = chan->ratio;
  double true_period = ratio / (1.0 + chan->offset);
  int cycles = (count - ITR_LEAD - 16) / ITR_LANES;
  double *phase_add = calloc((size_t)cycles + 64, sizeof(double));
  double *freq_add = calloc((size_t)cycles + 64, sizeof(double));
  double *pos_add = calloc((size_t)cycles + 64, sizeof(double));
  double mu = 0.0;
  double period = ratio;
  double freq = 0.0;
  long instants = 0;
  double square = 0.0;
  int measured = 0;
  int step_cycle = -1;
  int freq_cycle = -1;
  double step_samples = 0.0;
  double est_a_bits = 0.0;
  double est_b_bits = 0.0;
  double centre_b = 0.0;
  double delta = 0.0;
  int tracking = 0;
  double prev_y = 0.0;
  int prev_d = 0;
  int prev_valid = 0;
  double hist[3] = {0.0, 0.0, 0.0};
  double complex corr_a = 0.0;
  double complex corr_b = 0.0;
  int review_first_cycle = -1;
  int review_second_cycle = -1;
  double review_first_step = 0.0;
  int review_first_bit = -1;
  double reest_sum = 0.0;

  memset(result, 0, sizeof(*result));
  result->step_bit = -1;

  // Estimate from raw samples ahead of the delay line
  if (loop->est == ITR_EST_ADC) {
    // Lay the windows on the programmed Q2.22 ratio, as the hardware does
    double programmed = floor(ratio * 4194304.0 + 0.5) / 4194304.0;
    int a_hi = (int)ceil(16.0 * programmed);
    int b_lo = (int)ceil(32.0 * programmed);
    int b_hi = (int)ceil(48.0 * programmed);
    int c_lo = (int)ceil(64.0 * programmed);
    int c_hi = (int)ceil(80.0 * programmed);
    int last = loop->windows == 3 ? c_hi : b_hi;
    int raw_cycle = (last - 1) / ITR_LANES;
    corr_a = itr_correlate(samples, 0, a_hi, 0.0, ratio);
    corr_b = itr_correlate(samples, b_lo, b_hi, 32.0 * ratio, ratio);
    est_a_bits = itr_peak_bits(corr_a);
    est_b_bits = itr_peak_bits(corr_b);
    centre_b = 40.0;
    if (loop->windows == 6) {
      // Fit a line through the six window phases, relative to window 2
      double peak[6];
      double slope = 0.0;
      double mean = 0.0;
      for (int w = 0; w < 6; w++) {
        int lo = (int)ceil(16.0 * w * programmed);
        int hi = (int)ceil(16.0 * (w + 1) * programmed);
        peak[w] = itr_peak_bits(itr_correlate(samples, lo, hi, 16.0 * w * ratio, ratio));
      }
      for (int w = 0; w < 6; w++) {
        double relative = itr_wrap(peak[w] - peak[2], 4.0);
        slope += (2 * w - 5) * relative;
        mean += relative;
      }
      delta = slope / 560.0;
      est_b_bits = peak[2] + mean / 6.0;
      centre_b = 48.0;
      raw_cycle = ((int)ceil(96.0 * programmed) - 1) / ITR_LANES;
    } else if (loop->windows == 3) {
      double complex corr_c = itr_correlate(samples, c_lo, c_hi, 64.0 * ratio, ratio);
      double est_c_bits = itr_peak_bits(corr_c);
      double from_a = itr_wrap(est_a_bits - est_b_bits, 4.0);
      double from_c = itr_wrap(est_c_bits - est_b_bits, 4.0);
      delta = (from_c - from_a) / 64.0;
      est_b_bits += (from_a + from_c) / 3.0;
    } else {
      delta = itr_wrap(est_b_bits - est_a_bits, 4.0) / 32.0;
    }
    freq_cycle = raw_cycle + loop->est_latency - loop->delay;
    if (freq_cycle < 2) freq_cycle = 2;
    step_cycle = freq_cycle + loop->step_latency;
  }

  for (int c = 0; c < cycles; c++) {
    double p[ITR_LANES + 1];
    long first_index = instants;
    int n = 0;
    double error_sum = 0.0;

    period = ratio + freq;
    if (period < 1.0) period = 1.0;

    // Lay the instants of this window
    for (int k = 0; k <= ITR_LANES; k++) p[k] = mu + k * period;
    while (n < ITR_LANES && p[n] < ITR_LANES) n++;
    if (n == ITR_LANES && p[ITR_LANES] < ITR_LANES) result->overflow++;

    for (int k = 0; k < n; k++) {
      double t = ITR_LANES * c + p[k] + pos_add[c];
      long index = first_index + k;
      long bit = lround((t - centre[0]) / true_period);
      double y = itr_interp(samples, count, t, loop->phases);

      // Measure against the nearest true bit centre
      if (bit >= first && bit < first + span) {
        double err = (t - (centre[0] + bit * true_period)) / true_period;
        square += err * err;
        if (fabs(err) > result->peak) result->peak = fabs(err);
        measured++;
      }

      // Correlate the interpolator output in the review variant
      if (loop->est == ITR_EST_INTERP) {
        double complex w = y * cexp(-2.0 * ITR_PI * I * (double)index / 4.0);
        if (index < 16) corr_a += w;
        if (index >= 32 && index < 48) corr_b += w;
        if (index == 15) {
          review_first_cycle = c + loop->interp_latency + loop->review_latency;
          est_a_bits = itr_peak_bits(corr_a) + 0.5;
          review_first_step = est_a_bits - floor(est_a_bits);
        }
        if (index == 47) {
          review_second_cycle = c + loop->interp_latency + loop->review_latency;
          est_b_bits = itr_peak_bits(corr_b) + 0.5;
        }
      }

      // Mueller-Muller error on tracked samples
      if (tracking && index >= loop->handover) {
        hist[0] = hist[1];
        hist[1] = hist[2];
        hist[2] = y;
        prev_valid++;
        if (prev_valid >= 3) {
          double z = hist[1] + loop->tap / 64.0 * (hist[0] + hist[2]);
          int d = (z > loop->threshold) - (z < -loop->threshold);
          if (prev_valid >= 4) error_sum += z * prev_d - prev_y * d;
          prev_y = z;
          prev_d = d;
        }
      }
    }
    instants += n;

    // Feed the loop filter after the loop latency
    if (tracking) {
      int acquiring = result->step_bit >= 0 && first_index < result->step_bit + loop->acq_bits;
      double phase = error_sum * (acquiring ? loop->kp_acq_gain : loop->kp_gain);
      phase_add[c + loop->phase_latency] += phase;
      for (int w = 0; w < loop->phase_windows; w++) pos_add[c + loop->phase_latency - w] += phase;
      freq_add[c + loop->freq_latency] += error_sum * (acquiring ? loop->ki_acq_gain : loop->ki_gain);

      // Sum the errors of the acquisition span and add the re-estimate with the first update after it
      if (acquiring) {
        reest_sum += error_sum;
      } else if (reest_sum != 0.0) {
        freq_add[c + loop->freq_latency] += reest_sum * loop->reest_gain;
        reest_sum = 0.0;
      }
    }

    // Load the frequency for the combined correction
    if (loop->est == ITR_EST_ADC && c == freq_cycle) {
      double e_now = itr_wrap(est_b_bits + 0.5, 1.0) + delta * ((double)instants - centre_b);
      freq = ratio * delta;
      step_samples = (e_now - floor(e_now)) * ratio;
    }
    if (loop->est == ITR_EST_INTERP && c == review_first_cycle) {
      step_samples = review_first_step * ratio;
      review_first_bit = (int)instants;
    }
    if (loop->est == ITR_EST_INTERP && c == review_second_cycle) {
      double shift = (review_first_bit >= 0 && review_first_bit < 48) ? review_first_step : 0.0;
      double e_now;
      delta = itr_wrap(est_b_bits + shift - est_a_bits, 4.0) / 32.0;
      freq = ratio * delta;
      e_now = est_b_bits + delta * ((double)instants - 39.5);
      step_samples = (e_now - floor(e_now)) * ratio;
    }
    if (c == step_cycle || c == review_second_cycle) {
      result->step_bit = (int)first_index;
      tracking = 1;
    }

    // Update the NCO
    mu = p[n] - ITR_LANES + phase_add[c];
    if (c == step_cycle || c == review_first_cycle || c == review_second_cycle) mu += step_samples;
    if (mu < 0.0) mu = 0.0;
    freq += freq_add[c];
  }

  result->rms = measured ? sqrt(square / measured) : 1.0;
  result->count = measured;
  result->freq_error = (ratio + freq) / true_period - 1.0;
  free(samples);
  free(centre);
  free(phase_add);
  free(freq_add);
  free(pos_add);
}
