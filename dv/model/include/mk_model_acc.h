// Double-precision read chain

#ifndef MK_MODEL_ACC_H
#define MK_MODEL_ACC_H

#include <stdint.h>

#include "mk_model_det.h"
#include "mk_model_front.h"
#include "mk_model_ldpc.h"

// Conditioning loops on real values, erasure detectors off
typedef struct {
  front_cond_zone_t zone;
  int loops_on;
  double baseline;
  double gain;
  double step_b[2];
  int step_b_valid[2];
  double step_g[3];
  int step_g_valid[3];
} cond_double_t;

void cond_double_reset(cond_double_t *cond);
void cond_double_word(cond_double_t *cond, const front_cond_zone_t *start_zone, const int adc[FRONT_LANES],
                      double out[FRONT_LANES]);

// Timing recovery on real conditioned samples of one gate. Sample n of the gate is samples[n],
// and lead samples before the gate are readable down to samples[-64]. Returns the baud count.
typedef struct {
  double ratio;
  int kp;
  int kp_frac;
  int ki;
  int ki_frac;
  int kp_acq;
  int kp_acq_frac;
  int ki_acq;
  int ki_acq_frac;
  int acq_len;
  int handover;
  int tap;
  int threshold;
} itr_chain_cfg_t;

int itr_chain_double(const itr_chain_cfg_t *cfg, const double *samples, int words, double *baud, int max_baud);

// Line detector and engine detector on real values: full-sector max-log BCJR with the branch
// metric of the fixed-point detector, no rounding, clamp or windows
typedef struct {
  double g1;
  double g2;
  int head_known;
  int pad_known;
  int head;
  int pad;
  double p[DET_CONDITIONS][3];
  double bias[DET_CONDITIONS];
  double weight[DET_CONDITIONS];
  double offset[DET_CONDITIONS];
} det_real_param_t;

void det_real_from_fixed(det_real_param_t *real, const det_param_t *param);
void det_real_run(const det_real_param_t *param, const double *y, const double *apriori, int beats,
                  double *llr);

// Detector adaptation of one sector on real samples and decisions
typedef struct {
  int mu_pred;
  int mu_bias;
  int freeze_pred;
  int freeze_bias;
} det_adapt_real_ctrl_t;

void det_adapt_real_sector(det_real_param_t *param, const det_adapt_real_ctrl_t *ctrl, const double *y,
                           const double *llr, int beats);

// Layered min-sum that keeps its messages between runs
typedef struct {
  const ldpc_code_t *code;
  double alpha;
  double *app;
  double *message;
  double *q;
} ldpc_real_state_t;

int ldpc_real_new(ldpc_real_state_t *state, const ldpc_code_t *code, double alpha);
void ldpc_real_free(ldpc_real_state_t *state);
void ldpc_real_load(ldpc_real_state_t *state, const double *channel);
ldpc_result_t ldpc_real_run(ldpc_real_state_t *state, int limit, uint8_t *decision);

// Engine on real values: first decode, then global iterations on the kept samples
typedef struct {
  int runs;
  int iterations;
  int converged;
} eng_real_result_t;

int eng_real_run(const ldpc_code_t *code, const double *channel, const double *samples, int beats,
                 const double taps[FRONT_TAPS], const det_real_param_t *det, int limit, int globals,
                 eng_real_result_t *result, uint8_t *decision);

#endif
