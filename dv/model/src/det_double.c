// Double-precision soft detector

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_det.h"

#define DET_NONE (-HUGE_VAL)

void det_double_init(det_double_cfg_t *cfg, int memory, int order, double g1, double g2,
                     double variance) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->memory = memory;
  cfg->order = order;
  cfg->g1 = g1;
  cfg->g2 = g2;
  cfg->start_state = -1;
  cfg->end_state = -1;
  for (int c = 0; c < DET_CONDITIONS_MAX; c++) cfg->variance[c] = variance;
}

// Branch bits: bit 0 is b(k), bit j is b(k - j)
static double symbol(int branch, int age) {
  return ((branch >> age) & 1) ? 1.0 : -1.0;
}

// Leave out the target term whose bit is older than the branch
static double ideal(const det_double_cfg_t *cfg, int branch, int age) {
  double level = symbol(branch, age) + cfg->g1 * symbol(branch, age + 1);
  if (age + 2 <= cfg->memory) level += cfg->g2 * symbol(branch, age + 2);
  return level;
}

// Whitened error of one branch at time k, with no prediction from before the block
static double whitened(const det_double_cfg_t *cfg, int branch, const double *y, int k) {
  int condition = branch & ((1 << (cfg->memory + 1)) - 1);
  double error = y[k] - ideal(cfg, branch, 0);

  for (int j = 1; j <= cfg->order; j++) {
    if (k - j < 0) break;
    error -= cfg->predictor[condition][j - 1] * (y[k - j] - ideal(cfg, branch, j));
  }
  return error - cfg->mean[condition];
}

static double branch_metric(const det_double_cfg_t *cfg, int branch, const double *y, int k) {
  int condition = branch & ((1 << (cfg->memory + 1)) - 1);
  double error = whitened(cfg, branch, y, k);
  double variance = cfg->variance[condition];

  return -error * error / (2.0 * variance) - 0.5 * log(variance);
}

static double combine(const det_double_cfg_t *cfg, double a, double b) {
  if (a == DET_NONE) return b;
  if (b == DET_NONE) return a;
  double high = a > b ? a : b;
  if (!cfg->exact) return high;
  return high + log1p(exp(-fabs(a - b)));
}

void det_double_run(const det_double_cfg_t *cfg, const double *y, const double *apriori, int count,
                    double *total, double *extrinsic) {
  int states = 1 << cfg->memory;
  int mask = states - 1;
  double *alpha = malloc(sizeof(double) * (size_t)(count + 1) * (size_t)states);
  double *beta = malloc(sizeof(double) * (size_t)(count + 1) * (size_t)states);
  double *gamma = malloc(sizeof(double) * (size_t)count * (size_t)(2 * states));

  // Branch metrics with the a priori term
  for (int k = 0; k < count; k++) {
    double prior = apriori ? apriori[k] : 0.0;
    for (int branch = 0; branch < 2 * states; branch++) {
      double metric = branch_metric(cfg, branch, y, k);
      gamma[k * 2 * states + branch] = metric + ((branch & 1) ? -0.5 * prior : 0.5 * prior);
    }
  }

  // Forward recursion
  for (int s = 0; s < states; s++) alpha[s] = (cfg->start_state < 0 || s == cfg->start_state) ? 0.0 : DET_NONE;
  for (int k = 0; k < count; k++) {
    double *now = alpha + k * states;
    double *next = alpha + (k + 1) * states;
    double best = DET_NONE;
    for (int s = 0; s < states; s++) next[s] = DET_NONE;
    for (int s = 0; s < states; s++) {
      if (now[s] == DET_NONE) continue;
      for (int b = 0; b < 2; b++) {
        int branch = (s << 1) | b;
        int target = branch & mask;
        next[target] = combine(cfg, next[target], now[s] + gamma[k * 2 * states + branch]);
      }
    }
    for (int s = 0; s < states; s++) best = next[s] > best ? next[s] : best;
    for (int s = 0; s < states; s++) if (next[s] != DET_NONE) next[s] -= best;
  }

  // Backward recursion
  for (int s = 0; s < states; s++) {
    beta[count * states + s] = (cfg->end_state < 0 || s == cfg->end_state) ? 0.0 : DET_NONE;
  }
  for (int k = count - 1; k >= 0; k--) {
    double *now = beta + k * states;
    double *later = beta + (k + 1) * states;
    double best = DET_NONE;
    for (int s = 0; s < states; s++) {
      now[s] = DET_NONE;
      for (int b = 0; b < 2; b++) {
        int branch = (s << 1) | b;
        int target = branch & mask;
        if (later[target] == DET_NONE) continue;
        now[s] = combine(cfg, now[s], later[target] + gamma[k * 2 * states + branch]);
      }
      best = now[s] > best ? now[s] : best;
    }
    for (int s = 0; s < states; s++) if (now[s] != DET_NONE) now[s] -= best;
  }

  // Combine into bit LLRs
  for (int k = 0; k < count; k++) {
    double side[2] = {DET_NONE, DET_NONE};
    for (int s = 0; s < states; s++) {
      double from = alpha[k * states + s];
      if (from == DET_NONE) continue;
      for (int b = 0; b < 2; b++) {
        int branch = (s << 1) | b;
        double to = beta[(k + 1) * states + (branch & mask)];
        if (to == DET_NONE) continue;
        side[b] = combine(cfg, side[b], from + gamma[k * 2 * states + branch] + to);
      }
    }
    double llr = side[0] - side[1];
    if (total) total[k] = llr;
    if (extrinsic) extrinsic[k] = llr - (apriori ? apriori[k] : 0.0);
  }
  free(alpha);
  free(beta);
  free(gamma);
}

