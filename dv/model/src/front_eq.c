// Equalizer model

#include <string.h>

#include "mk_model_front.h"

static int clamp(int value, int low, int high) {
  return value < low ? low : (value > high ? high : value);
}

static int64_t shift_right(int64_t value, int shift) {
  return value >= 0 ? value >> shift : -((-value + ((1ll << shift) - 1)) >> shift);
}

static int64_t clamp64(int64_t value, int64_t low, int64_t high) {
  return value < low ? low : (value > high ? high : value);
}

int64_t front_lms_round_shift(int64_t value, int shift) {
  if (shift <= 0) return value;
  return shift_right(value + (1ll << (shift - 1)), shift);
}

// Write a field of consecutive rows, bit 128 being bit 0 of the next row
static void set_field(front_row_t *rows, int low, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    uint32_t *word = &rows[bit / 128].word[(bit % 128) / 32];
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      *word |= mask;
    } else {
      *word &= ~mask;
    }
  }
}

// Read a 12-bit tap of rows 4 to 6, which may straddle two rows
static int tap_get(const front_row_t *rows, int low) {
  int value = 0;
  for (int i = 0; i < 12; i++) {
    int bit = low + i;
    value |= (int)((rows[bit / 128].word[(bit % 128) / 32] >> (bit % 32)) & 1) << i;
  }
  return value >= 2048 ? value - 4096 : value;
}

void front_lms_zone(front_lms_zone_t *zone, const front_row_t *row) {
  zone->mu_fir = (int)front_row_field(row, 0, 4);
  zone->mu_target = (int)front_row_field(row, 4, 4);
  zone->freeze_fir = (int)front_row_field(row, 8, 1);
  zone->freeze_target = (int)front_row_field(row, 9, 1);
  zone->g1_limit = (int)front_row_field(row, 10, 7);
  zone->g2_limit = (int)front_row_field(row, 17, 7);
}

// Values in use from the working values
static void values_in_use(front_eq_t *eq) {
  for (int reader = 0; reader < FRONT_READERS; reader++) {
    for (int tap = 0; tap < FRONT_TAPS; tap++) {
      eq->current.tap[reader][tap] = (int)shift_right(eq->work.h[reader][tap], 12);
    }
  }
  eq->current.g1 = (int)shift_right(eq->work.q[0], 10);
  eq->current.g2 = (int)shift_right(eq->work.q[1], 10);
}

void front_eq_zone(front_eq_zone_t *zone, const front_row_t rows[FRONT_EQ_ROWS]) {
  for (int reader = 0; reader < FRONT_READERS; reader++) {
    for (int tap = 0; tap < FRONT_TAPS; tap++) {
      zone->tap[reader][tap] = tap_get(rows, 12 * (FRONT_TAPS * reader + tap));
    }
  }
  zone->g1 = front_row_signed(&rows[FRONT_ROW_TARGET - FRONT_ROW_FIR], 0, 8);
  zone->g2 = front_row_signed(&rows[FRONT_ROW_TARGET - FRONT_ROW_FIR], 8, 8);
}

void front_eq_reset(front_eq_t *eq, int readers) {
  memset(eq, 0, sizeof(*eq));
  eq->readers = readers;
  eq->decision[0] = -1;
  eq->decision[1] = -1;
  eq->decision_known[0] = 1;
  eq->decision_known[1] = 1;
  eq->live_set = -1;
  eq->loaded_beat = -1;
  eq->values_known = 1;
}

// Keep the tap and target rows, because taps straddle row boundaries
void front_eq_row(front_eq_t *eq, int index, const front_row_t *row) {
  front_eq_row_from(eq, index, row, -1, 0);
}

