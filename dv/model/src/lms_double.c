// Double-precision equalizer LMS

#include <string.h>

#include "mk_model_lms.h"

void lms_eq_double_reset(lms_eq_double_t *eq, int readers) {
  memset(eq, 0, sizeof(*eq));
  eq->readers = readers;
  eq->decision[0] = -1.0;
  eq->decision[1] = -1.0;
  eq->loaded_beat = -1;
}

static void load_gate(lms_eq_double_t *eq, const lms_eq_load_t *load, const front_mark_t *mark,
                      int start_beat) {
  if (!load->keep_taps) {
    for (int reader = 0; reader < FRONT_READERS; reader++) {
      for (int tap = 0; tap < FRONT_TAPS; tap++) eq->h[reader][tap] = load->zone.tap[reader][tap];
    }
  }
  if (!load->keep_target) {
    eq->g[0] = load->zone.g1;
    eq->g[1] = load->zone.g2;
  }
  eq->lms = load->lms;
  eq->adapt_on = load->adapt;
  eq->gate_open = 1;
  eq->gate_one_beat = mark->stop;
  eq->gate_start = start_beat;
  eq->loaded_beat = start_beat;
}

// Same step sizes as the fixed path: shift 15 - MU on 12 and 10 extra fraction bits
static void update(lms_eq_double_t *eq, const lms_eq_grad_t *grad) {
  double fir_step = 1.0 / (double)(1 << (15 - eq->lms.mu_fir)) / 4096.0;
  double target_step = 1.0 / (double)(1 << (15 - eq->lms.mu_target)) / 1024.0;
  double limit[2] = {eq->lms.g1_limit, eq->lms.g2_limit};
  if (!eq->lms.freeze_fir) {
    for (int reader = 0; reader < FRONT_READERS; reader++) {
      for (int tap = 0; tap < FRONT_TAPS; tap++) eq->h[reader][tap] -= fir_step * grad->g[reader][tap];
    }
  }
  if (!eq->lms.freeze_target) {
    for (int i = 0; i < 2; i++) {
      double value = eq->g[i] + target_step * grad->t[i];
      double high = limit[i] + 1023.0 / 1024.0;
      eq->g[i] = value < -limit[i] ? -limit[i] : (value > high ? high : value);
    }
  }
}

int lms_eq_double_beat(lms_eq_double_t *eq, const double x[FRONT_READERS][FRONT_LANES],
                       const front_mark_t *mark, const lms_eq_load_t *load,
                       double y[FRONT_LANES], int *bits) {
  double samples[FRONT_READERS][3 * FRONT_LANES];

  // Shift the beat history
  memmove(eq->x[0], eq->x[1], sizeof(eq->x[0]) * 2);
  memcpy(eq->x[2], x, sizeof(eq->x[2]));
  for (int reader = eq->readers; reader < FRONT_READERS; reader++) {
    memset(eq->x[2][reader], 0, sizeof(eq->x[2][reader]));
  }
  eq->mark[0] = eq->mark[1];
  eq->mark[1] = eq->mark[2];
  eq->mark[2] = *mark;
  eq->beats++;
  if (eq->beats < 2) return 0;
  int beat_number = eq->out_beats++;
  lms_eq_grad_t *grad = &eq->grad[beat_number % FRONT_LMS_RING];
  memset(grad, 0, sizeof(*grad));
  grad->beat = beat_number;
  if (eq->mark[1].start && eq->loaded_beat != beat_number) load_gate(eq, load, &eq->mark[1], beat_number);

  // Filter, slice and take the gradients
  for (int reader = 0; reader < FRONT_READERS; reader++) {
    for (int beat = 0; beat < 3; beat++) {
      memcpy(&samples[reader][beat * FRONT_LANES], eq->x[beat][reader], sizeof(eq->x[beat][reader]));
    }
  }
  *bits = 0;
  for (int lane = 0; lane < FRONT_LANES; lane++) {
    double sum = 0.0;
    for (int reader = 0; reader < eq->readers; reader++) {
      for (int tap = 0; tap < FRONT_TAPS; tap++) {
        sum += eq->h[reader][tap] * samples[reader][lane + 2 * FRONT_LANES - tap];
      }
    }
    y[lane] = sum / 256.0;
    double symbol = 4.0 * y[lane] >= eq->g[0] * eq->decision[0] + eq->g[1] * eq->decision[1] ? 1.0 : -1.0;
    if (symbol > 0) *bits |= 1 << lane;
    double error = 4.0 * y[lane] - 64.0 * symbol - eq->g[0] * eq->decision[0] - eq->g[1] * eq->decision[1];
    for (int reader = 0; reader < eq->readers; reader++) {
      for (int tap = 0; tap < FRONT_TAPS; tap++) {
        grad->g[reader][tap] += error * samples[reader][lane + 2 * FRONT_LANES - tap];
      }
    }
    grad->t[0] += error * eq->decision[0];
    grad->t[1] += error * eq->decision[1];
    eq->decision[1] = eq->decision[0];
    eq->decision[0] = symbol;
  }

  // Close, update or load for the next beat
  const front_mark_t *next_mark = &eq->mark[2];
  if (eq->gate_open && (next_mark->start || next_mark->stop || eq->gate_one_beat)) {
    memcpy(eq->closed_h, eq->h, sizeof(eq->closed_h));
    memcpy(eq->closed_g, eq->g, sizeof(eq->closed_g));
    eq->gate_open = 0;
    eq->gate_one_beat = 0;
  } else if (eq->gate_open && eq->adapt_on && beat_number - (FRONT_LMS_DELAY - 1) >= eq->gate_start) {
    update(eq, &eq->grad[(beat_number - (FRONT_LMS_DELAY - 1)) % FRONT_LMS_RING]);
  }
  if (next_mark->start) load_gate(eq, load, next_mark, beat_number + 1);
  return 1;
}
