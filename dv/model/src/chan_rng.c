// Seeded generator and noise

#include <math.h>

#include "mk_model_chan.h"

#define CHAN_PI 3.14159265358979323846

void chan_rng_seed(chan_rng_t *rng, uint64_t seed) {
  rng->state = seed;
  rng->have_spare = 0;
  rng->spare = 0.0;
}

// Step splitmix64
uint64_t chan_rng_next(chan_rng_t *rng) {
  uint64_t z = (rng->state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

uint32_t chan_rng_bits(chan_rng_t *rng, int count) {
  return (uint32_t)(chan_rng_next(rng) >> (64 - count));
}

double chan_rng_uniform(chan_rng_t *rng) {
  return (double)(chan_rng_next(rng) >> 11) * (1.0 / 9007199254740992.0);
}

// Draw a normal pair by the polar method
double chan_rng_gauss(chan_rng_t *rng) {
  double u, v, s;

  if (rng->have_spare) {
    rng->have_spare = 0;
    return rng->spare;
  }
  do {
    u = 2.0 * chan_rng_uniform(rng) - 1.0;
    v = 2.0 * chan_rng_uniform(rng) - 1.0;
    s = u * u + v * v;
  } while (s >= 1.0 || s == 0.0);
  s = sqrt(-2.0 * log(s) / s);
  rng->spare = v * s;
  rng->have_spare = 1;
  return u * s;
}

double chan_qfunc(double x) {
  return 0.5 * erfc(x / sqrt(2.0));
}

// Integrate the BPSK mutual information over y on a fine grid
double chan_bpsk_capacity(double es_n0) {
  double sigma = sqrt(1.0 / (2.0 * es_n0));
  double step = sigma / 200.0;
  double sum = 0.0;

  for (double y = 1.0 - 12.0 * sigma; y <= 1.0 + 12.0 * sigma; y += step) {
    double density = exp(-(y - 1.0) * (y - 1.0) / (2.0 * sigma * sigma)) / (sqrt(2.0 * CHAN_PI) * sigma);
    double ratio = 2.0 * y / (sigma * sigma);
    double loss = ratio > 30.0 ? exp(-ratio) / log(2.0) : log2(1.0 + exp(-ratio));
    sum += density * loss * step;
  }
  return 1.0 - sum;
}

// Find the Eb/N0 in dB at which BPSK capacity equals the rate
double chan_bpsk_limit_db(double rate) {
  double low = -2.0;
  double high = 10.0;

  for (int i = 0; i < 60; i++) {
    double mid = 0.5 * (low + high);
    double es_n0 = rate * pow(10.0, mid / 10.0);
    if (chan_bpsk_capacity(es_n0) < rate) {
      low = mid;
    } else {
      high = mid;
    }
  }
  return 0.5 * (low + high);
}
