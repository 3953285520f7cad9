// Read front-end model

#ifndef MK_MODEL_FRONT_H
#define MK_MODEL_FRONT_H

#include <stdint.h>

#include "mk_model_det.h"

#define FRONT_LANES 8
#define FRONT_TAPS 16
#define FRONT_READERS 2
#define FRONT_ROWS 32
#define FRONT_ROW_COND 1
#define FRONT_ROW_FRAME 2
#define FRONT_ROW_MARKS 3
#define FRONT_ROW_FIR 4
#define FRONT_ROW_TARGET 7
#define FRONT_ROW_EQ_ADAPT 8
#define FRONT_EQ_ROWS 4
#define FRONT_ENERGY_BEATS 4096
#define FRONT_COND_LATENCY 7
#define FRONT_EQ_LATENCY 6
#define FRONT_FRAME_LATENCY 5
#define FRONT_LMS_DELAY 10
#define FRONT_LMS_RING 16

// One 128-bit zone row, word 0 holding bits 31:0
typedef struct {
  uint32_t word[4];
} front_row_t;

// Gate marker of one word or beat
typedef struct {
  int start;
  int stop;
  int set;
  int tag;
  int record;
} front_mark_t;

// Unsigned field of a row, at most 32 bits wide
uint32_t front_row_field(const front_row_t *row, int low, int width);
int front_row_signed(const front_row_t *row, int low, int width);

// Row from up to 32 hex digits, word 0 in the last eight. Returns -1 on a longer string.
int front_row_parse(front_row_t *row, const char *hex);

// Conditioning fields (row 1)
typedef struct {
  int blr_shift;
  int blr_en;
  int asym;
  int agc_gain0;
  int agc_target;
  int agc_shift;
  int agc_en;
  int ta_threshold;
  int drop_threshold;
  int ta_en;
  int drop_en;
  int ta_count;
  int drop_count;
  int erase_pre;
  int erase_post;
} front_cond_zone_t;

// One erasure detector: run length, trailing count and the window ends of the last words
#define FRONT_LEAD_MAX 3

typedef struct {
  int run;
  int trail[FRONT_LEAD_MAX + 2];
  int window[FRONT_LEAD_MAX + 1];
} front_detector_t;

typedef struct {
  front_cond_zone_t next;
  front_cond_zone_t current;
  int baseline;
  int gain;
  int gain_history[3];
  int loops_on;
  int step_b[2];
  int step_b_valid[2];
  int step_g[3];
  int step_g_valid[3];
  front_detector_t detector[2];
  int words;
  int clamped_baseline;
  int clamped_gain;
  int saturated_y;
  int saturated_z;
} front_cond_t;

void front_cond_zone(front_cond_zone_t *zone, const front_row_t *row);
void front_cond_reset(front_cond_t *cond);
void front_cond_row(front_cond_t *cond, int index, const front_row_t *row);
// One word in, its conditioned samples out. The erasure flag of a word needs the three words
// after it, so *erase receives the flag of the word three words back, and *erase_valid tells
// whether that word exists.
void front_cond_word(front_cond_t *cond, const int adc[FRONT_LANES], const front_mark_t *mark,
                     int out[FRONT_LANES], int *erase, int *erase_valid);

// Equalizer fields (rows 4 to 8)
typedef struct {
  int tap[FRONT_READERS][FRONT_TAPS];
  int g1;
  int g2;
} front_eq_zone_t;

// Equalizer output beat; a decision or sample that depends on state before the first
// gate is marked unknown
typedef struct {
  int y[FRONT_LANES];
  int y_known;
  int bits;
  int bits_known;
  int erase;
  int x[FRONT_READERS][FRONT_LANES];
  front_mark_t mark;
} front_eq_beat_t;

typedef struct {
  int value;
  int known;
  int tag;
  int record;
} front_energy_t;

// Equalizer adaptation fields (row 8)
typedef struct {
  int mu_fir;
  int mu_target;
  int freeze_fir;
  int freeze_target;
  int g1_limit;
  int g2_limit;
} front_lms_zone_t;

// Working values: taps with 12 and target with 10 extra fraction bits
typedef struct {
  int32_t h[FRONT_READERS][FRONT_TAPS];
  int32_t q[2];
} front_lms_values_t;

// Gradients of one output beat
typedef struct {
  int beat;
  int known;
  int32_t g[FRONT_READERS][FRONT_TAPS];
  int32_t t[2];
} front_lms_grad_t;

// Final values of a gate at its close beat, and the rows queued for write-back. valid is set
// when the close presents the capture, closed whenever the gate closes.
typedef struct {
  int valid;
  int closed;
  int known;
  int record;
  int set;
  int tag;
  int tap[FRONT_READERS][FRONT_TAPS];
  int g1;
  int g2;
  int writeback;
  front_row_t rows[FRONT_EQ_ROWS];
} front_eq_cap_t;

