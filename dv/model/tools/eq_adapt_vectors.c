// Equalizer adaptation vectors

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_chan.h"
#include "mk_model_front.h"
#include "mk_model_lms.h"

#define CYCLES_MAX 120000
#define GATES_MAX 16
#define ROW_LEAD 40
#define CHANNEL_TAPS 5
#define ENERGY_MAX 64

// i_adapt flips inside this gate, after its load, which must change nothing
#define FLIP_GATE 8
#define FLIP_BEAT 300

// The FIR event of a beat is taken as the cycle after the input beat that completes its
// window was presented, the window then sitting in the input registers. The equalizer
// specification does not tie the FIR event to the input cycle.
#define FIR_EVENT_LAG 1

// Named seeds
#define SEED_BITS 0xea0a1001u
#define SEED_NOISE 0xea0a2002u
#define SEED_GAPS 0xea0a3003u

// One gate of the run
typedef struct {
  const char *what;
  int set;
  int work;
  int adapt;
  int beats;
  int stop;       // 1: a stop marker closes it, 0: the next start does, 2: its start beat does
                  // and the other beats lie outside any gate
  int gap;        // idle cycles after its stop beat
  int centre;     // reader 0 centre tap, the others zero
  int g1;
  int g2;
  int mu_fir;
  int mu_target;
  int freeze_fir;
  int freeze_target;
  int g1_limit;
  int g2_limit;
} gate_t;

typedef struct {
  int valid;
  int x[FRONT_READERS][FRONT_LANES];
  front_mark_t mark;
  int row_valid;
  int row_set;
  int row_index;
  int row_work;
  front_row_t row;
  int adapt;
} cycle_t;

static cycle_t cycles[CYCLES_MAX];
static front_eq_beat_t out_beats[CYCLES_MAX];
static int out_cycles[CYCLES_MAX];

// Known channel, main cursor at index 2
static const double channel[CHANNEL_TAPS] = {0.08, 0.42, 1.0, 0.55, 0.18};

static const gate_t plan[] = {
    {"warm-up, no adaptation", 0, 0, 0, 200, 1, 80, 256, 0, 0, 0, 0, 0, 0, 64, 64},
    {"set 1 from the programmed copy", 1, 0, 1, 2500, 0, 0, 256, 0, 0, 10, 12, 0, 0, 64, 64},
    {"set 1 back to back, live values kept", 1, 1, 1, 1500, 0, 0, 200, 10, 0, 10, 12, 0, 0, 64, 64},
    {"set 1 back to back, restore", 1, 0, 1, 1500, 1, 120, 256, 0, 0, 9, 11, 0, 0, 64, 64},
    {"set 1 after write-back, live values kept", 1, 1, 1, 800, 1, 120, 300, 5, 5, 10, 12, 0, 0, 64, 64},
    {"set 2 frozen", 2, 0, 1, 600, 1, 120, 240, 12, -6, 10, 10, 1, 1, 64, 64},
    {"set 2 adaptation off, live values kept", 2, 1, 0, 600, 1, 120, 256, 0, 0, 10, 10, 0, 0, 64, 64},
    {"set 3 target limits", 3, 0, 1, 1200, 1, 120, 256, 20, -9, 8, 12, 0, 0, 4, 2},
    {"set 1 working copy, other set live, i_adapt dropped after the load", 1, 1, 1, 1000, 1, 120, 270, 8, 2, 11, 13, 0, 0, 64, 64},
    {"set 4 fast steps", 4, 0, 1, 1500, 1, 120, 180, -4, 3, 13, 14, 0, 0, 64, 64},
};

// Gates whose start beat carries their own stop, one of them closing while the rows of the gate
// that its start ends are still queued
static const gate_t one_beat_plan[] = {
    {"warm-up, no adaptation", 0, 0, 0, 200, 1, 80, 256, 0, 0, 0, 0, 0, 0, 64, 64},
    {"set 1 from the programmed copy, ended by the next start", 1, 0, 1, 400, 0, 0, 256, 0, 0, 10, 12, 0, 0, 64, 64},
    {"set 2 one beat while set 1 writes back", 2, 0, 1, 20, 2, 120, 240, 6, -3, 10, 12, 0, 0, 64, 64},
    {"set 2 one beat after a closed gate, live values kept", 2, 1, 1, 20, 2, 120, 200, 0, 0, 10, 12, 0, 0, 64, 64},
    {"set 3 after the one-beat gates", 3, 0, 1, 300, 1, 120, 256, 10, 2, 10, 12, 0, 0, 64, 64},
    {"set 3 one beat, adaptation off", 3, 1, 0, 20, 2, 120, 256, 0, 0, 10, 12, 0, 0, 64, 64},
    {"set 1 working copy after the one-beat gates", 1, 1, 1, 300, 1, 120, 256, 0, 0, 10, 12, 0, 0, 64, 64},
};

