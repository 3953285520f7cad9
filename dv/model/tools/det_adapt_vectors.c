// Detector adaptation vectors

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_chan.h"
#include "mk_model_dadapt.h"

#define CYCLES_MAX 60000
#define DET_LATENCY 129
#define ROW_LEAD 40
#define MARK_LEAD 24
#define GAP_MIN 260

// The capture leaves three cycles after the stop beat leaves the detector
#define CAP_DELAY 3

// i_adapt flips inside this sector, after its load, which must change nothing
#define FLIP_SECTOR 5
#define FLIP_BEAT 300

// Named seeds
#define SEED_BITS 0xda0a1001u
#define SEED_NOISE 0xda0a2002u
#define SEED_GAPS 0xda0a3003u
#define SEED_FIELDS 0xda0a4004u

// One sector of the run
typedef struct {
  const char *what;
  int set;
  int work;
  int adapt;
  int beats;
  int back_to_back;  // the next sector starts on the beat after its stop beat
  int pred;          // loaded P1 of every condition, P2 = -pred / 2, P3 = 0
  int bias;          // loaded BIAS of every condition
  int mu_pred;
  int mu_bias;
  int freeze_pred;
  int freeze_bias;
  int erasures;      // erased bursts in the sector
  int restart;       // beat of a second start beat inside the sector, 0 for none
} sector_t;

static const sector_t plan[] = {
    {"set 1 flat predictors from the programmed copy", 1, 0, 1, 1400, 1, 0, 0, 13, 12, 0, 0, 0, 0},
    {"set 1 back to back, live values kept", 1, 1, 1, 900, 0, 9, 2, 13, 12, 0, 0, 0, 0},
    {"set 1 restore", 1, 0, 1, 700, 0, 12, -3, 12, 11, 0, 0, 0, 0},
    {"set 2 frozen", 2, 0, 1, 500, 0, 20, 5, 13, 12, 1, 1, 0, 0},
    {"set 2 adaptation off, live values kept", 2, 1, 0, 500, 0, 0, 0, 13, 12, 0, 0, 0, 0},
    {"set 1 working copy, other set live, i_adapt dropped after the load", 1, 1, 1, 700, 0, -7, 1, 14, 13, 0, 0, 0, 0},
    {"set 3 erasures, fast steps", 3, 0, 1, 900, 1, 0, 0, 14, 14, 0, 0, 6, 0},
    {"set 3 back to back, live values kept", 3, 1, 1, 300, 0, 0, 0, 14, 14, 0, 0, 0, 0},
    {"set 3 restarted by a better sync match", 3, 1, 1, 700, 0, 6, 1, 13, 12, 0, 0, 0, 240},
};
#define SECTORS ((int)(sizeof(plan) / sizeof(plan[0])))

typedef struct {
  int line;
  int start;
  int stop;
  int record;
  int y[DADAPT_LANES];
  int erase;
  int llr[DADAPT_LANES];
  int row;
  int row_set;
  int row_index;
  int row_work;
  uint32_t row_data[4];
  int mark;
  int mark_sector;
  int adapt;
} cycle_t;

static cycle_t cycles[CYCLES_MAX];
static dadapt_rows_t sector_rows[SECTORS];
static uint32_t sector_target[SECTORS][4];
static uint32_t sector_ctrl[SECTORS][4];

static void fail(const char *text) {
  fprintf(stderr, "det_adapt_vectors: %s\n", text);
  exit(1);
}

static void print_words(FILE *file, const uint32_t *words, int count) {
  for (int i = count - 1; i >= 0; i--) fprintf(file, "%08x", words[i]);
}