void front_eq_row_from(front_eq_t *eq, int index, const front_row_t *row, int set, int work) {
  if (index >= FRONT_ROW_FIR && index <= FRONT_ROW_TARGET) {
    eq->rows[index - FRONT_ROW_FIR] = *row;
    eq->row_work[index - FRONT_ROW_FIR] = work;
    front_eq_zone(&eq->next, eq->rows);
  }
  if (index == FRONT_ROW_EQ_ADAPT) {
    eq->adapt_row = *row;
  }

  // Supersede the loaded gate's write-back
  if (index == FRONT_ROW_FIR && set >= 0 && set == eq->live_set) {
    eq->superseded = 1;
  }
}

// Load a gate at the FIR event that sees its start marker, or keep the live values
static void load_gate(front_eq_t *eq, const front_mark_t *mark, int start_beat) {
  int keep_taps = eq->live_set == mark->set && eq->row_work[0] && eq->row_work[1] &&
                  eq->row_work[2];
  int keep_target = eq->live_set == mark->set && eq->row_work[3];

  if (!keep_taps) {
    for (int reader = 0; reader < FRONT_READERS; reader++) {
      for (int tap = 0; tap < FRONT_TAPS; tap++) {
        eq->work.h[reader][tap] = eq->next.tap[reader][tap] * 4096;
      }
    }
  }
  if (!keep_target) {
    eq->work.q[0] = eq->next.g1 * 1024;
    eq->work.q[1] = eq->next.g2 * 1024;
  }
  if (!keep_taps && !keep_target) {
    eq->values_known = 1;
  }
  memcpy(eq->loaded_rows, eq->rows, sizeof(eq->loaded_rows));
  front_lms_zone(&eq->lms, &eq->adapt_row);
  eq->adapt_on = eq->adapt_enable;
  eq->live_set = mark->set;
  eq->superseded = 0;
  eq->gate_open = 1;
  eq->gate_one_beat = mark->stop;
  eq->cap_taken = 0;
  eq->gate_start = start_beat;
  eq->gate_set = mark->set;
  eq->gate_tag = mark->tag;
  eq->gate_record = mark->record;
  eq->loaded_beat = start_beat;
  eq->taps_known = 1;
  values_in_use(eq);
}

// Values in use with the gate's record and set
static void capture_values(const front_eq_t *eq, front_eq_cap_t *cap) {
  cap->known = eq->values_known;
  cap->record = eq->gate_record;
  cap->set = eq->gate_set;
  cap->tag = eq->gate_tag;
  for (int reader = 0; reader < FRONT_READERS; reader++) {
    for (int tap = 0; tap < FRONT_TAPS; tap++) {
      cap->tap[reader][tap] = eq->current.tap[reader][tap];
    }
  }
  cap->g1 = eq->current.g1;
  cap->g2 = eq->current.g2;
}

int front_eq_request(front_eq_t *eq, int record, front_eq_cap_t *cap) {
  if (!eq->gate_open || eq->gate_record != record || eq->cap_taken) return 0;
  memset(cap, 0, sizeof(*cap));
  capture_values(eq, cap);
  cap->valid = 1;
  eq->cap_taken = 1;
  return 1;
}

// Present the final values unless a request took them, and queue rows 4 to 7 for write-back
static void close_gate(front_eq_t *eq) {
  front_eq_cap_t *cap = &eq->cap;

  capture_values(eq, cap);
  cap->valid = !eq->cap_taken;
  cap->closed = 1;
  eq->cap_taken = 1;
  cap->writeback = eq->adapt_on && !eq->superseded;
  memcpy(cap->rows, eq->loaded_rows, sizeof(cap->rows));
  for (int reader = 0; reader < FRONT_READERS; reader++) {
    for (int tap = 0; tap < FRONT_TAPS; tap++) {
      set_field(cap->rows, 12 * (FRONT_TAPS * reader + tap), 12,
                (uint32_t)cap->tap[reader][tap] & 0xfff);
    }
  }
  set_field(&cap->rows[FRONT_ROW_TARGET - FRONT_ROW_FIR], 0, 8, (uint32_t)cap->g1 & 0xff);
  set_field(&cap->rows[FRONT_ROW_TARGET - FRONT_ROW_FIR], 8, 8, (uint32_t)cap->g2 & 0xff);
  eq->gate_open = 0;
  eq->gate_one_beat = 0;
}