static void usage(void) {
  fprintf(stderr,
          "usage: eq_adapt_vectors OUT_DIR READERS SEED [LEAD_BEATS [one_beat]]\n"
          "  LEAD_BEATS beats without a gate come before the first gate (default 4)\n"
          "  one_beat runs the plan of gates whose start beat carries their stop\n");
  exit(2);
}

static void fail(const char *text) {
  fprintf(stderr, "eq_adapt_vectors: %s\n", text);
  exit(1);
}

// Set a field of consecutive rows, bit 128 being bit 0 of the next row
static void set_bits(front_row_t *rows, int low, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    if ((value >> i) & 1) rows[bit / 128].word[(bit % 128) / 32] |= 1u << (bit % 32);
  }
}

// Rows 4 to 8 of a gate; reserved bits carry a pattern so write-back must keep them
static void gate_rows(const gate_t *gate, int readers, front_row_t rows[5]) {
  memset(rows, 0, sizeof(front_row_t) * 5);
  for (int reader = 0; reader < FRONT_READERS; reader++) {
    for (int tap = 0; tap < FRONT_TAPS; tap++) {
      int low = 12 * (FRONT_TAPS * reader + tap);
      int value = (reader == 0 && tap == 8) ? gate->centre : 0;
      if (reader >= readers) value = 0x5a5 + tap;
      set_bits(rows, low, 12, (uint32_t)value & 0xfff);
    }
  }
  set_bits(&rows[3], 0, 8, (uint32_t)gate->g1 & 0xff);
  set_bits(&rows[3], 8, 8, (uint32_t)gate->g2 & 0xff);
  rows[3].word[1] = 0xc0ffee00u | (uint32_t)gate->set;
  rows[3].word[3] = 0x0badf00du;
  set_bits(&rows[4], 0, 4, (uint32_t)gate->mu_fir);
  set_bits(&rows[4], 4, 4, (uint32_t)gate->mu_target);
  set_bits(&rows[4], 8, 1, (uint32_t)gate->freeze_fir);
  set_bits(&rows[4], 9, 1, (uint32_t)gate->freeze_target);
  set_bits(&rows[4], 10, 7, (uint32_t)gate->g1_limit);
  set_bits(&rows[4], 17, 7, (uint32_t)gate->g2_limit);
}

static void print_row(FILE *file, const front_row_t *row) {
  fprintf(file, "%08x%08x%08x%08x", row->word[3], row->word[2], row->word[1], row->word[0]);
}

