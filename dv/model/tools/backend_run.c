// Back-end model runs

#include <stdio.h>
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_be.h"
#include "mk_model_chan.h"

#define LLR_SCALE 2.0
#define LINE_MAX_CHARS 2048
#define TRAINING_BITS 100000
#define TARGET_G1 38
#define TARGET_G2 12
#define IDENTITY_TAP 8
#define IDENTITY_GAIN 256

static ldpc_code_t code;
static be_sector_t sectors[BE_SECTORS_MAX];
static be_rec_cmd_t commands[BE_REC_CMDS_MAX];
static be_rec_result_t jobs[BE_REC_RESULTS_MAX];

// Kept samples of the following sectors: a partial-response channel at an SNR, off when zero
static double samples_snr;
static det_param_t samples_det;

static void usage(void) {
  fprintf(stderr,
          "usage: backend_run RUNFILE [--trace]\n"
          "  RUNFILE lines:\n"
          "    config SLOTS ENGINES RECOVERY_SLOTS PARAM_LATENCY COMMIT_LEAD COMMIT_QUEUE RECOVERY_HOLD\n"
          "    code DECODER_LIST\n"
          "    zone ITER_LIMIT BUDGET SECTOR_TIME COMMIT_TIME GLOBAL_COST GLOBAL_LIMIT CREDIT_CAP\n"
          "    ready MODE PERIOD SEED HOLD_UNTIL\n"
          "    sector GATE SYNC LINE_END TAG awgn EBN0 SEED\n"
          "    sector GATE SYNC LINE_END TAG llr FILE\n"
          "    train COUNT FIRST_GATE SPACING SYNC_DELAY LINE_DELAY EBN0 SEED\n"
          "    expect FORCED_MIN FORCED_MAX\n"
          "    rec CYCLE SLOT OP SET_BITS ITER_LIMIT GLOBAL_LIMIT ERASE_MODE ERASE_START ERASE_LENGTH G1 G2\n"
          "    expect_rec RESULTS DISPATCHES_MIN ABORTS_MIN\n"
          "    samples SNR SEED\n"
          "    area GLOBAL_LIMIT\n"
          "  Sectors carry no kept samples unless a samples line precedes them, so a recovery job\n"
          "  decodes the slot LLRs with no global iteration in place of a dispatch from samples.\n"
          "  With samples the engine runs global iterations on a partial-response channel of the\n"
          "  same codeword at SNR dB, with an identity equalizer and a detector fitted to it.\n"
          "  area sets the global limit of the parameter area apart from the zone's, -1 follows it.\n");
  exit(2);
}

// Kept samples of a codeword through the partial-response channel, one word per beat
static eng_samples_t *pr_samples(const uint8_t *codeword, uint64_t seed) {
  int beats = eng_beats(&code);
  int n = code.nb * code.z;
  int count = beats * ENG_LANES;
  eng_samples_t *samples = calloc(1, sizeof(eng_samples_t));
  uint8_t *bits = malloc((size_t)count);
  int *quantized = malloc(sizeof(int) * (size_t)count);
  chan_pr_t channel = {TARGET_G1, TARGET_G2, pow(10.0, -samples_snr / 20.0), 0.5, pow(10.0, -samples_snr / 20.0)};
  uint8_t prefix[2] = {0, 1};
  chan_rng_t rng;

  chan_rng_seed(&rng, seed ^ 0x5a5a5a5aull);
  for (int b = 0; b < beats; b++) {
    for (int l = 0; l < ENG_LANES; l++) {
      int j = eng_bit_of(&code, b, l);
      bits[ENG_LANES * b + l] = j < n ? codeword[j] : 0;
    }
  }
  chan_pr_run(&channel, &rng, bits, count, prefix, NULL, quantized);
  samples->readers = 1;
  samples->beats = beats;
  for (int m = 0; m < count; m++) samples->x[m / ENG_LANES][0][m % ENG_LANES] = (int8_t)quantized[m];
  free(bits);
  free(quantized);
  return samples;
}

