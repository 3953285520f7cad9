// LDPC error-rate sweep

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_ldpc.h"

#define MAX_POINTS 32
#define DECODERS 3

enum { MINSUM, SUMPRODUCT, FIXED };
static const char *decoder_name[DECODERS] = {"min-sum", "sum-product", "fixed"};

typedef struct {
  const char *code_path;
  int z;
  int random_mb;
  int random_nb;
  double ebn0[MAX_POINTS];
  int points;
  int frames;
  int iterations;
  double alpha;
  double scale;
  double target_fer;
  double gap_limit;
  uint64_t seed;
  int check;
  int use[DECODERS];
} options_t;

static void usage(void) {
  fprintf(stderr,
          "usage: ldpc_sweep (--code FILE | --random MB NB) [--z Z] --ebn0 A,B,... [--frames N]\n"
          "                  [--iterations N] [--alpha A] [--scale S] [--seed S] [--check]\n"
          "                  [--decoders minsum,sumproduct,fixed] [--gap TARGET_FER LIMIT_DB]\n");
  exit(2);
}

static void parse(int argc, char **argv, options_t *opt) {
  memset(opt, 0, sizeof(*opt));
  opt->z = 256;
  opt->frames = 100;
  opt->iterations = 20;
  opt->alpha = 0.75;
  opt->scale = 2.0;
  opt->seed = 1;
  opt->use[MINSUM] = 1;
  opt->use[SUMPRODUCT] = 1;
  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--code") && i + 1 < argc) {
      opt->code_path = argv[++i];
    } else if (!strcmp(argv[i], "--random") && i + 2 < argc) {
      opt->random_mb = atoi(argv[++i]);
      opt->random_nb = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--z") && i + 1 < argc) {
      opt->z = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--ebn0") && i + 1 < argc) {
      char *text = argv[++i];
      while (*text && opt->points < MAX_POINTS) {
        opt->ebn0[opt->points++] = strtod(text, &text);
        if (*text == ',') text++;
      }
    } else if (!strcmp(argv[i], "--frames") && i + 1 < argc) {
      opt->frames = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--iterations") && i + 1 < argc) {
      opt->iterations = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--alpha") && i + 1 < argc) {
      opt->alpha = atof(argv[++i]);
    } else if (!strcmp(argv[i], "--scale") && i + 1 < argc) {
      opt->scale = atof(argv[++i]);
    } else if (!strcmp(argv[i], "--seed") && i + 1 < argc) {
      opt->seed = strtoull(argv[++i], NULL, 0);
    } else if (!strcmp(argv[i], "--decoders") && i + 1 < argc) {
      const char *list = argv[++i];
      opt->use[MINSUM] = strstr(list, "minsum") != NULL;
      opt->use[SUMPRODUCT] = strstr(list, "sumproduct") != NULL;
      opt->use[FIXED] = strstr(list, "fixed") != NULL;
    } else if (!strcmp(argv[i], "--gap") && i + 2 < argc) {
      opt->target_fer = atof(argv[++i]);
      opt->gap_limit = atof(argv[++i]);
    } else if (!strcmp(argv[i], "--check")) {
      opt->check = 1;
    } else {
      usage();
    }
  }
  if ((!opt->code_path && !opt->random_mb) || opt->points == 0 || opt->frames < 1) usage();
  if (opt->target_fer > 0.0 && !(opt->use[MINSUM] && opt->use[FIXED])) usage();
}

// Find where the FER curve crosses the target by log-linear interpolation
static double crossing(const double *ebn0, const double *fer, int points, double target) {
  for (int p = 0; p + 1 < points; p++) {
    if (fer[p] >= target && fer[p + 1] < target) {
      double high = log10(fer[p]);
      double low = fer[p + 1] > 0.0 ? log10(fer[p + 1]) : log10(target) - 1.0;
      return ebn0[p] + (high - log10(target)) / (high - low) * (ebn0[p + 1] - ebn0[p]);
    }
  }
  return NAN;
}

