// LDPC decoder test vectors

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_ldpc.h"

#define LLR_SCALE 2.0
#define MAX_LAYER_BEGINS (LDPC_MB_MAX * 256)

typedef struct {
  const char *code_path;
  const char *out_path;
  int z;
  int random_mb;
  int random_nb;
  int info_bits;
  int cases;
  int reverse;
  uint64_t seed;
} options_t;

static void usage(void) {
  fprintf(stderr,
          "usage: ldpc_vectors (--code FILE | --random MB NB) --out FILE [--z Z] [--info-bits N]\n"
          "                    [--cases N] [--seed S] [--reverse]\n");
  exit(2);
}

static void parse(int argc, char **argv, options_t *opt) {
  memset(opt, 0, sizeof(*opt));
  opt->z = 256;
  opt->info_bits = LDPC_PAYLOAD_BITS;
  opt->cases = 16;
  opt->seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--code") && i + 1 < argc) {
      opt->code_path = argv[++i];
    } else if (!strcmp(argv[i], "--random") && i + 2 < argc) {
      opt->random_mb = atoi(argv[++i]);
      opt->random_nb = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--out") && i + 1 < argc) {
      opt->out_path = argv[++i];
    } else if (!strcmp(argv[i], "--z") && i + 1 < argc) {
      opt->z = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--info-bits") && i + 1 < argc) {
      opt->info_bits = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--cases") && i + 1 < argc) {
      opt->cases = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--seed") && i + 1 < argc) {
      opt->seed = strtoull(argv[++i], NULL, 0);
    } else if (!strcmp(argv[i], "--reverse")) {
      opt->reverse = 1;
    } else {
      usage();
    }
  }
  if ((!opt->code_path && !opt->random_mb) || !opt->out_path || opt->cases < 1) usage();
}

// Reverse the block order inside every layer to force stalls
static void reverse_layers(ldpc_code_t *code) {
  for (int r = 0; r < code->mb; r++) {
    int low = code->layer_start[r];
    int high = code->layer_start[r + 1] - 1;
    while (low < high) {
      int column = code->column[low];
      int shift = code->shift[low];
      code->column[low] = code->column[high];
      code->shift[low] = code->shift[high];
      code->column[high] = column;
      code->shift[high] = shift;
      low++;
      high--;
    }
  }
}

// Print count fields of width bits each as one hex number, field 0 lowest
static void print_packed(FILE *file, const char *key, const int *values, int count, int width) {
  int digits = (count * width + 3) / 4;
  fprintf(file, "%s ", key);
  for (int d = digits - 1; d >= 0; d--) {
    int nibble = 0;
    for (int b = 3; b >= 0; b--) {
      int position = 4 * d + b;
      int field = position / width;
      int bit = field < count ? (values[field] >> (position % width)) & 1 : 0;
      nibble = (nibble << 1) | bit;
    }
    fputc("0123456789abcdef"[nibble], file);
  }
  fputc('\n', file);
}

// APP values of every column, 8 bits per lane
static void print_app(FILE *file, const char *key, const ldpc_code_t *code, const int *app) {
  int values[LDPC_Z_MAX];
  for (int col = 0; col < code->nb; col++) {
    for (int i = 0; i < code->z; i++) values[i] = app[col * code->z + i] & 0xff;
    print_packed(file, key, values, code->z, 8);
  }
}

// A converged stop must leave a codeword
static int check_stop(const ldpc_code_t *code, const ldpc_fixed_result_t *result, const uint8_t *decision) {
  if (result->converged && ldpc_syndrome_weight(code, decision) != 0) {
    fprintf(stderr, "ldpc_vectors: FAIL converged stop with a non-zero syndrome\n");
    return 1;
  }
  return 0;
}

