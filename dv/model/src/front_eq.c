// Equalizer model

#include <string.h>

#include "mk_model_front.h"

static int clamp(int value, int low, int high) {
  return value < low ? low : (value > high ? high : value);
}

static int64_t shift_right(int64_t value, int shift) {
  return value >= 0 ? value >> shift : -((-value + ((1ll << shift) - 1)) >> shift);
}

void front_eq_zone(front_eq_zone_t *zone, const front_row_t rows[FRONT_EQ_ROWS]) {
  for (int reader = 0; reader < FRONT_READERS; reader++) {
    for (int tap = 0; tap < FRONT_TAPS; tap++) {
      int low = 12 * (FRONT_TAPS * reader + tap);

      zone->tap[reader][tap] = front_row_signed(&rows[low / 128], low % 128, 12);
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
}

// Keep the tap and target rows, because taps straddle row boundaries
void front_eq_row(front_eq_t *eq, int index, const front_row_t *row) {
  if (index >= FRONT_ROW_FIR && index <= FRONT_ROW_TARGET) {
    eq->rows[index - FRONT_ROW_FIR] = *row;
    front_eq_zone(&eq->next, eq->rows);
  }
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
  if (eq->beats < 2) {
    return 0;
  }

  // Switch fields and energy windows at the markers
  out->mark = eq->mark[1];
  if (out->mark.stop && eq->window_open) {
    report(eq, energy, energy_count);
  }
  if (out->mark.start) {
    if (eq->window_open) {
      report(eq, energy, energy_count);
    }
    eq->current = eq->next;
    eq->taps_known = 1;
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
  out->y_known = eq->taps_known && eq->beats >= 3;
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
    if (eq->window_open) {
      int error = 4 * y - 64 * symbol - zone->g1 * eq->decision[0] - zone->g2 * eq->decision[1];

      if (!known || !eq->decision_known[0] || !eq->decision_known[1]) {
        eq->window_known = 0;
      }
      eq->window_sum += (uint64_t)((int64_t)error * error);
    }

    eq->decision[1] = eq->decision[0];
    eq->decision_known[1] = eq->decision_known[0];
    eq->decision[0] = symbol;
    eq->decision_known[0] = known;
  }
  out->erase = eq->erase[1];

  // Close a full window
  if (eq->window_open && ++eq->window_beats == FRONT_ENERGY_BEATS) {
    report(eq, energy, energy_count);
  }
  return 1;
}
