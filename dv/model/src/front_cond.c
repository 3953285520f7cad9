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
  zone->ta_threshold = (int)front_row_field(row, 40, 8);
  zone->drop_threshold = (int)front_row_field(row, 48, 8);
  zone->ta_en = (int)front_row_field(row, 56, 1);
  zone->drop_en = (int)front_row_field(row, 57, 1);
  zone->ta_count = (int)front_row_field(row, 58, 2);
  zone->drop_count = (int)front_row_field(row, 60, 2);
  zone->erase_pre = (int)front_row_field(row, 62, 2);
  zone->erase_post = (int)front_row_field(row, 64, 8);
}

void front_cond_reset(front_cond_t *cond) {
  memset(cond, 0, sizeof(*cond));
  cond->baseline = 0;
  cond->gain = 4096;
  for (int k = 0; k < 3; k++) cond->gain_history[k] = 4096;
  cond->loops_on = 0;
}

void front_cond_row(front_cond_t *cond, int index, const front_row_t *row) {
  if (index == FRONT_ROW_COND) {
    front_cond_zone(&cond->next, row);
  }
}

// Advance one detector by the hit of this word and give the flag of the word three back
static int detector_step(front_detector_t *detector, int hit, int count, int pre, int post) {
  int needed = count + 1;
  int lead = pre + needed - 1 < FRONT_LEAD_MAX ? pre + needed - 1 : FRONT_LEAD_MAX;
  int flag = 0;

  // Shift the histories, newest first
  memmove(&detector->window[1], &detector->window[0], sizeof(int) * FRONT_LEAD_MAX);
  memmove(&detector->trail[1], &detector->trail[0], sizeof(int) * (FRONT_LEAD_MAX + 1));

  // Run length, window end and trailing count of this word
  detector->run = hit ? (detector->run + 1 < 4 ? detector->run + 1 : 4) : 0;
  detector->window[0] = detector->run >= needed;
  detector->trail[0] = detector->window[0] ? post : (detector->trail[1] > 0 ? detector->trail[1] - 1 : 0);

  // Flag of word n - 3: its own window end, the next ones up to the lead, or a trailing count
  for (int k = 0; k <= lead; k++) flag |= detector->window[FRONT_LEAD_MAX - k];
  flag |= detector->trail[FRONT_LEAD_MAX + 1] > 0;
  return flag;
}

void front_cond_word(front_cond_t *cond, const int adc[FRONT_LANES], const front_mark_t *mark,
                     int out[FRONT_LANES], int *erase, int *erase_valid) {
  const front_cond_zone_t *zone;
  int64_t sum_x = 0;
  int64_t sum_abs = 0;
  int64_t sum_error = 0;
  int x[FRONT_LANES];
  int hit[2];
  int trailing_before;
  int flag;

  // Restart both loops at the gate's first word, or step them from earlier words
  if (mark->start) {
    cond->current = cond->next;
    cond->baseline = 0;
    cond->gain = 64 * cond->current.agc_gain0;
    cond->loops_on = 1;
    memset(cond->step_b_valid, 0, sizeof(cond->step_b_valid));
    memset(cond->step_g_valid, 0, sizeof(cond->step_g_valid));
  } else if (cond->loops_on) {
    if (cond->current.blr_en && cond->step_b_valid[1]) {
      int sum = cond->baseline + cond->step_b[1];
      cond->baseline = clamp(sum, -8192, 8191);
      cond->clamped_baseline += cond->baseline != sum;
    }
  }
  zone = &cond->current;

  // Baseline removal and the word's detector values
  for (int lane = 0; lane < FRONT_LANES; lane++) {
    x[lane] = 4 * adc[lane] - (int)shift_right(cond->baseline + 32, 6);
    sum_x += x[lane];
    sum_abs += x[lane] < 0 ? -x[lane] : x[lane];
  }
  hit[0] = zone->ta_en && (sum_x < 0 ? -sum_x : sum_x) > 8 * (int64_t)zone->ta_threshold;
  hit[1] = zone->drop_en &&
           sum_abs * cond->gain_history[2] < 128 * (int64_t)zone->agc_target * zone->drop_threshold;
  trailing_before = cond->detector[0].trail[0] > 0 || cond->detector[1].trail[0] > 0;
  flag = detector_step(&cond->detector[0], hit[0], zone->ta_count, zone->erase_pre, zone->erase_post);
  flag |= detector_step(&cond->detector[1], hit[1], zone->drop_count, zone->erase_pre, zone->erase_post);
  cond->words++;
  *erase = flag;
  *erase_valid = cond->words > FRONT_LEAD_MAX;

  // Gain of this word: the step of word n - 3 unless that word was flagged
  if (!mark->start && cond->loops_on && zone->agc_en && cond->step_g_valid[2] && !flag) {
    int sum = cond->gain + cond->step_g[2];
    cond->gain = clamp(sum, 0, 65535);
    cond->clamped_gain += cond->gain != sum;
  }

  // Condition each lane
  for (int lane = 0; lane < FRONT_LANES; lane++) {
    int64_t square = (int64_t)x[lane] * x[lane];
    int sum = x[lane] + (int)shift_right((int64_t)zone->asym * square + (1 << 13), 14);
    int y = clamp(sum, -512, 511);
    int product = (int)shift_right((int64_t)y * cond->gain + (1 << 11), 12);
    int z = clamp(product, -128, 127);

    cond->saturated_y += y != sum;
    cond->saturated_z += z != product;
    out[lane] = z;
    sum_error += zone->agc_target - (z < 0 ? -z : z);
  }

  // Keep the steps of this word, the baseline step dropped while an event is seen
  memmove(&cond->step_b[1], &cond->step_b[0], sizeof(int));
  memmove(&cond->step_b_valid[1], &cond->step_b_valid[0], sizeof(int));
  cond->step_b[0] = (int)shift_right(64 * sum_x, 3 + zone->blr_shift);
  cond->step_b_valid[0] = !(hit[0] || hit[1] || trailing_before);
  memmove(&cond->step_g[1], &cond->step_g[0], sizeof(int) * 2);
  memmove(&cond->step_g_valid[1], &cond->step_g_valid[0], sizeof(int) * 2);
  cond->step_g[0] = (int)shift_right(256 * sum_error, zone->agc_shift);
  cond->step_g_valid[0] = 1;

  // Gains of the last three words for the drop-out test
  cond->gain_history[2] = cond->gain_history[1];
  cond->gain_history[1] = cond->gain_history[0];
  cond->gain_history[0] = cond->gain;
}