// Detector fitted on a training run of the same channel
static void fit_detector(uint64_t seed) {
  uint8_t *bits = malloc(TRAINING_BITS);
  int *quantized = malloc(sizeof(int) * TRAINING_BITS);
  chan_pr_t channel = {TARGET_G1, TARGET_G2, pow(10.0, -samples_snr / 20.0), 0.5, pow(10.0, -samples_snr / 20.0)};
  uint8_t prefix[2] = {0, 1};
  chan_rng_t rng;

  chan_rng_seed(&rng, seed);
  for (int k = 0; k < TRAINING_BITS; k++) bits[k] = (uint8_t)chan_rng_bits(&rng, 1);
  chan_pr_run(&channel, &rng, bits, TRAINING_BITS, prefix, NULL, quantized);
  memset(&samples_det, 0, sizeof(samples_det));
  samples_det.g1 = TARGET_G1;
  samples_det.g2 = TARGET_G2;
  det_fixed_fit(&samples_det, quantized, bits, TRAINING_BITS);
  free(bits);
  free(quantized);
}

// Random payload through the encoder and BPSK with white noise, as the decoder vectors, and
// the kept samples of the same codeword when samples are on
static int *awgn_llr(double ebn0, uint64_t seed, const eng_samples_t **kept) {
  int z = code.z;
  int n = code.nb * z;
  int *llr = malloc(sizeof(int) * (size_t)n);
  double *real = malloc(sizeof(double) * (size_t)n);
  uint8_t *info = calloc((size_t)n, 1);
  uint8_t *codeword = malloc((size_t)n);
  chan_rng_t rng;

  chan_rng_seed(&rng, seed);
  for (int j = 0; j < code.k * z; j++) info[j] = j < code.payload ? (uint8_t)chan_rng_bits(&rng, 1) : 0;
  ldpc_encode(&code, info, codeword);
  ldpc_awgn_llr(&code, &rng, ldpc_sigma_for_ebn0(&code, ebn0), codeword, real);
  for (int j = 0; j < n; j++) llr[j] = ldpc_quantize_llr(real[j], LLR_SCALE);
  *kept = samples_snr > 0.0 ? pr_samples(codeword, seed) : NULL;
  free(real);
  free(info);
  free(codeword);
  return llr;
}

// Column lines "l HEX" of 6-bit LLRs, lane 0 in the low bits, columns 0 to NB - 1
static int *file_llr(const char *path) {
  FILE *file = fopen(path, "r");
  static char line[LINE_MAX_CHARS];
  int z = code.z;
  int *llr = NULL;
  int column = 0;

  if (!file) return NULL;
  llr = calloc((size_t)(code.nb * z), sizeof(int));
  while (fgets(line, sizeof line, file) && column < code.nb) {
    if (line[0] != 'l' || line[1] != ' ') continue;
    char *hex = line + 2;
    int digits = (int)strcspn(hex, " \r\n");
    if (digits != z * 6 / 4) {
      free(llr);
      fclose(file);
      return NULL;
    }
    for (int lane = 0; lane < z; lane++) {
      int value = 0;
      for (int b = 5; b >= 0; b--) {
        int position = 6 * lane + b;
        char c = hex[digits - 1 - position / 4];
        int nibble = c <= '9' ? c - '0' : (c | 0x20) - 'a' + 10;
        value = (value << 1) | ((nibble >> (position % 4)) & 1);
      }
      llr[column * z + lane] = value >= 32 ? value - 64 : value;
    }
    column++;
  }
  fclose(file);
  if (column != code.nb) {
    free(llr);
    return NULL;
  }
  return llr;
}