int main(int argc, char **argv) {
  options_t opt;
  static ldpc_code_t code;
  char message[128];
  const double ebn0_db[] = {4.2, 3.7, 3.5, 2.8, 3.6, 3.7, 3.9, 0.0};
  const int limits[] = {20, 20, 20, 6, 20, 1, 0, 3};
  const int resumes[12] = {0, 0, 0, 1, 0, 2, 0, 0, 0, 0, 0, 0};
  ldpc_fixed_state_t *state = ldpc_fixed_state_new();

  parse(argc, argv, &opt);
  if (opt.code_path ? ldpc_code_read(&code, opt.z, opt.code_path)
                    : ldpc_code_random(&code, opt.z, opt.random_mb, opt.random_nb, 3, 5, opt.seed)) {
    fprintf(stderr, "ldpc_vectors: no code\n");
    return 1;
  }
  if (ldpc_code_check(&code, message, sizeof(message))) {
    fprintf(stderr, "ldpc_vectors: code rejected: %s\n", message);
    return 1;
  }
  code.payload = opt.info_bits < ldpc_info_bits(&code) ? opt.info_bits : ldpc_info_bits(&code);
  if (opt.reverse) reverse_layers(&code);

  FILE *file = fopen(opt.out_path, "w");
  if (!file) {
    fprintf(stderr, "ldpc_vectors: cannot write %s\n", opt.out_path);
    return 1;
  }
  int z = code.z;
  int n = code.nb * z;
  int *llr = malloc(sizeof(int) * (size_t)n);
  int *app = malloc(sizeof(int) * (size_t)n);
  double *real = malloc(sizeof(double) * (size_t)n);
  uint8_t *info = calloc((size_t)n, 1);
  uint8_t *codeword = malloc((size_t)n);
  uint8_t *decision = malloc((size_t)n);
  int column_values[LDPC_Z_MAX];
  static long layer_begin[MAX_LAYER_BEGINS];
  chan_rng_t rng;

  // Write the code
  fprintf(file, "# Generated by ldpc_vectors");
  for (int i = 1; i < argc; i++) fprintf(file, " %s", argv[i]);
  fprintf(file, ", do not edit\n");
  fprintf(file, "code %d %d %d %d %d\n", z, code.mb, code.nb, opt.info_bits, code.blocks);
  for (int b = 0; b < code.blocks; b++) {
    int last = b + 1 == code.blocks || code.layer[b + 1] != code.layer[b];
    fprintf(file, "e %05x\n", (unsigned)(code.column[b] | (code.shift[b] << 8) | (last << 16)));
  }

  chan_rng_seed(&rng, opt.seed);
  for (int c = 0; c < opt.cases; c++) {
    int kind = c % 12;
    int limit = kind < 8 ? limits[kind] : 20;
    double ebn0 = kind < 8 ? ebn0_db[kind] : 3.6;
    ldpc_fixed_cfg_t cfg = {limit, 0, layer_begin, MAX_LAYER_BEGINS};

    // Make the channel LLRs of a random codeword, or plain noise
    for (int j = 0; j < code.k * z; j++) info[j] = j < code.payload ? (uint8_t)chan_rng_bits(&rng, 1) : 0;
    ldpc_encode(&code, info, codeword);
    if (ldpc_syndrome_weight(&code, codeword)) {
      fprintf(stderr, "ldpc_vectors: encoder failed\n");
      return 1;
    }
    if (ebn0 > 0.0) {
      ldpc_awgn_llr(&code, &rng, ldpc_sigma_for_ebn0(&code, ebn0), codeword, real);
      for (int j = 0; j < n; j++) llr[j] = ldpc_quantize_llr(real[j], LLR_SCALE);
    } else {
      for (int j = 0; j < n; j++) llr[j] = (int)chan_rng_bits(&rng, 6) - 32;
    }

    // Fill the shortened bits with noise, which the decoder must ignore
    for (int j = code.payload; j < code.k * z; j++) llr[j] = (int)chan_rng_bits(&rng, 6) - 32;

    // Abort inside the busy window, on a layer's first read, just before one, or at once
    ldpc_fixed_load(&code, state, llr);
    ldpc_fixed_result_t result = ldpc_fixed_run(&code, &cfg, state, 0, decision);
    if (kind >= 8) {
      int pick = 1 + (int)(chan_rng_next(&rng) % (uint64_t)(result.layer_begins - 1));
      if (kind == 8) cfg.abort_cycle = 1 + (long)(chan_rng_next(&rng) % (uint64_t)(result.done_cycle - 3));
      if (kind == 9) cfg.abort_cycle = layer_begin[pick];
      if (kind == 10) cfg.abort_cycle = layer_begin[pick] - 1;
      if (kind == 11) cfg.abort_cycle = 1;
      ldpc_fixed_load(&code, state, llr);
      result = ldpc_fixed_run(&code, &cfg, state, 0, decision);
    }

    fprintf(file, "case %d %d %ld\n", c, limit, cfg.abort_cycle);
    for (int col = 0; col < code.nb; col++) {
      for (int i = 0; i < z; i++) column_values[i] = llr[col * z + i] & 0x3f;
      print_packed(file, "l", column_values, z, 6);
    }
    if (result.aborted) {
      fprintf(file, "a %ld\n", result.abort_done_cycle);
      printf("ldpc_vectors: case %d limit %d abort %ld: abort-done %ld\n", c, limit, cfg.abort_cycle,
             result.abort_done_cycle);
    } else {
      for (int col = 0; col < code.k; col++) {
        for (int i = 0; i < z; i++) column_values[i] = decision[col * z + i];
        print_packed(file, "d", column_values, z, 1);
      }
      if (resumes[kind]) print_app(file, "v", &code, state->app);
      fprintf(file, "r %d %d %ld\n", result.iterations, result.converged, result.done_cycle);
      if (check_stop(&code, &result, decision)) return 1;

      int errors = 0;
      for (int j = 0; j < code.payload; j++) errors += decision[j] != codeword[j];
      printf("ldpc_vectors: case %d limit %d abort %ld: iterations %d converged %d %s %ld, "
             "%.1f cycles per iteration, %ld stall cycles, %ld bypass reads, %d bit errors\n",
             c, limit, cfg.abort_cycle, result.iterations, result.converged,
             result.aborted ? "abort-done" : "done", result.aborted ? result.abort_done_cycle : result.done_cycle,
             result.iteration_cycles, result.stall_cycles, result.bypass_reads, errors);

      // Resume with kept messages after a new channel pass: APP - old + new, clamped
      for (int pass = 0; pass < resumes[kind]; pass++) {
        ldpc_fixed_cfg_t resume_cfg = {20, 0, layer_begin, MAX_LAYER_BEGINS};
        ldpc_awgn_llr(&code, &rng, ldpc_sigma_for_ebn0(&code, 3.3 + 0.3 * pass), codeword, real);
        for (int j = 0; j < n; j++) {
          int fresh = ldpc_quantize_llr(real[j], LLR_SCALE);
          int value = state->app[j] - llr[j] + fresh;
          app[j] = value > LDPC_APP_MAX ? LDPC_APP_MAX : value < -LDPC_APP_MAX ? -LDPC_APP_MAX : value;
          llr[j] = fresh;
        }
        ldpc_fixed_write_app(&code, state, app);
        fprintf(file, "resume %d\n", resume_cfg.limit);
        print_app(file, "p", &code, state->app);
        result = ldpc_fixed_run(&code, &resume_cfg, state, 1, decision);
        for (int col = 0; col < code.k; col++) {
          for (int i = 0; i < z; i++) column_values[i] = decision[col * z + i];
          print_packed(file, "d", column_values, z, 1);
        }
        print_app(file, "v", &code, state->app);
        fprintf(file, "r %d %d %ld\n", result.iterations, result.converged, result.done_cycle);
        if (check_stop(&code, &result, decision)) return 1;
        printf("ldpc_vectors: case %d resume %d: iterations %d converged %d done %ld\n", c, pass + 1,
               result.iterations, result.converged, result.done_cycle);
      }
    }
  }
  fprintf(file, "end %d\n", opt.cases);
  fclose(file);
  free(llr);
  free(app);
  ldpc_fixed_state_free(state);
  free(real);
  free(info);
  free(codeword);
  free(decision);
  return 0;
}
