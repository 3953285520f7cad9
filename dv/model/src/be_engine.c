// Engine timing, first decode

#include <stdlib.h>
#include <string.h>

#include "mk_model_be.h"

// Read requests of words 0 to 128 + MB, loads of the columns they do not cover,
// then the decoder start in the next cycle
static long decoder_start_offset(const ldpc_code_t *code) { return 3 + code->nb; }

// Hard-decision reads of columns 0 to 128, writes two cycles later, o_done two after that
#define BE_WRITE_TAIL 133

long be_engine_first_cycles(const ldpc_code_t *code, long decoder_cycles) {
  return decoder_start_offset(code) + decoder_cycles + BE_WRITE_TAIL;
}

// Cycle of o_abort_done, counted from the dispatch, for an abort at offset from the dispatch
long be_engine_abort_done(const ldpc_code_t *code, const int *llr, int limit, long offset) {
  long start = decoder_start_offset(code);
  ldpc_fixed_cfg_t cfg = {limit, 0, NULL, 0};
  ldpc_fixed_result_t full = ldpc_decode_fixed(code, &cfg, llr, NULL);

  // Idle decoder: it answers two cycles after the abort, the engine two after that
  if (offset <= start || offset >= start + full.done_cycle) return offset + 4;

  // Decoding: the decoder ends its layer, the engine adds two cycles
  cfg.abort_cycle = offset - start;
  ldpc_fixed_result_t aborted = ldpc_decode_fixed(code, &cfg, llr, NULL);
  return start + aborted.abort_done_cycle + 2;
}

// Plan of a first decode only: the engine ends after pass 0
void be_engine_plan(const ldpc_code_t *code, const int *llr, int limit, be_plan_t *plan,
                    uint8_t *decision) {
  ldpc_fixed_cfg_t cfg = {limit, 0, NULL, 0};
  ldpc_fixed_result_t result = ldpc_decode_fixed(code, &cfg, llr, decision);

  memset(plan, 0, sizeof(*plan));
  plan->passes = 1;
  plan->decoder_start[0] = decoder_start_offset(code);
  plan->done_offset[0] = be_engine_first_cycles(code, result.done_cycle);
  plan->decide_offset[0] = plan->decoder_start[0] + result.done_cycle;
  plan->converged[0] = result.converged;
  plan->iterations[0] = result.iterations;
}
