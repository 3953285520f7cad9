// Soft detector test vectors

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_det.h"

#define MAX_SLOTS 8192
#define MAX_SECTORS 16
#define TRAINING_BITS 60000
#define CASES_SEED 0xde7ec7

typedef struct {
  det_beat_t beats[MAX_SLOTS];
  det_param_t params[MAX_SECTORS];
  int slots;
  int sectors;
} stream_t;

// How one sector is sent
typedef struct {
  chan_pr_t channel;
  int codeword_beats;
  int head_known;
  int pad_known;
  double gap;
  int apriori;
  double erase;
  int junk_beats;
  int random_fields;
} sector_cfg_t;

static chan_rng_t rng;

static int random_range(int low, int high) {
  return low + (int)(chan_rng_next(&rng) % (uint64_t)(high - low + 1));
}

static void random_fields(det_beat_t *beat) {
  beat->start = random_range(0, 1);
  beat->stop = random_range(0, 1);
  for (int l = 0; l < DET_LANES; l++) {
    beat->erase[l] = random_range(0, 1);
    beat->y[l] = random_range(-128, 127);
    beat->apriori[l] = random_range(-32, 31);
  }
}

// Insert holes ahead of a valid beat
static void push_beat(stream_t *stream, const det_beat_t *beat, double gap) {
  while (chan_rng_uniform(&rng) < gap && stream->slots < MAX_SLOTS - 1) {
    det_beat_t *hole = &stream->beats[stream->slots++];
    memset(hole, 0, sizeof(*hole));
    random_fields(hole);
  }
  if (stream->slots >= MAX_SLOTS) {
    fprintf(stderr, "det_vectors: stream too long\n");
    exit(1);
  }
  stream->beats[stream->slots++] = *beat;
}

// Fit condition fields on a training run of the same channel
static void fit_param(det_param_t *param, const chan_pr_t *channel) {
  static uint8_t bits[TRAINING_BITS];
  static int y[TRAINING_BITS];
  uint8_t prefix[2] = {0, 1};

  for (int k = 0; k < TRAINING_BITS; k++) bits[k] = (uint8_t)chan_rng_bits(&rng, 1);
  chan_pr_run(channel, &rng, bits, TRAINING_BITS, prefix, NULL, y);
  param->g1 = channel->g1;
  param->g2 = channel->g2;
  det_fixed_fit(param, y, bits, TRAINING_BITS);
}

static void add_sector(stream_t *stream, const sector_cfg_t *cfg) {
  int total = 4 + 8 * cfg->codeword_beats + 8 + 8 * cfg->junk_beats;
  uint8_t *bits = malloc((size_t)total);
  int *y = malloc(sizeof(int) * (size_t)total);
  uint8_t prefix[2];
  det_param_t *param = &stream->params[stream->sectors++];

  // Draw bits and send them through the target
  prefix[0] = (uint8_t)chan_rng_bits(&rng, 1);
  prefix[1] = (uint8_t)chan_rng_bits(&rng, 1);
  for (int k = 0; k < total; k++) bits[k] = (uint8_t)chan_rng_bits(&rng, 1);
  chan_pr_run(&cfg->channel, &rng, bits, total, prefix, NULL, y);

  // Set the parameters of the sector
  if (cfg->random_fields) {
    param->g1 = random_range(-128, 127);
    param->g2 = random_range(-128, 127);
    for (int c = 0; c < DET_CONDITIONS; c++) {
      det_cond_t *cond = &param->cond[c];
      cond->p1 = random_range(-64, 63);
      cond->p2 = random_range(-64, 63);
      cond->p3 = random_range(-64, 63);
      cond->bias = random_range(-32, 31);
      cond->weight = random_range(0, 255);
      cond->offset = random_range(0, 31);
    }
    for (int k = 0; k < total; k++) y[k] = random_range(-128, 127);
  } else {
    fit_param(param, &cfg->channel);
  }
  param->head_known = cfg->head_known;
  param->pad_known = cfg->pad_known;
  param->head = bits[3] | bits[2] << 1 | bits[1] << 2 | bits[0] << 3;
  param->pad = 0;
  for (int l = 0; l < 8; l++) param->pad |= bits[4 + 8 * cfg->codeword_beats + l] << l;

  // Emit the codeword beats, the stop beat and any beats after it
  for (int b = 0; b < cfg->codeword_beats + 1 + cfg->junk_beats; b++) {
    det_beat_t beat;
    memset(&beat, 0, sizeof(beat));
    beat.valid = 1;
    beat.start = b == 0;
    beat.stop = b == cfg->codeword_beats;
    for (int l = 0; l < DET_LANES; l++) {
      int k = 4 + 8 * b + l;
      beat.y[l] = y[k];
      beat.erase[l] = chan_rng_uniform(&rng) < cfg->erase;
      if (cfg->apriori == 1) {
        beat.apriori[l] = random_range(-32, 31);
      } else if (cfg->apriori == 2) {
        int magnitude = random_range(0, 31);
        int wrong = chan_rng_uniform(&rng) < 0.1;
        beat.apriori[l] = (bits[k] ^ wrong) ? -magnitude : magnitude;
      }
    }
    push_beat(stream, &beat, cfg->gap);
  }
  free(bits);
  free(y);
}

