// Servo demodulator reference model

#ifndef MK_MODEL_SERVO_H
#define MK_MODEL_SERVO_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MKS_LANES 8
#define MKS_BURSTS 4
#define MKS_FRAME_WORDS 6
#define MKS_FIELDS_AT 24
#define MKS_ACQ_WORDS 32
#define MKS_BOUNDARY_AFTER 36
#define MKS_MARK_LEN 16
#define MKS_CODE_BITS 24
#define MKS_RESULT_WORDS 32
#define MKS_CORDIC_STEPS 10
#define MKS_FIFO_FRAMES 2

// Fields of zone rows 28 and 29
typedef struct {
  uint16_t sam_pattern;
  int sam_tol;
  int burst_shift;
  int acq_delay;
  int threshold;
  int reference;
  int sam_limit;
  int offset[MKS_BURSTS];
  int burst_len;
} mks_fields_t;

// Outcome of one servo gate
typedef enum { MKS_FRAME = 0, MKS_MISS = 1, MKS_TRUNC = 2 } mks_kind_t;

typedef struct {
  mks_kind_t kind;
  int phase;                 // cell phase P*
  int mark;                  // word m of the mark, -1 when missed
  int last;                  // last frame word L
  uint32_t track;
  uint32_t sector;
  uint32_t amp[MKS_BURSTS];  // A, B, C, D
  int16_t pes;
  int16_t qpes;
  uint32_t word[MKS_FRAME_WORDS];
} mks_result_t;

// Word source: lane samples of gate word g (g may be -1); words outside the input read zero
typedef struct {
  const int8_t (*x)[MKS_LANES];
  long count;  // words in x
  long start;  // index in x of gate word 0
} mks_input_t;

// Unpack rows 28 and 29, each given as two 64-bit halves (low first)
void mks_fields_unpack(mks_fields_t *fields, const uint64_t row28[2], const uint64_t row29[2]);

// REC[k] = round(2^22 / (128 + k)), halves up
uint32_t mks_rec(int k);

// Normalized difference (p - q) / (p + q) in Q1.14
int16_t mks_ratio(uint32_t p, uint32_t q);

// Demodulate one gate of g_end words; stamp is the time stamp of gate word 0
void mks_demod(const mks_fields_t *fields, const mks_input_t *input, long g_end, uint16_t tag,
               int set, uint32_t stamp, mks_result_t *result);

// Double-precision view of a frame: exact burst DFT magnitudes and their ratios
void mks_exact_ratios(const mks_fields_t *fields, const mks_input_t *input, int mark,
                      double *pes, double *qpes);

// Servo stream: frames offered at given cycles, ready given per cycle
typedef struct {
  long offer;       // cycle in which the frame is offered to the FIFO
  int dropped;      // set by mks_stream
  long first_word;  // cycle in which word 0 is accepted, set by mks_stream
  long last_word;   // cycle in which word 5 is accepted, set by mks_stream
} mks_offer_t;

// Run the FIFO and output register until every kept frame has left or `until` is reached.
// ready(cycle, context) gives i_ss_tready in that cycle. Returns the number of dropped frames.
int mks_stream(mks_offer_t *offers, int count, int (*ready)(long cycle, void *context),
               void *context, long until);

#ifdef __cplusplus
}
#endif

#endif
