// Servo stream vectors from generated wedges

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_servo.h"

#define WORDS_MAX 200000
#define GATES_MAX 64
#define LINE_MAX_CHARS 512
#define RANDOM_SPACING 64

static int8_t samples[WORDS_MAX][MKS_LANES];

typedef struct {
  long start;
  long stop;
  int set;
  uint16_t tag;
  mks_result_t result;
} gate_t;

static gate_t gates[GATES_MAX];
static mks_offer_t offers[GATES_MAX];
static int offer_gate[GATES_MAX];
static long hold_until;

static void usage(void) {
  fprintf(stderr,
          "usage: servo_vectors PREFIX [always|hold=CYCLE|random]\n"
          "  reads PREFIX.samples, PREFIX.truth and PREFIX.zone from dv/gen/servo.py and writes\n"
          "  PREFIX.expect; cycle 0 is the reset rise, gate f has set f mod 16 and tag 0x5000 + f\n");
  exit(2);
}

static FILE *open_part(const char *prefix, const char *suffix, const char *mode) {
  char name[LINE_MAX_CHARS];
  snprintf(name, sizeof name, "%s%s", prefix, suffix);
  FILE *file = fopen(name, mode);
  if (file == NULL) {
    fprintf(stderr, "servo_vectors: cannot open %s\n", name);
    exit(2);
  }
  return file;
}

static int ready_always(long cycle, void *context) {
  (void)cycle;
  (void)context;
  return 1;
}

static int ready_hold(long cycle, void *context) {
  (void)context;
  return cycle >= hold_until;
}

// Parse 32 hex digits into two 64-bit halves
static int parse_row(const char *text, uint64_t row[2]) {
  char high[17];
  char low[17];
  if (strlen(text) < 32) return -1;
  memcpy(high, text, 16);
  high[16] = 0;
  memcpy(low, text + 16, 16);
  low[16] = 0;
  char *end;
  row[1] = strtoull(high, &end, 16);
  if (*end != 0) return -1;
  row[0] = strtoull(low, &end, 16);
  if (*end != 0) return -1;
  return 0;
}

