// Front-end test vectors

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_chan.h"
#include "mk_model_front.h"
#include "mk_model_w.h"

#define CYCLES_MAX 200000
#define BITS_MAX (CYCLES_MAX * FRONT_LANES)
#define GATES_MAX 32
#define ROW_LEAD 40
#define RESET_CYCLES 6

// Named seeds
#define SEED_CHAIN_BITS 0xfa0e1001u
#define SEED_CHAIN_NOISE 0xfa0e2002u
#define SEED_CHAIN_PAYLOAD 0xfa0e3003u
#define SEED_COND_SIGNAL 0xc0d04004u

// One zone of the chain test
typedef struct {
  int set;
  int lead;
  int amplitude;
  double sigma;
  front_row_t rows[FRONT_ROWS];
  front_eq_zone_t eq;
  front_frame_zone_t frame;
} zone_t;

enum { EXPECT_DONE, EXPECT_NOSYNC, EXPECT_TRUNC, EXPECT_RESET };

// One gate of the chain test
typedef struct {
  const char *name;
  int zone;
  int tag;
  int mb;
  int false_end;
  int sm1_flips;
  int pre_flip_every;
  int no_marks;
  int beats;
  int trunc_beat;
  int overdrive;
  int gaps;
  int gap_after;
  int expect;
  int expect_mark;
  int expect_replaced;
  int expect_false;
  int expect_rival;
  int expect_shift;
  int expect_tie;
  int expect_at_qualification;
  int reset;
  int after_reset;
  int start_beat;
  int stop_beat;
  int nominal_end;
} gate_t;

// One cycle of the chain stimulus
typedef struct {
  int reset;
  int row_valid;
  int row_set;
  int row_index;
  front_row_t row;
  int valid;
  int x[FRONT_READERS][FRONT_LANES];
  int erase;
  front_mark_t mark;
  int mb;
} cycle_t;

static cycle_t cycles[CYCLES_MAX];
static uint8_t bits[BITS_MAX];
static int beat_zone[CYCLES_MAX];
static int beat_drive[CYCLES_MAX];
static int beat_cycle[CYCLES_MAX];
static uint8_t sector[48000];
static uint8_t user[4096];
static chan_rng_t rng;
static chan_rng_t payload_rng;
static int readers = 1;

static void fail(const char *text) {
  fprintf(stderr, "front_vectors: %s\n", text);
  exit(1);
}

static FILE *open_file(const char *dir, const char *name) {
  char path[512];
  FILE *file;

  snprintf(path, sizeof(path), "%s/%s", dir, name);
  file = fopen(path, "w");
  if (!file) {
    fail("cannot write a vector file");
  }
  return file;
}

static void set_field(front_row_t *row, int low, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = low + i;

    row->word[bit / 32] &= ~(1u << (bit % 32));
    row->word[bit / 32] |= ((value >> i) & 1u) << (bit % 32);
  }
}

static uint64_t pack_lanes(const int value[FRONT_LANES]) {
  uint64_t word = 0;

  for (int lane = 0; lane < FRONT_LANES; lane++) {
    word |= (uint64_t)(value[lane] & 0xff) << (8 * lane);
  }
  return word;
}

// Fill a zone's rows with random reserved bits and its own fields. With two readers each
// reader gets half the weight, and with one the second reader's taps stay random.
static void make_zone(zone_t *zone, const int taps[FRONT_TAPS], const int second[FRONT_TAPS],
                      int g1, int g2, int sm1_len,
                      int gap_len, int sm2_en, int sm2_len, int pre_len, int margin, int early,
                      int window, int sm1_tol, int sm2_tol) {
  uint32_t sm1 = (uint32_t)chan_rng_bits(&rng, 32);
  uint32_t sm2 = (uint32_t)chan_rng_bits(&rng, 32);
  int nominal = zone->lead + pre_len + sm1_len - 1;

  for (int row = 0; row < FRONT_ROWS; row++) {
    for (int word = 0; word < 4; word++) {
      zone->rows[row].word[word] = (uint32_t)chan_rng_bits(&rng, 32);
    }
  }
  for (int reader = 0; reader < readers; reader++) {
    for (int tap = 0; tap < FRONT_TAPS; tap++) {
      int low = 12 * (FRONT_TAPS * reader + tap);
      int value = readers == 1 ? taps[tap] : (reader == 0 ? taps[tap] / 2 : second[tap]);

      set_field(&zone->rows[FRONT_ROW_FIR + low / 128], low % 128, 12, (uint32_t)value);
    }
  }
  set_field(&zone->rows[FRONT_ROW_TARGET], 0, 8, (uint32_t)g1);
  set_field(&zone->rows[FRONT_ROW_TARGET], 8, 8, (uint32_t)g2);
  set_field(&zone->rows[FRONT_ROW_FRAME], 0, 12, (uint32_t)pre_len);
  set_field(&zone->rows[FRONT_ROW_FRAME], 16, 6, (uint32_t)sm1_len);
  set_field(&zone->rows[FRONT_ROW_FRAME], 24, 8, (uint32_t)gap_len);
  set_field(&zone->rows[FRONT_ROW_FRAME], 32, 32, sm1);
  set_field(&zone->rows[FRONT_ROW_FRAME], 64, 8, 24);
  set_field(&zone->rows[FRONT_ROW_FRAME], 80, 16, 0x3c5a);
  set_field(&zone->rows[FRONT_ROW_MARKS], 0, 6, (uint32_t)sm2_len);
  set_field(&zone->rows[FRONT_ROW_MARKS], 7, 1, (uint32_t)sm2_en);
  set_field(&zone->rows[FRONT_ROW_MARKS], 32, 32, sm2);
  set_field(&zone->rows[FRONT_ROW_MARKS], 64, 16, (uint32_t)(nominal - margin - early));
  set_field(&zone->rows[FRONT_ROW_MARKS], 80, 16, (uint32_t)window);
  set_field(&zone->rows[FRONT_ROW_MARKS], 96, 8, (uint32_t)margin);
  set_field(&zone->rows[FRONT_ROW_MARKS], 104, 4, (uint32_t)sm1_tol);
  set_field(&zone->rows[FRONT_ROW_MARKS], 108, 4, (uint32_t)sm2_tol);
  set_field(&zone->rows[FRONT_ROW_MARKS], 112, 4, 0);
  set_field(&zone->rows[FRONT_ROW_MARKS], 120, 5, 0);
  front_eq_zone(&zone->eq, &zone->rows[FRONT_ROW_FIR]);
  front_frame_zone(&zone->frame, &zone->rows[FRONT_ROW_FRAME], &zone->rows[FRONT_ROW_MARKS]);
}

