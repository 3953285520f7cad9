// Detector vectors from equalized generator samples

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_det.h"

#define SLOTS_MAX 40000
#define GATES_MAX 8
#define BEATS_MAX 6000
#define LINE_CHARS 512
#define SEED_CASES 0xde7c4a1
#define TAIL_HOLES 8

// Line detector input of one gate, as read_chain writes it
typedef struct {
  det_param_t param;
  int beats;
  det_beat_t beat[BEATS_MAX];
} gate_t;

typedef struct {
  det_beat_t beats[SLOTS_MAX];
  det_param_t params[GATES_MAX];
  int slots;
  int sectors;
  int valid;
  int erased;
} stream_t;

static gate_t gates[GATES_MAX];
static int gate_count;
static chan_rng_t rng;

static void fail(const char *text) {
  fprintf(stderr, "det_chain_vectors: %s\n", text);
  exit(1);
}

static int random_range(int low, int high) {
  return low + (int)(chan_rng_next(&rng) % (uint64_t)(high - low + 1));
}

// Read one gate's fields and beats
static void read_gate(const char *path, gate_t *gate) {
  static char line[LINE_CHARS];
  FILE *file = fopen(path, "r");
  int conditions = 0;
  int have_par = 0;

  if (!file) fail("cannot read a detector input file");
  memset(gate, 0, sizeof(*gate));
  while (fgets(line, sizeof line, file)) {
    det_param_t *param = &gate->param;
    if (line[0] == '#' || line[0] == '\n') continue;
    if (!strncmp(line, "par ", 4)) {
      if (sscanf(line, "par %d %d %d %d %d %d", &param->g1, &param->g2, &param->head_known, &param->pad_known,
                 &param->head, &param->pad) != 6)
        fail("unparsed par line");
      have_par = 1;
    } else if (!strncmp(line, "cond ", 5)) {
      det_cond_t *cond = &param->cond[conditions];
      if (conditions >= DET_CONDITIONS ||
          sscanf(line, "cond %d %d %d %d %d %d", &cond->p1, &cond->p2, &cond->p3, &cond->bias, &cond->weight,
                 &cond->offset) != 6)
        fail("unparsed cond line");
      conditions++;
    } else if (!strncmp(line, "beat ", 5)) {
      det_beat_t *beat = &gate->beat[gate->beats];
      char *cursor = line + 5;
      int used = 0;
      if (gate->beats >= BEATS_MAX) fail("too many beats in a gate");
      memset(beat, 0, sizeof(*beat));
      beat->valid = 1;
      if (sscanf(cursor, "%d %d%n", &beat->start, &beat->stop, &used) != 2) fail("unparsed beat line");
      cursor += used;
      for (int l = 0; l < DET_LANES; l++) {
        if (sscanf(cursor, " %d:%d%n", &beat->y[l], &beat->erase[l], &used) != 2) fail("unparsed beat lane");
        cursor += used;
      }
      gate->beats++;
    } else {
      fail("unknown line in a detector input file");
    }
  }
  fclose(file);
  if (!have_par || conditions != DET_CONDITIONS || gate->beats < 2) fail("incomplete detector input");
  if (!gate->beat[0].start || !gate->beat[gate->beats - 1].stop) fail("a gate does not run from start to stop");
}

// A hole carries random fields, which the detector must ignore
static void push_hole(stream_t *stream) {
  det_beat_t *hole;
  if (stream->slots >= SLOTS_MAX) fail("stream too long");
  hole = &stream->beats[stream->slots++];
  memset(hole, 0, sizeof(*hole));
  hole->start = random_range(0, 1);
  hole->stop = random_range(0, 1);
  for (int l = 0; l < DET_LANES; l++) {
    hole->erase[l] = random_range(0, 1);
    hole->y[l] = random_range(-128, 127);
    hole->apriori[l] = random_range(-32, 31);
  }
}

static void push_beat(stream_t *stream, const det_beat_t *beat, double gap) {
  while (chan_rng_uniform(&rng) < gap) push_hole(stream);
  if (stream->slots >= SLOTS_MAX) fail("stream too long");
  stream->beats[stream->slots++] = *beat;
  stream->valid++;
  for (int l = 0; l < DET_LANES; l++) stream->erased += beat->erase[l];
}

