// Double-precision detector adaptation

#include <math.h>
#include <string.h>

#include "mk_model_dadapt.h"

#define PRED_LOW (-64.0)
#define PRED_HIGH (63.0 + 255.0 / 256.0)
#define BIAS_LOW (-32.0)
#define BIAS_HIGH (31.0 + 255.0 / 256.0)
#define POWER_HIGH (65536.0 - 1.0 / 256.0)
#define WEIGHT_SCALE 16384.0

static double clamp(double value, double low, double high) {
  return value < low ? low : (value > high ? high : value);
}

void dadapt_real_reset(dadapt_real_t *st) {
  memset(st, 0, sizeof(*st));
  dadapt_reset(&st->fixed_view);
  for (int i = 0; i < DADAPT_RING; i++) st->grad[i].beat = -1;
}

void dadapt_real_row(dadapt_real_t *st, int index, const uint32_t row[4], int set, int work) {
  dadapt_row(&st->fixed_view, index, row, set, work);
}

void dadapt_real_mark(dadapt_real_t *st, int set, const dadapt_rows_t *rows,
                      const uint32_t target[4]) {
  dadapt_mark(&st->fixed_view, set, rows, target);
}

// Load the gate's rows unless the live values are kept
static void load(dadapt_real_t *st, int number, const dadapt_beat_t *beat, int adapt) {
  dadapt_t *v = &st->fixed_view;
  int keep = v->live_set == v->gate_set && !v->open;
  for (int r = 0; r < DADAPT_ROWS; r++) keep = keep && v->gate_work[r];
  if (!keep) {
    for (int c = 0; c < DADAPT_CONDS; c++) {
      dadapt_cond_t cond;
      dadapt_cond_get(&v->gate_rows, c, &cond);
      for (int j = 0; j < 3; j++) st->a[c][j] = cond.p[j];
      st->b[c] = cond.bias;
      st->m[c] = WEIGHT_SCALE / (cond.weight > 0 ? cond.weight : 1);
      st->live_weight[c] = cond.weight;
      st->live_offset[c] = cond.offset;
    }
  }
  v->ctrl.mu_pred = (int)(v->gate_ctrl_row & 0xf);
  v->ctrl.mu_bias = (int)((v->gate_ctrl_row >> 4) & 0xf);
  v->ctrl.freeze_pred = (int)((v->gate_ctrl_row >> 8) & 1);
  v->ctrl.freeze_bias = (int)((v->gate_ctrl_row >> 9) & 1);
  v->ctrl.mu_weight = (int)((v->gate_ctrl_row >> 10) & 0xf);
  v->ctrl.weight_adapt = (int)((v->gate_ctrl_row >> 14) & 1);
  v->adapt_on = adapt;
  v->weight_on = adapt && v->ctrl.weight_adapt;
  v->g1 = v->gate_g1;
  v->g2 = v->gate_g2;
  v->set = v->gate_set;
  v->record = beat->record;
  v->live_set = v->gate_set;
  v->loaded = 1;
  v->open = 1;
  v->start_beat = number;
}

static void update(dadapt_real_t *st, const dadapt_real_grad_t *grad) {
  const dadapt_t *v = &st->fixed_view;
  double pred_step = 1.0 / (double)(1 << (15 - v->ctrl.mu_pred)) / 256.0;
  double bias_step = 1.0 / (double)(1 << (15 - v->ctrl.mu_bias)) / 256.0;
  double power_step = 1.0 / (double)(1 << (15 - v->ctrl.mu_weight)) / 256.0;
  for (int c = 0; c < DADAPT_CONDS; c++) {
    if (v->ctrl.weight_adapt) st->m[c] = clamp(st->m[c] + power_step * grad->f[c], 0.0, POWER_HIGH);
    if (!v->ctrl.freeze_pred) {
      for (int j = 0; j < 3; j++) {
        st->a[c][j] = clamp(st->a[c][j] + pred_step * grad->d[c][j], PRED_LOW, PRED_HIGH);
      }
    }
    if (!v->ctrl.freeze_bias) st->b[c] = clamp(st->b[c] + bias_step * grad->e[c], BIAS_LOW, BIAS_HIGH);
  }
}