int main(int argc, char **argv) {
  if (argc < 2 || argc > 3) usage();
  const char *prefix = argv[1];
  const char *mode = argc == 3 ? argv[2] : "always";
  int random_ready = 0;
  int (*ready)(long, void *) = ready_always;
  if (strncmp(mode, "hold=", 5) == 0) {
    hold_until = strtol(mode + 5, NULL, 0);
    ready = ready_hold;
  } else if (strcmp(mode, "random") == 0) {
    random_ready = 1;
  } else if (strcmp(mode, "always") != 0) {
    usage();
  }
  char line[LINE_MAX_CHARS];

  // Read the samples
  FILE *file = open_part(prefix, ".samples", "r");
  long words = 0;
  while (fgets(line, sizeof line, file)) {
    if (line[0] == '#') continue;
    char *end;
    uint64_t word = strtoull(line, &end, 16);
    if (end == line || words >= WORDS_MAX) {
      fprintf(stderr, "servo_vectors: bad sample line %ld\n", words);
      return 2;
    }
    for (int i = 0; i < MKS_LANES; i++) samples[words][i] = (int8_t)(uint8_t)(word >> (8 * i));
    words++;
  }
  fclose(file);

  // Read the gates
  file = open_part(prefix, ".truth", "r");
  int gate_count = 0;
  while (fgets(line, sizeof line, file)) {
    if (line[0] == '#') continue;
    int index;
    if (gate_count >= GATES_MAX) {
      fprintf(stderr, "servo_vectors: more than %d gates\n", GATES_MAX);
      return 2;
    }
    gate_t *gate = &gates[gate_count];
    if (sscanf(line, "%d %ld %ld", &index, &gate->start, &gate->stop) != 3 || index != gate_count) {
      fprintf(stderr, "servo_vectors: bad truth line: %s", line);
      return 2;
    }
    gate->set = gate_count & 0xf;
    gate->tag = (uint16_t)(0x5000 + gate_count);
    gate_count++;
  }
  fclose(file);
  if (gate_count == 0) {
    fprintf(stderr, "servo_vectors: no gate in %s.truth\n", prefix);
    return 2;
  }

  // Read rows 28 and 29
  file = open_part(prefix, ".zone", "r");
  uint64_t rows[2][2];
  int row_count = 0;
  while (fgets(line, sizeof line, file)) {
    if (line[0] == '#') continue;
    line[strcspn(line, "\r\n")] = 0;
    if (row_count < 2 && parse_row(line, rows[row_count]) == 0) row_count++;
  }
  fclose(file);
  if (row_count != 2) {
    fprintf(stderr, "servo_vectors: %s.zone needs two rows\n", prefix);
    return 2;
  }
  mks_fields_t fields;
  mks_fields_unpack(&fields, rows[0], rows[1]);

  // Demodulate each gate
  int misses = 0;
  int truncs = 0;
  int frame_count = 0;
  mks_input_t input = {(const int8_t(*)[MKS_LANES])samples, words, 0};
  for (int f = 0; f < gate_count; f++) {
    gate_t *gate = &gates[f];
    if (f > 0 && gate->start <= gates[f - 1].stop) {
      fprintf(stderr, "servo_vectors: gate %d overlaps the previous gate\n", f);
      return 2;
    }
    input.start = gate->start;
    mks_demod(&fields, &input, gate->stop - gate->start, gate->tag, gate->set,
              (uint32_t)gate->start, &gate->result);
    mks_result_t *r = &gate->result;
    if (r->kind == MKS_MISS) {
      misses++;
      printf("servo_vectors: gate %d no mark\n", f);
      continue;
    }
    if (r->kind == MKS_TRUNC) {
      truncs++;
      printf("servo_vectors: gate %d mark at word %d, truncated\n", f, r->mark);
      continue;
    }
    double pes;
    double qpes;
    mks_exact_ratios(&fields, &input, r->mark, &pes, &qpes);
    printf("servo_vectors: gate %d phase %d mark %d track %u sector %u pes %.4f (exact %.4f) "
           "qpes %.4f (exact %.4f)\n",
           f, r->phase, r->mark, r->track, r->sector, r->pes / 16384.0, pes, r->qpes / 16384.0,
           qpes);
    offers[frame_count].offer = gate->start + r->last + MKS_RESULT_WORDS;
    offer_gate[frame_count] = f;
    if (random_ready && frame_count > 0 &&
        offers[frame_count].offer - offers[frame_count - 1].offer < RANDOM_SPACING) {
      fprintf(stderr, "servo_vectors: frames %d and %d too close for random ready\n",
              frame_count - 1, frame_count);
      return 2;
    }
    frame_count++;
  }

  // Run the stream
  long until = words + 100000;
  int drops = mks_stream(offers, frame_count, ready, NULL, until);
  for (int i = 0; i < frame_count; i++) {
    if (!offers[i].dropped && offers[i].last_word < 0) {
      fprintf(stderr, "servo_vectors: frame of gate %d never leaves\n", offer_gate[i]);
      return 2;
    }
  }

  // Write the expected stream
  file = open_part(prefix, ".expect", "w");
  fprintf(file, "# generated by servo_vectors %s %s\n", prefix, mode);
  fprintf(file, "# gate INDEX START STOP SET TAG KIND(0 frame 1 miss 2 truncated) MARK PHASE\n");
  for (int f = 0; f < gate_count; f++) {
    gate_t *gate = &gates[f];
    fprintf(file, "gate %d %ld %ld %d %u %d %d %d\n", f, gate->start, gate->stop, gate->set,
            gate->tag, (int)gate->result.kind, gate->result.mark, gate->result.phase);
  }
  fprintf(file, "# frame GATE FIRST_WORD_CYCLE(-1 when ready is random) WORD0 .. WORD5\n");
  for (int i = 0; i < frame_count; i++) {
    if (offers[i].dropped) continue;
    const mks_result_t *r = &gates[offer_gate[i]].result;
    fprintf(file, "frame %d %ld", offer_gate[i], random_ready ? -1L : offers[i].first_word);
    for (int w = 0; w < MKS_FRAME_WORDS; w++) fprintf(file, " %08x", r->word[w]);
    fprintf(file, "\n");
  }
  fprintf(file, "# count DROP MISS TRUNCATED\ncount %d %d %d\nend\n", drops, misses, truncs);
  fclose(file);
  printf("servo_vectors: %d gate(s), %d frame(s) out, %d dropped, %d missed, %d truncated, "
         "ready %s, written %s.expect\n",
         gate_count, frame_count - drops, drops, misses, truncs, mode, prefix);
  return 0;
}
