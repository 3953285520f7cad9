// Timing recovery bit-exact model

#ifndef MK_MODEL_ITRX_H
#define MK_MODEL_ITRX_H

#include <stdint.h>

#define ITRX_LANES 8
#define ITRX_READERS 2
#define ITRX_FRAC 22
#define ITRX_PHASES 32
#define ITRX_TAPS 6
#define ITRX_LINE_LATENCY 35
#define ITRX_INTERP_LATENCY 4
#define ITRX_ERROR_LATENCY 5
#define ITRX_ISSUE_DELAY 21
#define ITRX_WINDOWS 6
#define ITRX_WINDOW_BITS 16
#define ITRX_PHASE_BIT 48
#define ITRX_WINDOW_ERASED_MAX 4
#define ITRX_WINDOW_ERASED_MAX_BOTH 8
#define ITRX_POSITION_STAGE 1
#define ITRX_TAP_STAGE 4
#define ITRX_THRESHOLD_STAGE 5
#define ITRX_WEIGHT_ONE 4
#define ITRX_BASE_MIN (-6)
#define ITRX_BASE_MAX 12
#define ITRX_HISTORY 64
#define ITRX_GATES 16
#define ITRX_DEPTH 16

// Zone row 0 fields
typedef struct {
  uint32_t ratio;
  uint32_t pre_freq;
  int kp;
  int ki;
  int handover;
  int tap;
  int threshold;
  int reader_delay;
  int kp_frac;
  int ki_frac;
  int both_readers;
  int kp_acq;
  int ki_acq;
  int kp_acq_frac;
  int ki_acq_frac;
  int acq_len;
  int weight0;
  int weight1;
} itrx_row_t;

// Inputs of one cycle
typedef struct {
  int rst_n;
  uint64_t data[ITRX_READERS];
  uint8_t erase[ITRX_READERS];
  int start;
  int stop;
  unsigned set;
  unsigned tag;
  unsigned record;
  int zrow_valid;
  unsigned zrow_set;
  unsigned zrow_index;
  uint32_t zrow_word[4];
} itrx_in_t;

// Output registers, with a known mask per lane
typedef struct {
  int valid;
  uint64_t data[ITRX_READERS];
  uint8_t erase[ITRX_READERS];
  uint8_t data_known[ITRX_READERS];
  uint8_t erase_known[ITRX_READERS];
  int start;
  int stop;
  unsigned start_lane;
  unsigned stop_lane;
  unsigned set;
  unsigned tag;
  unsigned record;
  long long window[ITRX_LANES];
} itrx_out_t;

// One baud sample on its way to the elastic buffer
typedef struct {
  int value[ITRX_READERS];
  int erase[ITRX_READERS];
  int data_known[ITRX_READERS];
  int erase_known[ITRX_READERS];
  int start;
  int stop;
  int gate;
  long long window;
} itrx_baud_t;

// One gate as the model follows it
typedef struct {
  long long first_word;
  long long nco_start;
  long long nco_stop;
  itrx_row_t row;
  unsigned set;
  unsigned tag;
  unsigned record;

  // Estimator state
  long long accum_c[ITRX_WINDOWS];
  long long accum_s[ITRX_WINDOWS];
  int angle[ITRX_WINDOWS];
  int window_done[ITRX_WINDOWS];
  int window_erased[ITRX_WINDOWS];
  int window_mask;
  long long issue;
  long long freq;
  long long error_d;
  long long phase_e;
  long long step;
  long long step_bit;
  long long step_cycle;
  long long acq_windows;
  int acq_last;
  int freq_dropped;
  int step_dropped;
  int stop_marked;
  long long terms;
  long long level_min;
  long long level_max;
} itrx_gate_t;

// Word history of the delay line
typedef struct {
  long long cycle;
  uint64_t data[ITRX_READERS];
  uint8_t erase[ITRX_READERS];
} itrx_word_t;

typedef struct {
  long long cycle;
  long long known_from;
  int readers;

  // Rows and gates
  itrx_row_t next_row;
  itrx_row_t nco_row;
  itrx_row_t old_row;
  long long row_from;
  itrx_gate_t gates[ITRX_GATES];
  long long gate_count;
  long long est_gate;
  long long nco_gate;

  // Delay line and estimator input
  itrx_word_t history[ITRX_HISTORY];

  // NCO and loop
  long long mu;
  long long bit_count;
  long long period;
  long long freq;
  long long phase;
  long long error;
  int error_acq;

  // End of the acquisition span, a bit count
  long long acq_end;

  // Interpolator pipeline, one window per cycle
  itrx_baud_t pipe[ITRX_INTERP_LATENCY + 1][ITRX_LANES];
  int pipe_count[ITRX_INTERP_LATENCY + 1];

  // Short path over the compacted reader 0 stream
  int stream_x[ITRX_READERS][3];
  int stream_tracked[3];
  int stream_fill;
  long long stream_z_prev[ITRX_READERS];
  int stream_d_prev[ITRX_READERS];
  long long error_due[8];
  int acq_due[8];

  // Stop waiting for the next instant laid
  int stop_held;

  // Elastic buffer and output register
  itrx_baud_t fifo[ITRX_DEPTH];
  int level;
  itrx_out_t out;

  // Diagnostics
  int unknown_tracked;
  int overflow;
  long long window_sizes[ITRX_LANES + 1];
  long long mu_clamped;
  long long period_clamped;
  long long freq_saturated;
  long long phase_saturated;
  long long base_clamped[ITRX_READERS];
  long long combined_samples;
  long long full_levels;

  // Instants of the gate at the NCO as gate sample times in Q.22, when a trace buffer is given
  long long *trace;
  long trace_max;
  long trace_count;
} itrx_t;

// Tables from the defining formulas
extern int itrx_coef[ITRX_PHASES][ITRX_TAPS];
extern int itrx_sine[64];
extern int itrx_hann[64];
extern int itrx_atan[16];
void itrx_tables_init(void);

// Fixed-point helpers
long long itrx_round_shift(long long value, int shift);
long long itrx_floor_shift(long long value, int shift);
itrx_row_t itrx_row_decode(const uint32_t word[4]);
int itrx_cordic(long long c, long long s);

// Model
void itrx_init(itrx_t *model, int readers);
void itrx_step(itrx_t *model, const itrx_in_t *in);

#endif
