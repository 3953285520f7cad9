// Detector and decoder sector-failure sweep

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_det.h"
#include "mk_model_ldpc.h"

#define MAX_POINTS 32
#define TRAINING_BITS 100000
#define HEAD_BITS 4
#define PAD_BITS 8
#define KNOWN_PRIOR 1e3

typedef struct {
  const char *code_path;
  double snr[MAX_POINTS];
  int points;
  int sectors;
  int iterations;
  int g1;
  int g2;
  double rho;
  double jitter;
  double target;
  double gap_limit;
  uint64_t seed;
} options_t;

static void usage(void) {
  fprintf(stderr,
          "usage: chain_sweep --code FILE --snr A,B,... [--sectors N] [--iterations N] [--target G1 G2]\n"
          "                   [--rho R] [--jitter J] [--seed S] [--gap TARGET_SFR LIMIT_DB]\n");
  exit(2);
}

static void parse(int argc, char **argv, options_t *opt) {
  memset(opt, 0, sizeof(*opt));
  opt->sectors = 100;
  opt->iterations = 20;
  opt->g1 = 38;
  opt->g2 = 12;
  opt->rho = 0.5;
  opt->jitter = 1.0;
  opt->seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--code") && i + 1 < argc) {
      opt->code_path = argv[++i];
    } else if (!strcmp(argv[i], "--snr") && i + 1 < argc) {
      char *text = argv[++i];
      while (*text && opt->points < MAX_POINTS) {
        opt->snr[opt->points++] = strtod(text, &text);
        if (*text == ',') text++;
      }
    } else if (!strcmp(argv[i], "--sectors") && i + 1 < argc) {
      opt->sectors = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--iterations") && i + 1 < argc) {
      opt->iterations = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--target") && i + 2 < argc) {
      opt->g1 = atoi(argv[++i]);
      opt->g2 = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--rho") && i + 1 < argc) {
      opt->rho = atof(argv[++i]);
    } else if (!strcmp(argv[i], "--jitter") && i + 1 < argc) {
      opt->jitter = atof(argv[++i]);
    } else if (!strcmp(argv[i], "--seed") && i + 1 < argc) {
      opt->seed = strtoull(argv[++i], NULL, 0);
    } else if (!strcmp(argv[i], "--gap") && i + 2 < argc) {
      opt->target = atof(argv[++i]);
      opt->gap_limit = atof(argv[++i]);
    } else {
      usage();
    }
  }
  if (!opt->code_path || opt->points == 0 || opt->sectors < 1) usage();
}

// Find where the failure curve crosses the target by log-linear interpolation
static double crossing(const double *snr, const double *rate, int points, double target) {
  for (int p = 0; p + 1 < points; p++) {
    if (rate[p] >= target && rate[p + 1] < target) {
      double high = log10(rate[p]);
      double low = rate[p + 1] > 0.0 ? log10(rate[p + 1]) : log10(target) - 1.0;
      return snr[p] + (high - log10(target)) / (high - low) * (snr[p + 1] - snr[p]);
    }
  }
  return NAN;
}