// Write the sector of one gate from its first bit, and return its length
static int write_sector(const zone_t *zone, gate_t *gate, const mkw_code_t *code, uint8_t *out) {
  const front_frame_zone_t *format = &zone->frame;
  int count = 0;
  int codeword;

  // Lead bits that break any 2T run
  out[count++] = 0;
  out[count++] = 1;
  out[count++] = 0;
  out[count++] = 1;
  for (int i = 0; i < format->pre_len; i++) {
    out[count++] = (uint8_t)((i % 4) < 2);
  }

  // Flip isolated preamble bits, each of which breaks the 2T pattern at two positions
  for (int i = 0; gate->pre_flip_every > 0 && i < format->pre_len; i += gate->pre_flip_every) {
    out[count - format->pre_len + i] ^= 1;
  }
  for (int i = 0; i < format->sm1_len; i++) {
    out[count++] = gate->no_marks ? (uint8_t)(((format->pre_len + i) % 4) < 2)
                                  : (uint8_t)((format->sm1_pattern >> (i % 32)) & 1);
  }
  gate->nominal_end = count - 1;
  for (int i = 0; i < gate->sm1_flips; i++) {
    out[count - 1 - 3 * i] ^= 1;
  }
  for (int i = 0; i < format->gap_len; i++) {
    out[count++] = (uint8_t)((i % 4) < 2);
  }
  if (format->sm2_en) {
    for (int i = 0; i < format->sm2_len; i++) {
      out[count++] = gate->no_marks ? (uint8_t)(((format->gap_len + i) % 4) < 2)
                                    : (uint8_t)((format->sm2_pattern >> (i % 32)) & 1);
    }
  }

  // Place a false SM1 with one error inside the preamble
  if (gate->false_end > 0) {
    for (int i = 0; i < format->sm1_len; i++) {
      out[gate->false_end - format->sm1_len + 1 + i] =
          (uint8_t)((format->sm1_pattern >> (i % 32)) & 1);
    }
    out[gate->false_end - 2] ^= 1;
  }

  // Append the codeword of a random payload and the pad
  for (int i = 0; i < 4096; i++) {
    user[i] = (uint8_t)chan_rng_bits(&payload_rng, 8);
  }
  codeword = mkw_sector_bits(code, user, (uint16_t)chan_rng_bits(&payload_rng, 16), out + count);
  if (codeword != 32800 + 256 * gate->mb) {
    fail("codeword length does not match MB");
  }
  count += codeword;
  for (int i = 0; i < format->pad_len; i++) {
    out[count++] = (uint8_t)((format->pad_pattern >> (i % 16)) & 1);
  }
  return count;
}