int main(int argc, char **argv) {
  be_cfg_t cfg;
  be_zone_t zone = {20, 10000, 5000, 600, 5000, 1, 0};
  be_result_t result;
  static char line[LINE_MAX_CHARS];
  int count = 0;
  int forced_min = 0;
  int forced_max = -1;
  int have_code = 0;
  int command_count = 0;
  int expect_results = -1;
  int expect_dispatches = 0;
  int expect_aborts = 0;
  int area_global_limit = -1;

  if (argc < 2) usage();
  memset(&cfg, 0, sizeof(cfg));
  cfg.slots = 8;
  cfg.engines = 2;
  cfg.recovery_slots = 2;
  cfg.param_latency = 8;
  cfg.commit_lead = 6;
  cfg.commit_queue = 4;
  cfg.max_cycles = 50000000;
  cfg.code = &code;
  cfg.code_valid = 1;
  cfg.rec_cmd = commands;
  cfg.rec_result = jobs;
  for (int i = 2; i < argc; i++) {
    if (!strcmp(argv[i], "--trace")) cfg.trace = 1;
    else usage();
  }

  FILE *file = fopen(argv[1], "r");
  if (!file) {
    fprintf(stderr, "backend_run: cannot read %s\n", argv[1]);
    return 2;
  }
  while (fgets(line, sizeof line, file)) {
    char key[32] = "";
    char kind[16] = "";
    char path[1024] = "";
    long a[8] = {0};
    double ebn0 = 0.0;
    unsigned long long seed = 0;
    if (sscanf(line, "%31s", key) != 1 || key[0] == '#') continue;
    if (!strcmp(key, "config")) {
      if (sscanf(line, "%*s %d %d %d %d %d %d %d", &cfg.slots, &cfg.engines, &cfg.recovery_slots,
                 &cfg.param_latency, &cfg.commit_lead, &cfg.commit_queue, &cfg.recovery_hold) != 7) goto bad;
    } else if (!strcmp(key, "code")) {
      if (sscanf(line, "%*s %1023s", path) != 1 || ldpc_code_read(&code, 256, path) ||
          ldpc_code_check(&code, line, sizeof line)) {
        fprintf(stderr, "backend_run: no code in %s\n", path);
        return 2;
      }
      code.payload = LDPC_PAYLOAD_BITS;
      have_code = 1;
    } else if (!strcmp(key, "zone")) {
      if (sscanf(line, "%*s %d %ld %ld %ld %ld %d %ld", &zone.iter_limit, &zone.budget, &zone.sector_time,
                 &zone.commit_time, &zone.global_cost, &zone.global_limit, &zone.credit_cap) != 7) goto bad;
    } else if (!strcmp(key, "ready")) {
      unsigned seed32 = 0;
      if (sscanf(line, "%*s %d %d %u %ld", &cfg.ready.mode, &cfg.ready.period, &seed32, &cfg.ready.hold_until) != 4)
        goto bad;
      cfg.ready.seed = seed32;
    } else if (!strcmp(key, "rec")) {
      be_rec_cmd_t *command = &commands[command_count];
      if (command_count >= BE_REC_CMDS_MAX) goto bad;
      memset(command, 0, sizeof(*command));
      if (sscanf(line, "%*s %ld %d %d %d %d %d %d %d %d %d %d", &command->cycle, &command->slot, &command->op,
                 &command->set_bits, &command->settings.iter_limit, &command->settings.global_limit,
                 &command->settings.erase_mode, &command->settings.erase_start, &command->settings.erase_length,
                 &command->settings.g1, &command->settings.g2) != 11)
        goto bad;
      command_count++;
    } else if (!strcmp(key, "expect_rec")) {
      if (sscanf(line, "%*s %d %d %d", &expect_results, &expect_dispatches, &expect_aborts) != 3) goto bad;
    } else if (!strcmp(key, "samples")) {
      if (sscanf(line, "%*s %lf %llu", &samples_snr, &seed) != 2) goto bad;
      if (samples_snr > 0.0) fit_detector(seed);
    } else if (!strcmp(key, "area")) {
      if (sscanf(line, "%*s %d", &area_global_limit) != 1) goto bad;
    } else if (!strcmp(key, "expect")) {
      if (sscanf(line, "%*s %d %d", &forced_min, &forced_max) != 2) goto bad;
    } else if (!strcmp(key, "sector") || !strcmp(key, "train")) {
      int train = !strcmp(key, "train");
      if (!have_code) goto bad;
      if (train) {
        if (sscanf(line, "%*s %ld %ld %ld %ld %ld %lf %llu", &a[0], &a[1], &a[2], &a[3], &a[4], &ebn0, &seed) != 7)
          goto bad;
      } else if (sscanf(line, "%*s %ld %ld %ld %ld %15s", &a[1], &a[3], &a[4], &a[5], kind) != 5) {
        goto bad;
      }
      int total = train ? (int)a[0] : 1;
      for (int k = 0; k < total; k++) {
        be_sector_t *sector;
        if (count >= BE_SECTORS_MAX) goto bad;
        sector = &sectors[count];
        memset(sector, 0, sizeof(*sector));
        sector->zone = zone;
        sector->area.iter_limit = zone.iter_limit;
        sector->area.global_limit = area_global_limit >= 0 ? area_global_limit : zone.global_limit;
        sector->area.tag = count & 0xffff;
        sector->trunc_cycle = -1;
        if (train) {
          sector->gate_cycle = a[1] + k * a[2];
          sector->sync_cycle = sector->gate_cycle + a[3];
          sector->line_end_cycle = sector->sync_cycle + a[4];
          sector->tag = count & 0xffff;
          sector->llr = awgn_llr(ebn0, seed + (uint64_t)k, &sector->samples);
        } else {
          sector->gate_cycle = a[1];
          sector->sync_cycle = a[3];
          sector->line_end_cycle = a[4];
          sector->tag = (int)a[5] & 0xffff;
          if (!strcmp(kind, "awgn")) {
            if (sscanf(line, "%*s %*d %*d %*d %*d %*s %lf %llu", &ebn0, &seed) != 2) goto bad;
            sector->llr = awgn_llr(ebn0, seed, &sector->samples);
          } else if (!strcmp(kind, "llr")) {
            if (sscanf(line, "%*s %*d %*d %*d %*d %*s %1023s", path) != 1) goto bad;
            sector->llr = file_llr(path);
            if (!sector->llr) {
              fprintf(stderr, "backend_run: cannot read LLRs from %s\n", path);
              return 2;
            }
          } else {
            goto bad;
          }
        }
        if (sector->samples) {
          sector->area.det = samples_det;
          sector->area.tap[0][IDENTITY_TAP] = IDENTITY_GAIN;
        }
        count++;
      }
    } else {
      goto bad;
    }
    continue;
  bad:
    fprintf(stderr, "backend_run: cannot parse: %s", line);
    return 2;
  }
  fclose(file);
  if (count == 0) {
    fprintf(stderr, "backend_run: no sectors\n");
    return 2;
  }

  printf("backend_run: %d sectors, SLOTS %d, ENGINES %d, RECOVERY_SLOTS %d\n", count, cfg.slots, cfg.engines,
         cfg.recovery_slots);
  cfg.rec_cmds = command_count;
  int status = be_run(&cfg, sectors, count, &result);
  if (status) {
    fprintf(stderr, "backend_run: FAIL run did not finish (%d)\n", status);
    return 1;
  }

  // Line ends and zone fields of the sectors, for a replay of the trace
  for (int i = 0; i < count && cfg.trace; i++) {
    be_sector_t *s = &sectors[i];
    printf("be: sector %d line_end %ld budget %ld sector_time %ld commit_time %ld cost %ld limit %d cap %ld\n", i,
           s->line_end_cycle, s->zone.budget, s->zone.sector_time, s->zone.commit_time, s->zone.global_cost,
           s->zone.global_limit, s->zone.credit_cap);
  }

  // Sector table
  printf("#   tag  gate      sync      dispatch  eng done      deadline  commit    status   iter glob "
         "cycles busy\n");
  for (int i = 0; i < count; i++) {
    be_sector_t *s = &sectors[i];
    printf("%-3d %-5d %-9ld %-9ld %-9ld %-3d %-9ld %-9ld %-9ld %-8s %-4d %-4d %-6ld %ld%s\n", i, s->tag,
           s->gate_cycle, s->sync_cycle, s->dispatch_cycle, s->dispatch_engine, s->done_cycle, s->deadline,
           s->commit_done, s->refused ? "REFUSED" : be_status_name(s->status), s->iterations, s->globals,
           s->cycles, s->busy_cycles, s->forced ? " forced" : "");
  }

  // Recovery commands and results
  if (command_count > 0) {
    printf("#   command  cycle     slot op set code\n");
    for (int k = 0; k < command_count; k++) {
      printf("cmd %-8d %-9ld %-4d %-2d %-3x %d\n", k, commands[k].cycle, commands[k].slot, commands[k].op,
             commands[k].set_bits, commands[k].code);
    }
    printf("#   job slot buffer tag   request   dispatch  runs done      stream commit    status iter glob cycles\n");
    for (int j = 0; j < result.rec_results; j++) {
      be_rec_result_t *job = &jobs[j];
      printf("job %-3d %-4d %-6d %-5d %-9ld %-9ld %-4d %-9ld %-6d %-9ld %-6s %-4d %-4d %ld\n", j, job->slot,
             job->buffer, sectors[job->sector].tag, job->request_cycle, job->dispatch_cycle, job->dispatches,
             job->done_cycle, job->stream_index, job->commit_done, be_status_name(job->status), job->iterations,
             job->globals, job->cycles);
    }
    printf("backend_run: recovery %d handovers, %d results, %d job dispatches, %d job aborts, %d releases\n",
           result.rec_handovers, result.rec_results, result.rec_dispatches, result.rec_aborts, result.rec_releases);
  }

  long busy_per_sector = result.committed ? result.engine_busy / result.committed : 0;
  printf("backend_run: %ld cycles, %d committed, %d forced, %d refused, OK %d, ITER %d, DEADLINE %d, "
         "pool %ld to %ld, %ld engine cycles per sector\n",
         result.cycles, result.committed, result.forced, result.refused, result.status_count[BE_OK],
         result.status_count[BE_ITER], result.status_count[BE_DEADLINE], result.pool_min, result.pool_max,
         busy_per_sector);
  if (result.out_of_order) {
    printf("backend_run: FAIL %d records committed out of order\n", result.out_of_order);
    return 1;
  }
  if ((forced_max >= 0 && result.forced > forced_max) || result.forced < forced_min) {
    printf("backend_run: FAIL %d force-ends, %d to %d expected\n", result.forced, forced_min, forced_max);
    return 1;
  }
  if (expect_results >= 0) {
    int delivered = 0;
    for (int j = 0; j < result.rec_results; j++) delivered += jobs[j].stream_index >= 0;
    if (result.rec_results != expect_results || delivered != expect_results ||
        result.rec_dispatches < expect_dispatches || result.rec_aborts < expect_aborts) {
      printf("backend_run: FAIL %d results (%d on the stream), %d dispatches, %d aborts; expected %d, at least "
             "%d and %d\n",
             result.rec_results, delivered, result.rec_dispatches, result.rec_aborts, expect_results,
             expect_dispatches, expect_aborts);
      return 1;
    }
    for (int i = 0; i < count; i++) {
      for (int j = 0; j < result.rec_results; j++) {
        long gate_end = sectors[i].line_end_cycle;
        if (jobs[j].commit_start >= 0 && jobs[j].commit_start <= gate_end && jobs[j].commit_done >= sectors[i].gate_cycle) {
          printf("backend_run: FAIL job %d is on the stream while gate %d is open\n", j, i);
          return 1;
        }
      }
    }
  }
  if (result.committed + result.refused != count) {
    printf("backend_run: FAIL %d of %d gates committed or refused\n", result.committed + result.refused, count);
    return 1;
  }
  printf("backend_run: PASS\n");
  for (int i = 0; i < count; i++) {
    free((void *)sectors[i].llr);
    free((void *)sectors[i].samples);
  }
  return 0;
}
