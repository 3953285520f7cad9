// Engine model: first decode, global iterations, write-back

#ifndef MK_MODEL_ENG_H
#define MK_MODEL_ENG_H

#include <stdint.h>

#include "mk_model_det.h"
#include "mk_model_ldpc.h"

#define ENG_READERS 2
#define ENG_TAPS 16
#define ENG_LANES 8
#define ENG_BEATS_MAX (4101 + 32 * LDPC_MB_MAX)
#define ENG_RUNS_MAX 8
#define ENG_WRITE_TAIL 133
#define ENG_PASS_START 136
#define ENG_AREA_WORDS 8

// Kept baud samples and erasure flags of one sector, one word per codeword beat
typedef struct {
  int readers;
  int beats;
  int8_t x[ENG_BEATS_MAX][ENG_READERS][ENG_LANES];
  uint8_t erase[ENG_BEATS_MAX];
} eng_samples_t;

// Parameter area fields
typedef struct {
  int seed;
  int iter_limit;
  int global_limit;
  int set;
  int tag;
  int erase_mode;
  int erase_start;
  int erase_length;
  int tap[ENG_READERS][ENG_TAPS];
  det_param_t det;
} eng_area_t;

// Result of one dispatch. Offsets count from the dispatch cycle. Run g is the decoder's
// run after g global iterations; decide[g] is the cycle of its o_done, in which the engine
// samples i_global_ok, and done[g] the engine's o_done if it writes back after run g.
typedef struct {
  int runs;
  long start[ENG_RUNS_MAX];
  long decide[ENG_RUNS_MAX];
  long done[ENG_RUNS_MAX];
  long cycles[ENG_RUNS_MAX];
  int iterations[ENG_RUNS_MAX];
  int converged[ENG_RUNS_MAX];
  long abort_done;
} eng_result_t;

// Area words as the slot stores them, and back
void eng_area_pack(const eng_area_t *area, uint32_t words[ENG_AREA_WORDS][8]);

// Run a dispatch. Runs stop at convergence or after max_globals global iterations, and
// decision holds the hard decisions of the last run made. With abort_offset > 0 the
// engine is aborted in that cycle and abort_done is its o_abort_done offset.
int eng_run(const ldpc_code_t *code, const int *slot_llr, const eng_samples_t *samples,
            const eng_area_t *area, int from_samples, int max_globals, long abort_offset,
            eng_result_t *result, uint8_t *decision);

// Transmitted beats of a sector: 4,100 payload beats, 32 per parity column and the pad beat
int eng_beats(const ldpc_code_t *code);

// Codeword bit of lane l of beat b
int eng_bit_of(const ldpc_code_t *code, int beat, int lane);

#endif
