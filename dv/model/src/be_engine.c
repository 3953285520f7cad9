// Engine timing for the back-end model

#include <stdlib.h>
#include <string.h>

#include "mk_model_be.h"

// Cycle of o_abort_done, counted from the dispatch, for an abort at offset from the dispatch
long be_engine_abort_done(const ldpc_code_t *code, const be_sector_t *sector, int pass, long offset) {
  eng_result_t result;
  eng_run(code, sector->llr, sector->samples, &sector->area, sector->from_samples, pass, offset, &result, NULL);
  return result.abort_done;
}

// Plan of every run the engine can make: it ends after run p or takes global iteration p + 1
void be_engine_plan(const ldpc_code_t *code, const be_sector_t *sector, be_plan_t *plan) {
  eng_result_t result;
  int globals = sector->samples ? sector->area.global_limit : 0;

  memset(plan, 0, sizeof(*plan));
  if (eng_run(code, sector->llr, sector->samples, &sector->area, sector->from_samples, globals, 0, &result, NULL)) {
    return;
  }
  plan->passes = result.runs;
  for (int p = 0; p < result.runs && p < BE_PASSES_MAX; p++) {
    plan->decoder_start[p] = result.start[p];
    plan->done_offset[p] = result.done[p];
    plan->decide_offset[p] = result.decide[p];
    plan->converged[p] = result.converged[p];
    plan->iterations[p] = result.iterations[p];
  }
}
