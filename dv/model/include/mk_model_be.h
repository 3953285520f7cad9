// Back-end model: scheduler, engines and commit

#ifndef MK_MODEL_BE_H
#define MK_MODEL_BE_H

#include <stdint.h>

#include "mk_model_eng.h"
#include "mk_model_ldpc.h"

#define BE_SLOTS_MAX 16
#define BE_RECOVERY_MAX 2
#define BE_BUFFERS_MAX (BE_SLOTS_MAX + BE_RECOVERY_MAX)
#define BE_RING_MAX (2 * BE_SLOTS_MAX)
#define BE_ENGINES_MAX 4
#define BE_SECTORS_MAX 4096
#define BE_NOW_BITS 24
#define BE_POOL_MIN (-(1L << 23))
#define BE_POOL_MAX ((1L << 23) - 1)

// Status codes of the status beat
enum {
  BE_OK = 0,
  BE_ITER = 1,
  BE_DEADLINE = 2,
  BE_CRC = 3,
  BE_FORCED = 4,
  BE_NOSYNC = 5,
  BE_TRUNC = 6
};

// Record states
enum {
  BE_REC_EMPTY,
  BE_REC_WAIT,
  BE_REC_LINE,
  BE_REC_PARAM,
  BE_REC_READY,
  BE_REC_DECODE,
  BE_REC_DECIDED,
  BE_REC_COMMIT
};

// Buffer owners
enum {
  BE_OWN_FREE,
  BE_OWN_LINE,
  BE_OWN_PARAM,
  BE_OWN_HELD,
  BE_OWN_ENGINE,
  BE_OWN_COMMIT,
  BE_OWN_RECOVERY,
  BE_OWN_RJOB
};

// Recovery slot states (STATE of RSTATUS)
enum { BE_RSLOT_EMPTY, BE_RSLOT_HELD, BE_RSLOT_SETUP, BE_RSLOT_JOB, BE_RSLOT_RESULT };

// Outcomes of a recovery command (CODE of RERROR)
enum { BE_RERR_NONE, BE_RERR_EMPTY, BE_RERR_BUSY, BE_RERR_CODE, BE_RERR_OP };

// SET_* bits of RCMD, shifted down by 8
#define BE_SET_FIR 1
#define BE_SET_TARGET 2
#define BE_SET_ERASE 4
#define BE_SET_LIMITS 8

// Settings registers of one recovery slot
typedef struct {
  int iter_limit;
  int global_limit;
  int erase_mode;
  int erase_start;
  int erase_length;
  int g1;
  int g2;
  int tap[ENG_READERS][ENG_TAPS];
} be_rec_settings_t;

// A write to RCMD in a cycle, with the slot's settings as they stand then
#define BE_REC_CMDS_MAX 64

typedef struct {
  long cycle;
  int slot;
  int op;
  int set_bits;
  be_rec_settings_t settings;

  // Outcome
  int code;
} be_rec_cmd_t;

// One finished recovery job and its result record
#define BE_REC_RESULTS_MAX 64

typedef struct {
  int slot;
  int buffer;
  int sector;
  int command;
  eng_area_t area;
  int status;
  int has_data;
  int iterations;
  int globals;
  long cycles;
  int dispatches;
  long request_cycle;
  long dispatch_cycle;
  int engine;
  long done_cycle;
  long commit_start;
  long commit_done;
  int stream_index;
} be_rec_result_t;

// Zone fields of the back end (rows 24 and 25) and the pool cap register
typedef struct {
  int iter_limit;
  long budget;
  long sector_time;
  long commit_time;
  long global_cost;
  int global_limit;
  long credit_cap;
} be_zone_t;

// Engine plan of one sector. Pass 0 is the first decode and pass p > 0 follows global
// iteration p. Offsets count from the dispatch cycle. After pass p the engine either
// ends, with o_done at done_offset[p], or starts global iteration p + 1 at
// decide_offset[p] when o_global_ok is high in that cycle.
#define BE_PASSES_MAX 8

