// Detector adaptation model

#include <string.h>

#include "mk_model_dadapt.h"

#define PRED_LOW (-64 * 256)
#define PRED_HIGH (63 * 256 + 255)
#define BIAS_LOW (-32 * 256)
#define BIAS_HIGH (31 * 256 + 255)
#define ERROR_MAX 511
#define POWER_HIGH ((1 << 24) - 1)

// Reciprocal and logarithm tables of the weight and offset maps
static const int table_rw[16] = {15888, 14980, 14170, 13443, 12788, 12193, 11651, 11155,
                                 10700, 10280, 9892,  9533,  9198,  8886,  8595,  8322};
static const int table_lf[16] = {0, 1, 2, 3, 4, 5, 5, 6, 7, 7, 8, 9, 9, 10, 10, 11};
static const int table_le[16] = {0, 11, 22, 33, 44, 55, 67, 78, 89, 100, 111, 122, 133, 144, 155, 166};

static int64_t floor_shift(int64_t value, int shift) {
  if (shift <= 0) return value;
  int64_t unit = (int64_t)1 << shift;
  return value >= 0 ? value / unit : -((-value + unit - 1) / unit);
}

static int64_t round_shift(int64_t value, int shift) {
  if (shift <= 0) return value;
  return floor_shift(value + ((int64_t)1 << (shift - 1)), shift);
}

static int64_t clamp64(int64_t value, int64_t low, int64_t high) {
  return value < low ? low : (value > high ? high : value);
}

