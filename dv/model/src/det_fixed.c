// Bit-exact soft detector

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_det.h"

static int clamp(int value, int low, int high) {
  return value < low ? low : value > high ? high : value;
}

static int symbol(int condition, int age) {
  return ((condition >> age) & 1) ? 1 : -1;
}

// Target levels in quarter LSBs of y for the branch bits of condition c
static void levels(const det_param_t *param, int condition, int level[4]) {
  int g1 = param->g1;
  int g2 = param->g2;

  level[0] = 64 * symbol(condition, 0) + g1 * symbol(condition, 1) + g2 * symbol(condition, 2) +
             4 * param->cond[condition].bias;
  level[1] = 64 * symbol(condition, 1) + g1 * symbol(condition, 2) + g2 * symbol(condition, 3);
  level[2] = 64 * symbol(condition, 2) + g1 * symbol(condition, 3) + g2 * symbol(condition, 4);
  level[3] = 64 * symbol(condition, 3) + g1 * symbol(condition, 4);
}

// Past samples of the noise history, newest first
typedef struct {
  int y[3];
  int known[3];
} history_t;

static int branch_metric(const det_param_t *param, int condition, int y, const history_t *history) {
  const det_cond_t *cond = &param->cond[condition];
  int level[4];
  int noise[4];

  levels(param, condition, level);
  noise[0] = 4 * y - level[0];
  for (int j = 1; j <= 3; j++) noise[j] = history->known[j - 1] ? 4 * history->y[j - 1] - level[j] : 0;

  int sum = cond->p1 * noise[1] + cond->p2 * noise[2] + cond->p3 * noise[3] + 32;
  int prediction = sum >> 6;
  int error = clamp(noise[0] - prediction, -DET_ERROR_MAX, DET_ERROR_MAX);
  long square = (long)error * error * cond->weight;
  long metric = ((square + 2048) >> 12) + cond->offset;
  return metric > DET_METRIC_MAX ? DET_METRIC_MAX : (int)metric;
}

// Everything one position needs for the recursions
typedef struct {
  int valid;
  int first;
  int last;
  int silent;
  int head_known;
  int head;
  int metric[DET_CONDITIONS];
  int gamma[DET_CONDITIONS];
} position_t;

static void forward_step(const position_t *pos, int alpha[DET_STATES]) {
  int next[DET_STATES];

  if (!pos->valid) return;
  if (pos->first) {
    for (int s = 0; s < DET_STATES; s++) alpha[s] = (!pos->head_known || s == pos->head) ? 0 : DET_START_PENALTY;
  }
  for (int s = 0; s < DET_STATES; s++) {
    int low = alpha[s >> 1] + pos->gamma[s];
    int high = alpha[(s + DET_CONDITIONS / 2) >> 1] + pos->gamma[s + DET_CONDITIONS / 2];
    next[s] = low < high ? low : high;
  }
  memcpy(alpha, next, sizeof(next));
}

static void backward_step(const position_t *pos, int beta[DET_STATES]) {
  int next[DET_STATES];

  if (!pos->valid) return;
  if (pos->last) memset(beta, 0, sizeof(int) * DET_STATES);
  for (int s = 0; s < DET_STATES; s++) {
    int zero = pos->gamma[2 * s] + beta[(2 * s) % DET_STATES];
    int one = pos->gamma[2 * s + 1] + beta[(2 * s + 1) % DET_STATES];
    next[s] = zero < one ? zero : one;
  }
  memcpy(beta, next, sizeof(next));
}

// Compare the best branch sums for a 1 and a 0 with the bit's own terms left out
static int bit_llr(const position_t *pos, const int alpha[DET_STATES], const int beta[DET_STATES]) {
  int best[2] = {INT32_MAX, INT32_MAX};

  for (int c = 0; c < DET_CONDITIONS; c++) {
    int sum = alpha[c >> 1] + pos->metric[c] + beta[c % DET_STATES];
    if (sum < best[c & 1]) best[c & 1] = sum;
  }
  if (pos->silent) return 0;
  return clamp((best[1] - best[0] + 2) >> 2, -DET_LLR_MAX, DET_LLR_MAX);
}