static int chain(const char *dir, const char *codes) {
  static mkw_code_t code17, code23;
  static zone_t zones[12];
  static gate_t gates[GATES_MAX];
  static front_eq_t eq;
  static front_frame_t frame;
  static front_eq_beat_t eq_beats[CYCLES_MAX];
  static int eq_cycles[CYCLES_MAX];
  static front_energy_t energy[GATES_MAX * 4];
  static int energy_cycles[GATES_MAX * 4];
  static front_sync_info_t info[GATES_MAX];
  static front_cw_beat_t frame_beats[CYCLES_MAX / 2];
  static int frame_cycles[CYCLES_MAX / 2];
  static front_event_t event_list[GATES_MAX * 4];
  static int event_cycles[GATES_MAX * 4];
  int frame_count, event_count;
  const int delta[FRONT_TAPS] = {0, 0, 0, 0, 0, 0, 0, 0, 256, 0, 0, 0, 0, 0, 0, 0};
  const int shaped[FRONT_TAPS] = {2, 0, 0, 0, 0, 0, 0, 5, 128, -7, 0, 0, 0, 0, 0, -3};
  const int edge[FRONT_TAPS] = {-4, 0, 0, 0, 0, 0, -2, 0, 256, 3, 0, 0, 0, 0, 0, 4};
  const int delta_second[FRONT_TAPS] = {0, 0, 0, 0, 0, 0, 0, 0, 128, 0, 0, 0, 0, 0, 0, 0};
  const int shaped_second[FRONT_TAPS] = {0, 0, 0, 0, 0, 0, 0, -3, 64, 4, 0, 0, 0, 0, 0, 1};
  const int edge_second[FRONT_TAPS] = {3, 0, 0, 0, 0, 0, 0, 2, 128, 0, -2, 0, 0, 0, 0, -3};
  chan_rng_t noise;
  int gate_count = 0, bit_count = 0, beat_count = 0, cycle = 0, energy_count = 0;
  int eq_count = 0, mismatch = 0;
  FILE *stim, *eq_file, *energy_file, *frame_file, *event_file;

  chan_rng_seed(&rng, SEED_CHAIN_BITS);
  chan_rng_seed(&noise, SEED_CHAIN_NOISE);
  chan_rng_seed(&payload_rng, SEED_CHAIN_PAYLOAD);
  if (mkw_code_read(&code17, codes, "code_17x152") || mkw_code_check(&code17) ||
      mkw_code_read(&code23, codes, "code_23x152") || mkw_code_check(&code23)) {
    fail("cannot read the target codes");
  }

  // Zones: A with SM2, B with a gap but no SM2 and shaped taps, C with marks longer than 32 bits
  zones[0].set = 3;
  zones[0].lead = 4;
  zones[0].amplitude = 16;
  zones[0].sigma = 1.2;
  make_zone(&zones[0], delta, delta_second, 38, 10, 20, 16, 1, 20, 160, 48, 0, 112, 2, 2);
  zones[1].set = 7;
  zones[1].lead = 4;
  zones[1].amplitude = 32;
  zones[1].sigma = 2.0;
  make_zone(&zones[1], shaped, shaped_second, 45, -14, 24, 12, 0, 8, 128, 40, 0, 96, 3, 3);
  zones[2].set = 12;
  zones[2].lead = 4;
  zones[2].amplitude = 16;
  zones[2].sigma = 1.0;
  make_zone(&zones[2], edge, edge_second, 20, 6, 40, 8, 1, 36, 200, 56, 0, 136, 4, 4);

  // Zone D opens its window 32 bits earlier than the margin, so a true mark can lie beyond the
  // tentative span of a false one
  zones[3].set = 5;
  zones[3].lead = 4;
  zones[3].amplitude = 16;
  zones[3].sigma = 1.2;
  make_zone(&zones[3], delta, delta_second, 38, 10, 20, 16, 1, 20, 160, 48, 32, 112, 2, 2);

  // Zone E puts a 4-bit SM2 right after SM1, so an SM1 and an SM2 match can share a beat. Its
  // windows are 8 bits long to keep the short SM2 from matching elsewhere.
  zones[4].set = 9;
  zones[4].lead = 4;
  zones[4].amplitude = 16;
  zones[4].sigma = 1.2;
  make_zone(&zones[4], delta, delta_second, 38, 10, 20, 0, 1, 4, 156, 7, 0, 8, 2, 0);
  set_field(&zones[4].rows[FRONT_ROW_MARKS], 32, 32, 0xf);
  front_frame_zone(&zones[4].frame, &zones[4].rows[FRONT_ROW_FRAME],
                   &zones[4].rows[FRONT_ROW_MARKS]);

  // Zone F has the alternating SM1 0, 1, 0, 1, ... after a preamble that ends in 0, 1, so SM1
  // matches with no error both at its end and two bits earlier, in one beat
  zones[5].set = 14;
  zones[5].lead = 4;
  zones[5].amplitude = 16;
  zones[5].sigma = 1.2;
  make_zone(&zones[5], delta, delta_second, 38, 10, 8, 0, 0, 8, 161, 16, 0, 40, 0, 0);
  set_field(&zones[5].rows[FRONT_ROW_FRAME], 32, 32, 0xaa);
  front_frame_zone(&zones[5].frame, &zones[5].rows[FRONT_ROW_FRAME],
                   &zones[5].rows[FRONT_ROW_MARKS]);

  // Zones G, H and I are zone A with a qualification window of 48 bits that accepts 6 and 5
  // breaks, and with the widest window and tolerance
  for (int z = 6; z < 9; z++) {
    static const int sets[3] = {1, 2, 4};
    static const int breaks[3] = {6, 5, 15};
    static const int extension[3] = {16, 16, 31};

    zones[z].set = sets[z - 6];
    zones[z].lead = 4;
    zones[z].amplitude = 16;
    zones[z].sigma = 1.2;
    make_zone(&zones[z], delta, delta_second, 38, 10, 20, 16, 1, 20, 200, 48, 0, 112, 2, 2);
    set_field(&zones[z].rows[FRONT_ROW_MARKS], 112, 4, (uint32_t)breaks[z - 6]);
    set_field(&zones[z].rows[FRONT_ROW_MARKS], 120, 5, (uint32_t)extension[z - 6]);
    front_frame_zone(&zones[z].frame, &zones[z].rows[FRONT_ROW_FRAME],
                     &zones[z].rows[FRONT_ROW_MARKS]);
  }

  // Zones J, K and L hold a 4-bit SM1 that the 2T preamble repeats, searched from position 0
  // with no tolerance, so the sync mark lands in the beat in which the preamble qualifies. Their
  // windows of 48, 49 and 50 bits put the first passing window's end in different lanes.
  for (int z = 9; z < 12; z++) {
    static const int sets[3] = {6, 8, 10};

    zones[z].set = sets[z - 9];
    zones[z].lead = 4;
    zones[z].amplitude = 16;
    zones[z].sigma = 1.2;
    make_zone(&zones[z], delta, delta_second, 38, 10, 4, 0, 0, 8, 200, 48, 0, 400, 0, 0);
    set_field(&zones[z].rows[FRONT_ROW_FRAME], 32, 32, 0x3);
    set_field(&zones[z].rows[FRONT_ROW_MARKS], 64, 16, 0);
    set_field(&zones[z].rows[FRONT_ROW_MARKS], 112, 4, 4);
    set_field(&zones[z].rows[FRONT_ROW_MARKS], 120, 5, (uint32_t)(16 + z - 9));
    front_frame_zone(&zones[z].frame, &zones[z].rows[FRONT_ROW_FRAME],
                     &zones[z].rows[FRONT_ROW_MARKS]);
  }

  // Gates in order of the run
  {
    const gate_t list[] = {
        {.name = "primer, gate ends before the window", .zone = 0, .tag = 0x0100, .mb = 17,
         .beats = 6, .gap_after = 60, .expect = EXPECT_NOSYNC},
        {.name = "clean sector", .zone = 0, .tag = 0x1001, .mb = 17, .expect = EXPECT_DONE,
         .expect_mark = 1},
        {.name = "back-to-back zone switch with valid gaps", .zone = 1, .tag = 0x2002, .mb = 17,
         .gaps = 3, .gap_after = 30, .expect = EXPECT_DONE, .expect_mark = 1},
        {.name = "false SM1 before the window", .zone = 0, .tag = 0x3003, .mb = 17,
         .false_end = 123, .gap_after = 30, .expect = EXPECT_DONE, .expect_mark = 1},
        {.name = "false SM1 inside the window", .zone = 0, .tag = 0x4004, .mb = 17,
         .false_end = 143, .gaps = 2, .gap_after = 30, .expect = EXPECT_DONE, .expect_mark = 1,
         .expect_replaced = 1},
        {.name = "no sync mark", .zone = 1, .tag = 0x5005, .mb = 17, .no_marks = 1, .beats = 700,
         .gap_after = 30, .expect = EXPECT_NOSYNC},
        {.name = "SM2 only", .zone = 2, .tag = 0x6006, .mb = 23, .sm1_flips = 8, .gaps = 1,
         .gap_after = 30, .expect = EXPECT_DONE, .expect_mark = 2},
        {.name = "gate falls inside the codeword", .zone = 0, .tag = 0x7007, .mb = 17,
         .trunc_beat = 1500, .expect = EXPECT_TRUNC},
        {.name = "clean sector after a truncated one", .zone = 1, .tag = 0x8008, .mb = 17,
         .gaps = 4, .gap_after = 40, .expect = EXPECT_DONE, .expect_mark = 1},
        {.name = "SM1 with errors at the tolerance", .zone = 0, .tag = 0x9009, .mb = 17,
         .sm1_flips = 2, .gap_after = 30, .expect = EXPECT_DONE, .expect_mark = 1},
        {.name = "gate ends in the beat of the last pad bit", .zone = 0, .tag = 0xb00b,
         .mb = 17, .trunc_beat = 4645, .gap_after = 30, .expect = EXPECT_TRUNC},
        {.name = "gate ends one beat after the last pad bit", .zone = 0, .tag = 0xc00c,
         .mb = 17, .trunc_beat = 4646, .gap_after = 30, .expect = EXPECT_DONE, .expect_mark = 1},
        {.name = "true mark at the last position of the tentative span", .zone = 3,
         .tag = 0xd00d, .mb = 17, .false_end = 115, .gap_after = 30, .expect = EXPECT_DONE,
         .expect_mark = 1, .expect_replaced = 1},
        {.name = "true mark one position beyond the tentative span", .zone = 3, .tag = 0xe00e,
         .mb = 17, .false_end = 114, .gap_after = 30, .expect = EXPECT_DONE, .expect_mark = 1,
         .expect_false = 1},
        {.name = "SM1 preferred to a better SM2 in the same beat", .zone = 4, .tag = 0xf00f,
         .mb = 17, .false_end = 177, .gap_after = 30, .expect = EXPECT_DONE, .expect_mark = 1,
         .expect_false = 1, .expect_rival = 1},
        {.name = "lowest lane wins a tie", .zone = 5, .tag = 0x3e3e, .mb = 17, .gap_after = 30,
         .expect = EXPECT_DONE, .expect_mark = 1, .expect_shift = -2, .expect_tie = 1},
        {.name = "reset in the middle of the codeword", .zone = 1, .tag = 0x1e1e, .mb = 17,
         .trunc_beat = 2000, .reset = 1, .gap_after = 60, .expect = EXPECT_RESET,
         .expect_mark = 1},
        {.name = "clean sector after the reset", .zone = 2, .tag = 0x2e2e, .mb = 23,
         .gap_after = 30, .expect = EXPECT_DONE, .expect_mark = 1, .after_reset = 1},
        {.name = "preamble flipped every 16 bits, no clean run of 32", .zone = 0, .tag = 0x4f4f,
         .mb = 17, .pre_flip_every = 16, .gap_after = 30, .expect = EXPECT_NOSYNC, .beats = 400},
        {.name = "every 48-bit window with 6 breaks passes a tolerance of 6", .zone = 6,
         .tag = 0x5f5f, .mb = 17, .pre_flip_every = 16, .gaps = 2, .gap_after = 30,
         .expect = EXPECT_DONE, .expect_mark = 1},
        {.name = "every 48-bit window with 6 breaks fails a tolerance of 5", .zone = 7,
         .tag = 0x6f6f, .mb = 17, .pre_flip_every = 16, .gap_after = 30, .expect = EXPECT_NOSYNC,
         .beats = 400},
        {.name = "switch to the widest window and tolerance", .zone = 8, .tag = 0x7f7f, .mb = 23,
         .pre_flip_every = 20, .gap_after = 30, .expect = EXPECT_DONE, .expect_mark = 1},
        {.name = "sync mark in the qualifying beat, 48-bit window", .zone = 9, .tag = 0x8f8f,
         .mb = 17, .pre_flip_every = 24, .gap_after = 30, .expect = EXPECT_DONE,
         .expect_mark = 1, .expect_tie = 1, .expect_at_qualification = 1},
        {.name = "sync mark in the qualifying beat, 49-bit window", .zone = 10, .tag = 0x9f9f,
         .mb = 17, .pre_flip_every = 24, .gaps = 2, .gap_after = 30, .expect = EXPECT_DONE,
         .expect_mark = 1, .expect_tie = 1, .expect_at_qualification = 1},
        {.name = "sync mark in the qualifying beat, 50-bit window", .zone = 11, .tag = 0xafaf,
         .mb = 17, .pre_flip_every = 24, .gap_after = 30, .expect = EXPECT_DONE,
         .expect_mark = 1, .expect_tie = 1, .expect_at_qualification = 1},
        {.name = "overdriven samples saturate the energy", .zone = 0, .tag = 0xa00a, .mb = 17,
         .no_marks = 1, .overdrive = 8, .beats = 4000, .gap_after = 30,
         .expect = EXPECT_NOSYNC},
        {.name = "false SM1 in lane 0 of the beat in which the window opens", .zone = 3,
         .tag = 0xb0b0, .mb = 17, .false_end = 96, .gap_after = 30, .expect = EXPECT_DONE,
         .expect_mark = 1},
    };

    gate_count = (int)(sizeof(list) / sizeof(list[0]));
    memcpy(gates, list, sizeof(list));
  }

  // Lay out the bit stream: random bits before the first gate, then each gate
  for (int i = 0; i < 3 * FRONT_LANES; i++) {
    bits[bit_count++] = (uint8_t)chan_rng_bits(&rng, 1);
  }
  for (int i = 0; i < 3; i++) {
    beat_drive[beat_count] = 1;
    beat_zone[beat_count++] = 0;
  }
  for (int g = 0; g < gate_count; g++) {
    gate_t *gate = &gates[g];
    const zone_t *zone = &zones[gate->zone];
    int length = write_sector(zone, gate, gate->mb == 17 ? &code17 : &code23, sector);
    int beats;

    if (gate->beats > 0) {
      beats = gate->beats;
    } else if (gate->trunc_beat > 0) {
      int codeword_start = gate->nominal_end + 1 + zone->frame.gap_len +
                           (zone->frame.sm2_en ? zone->frame.sm2_len : 0);

      beats = codeword_start / FRONT_LANES + gate->trunc_beat;
    } else {
      beats = (length + FRONT_LANES - 1) / FRONT_LANES + 2;
    }
    gate->start_beat = beat_count;
    gate->stop_beat = beat_count + beats;
    for (int i = 0; i < (beats + 1 + gate->gap_after) * FRONT_LANES; i++) {
      bits[bit_count++] = i < length && i < beats * FRONT_LANES
                              ? sector[i]
                              : (uint8_t)chan_rng_bits(&rng, 1);
    }
    for (int i = 0; i < beats + 1 + gate->gap_after; i++) {
      beat_drive[beat_count] = gate->overdrive && i < beats ? gate->overdrive : 1;
      beat_zone[beat_count++] = gate->zone;
    }
  }
  for (int i = 0; i < 8 * FRONT_LANES; i++) {
    bits[bit_count++] = (uint8_t)chan_rng_bits(&rng, 1);
  }
  for (int i = 0; i < 8; i++) {
    beat_drive[beat_count] = 1;
    beat_zone[beat_count++] = gates[gate_count - 1].zone;
  }

  // Schedule beats in cycles, with idle cycles in gates that ask for gaps
  cycle = ROW_LEAD + 2;
  for (int beat = 0, g = -1; beat < beat_count; beat++) {
    int gaps = 0;

    while (g + 1 < gate_count && beat >= gates[g + 1].start_beat) {
      g++;
    }
    if (g >= 0 && beat < gates[g].stop_beat) {
      gaps = gates[g].gaps;
    }
    while (gaps && (int)chan_rng_bits(&rng, 4) < gaps) {
      cycle++;
    }
    if (g >= 0 && gates[g].reset && beat == gates[g].stop_beat) {
      for (int i = 0; i < RESET_CYCLES; i++) {
        cycles[cycle++].reset = 1;
      }
    }
    beat_cycle[beat] = cycle++;
    if (cycle >= CYCLES_MAX - 64) {
      fail("run too long");
    }
  }

  // Fill the cycles: samples, erasures, markers, MB and row broadcasts
  for (int beat = 0; beat < beat_count; beat++) {
    cycle_t *slot = &cycles[beat_cycle[beat]];
    const zone_t *zone = &zones[beat_zone[beat]];
    double g1 = zone->eq.g1 / 64.0, g2 = zone->eq.g2 / 64.0;

    slot->valid = 1;
    for (int lane = 0; lane < FRONT_LANES; lane++) {
      int n = FRONT_LANES * beat + lane;
      double a0 = 2.0 * bits[n] - 1.0;
      double a1 = n >= 1 ? 2.0 * bits[n - 1] - 1.0 : -1.0;
      double a2 = n >= 2 ? 2.0 * bits[n - 2] - 1.0 : -1.0;
      double ideal = beat_drive[beat] * zone->amplitude * (a0 + g1 * a1 + g2 * a2);

      // Give the second reader its own noise and a slightly lower gain
      for (int reader = 0; reader < readers; reader++) {
        double value = ideal * (reader ? 0.9 : 1.0) + zone->sigma * chan_rng_gauss(&noise);
        int sample = (int)floor(value + 0.5);

        slot->x[reader][lane] = sample > 127 ? 127 : (sample < -128 ? -128 : sample);
      }
      if (chan_rng_bits(&rng, 3) == 0) {
        slot->erase |= 1 << lane;
      }
    }
  }
  for (int g = 0; g < gate_count; g++) {
    int start = beat_cycle[gates[g].start_beat];
    int stop = beat_cycle[gates[g].stop_beat];
    front_mark_t mark = {0, 0, zones[gates[g].zone].set, gates[g].tag, (5 * g + 3) % 32};

    // Keep gate edges 64 cycles apart, as the gate rules require
    if (g > 0 && start - beat_cycle[gates[g - 1].start_beat] < 64) {
      fail("gate edges closer than 64 cycles");
    }
    cycles[start].mark = mark;
    cycles[start].mark.start = 1;
    if (!gates[g].reset) {
      cycles[stop].mark = mark;
      cycles[stop].mark.stop = 1;
    }
    for (int row = 0; row < FRONT_ROWS; row++) {
      cycle_t *slot = &cycles[start - ROW_LEAD + 2 + row];

      if (slot->row_valid) {
        fail("row broadcasts overlap");
      }
      slot->row_valid = 1;
      slot->row_set = zones[gates[g].zone].set;
      slot->row_index = row;
      slot->row = zones[gates[g].zone].rows[row];
    }
    for (int c = start - ROW_LEAD + 2; c < CYCLES_MAX; c++) {
      cycles[c].mb = gates[g].mb;
    }
  }
  for (int c = 0; c < beat_cycle[0]; c++) {
    cycles[c].mb = gates[0].mb;
  }
  cycle += 40;

  // Run the models over the stimulus
  front_eq_reset(&eq, readers);
  front_frame_reset(&frame);
  frame_count = 0;
  event_count = 0;
  for (int c = 0, next = 0; c < cycle; c++) {
    // Reset both models, and drop every output still in the pipeline
    if (cycles[c].reset) {
      for (int g = 0; g < gate_count; g++) {
        if (gates[g].reset && frame.active && frame.tag == gates[g].tag) {
          info[g] = frame.info;
        }
      }
      for (int e = 0; e < energy_count; e++) {
        if (energy_cycles[e] > c - 16) {
          fail("an energy report is due too close to a reset");
        }
      }
      front_eq_reset(&eq, readers);
      eq_count = next;
      front_frame_reset(&frame);
      while (frame_count > 0 && frame_cycles[frame_count - 1] >= c) {
        frame_count--;
      }
      while (event_count > 0 && event_cycles[event_count - 1] >= c) {
        event_count--;
      }
      continue;
    }
    if (cycles[c].row_valid) {
      front_eq_row(&eq, cycles[c].row_index, &cycles[c].row);
      front_frame_row(&frame, cycles[c].row_index, &cycles[c].row);
    }
    while (next < eq_count && eq_cycles[next] == c) {
      front_event_t events[2];
      int emitted;
      int count;

      if (frame_count + 2 > CYCLES_MAX / 2) {
        fail("too many codeword beats");
      }
      count = front_frame_beat(&frame, &eq_beats[next], cycles[c].mb, &frame_beats[frame_count],
                               &emitted, events);
      for (int b = 0; b < emitted; b++) {
        frame_cycles[frame_count] = c + FRONT_FRAME_LATENCY + frame_beats[frame_count].delay;
        frame_count++;
      }
      for (int e = 0; e < count; e++) {
        event_list[event_count] = events[e];
        event_cycles[event_count++] = c + FRONT_FRAME_LATENCY;
      }
      if (eq_beats[next].mark.stop) {
        for (int g = 0; g < gate_count; g++) {
          if (gates[g].tag == eq_beats[next].mark.tag) {
            info[g] = frame.info;
          }
        }
      }
      next++;
    }
    if (cycles[c].valid) {
      int before = energy_count;

      if (front_eq_beat(&eq, cycles[c].x, cycles[c].erase, &cycles[c].mark, &eq_beats[eq_count],
                        energy, &energy_count) == 1) {
        eq_cycles[eq_count++] = c + FRONT_EQ_LATENCY;
      }
      for (int e = before; e < energy_count; e++) {
        energy_cycles[e] = c;
      }
    }
  }

  // Check that every gate shows the case it was built for
  for (int g = 0; g < gate_count; g++) {
    const gate_t *gate = &gates[g];
    const front_sync_info_t *result = &info[g];
    int kinds[4], kind_count = 0, ok;

    for (int e = 0; e < event_count; e++) {
      if (event_list[e].tag == gate->tag && kind_count < 4) {
        kinds[kind_count++] = event_list[e].kind;
      }
    }
    if (gate->expect == EXPECT_DONE && gate->expect_at_qualification) {
      ok = kind_count == 2 && kinds[0] == FRONT_EVENT_SYNC && kinds[1] == FRONT_EVENT_DONE &&
           result->mark == 1 && result->qualified_beat >= 0 &&
           result->position / FRONT_LANES == result->qualified_beat;
    } else if (gate->expect == EXPECT_DONE) {
      ok = kind_count == 2 && kinds[0] == FRONT_EVENT_SYNC && kinds[1] == FRONT_EVENT_DONE &&
           result->mark == gate->expect_mark && result->replaced == gate->expect_replaced &&
           result->position ==
               (gate->expect_false ? gate->false_end
                                   : gate->nominal_end + gate->expect_shift +
                                         (gate->expect_mark == 2
                                              ? zones[gate->zone].frame.gap_len +
                                                    zones[gate->zone].frame.sm2_len
                                              : 0));
    } else if (gate->expect == EXPECT_RESET) {
      ok = kind_count == 1 && kinds[0] == FRONT_EVENT_SYNC;
    } else if (gate->expect == EXPECT_TRUNC) {
      ok = kind_count == 2 && kinds[0] == FRONT_EVENT_SYNC && kinds[1] == FRONT_EVENT_TRUNC &&
           result->closing > 0;
    } else {
      ok = kind_count == 1 && kinds[0] == FRONT_EVENT_NOSYNC;
    }
    if (result->rival != gate->expect_rival || result->tie != gate->expect_tie) {
      ok = 0;
    }
    if (g > 0 && result->unknown_bits) {
      ok = 0;
    }
    for (int e = 0; e < energy_count; e++) {
      // Decisions before the first gate after a reset depend on undefined taps
      if (energy[e].tag == gate->tag &&
          (gate->reset || (!gate->after_reset && (!energy[e].known) != (g == 0)))) {
        ok = 0;
      }
      if (energy[e].tag == gate->tag && gate->overdrive && energy[e].value != 65535) {
        ok = 0;
      }
    }
    printf("front_vectors: gate %d tag %04x %s: %s", g, gate->tag, gate->name,
           ok ? "as built" : "NOT as built");
    if (result->found) {
      printf(", SM%d at %d with %d errors, %d replacements", result->mark, result->position,
             result->mismatches, result->replaced);
    }
    if (result->closing) {
      printf(", %d closing beats", result->closing);
    }
    printf(", qualified from beat %d\n", result->qualified_beat);
    if (!ok) {
      mismatch++;
    }
  }
  for (int e = 0; e < energy_count; e++) {
    printf("front_vectors: energy %s %d tag %04x\n", energy[e].known ? "" : "(unknown)",
           energy[e].value, energy[e].tag);
  }

  // Write the stimulus
  stim = open_file(dir, "chain_stim.txt");
  fprintf(stim, "// Generated by front_vectors: chain stimulus, one line per cycle\n");
  for (int c = 0; c < cycle; c++) {
    const cycle_t *slot = &cycles[c];

    fprintf(stim, "%d %x %d %08x%08x%08x%08x %d %016llx%016llx %02x %d %d %x %04x %d %d %d\n",
            slot->row_valid, slot->row_set, slot->row_index, slot->row.word[3], slot->row.word[2],
            slot->row.word[1], slot->row.word[0], slot->valid,
            (unsigned long long)pack_lanes(slot->x[1]), (unsigned long long)pack_lanes(slot->x[0]),
            slot->erase, slot->mark.start, slot->mark.stop, slot->mark.set, slot->mark.tag,
            slot->mark.record, slot->mb, slot->reset);
  }
  fclose(stim);

  // Write the expected equalizer beats and energy reports
  eq_file = open_file(dir, "chain_eq.txt");
  fprintf(eq_file, "// Generated by front_vectors: expected equalizer beats\n");
  for (int b = 0; b < eq_count; b++) {
    const front_eq_beat_t *beat = &eq_beats[b];

    fprintf(eq_file, "%d %d %016llx %02x %02x %02x %016llx%016llx %d %d %x %04x %d\n",
            eq_cycles[b], beat->y_known, (unsigned long long)pack_lanes(beat->y), beat->bits,
            beat->bits_known, beat->erase, (unsigned long long)pack_lanes(beat->x[1]),
            (unsigned long long)pack_lanes(beat->x[0]), beat->mark.start,
            beat->mark.stop, beat->mark.set, beat->mark.tag, beat->mark.record);
  }
  fclose(eq_file);
  energy_file = open_file(dir, "chain_energy.txt");
  fprintf(energy_file, "// Generated by front_vectors: expected energy reports\n");
  for (int e = 0; e < energy_count; e++) {
    fprintf(energy_file, "%d %d %04x %d\n", energy[e].known, energy[e].value, energy[e].tag,
            energy[e].record);
  }
  fclose(energy_file);

  // Write the expected codeword beats and events
  frame_file = open_file(dir, "chain_frame.txt");
  fprintf(frame_file, "// Generated by front_vectors: expected codeword beats, lanes compared "
                      "where the fourth column is 1\n");
  for (int b = 0; b < frame_count; b++) {
    const front_cw_beat_t *beat = &frame_beats[b];

    fprintf(frame_file, "%d %d %d %d %016llx %02x %016llx%016llx\n", frame_cycles[b],
            beat->first, beat->last, !beat->closing, (unsigned long long)pack_lanes(beat->y),
            beat->erase, (unsigned long long)pack_lanes(beat->x[1]),
            (unsigned long long)pack_lanes(beat->x[0]));
  }
  fclose(frame_file);
  event_file = open_file(dir, "chain_events.txt");
  fprintf(event_file, "// Generated by front_vectors: expected events\n");
  for (int e = 0; e < event_count; e++) {
    fprintf(event_file, "%d %d %04x %d\n", event_cycles[e], event_list[e].kind,
            event_list[e].tag, event_list[e].record);
  }
  fclose(event_file);

  printf("front_vectors: %d cycles, %d equalizer beats, %d codeword beats, %d events, %d energy "
         "reports\n",
         cycle, eq_count, frame_count, event_count, energy_count);
  return mismatch ? 1 : 0;
}

