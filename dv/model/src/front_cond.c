// Conditioning model

#include <string.h>

#include "mk_model_front.h"

uint32_t front_row_field(const front_row_t *row, int low, int width) {
  uint64_t pair;
  int word = low / 32;
  int shift = low % 32;

  pair = row->word[word];
  if (word < 3) {
    pair |= (uint64_t)row->word[word + 1] << 32;
  }
  pair >>= shift;
  if (width < 64) {
    pair &= (1ull << width) - 1;
  }
  return (uint32_t)pair;
}

int front_row_signed(const front_row_t *row, int low, int width) {
  int64_t value = front_row_field(row, low, width);

  if (value >= (1ll << (width - 1))) {
    value -= 1ll << width;
  }
  return (int)value;
}

static int clamp(int value, int low, int high) {
  return value < low ? low : (value > high ? high : value);
}

// Arithmetic shift right of a signed value
static int64_t shift_right(int64_t value, int shift) {
  return value >= 0 ? value >> shift : -((-value + ((1ll << shift) - 1)) >> shift);
}

void front_cond_zone(front_cond_zone_t *zone, const front_row_t *row) {
  zone->blr_shift = (int)front_row_field(row, 0, 4);
  zone->blr_en = (int)front_row_field(row, 4, 1);
  zone->asym = front_row_signed(row, 8, 8);
  zone->agc_gain0 = (int)front_row_field(row, 16, 8);
  zone->agc_target = (int)front_row_field(row, 24, 7);
  zone->agc_shift = (int)front_row_field(row, 32, 4);
  zone->agc_en = (int)front_row_field(row, 36, 1);
}

void front_cond_reset(front_cond_t *cond) {
  memset(cond, 0, sizeof(*cond));
  cond->baseline = 0;
  cond->gain = 4096;
  cond->loops_on = 0;
}

void front_cond_row(front_cond_t *cond, int index, const front_row_t *row) {
  if (index == FRONT_ROW_COND) {
    front_cond_zone(&cond->next, row);
  }
}

void front_cond_word(front_cond_t *cond, const int adc[FRONT_LANES], const front_mark_t *mark,
                     int out[FRONT_LANES]) {
  const front_cond_zone_t *zone;
  int64_t sum_x = 0;
  int64_t sum_error = 0;
  int word_step_b, word_step_g;

  // Restart both loops at the gate's first word
  if (mark->start) {
    cond->current = cond->next;
    cond->baseline = 0;
    cond->gain = 64 * cond->current.agc_gain0;
    cond->loops_on = 1;
    cond->step_b_valid = 0;
    cond->step_g_valid[0] = 0;
    cond->step_g_valid[1] = 0;
  }
  zone = &cond->current;

  // Condition each lane
  for (int lane = 0; lane < FRONT_LANES; lane++) {
    int scaled = 4 * adc[lane];
    int x = scaled - (int)shift_right(cond->baseline + 32, 6);
    int64_t square = (int64_t)x * x;
    int sum = x + (int)shift_right((int64_t)zone->asym * square + (1 << 13), 14);
    int y = clamp(sum, -512, 511);
    int product = (int)shift_right((int64_t)y * cond->gain + (1 << 11), 12);
    int z = clamp(product, -128, 127);

    cond->saturated_y += y != sum;
    cond->saturated_z += z != product;

    out[lane] = z;
    sum_x += x;
    sum_error += zone->agc_target - (z < 0 ? -z : z);
  }

  // Loop steps of this word
  word_step_b = (int)shift_right(64 * sum_x, 3 + zone->blr_shift);
  word_step_g = (int)shift_right(256 * sum_error, zone->agc_shift);

  // Apply steps two and three words late
  if (cond->loops_on && zone->blr_en && cond->step_b_valid) {
    int sum = cond->baseline + cond->step_b;

    cond->baseline = clamp(sum, -8192, 8191);
    cond->clamped_baseline += cond->baseline != sum;
  }
  if (cond->loops_on && zone->agc_en && cond->step_g_valid[1]) {
    int sum = cond->gain + cond->step_g[1];

    cond->gain = clamp(sum, 0, 65535);
    cond->clamped_gain += cond->gain != sum;
  }

  // Age the step queues
  cond->step_b = word_step_b;
  cond->step_b_valid = 1;
  cond->step_g[1] = cond->step_g[0];
  cond->step_g_valid[1] = cond->step_g_valid[0];
  cond->step_g[0] = word_step_g;
  cond->step_g_valid[0] = 1;
}