int det_fixed_run(const det_beat_t *beats, int slots, const det_param_t *params, int param_count,
                  int *llr) {
  int segments = (slots + 3) / 4 + 2;
  long positions = (long)segments * DET_SEGMENT;
  position_t *pos = calloc((size_t)positions, sizeof(position_t));
  const det_param_t *param = NULL;
  int next_param = 0;
  history_t history;

  if (!pos) return -1;
  memset(&history, 0, sizeof(history));

  // Form branch metrics in stream order
  for (int t = 0; t < slots; t++) {
    const det_beat_t *beat = &beats[t];
    if (!beat->valid) continue;
    if (beat->start) {
      if (next_param >= param_count) {
        free(pos);
        return -1;
      }
      param = &params[next_param++];
      memset(&history, 0, sizeof(history));
    }
    if (!param) {
      free(pos);
      return -1;
    }
    for (int l = 0; l < DET_LANES; l++) {
      position_t *p = &pos[8L * t + l];
      int pad_bit = beat->stop && param->pad_known;
      int pad_value = (param->pad >> l) & 1;
      int prior = beat->apriori[l];
      p->valid = 1;
      p->first = beat->start && l == 0;
      p->last = beat->stop && l == DET_LANES - 1;
      p->silent = beat->erase[l] || pad_bit;
      p->head_known = param->head_known;
      p->head = param->head;
      for (int c = 0; c < DET_CONDITIONS; c++) {
        int bit = c & 1;
        p->metric[c] = beat->erase[l] ? 0 : branch_metric(param, c, beat->y[l], &history);
        p->gamma[c] = p->metric[c] + (bit ? 4 * (prior > 0 ? prior : 0) : 4 * (prior < 0 ? -prior : 0));
        if (pad_bit && bit != pad_value) p->gamma[c] += DET_PAD_PENALTY;
      }

      // Shift the noise history
      history.y[2] = history.y[1];
      history.known[2] = history.known[1];
      history.y[1] = history.y[0];
      history.known[1] = history.known[0];
      history.y[0] = beat->y[l];
      history.known[0] = !beat->erase[l];
    }
  }

  // Run the four recursions of every segment
  for (int sigma = 0; sigma * 4 < slots; sigma++) {
    long base = (long)sigma * DET_SEGMENT;
    int alpha[DET_STATES] = {0};
    int beta[DET_STATES] = {0};
    int alpha_at[DET_SEGMENT][DET_STATES];

    for (long p = base - DET_SEGMENT; p < base; p++) {
      if (p >= 0) forward_step(&pos[p], alpha);
    }
    for (int i = 0; i < DET_SEGMENT; i++) {
      const position_t *p = &pos[base + i];
      if (p->valid && p->first) {
        for (int s = 0; s < DET_STATES; s++) alpha[s] = (!p->head_known || s == p->head) ? 0 : DET_START_PENALTY;
      }
      memcpy(alpha_at[i], alpha, sizeof(alpha));
      forward_step(p, alpha);
    }
    for (long p = base + 2 * DET_SEGMENT - 1; p >= base + DET_SEGMENT; p--) backward_step(&pos[p], beta);
    for (int i = DET_SEGMENT - 1; i >= 0; i--) {
      const position_t *p = &pos[base + i];
      if (!p->valid) continue;
      if (p->last) memset(beta, 0, sizeof(beta));
      llr[base + i] = bit_llr(p, alpha_at[i], beta);
      backward_step(p, beta);
    }
  }
  free(pos);
  return 0;
}

// Pack the parameter struct, bit 0 the least significant
void det_param_pack(const det_param_t *param, uint8_t *bits) {
  memset(bits, 0, DET_PARAM_BITS);
  for (int c = 0; c < DET_CONDITIONS; c++) {
    const det_cond_t *cond = &param->cond[c];
    uint64_t field = (uint64_t)(cond->p1 & 0x7f) | (uint64_t)(cond->p2 & 0x7f) << 7 |
                     (uint64_t)(cond->p3 & 0x7f) << 14 | (uint64_t)(cond->bias & 0x3f) << 21 |
                     (uint64_t)(cond->weight & 0xff) << 27 | (uint64_t)(cond->offset & 0x1f) << 35;
    for (int b = 0; b < 40; b++) bits[40 * c + b] = (uint8_t)((field >> b) & 1);
  }
  for (int b = 0; b < 8; b++) bits[1280 + b] = (uint8_t)((param->pad >> b) & 1);
  for (int b = 0; b < 4; b++) bits[1288 + b] = (uint8_t)((param->head >> b) & 1);
  bits[1292] = (uint8_t)(param->pad_known & 1);
  bits[1293] = (uint8_t)(param->head_known & 1);
  for (int b = 0; b < 8; b++) bits[1294 + b] = (uint8_t)((param->g1 >> b) & 1);
  for (int b = 0; b < 8; b++) bits[1302 + b] = (uint8_t)((param->g2 >> b) & 1);
}