// One gate of the conditioning test
typedef struct {
  const char *name;
  int set;
  int tag;
  int blr_shift;
  int blr_en;
  int asym;
  int gain0;
  int target;
  int agc_shift;
  int agc_en;
  int words;
  double amplitude;
  double offset;
  double bend;
  int ones;
  int reset_word;
  int ta_en;
  int drop_en;
  int ta_threshold;
  int drop_threshold;
  int ta_count;
  int drop_count;
  int erase_pre;
  int erase_post;
} cond_gate_t;

enum { EVENT_ASPERITY, EVENT_DROPOUT };

// One event of the erasure test, placed by word from its gate's first word
typedef struct {
  int gate;
  int offset;
  int words;
  int kind;
  int size;
  int declared;
} cond_event_t;

// Gates of the erasure test, both loops running
static const cond_gate_t erase_gates[] = {
    {"asperity count 1, drop-out count 2, lead 2, post 4", 2, 0x0b01, 4, 1, -12, 64, 40, 11, 1, 700,
     16.0, 3.0, 0.0, 8, 0, 1, 1, 30, 64, 0, 1, 2, 4},
    {"counts 3 and 4, lead cut, no post", 9, 0x0b02, 3, 1, 20, 90, 48, 10, 1, 700, 14.0, -4.0,
     0.0, 8, 0, 1, 1, 36, 60, 2, 3, 3, 0},
    {"count 4 and count 1 with no pre, post 40", 5, 0x0b03, 2, 1, 0, 70, 36, 9, 1, 700, 16.0, 2.0,
     0.0, 8, 0, 1, 1, 32, 70, 3, 0, 0, 40},
    {"counts 2 and 3, pre 1, post 255 into the next gate", 12, 0x0b04, 4, 1, -8, 64, 40, 11, 1,
     700, 16.0, 3.0, 0.0, 8, 0, 1, 1, 30, 64, 1, 2, 1, 255},
    {"asperity detector alone, pre 3, post 17", 7, 0x0b05, 5, 1, 8, 64, 44, 10, 1, 700, 15.0, -2.0,
     0.0, 8, 0, 1, 0, 28, 128, 0, 0, 3, 17},
    {"drop-out detector alone, pre 1, post 2", 0, 0x0b06, 4, 1, 0, 64, 40, 8, 1, 700, 16.0, 1.0,
     0.0, 8, 0, 0, 1, 30, 80, 0, 1, 1, 2},
    {"asperity across the gate start, partly seen, locks the baseline, post 255", 15, 0x0b07, 3, 1,
     20, 90, 48, 10, 1, 400, 14.0, -4.0, 0.0, 8, 0, 1, 1, 36, 60, 2, 3, 3, 255},
    {"both detectors off while the trailing count runs", 8, 0x0b08, 4, 1, 0, 64, 40, 9, 1, 400,
     16.0, 2.0, 0.0, 8, 0, 0, 0, 30, 64, 0, 0, 0, 0},
    {"reset while the trailing count runs", 3, 0x0b09, 4, 1, 0, 64, 40, 11, 1, 400, 16.0, 3.0, 0.0,
     8, 150, 1, 1, 30, 64, 0, 1, 2, 255},
    {"first gate after the reset", 4, 0x0b0a, 4, 1, -12, 64, 40, 11, 1, 400, 16.0, 0.0, 0.0, 8, 0,
     1, 1, 30, 64, 0, 1, 2, 4},
};