int main(int argc, char **argv) {
  options_t opt;
  static ldpc_code_t code;
  char message[128];
  int failures = 0;
  double fer[DECODERS][MAX_POINTS];

  parse(argc, argv, &opt);

  // Load or make the code
  if (opt.code_path) {
    if (ldpc_code_read(&code, opt.z, opt.code_path)) {
      fprintf(stderr, "ldpc_sweep: cannot read code %s\n", opt.code_path);
      return 1;
    }
  } else if (ldpc_code_random(&code, opt.z, opt.random_mb, opt.random_nb, 3, 5, opt.seed)) {
    fprintf(stderr, "ldpc_sweep: cannot make a %d x %d code\n", opt.random_mb, opt.random_nb);
    return 1;
  }
  if (ldpc_code_check(&code, message, sizeof(message))) {
    fprintf(stderr, "ldpc_sweep: code rejected: %s\n", message);
    return 1;
  }
  int n = code.nb * code.z;
  int payload = ldpc_payload_bits(&code);
  double rate = (double)payload / ldpc_transmitted_bits(&code);
  double limit = chan_bpsk_limit_db(rate);
  printf("code %d x %d, Z %d, %d blocks, payload %d, transmitted %d, rate %.4f\n", code.mb, code.nb,
         code.z, code.blocks, payload, ldpc_transmitted_bits(&code), rate);
  printf("BPSK capacity limit at this rate: Eb/N0 %.3f dB\n", limit);
  printf("limit %d iterations, normalization %.3f, fixed-point LLR scale %.2f per nat\n", opt.iterations,
         opt.alpha, opt.scale);
  printf("%7s %7s %10s %10s", "Eb/N0", "frames", "raw BER", "Q(1/s)");
  for (int d = 0; d < DECODERS; d++) {
    if (opt.use[d]) printf(" | %-11s %9s %9s %6s", decoder_name[d], "FER", "BER", "iter");
  }
  printf("\n");

  uint8_t *info = calloc((size_t)n, 1);
  uint8_t *codeword = malloc((size_t)n);
  uint8_t *decision = malloc((size_t)n);
  double *llr = malloc(sizeof(double) * (size_t)n);
  int *quantized = malloc(sizeof(int) * (size_t)n);
  double previous_fer[DECODERS] = {1.0, 1.0, 1.0};

  for (int p = 0; p < opt.points; p++) {
    double sigma = ldpc_sigma_for_ebn0(&code, opt.ebn0[p]);
    chan_rng_t rng;
    long raw_errors = 0;
    long raw_bits = 0;
    double llr_sum = 0.0;
    double llr_square = 0.0;
    long frame_errors[DECODERS] = {0};
    long bit_errors[DECODERS] = {0};
    long iterations[DECODERS] = {0};
    long undetected[DECODERS] = {0};

    chan_rng_seed(&rng, opt.seed * 1000003ull + (uint64_t)p);
    for (int f = 0; f < opt.frames; f++) {
      // Encode random payload bits
      for (int j = 0; j < code.k * code.z; j++) info[j] = j < payload ? (uint8_t)chan_rng_bits(&rng, 1) : 0;
      ldpc_encode(&code, info, codeword);
      if (ldpc_syndrome_weight(&code, codeword)) {
        printf("FAIL encoder output has a non-zero syndrome\n");
        return 1;
      }

      // Send over the channel and gather its statistics
      ldpc_awgn_llr(&code, &rng, sigma, codeword, llr);
      for (int j = 0; j < n; j++) {
        quantized[j] = ldpc_quantize_llr(llr[j], opt.scale);
        if (j >= payload && j < code.k * code.z) continue;
        double signed_llr = codeword[j] ? -llr[j] : llr[j];
        raw_errors += signed_llr < 0.0;
        raw_bits++;
        llr_sum += signed_llr;
        llr_square += signed_llr * signed_llr;
      }

      // Decode with each algorithm
      for (int d = 0; d < DECODERS; d++) {
        ldpc_result_t result;
        if (!opt.use[d]) continue;
        if (d == FIXED) {
          ldpc_fixed_cfg_t cfg = {opt.iterations, 0, NULL, 0};
          ldpc_fixed_result_t fixed = ldpc_decode_fixed(&code, &cfg, quantized, decision);
          result.iterations = fixed.iterations;
          result.converged = fixed.converged;
        } else {
          ldpc_double_cfg_t cfg = {d == MINSUM ? LDPC_DOUBLE_MINSUM : LDPC_DOUBLE_SUMPRODUCT, opt.alpha,
                                   opt.iterations};
          result = ldpc_decode_double(&code, &cfg, llr, decision);
        }
        int errors = 0;
        for (int j = 0; j < payload; j++) errors += decision[j] != codeword[j];
        frame_errors[d] += errors > 0;
        bit_errors[d] += errors;
        iterations[d] += result.iterations;
        undetected[d] += result.converged && errors > 0;
      }
    }

    double raw_ber = (double)raw_errors / raw_bits;
    double expected = chan_qfunc(1.0 / sigma);
    printf("%7.2f %7d %10.3e %10.3e", opt.ebn0[p], opt.frames, raw_ber, expected);
    for (int d = 0; d < DECODERS; d++) {
      fer[d][p] = (double)frame_errors[d] / opt.frames;
      if (!opt.use[d]) continue;
      printf(" | %-11s %9.4f %9.2e %6.2f", "", fer[d][p], (double)bit_errors[d] / ((double)payload * opt.frames),
             (double)iterations[d] / opt.frames);
    }
    printf("\n");
    fflush(stdout);
    if (!opt.check) continue;

    // Hold the channel to theory
    double spread = sqrt(expected * (1.0 - expected) / raw_bits);
    if (fabs(raw_ber - expected) > 5.0 * spread + 1e-9) {
      printf("FAIL raw BER %.4e is not Q(1/sigma) %.4e\n", raw_ber, expected);
      failures++;
    }
    double mean = llr_sum / raw_bits;
    double variance = llr_square / raw_bits - mean * mean;
    if (fabs(mean / (2.0 / (sigma * sigma)) - 1.0) > 0.01 || fabs(variance / (2.0 * mean) - 1.0) > 0.02) {
      printf("FAIL LLR mean %.4f and variance %.4f are not consistent\n", mean, variance);
      failures++;
    }

    // Hold the decoders to capacity, monotony and detected failures
    for (int d = 0; d < DECODERS; d++) {
      if (!opt.use[d]) continue;
      if (opt.ebn0[p] < limit && fer[d][p] < 0.99) {
        printf("FAIL %s FER %.3f below the capacity limit\n", decoder_name[d], fer[d][p]);
        failures++;
      }
      if (fer[d][p] > previous_fer[d] + 3.0 * sqrt(0.25 / opt.frames)) {
        printf("FAIL %s FER rises with Eb/N0\n", decoder_name[d]);
        failures++;
      }
      if (undetected[d]) {
        printf("FAIL %s: %ld frames converged to a wrong codeword\n", decoder_name[d], undetected[d]);
        failures++;
      }
      previous_fer[d] = fer[d][p];
    }
    if (opt.use[MINSUM] && opt.use[SUMPRODUCT] &&
        fer[SUMPRODUCT][p] > fer[MINSUM][p] + 3.0 * sqrt(0.25 / opt.frames)) {
      printf("FAIL sum-product is worse than min-sum\n");
      failures++;
    }
  }

  // Compare fixed point with double precision at the target FER
  if (opt.target_fer > 0.0) {
    double at_double = crossing(opt.ebn0, fer[MINSUM], opt.points, opt.target_fer);
    double at_fixed = crossing(opt.ebn0, fer[FIXED], opt.points, opt.target_fer);
    if (isnan(at_double) || isnan(at_fixed)) {
      printf("FAIL gap: the sweep does not bracket FER %.0e for both decoders\n", opt.target_fer);
      failures++;
    } else {
      double gap = at_fixed - at_double;
      printf("%s gap at FER %.0e: fixed %.3f dB, double %.3f dB, gap %.3f dB (limit %.2f dB)\n",
             gap <= opt.gap_limit ? "PASS" : "FAIL", opt.target_fer, at_fixed, at_double, gap, opt.gap_limit);
      if (gap > opt.gap_limit) failures++;
    }
  }
  free(info);
  free(codeword);
  free(decision);
  free(llr);
  free(quantized);
  if (opt.check || opt.target_fer > 0.0) printf("%s: %d checks failed\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
