// Soft detector model

#ifndef MK_MODEL_DET_H
#define MK_MODEL_DET_H

#include <stdint.h>

#include "mk_model_chan.h"

#define DET_MEMORY_MAX 4
#define DET_ORDER_MAX 3
#define DET_CONDITIONS_MAX 32

// Double-precision detector on a monic 3-tap target with noise prediction
typedef struct {
  int memory;
  int order;
  int exact;
  double g1;
  double g2;
  double predictor[DET_CONDITIONS_MAX][DET_ORDER_MAX];
  double mean[DET_CONDITIONS_MAX];
  double variance[DET_CONDITIONS_MAX];
  int start_state;
  int end_state;
} det_double_cfg_t;

void det_double_init(det_double_cfg_t *cfg, int memory, int order, double g1, double g2,
                     double variance);
void det_double_train(det_double_cfg_t *cfg, const double *y, const uint8_t *bits, int count);
void det_double_run(const det_double_cfg_t *cfg, const double *y, const double *apriori, int count,
                    double *total, double *extrinsic);
void det_viterbi(const det_double_cfg_t *cfg, const double *y, int count, uint8_t *bits);

// Bit-exact detector
#define DET_LANES 8
#define DET_STATES 16
#define DET_CONDITIONS 32
#define DET_SEGMENT 32
#define DET_START_PENALTY 1024
#define DET_PAD_PENALTY 1024
#define DET_METRIC_MAX 1023
#define DET_ERROR_MAX 511
#define DET_LLR_MAX 31
#define DET_PARAM_BITS 1310

typedef struct {
  int p1;
  int p2;
  int p3;
  int bias;
  int weight;
  int offset;
} det_cond_t;

typedef struct {
  int g1;
  int g2;
  int head_known;
  int pad_known;
  int head;
  int pad;
  det_cond_t cond[DET_CONDITIONS];
} det_param_t;

typedef struct {
  int valid;
  int start;
  int stop;
  int erase[DET_LANES];
  int y[DET_LANES];
  int apriori[DET_LANES];
} det_beat_t;

// Run slots from slot 0; params holds one entry per valid start beat in order
int det_fixed_run(const det_beat_t *beats, int slots, const det_param_t *params, int param_count,
                  int *llr);
void det_param_pack(const det_param_t *param, uint8_t *bits);

// Write the .par, .in and .out files of a vector case from a stream and its output LLRs
int det_case_write(const char *folder, const char *name, const char *tool, const det_beat_t *beats, int slots,
                   const det_param_t *params, int sectors, const int *llr);
void det_fixed_fit(det_param_t *param, const int *y, const uint8_t *bits, int count);

#endif
