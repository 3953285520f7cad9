// LDPC decoder model

#ifndef MK_MODEL_LDPC_H
#define MK_MODEL_LDPC_H

#include <stdint.h>

#include "mk_model_chan.h"

#define LDPC_Z_MAX 256
#define LDPC_NB_MAX 152
#define LDPC_MB_MAX 24
#define LDPC_NNZ_MAX 768
#define LDPC_PAYLOAD_BITS 32800

// Code in decoder processing order
typedef struct {
  int z;
  int mb;
  int nb;
  int k;
  int blocks;
  int layer[LDPC_NNZ_MAX];
  int column[LDPC_NNZ_MAX];
  int shift[LDPC_NNZ_MAX];
  int layer_start[LDPC_MB_MAX + 1];
  int payload;
  int x_shift;
  int middle;
} ldpc_code_t;

// Code lists
int ldpc_code_from_entries(ldpc_code_t *code, int z, const uint32_t *entries, int count);
int ldpc_code_read(ldpc_code_t *code, int z, const char *path);
int ldpc_code_write(const ldpc_code_t *code, const char *path, const char *title);
int ldpc_code_random(ldpc_code_t *code, int z, int mb, int nb, int weight_low, int weight_high,
                     uint64_t seed);
int ldpc_code_check(ldpc_code_t *code, char *message, int length);

// Bits known before decoding: shortened info bits of a full-size code
int ldpc_info_bits(const ldpc_code_t *code);
int ldpc_payload_bits(const ldpc_code_t *code);
int ldpc_transmitted_bits(const ldpc_code_t *code);

// Encoder and parity check
void ldpc_encode(const ldpc_code_t *code, const uint8_t *info, uint8_t *codeword);
int ldpc_syndrome_weight(const ldpc_code_t *code, const uint8_t *codeword);

// Double-precision decoders
typedef enum { LDPC_DOUBLE_MINSUM, LDPC_DOUBLE_SUMPRODUCT } ldpc_double_kind_e;

typedef struct {
  ldpc_double_kind_e kind;
  double alpha;
  int max_iterations;
} ldpc_double_cfg_t;

typedef struct {
  int iterations;
  int converged;
} ldpc_result_t;

ldpc_result_t ldpc_decode_double(const ldpc_code_t *code, const ldpc_double_cfg_t *cfg,
                                 const double *channel, uint8_t *decision);

// Layered iterations on caller-held sums, messages and scratch, which keep their state between calls
ldpc_result_t ldpc_layers_double(const ldpc_code_t *code, const ldpc_double_cfg_t *cfg, double *app,
                                 double *message, double *q);

// BPSK over AWGN: codeword bits to channel LLRs, known bits at full confidence
double ldpc_sigma_for_ebn0(const ldpc_code_t *code, double ebn0_db);
void ldpc_awgn_llr(const ldpc_code_t *code, chan_rng_t *rng, double sigma, const uint8_t *codeword,
                   double *llr);

// Bit-exact fixed-point decoder with its cycle schedule
#define LDPC_LLR_MIN (-32)
#define LDPC_LLR_MAX 31
#define LDPC_APP_MAX 127
#define LDPC_MAGNITUDE_MAX 31
#define LDPC_PIPE_WRITE 9
#define LDPC_PIPE_DECIDE 5

typedef struct {
  int limit;
  long abort_cycle;
  long *layer_begin;
  int layer_begin_max;
} ldpc_fixed_cfg_t;

typedef struct {
  int iterations;
  int converged;
  int aborted;
  long done_cycle;
  long abort_done_cycle;
  long reads;
  double iteration_cycles;
  long stall_cycles;
  long bypass_reads;
  int layer_begins;
  int stop_layer;
} ldpc_fixed_result_t;

// Decoder memories that outlive one start: APP values and the kept check messages
typedef struct {
  int app[LDPC_NB_MAX * LDPC_Z_MAX];
  int kept[LDPC_MB_MAX];
  uint8_t n1[LDPC_MB_MAX][LDPC_Z_MAX];
  uint8_t n2[LDPC_MB_MAX][LDPC_Z_MAX];
  uint8_t index[LDPC_MB_MAX][LDPC_Z_MAX];
  uint8_t total[LDPC_MB_MAX][LDPC_Z_MAX];
  uint8_t sign[LDPC_NNZ_MAX][LDPC_Z_MAX];
} ldpc_fixed_state_t;

ldpc_fixed_state_t *ldpc_fixed_state_new(void);
void ldpc_fixed_state_free(ldpc_fixed_state_t *state);
void ldpc_fixed_load(const ldpc_code_t *code, ldpc_fixed_state_t *state, const int *llr);
void ldpc_fixed_write_app(const ldpc_code_t *code, ldpc_fixed_state_t *state, const int *app);

// One start of the decoder on the state's APP values, keeping the messages with resume
ldpc_fixed_result_t ldpc_fixed_run(const ldpc_code_t *code, const ldpc_fixed_cfg_t *cfg,
                                   ldpc_fixed_state_t *state, int resume, uint8_t *decision);

// Fresh start on channel LLRs
ldpc_fixed_result_t ldpc_decode_fixed(const ldpc_code_t *code, const ldpc_fixed_cfg_t *cfg,
                                      const int *llr, uint8_t *decision);
int ldpc_quantize_llr(double llr, double scale);

#endif
