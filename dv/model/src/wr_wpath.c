// Write path transaction model

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_w.h"

#define T0_DELAY 94
#define INTAKE_LEAD 64
#define FIFO_WORDS 16
#define RATIO_MIN 0x400000u
#define RATIO_MAX 0xa00000u

static uint32_t row_field(const uint32_t rows[32][4], int row, int low, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    value |= ((rows[row][bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

void mkw_zone_from_rows(mkw_zone_t *zone, const uint32_t rows[32][4]) {
  memset(zone, 0, sizeof *zone);
  zone->ratio = row_field(rows, 0, 0, 24);
  zone->pre_len = (int)row_field(rows, 2, 0, 12);
  zone->sm1_len = (int)row_field(rows, 2, 16, 6);
  zone->gap_len = (int)row_field(rows, 2, 24, 8);
  zone->sm1_pattern = row_field(rows, 2, 32, 32);
  zone->pad_len = (int)row_field(rows, 2, 64, 8);
  zone->pad_pattern = row_field(rows, 2, 80, 16);
  zone->sm2_len = (int)row_field(rows, 3, 0, 6);
  zone->sm2_en = (int)row_field(rows, 3, 7, 1);
  zone->sm2_pattern = row_field(rows, 3, 32, 32);
  zone->seed = (uint16_t)row_field(rows, 24, 0, 16);
  for (int j = 0; j < 16; j++) zone->precomp[j] = (uint8_t)row_field(rows, 26, 4 * j, 4);
}

uint32_t mkw_ratio_clamped(uint32_t ratio) {
  if (ratio < RATIO_MIN) return RATIO_MIN;
  if (ratio > RATIO_MAX) return RATIO_MAX;
  return ratio;
}

int64_t mkw_bit_cycle(uint32_t ratio, int64_t bit) {
  return (int64_t)(((uint64_t)bit * mkw_ratio_clamped(ratio)) >> 25);
}

int mkw_header_bits(const mkw_zone_t *zone) {
  return zone->pre_len + zone->sm1_len + zone->gap_len + (zone->sm2_en ? zone->sm2_len : 0);
}

int64_t mkw_word_due(const mkw_gate_t *gate, int word) {
  return gate->t + T0_DELAY + mkw_bit_cycle(gate->zone.ratio, mkw_header_bits(&gate->zone) + 64 * word) -
         INTAKE_LEAD;
}

static void note(char *message, int length, int *errors, const char *text) {
  if (*errors == 0 && message && length > 0) snprintf(message, (size_t)length, "%s", text);
  (*errors)++;
}

// Header and pad bit of a sector
static int header_bit(const mkw_zone_t *zone, int index) {
  if (index < zone->pre_len) return (index % 4) < 2;
  index -= zone->pre_len;
  if (index < zone->sm1_len) return (zone->sm1_pattern >> (index % 32)) & 1u;
  index -= zone->sm1_len;
  if (index < zone->gap_len) return (index % 4) < 2;
  index -= zone->gap_len;
  return (zone->sm2_pattern >> (index % 32)) & 1u;
}

static void build_sector(mkw_run_t *run, int g) {
  const mkw_gate_t *gate = &run->gate[g];
  const mkw_zone_t *zone = &gate->zone;
  mkw_sector_t *sector = &run->sector[g];
  const mkw_beat_t *beats = run->beat + sector->first_beat;
  const mkw_code_t *code = gate->code ? gate->code : &run->code;
  static uint8_t user[MKW_USER_BYTES];
  static uint8_t info[MKW_CODEWORD_MAX];
  static uint8_t codeword[MKW_CODEWORD_MAX];

  // Lay out the sector
  int header = mkw_header_bits(zone);
  int codeword_bits = MKW_PAYLOAD_BITS + MKW_Z * code->mb;
  int length = header + codeword_bits + zone->pad_len;
  int64_t last_cycle = mkw_bit_cycle(zone->ratio, length - 1);
  int total = length;
  while (mkw_bit_cycle(zone->ratio, total) == last_cycle) total++;
  sector->header_bits = header;
  sector->sector_bits = total;
  sector->t0 = gate->t + T0_DELAY;
  sector->t_last = sector->t0 + last_cycle;

  // Decide an early end
  if (gate->f != MKW_NEVER && sector->t_last >= gate->f + 2) {
    sector->status |= MKW_ST_EARLY_END;
    sector->end = gate->f + 1;
    sector->cycles = gate->f < sector->t0 ? 0 : (int)(gate->f + 2 - sector->t0);
  } else {
    sector->end = sector->t_last;
    sector->cycles = (int)last_cycle + 1;
  }

  // Take each word from its beat, or zeros
  int zeroed = 0;
  int last_index = sector->complete ? sector->beat_count - 1 : -1;
  memset(user, 0, sizeof user);
  for (int k = 0; k < MKW_DATA_BEATS; k++) {
    int64_t due = mkw_word_due(gate, k);
    sector->due[k] = due;
    sector->taken[k] = 0;
    sector->pushed[k] = k < sector->beat_count && beats[k].cycle < due && beats[k].cycle < sector->end;
    if (due > sector->end) continue;
    if (k < sector->beat_count && beats[k].cycle < due) {
      sector->taken[k] = 1;
      for (int j = 0; j < 8; j++) user[8 * k + j] = (uint8_t)(beats[k].data >> (8 * j));
    } else if (last_index >= 0 && k > last_index && beats[last_index].cycle < due) {
      zeroed = 1;
    } else {
      zeroed = 1;
      sector->status |= MKW_ST_UNDERRUN;
    }
  }

  // Build the codeword, inverting the CRC of a sector with zeroed words
  memset(info, 0, sizeof info);
  mkw_payload(user, info);
  if (zeroed)
    for (int j = 0; j < 32; j++) info[8 * MKW_USER_BYTES + j] ^= 1u;
  mkw_scramble(zone->seed, info, MKW_PAYLOAD_BITS);
  mkw_encode(code, info, codeword);

  // Assemble the sector bits
  uint8_t *bits = (uint8_t *)malloc((size_t)total);
  int shortened = mkw_shortened_bits(code);
  for (int b = 0; b < total; b++) {
    if (b < header) {
      bits[b] = (uint8_t)header_bit(zone, b);
    } else if (b < header + codeword_bits) {
      int t = b - header;
      bits[b] = codeword[t < MKW_PAYLOAD_BITS ? t : t + shortened];
    } else {
      bits[b] = (zone->pad_pattern >> ((b - header - codeword_bits) % 16)) & 1u;
    }
  }
  sector->codeword = (uint8_t *)malloc((size_t)codeword_bits);
  memcpy(sector->codeword, bits + header, (size_t)codeword_bits);

  // Split into cycles with precompensation codes
  int cycles = (int)last_cycle + 1;
  sector->count = (uint8_t *)calloc((size_t)cycles, 1);
  sector->bits = (uint8_t *)calloc((size_t)cycles, 1);
  sector->precomp = (uint32_t *)calloc((size_t)cycles, sizeof(uint32_t));
  unsigned history = 0;
  for (int b = 0; b < total; b++) {
    int64_t c = mkw_bit_cycle(zone->ratio, b);
    int lane = sector->count[c]++;
    history = ((history << 1) | bits[b]) & 0xfu;
    sector->bits[c] |= (uint8_t)(bits[b] << lane);
    sector->precomp[c] |= (uint32_t)zone->precomp[history] << (4 * lane);
  }
  free(bits);
}

// Drop a gate that finds eight queued gates or a waiting dropped gate, counting only earlier
// gates whose status is pushed after cycle t + 2; lose it when the drop counter is full
static void decide_drop(mkw_run_t *run, int g) {
  int queued = 0;
  int waiting = 0;
  int64_t cutoff = run->gate[g].t + 2;
  for (int h = 0; h < g; h++) {
    const mkw_sector_t *earlier = &run->sector[h];
    if (earlier->lost || earlier->push <= cutoff) continue;
    if (earlier->dropped) waiting++;
    else queued++;
  }
  mkw_sector_t *sector = &run->sector[g];
  sector->dropped = queued >= MKW_QUEUE_GATES || waiting > 0;
  sector->lost = waiting >= MKW_DROPS_MAX;
}

int mkw_run(mkw_run_t *run, char *message, int length) {
  int errors = 0;
  char text[256];
  int next = 0;
  int64_t previous_push = 0;
  for (int g = 0; g < run->gate_count; g++) {
    mkw_sector_t *sector = &run->sector[g];
    const mkw_gate_t *gate = &run->gate[g];
    memset(sector, 0, sizeof *sector);

    // A lost gate takes no packet and pushes no status
    decide_drop(run, g);
    if (sector->lost) {
      sector->push = MKW_NEVER;
      continue;
    }

    // Cut this gate's packet from the stream
    sector->first_beat = next;
    while (next < run->beat_count) {
      sector->beat_count++;
      if (run->beat[next++].last) {
        sector->complete = 1;
        break;
      }
    }
    const mkw_beat_t *beats = run->beat + sector->first_beat;
    if (sector->beat_count > 0) {
      int64_t earliest = gate->t + 2 > previous_push ? gate->t + 2 : previous_push;
      if (beats[0].cycle < earliest) {
        snprintf(text, sizeof text,
                 "gate %d (tag 0x%04x): first beat taken in cycle %lld, before cycle %lld", g,
                 gate->tag, (long long)beats[0].cycle, (long long)earliest);
        note(message, length, &errors, text);
      }
      if (sector->dropped) sector->status |= beats[0].user;
      else if (beats[0].user != gate->tag) sector->status |= MKW_ST_TAG_MISMATCH;
    }
    if (sector->complete) {
      sector->last_beat_cycle = beats[sector->beat_count - 1].cycle;
      if (sector->beat_count != MKW_DATA_BEATS) sector->status |= MKW_ST_LENGTH;
    } else if (sector->beat_count > MKW_DATA_BEATS) {
      sector->status |= MKW_ST_LENGTH;
    }
    if (!sector->dropped) sector->status |= gate->tag;

    // Evaluate the sector, or the refusal of an ignored, refused or dropped gate
    if (gate->accepted && !sector->dropped) {
      build_sector(run, g);
    } else {
      sector->status |= MKW_ST_REFUSED;
      if (sector->dropped) sector->status |= MKW_ST_DROPPED;
      sector->end = sector->last_beat_cycle;
    }
    if (sector->complete) {
      int64_t later = sector->last_beat_cycle > sector->end ? sector->last_beat_cycle : sector->end;
      sector->push = later + 2;
    } else {
      sector->push = MKW_NEVER;
    }
    previous_push = sector->push;
  }
  if (next < run->beat_count) {
    snprintf(text, sizeof text, "%d beats taken with no write gate to own them", run->beat_count - next);
    note(message, length, &errors, text);
  }
  return errors;
}

void mkw_run_free(mkw_run_t *run) {
  for (int g = 0; g < run->gate_count; g++) {
    free(run->sector[g].count);
    free(run->sector[g].bits);
    free(run->sector[g].precomp);
    free(run->sector[g].codeword);
    run->sector[g].count = NULL;
    run->sector[g].bits = NULL;
    run->sector[g].precomp = NULL;
    run->sector[g].codeword = NULL;
  }
}

void mkw_pins_at(const mkw_run_t *run, int64_t cycle, mkw_pins_t *pins) {
  memset(pins, 0, sizeof *pins);
  for (int g = 0; g < run->gate_count; g++) {
    const mkw_sector_t *sector = &run->sector[g];
    if (!run->gate[g].accepted || sector->dropped || sector->lost) continue;
    if (cycle < sector->t0 || cycle >= sector->t0 + sector->cycles) continue;
    int64_t c = cycle - sector->t0;
    pins->enable = 1;
    pins->count = sector->count[c];
    pins->bits = sector->bits[c];
    pins->precomp = sector->precomp[c];
  }
}

int mkw_tready_at(const mkw_run_t *run, int64_t cycle) {
  // Find the head of the queue
  int head = -1;
  for (int g = 0; g < run->gate_count; g++) {
    if (run->sector[g].lost) continue;
    if (run->gate[g].t + 2 <= cycle && cycle < run->sector[g].push) {
      head = g;
      break;
    }
  }
  if (head < 0) return 0;
  const mkw_sector_t *sector = &run->sector[head];
  if (sector->complete && sector->last_beat_cycle < cycle) return 0;
  if (!run->gate[head].accepted || sector->dropped || cycle > sector->end) return 1;

  // Count the words held in the FIFO
  const mkw_beat_t *beats = run->beat + sector->first_beat;
  int held = 0;
  for (int k = 0; k < MKW_DATA_BEATS && k < sector->beat_count; k++) {
    if (!sector->pushed[k]) continue;
    if (beats[k].cycle < cycle) held++;
    if (sector->due[k] < cycle) held--;
  }
  return held < FIFO_WORDS;
}
