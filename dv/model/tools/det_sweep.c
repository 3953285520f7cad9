// Soft detector checks against theory

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_det.h"

static int failures;

static void verdict(int ok, const char *name, const char *detail) {
  printf("%s %s: %s\n", ok ? "PASS" : "FAIL", name, detail);
  if (!ok) failures++;
}

static void random_bits(chan_rng_t *rng, uint8_t *bits, int count) {
  for (int k = 0; k < count; k++) bits[k] = (uint8_t)chan_rng_bits(rng, 1);
}

static long count_errors(const double *llr, const uint8_t *bits, int from, int count) {
  long errors = 0;
  for (int k = from; k < count; k++) errors += (llr[k] < 0.0) != bits[k];
  return errors;
}

int main(int argc, char **argv) {
  int count = 20000;
  uint64_t seed = 1;
  chan_rng_t rng;
  char detail[256];

  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--count") && i + 1 < argc) {
      count = atoi(argv[++i]);
    } else if (!strcmp(argv[i], "--seed") && i + 1 < argc) {
      seed = strtoull(argv[++i], NULL, 0);
    } else {
      fprintf(stderr, "usage: det_sweep [--count N] [--seed S]\n");
      return 2;
    }
  }
  chan_rng_seed(&rng, seed);
  uint8_t *bits = malloc((size_t)count);
  uint8_t *training_bits = malloc((size_t)count);
  uint8_t *path = malloc((size_t)count);
  double *y = malloc(sizeof(double) * (size_t)count);
  double *training_y = malloc(sizeof(double) * (size_t)count);
  double *total = malloc(sizeof(double) * (size_t)count);
  double *exact = malloc(sizeof(double) * (size_t)count);
  double *prior = malloc(sizeof(double) * (size_t)count);
  uint8_t prefix[2] = {0, 0};
  det_double_cfg_t cfg;

  // Memoryless channel gives -2y/sigma^2 plus the a priori value
  printf("det_sweep: memoryless channel, %d bits\n", count);
  {
    chan_pr_t pr = {0, 0, 0.5, 0.0, 0.0};
    double worst[2] = {0.0, 0.0};
    random_bits(&rng, bits, count);
    chan_pr_run(&pr, &rng, bits, count, prefix, y, NULL);
    for (int k = 0; k < count; k++) prior[k] = 4.0 * chan_rng_gauss(&rng);
    for (int kind = 0; kind < 2; kind++) {
      det_double_init(&cfg, 2, 0, 0.0, 0.0, 0.25);
      cfg.exact = kind;
      det_double_run(&cfg, y, prior, count, total, NULL);
      for (int k = 0; k < count; k++) {
        double error = fabs(total[k] - (-2.0 * y[k] / 0.25 + prior[k]));
        worst[kind] = error > worst[kind] ? error : worst[kind];
      }
    }
    snprintf(detail, sizeof(detail), "largest error %.2e (max-log), %.2e (log-MAP)", worst[0], worst[1]);
    verdict(worst[0] < 1e-9 && worst[1] < 1e-9, "LLR equals -2y/sigma^2 + La", detail);
  }

  // Noiseless target must give error-free decisions
  printf("det_sweep: noiseless target [1, 0.5, 0.125]\n");
  for (int memory = 2; memory <= 4; memory += 2) {
    chan_pr_t pr = {32, 8, 0.0, 0.0, 0.0};
    random_bits(&rng, bits, count);
    chan_pr_run(&pr, &rng, bits, count, prefix, y, NULL);
    det_double_init(&cfg, memory, 0, 0.5, 0.125, 0.1);
    cfg.start_state = 0;
    det_double_run(&cfg, y, NULL, count, total, NULL);
    long errors = count_errors(total, bits, 0, count);
    snprintf(detail, sizeof(detail), "%d states, %ld errors in %d bits", 1 << memory, errors, count);
    verdict(errors == 0, "noiseless decisions", detail);
  }

  // Max-log-MAP decisions are the maximum-likelihood sequence
  printf("det_sweep: max-log-MAP against Viterbi\n");
  {
    chan_pr_t pr = {32, 8, 0.5, 0.0, 0.0};
    random_bits(&rng, bits, count);
    chan_pr_run(&pr, &rng, bits, count, prefix, y, NULL);
    det_double_init(&cfg, 4, 0, 0.5, 0.125, 0.5 * 0.5);
    cfg.start_state = 0;
    det_double_run(&cfg, y, NULL, count, total, NULL);
    det_viterbi(&cfg, y, count, path);
    long differ = 0;
    for (int k = 0; k < count; k++) differ += (total[k] < 0.0) != path[k];
    snprintf(detail, sizeof(detail), "%ld of %d decisions differ, %ld channel errors", differ, count,
             count_errors(total, bits, 0, count));
    verdict(differ == 0, "max-log-MAP equals Viterbi", detail);

    // Bit-wise MAP minimizes the bit error rate
    long max_log_errors = count_errors(total, bits, 0, count);
    cfg.exact = 1;
    det_double_run(&cfg, y, NULL, count, exact, NULL);
    long exact_errors = count_errors(exact, bits, 0, count);
    snprintf(detail, sizeof(detail), "errors max-log %ld, log-MAP %ld", max_log_errors, exact_errors);
    verdict(exact_errors <= max_log_errors + 3.0 * sqrt((double)max_log_errors) + 3.0,
            "log-MAP no worse than max-log on white noise", detail);
  }

  // Noise prediction gains on coloured, data-dependent noise
  printf("det_sweep: data-dependent coloured noise\n");
  {
    chan_pr_t pr = {32, 8, 0.22, 0.6, 0.30};
    double ber[3];
    random_bits(&rng, training_bits, count);
    chan_pr_run(&pr, &rng, training_bits, count, prefix, training_y, NULL);
    random_bits(&rng, bits, count);
    chan_pr_run(&pr, &rng, bits, count, prefix, y, NULL);

    // Plain detector with one measured variance
    double energy = 0.0;
    for (int k = 2; k < count; k++) {
      double ideal = (2.0 * training_bits[k] - 1) + 0.5 * (2.0 * training_bits[k - 1] - 1) +
                     0.125 * (2.0 * training_bits[k - 2] - 1);
      energy += (training_y[k] - ideal) * (training_y[k] - ideal);
    }
    det_double_init(&cfg, 2, 0, 0.5, 0.125, energy / (count - 2));
    det_double_run(&cfg, y, NULL, count, total, NULL);
    ber[0] = (double)count_errors(total, bits, 4, count) / (count - 4);

    // Noise-predictive detector, max-log and exact
    det_double_init(&cfg, 4, 2, 0.5, 0.125, 1.0);
    det_double_train(&cfg, training_y, training_bits, count);
    det_double_run(&cfg, y, NULL, count, total, NULL);
    ber[1] = (double)count_errors(total, bits, 4, count) / (count - 4);
    cfg.exact = 1;
    det_double_run(&cfg, y, NULL, count, exact, NULL);
    ber[2] = (double)count_errors(exact, bits, 4, count) / (count - 4);
    snprintf(detail, sizeof(detail), "BER plain %.3e, noise-predictive %.3e", ber[0], ber[1]);
    verdict(ber[1] < 0.8 * ber[0], "noise prediction gain", detail);
    snprintf(detail, sizeof(detail), "BER max-log %.3e, log-MAP %.3e", ber[1], ber[2]);
    verdict(ber[2] <= 1.1 * ber[1] + 3.0 / count, "log-MAP no worse than max-log", detail);
  }

  // Fixed point against double precision on the same quantized samples
  printf("det_sweep: bit-exact detector against double precision\n");
  {
    chan_pr_t pr = {38, 12, 0.30, 0.5, 0.2};
    int slots = count / 8;
    int *training_q = malloc(sizeof(int) * (size_t)count);
    int *y_q = malloc(sizeof(int) * (size_t)count);
    int *llr = calloc((size_t)count, sizeof(int));
    det_beat_t *beats = calloc((size_t)slots, sizeof(det_beat_t));
    det_param_t param;
    det_double_cfg_t reference;
    uint8_t start_prefix[2] = {1, 0};
    memset(&param, 0, sizeof(param));

    random_bits(&rng, training_bits, count);
    chan_pr_run(&pr, &rng, training_bits, count, start_prefix, NULL, training_q);
    param.g1 = pr.g1;
    param.g2 = pr.g2;
    det_fixed_fit(&param, training_q, training_bits, count);

    // Send one sector with an unknown head
    random_bits(&rng, bits, count);
    chan_pr_run(&pr, &rng, bits, count, start_prefix, NULL, y_q);
    param.head_known = 0;
    for (int t = 0; t < slots; t++) {
      beats[t].valid = 1;
      beats[t].start = t == 0;
      beats[t].stop = t == slots - 1;
      for (int l = 0; l < DET_LANES; l++) beats[t].y[l] = y_q[8 * t + l];
    }
    if (det_fixed_run(beats, slots, &param, 1, llr)) {
      printf("FAIL detector model refused the stream\n");
      return 1;
    }
    long fixed_errors = 0;
    for (int k = 8; k < 8 * (slots - 1); k++) fixed_errors += (llr[k] < 0) != bits[k];

    // Train and run the double-precision detector on the same samples
    for (int k = 0; k < count; k++) {
      training_y[k] = training_q[k] / 16.0;
      y[k] = y_q[k] / 16.0;
    }
    det_double_init(&reference, 4, 2, pr.g1 / 64.0, pr.g2 / 64.0, 1.0);
    det_double_train(&reference, training_y, training_bits, count);
    det_double_run(&reference, y, NULL, 8 * (slots - 1), total, NULL);
    long double_errors = count_errors(total, bits, 8, 8 * (slots - 1));
    long agree = 0;
    for (int k = 8; k < 8 * (slots - 1); k++) agree += (llr[k] < 0) == (total[k] < 0.0);
    snprintf(detail, sizeof(detail), "BER fixed %.3e, double %.3e, decisions agree on %.4f%%",
             (double)fixed_errors / (8.0 * (slots - 2)), (double)double_errors / (8.0 * (slots - 2)),
             100.0 * agree / (8.0 * (slots - 2)));
    verdict(fixed_errors <= 1.5 * double_errors + 10, "fixed-point detector close to double", detail);
    free(training_q);
    free(y_q);
    free(llr);
    free(beats);
  }

  free(bits);
  free(training_bits);
  free(path);
  free(y);
  free(training_y);
  free(total);
  free(exact);
  free(prior);
  printf("%s: %d detector theory checks failed\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
