// Partial-response channel

#include <math.h>

#include "mk_model_chan.h"

int chan_quantize_q34(double value) {
  double scaled = floor(value * 16.0 + 0.5);
  if (scaled > 127.0) return 127;
  if (scaled < -128.0) return -128;
  return (int)scaled;
}

// Transition noise lands on the transition sample and, weaker, on the next one
#define CHAN_JITTER_TAIL 0.6

void chan_pr_run(const chan_pr_t *pr, chan_rng_t *rng, const uint8_t *bits, int count,
                 const uint8_t prefix[2], double *y_real, int *y_q34) {
  double g1 = pr->g1 / 64.0;
  double g2 = pr->g2 / 64.0;
  double coloured = 0.0;
  double carry = 0.0;
  int a1 = 2 * prefix[1] - 1;
  int a2 = 2 * prefix[0] - 1;
  double white_gain = sqrt(1.0 - pr->rho * pr->rho);

  for (int k = 0; k < count; k++) {
    int a0 = 2 * bits[k] - 1;
    double ideal = a0 + g1 * a1 + g2 * a2;

    // Colour the white noise
    coloured = pr->rho * coloured + white_gain * pr->sigma * chan_rng_gauss(rng);

    // Add transition noise
    double transition = 0.5 * (a0 - a1);
    double jitter = transition * pr->jitter * chan_rng_gauss(rng);
    double value = ideal + coloured + jitter + carry;
    carry = CHAN_JITTER_TAIL * jitter;

    if (y_real) y_real[k] = value;
    if (y_q34) y_q34[k] = chan_quantize_q34(value);
    a2 = a1;
    a1 = a0;
  }
}
