// Detector adaptation reference model

#ifndef MK_MODEL_DADAPT_H
#define MK_MODEL_DADAPT_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define DADAPT_LANES 8
#define DADAPT_CONDS 32
#define DADAPT_ROWS 10
#define DADAPT_ROW_FIRST 12
#define DADAPT_ROW_TARGET 7
#define DADAPT_ROW_CTRL 23
#define DADAPT_WORDS (DADAPT_ROWS * 4)
#define DADAPT_LAG 7
#define DADAPT_RING 16
#define DADAPT_FRAC 8

// Rows 12 to 21 as one 1,280-bit vector, word 0 holding bits 31:0 of row 12
typedef struct {
  uint32_t word[DADAPT_WORDS];
} dadapt_rows_t;

// Fields of one condition
typedef struct {
  int p[3];
  int bias;
  int weight;
  int offset;
} dadapt_cond_t;

// Row 23
typedef struct {
  int mu_pred;
  int mu_bias;
  int freeze_pred;
  int freeze_bias;
  int mu_weight;
  int weight_adapt;
} dadapt_ctrl_t;

// Gradients of one detector output beat
typedef struct {
  int beat;
  int64_t d[DADAPT_CONDS][3];
  int64_t e[DADAPT_CONDS];
  int64_t f[DADAPT_CONDS];
} dadapt_grad_t;

// Output beat of the line detector with the samples that produced it
typedef struct {
  int start;
  int stop;
  int record;
  int llr[DADAPT_LANES];
  int y[DADAPT_LANES];
  int erase;  // bit per lane
} dadapt_beat_t;

// Final values of a sector, and whether its rows are queued for write-back
typedef struct {
  int valid;
  int record;
  int set;
  int writeback;
  dadapt_rows_t rows;
} dadapt_cap_t;

typedef struct {
  // Broadcast copies and the gate's switched copies
  uint32_t ctrl_row;
  int row_work[DADAPT_ROWS];
  int gate_set;
  uint32_t gate_ctrl_row;
  int gate_work[DADAPT_ROWS];
  dadapt_rows_t gate_rows;
  int gate_g1;
  int gate_g2;

  // Sector state
  int live_set;
  int loaded;
  int open;
  int start_beat;
  int set;
  int record;
  int adapt_on;
  int superseded;
  int g1;
  int g2;
  dadapt_ctrl_t ctrl;
  dadapt_rows_t loaded_rows;
  int32_t a[DADAPT_CONDS][3];
  int32_t b[DADAPT_CONDS];

  // Power estimates with eight fraction bits, live weights and offsets, and whether the open
  // sector adapts its weights
  int32_t m[DADAPT_CONDS];
  int live_weight[DADAPT_CONDS];
  int live_offset[DADAPT_CONDS];
  int weight_on;

  // Beat history
  int beats;
  int have_prev;
  dadapt_beat_t prev;
  int prev_number;
  int history_bits;   // decided bits b(k-1) .. b(k-4) in bits 0 to 3
  int history_y[4];   // samples of the last four bits, newest first
  int history_ok[4];  // 0 for erased or before codeword bit 0
  int codeword_bits;  // bits since the start beat
  dadapt_grad_t grad[DADAPT_RING];
  dadapt_cap_t cap;
} dadapt_t;

// Double-precision path of the same loop: real taps and biases in LSBs of P and BIAS, no
// rounding, floor or error clamp; loads, instants, freeze and ranges as in the fixed path
typedef struct {
  int beat;
  double d[DADAPT_CONDS][3];
  double e[DADAPT_CONDS];
  double f[DADAPT_CONDS];
} dadapt_real_grad_t;

typedef struct {
  dadapt_t fixed_view;  // load, mark and history bookkeeping shared with the fixed path
  double a[DADAPT_CONDS][3];
  double b[DADAPT_CONDS];
  double m[DADAPT_CONDS];
  double live_weight[DADAPT_CONDS];
  double live_offset[DADAPT_CONDS];
  double closed_a[DADAPT_CONDS][3];
  double closed_b[DADAPT_CONDS];
  double closed_weight[DADAPT_CONDS];
  double closed_offset[DADAPT_CONDS];
  dadapt_real_grad_t grad[DADAPT_RING];
} dadapt_real_t;

void dadapt_real_reset(dadapt_real_t *st);
void dadapt_real_row(dadapt_real_t *st, int index, const uint32_t row[4], int set, int work);
void dadapt_real_mark(dadapt_real_t *st, int set, const dadapt_rows_t *rows,
                      const uint32_t target[4]);
void dadapt_real_beat(dadapt_real_t *st, const dadapt_beat_t *beat, int adapt);

// Weight, log level and the start of the power estimate from the constant tables
int dadapt_weight_of(int m);
int dadapt_level_of(int m);
int dadapt_power_of(int weight);

// Condition c of a row vector
void dadapt_cond_get(const dadapt_rows_t *rows, int c, dadapt_cond_t *cond);
void dadapt_cond_set(dadapt_rows_t *rows, int c, const dadapt_cond_t *cond);

void dadapt_reset(dadapt_t *st);

// Zone row broadcast (index 12 to 21 with its copy flag, 23). Row 12 of the loaded set after
// the load supersedes the sector's write-back.
void dadapt_row(dadapt_t *st, int index, const uint32_t row[4], int set, int work);

// The gate's start marker leaves the equalizer: rows 12 to 21 and row 7 of the gate
void dadapt_mark(dadapt_t *st, int set, const dadapt_rows_t *rows, const uint32_t target[4]);

// One valid detector output beat; adapt is ADAPT_CTRL.DET. st->cap.valid is set when the beat
// is a stop beat that closes an open sector.
void dadapt_beat(dadapt_t *st, const dadapt_beat_t *beat, int adapt);

#ifdef __cplusplus
}
#endif

#endif