int main(int argc, char **argv) {
  if (argc != 3 && !(argc == 4 && !strcmp(argv[3], "weights"))) {
    fprintf(stderr, "usage: det_adapt_vectors OUT_DIR SEED [weights]\n");
    return 2;
  }

  // With weights, every sector adapts its weights and offsets too, at two steps in turn
  int weights = argc == 4;
  const char *dir = argv[1];
  uint64_t seed = strtoull(argv[2], NULL, 0);
  chan_rng_t bit_rng, noise_rng, gap_rng, field_rng;
  chan_rng_seed(&bit_rng, SEED_BITS ^ seed);
  chan_rng_seed(&noise_rng, SEED_NOISE ^ seed);
  chan_rng_seed(&gap_rng, SEED_GAPS ^ seed);
  chan_rng_seed(&field_rng, SEED_FIELDS ^ seed);

  // Draw weights and offsets per set. They are not adapted, so both copies of a set hold the
  // same ones; which ones a sector that keeps live values captures is left open otherwise.
  int weight[16][DADAPT_CONDS];
  int offset[16][DADAPT_CONDS];
  for (int set = 0; set < 16; set++) {
    for (int c = 0; c < DADAPT_CONDS; c++) {
      weight[set][c] = 40 + (int)chan_rng_bits(&field_rng, 7);
      offset[set][c] = (int)chan_rng_bits(&field_rng, 5);
    }
  }

  // Build each sector's rows from its loaded taps and bias
  for (int s = 0; s < SECTORS; s++) {
    const sector_t *sector = &plan[s];
    memset(&sector_rows[s], 0, sizeof(sector_rows[s]));
    for (int c = 0; c < DADAPT_CONDS; c++) {
      dadapt_cond_t cond;
      cond.p[0] = sector->pred;
      cond.p[1] = -sector->pred / 2;
      cond.p[2] = 0;
      cond.bias = sector->bias;
      cond.weight = weight[sector->set][c];
      cond.offset = offset[sector->set][c];
      dadapt_cond_set(&sector_rows[s], c, &cond);
    }
    memset(sector_target[s], 0, sizeof(sector_target[s]));
    sector_target[s][0] = 32u | (0u << 8) | 0xa5000000u;
    sector_target[s][2] = 0x12345678u;
    memset(sector_ctrl[s], 0, sizeof(sector_ctrl[s]));
    sector_ctrl[s][0] = (uint32_t)sector->mu_pred | (uint32_t)sector->mu_bias << 4 |
                        (uint32_t)sector->freeze_pred << 8 | (uint32_t)sector->freeze_bias << 9 |
                        0x5a000u;
    if (weights) {
      sector_ctrl[s][0] = (sector_ctrl[s][0] & ~0x7c00u) | (uint32_t)(s % 2 ? 14 : 15) << 10 | 1u << 14;
    }
  }

  // Lay out the line beats with gaps, broadcasts and gate marks
  int cycle = 80;
  int last_bits[2] = {0, 0};
  double colour = 0.0;
  for (int s = 0; s < SECTORS; s++) {
    const sector_t *sector = &plan[s];

    // Broadcast rows 7, 12 to 21 and 23, then the gate mark
    int rows_at = cycle - MARK_LEAD - ROW_LEAD;
    for (int k = 0; k < 12; k++) {
      cycle_t *slot = &cycles[rows_at + k];
      if (slot->row) fail("broadcasts overlap");
      slot->row = 1;
      slot->row_set = sector->set;
      if (k == 0) {
        slot->row_index = DADAPT_ROW_TARGET;
        memcpy(slot->row_data, sector_target[s], sizeof(slot->row_data));
      } else if (k <= DADAPT_ROWS) {
        slot->row_index = DADAPT_ROW_FIRST + k - 1;
        slot->row_work = sector->work;
        memcpy(slot->row_data, &sector_rows[s].word[4 * (k - 1)], sizeof(slot->row_data));
      } else {
        slot->row_index = DADAPT_ROW_CTRL;
        memcpy(slot->row_data, sector_ctrl[s], sizeof(slot->row_data));
      }
    }
    for (int c = rows_at; c < CYCLES_MAX; c++) cycles[c].adapt = sector->adapt;
    cycles[cycle - MARK_LEAD].mark = 1;
    cycles[cycle - MARK_LEAD].mark_sector = s;

    // Place erased bursts
    int burst_at[8];
    for (int e = 0; e < sector->erasures; e++) {
      burst_at[e] = 4 + (int)(chan_rng_uniform(&field_rng) * (sector->beats - 10));
    }

    // Send the sector's beats: target [1, 0.5, 0], condition biases, coloured noise
    for (int b = 0; b <= sector->beats; b++) {
      while (chan_rng_uniform(&gap_rng) < 0.15) cycle++;
      if (cycle + DET_LATENCY + 400 >= CYCLES_MAX) fail("run too long");
      cycle_t *slot = &cycles[cycle];
      slot->line = 1;
      if (s == FLIP_SECTOR && b == FLIP_BEAT) {
        for (int c = cycle; c < CYCLES_MAX; c++) cycles[c].adapt = !sector->adapt;
      }
      slot->start = b == 0 || (sector->restart > 0 && b == sector->restart);
      slot->stop = b == sector->beats;
      slot->record = (s + 3) % 32;
      for (int lane = 0; lane < DADAPT_LANES; lane++) {
        int bit = (int)chan_rng_bits(&bit_rng, 1);
        int condition = 4 * last_bits[1] + 2 * last_bits[0] + bit;
        double signal = (2 * bit - 1) + 0.5 * (2 * last_bits[0] - 1);
        colour = 0.5 * colour + 0.12 * chan_rng_gauss(&noise_rng);
        double value = 16.0 * (signal + colour + 0.06 * (condition - 3.5));
        int q = (int)floor(value + 0.5);
        slot->y[lane] = q < -128 ? -128 : (q > 127 ? 127 : q);

        // Decide, with a few wrong decisions
        int decided = chan_rng_uniform(&noise_rng) < 0.01 ? 1 - bit : bit;
        int magnitude = 1 + (int)chan_rng_bits(&noise_rng, 5) % 31;
        slot->llr[lane] = decided ? -magnitude : magnitude;
        last_bits[1] = last_bits[0];
        last_bits[0] = bit;
      }
      for (int e = 0; e < sector->erasures; e++) {
        if (b >= burst_at[e] && b < burst_at[e] + 2) slot->erase |= 0xff;
        if (b == burst_at[e] + 2) slot->erase |= 0x0f;
      }
      cycle++;
    }

    // Leave a gap with a few beats outside any sector
    if (!sector->back_to_back) {
      int gap_end = cycle + GAP_MIN + MARK_LEAD + ROW_LEAD;
      for (int c = cycle + 3; c < cycle + 9; c++) {
        cycles[c].line = 1;
        for (int lane = 0; lane < DADAPT_LANES; lane++) {
          cycles[c].y[lane] = (int)chan_rng_bits(&noise_rng, 5) - 16;
          cycles[c].llr[lane] = (int)chan_rng_bits(&noise_rng, 5) - 16;
        }
      }
      cycle = gap_end;
    }
  }
  int run_cycles = cycle + DET_LATENCY + 300;

  // Run the model on the detector output beats
  static dadapt_t st;
  static dadapt_real_t real_st;
  dadapt_reset(&st);
  dadapt_real_reset(&real_st);
  char name[512];
  snprintf(name, sizeof name, "%s/det_adapt_expect.txt", dir);
  FILE *expect = fopen(name, "w");
  if (expect == NULL) fail("cannot write the expected file");
  fprintf(expect, "# generated by det_adapt_vectors %s %s%s\n", dir, argv[2], weights ? " weights" : "");
  int caps = 0;
  int writebacks = 0;
  for (int c = 0; c < run_cycles; c++) {
    const cycle_t *slot = &cycles[c];
    if (slot->row) {
      dadapt_row(&st, slot->row_index, slot->row_data, slot->row_set, slot->row_work);
      dadapt_real_row(&real_st, slot->row_index, slot->row_data, slot->row_set, slot->row_work);
    }
    if (slot->mark) {
      int s = slot->mark_sector;
      dadapt_mark(&st, plan[s].set, &sector_rows[s], sector_target[s]);
      dadapt_real_mark(&real_st, plan[s].set, &sector_rows[s], sector_target[s]);
    }
    if (c < DET_LATENCY || !cycles[c - DET_LATENCY].line) continue;

    // The detector output of the beat presented DET_LATENCY cycles earlier
    const cycle_t *in = &cycles[c - DET_LATENCY];
    dadapt_beat_t beat;
    beat.start = in->start;
    beat.stop = in->stop;
    beat.record = in->record;
    beat.erase = in->erase;
    memcpy(beat.llr, in->llr, sizeof(beat.llr));
    memcpy(beat.y, in->y, sizeof(beat.y));
    dadapt_beat(&st, &beat, slot->adapt);
    dadapt_real_beat(&real_st, &beat, slot->adapt);
    if (st.cap.valid) {
      fprintf(expect, "cap %d %d ", c + CAP_DELAY, st.cap.record);
      print_words(expect, st.cap.rows.word, DADAPT_WORDS);
      fprintf(expect, "\n");
      dadapt_cond_t cond;
      dadapt_cond_get(&st.cap.rows, 5, &cond);
      printf("det_adapt_vectors: sector record %d set %d closed at cycle %d, condition 5 "
             "P %d %d %d bias %d%s\n",
             st.cap.record, st.cap.set, c + CAP_DELAY, cond.p[0], cond.p[1], cond.p[2], cond.bias,
             st.cap.writeback ? ", written back" : "");
      printf("det_adapt_vectors:   weight %d offset %d\n", cond.weight, cond.offset);
      printf("det_adapt_vectors:   double precision condition 5 P %.2f %.2f %.2f bias %.2f weight %.1f "
             "offset %.2f\n",
             real_st.closed_a[5][0], real_st.closed_a[5][1], real_st.closed_a[5][2],
             real_st.closed_b[5], real_st.closed_weight[5], real_st.closed_offset[5]);
      caps++;
      if (st.cap.writeback) {
        for (int r = 0; r < DADAPT_ROWS; r++) {
          fprintf(expect, "wb %d %d ", st.cap.set, DADAPT_ROW_FIRST + r);
          print_words(expect, &st.cap.rows.word[4 * r], 4);
          fprintf(expect, "\n");
          writebacks++;
        }
      }
    }
  }
  fprintf(expect, "end\n");
  fclose(expect);

  // Write the stimulus as events
  snprintf(name, sizeof name, "%s/det_adapt_stim.txt", dir);
  FILE *stim = fopen(name, "w");
  if (stim == NULL) fail("cannot write the stimulus file");
  fprintf(stim, "# generated by det_adapt_vectors %s %s%s\n", dir, argv[2], weights ? " weights" : "");
  fprintf(stim, "# z CYCLE SET INDEX WORK DATA | m CYCLE ROWS(12..21, row 21 first) TARGET | "
                "a CYCLE ADAPT | l CYCLE START Y(lane 7 first) ERASE | "
                "d CYCLE START STOP RECORD LLR(lane 7 first)\n");
  fprintf(stim, "cycles %d\n", run_cycles);
  int adapt_level = -1;
  for (int c = 0; c < run_cycles; c++) {
    const cycle_t *slot = &cycles[c];
    if (slot->adapt != adapt_level) {
      fprintf(stim, "a %d %d\n", c, slot->adapt);
      adapt_level = slot->adapt;
    }
    if (slot->row) {
      fprintf(stim, "z %d %d %d %d ", c, slot->row_set, slot->row_index, slot->row_work);
      print_words(stim, slot->row_data, 4);
      fprintf(stim, "\n");
    }
    if (slot->mark) {
      fprintf(stim, "m %d ", c);
      print_words(stim, sector_rows[slot->mark_sector].word, DADAPT_WORDS);
      fprintf(stim, " ");
      print_words(stim, sector_target[slot->mark_sector], 4);
      fprintf(stim, "\n");
    }
    if (slot->line) {
      fprintf(stim, "l %d %d ", c, slot->start);
      for (int lane = DADAPT_LANES - 1; lane >= 0; lane--) fprintf(stim, "%02x", slot->y[lane] & 0xff);
      fprintf(stim, " %02x\n", slot->erase);
    }
    if (c >= DET_LATENCY && cycles[c - DET_LATENCY].line) {
      const cycle_t *in = &cycles[c - DET_LATENCY];
      uint64_t packed = 0;
      for (int lane = 0; lane < DADAPT_LANES; lane++) {
        packed |= (uint64_t)(in->llr[lane] & 0x3f) << (6 * lane);
      }
      fprintf(stim, "d %d %d %d %d %012llx\n", c, in->start, in->stop, in->record,
              (unsigned long long)packed);
    }
  }
  fclose(stim);
  printf("det_adapt_vectors: %d sectors, %d cycles, %d captures, %d write-back rows\n", SECTORS,
         run_cycles, caps, writebacks);
  return 0;
}
