// Double-precision adaptation loops

#ifndef MK_MODEL_LMS_H
#define MK_MODEL_LMS_H

#include "mk_model_front.h"

#ifdef __cplusplus
extern "C" {
#endif

// Equalizer LMS: taps in LSBs of the tap field, target in LSBs of G1 and G2, no rounding
typedef struct {
  int beat;
  double g[FRONT_READERS][FRONT_TAPS];
  double t[2];
} lms_eq_grad_t;

typedef struct {
  int readers;
  double h[FRONT_READERS][FRONT_TAPS];
  double g[2];
  double x[3][FRONT_READERS][FRONT_LANES];
  front_mark_t mark[3];
  int beats;
  int out_beats;
  int loaded_beat;
  double decision[2];
  int gate_open;
  int gate_one_beat;
  int gate_start;
  int adapt_on;
  front_lms_zone_t lms;
  lms_eq_grad_t grad[FRONT_LMS_RING];

  // Values of the last gate at its close
  double closed_h[FRONT_READERS][FRONT_TAPS];
  double closed_g[2];
} lms_eq_double_t;

void lms_eq_double_reset(lms_eq_double_t *eq, int readers);

// Values a gate starts from, set by the caller before the beat that carries its start marker
typedef struct {
  front_eq_zone_t zone;
  front_lms_zone_t lms;
  int keep_taps;
  int keep_target;
  int adapt;
} lms_eq_load_t;

// Push one input beat; returns 1 with y and the decided bits of the previous input beat
int lms_eq_double_beat(lms_eq_double_t *eq, const double x[FRONT_READERS][FRONT_LANES],
                       const front_mark_t *mark, const lms_eq_load_t *load,
                       double y[FRONT_LANES], int *bits);

#ifdef __cplusplus
}
#endif

#endif
