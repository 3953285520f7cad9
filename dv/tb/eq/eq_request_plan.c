// Equalizer capture requests and their expected captures

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_chan.h"
#include "mk_model_front.h"

#define CYCLES_MAX 120000
#define GATES_MAX 64
#define REQUESTS_MAX 64
#define EARLY_MAX 400

// How the request of a gate is placed
enum { PLACE_NONE, PLACE_EARLY, PLACE_BEFORE_CLOSE, PLACE_AT_CLOSE, PLACE_AFTER_CLOSE, PLACE_OTHER_RECORD, PLACES };

static const char *place_names[PLACES] = {"none", "early", "one cycle before the close event",
                                          "at the close event", "after the close", "other record"};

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

typedef struct {
  int record;
  int load_cycle;
  int close_cycle;
} gate_t;

typedef struct {
  int cycle;
  int record;
  int place;
} request_t;

static cycle_t cycles[CYCLES_MAX];
static gate_t gates[GATES_MAX];
static request_t requests[REQUESTS_MAX];

static void fail(const char *text) {
  fprintf(stderr, "eq_request_plan: %s\n", text);
  exit(1);
}

static int hex_digit(char c) {
  if (c >= '0' && c <= '9') return c - '0';
  if (c >= 'a' && c <= 'f') return c - 'a' + 10;
  if (c >= 'A' && c <= 'F') return c - 'A' + 10;
  fail("bad hex digit in the stimulus");
  return 0;
}

// Read the stimulus that eq_adapt_vectors wrote
static int read_stimulus(const char *dir) {
  char name[512];
  char line[1024];
  char samples[64];
  char row[64];
  int count = 0;
  snprintf(name, sizeof name, "%s/eq_adapt_stim.txt", dir);
  FILE *file = fopen(name, "r");
  if (file == NULL) fail("cannot read the stimulus");
  while (fgets(line, sizeof line, file)) {
    if (line[0] == '#') continue;
    if (count >= CYCLES_MAX) fail("stimulus too long");
    cycle_t *slot = &cycles[count];
    if (sscanf(line, "%d %63s %d %d %d %x %d %d %d %d %d %63s %d", &slot->valid, samples,
               &slot->mark.start, &slot->mark.stop, &slot->mark.set, (unsigned *)&slot->mark.tag,
               &slot->mark.record, &slot->row_valid, &slot->row_set, &slot->row_index, &slot->row_work,
               row, &slot->adapt) != 13) {
      fail("bad stimulus line");
    }
    if (strlen(samples) != 2 * FRONT_READERS * FRONT_LANES || strlen(row) != 32) fail("bad stimulus field");

    // Samples run from reader 1 lane 7 down to reader 0 lane 0, the row from word 3 down
    for (int k = 0; k < FRONT_READERS * FRONT_LANES; k++) {
      int value = 16 * hex_digit(samples[2 * k]) + hex_digit(samples[2 * k + 1]);
      int index = FRONT_READERS * FRONT_LANES - 1 - k;
      slot->x[index / FRONT_LANES][index % FRONT_LANES] = value >= 128 ? value - 256 : value;
    }
    for (int w = 0; w < 4; w++) {
      uint32_t word = 0;
      for (int d = 0; d < 8; d++) word = 16 * word + (uint32_t)hex_digit(row[8 * w + d]);
      slot->row.word[3 - w] = word;
    }
    count++;
  }
  fclose(file);
  return count;
}

// Print a capture line in the form of the expected file
static void print_capture(FILE *file, int cycle, int record, int set, const front_eq_zone_t *values, int known,
                          int readers) {
  fprintf(file, "cap %d %d %d %d %d %d", cycle, record, set, values->g1, values->g2, known);
  for (int reader = 0; reader < readers; reader++) {
    for (int tap = 0; tap < FRONT_TAPS; tap++) fprintf(file, " %d", values->tap[reader][tap]);
  }
  fprintf(file, "\n");
}