typedef struct {
  int passes;
  long done_offset[BE_PASSES_MAX];
  long decide_offset[BE_PASSES_MAX];
  int converged[BE_PASSES_MAX];
  int iterations[BE_PASSES_MAX];
  long decoder_start[BE_PASSES_MAX];
} be_plan_t;

// One sector of a run
typedef struct {
  long gate_cycle;
  long sync_cycle;     // -1 for no sync mark
  long line_end_cycle; // cycle of i_line_end
  long trunc_cycle;    // -1 unless the gate falls inside the codeword
  int tag;
  int set;
  be_zone_t zone;
  int crc_fail_if_converged;

  // First-pass LLRs of the codeword (NB x Z), kept samples and parameter area, owned by the
  // caller. Without samples the engine makes no global iteration.
  const int *llr;
  const eng_samples_t *samples;
  eng_area_t area;
  int from_samples;

  // Results of the run
  int admitted;
  int refused;
  int record;
  int buffer;
  int forced;
  int status;
  int has_data;
  int decoded;
  int iterations;
  int globals;
  long cycles;
  long deadline;
  long dispatch_cycle;
  int dispatch_engine;
  long done_cycle;
  long decided_cycle;
  long commit_start;
  long commit_done;
  long busy_cycles;
  int committed;
  int commit_index;
  int stream_index;
  long gate_last; // last cycle of the read gate, 0 when not known

  // Parameter area as recovery last rewrote it
  eng_area_t job_area;
  int area_rewritten;
} be_sector_t;

// Read stream readiness
typedef struct {
  int mode;        // 0 always ready, 1 random, 2 one cycle in period, 3 held off until a cycle
  int period;
  uint32_t seed;
  long hold_until;
} be_ready_t;

typedef struct {
  int slots;
  int engines;
  int recovery_slots;
  int param_latency;   // cycles from the line end to i_param_done
  int commit_lead;     // cycles from o_commit_valid to the first beat offered to the queue
  int commit_queue;    // beats the commit queue holds
  int recovery_hold;   // cycles after a handover at which a release is written, 0 for none
  int code_valid;      // the loaded code is valid for re-decode commands

  // Recovery commands, sorted by cycle, and the results of their jobs
  be_rec_cmd_t *rec_cmd;
  int rec_cmds;
  be_rec_result_t *rec_result;
  be_ready_t ready;
  const ldpc_code_t *code;
  long max_cycles;
  int trace;
} be_cfg_t;

// Summary of a run
typedef struct {
  long cycles;
  int committed;
  int forced;
  int refused;
  int out_of_order;
  long pool_min;
  long pool_max;
  long engine_busy;
  int status_count[8];
  int rec_handovers;
  int rec_results;
  int rec_dispatches;
  int rec_aborts;
  int rec_releases;
  int stream_records;
} be_result_t;

// Engine runs and abort timing of a sector, from the engine model
long be_engine_abort_done(const ldpc_code_t *code, const be_sector_t *sector, int pass, long offset);
void be_engine_plan(const ldpc_code_t *code, const be_sector_t *sector, be_plan_t *plan);
void be_plan_of(const ldpc_code_t *code, const int *llr, const eng_samples_t *samples, const eng_area_t *area,
                int from_samples, int globals, be_plan_t *plan);

// Parameter area of a re-decode: the buffer's area with the fields of each set bit replaced
void be_job_area(const eng_area_t *area, int set_bits, const be_rec_settings_t *settings, eng_area_t *job);

// Cycles from the command to o_rjob_request for the SET_* bits, with the sequence starting in q
long be_job_request_offset(int set_bits);

// Run the scheduler cycle by cycle over the sectors, sorted by gate cycle
int be_run(const be_cfg_t *cfg, be_sector_t *sectors, int count, be_result_t *result);

const char *be_status_name(int status);

#endif