int main(int argc, char **argv) {
  if (argc < 4 || argc > 6) usage();
  int lead_beats = argc >= 5 ? atoi(argv[4]) : 4;
  if (argc == 6 && strcmp(argv[5], "one_beat") != 0) usage();

  // Pick the gate plan
  const gate_t *gates = argc == 6 ? one_beat_plan : plan;
  int gate_count = argc == 6 ? (int)(sizeof(one_beat_plan) / sizeof(one_beat_plan[0]))
                             : (int)(sizeof(plan) / sizeof(plan[0]));
  const char *dir = argv[1];
  int readers = atoi(argv[2]);
  uint64_t seed = strtoull(argv[3], NULL, 0);
  if (readers < 1 || readers > FRONT_READERS) usage();
  chan_rng_t bit_rng, noise_rng, gap_rng;
  chan_rng_seed(&bit_rng, SEED_BITS ^ seed);
  chan_rng_seed(&noise_rng, SEED_NOISE ^ seed);
  chan_rng_seed(&gap_rng, SEED_GAPS ^ seed);

  // Lay out beats: random input gaps, markers, broadcasts ROW_LEAD cycles ahead of a start
  int cycle = 60;
  int total_beats = 0;
  int bit_history[CHANNEL_TAPS] = {0};
  for (int g = 0; g < gate_count; g++) {
    const gate_t *gate = &gates[g];
    front_row_t rows[5];
    gate_rows(gate, readers, rows);
    for (int k = 0; k < 5; k++) {
      cycle_t *slot = &cycles[cycle - ROW_LEAD + k];
      if (slot->row_valid) fail("broadcasts overlap");
      slot->row_valid = 1;
      slot->row_set = gate->set;
      slot->row_index = FRONT_ROW_FIR + k;
      slot->row_work = k < 4 ? gate->work : 0;
      slot->row = rows[k];
    }
    for (int c = cycle - ROW_LEAD; c < CYCLES_MAX; c++) cycles[c].adapt = gate->adapt;

    int beats = gate->beats + (gate->stop == 1 ? 1 : 0);
    int first = g == 0 ? -lead_beats : 0;
    for (int b = first; b < beats; b++) {
      while (chan_rng_uniform(&gap_rng) < 0.2) cycle++;
      if (cycle + ROW_LEAD + 10 >= CYCLES_MAX) fail("run too long");
      cycle_t *slot = &cycles[cycle];
      slot->valid = 1;
      if (gates == plan && g == FLIP_GATE && b == FLIP_BEAT) {
        for (int c = cycle; c < CYCLES_MAX; c++) cycles[c].adapt = !gate->adapt;
      }
      if (b == 0) {
        slot->mark.start = 1;
        slot->mark.set = gate->set;
        slot->mark.tag = 0x6a00 + g;
        slot->mark.record = (g + 5) % 32;
      }
      if ((gate->stop == 1 && b == beats - 1) || (gate->stop == 2 && b == 0)) {
        slot->mark.stop = 1;
      }

      // Send bits through the channel with independent noise per reader
      for (int lane = 0; lane < FRONT_LANES; lane++) {
        memmove(&bit_history[1], &bit_history[0], sizeof(int) * (CHANNEL_TAPS - 1));
        bit_history[0] = chan_rng_bits(&bit_rng, 1) ? 1 : -1;
        double clean = 0.0;
        for (int i = 0; i < CHANNEL_TAPS; i++) clean += channel[i] * bit_history[i];
        for (int reader = 0; reader < readers; reader++) {
          double value = 16.0 * (clean + 0.12 * chan_rng_gauss(&noise_rng));
          int q = (int)floor(value + 0.5);
          slot->x[reader][lane] = q < -128 ? -128 : (q > 127 ? 127 : q);
        }
      }
      cycle++;
      total_beats++;
    }
    cycle += gate->gap;
  }
  int run_cycles = cycle + 200;

  // Run the model
  static front_eq_t eq;
  static lms_eq_double_t real_eq;
  front_eq_reset(&eq, readers);
  lms_eq_double_reset(&real_eq, readers);
  char name[512];
  snprintf(name, sizeof name, "%s/eq_adapt_expect.txt", dir);
  FILE *expect = fopen(name, "w");
  if (expect == NULL) fail("cannot write the expected file");
  fprintf(expect, "# generated by eq_adapt_vectors %s %d %s %d\n", dir, readers, argv[3], lead_beats);
  int out_count = 0;
  int caps = 0;
  int writebacks = 0;
  front_energy_t energy[ENERGY_MAX];
  int energy_count = 0;
  for (int c = 0; c < run_cycles; c++) {
    if (cycles[c].row_valid) {
      front_eq_row_from(&eq, cycles[c].row_index, &cycles[c].row, cycles[c].row_set,
                        cycles[c].row_work);
    }
    if (!cycles[c].valid) continue;
    eq.adapt_enable = cycles[c].adapt;
    if (energy_count + 2 > ENERGY_MAX) fail("too many energy reports");

    // Run the double-precision path on the same samples and loads
    lms_eq_load_t load;
    double real_x[FRONT_READERS][FRONT_LANES];
    double real_y[FRONT_LANES];
    int real_bits;
    load.zone = eq.next;
    front_lms_zone(&load.lms, &eq.adapt_row);
    load.keep_taps = eq.live_set == cycles[c].mark.set && eq.row_work[0] && eq.row_work[1] &&
                     eq.row_work[2];
    load.keep_target = eq.live_set == cycles[c].mark.set && eq.row_work[3];
    load.adapt = cycles[c].adapt;
    for (int reader = 0; reader < FRONT_READERS; reader++) {
      for (int lane = 0; lane < FRONT_LANES; lane++) real_x[reader][lane] = cycles[c].x[reader][lane];
    }
    lms_eq_double_beat(&real_eq, real_x, &cycles[c].mark, &load, real_y, &real_bits);
    if (front_eq_beat(&eq, cycles[c].x, 0, &cycles[c].mark, &out_beats[out_count], energy,
                      &energy_count)) {
      out_cycles[out_count++] = c + FRONT_EQ_LATENCY;
    }

    // Log captures with their write-back rows
    if (eq.cap.valid) {
      const front_eq_cap_t *cap = &eq.cap;
      fprintf(expect, "cap %d %d %d %d %d %d", c + FIR_EVENT_LAG + 1, cap->record, cap->set, cap->g1, cap->g2,
              cap->known);
      for (int reader = 0; reader < readers; reader++) {
        for (int tap = 0; tap < FRONT_TAPS; tap++) fprintf(expect, " %d", cap->tap[reader][tap]);
      }
      fprintf(expect, "\n");
      printf("eq_adapt_vectors: gate record %d set %d closed at cycle %d, g1 %d g2 %d centre %d%s\n",
             cap->record, cap->set, c + FIR_EVENT_LAG + 1, cap->g1, cap->g2, cap->tap[0][8],
             cap->writeback ? ", written back" : "");
      printf("eq_adapt_vectors:   double precision g1 %.2f g2 %.2f centre %.2f\n", real_eq.closed_g[0],
             real_eq.closed_g[1], real_eq.closed_h[0][8]);
      if (!cap->known) fail("a capture depends on state before the first gate");
      caps++;
      if (cap->writeback) {
        for (int k = 0; k < FRONT_EQ_ROWS; k++) {
          fprintf(expect, "wb %d %d ", cap->set, FRONT_ROW_FIR + k);
          print_row(expect, &cap->rows[k]);
          fprintf(expect, "\n");
          writebacks++;
        }
      }
    }
  }
  for (int e = 0; e < energy_count; e++) {
    fprintf(expect, "energy %d %d %d %d\n", energy[e].value, energy[e].tag, energy[e].record,
            energy[e].known);
  }

  // Output beats: cycle, y lanes, bits and the known masks
  for (int b = 0; b < out_count; b++) {
    const front_eq_beat_t *beat = &out_beats[b];
    fprintf(expect, "y %d %d %02x %02x", out_cycles[b], beat->y_known, beat->bits,
            beat->bits_known);
    for (int lane = 0; lane < FRONT_LANES; lane++) fprintf(expect, " %d", beat->y[lane]);
    fprintf(expect, "\n");
  }
  fprintf(expect, "end\n");
  fclose(expect);

  // Stimulus, one line per cycle
  snprintf(name, sizeof name, "%s/eq_adapt_stim.txt", dir);
  FILE *stim = fopen(name, "w");
  if (stim == NULL) fail("cannot write the stimulus file");
  fprintf(stim, "# generated by eq_adapt_vectors %s %d %s %d\n", dir, readers, argv[3], lead_beats);
  fprintf(stim, "# valid x(reader 1 lane 7 .. reader 0 lane 0) start stop set tag record "
                "row_valid row_set row_index row_work row adapt\n");
  for (int c = 0; c < run_cycles; c++) {
    const cycle_t *slot = &cycles[c];
    fprintf(stim, "%d ", slot->valid);
    for (int reader = FRONT_READERS - 1; reader >= 0; reader--) {
      for (int lane = FRONT_LANES - 1; lane >= 0; lane--) {
        fprintf(stim, "%02x", (unsigned)(slot->x[reader][lane] & 0xff));
      }
    }
    fprintf(stim, " %d %d %d %x %d %d %d %d %d ", slot->mark.start, slot->mark.stop,
            slot->mark.set, slot->mark.tag, slot->mark.record, slot->row_valid, slot->row_set,
            slot->row_index, slot->row_work);
    print_row(stim, &slot->row);
    fprintf(stim, " %d\n", slot->adapt);
  }
  fclose(stim);
  printf("eq_adapt_vectors: %d reader(s), %d gates, %d input beats, %d cycles, %d captures, "
         "%d write-back rows, %d energy reports\n",
         readers, gate_count, total_beats, run_cycles, caps, writebacks, energy_count);
  return 0;
}