typedef struct {
  front_row_t rows[FRONT_EQ_ROWS];
  front_eq_zone_t next;
  front_eq_zone_t current;
  int readers;
  int taps_known;
  int beats;
  int x[3][FRONT_READERS][FRONT_LANES];
  int erase[3];
  front_mark_t mark[3];
  int decision[2];
  int decision_known[2];
  int window_open;
  int window_beats;
  int window_known;
  int window_tag;
  int window_record;
  uint64_t window_sum;

  // Adaptation; adapt_enable is ADAPT_CTRL.EQ as the caller drives it
  int adapt_enable;
  front_row_t adapt_row;
  int row_work[FRONT_EQ_ROWS];
  int out_beats;
  int loaded_beat;
  int live_set;
  int gate_open;
  int gate_one_beat;
  int gate_start;
  int gate_set;
  int gate_tag;
  int gate_record;
  int adapt_on;
  int superseded;
  int cap_taken;
  int values_known;
  front_lms_zone_t lms;
  front_lms_values_t work;
  front_row_t loaded_rows[FRONT_EQ_ROWS];
  front_lms_grad_t grad[FRONT_LMS_RING];
  front_eq_cap_t cap;
} front_eq_t;

void front_eq_zone(front_eq_zone_t *zone, const front_row_t rows[FRONT_EQ_ROWS]);
void front_eq_reset(front_eq_t *eq, int readers);
void front_eq_row(front_eq_t *eq, int index, const front_row_t *row);

// Row broadcast with its set and, for rows 4 to 7, whether it came from the working copy.
// A row 4 of the loaded set after the load supersedes the gate's write-back.
void front_eq_row_from(front_eq_t *eq, int index, const front_row_t *row, int set, int work);
void front_lms_zone(front_lms_zone_t *zone, const front_row_t *row);

// Rounding shift of the LMS steps
int64_t front_lms_round_shift(int64_t value, int shift);

// Push one valid input beat. Returns 1 when it completes an output beat (the previous
// input beat). Energy reports are appended to energy and counted in energy_count. eq->cap.closed
// is set when the beat's FIR event sees a close beat's marker, and eq->cap.valid as well unless a
// request took the gate's capture first.
int front_eq_beat(front_eq_t *eq, const int x[FRONT_READERS][FRONT_LANES], int erase,
                  const front_mark_t *mark,
                  front_eq_beat_t *out, front_energy_t *energy, int *energy_count);

// Capture request for a record. A request in cycle t is applied before the first input beat
// presented in cycle t - 1 or later, whose FIR event is the first in cycle t or later. Returns 1
// and fills *cap with the values in use when the open gate has that record and its capture was
// not taken yet.
int front_eq_request(front_eq_t *eq, int record, front_eq_cap_t *cap);

// Framing fields (rows 2 and 3)
typedef struct {
  int pre_len;
  int sm1_len;
  int gap_len;
  uint32_t sm1_pattern;
  int pad_len;
  int pad_pattern;
  int sm2_len;
  int sm2_en;
  uint32_t sm2_pattern;
  int sync_start;
  int sync_len;
  int sync_margin;
  int sm1_tol;
  int sm2_tol;
  int qual_breaks;
  int qual_ext;
} front_frame_zone_t;

enum { FRONT_EVENT_SYNC = 1, FRONT_EVENT_NOSYNC = 2, FRONT_EVENT_TRUNC = 3, FRONT_EVENT_DONE = 4 };

typedef struct {
  int kind;
  int tag;
  int record;
} front_event_t;

// Codeword beat. A closing beat leaves delay cycles after the truncation event, and its lanes
// carry no meaning, so the model leaves them zero.
typedef struct {
  int first;
  int last;
  int closing;
  int delay;
  int y[FRONT_LANES];
  int erase;
  int x[FRONT_READERS][FRONT_LANES];
} front_cw_beat_t;

// How a candidate ended up, for the vector tool's case checks
typedef struct {
  int found;
  int mark;
  int position;
  int mismatches;
  int replaced;
  int qualified_beat;
  int unknown_bits;
  int rival;
  int tie;
  int closing;
} front_sync_info_t;

#define FRONT_HISTORY 128

typedef struct {
  front_row_t rows[2];
  front_frame_zone_t next;
  front_frame_zone_t current;
  int active;
  int tag;
  int record;
  int position;
  int beat;
  int breaks;
  int qualified;
  int searching;
  int candidate;
  int candidate_mark;
  int candidate_position;
  int candidate_mismatches;
  int span_end;
  int codeword_start;
  int codeword_beat;
  int codeword_beats;
  int codeword_sent;
  int done;
  int stream;
  uint8_t bit[FRONT_HISTORY];
  uint8_t broken[FRONT_HISTORY];
  int y[FRONT_HISTORY];
  int x[FRONT_HISTORY][FRONT_READERS];
  int erase[FRONT_HISTORY];
  front_sync_info_t info;
} front_frame_t;

void front_frame_zone(front_frame_zone_t *zone, const front_row_t *row2, const front_row_t *row3);

// Detector parameters of a set's rows: target, rows 12 to 22 and the head from SM1. Returns -1
// when SM2 or the gap is on, whose head the parameters do not cover.
int front_det_zone(det_param_t *param, const front_row_t *rows);
void front_frame_reset(front_frame_t *frame);
void front_frame_row(front_frame_t *frame, int index, const front_row_t *row);

// Push one equalizer beat. Returns the number of events (at most two) and sets *emitted to
// the number of codeword beats that leave (at most two, both closing beats after a truncation).
int front_frame_beat(front_frame_t *frame, const front_eq_beat_t *in, int code_mb,
                     front_cw_beat_t out[2], int *emitted, front_event_t events[2]);

#endif
