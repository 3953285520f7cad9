// Double-precision conditioning

#include <math.h>
#include <string.h>

#include "mk_model_acc.h"

void cond_double_reset(cond_double_t *cond) {
  memset(cond, 0, sizeof(*cond));
  cond->gain = 4096.0;
}

void cond_double_word(cond_double_t *cond, const front_cond_zone_t *start_zone, const int adc[FRONT_LANES],
                      double out[FRONT_LANES]) {
  double x[FRONT_LANES];
  double sum_x = 0.0;
  double sum_error = 0.0;

  // Restart the loops at a gate's first word, or step them from earlier words
  if (start_zone) {
    cond->zone = *start_zone;
    cond->baseline = 0.0;
    cond->gain = 64.0 * cond->zone.agc_gain0;
    cond->loops_on = 1;
    memset(cond->step_b_valid, 0, sizeof(cond->step_b_valid));
    memset(cond->step_g_valid, 0, sizeof(cond->step_g_valid));
  } else if (cond->loops_on && cond->zone.blr_en && cond->step_b_valid[1]) {
    cond->baseline += cond->step_b[1];
  }

  // Remove the baseline
  for (int lane = 0; lane < FRONT_LANES; lane++) {
    x[lane] = 4.0 * adc[lane] - cond->baseline / 64.0;
    sum_x += x[lane];
  }

  // Apply the gain step of word n - 3
  if (!start_zone && cond->loops_on && cond->zone.agc_en && cond->step_g_valid[2]) cond->gain += cond->step_g[2];

  // Correct the asymmetry and apply the gain
  for (int lane = 0; lane < FRONT_LANES; lane++) {
    double y = x[lane] + cond->zone.asym * x[lane] * x[lane] / 16384.0;
    double z = y * cond->gain / 4096.0;
    out[lane] = z;
    sum_error += cond->zone.agc_target - fabs(z);
  }

  // Keep this word's steps
  cond->step_b[1] = cond->step_b[0];
  cond->step_b_valid[1] = cond->step_b_valid[0];
  cond->step_b[0] = 64.0 * sum_x / (double)(1 << (3 + cond->zone.blr_shift));
  cond->step_b_valid[0] = 1;
  cond->step_g[2] = cond->step_g[1];
  cond->step_g[1] = cond->step_g[0];
  cond->step_g_valid[2] = cond->step_g_valid[1];
  cond->step_g_valid[1] = cond->step_g_valid[0];
  cond->step_g[0] = 256.0 * sum_error / (double)(1 << cond->zone.agc_shift);
  cond->step_g_valid[0] = 1;
}
