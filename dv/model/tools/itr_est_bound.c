// Preamble estimator against its Cramer-Rao bound

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_itr.h"
#include "mk_model_itrx.h"

#define PI 3.14159265358979323846
#define PRE_BITS 96
#define ADC_GAIN 96.0
#define SAMPLES_MAX 4096
#define BITS_MAX 1024
#define LEAD_WORDS (ITR_LEAD / ITRX_LANES)
#define CYCLES_MAX 400
#define KP 12
#define KI 20
#define TAP (-25)
#define THRESHOLD 18
#define DENSE 4096

// Named seed base: gate g at ratio r and offset index o uses SEED_BASE + 1000 * round(100 r) + 100 * o + g
#define SEED_BASE 300000

static const double ratios[] = {1.02, 1.2, 1.35, 1.5, 1.8, 2.1, 2.4};
static const double offsets[] = {0.003, -0.003};

static void usage(void) {
  fprintf(stderr, "usage: itr_est_bound [--gates N]\n  N gates at each offset and ratio (default 64)\n");
  exit(2);
}

static void put_field(uint32_t word[4], int low, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    if ((value >> i) & 1) word[bit / 32] |= 1u << (bit % 32);
  }
}

// Noise-free read-back of an endless preamble, asymmetry included, in ADC units
static double clean_sample(const itr_chan_t *chan, double t) {
  static const int pattern[4] = {1, 1, 0, 0};
  double period = chan->ratio / (1.0 + chan->offset);
  double wave = 0.0;
  int centre = (int)floor(t / period - chan->phase);
  for (int k = centre - 60; k <= centre + 60; k++) {
    int now = pattern[((k + chan->pattern) % 4 + 4) % 4];
    int before = pattern[((k - 1 + chan->pattern) % 4 + 4) % 4];
    double amp = (double)(now - before);
    double u;
    if (amp == 0.0) continue;
    u = 2.0 * (t / period - (chan->phase + k - 0.5)) / chan->pw50;
    wave += amp / (1.0 + u * u);
  }
  return ADC_GAIN * (wave + chan->asym * wave * wave);
}

// Fundamental amplitude of the noise-free preamble over one 4-bit period
static double tone_amplitude(const itr_chan_t *chan) {
  double period = chan->ratio / (1.0 + chan->offset);
  double re = 0.0, im = 0.0;
  for (int i = 0; i < DENSE; i++) {
    double t = 4.0 * period * i / DENSE;
    double y = clean_sample(chan, t);
    re += y * cos(2.0 * PI * i / DENSE);
    im += y * sin(2.0 * PI * i / DENSE);
  }
  return 2.0 * sqrt(re * re + im * im) / DENSE;
}

// Noise per sample over the estimator's span: generated samples less the noise-free read-back
static void noise_power(const itr_chan_t *chan, int span, double *sum, long *count) {
  static int samples[SAMPLES_MAX];
  static double centre[BITS_MAX];
  itr_chan_t endless = *chan;
  endless.pre_bits = endless.bits;
  itr_chan_samples(&endless, samples, SAMPLES_MAX, centre, BITS_MAX);
  for (int n = 0; n < span; n++) {
    double e = samples[n + ITR_LEAD] - clean_sample(chan, n);
    *sum += e * e;
    (*count)++;
  }
}

// Run the bit-exact estimator over one gate; frequency in bits per bit and phase at bit 48 in bits
static void estimate(const itr_chan_t *chan, double *frequency, double *phase, int *mask) {
  static itrx_t model;
  static int samples[SAMPLES_MAX];
  static double centre[BITS_MAX];
  uint32_t row[4] = {0, 0, 0, 0};
  uint32_t ratio_q = (uint32_t)floor(chan->ratio * 4194304.0 + 0.5);
  uint32_t pre_freq = (uint32_t)floor(16777216.0 / (4.0 * chan->ratio) + 0.5);
  int count = itr_chan_samples(chan, samples, SAMPLES_MAX, centre, BITS_MAX);
  itrx_gate_t *gate = NULL;

  // Pack row 0
  put_field(row, 0, 24, ratio_q);
  put_field(row, 24, 24, pre_freq);
  put_field(row, 48, 5, KP);
  put_field(row, 53, 5, KI);
  put_field(row, 58, 7, 48);
  put_field(row, 65, 8, (uint32_t)(TAP & 0xff));
  put_field(row, 73, 8, THRESHOLD);

  // Reset, row, then the gate on the word of sample 0
  itrx_init(&model, 1);
  for (int c = 0; c < CYCLES_MAX; c++) {
    itrx_in_t in;
    int word = c - 1;
    memset(&in, 0, sizeof in);
    in.rst_n = c > 0;
    if (c == 1) {
      in.zrow_valid = 1;
      memcpy(in.zrow_word, row, sizeof row);
    }
    if (word >= 0) {
      for (int lane = 0; lane < ITRX_LANES; lane++) {
        int n = ITRX_LANES * word + lane;
        int x = n < count ? samples[n] : 0;
        in.data[0] |= (uint64_t)(uint8_t)x << (8 * lane);
      }
    }
    in.start = word == LEAD_WORDS;
    itrx_step(&model, &in);
    if (word >= LEAD_WORDS) {
      gate = &model.gates[model.est_gate % ITRX_GATES];
      if (gate->issue >= 0) break;
    }
  }
  if (gate == NULL || gate->issue < 0) {
    printf("itr_est_bound: FAIL the estimator issued nothing at ratio %.2f\n", chan->ratio);
    exit(1);
  }
  *frequency = ldexp((double)gate->error_d, -22);
  *phase = ldexp((double)gate->phase_e, -16);
  *mask = gate->window_mask;
}