// Run the model over the stream and write the three files of the case
static void write_case(const char *folder, const char *name, stream_t *stream, int *llr) {
  for (int i = 0; i < TAIL_HOLES; i++) push_hole(stream);
  if (det_fixed_run(stream->beats, stream->slots, stream->params, stream->sectors, llr))
    fail("the detector model refused a stream");
  if (det_case_write(folder, name, "det_chain_vectors", stream->beats, stream->slots, stream->params,
                     stream->sectors, llr))
    fail("cannot write a vector case");
  printf("det_chain_vectors: %s: %d slots, %d valid beats, %d sectors, %d erased bits\n", name, stream->slots,
         stream->valid, stream->sectors, stream->erased);
}

int main(int argc, char **argv) {
  static stream_t stream;
  static int llr[SLOTS_MAX * DET_LANES];
  static int decision[GATES_MAX][BEATS_MAX * DET_LANES];
  char path[1024];
  FILE *list;

  if (argc < 3 || argc - 2 > GATES_MAX) {
    fprintf(stderr, "usage: det_chain_vectors FOLDER GATE.det...\n");
    return 2;
  }
  for (int i = 2; i < argc; i++) read_gate(argv[i], &gates[gate_count++]);
  snprintf(path, sizeof path, "%s/cases.txt", argv[1]);
  if (!(list = fopen(path, "w"))) fail("cannot write cases.txt");
  chan_rng_seed(&rng, SEED_CASES);

  // Every gate back to back at full rate, the line's own flags, no a priori
  memset(&stream, 0, sizeof(stream));
  for (int g = 0; g < gate_count; g++) {
    stream.params[stream.sectors++] = gates[g].param;
    for (int b = 0; b < gates[g].beats; b++) push_beat(&stream, &gates[g].beat[b], 0.0);
  }
  write_case(argv[1], "chain_full", &stream, llr);
  fprintf(list, "chain_full\n");

  // Keep the full-rate decisions as the signs of a later a priori
  {
    int t = 0;
    for (int g = 0; g < gate_count; g++) {
      for (int b = 0; b < gates[g].beats; b++, t++) {
        for (int l = 0; l < DET_LANES; l++) decision[g][8 * b + l] = llr[8 * t + l] < 0;
      }
    }
  }

  // Holes before three beats in ten, random a priori and three percent more erasures
  memset(&stream, 0, sizeof(stream));
  for (int g = 0; g < gate_count; g++) {
    stream.params[stream.sectors++] = gates[g].param;
    for (int b = 0; b < gates[g].beats; b++) {
      det_beat_t beat = gates[g].beat[b];
      for (int l = 0; l < DET_LANES; l++) {
        beat.apriori[l] = random_range(-32, 31);
        if (chan_rng_uniform(&rng) < 0.03) beat.erase[l] = 1;
      }
      push_beat(&stream, &beat, 0.3);
    }
  }
  write_case(argv[1], "chain_gaps", &stream, llr);
  fprintf(list, "chain_gaps\n");

  // The first gate with a priori from the full-rate decisions, one in ten wrong, a burst of
  // 400 erased bits and holes before one beat in ten
  memset(&stream, 0, sizeof(stream));
  stream.params[stream.sectors++] = gates[0].param;
  for (int b = 0; b < gates[0].beats; b++) {
    det_beat_t beat = gates[0].beat[b];
    for (int l = 0; l < DET_LANES; l++) {
      int magnitude = random_range(0, 31);
      int wrong = chan_rng_uniform(&rng) < 0.1;
      int bit = 8 * b + l;
      beat.apriori[l] = (decision[0][bit] ^ wrong) ? -magnitude : magnitude;
      if (bit >= 20000 && bit < 20400) beat.erase[l] = 1;
    }
    push_beat(&stream, &beat, 0.1);
  }
  write_case(argv[1], "chain_apriori", &stream, llr);
  fprintf(list, "chain_apriori\n");

  fclose(list);
  return 0;
}