// Apply one beat's gradients to the working values
static void update_values(front_eq_t *eq, const front_lms_grad_t *grad) {
  int fir_shift = 15 - eq->lms.mu_fir;
  int target_shift = 15 - eq->lms.mu_target;
  int limit[2] = {eq->lms.g1_limit, eq->lms.g2_limit};

  if (!grad->known) {
    eq->values_known = 0;
  }
  if (!eq->lms.freeze_fir) {
    for (int reader = 0; reader < FRONT_READERS; reader++) {
      for (int tap = 0; tap < FRONT_TAPS; tap++) {
        int64_t value = (int64_t)eq->work.h[reader][tap] -
                        front_lms_round_shift(grad->g[reader][tap], fir_shift);
        eq->work.h[reader][tap] = (int32_t)clamp64(value, -(1ll << 23), (1ll << 23) - 1);
      }
    }
  }
  if (!eq->lms.freeze_target) {
    for (int i = 0; i < 2; i++) {
      int64_t value = (int64_t)eq->work.q[i] + front_lms_round_shift(grad->t[i], target_shift);
      eq->work.q[i] = (int32_t)clamp64(value, -1024ll * limit[i], 1024ll * limit[i] + 1023);
    }
  }
  values_in_use(eq);
}

static void report(front_eq_t *eq, front_energy_t *energy, int *energy_count) {
  uint64_t value = eq->window_sum >> 15;

  energy[*energy_count].value = value > 65535 ? 65535 : (int)value;
  energy[*energy_count].known = eq->window_known;
  energy[*energy_count].tag = eq->window_tag;
  energy[*energy_count].record = eq->window_record;
  (*energy_count)++;
  eq->window_open = 0;
}