static int write_case(const char *folder, const char *name, stream_t *stream) {
  int *llr = calloc((size_t)stream->slots * DET_LANES + 8 * DET_LANES, sizeof(int));
  int valid_beats = 0;

  // Close with holes so the last windows see the end of the stream
  for (int i = 0; i < 8 && stream->slots < MAX_SLOTS; i++) {
    det_beat_t *hole = &stream->beats[stream->slots++];
    memset(hole, 0, sizeof(*hole));
    random_fields(hole);
  }
  if (det_fixed_run(stream->beats, stream->slots, stream->params, stream->sectors, llr)) {
    fprintf(stderr, "det_vectors: case %s has a beat before its first start\n", name);
    return -1;
  }
  if (det_case_write(folder, name, "det_vectors", stream->beats, stream->slots, stream->params, stream->sectors,
                     llr))
    return -1;
  for (int t = 0; t < stream->slots; t++) valid_beats += stream->beats[t].valid != 0;
  printf("det_vectors: %s: %d slots, %d valid beats, %d sectors\n", name, stream->slots, valid_beats,
         stream->sectors);
  free(llr);
  return 0;
}

int main(int argc, char **argv) {
  static stream_t stream;
  char path[1024];
  FILE *list;
  const chan_pr_t white = {32, 8, 0.35, 0.0, 0.0};
  const chan_pr_t coloured = {38, 12, 0.25, 0.5, 0.2};

  if (argc != 2) {
    fprintf(stderr, "usage: det_vectors FOLDER\n");
    return 2;
  }
  snprintf(path, sizeof(path), "%s/cases.txt", argv[1]);
  if (!(list = fopen(path, "w"))) {
    fprintf(stderr, "det_vectors: cannot write %s\n", path);
    return 1;
  }
  chan_rng_seed(&rng, CASES_SEED);

  // Run full rate on the ideal target
  memset(&stream, 0, sizeof(stream));
  for (int s = 0; s < 3; s++) add_sector(&stream, &(sector_cfg_t){white, 40, 1, 1, 0.0, 0, 0.0, 0, 0});
  if (write_case(argv[1], "ideal_full", &stream)) return 1;
  fprintf(list, "ideal_full\n");

  // Add gaps, a priori values and erasures
  memset(&stream, 0, sizeof(stream));
  for (int s = 0; s < 3; s++) add_sector(&stream, &(sector_cfg_t){white, 40, 1, 1, 0.3, 2, 0.03, 0, 0});
  if (write_case(argv[1], "ideal_gaps", &stream)) return 1;
  fprintf(list, "ideal_gaps\n");

  // Switch parameters between back-to-back sectors
  memset(&stream, 0, sizeof(stream));
  {
    const chan_pr_t targets[4] = {{32, 8, 0.3, 0.0, 0.0}, {0, 0, 0.4, 0.0, 0.0}, {48, 16, 0.25, 0.3, 0.1},
                                  {-10, 20, 0.3, 0.0, 0.0}};
    for (int s = 0; s < 4; s++) {
      add_sector(&stream, &(sector_cfg_t){targets[s], 24 + 5 * s, s & 1, (s >> 1) & 1, 0.05, 1, 0.0,
                                          s == 1 ? 3 : 0, 0});
    }
  }
  if (write_case(argv[1], "params_b2b", &stream)) return 1;
  fprintf(list, "params_b2b\n");

  // Send data-dependent coloured noise
  memset(&stream, 0, sizeof(stream));
  for (int s = 0; s < 2; s++) add_sector(&stream, &(sector_cfg_t){coloured, 64, 1, 1, 0.1, 0, 0.01, 0, 0});
  if (write_case(argv[1], "channel_dd", &stream)) return 1;
  fprintf(list, "channel_dd\n");

  // Drive random fields to reach every clamp
  memset(&stream, 0, sizeof(stream));
  for (int s = 0; s < 4; s++) {
    add_sector(&stream, &(sector_cfg_t){white, random_range(1, 40), random_range(0, 1), random_range(0, 1), 0.2, 1,
                                        0.1, random_range(0, 2), 1});
  }
  if (write_case(argv[1], "random_fields", &stream)) return 1;
  fprintf(list, "random_fields\n");

  // Pack short sectors into one window
  memset(&stream, 0, sizeof(stream));
  for (int s = 0; s < 8; s++) {
    add_sector(&stream, &(sector_cfg_t){white, 1 + s % 3, 1, s & 1, s < 4 ? 0.0 : 0.3, 2, 0.0, s % 2, 0});
  }
  if (write_case(argv[1], "short_sectors", &stream)) return 1;
  fprintf(list, "short_sectors\n");

  // Run one long sector at full rate
  memset(&stream, 0, sizeof(stream));
  add_sector(&stream, &(sector_cfg_t){coloured, 600, 1, 1, 0.0, 0, 0.0, 0, 0});
  if (write_case(argv[1], "long_sector", &stream)) return 1;
  fprintf(list, "long_sector\n");

  // Run near the decoder threshold, where few LLRs saturate
  memset(&stream, 0, sizeof(stream));
  {
    const chan_pr_t noisy = {32, 8, 0.6, 0.0, 0.0};
    for (int s = 0; s < 3; s++) add_sector(&stream, &(sector_cfg_t){noisy, 60, 1, 1, 0.0, 2, 0.0, 0, 0});
  }
  if (write_case(argv[1], "ideal_noisy", &stream)) return 1;
  fprintf(list, "ideal_noisy\n");

  memset(&stream, 0, sizeof(stream));
  {
    const chan_pr_t noisy = {38, 12, 0.45, 0.5, 0.3};
    for (int s = 0; s < 3; s++) add_sector(&stream, &(sector_cfg_t){noisy, 60, 1, 1, 0.15, 1, 0.02, 1, 0});
  }
  if (write_case(argv[1], "channel_noisy", &stream)) return 1;
  fprintf(list, "channel_noisy\n");

  fclose(list);
  return 0;
}