// Events: gate, offset, words, kind, height in ADC steps or depth in sixteenths, declared
static const cond_event_t erase_events[] = {
    {0, 0, 3, EVENT_ASPERITY, 14, 1},
    {0, 100, 1, EVENT_ASPERITY, 14, 1},
    {0, 200, 8, EVENT_ASPERITY, 40, 1},
    {0, 300, 1, EVENT_DROPOUT, 15, 0},
    {0, 400, 2, EVENT_DROPOUT, 15, 1},
    {0, 500, 20, EVENT_DROPOUT, 14, 1},
    {0, 600, 3, EVENT_ASPERITY, 14, 1},
    {0, 604, 5, EVENT_DROPOUT, 15, 1},
    {0, 697, 6, EVENT_ASPERITY, 14, 1},
    {1, -25, 40, EVENT_ASPERITY, 20, 1},
    {1, 100, 4, EVENT_DROPOUT, 15, 1},
    {1, 200, 2, EVENT_ASPERITY, 14, 0},
    {1, 250, 3, EVENT_ASPERITY, 14, 1},
    {1, 350, 4, EVENT_DROPOUT, 15, 1},
    {1, 450, 3, EVENT_DROPOUT, 15, 0},
    {1, 550, 30, EVENT_DROPOUT, 15, 1},
    {1, 699, 10, EVENT_ASPERITY, 40, 1},
    {2, 0, 6, EVENT_DROPOUT, 15, 1},
    {2, 100, 3, EVENT_ASPERITY, 14, 0},
    {2, 200, 4, EVENT_ASPERITY, 14, 1},
    {2, 300, 1, EVENT_DROPOUT, 15, 1},
    {2, 400, 12, EVENT_ASPERITY, 14, 1},
    {2, 500, 2, EVENT_DROPOUT, 15, 1},
    {2, 690, 5, EVENT_DROPOUT, 15, 1},
    {3, 2, 1, EVENT_ASPERITY, 14, 0},
    {3, 100, 2, EVENT_ASPERITY, 14, 1},
    {3, 400, 3, EVENT_DROPOUT, 15, 1},
    {3, 690, 4, EVENT_ASPERITY, 14, 1},
    {4, 50, 1, EVENT_ASPERITY, 14, 1},
    {4, 150, 25, EVENT_DROPOUT, 15, 0},
    {4, 300, 16, EVENT_ASPERITY, 40, 1},
    {5, -10, 14, EVENT_DROPOUT, 15, 1},
    {5, 100, 1, EVENT_DROPOUT, 15, 0},
    {5, 200, 40, EVENT_ASPERITY, 14, 0},
    {5, 300, 2, EVENT_DROPOUT, 15, 1},
    {5, 699, 3, EVENT_DROPOUT, 15, 1},
    {6, -25, 40, EVENT_ASPERITY, 14, 1},
    {8, 100, 10, EVENT_ASPERITY, 14, 1},
    {9, 0, 2, EVENT_DROPOUT, 15, 1},
    {9, 50, 3, EVENT_ASPERITY, 14, 1},
};

