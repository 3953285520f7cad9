// Double-precision layered decoders

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_ldpc.h"

#define LDPC_PHI_LIMIT 30.0

// Gallager's phi, its own inverse
static double phi(double x) {
  if (x < 1e-12) x = 1e-12;
  if (x > LDPC_PHI_LIMIT) return 2.0 * exp(-x);
  return -log(tanh(0.5 * x));
}

static void hard_decisions(const ldpc_code_t *code, const double *app, uint8_t *decision) {
  for (int j = 0; j < code->nb * code->z; j++) decision[j] = app[j] < 0.0;
}

ldpc_result_t ldpc_layers_double(const ldpc_code_t *code, const ldpc_double_cfg_t *cfg, double *app,
                                 double *message, double *q) {
  int z = code->z;
  ldpc_result_t result = {0, 0};
  int run = 0;

  for (int iteration = 0; iteration < cfg->max_iterations && !result.converged; iteration++) {
    result.iterations = iteration + 1;
    for (int r = 0; r < code->mb; r++) {
      int first = code->layer_start[r];
      int last = code->layer_start[r + 1];

      // Subtract the old messages
      for (int b = first; b < last; b++) {
        const double *column = app + code->column[b] * z;
        for (int i = 0; i < z; i++) q[b * z + i] = column[(i + code->shift[b]) % z] - message[b * z + i];
      }

      // Update every check of the layer
      for (int i = 0; i < z; i++) {
        int sign = 0;
        if (cfg->kind == LDPC_DOUBLE_MINSUM) {
          double min1 = HUGE_VAL;
          double min2 = HUGE_VAL;
          int index = -1;
          for (int b = first; b < last; b++) {
            double v = q[b * z + i];
            double magnitude = fabs(v);
            sign ^= v < 0.0;
            if (magnitude < min1) {
              min2 = min1;
              min1 = magnitude;
              index = b;
            } else if (magnitude < min2) {
              min2 = magnitude;
            }
          }
          for (int b = first; b < last; b++) {
            double v = q[b * z + i];
            double magnitude = cfg->alpha * (b == index ? min2 : min1);
            int own = sign ^ (v < 0.0);
            message[b * z + i] = own ? -magnitude : magnitude;
          }
        } else {
          double total = 0.0;
          for (int b = first; b < last; b++) {
            double v = q[b * z + i];
            sign ^= v < 0.0;
            total += phi(fabs(v));
          }
          for (int b = first; b < last; b++) {
            double v = q[b * z + i];
            double rest = total - phi(fabs(v));
            double magnitude = phi(rest > 0.0 ? rest : 0.0);
            int own = sign ^ (v < 0.0);
            message[b * z + i] = own ? -magnitude : magnitude;
          }
        }
      }

      // Write the new sums back, with the layer's checks on the new decisions
      int satisfied = 1;
      int flipped = 0;
      for (int i = 0; i < z; i++) {
        int check = 0;
        for (int b = first; b < last; b++) {
          double *sum = app + code->column[b] * z + (i + code->shift[b]) % z;
          double updated = q[b * z + i] + message[b * z + i];
          if ((updated < 0.0) != (*sum < 0.0)) flipped = 1;
          check ^= updated < 0.0;
          *sum = updated;
        }
        if (check) satisfied = 0;
      }

      // Stop once the last MB layers were satisfied and the last MB - 1 flipped nothing
      run = !satisfied ? 0 : flipped ? 1 : run + 1;
      if (run >= code->mb) {
        result.converged = 1;
        break;
      }
    }
  }
  return result;
}

ldpc_result_t ldpc_decode_double(const ldpc_code_t *code, const ldpc_double_cfg_t *cfg,
                                 const double *channel, uint8_t *decision) {
  int n = code->nb * code->z;
  double *app = malloc(sizeof(double) * (size_t)n);
  double *message = calloc((size_t)code->blocks * (size_t)code->z, sizeof(double));
  double *q = malloc(sizeof(double) * (size_t)code->blocks * (size_t)code->z);
  ldpc_result_t result;

  memcpy(app, channel, sizeof(double) * (size_t)n);
  result = ldpc_layers_double(code, cfg, app, message, q);
  hard_decisions(code, app, decision);
  free(app);
  free(message);
  free(q);
  return result;
}

// Eb/N0 counts only the payload bits against the transmitted bits
double ldpc_sigma_for_ebn0(const ldpc_code_t *code, double ebn0_db) {
  double rate = (double)ldpc_payload_bits(code) / (double)ldpc_transmitted_bits(code);
  double es_n0 = rate * pow(10.0, ebn0_db / 10.0);
  return sqrt(1.0 / (2.0 * es_n0));
}

// Map b to a = 2b - 1, so the LLR ln P(0)/P(1) is -2y/sigma^2
void ldpc_awgn_llr(const ldpc_code_t *code, chan_rng_t *rng, double sigma, const uint8_t *codeword,
                   double *llr) {
  int info = ldpc_info_bits(code);
  int payload = ldpc_payload_bits(code);

  for (int j = 0; j < code->nb * code->z; j++) {
    if (j >= payload && j < info) {
      llr[j] = 1e3;
      continue;
    }
    double y = (2.0 * codeword[j] - 1.0) + sigma * chan_rng_gauss(rng);
    llr[j] = -2.0 * y / (sigma * sigma);
  }
}