static uint32_t get_bits(const uint32_t *words, int low, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    value |= ((words[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

static void put_bits(uint32_t *words, int low, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

static int sign_extend(uint32_t value, int width) {
  return (value >> (width - 1)) & 1 ? (int)value - (1 << width) : (int)value;
}

// Leading-one position and the four bits below it
static void split(int value, int *exponent, int *fraction) {
  int v = value < 1 ? 1 : value;
  int e = 0;
  while (e < 15 && (v >> (e + 1)) != 0) e++;
  *exponent = e;
  *fraction = ((16 * v) >> e) & 15;
}

static int reciprocal(int value) {
  int e, f;
  split(value, &e, &f);
  int half = e >= 1 ? 1 << (e - 1) : 0;
  return (table_rw[f] + half) >> e;
}

int dadapt_weight_of(int m) {
  int w = reciprocal(m);
  return w < 1 ? 1 : (w > 255 ? 255 : w);
}

int dadapt_level_of(int m) {
  int e, f;
  split(m, &e, &f);
  return table_le[e] + table_lf[f];
}

int dadapt_power_of(int weight) { return reciprocal(weight); }

void dadapt_cond_get(const dadapt_rows_t *rows, int c, dadapt_cond_t *cond) {
  int low = 40 * c;
  for (int j = 0; j < 3; j++) cond->p[j] = sign_extend(get_bits(rows->word, low + 7 * j, 7), 7);
  cond->bias = sign_extend(get_bits(rows->word, low + 21, 6), 6);
  cond->weight = (int)get_bits(rows->word, low + 27, 8);
  cond->offset = (int)get_bits(rows->word, low + 35, 5);
}

void dadapt_cond_set(dadapt_rows_t *rows, int c, const dadapt_cond_t *cond) {
  int low = 40 * c;
  for (int j = 0; j < 3; j++) put_bits(rows->word, low + 7 * j, 7, (uint32_t)cond->p[j] & 0x7f);
  put_bits(rows->word, low + 21, 6, (uint32_t)cond->bias & 0x3f);
  put_bits(rows->word, low + 27, 8, (uint32_t)cond->weight & 0xff);
  put_bits(rows->word, low + 35, 5, (uint32_t)cond->offset & 0x1f);
}

void dadapt_reset(dadapt_t *st) {
  memset(st, 0, sizeof(*st));
  st->live_set = -1;
  for (int i = 0; i < DADAPT_RING; i++) st->grad[i].beat = -1;
}

void dadapt_row(dadapt_t *st, int index, const uint32_t row[4], int set, int work) {
  if (index >= DADAPT_ROW_FIRST && index < DADAPT_ROW_FIRST + DADAPT_ROWS) {
    st->row_work[index - DADAPT_ROW_FIRST] = work;
  }
  if (index == DADAPT_ROW_CTRL) {
    st->ctrl_row = row[0];
  }

  // Supersede the loaded sector's write-back
  if (index == DADAPT_ROW_FIRST && st->loaded && set == st->live_set) {
    st->superseded = 1;
  }
}

void dadapt_mark(dadapt_t *st, int set, const dadapt_rows_t *rows, const uint32_t target[4]) {
  st->gate_set = set;
  st->gate_rows = *rows;
  st->gate_g1 = sign_extend(target[0] & 0xff, 8);
  st->gate_g2 = sign_extend((target[0] >> 8) & 0xff, 8);
  st->gate_ctrl_row = st->ctrl_row;
  memcpy(st->gate_work, st->row_work, sizeof(st->gate_work));
}

// Load a sector, or keep the live values
static void load_sector(dadapt_t *st, const dadapt_beat_t *beat, int number, int adapt) {
  // A restart inside an open sector always loads, since the live values hold its updates
  int keep = st->live_set == st->gate_set && !st->open;
  for (int r = 0; r < DADAPT_ROWS; r++) keep = keep && st->gate_work[r];
  if (!keep) {
    for (int c = 0; c < DADAPT_CONDS; c++) {
      dadapt_cond_t cond;
      dadapt_cond_get(&st->gate_rows, c, &cond);
      for (int j = 0; j < 3; j++) st->a[c][j] = cond.p[j] * 256;
      st->b[c] = cond.bias * 256;
      st->m[c] = 256 * dadapt_power_of(cond.weight);
      st->live_weight[c] = cond.weight;
      st->live_offset[c] = cond.offset;
    }
  }
  st->loaded_rows = st->gate_rows;
  st->ctrl.mu_pred = (int)(st->gate_ctrl_row & 0xf);
  st->ctrl.mu_bias = (int)((st->gate_ctrl_row >> 4) & 0xf);
  st->ctrl.freeze_pred = (int)((st->gate_ctrl_row >> 8) & 1);
  st->ctrl.freeze_bias = (int)((st->gate_ctrl_row >> 9) & 1);
  st->ctrl.mu_weight = (int)((st->gate_ctrl_row >> 10) & 0xf);
  st->ctrl.weight_adapt = (int)((st->gate_ctrl_row >> 14) & 1);
  st->adapt_on = adapt;
  st->weight_on = adapt && st->ctrl.weight_adapt;
  st->g1 = st->gate_g1;
  st->g2 = st->gate_g2;
  st->set = st->gate_set;
  st->record = beat->record;
  st->live_set = st->gate_set;
  st->loaded = 1;
  st->superseded = 0;
  st->open = 1;
  st->start_beat = number;
}

// Present V(q - 1) as rows 12 to 21, with weights and offsets mapped from the power estimates
// when the sector adapted them and the live ones otherwise
static void close_sector(dadapt_t *st) {
  dadapt_cap_t *cap = &st->cap;
  int level[DADAPT_CONDS];
  int level_min = 0;
  for (int c = 0; c < DADAPT_CONDS; c++) {
    level[c] = dadapt_level_of(st->m[c] >> DADAPT_FRAC);
    if (c == 0 || level[c] < level_min) level_min = level[c];
  }
  cap->valid = 1;
  cap->record = st->record;
  cap->set = st->set;
  cap->writeback = st->adapt_on && !st->superseded;
  cap->rows = st->loaded_rows;
  for (int c = 0; c < DADAPT_CONDS; c++) {
    dadapt_cond_t cond;
    dadapt_cond_get(&st->loaded_rows, c, &cond);
    for (int j = 0; j < 3; j++) cond.p[j] = (int)floor_shift(st->a[c][j], DADAPT_FRAC);
    cond.bias = (int)floor_shift(st->b[c], DADAPT_FRAC);
    if (st->weight_on) {
      int offset = (level[c] - level_min + 2) >> 2;
      st->live_weight[c] = dadapt_weight_of(st->m[c] >> DADAPT_FRAC);
      st->live_offset[c] = offset > 31 ? 31 : offset;
    }
    cond.weight = st->live_weight[c];
    cond.offset = st->live_offset[c];
    dadapt_cond_set(&cap->rows, c, &cond);
  }
  st->open = 0;
}

static void update(dadapt_t *st, const dadapt_grad_t *grad) {
  int pred_shift = 15 - st->ctrl.mu_pred;
  int bias_shift = 15 - st->ctrl.mu_bias;
  int weight_shift = 15 - st->ctrl.mu_weight;
  for (int c = 0; c < DADAPT_CONDS; c++) {
    if (st->ctrl.weight_adapt) {
      int64_t value = st->m[c] + round_shift(grad->f[c], weight_shift);
      st->m[c] = (int32_t)clamp64(value, 0, POWER_HIGH);
    }
    if (!st->ctrl.freeze_pred) {
      for (int j = 0; j < 3; j++) {
        int64_t value = st->a[c][j] + round_shift(grad->d[c][j], pred_shift);
        st->a[c][j] = (int32_t)clamp64(value, PRED_LOW, PRED_HIGH);
      }
    }
    if (!st->ctrl.freeze_bias) {
      int64_t value = st->b[c] + round_shift(grad->e[c], bias_shift);
      st->b[c] = (int32_t)clamp64(value, BIAS_LOW, BIAS_HIGH);
    }
  }
}

// Errors and gradients of one beat with the current working values
static void beat_errors(dadapt_t *st, const dadapt_beat_t *beat, int number, int in_sector) {
  dadapt_grad_t *grad = &st->grad[number % DADAPT_RING];
  memset(grad, 0, sizeof(*grad));
  grad->beat = number;

  for (int lane = 0; lane < DADAPT_LANES; lane++) {
    // Clear the history at the start beat
    if (beat->start && lane == 0) {
      st->history_bits = 0;
      for (int j = 0; j < 4; j++) {
        st->history_y[j] = 0;
        st->history_ok[j] = 0;
      }
      st->codeword_bits = 0;
    }

    int bit = beat->llr[lane] < 0;
    int erased = (beat->erase >> lane) & 1;
    int bits[5];
    int symbol[5];
    bits[0] = bit;
    for (int j = 1; j <= 4; j++) bits[j] = (st->history_bits >> (j - 1)) & 1;
    for (int j = 0; j <= 4; j++) symbol[j] = 2 * bits[j] - 1;
    int c = 16 * bits[4] + 8 * bits[3] + 4 * bits[2] + 2 * bits[1] + bits[0];

    // Levels and noise of the decided branch
    int bias = (int)floor_shift(st->b[c], DADAPT_FRAC);
    int level[4];
    level[0] = 64 * symbol[0] + st->g1 * symbol[1] + st->g2 * symbol[2] + 4 * bias;
    level[1] = 64 * symbol[1] + st->g1 * symbol[2] + st->g2 * symbol[3];
    level[2] = 64 * symbol[2] + st->g1 * symbol[3] + st->g2 * symbol[4];
    level[3] = 64 * symbol[3] + st->g1 * symbol[4];
    int64_t noise[4];
    noise[0] = 4 * beat->y[lane] - level[0];
    for (int j = 1; j <= 3; j++) {
      noise[j] = st->history_ok[j - 1] ? 4 * st->history_y[j - 1] - level[j] : 0;
    }

    // Predict and take the error
    int64_t sum = 32;
    for (int j = 1; j <= 3; j++) sum += floor_shift(st->a[c][j - 1], DADAPT_FRAC) * noise[j];
    int64_t error = clamp64(noise[0] - floor_shift(sum, 6), -ERROR_MAX, ERROR_MAX);

    // Accumulate eligible bits
    if (in_sector && !erased && st->codeword_bits >= 4) {
      for (int j = 1; j <= 3; j++) grad->d[c][j - 1] += error * noise[j];
      grad->e[c] += error;
      grad->f[c] += error * error - (st->m[c] >> DADAPT_FRAC);
    }

    // Shift the histories
    st->history_bits = ((st->history_bits << 1) | bit) & 0xf;
    for (int j = 3; j > 0; j--) {
      st->history_y[j] = st->history_y[j - 1];
      st->history_ok[j] = st->history_ok[j - 1];
    }
    st->history_y[0] = beat->y[lane];
    st->history_ok[0] = !erased;
    st->codeword_bits++;
  }
}

void dadapt_beat(dadapt_t *st, const dadapt_beat_t *beat, int adapt) {
  int number = st->beats++;
  st->cap.valid = 0;

  // Take beat q's action
  int in_sector = 0;
  if (beat->start) {
    load_sector(st, beat, number, adapt);
    in_sector = 1;
  } else if (beat->stop && st->open) {
    close_sector(st);
  } else if (st->open) {
    in_sector = 1;
    if (st->adapt_on && number - DADAPT_LAG >= st->start_beat) {
      const dadapt_grad_t *grad = &st->grad[(number - DADAPT_LAG) % DADAPT_RING];
      if (grad->beat == number - DADAPT_LAG) update(st, grad);
    }
  }

  // Errors of the previous beat use V(q)
  if (st->have_prev) beat_errors(st, &st->prev, st->prev_number, st->prev.erase >> 8);
  st->prev = *beat;
  st->prev.erase = (beat->erase & 0xff) | (in_sector << 8);
  st->prev_number = number;
  st->have_prev = 1;
}