int main(int argc, char **argv) {
  options_t opt;
  static ldpc_code_t code;
  char message[128];
  double failure[2][MAX_POINTS];
  int failures = 0;

  parse(argc, argv, &opt);
  if (ldpc_code_read(&code, 256, opt.code_path) || ldpc_code_check(&code, message, sizeof(message))) {
    fprintf(stderr, "chain_sweep: cannot use code %s\n", opt.code_path);
    return 1;
  }
  int n = code.nb * code.z;
  int info = ldpc_info_bits(&code);
  int payload = ldpc_payload_bits(&code);
  int sent = ldpc_transmitted_bits(&code);
  int stream_bits = HEAD_BITS + sent + PAD_BITS;
  int slots = (sent + PAD_BITS) / DET_LANES;

  uint8_t *word = calloc((size_t)n, 1);
  uint8_t *codeword = malloc((size_t)n);
  uint8_t *decision = malloc((size_t)n);
  uint8_t *stream = malloc((size_t)stream_bits);
  uint8_t *training = malloc(TRAINING_BITS);
  double *y_real = malloc(sizeof(double) * (size_t)stream_bits);
  int *y_q = malloc(sizeof(int) * (size_t)stream_bits);
  double *training_real = malloc(sizeof(double) * TRAINING_BITS);
  int *training_q = malloc(sizeof(int) * TRAINING_BITS);
  double *prior = calloc((size_t)(sent + PAD_BITS), sizeof(double));
  double *total = malloc(sizeof(double) * (size_t)(sent + PAD_BITS));
  double *llr_double = malloc(sizeof(double) * (size_t)n);
  int *llr_fixed = calloc((size_t)n, sizeof(int));
  int *det_out = calloc((size_t)slots * DET_LANES, sizeof(int));
  det_beat_t *beats = calloc((size_t)slots, sizeof(det_beat_t));

  printf("code %d x %d, %d transmitted bits, target [1, %d/64, %d/64], colour %.2f, jitter %.2f x white\n",
         code.mb, code.nb, sent, opt.g1, opt.g2, opt.rho, opt.jitter);
  printf("first pass only, max-log-MAP detector with 3-tap prediction, min-sum limit %d iterations\n",
         opt.iterations);
  printf("%7s %8s %8s %10s %10s | %12s %8s | %12s %8s\n", "SNR", "sigma", "sectors", "det BER d", "det BER f",
         "double SFR", "iter", "fixed SFR", "iter");

  for (int p = 0; p < opt.points; p++) {
    chan_rng_t rng;
    double sigma = pow(10.0, -opt.snr[p] / 20.0);
    chan_pr_t channel = {opt.g1, opt.g2, sigma, opt.rho, opt.jitter * sigma};
    uint8_t prefix[2] = {0, 1};
    det_double_cfg_t reference;
    det_param_t param;
    long sector_failures[2] = {0, 0};
    long iterations[2] = {0, 0};
    long det_errors[2] = {0, 0};

    chan_rng_seed(&rng, opt.seed * 1000003ull + (uint64_t)p);

    // Fit both detectors on one training run
    for (int k = 0; k < TRAINING_BITS; k++) training[k] = (uint8_t)chan_rng_bits(&rng, 1);
    chan_pr_run(&channel, &rng, training, TRAINING_BITS, prefix, training_real, training_q);
    memset(&param, 0, sizeof(param));
    param.g1 = opt.g1;
    param.g2 = opt.g2;
    det_fixed_fit(&param, training_q, training, TRAINING_BITS);
    det_double_init(&reference, 4, 3, opt.g1 / 64.0, opt.g2 / 64.0, 1.0);
    det_double_train(&reference, training_real, training, TRAINING_BITS);

    for (int s = 0; s < opt.sectors; s++) {
      // Encode a random payload and lay out head, codeword and pad
      for (int j = 0; j < info; j++) word[j] = j < payload ? (uint8_t)chan_rng_bits(&rng, 1) : 0;
      ldpc_encode(&code, word, codeword);
      for (int k = 0; k < stream_bits; k++) stream[k] = (uint8_t)chan_rng_bits(&rng, 1);
      for (int t = 0; t < sent; t++) stream[HEAD_BITS + t] = codeword[t < payload ? t : t + info - payload];
      chan_pr_run(&channel, &rng, stream, stream_bits, prefix, y_real, y_q);
      int head = stream[3] | stream[2] << 1 | stream[1] << 2 | stream[0] << 3;

      // Detect and decode in fixed point
      param.head_known = 1;
      param.pad_known = 1;
      param.head = head;
      param.pad = 0;
      for (int l = 0; l < PAD_BITS; l++) param.pad |= stream[HEAD_BITS + sent + l] << l;
      for (int t = 0; t < slots; t++) {
        beats[t].valid = 1;
        beats[t].start = t == 0;
        beats[t].stop = t == slots - 1;
        for (int l = 0; l < DET_LANES; l++) beats[t].y[l] = y_q[HEAD_BITS + DET_LANES * t + l];
      }
      if (det_fixed_run(beats, slots, &param, 1, det_out)) return 1;
      for (int t = 0; t < sent; t++) {
        det_errors[1] += (det_out[t] < 0) != stream[HEAD_BITS + t];
        llr_fixed[t < payload ? t : t + info - payload] = det_out[t];
      }
      ldpc_fixed_cfg_t fixed_cfg = {opt.iterations, 0, NULL, 0};
      ldpc_fixed_result_t fixed = ldpc_decode_fixed(&code, &fixed_cfg, llr_fixed, decision);
      int wrong = 0;
      for (int j = 0; j < payload; j++) wrong |= decision[j] != codeword[j];
      sector_failures[1] += wrong;
      iterations[1] += fixed.iterations;

      // Detect and decode in double precision, the pad bits held by a strong prior
      reference.start_state = head;
      for (int l = 0; l < PAD_BITS; l++) prior[sent + l] = stream[HEAD_BITS + sent + l] ? -KNOWN_PRIOR : KNOWN_PRIOR;
      det_double_run(&reference, y_real + HEAD_BITS, prior, sent + PAD_BITS, total, NULL);
      for (int j = 0; j < n; j++) llr_double[j] = KNOWN_PRIOR;
      for (int t = 0; t < sent; t++) {
        det_errors[0] += (total[t] < 0.0) != stream[HEAD_BITS + t];
        llr_double[t < payload ? t : t + info - payload] = total[t];
      }
      ldpc_double_cfg_t double_cfg = {LDPC_DOUBLE_MINSUM, 0.75, opt.iterations};
      ldpc_result_t reference_result = ldpc_decode_double(&code, &double_cfg, llr_double, decision);
      wrong = 0;
      for (int j = 0; j < payload; j++) wrong |= decision[j] != codeword[j];
      sector_failures[0] += wrong;
      iterations[0] += reference_result.iterations;
    }

    for (int d = 0; d < 2; d++) failure[d][p] = (double)sector_failures[d] / opt.sectors;
    printf("%7.2f %8.4f %8d %10.3e %10.3e | %12.4f %8.2f | %12.4f %8.2f\n", opt.snr[p], sigma, opt.sectors,
           (double)det_errors[0] / ((double)sent * opt.sectors), (double)det_errors[1] / ((double)sent * opt.sectors),
           failure[0][p], (double)iterations[0] / opt.sectors, failure[1][p], (double)iterations[1] / opt.sectors);
    fflush(stdout);
  }

  // Compare fixed point with double precision at the target failure rate
  if (opt.target > 0.0) {
    double at_double = crossing(opt.snr, failure[0], opt.points, opt.target);
    double at_fixed = crossing(opt.snr, failure[1], opt.points, opt.target);
    if (isnan(at_double) || isnan(at_fixed)) {
      printf("FAIL gap: the sweep does not bracket SFR %.0e for both paths\n", opt.target);
      failures++;
    } else {
      double gap = at_fixed - at_double;
      printf("%s gap at SFR %.0e: fixed %.3f dB, double %.3f dB, gap %.3f dB (limit %.2f dB)\n",
             gap <= opt.gap_limit ? "PASS" : "FAIL", opt.target, at_fixed, at_double, gap, opt.gap_limit);
      if (gap > opt.gap_limit) failures++;
    }
    printf("%s: %d checks failed\n", failures ? "FAIL" : "PASS", failures);
  }
  free(word);
  free(codeword);
  free(decision);
  free(stream);
  free(training);
  free(y_real);
  free(y_q);
  free(training_real);
  free(training_q);
  free(prior);
  free(total);
  free(llr_double);
  free(llr_fixed);
  free(det_out);
  free(beats);
  return failures ? 1 : 0;
}