// Errors and gradients of one beat with the current values
static void beat_errors(dadapt_real_t *st, const dadapt_beat_t *beat, int number, int in_sector) {
  dadapt_t *v = &st->fixed_view;
  dadapt_real_grad_t *grad = &st->grad[number % DADAPT_RING];
  memset(grad, 0, sizeof(*grad));
  grad->beat = number;
  for (int lane = 0; lane < DADAPT_LANES; lane++) {
    if (beat->start && lane == 0) {
      v->history_bits = 0;
      for (int j = 0; j < 4; j++) {
        v->history_y[j] = 0;
        v->history_ok[j] = 0;
      }
      v->codeword_bits = 0;
    }
    int bit = beat->llr[lane] < 0;
    int erased = (beat->erase >> lane) & 1;
    int bits[5];
    int symbol[5];
    bits[0] = bit;
    for (int j = 1; j <= 4; j++) bits[j] = (v->history_bits >> (j - 1)) & 1;
    for (int j = 0; j <= 4; j++) symbol[j] = 2 * bits[j] - 1;
    int c = 16 * bits[4] + 8 * bits[3] + 4 * bits[2] + 2 * bits[1] + bits[0];

    // Levels, noise, prediction and error in quarter LSBs of y
    double level[4];
    level[0] = 64.0 * symbol[0] + v->g1 * symbol[1] + v->g2 * symbol[2] + 4.0 * st->b[c];
    level[1] = 64.0 * symbol[1] + v->g1 * symbol[2] + v->g2 * symbol[3];
    level[2] = 64.0 * symbol[2] + v->g1 * symbol[3] + v->g2 * symbol[4];
    level[3] = 64.0 * symbol[3] + v->g1 * symbol[4];
    double noise[4];
    noise[0] = 4.0 * beat->y[lane] - level[0];
    for (int j = 1; j <= 3; j++) {
      noise[j] = v->history_ok[j - 1] ? 4.0 * v->history_y[j - 1] - level[j] : 0.0;
    }
    double predicted = 0.0;
    for (int j = 1; j <= 3; j++) predicted += st->a[c][j - 1] * noise[j] / 64.0;
    double error = noise[0] - predicted;
    if (in_sector && !erased && v->codeword_bits >= 4) {
      for (int j = 1; j <= 3; j++) grad->d[c][j - 1] += error * noise[j];
      grad->e[c] += error;
      grad->f[c] += error * error - st->m[c];
    }
    v->history_bits = ((v->history_bits << 1) | bit) & 0xf;
    for (int j = 3; j > 0; j--) {
      v->history_y[j] = v->history_y[j - 1];
      v->history_ok[j] = v->history_ok[j - 1];
    }
    v->history_y[0] = beat->y[lane];
    v->history_ok[0] = !erased;
    v->codeword_bits++;
  }
}

void dadapt_real_beat(dadapt_real_t *st, const dadapt_beat_t *beat, int adapt) {
  dadapt_t *v = &st->fixed_view;
  int number = v->beats++;
  v->cap.valid = 0;
  int in_sector = 0;
  if (beat->start) {
    load(st, number, beat, adapt);
    in_sector = 1;
  } else if (beat->stop && v->open) {
    memcpy(st->closed_a, st->a, sizeof(st->closed_a));
    memcpy(st->closed_b, st->b, sizeof(st->closed_b));

    // Weights and offsets from the power estimates, 16,384 / m and 8 ln(sigma / sigma_min)
    if (v->weight_on) {
      double m_min = 0.0;
      for (int c = 0; c < DADAPT_CONDS; c++) {
        if (c == 0 || st->m[c] < m_min) m_min = st->m[c];
      }
      for (int c = 0; c < DADAPT_CONDS; c++) {
        double m = st->m[c] > 0.0 ? st->m[c] : 1.0 / 256.0;
        st->live_weight[c] = clamp(WEIGHT_SCALE / m, 1.0, 255.0);
        st->live_offset[c] = clamp(4.0 * log(m / (m_min > 0.0 ? m_min : 1.0 / 256.0)), 0.0, 31.0);
      }
    }
    memcpy(st->closed_weight, st->live_weight, sizeof(st->closed_weight));
    memcpy(st->closed_offset, st->live_offset, sizeof(st->closed_offset));
    v->cap.valid = 1;
    v->open = 0;
  } else if (v->open) {
    in_sector = 1;
    if (v->adapt_on && number - DADAPT_LAG >= v->start_beat) {
      const dadapt_real_grad_t *grad = &st->grad[(number - DADAPT_LAG) % DADAPT_RING];
      if (grad->beat == number - DADAPT_LAG) update(st, grad);
    }
  }
  if (v->have_prev) beat_errors(st, &v->prev, v->prev_number, v->prev.erase >> 8);
  v->prev = *beat;
  v->prev.erase = (beat->erase & 0xff) | (in_sector << 8);
  v->prev_number = number;
  v->have_prev = 1;
}
