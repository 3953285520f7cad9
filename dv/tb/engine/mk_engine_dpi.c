// Engine testbench codewords and noise from the model

#include <math.h>
#include <stdint.h>
#include <string.h>

#include "mk_model_chan.h"
#include "mk_model_ldpc.h"

static ldpc_code_t code;
static uint8_t info[LDPC_NB_MAX * LDPC_Z_MAX];
static uint8_t codeword[LDPC_NB_MAX * LDPC_Z_MAX];
static chan_rng_t noise;

// Verilator compiles this file as C++, so the calls keep C names
#ifdef __cplusplus
extern "C" {
#endif

// Read a decoder list and report its shape
int eng_code_load(const char *path, int *mb, int *nb) {
  char message[128];
  if (ldpc_code_read(&code, LDPC_Z_MAX, path)) return -1;
  if (ldpc_code_check(&code, message, sizeof(message))) return -2;
  *mb = code.mb;
  *nb = code.nb;
  return 0;
}

// Encode a random payload, shortened bits zero
int eng_codeword(int seed) {
  chan_rng_t rng;
  chan_rng_seed(&rng, (uint64_t)seed);
  memset(info, 0, sizeof(info));
  for (int j = 0; j < LDPC_PAYLOAD_BITS; j++) info[j] = (uint8_t)chan_rng_bits(&rng, 1);
  ldpc_encode(&code, info, codeword);
  chan_rng_seed(&noise, (uint64_t)seed * 7919u + 17u);
  return ldpc_syndrome_weight(&code, codeword);
}

int eng_bit(int j) { return codeword[j]; }

// Gaussian noise in tenths of the given deviation, rounded
int eng_gauss(int sigma_tenths) {
  return (int)lround(chan_rng_gauss(&noise) * (double)sigma_tenths / 10.0);
}

// Uniform integer from low to high
int eng_uniform(int low, int high) {
  return low + (int)(chan_rng_next(&noise) % (uint64_t)(high - low + 1));
}

#ifdef __cplusplus
}
#endif