// Maximum-likelihood sequence by the Viterbi algorithm
void det_viterbi(const det_double_cfg_t *cfg, const double *y, int count, uint8_t *bits) {
  int states = 1 << cfg->memory;
  int mask = states - 1;
  double metric[1 << DET_MEMORY_MAX];
  double next[1 << DET_MEMORY_MAX];
  uint8_t *from = malloc((size_t)count * (size_t)states);

  for (int s = 0; s < states; s++) metric[s] = (cfg->start_state < 0 || s == cfg->start_state) ? 0.0 : DET_NONE;
  for (int k = 0; k < count; k++) {
    for (int s = 0; s < states; s++) next[s] = DET_NONE;
    for (int s = 0; s < states; s++) {
      if (metric[s] == DET_NONE) continue;
      for (int b = 0; b < 2; b++) {
        int branch = (s << 1) | b;
        double candidate = metric[s] + branch_metric(cfg, branch, y, k);
        if (candidate > next[branch & mask]) {
          next[branch & mask] = candidate;
          from[k * states + (branch & mask)] = (uint8_t)s;
        }
      }
    }
    memcpy(metric, next, sizeof(double) * (size_t)states);
  }

  // Trace back from the best end state
  int state = 0;
  for (int s = 0; s < states; s++) {
    if (metric[s] > metric[state]) state = s;
  }
  if (cfg->end_state >= 0) state = cfg->end_state;
  for (int k = count - 1; k >= 0; k--) {
    bits[k] = (uint8_t)(state & 1);
    state = from[k * states + state];
  }
  free(from);
}

// Fit predictors, means and variances per condition from known bits
void det_double_train(det_double_cfg_t *cfg, const double *y, const uint8_t *bits, int count) {
  int conditions = 1 << (cfg->memory + 1);
  int order = cfg->order;

  for (int c = 0; c < conditions; c++) {
    double gram[DET_ORDER_MAX + 1][DET_ORDER_MAX + 2];
    long samples = 0;
    memset(gram, 0, sizeof(gram));

    // Accumulate normal equations for error = sum p_j e(k-j) + mean
    for (int k = cfg->memory; k < count; k++) {
      int branch = 0;
      for (int j = 0; j <= cfg->memory; j++) branch |= bits[k - j] << j;
      if (branch != c) continue;
      double row[DET_ORDER_MAX + 2];
      for (int j = 1; j <= order; j++) row[j - 1] = y[k - j] - ideal(cfg, branch, j);
      row[order] = 1.0;
      row[order + 1] = y[k] - ideal(cfg, branch, 0);
      for (int i = 0; i <= order; i++) {
        for (int j = 0; j <= order + 1; j++) gram[i][j] += row[i] * row[j];
      }
      samples++;
    }
    if (samples < 16) continue;

    // Solve by Gaussian elimination
    int size = order + 1;
    for (int i = 0; i < size; i++) {
      int pivot = i;
      for (int r = i + 1; r < size; r++) if (fabs(gram[r][i]) > fabs(gram[pivot][i])) pivot = r;
      for (int j = 0; j <= size; j++) {
        double t = gram[i][j];
        gram[i][j] = gram[pivot][j];
        gram[pivot][j] = t;
      }
      for (int r = 0; r < size; r++) {
        if (r == i) continue;
        double factor = gram[r][i] / gram[i][i];
        for (int j = 0; j <= size; j++) gram[r][j] -= factor * gram[i][j];
      }
    }
    for (int j = 0; j < order; j++) cfg->predictor[c][j] = gram[j][size] / gram[j][j];
    cfg->mean[c] = gram[order][size] / gram[order][order];

    // Measure the residual variance
    double energy = 0.0;
    for (int k = cfg->memory; k < count; k++) {
      int branch = 0;
      for (int j = 0; j <= cfg->memory; j++) branch |= bits[k - j] << j;
      if (branch != c) continue;
      double error = whitened(cfg, branch, y, k);
      energy += error * error;
    }
    cfg->variance[c] = energy / samples;
  }
}