// Run the model over the stimulus, taking the requested captures when requests are given
static int run(int count, int readers, const request_t *list, int list_count, FILE *file, int *taken) {
  static front_eq_t eq;
  front_eq_beat_t out;
  front_energy_t energy[8];
  int gate_count = 0;
  int captured = 0;
  int last_loaded = -1;
  int next_request = 0;

  front_eq_reset(&eq, readers);
  *taken = 0;
  for (int c = 0; c < count; c++) {

    // A request in cycle t sees the values after every input beat up to cycle t - 2
    while (next_request < list_count && list[next_request].cycle <= c + 1) {
      const request_t *request = &list[next_request++];
      if (request->cycle != c + 1) fail("requests out of order");
      if (eq.gate_open && !captured && eq.gate_record == request->record) {
        print_capture(file, request->cycle + 1, eq.gate_record, eq.gate_set, &eq.current, eq.values_known,
                      readers);
        captured = 1;
        (*taken)++;
      }
    }

    if (cycles[c].row_valid) {
      front_eq_row_from(&eq, cycles[c].row_index, &cycles[c].row, cycles[c].row_set, cycles[c].row_work);
    }
    if (!cycles[c].valid) continue;
    eq.adapt_enable = cycles[c].adapt;
    int energy_count = 0;
    front_eq_beat(&eq, cycles[c].x, 0, &cycles[c].mark, &out, energy, &energy_count);

    // The close presents its capture two cycles after its beat, unless a request took it
    if (eq.cap.valid) {
      if (gate_count == 0) fail("a capture before any load");
      gates[gate_count - 1].close_cycle = c + 2;
      if (file != NULL && !captured) {
        front_eq_zone_t values;
        memcpy(values.tap, eq.cap.tap, sizeof(values.tap));
        values.g1 = eq.cap.g1;
        values.g2 = eq.cap.g2;
        print_capture(file, c + 2, eq.cap.record, eq.cap.set, &values, eq.cap.known, readers);
      }
    }

    // The model loads at the beat whose successor carries the start marker
    if (eq.gate_open && eq.loaded_beat != last_loaded) {
      last_loaded = eq.loaded_beat;
      if (gate_count >= GATES_MAX) fail("too many gates");
      gates[gate_count].record = eq.gate_record;
      gates[gate_count].load_cycle = c + 1;
      gates[gate_count].close_cycle = -1;
      gate_count++;
      captured = 0;
    }
  }
  return gate_count;
}

int main(int argc, char **argv) {
  if (argc != 4) {
    fprintf(stderr, "usage: eq_request_plan CASE_DIR READERS SEED\n");
    return 2;
  }
  const char *dir = argv[1];
  int readers = atoi(argv[2]);
  uint64_t seed = strtoull(argv[3], NULL, 0);
  if (readers < 1 || readers > FRONT_READERS) fail("bad reader count");
  int count = read_stimulus(dir);

  // Find every gate's load and close without requests
  int taken = 0;
  int gate_count = run(count, readers, NULL, 0, NULL, &taken);

  // Place one request per gate, cycling through the placements
  chan_rng_t rng;
  chan_rng_seed(&rng, 0xea0c4004u ^ seed);
  int request_count = 0;
  for (int g = 0; g < gate_count; g++) {
    const gate_t *gate = &gates[g];
    int place = g % PLACES;
    if (gate->close_cycle < 0 || place == PLACE_NONE) continue;
    int close_event = gate->close_cycle - 1;
    int room = close_event - (gate->load_cycle + 3);
    if (room < 2) continue;
    int early = close_event - 2 - (int)(chan_rng_uniform(&rng) * (room < EARLY_MAX ? room - 2 : EARLY_MAX));
    request_t *request = &requests[request_count++];
    request->record = gate->record;
    request->place = place;
    switch (place) {
      case PLACE_EARLY: request->cycle = early; break;
      case PLACE_BEFORE_CLOSE: request->cycle = close_event - 1; break;
      case PLACE_AT_CLOSE: request->cycle = close_event; break;
      case PLACE_AFTER_CLOSE: request->cycle = close_event + 1 + (int)chan_rng_bits(&rng, 1); break;
      default:
        request->cycle = early;
        request->record = (gate->record + 1) % 32;
        break;
    }
  }

  // Run again with the requests and write the captures the tests expect
  char name[512];
  snprintf(name, sizeof name, "%s/eq_request.txt", dir);
  FILE *file = fopen(name, "w");
  if (file == NULL) fail("cannot write the request file");
  fprintf(file, "# generated by eq_request_plan %s %d %s\n", dir, readers, argv[3]);
  for (int r = 0; r < request_count; r++) {
    fprintf(file, "req %d %d\n", requests[r].cycle, requests[r].record);
    printf("eq_request_plan: record %d request at cycle %d, %s\n", requests[r].record, requests[r].cycle,
           place_names[requests[r].place]);
  }
  run(count, readers, requests, request_count, file, &taken);
  fprintf(file, "end\n");
  fclose(file);
  printf("eq_request_plan: %d gates, %d requests, %d captures taken by a request\n", gate_count, request_count,
         taken);
  if (taken == 0) fail("no request took a capture");
  return 0;
}