// Fit the condition fields to samples with known bits
void det_fixed_fit(det_param_t *param, const int *y, const uint8_t *bits, int count) {
  double sigma[DET_CONDITIONS];
  double smallest = HUGE_VAL;

  for (int c = 0; c < DET_CONDITIONS; c++) {
    double gram[4][5];
    long samples = 0;
    det_cond_t *cond = &param->cond[c];
    memset(gram, 0, sizeof(gram));
    cond->bias = 0;

    // Regress the noise on its three predecessors and a constant
    for (int k = 5; k < count; k++) {
      int condition = 0;
      int level[4];
      for (int j = 0; j < 5; j++) condition |= bits[k - j] << j;
      if (condition != c) continue;
      levels(param, c, level);
      double row[5] = {4.0 * y[k - 1] - level[1], 4.0 * y[k - 2] - level[2], 4.0 * y[k - 3] - level[3], 1.0,
                       4.0 * y[k] - level[0]};
      for (int i = 0; i < 4; i++) {
        for (int j = 0; j < 5; j++) gram[i][j] += row[i] * row[j];
      }
      samples++;
    }
    cond->weight = 64;
    sigma[c] = 0.0;
    if (samples < 32) continue;
    for (int i = 0; i < 4; i++) {
      int pivot = i;
      for (int r = i + 1; r < 4; r++) if (fabs(gram[r][i]) > fabs(gram[pivot][i])) pivot = r;
      for (int j = 0; j < 5; j++) {
        double t = gram[i][j];
        gram[i][j] = gram[pivot][j];
        gram[pivot][j] = t;
      }
      for (int r = 0; r < 4; r++) {
        if (r == i) continue;
        double factor = gram[r][i] / gram[i][i];
        for (int j = 0; j < 5; j++) gram[r][j] -= factor * gram[i][j];
      }
    }
    cond->p1 = clamp((int)floor(64.0 * gram[0][4] / gram[0][0] + 0.5), -64, 63);
    cond->p2 = clamp((int)floor(64.0 * gram[1][4] / gram[1][1] + 0.5), -64, 63);
    cond->p3 = clamp((int)floor(64.0 * gram[2][4] / gram[2][2] + 0.5), -64, 63);
    cond->bias = clamp((int)floor(gram[3][4] / gram[3][3] / 4.0 + 0.5), -32, 31);

    // Measure the prediction error with the quantized fields
    double energy = 0.0;
    for (int k = 5; k < count; k++) {
      int condition = 0;
      int level[4];
      for (int j = 0; j < 5; j++) condition |= bits[k - j] << j;
      if (condition != c) continue;
      levels(param, c, level);
      int sum = cond->p1 * (4 * y[k - 1] - level[1]) + cond->p2 * (4 * y[k - 2] - level[2]) +
                cond->p3 * (4 * y[k - 3] - level[3]) + 32;
      double error = (4 * y[k] - level[0]) - (sum >> 6);
      energy += error * error;
    }
    sigma[c] = sqrt(energy / samples);
    if (sigma[c] < smallest) smallest = sigma[c];
  }

  // Set weight and offset for a half-nat LLR step
  for (int c = 0; c < DET_CONDITIONS; c++) {
    det_cond_t *cond = &param->cond[c];
    if (sigma[c] <= 0.0) {
      cond->offset = 0;
      continue;
    }
    cond->weight = clamp((int)floor(16384.0 / (sigma[c] * sigma[c]) + 0.5), 1, 255);
    cond->offset = clamp((int)floor(8.0 * log(sigma[c] / smallest) + 0.5), 0, 31);
  }
}