int main(int argc, char **argv) {
  int gates = 64;
  int failures = 0;

  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--gates") && i + 1 < argc) gates = atoi(argv[++i]);
    else usage();
  }
  if (gates < 1) usage();

  printf("itr_est_bound: six-window fit of the bit-exact model, %d gates at each offset per ratio\n", gates);
  printf("itr_est_bound: bound var(w) >= 12 / (eta N (N^2 - 1)), var(phi) >= 1 / (eta N) at the centre,"
         " eta = A^2 / (2 sigma^2)\n");
  printf("%6s %5s %7s %7s %7s %9s %9s %9s %9s %9s %9s\n", "ratio", "N", "A", "sigma", "eta dB",
         "CRB freq", "rms freq", "CRB phase", "rms phase", "mean phs", "ratio f/p");

  for (size_t r = 0; r < sizeof ratios / sizeof ratios[0]; r++) {
    double ratio = ratios[r];
    double programmed = floor(ratio * 4194304.0 + 0.5) / 4194304.0;
    int span = (int)ceil(PRE_BITS * programmed);
    double amplitude = 0.0, noise = 0.0;
    long noise_count = 0;
    double freq_square = 0.0, phase_square = 0.0, phase_sum = 0.0;
    int measured = 0;

    for (size_t o = 0; o < sizeof offsets / sizeof offsets[0]; o++) {
      for (int g = 0; g < gates; g++) {
        itr_chan_t chan;
        double frequency, phase, truth_freq, truth_phase, error;
        int mask;
        itr_chan_default(&chan);
        chan.ratio = ratio;
        chan.offset = offsets[o];
        chan.phase = (g + 0.5) / gates;
        chan.pattern = g % 4;
        chan.bits = 400;
        chan.seed = (uint64_t)(SEED_BASE + 1000 * lround(100.0 * ratio) + 100 * (long)o + g);
        amplitude += tone_amplitude(&chan);
        noise_power(&chan, span, &noise, &noise_count);

        // Compare with the drift and the delay that the channel needs on the nominal grid
        estimate(&chan, &frequency, &phase, &mask);
        if (mask != 0x3f) {
          printf("itr_est_bound: FAIL gate %d at ratio %.2f left windows out (mask %#x)\n", g, ratio, mask);
          failures++;
        }
        truth_freq = (ratio / (1.0 + chan.offset)) / programmed - 1.0;
        truth_phase = (chan.phase + ITRX_PHASE_BIT) * (ratio / (1.0 + chan.offset)) / programmed - ITRX_PHASE_BIT;
        error = phase - truth_phase;
        error -= floor(error + 0.5);
        freq_square += (frequency - truth_freq) * (frequency - truth_freq);
        phase_square += error * error;
        phase_sum += error;
        measured++;
      }
    }

    // Bound of a real tone in white Gaussian noise, per ratio
    {
      double a = amplitude / measured;
      double sigma = sqrt(noise / noise_count);
      double eta = a * a / (2.0 * sigma * sigma);
      double n = span;
      double omega = 2.0 * PI / (4.0 * programmed);
      double crb_freq = sqrt(12.0 / (eta * n * (n * n - 1.0))) / omega;
      double crb_phase = sqrt(1.0 / (eta * n)) * 4.0 / (2.0 * PI);
      double rms_freq = sqrt(freq_square / measured);
      double rms_phase = sqrt(phase_square / measured);
      printf("%6.2f %5d %7.2f %7.3f %7.2f %8.4f%% %8.4f%% %8.3f%% %8.3f%% %+8.3f%% %4.2f/%4.2f\n", ratio, span, a,
             sigma, 10.0 * log10(eta), 100.0 * crb_freq, 100.0 * rms_freq, 100.0 * crb_phase, 100.0 * rms_phase,
             100.0 * phase_sum / measured, rms_freq / crb_freq, rms_phase / crb_phase);
      fflush(stdout);
    }
  }
  printf("itr_est_bound: frequency relative to the bit rate, phase in bits of the nominal grid at bit 48\n");
  if (failures) {
    printf("itr_est_bound: FAIL %d gate(s)\n", failures);
    return 1;
  }
  printf("itr_est_bound: done\n");
  return 0;
}
