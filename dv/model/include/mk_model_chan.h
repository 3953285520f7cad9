// Channel and noise models

#ifndef MK_MODEL_CHAN_H
#define MK_MODEL_CHAN_H

#include <stdint.h>

// Seeded generator
typedef struct {
  uint64_t state;
  int have_spare;
  double spare;
} chan_rng_t;

void chan_rng_seed(chan_rng_t *rng, uint64_t seed);
uint64_t chan_rng_next(chan_rng_t *rng);
uint32_t chan_rng_bits(chan_rng_t *rng, int count);
double chan_rng_uniform(chan_rng_t *rng);
double chan_rng_gauss(chan_rng_t *rng);

// Standard normal tail and BPSK capacity
double chan_qfunc(double x);
double chan_bpsk_capacity(double es_n0);
double chan_bpsk_limit_db(double rate);

// Partial-response channel for detector tests
typedef struct {
  int g1;            // target tap 1, Q1.6
  int g2;            // target tap 2, Q1.6
  double sigma;      // white noise rms, in units of the bit amplitude
  double rho;        // first-order colouring of the white noise
  double jitter;     // rms of the transition noise, in units of the bit amplitude
} chan_pr_t;

// Convert real y (bit amplitude 1.0) to the 8-bit Q3.4 equalized sample
int chan_quantize_q34(double value);

// Write ideal and noisy samples for bits; a[-2], a[-1] are given by prefix bits
void chan_pr_run(const chan_pr_t *pr, chan_rng_t *rng, const uint8_t *bits, int count,
                 const uint8_t prefix[2], double *y_real, int *y_q34);

#endif