int front_eq_beat(front_eq_t *eq, const int x[FRONT_READERS][FRONT_LANES], int erase,
                  const front_mark_t *mark, front_eq_beat_t *out, front_energy_t *energy,
                  int *energy_count) {
  int samples[FRONT_READERS][3 * FRONT_LANES];
  const front_eq_zone_t *zone;

  // Shift the beat history
  memmove(eq->x[0], eq->x[1], sizeof(eq->x[0]) * 2);
  memcpy(eq->x[2], x, sizeof(eq->x[2]));
  for (int reader = eq->readers; reader < FRONT_READERS; reader++) {
    memset(eq->x[2][reader], 0, sizeof(eq->x[2][reader]));
  }
  eq->erase[0] = eq->erase[1];
  eq->erase[1] = eq->erase[2];
  eq->erase[2] = erase;
  eq->mark[0] = eq->mark[1];
  eq->mark[1] = eq->mark[2];
  eq->mark[2] = *mark;
  eq->beats++;
  eq->cap.valid = 0;
  eq->cap.closed = 0;

  // Load a gate that starts on the first beat after reset in the cycle after that beat
  if (eq->beats == 1 && mark->start) {
    load_gate(eq, mark, 0);
  }
  if (eq->beats < 2) {
    return 0;
  }
  int beat_number = eq->out_beats++;
  front_lms_grad_t *grad = &eq->grad[beat_number % FRONT_LMS_RING];

  grad->beat = beat_number;
  grad->known = 1;
  memset(grad->g, 0, sizeof(grad->g));
  memset(grad->t, 0, sizeof(grad->t));

  // Switch fields and energy windows at the markers
  out->mark = eq->mark[1];
  if (out->mark.stop && eq->window_open) {
    report(eq, energy, energy_count);
  }
  if (out->mark.start) {
    if (eq->window_open) {
      report(eq, energy, energy_count);
    }
    eq->window_open = 1;
    eq->window_beats = 0;
    eq->window_known = 1;
    eq->window_tag = out->mark.tag;
    eq->window_record = out->mark.record;
    eq->window_sum = 0;
  }
  zone = &eq->current;

  // Filter, slice and measure each lane
  for (int reader = 0; reader < FRONT_READERS; reader++) {
    for (int beat = 0; beat < 3; beat++) {
      memcpy(&samples[reader][beat * FRONT_LANES], eq->x[beat][reader], sizeof(eq->x[beat][reader]));
    }
    memcpy(out->x[reader], eq->x[1][reader], sizeof(out->x[reader]));
  }
  out->y_known = eq->taps_known;
  out->bits = 0;
  out->bits_known = 0;
  for (int lane = 0; lane < FRONT_LANES; lane++) {
    int64_t sum = 0;
    int y, decide_one = 0, decide_zero = 0, known, symbol;

    for (int reader = 0; reader < eq->readers; reader++) {
      for (int tap = 0; tap < FRONT_TAPS; tap++) {
        sum += (int64_t)zone->tap[reader][tap] * samples[reader][lane + 2 * FRONT_LANES - tap];
      }
    }
    y = clamp((int)shift_right(sum + 128, 8), -128, 127);
    out->y[lane] = y;

    // Decide under every history the unknown decisions allow
    for (int first = -1; first <= 1; first += 2) {
      for (int second = -1; second <= 1; second += 2) {
        if ((eq->decision_known[0] && first != eq->decision[0]) ||
            (eq->decision_known[1] && second != eq->decision[1])) {
          continue;
        }
        if (4 * y >= zone->g1 * first + zone->g2 * second) {
          decide_one = 1;
        } else {
          decide_zero = 1;
        }
      }
    }
    known = out->y_known && !(decide_one && decide_zero);
    symbol = decide_one ? 1 : -1;
    if (known && symbol > 0) {
      out->bits |= 1 << lane;
    }
    if (known) {
      out->bits_known |= 1 << lane;
    }

    // Sum the squared slicer error
    int error = 4 * y - 64 * symbol - zone->g1 * eq->decision[0] - zone->g2 * eq->decision[1];
    int error_known = known && eq->decision_known[0] && eq->decision_known[1];
    if (eq->window_open) {
      if (!error_known) {
        eq->window_known = 0;
      }
      eq->window_sum += (uint64_t)((int64_t)error * error);
    }

    // Accumulate the gradients
    if (!error_known) {
      grad->known = 0;
    }
    for (int reader = 0; reader < eq->readers; reader++) {
      for (int tap = 0; tap < FRONT_TAPS; tap++) {
        grad->g[reader][tap] += error * samples[reader][lane + 2 * FRONT_LANES - tap];
      }
    }
    grad->t[0] += error * eq->decision[0];
    grad->t[1] += error * eq->decision[1];

    eq->decision[1] = eq->decision[0];
    eq->decision_known[1] = eq->decision_known[0];
    eq->decision[0] = symbol;
    eq->decision_known[0] = known;
  }
  out->erase = eq->erase[1];

  // Report the window of a start beat that carries its own stop
  if (out->mark.start && out->mark.stop && eq->window_open) {
    report(eq, energy, energy_count);
  }

  // Close, update or load for the next beat
  const front_mark_t *next_mark = &eq->mark[2];
  if (eq->gate_open && (next_mark->start || next_mark->stop || eq->gate_one_beat)) {
    close_gate(eq);
  } else if (eq->gate_open && eq->adapt_on && beat_number - (FRONT_LMS_DELAY - 1) >= eq->gate_start) {
    update_values(eq, &eq->grad[(beat_number - (FRONT_LMS_DELAY - 1)) % FRONT_LMS_RING]);
  }
  if (next_mark->start) {
    load_gate(eq, next_mark, beat_number + 1);
  }

  // Close a full window
  if (eq->window_open && ++eq->window_beats == FRONT_ENERGY_BEATS) {
    report(eq, energy, energy_count);
  }
  return 1;
}
