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

// Plan of every run an engine can make from a slot and an area
void be_plan_of(const ldpc_code_t *code, const int *llr, const eng_samples_t *samples, const eng_area_t *area,
                int from_samples, int globals, be_plan_t *plan) {
  eng_result_t result;

  memset(plan, 0, sizeof(*plan));
  if (eng_run(code, llr, samples, area, from_samples, globals, 0, &result, NULL)) return;
  plan->passes = result.runs;
  for (int p = 0; p < result.runs && p < BE_PASSES_MAX; p++) {
    plan->decoder_start[p] = result.start[p];
    plan->done_offset[p] = result.done[p];
    plan->decide_offset[p] = result.decide[p];
    plan->converged[p] = result.converged[p];
    plan->iterations[p] = result.iterations[p];
  }
}

// Plan of a sector: the engine ends after run p or takes global iteration p + 1
void be_engine_plan(const ldpc_code_t *code, const be_sector_t *sector, be_plan_t *plan) {
  int globals = sector->samples ? sector->area.global_limit : 0;
  be_plan_of(code, sector->llr, sector->samples, &sector->area, sector->from_samples, globals, plan);
}

// Area of a re-decode: fields of every set bit come from the slot's settings
void be_job_area(const eng_area_t *area, int set_bits, const be_rec_settings_t *settings, eng_area_t *job) {
  *job = *area;
  if (set_bits & BE_SET_FIR) memcpy(job->tap, settings->tap, sizeof(job->tap));
  if (set_bits & BE_SET_TARGET) {
    job->det.g1 = settings->g1;
    job->det.g2 = settings->g2;
  }
  if (set_bits & BE_SET_ERASE) {
    job->erase_mode = settings->erase_mode;
    job->erase_start = settings->erase_start;
    job->erase_length = settings->erase_length;
  }
  if (set_bits & BE_SET_LIMITS) {
    job->iter_limit = settings->iter_limit;
    job->global_limit = settings->global_limit;
  }
}

// Request offset from the sequence start: word 0 read, merged and written, then the FIR words
long be_job_request_offset(int set_bits) {
  int word0 = (set_bits & (BE_SET_TARGET | BE_SET_ERASE | BE_SET_LIMITS)) != 0;
  int fir = (set_bits & BE_SET_FIR) != 0;
  long last_write = 0;
  if (word0) last_write = 4;
  if (fir) last_write = word0 ? 6 : 2;
  return last_write + 1;
}