// Erasure flag of the word of each cycle, -1 while unknown
static int flag_of[CYCLES_MAX];

static int cond(const char *dir, int erase) {
  static int adc[CYCLES_MAX][FRONT_LANES];
  static front_mark_t marks[CYCLES_MAX];
  static int row_index[CYCLES_MAX];
  static int row_set[CYCLES_MAX];
  static front_row_t rows[CYCLES_MAX];
  static front_cond_t model;
  static int reset[CYCLES_MAX];
  static int asperity[CYCLES_MAX];
  static int dropout[CYCLES_MAX];
  const cond_gate_t gates[] = {
      {"tracking loops", 2, 0x0a01, 4, 1, -12, 64, 40, 11, 1, 1500, 18.0, 5.0, 0.02, 8, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      {"back-to-back, stronger loops", 9, 0x0a02, 2, 1, 25, 100, 56, 9, 1, 1500, 12.0, -7.0, -0.03,
       8, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      {"loops held", 5, 0x0a03, 3, 0, 0, 80, 30, 6, 0, 800, 15.0, 3.0, 0.0, 8, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      {"every clamp at once", 14, 0x0a04, 0, 1, 127, 255, 127, 0, 1, 800, 20.0, -4.0, 0.05, 8, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      {"gain clamps low", 1, 0x0a05, 15, 1, -128, 20, 0, 0, 1, 800, 16.0, 9.0, -0.05, 8, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      {"asymmetry sum saturates, gain held", 6, 0x0a06, 3, 1, 127, 8, 0, 0, 0, 600, 30.0, 0.0, 0.0,
       2, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      {"negative asymmetry sum saturates, gain held", 13, 0x0a09, 3, 1, -128, 8, 0, 0, 0, 600,
       30.0, 0.0, 0.0, 14, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      {"baseline loop clamps, gain held", 10, 0x0a07, 0, 1, 0, 16, 0, 0, 0, 600, 10.0, 20.0, 0.0,
       8, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      {"gain loop clamps high, baseline held", 11, 0x0a08, 0, 0, 0, 255, 127, 0, 1, 600, 6.0, 0.0,
       0.0, 8, 0, 0, 0, 0, 0, 0, 0, 0, 0},
      {"reset in mid-gate", 3, 0x0a0a, 4, 1, -12, 64, 40, 11, 1, 800, 18.0, 5.0, 0.02, 8, 300, 0, 0, 0, 0, 0, 0, 0, 0},
      {"tracking after the reset", 4, 0x0a0b, 2, 1, 25, 100, 56, 9, 1, 600, 12.0, -7.0, -0.03, 8,
       0, 0, 0, 0, 0, 0, 0, 0, 0},
      {"baseline loop clamps low, gain held", 12, 0x0a0c, 0, 1, 0, 16, 0, 0, 0, 600, 10.0, -20.0,
       0.0, 8, 0, 0, 0, 0, 0, 0, 0, 0, 0},
  };
  const cond_gate_t *table = erase ? erase_gates : gates;
  int gate_count = erase ? (int)(sizeof(erase_gates) / sizeof(erase_gates[0]))
                         : (int)(sizeof(gates) / sizeof(gates[0]));
  int event_count = erase ? (int)(sizeof(erase_events) / sizeof(erase_events[0])) : 0;
  int gate_start[GATES_MAX];
  int cycle = 0, expected = 0, prev[2] = {0, 0}, flagged = 0, mismatch = 0;
  FILE *stim, *out;

  chan_rng_seed(&rng, SEED_COND_SIGNAL);
  memset(row_index, -1, sizeof(row_index));

  // Find each gate's first word and the events on every word
  cycle = 60;
  for (int g = 0; g < gate_count && erase; g++) {
    gate_start[g] = cycle;
    cycle += table[g].words + ROW_LEAD + 1 + (table[g].reset_word ? RESET_CYCLES : 0);
  }
  for (int e = 0; e < event_count; e++) {
    const cond_event_t *event = &erase_events[e];

    for (int word = 0; word < event->words; word++) {
      int c = gate_start[event->gate] + event->offset + word;

      if (event->kind == EVENT_ASPERITY) {
        asperity[c] = event->size;
      } else {
        dropout[c] = event->size;
      }
    }
  }

  // Lay out gates: zero words until the first gate, which leave the held loops at zero output
  cycle = 60;
  for (int g = 0; g < gate_count; g++) {
    const cond_gate_t *gate = &table[g];
    int start = cycle;
    front_mark_t mark = {0, 0, gate->set, gate->tag, (7 * g + 2) % 32};
    front_row_t zone;

    for (int word = 0; word < 4; word++) {
      zone.word[word] = (uint32_t)chan_rng_bits(&rng, 32);
    }
    set_field(&zone, 0, 4, (uint32_t)gate->blr_shift);
    set_field(&zone, 4, 1, (uint32_t)gate->blr_en);
    set_field(&zone, 16, 8, (uint32_t)gate->gain0);
    set_field(&zone, 8, 8, (uint32_t)gate->asym);
    set_field(&zone, 24, 7, (uint32_t)gate->target);
    set_field(&zone, 32, 4, (uint32_t)gate->agc_shift);
    set_field(&zone, 36, 1, (uint32_t)gate->agc_en);
    // Keep both erasure detectors off unless this is the erasure test
    set_field(&zone, 56, 16, 0);
    if (erase) {
      set_field(&zone, 40, 8, (uint32_t)gate->ta_threshold);
      set_field(&zone, 48, 8, (uint32_t)gate->drop_threshold);
      set_field(&zone, 56, 1, (uint32_t)gate->ta_en);
      set_field(&zone, 57, 1, (uint32_t)gate->drop_en);
      set_field(&zone, 58, 2, (uint32_t)gate->ta_count);
      set_field(&zone, 60, 2, (uint32_t)gate->drop_count);
      set_field(&zone, 62, 2, (uint32_t)gate->erase_pre);
      set_field(&zone, 64, 8, (uint32_t)gate->erase_post);
    }

    // Broadcast every row after the edge, with random rows around row 1
    for (int row = 0; row < FRONT_ROWS; row++) {
      int c = start - ROW_LEAD + 2 + row;

      row_index[c] = row;
      row_set[c] = gate->set;
      for (int word = 0; word < 4; word++) {
        rows[c].word[word] = (uint32_t)chan_rng_bits(&rng, 32);
      }
      if (row == FRONT_ROW_COND) {
        rows[c] = zone;
      }
    }
    marks[start] = mark;
    marks[start].start = 1;

    // Write the words of the gate and the free-running words after it. A reset leaves
    // the asymmetry coefficient undefined, so only zero words follow it until the next gate.
    for (int word = 0; word < gate->words + ROW_LEAD + 1; word++) {
      if (gate->reset_word && word == gate->reset_word) {
        for (int i = 0; i < RESET_CYCLES; i++) {
          reset[cycle++] = 1;
        }
      }
      int balanced[FRONT_LANES];

      // Draw words with four ones in the erasure test, so a word sums to near zero
      if (erase) {
        for (int lane = 0; lane < FRONT_LANES; lane++) balanced[lane] = lane < 4 ? 1 : -1;
        for (int lane = FRONT_LANES - 1; lane > 0; lane--) {
          int other = (int)(chan_rng_bits(&rng, 16) % (uint32_t)(lane + 1));
          int keep = balanced[lane];

          balanced[lane] = balanced[other];
          balanced[other] = keep;
        }
      }
      for (int lane = 0; lane < FRONT_LANES; lane++) {
        int bit = (int)chan_rng_bits(&rng, 4) < gate->ones ? 1 : -1;

        if (erase) bit = balanced[lane];
        double level = gate->amplitude * (bit + 0.5 * prev[0] - 0.2 * prev[1]);
        double value;

        // Scale the written signal in a drop-out and add the asperity pulse
        value = (level + gate->bend * level * level) * (16 - dropout[cycle]) / 16.0 +
                gate->offset + chan_rng_gauss(&rng) + asperity[cycle];
        int sample = (int)floor(value + 0.5);

        adc[cycle][lane] = sample > 31 ? 31 : (sample < -32 ? -32 : sample);
        if (gate->reset_word && word >= gate->reset_word) {
          adc[cycle][lane] = 0;
        }
        prev[1] = prev[0];
        prev[0] = bit;
      }
      if (word == gate->words && !gate->reset_word) {
        marks[cycle] = mark;
        marks[cycle].stop = 1;
      }
      cycle++;
    }
    if (cycle >= CYCLES_MAX - 64) {
      fail("run too long");
    }
  }
  cycle += 20;

  // Run the model and write the stimulus and the expected words
  stim = open_file(dir, "cond_stim.txt");
  out = open_file(dir, "cond_out.txt");
  fprintf(stim, "// Generated by front_vectors: conditioning stimulus, one line per cycle\n");
  fprintf(out, "// Generated by front_vectors: expected conditioned words\n");
  front_cond_reset(&model);
  for (int c = 0; c < CYCLES_MAX; c++) flag_of[c] = -1;
  for (int c = 0; c < cycle; c++) {
    uint64_t packed = 0;
    int z[FRONT_LANES];
    int in_reset;
    int flag;
    int flag_valid;

    if (reset[c]) {
      front_cond_reset(&model);
    }
    if (row_index[c] >= 0) {
      front_cond_row(&model, row_index[c], &rows[c]);
    }
    front_cond_word(&model, adc[c], &marks[c], z, &flag, &flag_valid);
    if (flag_valid) flag_of[c - 3] = flag;
    for (int lane = 0; lane < FRONT_LANES; lane++) {
      packed |= (uint64_t)(adc[c][lane] & 0x3f) << (6 * lane);
    }
    fprintf(stim, "%d %x %d %08x%08x%08x%08x %012llx %d %d %x %04x %d %d\n", row_index[c] >= 0,
            row_index[c] >= 0 ? row_set[c] : 0, row_index[c] >= 0 ? row_index[c] : 0,
            rows[c].word[3], rows[c].word[2], rows[c].word[1], rows[c].word[0],
            (unsigned long long)packed, marks[c].start, marks[c].stop, marks[c].set, marks[c].tag,
            marks[c].record, reset[c]);

    // Expect no word that is presented in reset or still in the pipeline when reset comes
    in_reset = 0;
    for (int d = 0; d <= FRONT_COND_LATENCY && c + d < CYCLES_MAX; d++) {
      in_reset |= reset[c + d];
    }
    if (!in_reset) {
      fprintf(out, "%d %016llx %d %d %x %04x %d\n", c + FRONT_COND_LATENCY,
              (unsigned long long)pack_lanes(z), marks[c].start, marks[c].stop, marks[c].set,
              marks[c].tag, marks[c].record);
      expected++;
    }
    if (marks[c].start) {
      printf("front_vectors: cond gate tag %04x starts in cycle %d\n", marks[c].tag, c);
      model.clamped_baseline = 0;
      model.clamped_gain = 0;
      model.saturated_y = 0;
      model.saturated_z = 0;
    }
    if (marks[c].stop) {
      printf("front_vectors: cond gate tag %04x ends with baseline %d and gain %d, clamped "
             "baseline %d, gain %d, asymmetry sum %d, output %d times\n",
             marks[c].tag, model.baseline, model.gain, model.clamped_baseline,
             model.clamped_gain, model.saturated_y, model.saturated_z);
    }
  }
  fclose(stim);
  fclose(out);
  printf("front_vectors: %d conditioning cycles, %d expected words\n", cycle, expected);
  // Write the flags, one line per cycle in which a word leaves
  FILE *flags = open_file(dir, "cond_flags.txt");
  fprintf(flags, "// Generated by front_vectors: output cycle and erasure flag of each word, -1 unknown\n");
  for (int c = 0; c < cycle; c++) {
    fprintf(flags, "%d %d\n", c + FRONT_COND_LATENCY, flag_of[c]);
    flagged += flag_of[c] == 1;
  }
  fclose(flags);

  // Check that every event shows the case it was placed for
  for (int e = 0; e < event_count; e++) {
    const cond_event_t *event = &erase_events[e];
    int first = gate_start[event->gate] + event->offset;
    int last = first + event->words - 1;
    int any = 0;

    for (int c = first; c <= last; c++) any |= flag_of[c] == 1;
    printf("front_vectors: cond event %d, gate tag %04x word %d, %d words of %s: %s\n", e,
           table[event->gate].tag, event->offset, event->words,
           event->kind == EVENT_ASPERITY ? "asperity" : "drop-out",
           flag_of[last] == 1 ? "flagged" : (any ? "partly flagged" : "not flagged"));
    if ((flag_of[last] == 1) != event->declared || (!event->declared && any)) {
      fprintf(stderr, "front_vectors: cond event %d is not the case it was built for\n", e);
      mismatch = 1;
    }
  }
  printf("front_vectors: %d words flagged\n", flagged);
  return mismatch;
}

int main(int argc, char **argv) {
  if ((argc == 4 || argc == 5) && !strcmp(argv[1], "chain")) {
    readers = argc == 5 ? atoi(argv[4]) : 1;
    if (readers < 1 || readers > FRONT_READERS) {
      fail("readers must be 1 or 2");
    }
    return chain(argv[2], argv[3]);
  }
  if (argc == 3 && !strcmp(argv[1], "cond")) {
    return cond(argv[2], 0);
  }
  if (argc == 3 && !strcmp(argv[1], "cond_erase")) {
    return cond(argv[2], 1);
  }
  fprintf(stderr,
          "usage: front_vectors chain <dir> <codes dir> [readers] | cond <dir> | cond_erase <dir>\n");
  return 2;
}
