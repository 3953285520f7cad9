// Cycle-counted back-end model

#include <limits.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_be.h"

#define NONE (-1)
#define NOW_MASK ((1L << BE_NOW_BITS) - 1)
#define NOW_HALF (1L << (BE_NOW_BITS - 1))
#define COMMIT_BEATS 513
#define GLOBALS_MAX 7
#define COMMIT_STATUS_LEAD 1

enum { ENG_IDLE, ENG_BUSY, ENG_ABORTING };

typedef struct {
  int state;
  int sector;
  int buffer;
  int status;
  int has_data;
  int decoded;
  int no_buffer;
  int truncated;
  int engine;
} rec_t;

typedef struct {
  int owner;
  int record;
  int engine;
  long deadline;
  int expired;
  long global_cost;
  int global_limit;
  long release_at;
  int pending;
} buf_t;

typedef struct {
  int state;
  int record;
  int gen;
  int globals;
  int sector;
  long dispatch;
  int pass;
  long done_at;
  long abort_done_at;
  be_plan_t plan;
  int job;
  int job_result;
} eng_t;

typedef struct {
  rec_t rec[BE_RING_MAX];
  buf_t buf[BE_BUFFERS_MAX];
  eng_t eng[BE_ENGINES_MAX];
  int head;
  int count;
  int commit_busy;
  int recovery_held;
  long pool;
  int global_ok[BE_ENGINES_MAX];
  int global_why[BE_ENGINES_MAX];
} state_t;

// Conditions that hold a global iteration back, as the trace names them
#define WHY_POOL 1
#define WHY_DEADLINE 2
#define WHY_LIMIT 4

// Commit unit and read stream
typedef struct {
  int active;
  int record;
  long job_cycle;
  int beats;
  int queued;
  int sent;
  long queue_cycle[COMMIT_BEATS];
  long done_cycle;
  int result;
} commit_t;

// Recovery slot as the recovery unit keeps it
typedef struct {
  int state;
  int buffer;
  int sector;
  int first;
  int set_bits;
  int command;
  be_rec_settings_t settings;
  long command_cycle;
  long request_at;
  int sequence;
  int result;
  long offered_at;
} rslot_t;

const char *be_status_name(int status) {
  static const char *names[] = {"OK", "ITER", "DEADLINE", "CRC", "FORCED", "NOSYNC", "TRUNC", "?"};
  return names[status >= 0 && status < 7 ? status : 7];
}

static int ready_at(const be_ready_t *ready, long cycle, uint32_t *lcg) {
  switch (ready->mode) {
    case 1:
      *lcg = *lcg * 1664525u + 1013904223u;
      return (*lcg >> 16) & 1;
    case 2:
      return ready->period > 0 && cycle % ready->period == 0;
    case 3:
      return cycle >= ready->hold_until;
    default:
      return 1;
  }
}

// Engine plan and abort timing of a recovery job. A sector without kept samples (a run of
// stored LLRs) is decoded from its slot LLRs without global iterations instead.
static void job_plan(const ldpc_code_t *code, const be_sector_t *sector, const eng_area_t *area,
                     be_plan_t *plan) {
  int from_samples = sector->samples != NULL;
  be_plan_of(code, sector->llr, sector->samples, area, from_samples, from_samples ? area->global_limit : 0, plan);
}

static long job_abort_done(const ldpc_code_t *code, const be_sector_t *sector, const eng_area_t *area,
                           long offset) {
  eng_result_t result;
  int from_samples = sector->samples != NULL;
  eng_run(code, sector->llr, sector->samples, area, from_samples, from_samples ? area->global_limit : 0, offset,
          &result, NULL);
  return result.abort_done;
}

// One cycle of the commit unit on the read stream
static void commit_step(commit_t *commit, const be_cfg_t *cfg, long t, uint32_t *lcg) {
  if (!commit->active || t < commit->job_cycle) return;
  int ready = ready_at(&cfg->ready, t, lcg);
  if (commit->sent < commit->queued && ready && commit->queue_cycle[commit->sent] < t) commit->sent++;
  long lead = commit->beats == 1 ? COMMIT_STATUS_LEAD : cfg->commit_lead;
  if (commit->queued < commit->beats && t >= commit->job_cycle + lead + commit->queued &&
      commit->queued - commit->sent < cfg->commit_queue) {
    commit->queue_cycle[commit->queued] = t;
    commit->queued++;
    if (commit->queued == commit->beats) commit->done_cycle = t;
  }
}

// Engine phase that an abort meets, from the engine's plan and the offset of o_abort
static const char *abort_phase(const eng_t *engine, long offset) {
  const be_plan_t *plan = &engine->plan;
  int pass = engine->pass;
  if (plan->passes == 0) return "load";
  if (offset < plan->decoder_start[pass]) return pass == 0 ? "load" : "detector";
  if (offset <= plan->decide_offset[pass]) return "ldpc";
  return "writeback";
}

static void trace_abort(const be_cfg_t *cfg, long t, int e, const char *kind, const eng_t *engine) {
  if (!cfg->trace) return;
  printf("be: cycle %ld abort %d %s %s pass %d offset %ld done %ld\n", t, e, kind,
         abort_phase(engine, t + 1 - engine->dispatch), engine->pass, t + 1 - engine->dispatch,
         engine->abort_done_at);
}

static int holds_buffer(int owner) {
  return owner == BE_OWN_LINE || owner == BE_OWN_PARAM || owner == BE_OWN_HELD ||
         owner == BE_OWN_ENGINE || owner == BE_OWN_COMMIT;
}

static long wrap(long value) { return value & NOW_MASK; }

// Decide a record and release what its state held
static void decide(state_t *next, int r, int status, int has_data) {
  next->rec[r].state = BE_REC_DECIDED;
  next->rec[r].status = status;
  next->rec[r].has_data = has_data;
}

int be_run(const be_cfg_t *cfg, be_sector_t *sectors, int count, be_result_t *result) {
  static state_t now_state;
  static state_t next;
  static commit_t commit;
  static commit_t rcommit;
  static rslot_t rslot[BE_RECOVERY_MAX];
  static rslot_t rnext[BE_RECOVERY_MAX];
  static long release_at[BE_BUFFERS_MAX];
  static int release_slot[BE_BUFFERS_MAX];
  static long hand_at[BE_BUFFERS_MAX];
  static int hand_sector[BE_BUFFERS_MAX];
  static int hand_status[BE_BUFFERS_MAX];
  static long rjob_done_at[BE_RECOVERY_MAX];
  int next_command = 0;
  int sequence_slot = NONE;
  long sequence_request = 0;
  state_t *s = &now_state;
  const ldpc_code_t *code = cfg->code;
  int ring = 2 * cfg->slots;
  int buffers = cfg->slots + cfg->recovery_slots;
  int next_gate = 0;
  int committed = 0;
  uint32_t lcg = cfg->ready.seed;

  if (cfg->slots < 4 || cfg->slots > BE_SLOTS_MAX || cfg->engines < 1 ||
      cfg->engines > BE_ENGINES_MAX || cfg->recovery_slots < 0 ||
      cfg->recovery_slots > BE_RECOVERY_MAX || count > BE_SECTORS_MAX) {
    return -1;
  }

  memset(s, 0, sizeof(*s));
  memset(&commit, 0, sizeof(commit));
  memset(&rcommit, 0, sizeof(rcommit));
  memset(rslot, 0, sizeof(rslot));
  for (int k = 0; k < BE_RECOVERY_MAX; k++) {
    rslot[k].buffer = NONE;
    rslot[k].result = NONE;
    rjob_done_at[k] = NONE;
  }
  for (int b = 0; b < BE_BUFFERS_MAX; b++) {
    release_at[b] = NONE;
    release_slot[b] = NONE;
    hand_at[b] = NONE;
  }
  for (int k = 0; k < cfg->rec_cmds; k++) {
    cfg->rec_cmd[k].code = NONE;
    if (k > 0 && cfg->rec_cmd[k].cycle < cfg->rec_cmd[k - 1].cycle) return -1;
  }
  memset(result, 0, sizeof(*result));
  result->pool_min = BE_POOL_MAX;
  result->pool_max = BE_POOL_MIN;
  for (int b = 0; b < buffers; b++) s->buf[b].owner = BE_OWN_FREE;
  for (int i = 0; i < count; i++) {
    be_sector_t *sector = &sectors[i];
    sector->admitted = 0;
    sector->refused = 0;
    sector->record = NONE;
    sector->buffer = NONE;
    sector->forced = 0;
    sector->status = NONE;
    sector->has_data = 0;
    sector->decoded = 0;
    sector->iterations = 0;
    sector->globals = 0;
    sector->cycles = 0;
    sector->deadline = NONE;
    sector->dispatch_cycle = NONE;
    sector->dispatch_engine = NONE;
    sector->done_cycle = NONE;
    sector->decided_cycle = NONE;
    sector->commit_start = NONE;
    sector->commit_done = NONE;
    sector->busy_cycles = 0;
    sector->committed = 0;
    sector->commit_index = NONE;
    sector->stream_index = NONE;
  }

  for (long t = 0; t < cfg->max_cycles; t++) {
    long now = wrap(t);
    int force_end = 0;
    int commit_start = NONE;
    int new_sync = 0;
    long budget = 0;
    long cap_budget = next_gate > 0 ? sectors[next_gate - 1].zone.budget : sectors[0].zone.budget;
    long cap_register = next_gate > 0 ? sectors[next_gate - 1].zone.credit_cap : sectors[0].zone.credit_cap;
    int completed[BE_ENGINES_MAX] = {0};
    int armed[BE_BUFFERS_MAX] = {0};

    memcpy(&next, s, sizeof(next));

    // Commit unit: queue beats, send them on the read stream
    if (rcommit.active) {
      commit_step(&rcommit, cfg, t, &lcg);
    } else {
      commit_step(&commit, cfg, t, &lcg);
    }
    memcpy(rnext, rslot, sizeof(rnext));

    // Recovery result done: the slot is held again in the next cycle, and a held record follows
    if (rcommit.active && rcommit.done_cycle == t) {
      be_rec_result_t *done = &cfg->rec_result[rcommit.record];
      done->commit_done = t;
      done->stream_index = result->stream_records++;
      rnext[done->slot].state = BE_RSLOT_HELD;
      rcommit.active = 0;
      if (commit.active && commit.job_cycle == LONG_MAX) commit.job_cycle = t + 1;
    }

    // Start the commit of a decided head
    if (!s->commit_busy && s->count > 0 && s->rec[s->head].state == BE_REC_DECIDED) {
      int r = s->head;
      commit_start = r;
      next.rec[r].state = BE_REC_COMMIT;
      next.commit_busy = 1;
      if (s->rec[r].has_data) next.buf[s->rec[r].buffer].owner = BE_OWN_COMMIT;
      be_sector_t *sector = &sectors[s->rec[r].sector];
      sector->commit_start = t + 1;
      commit.active = 1;
      commit.record = r;
      commit.job_cycle = rcommit.active ? LONG_MAX : t + 1;
      commit.beats = s->rec[r].has_data ? COMMIT_BEATS : 1;
      commit.queued = 0;
      commit.sent = 0;
      commit.done_cycle = NONE;
    }

    // Commit done retires the head
    if (commit.active && commit.done_cycle == t) {
      int r = commit.record;
      be_sector_t *sector = &sectors[s->rec[r].sector];
      int b = s->rec[r].buffer;
      int crc_fail = sector->crc_fail_if_converged && s->rec[r].status == BE_OK;
      int status = crc_fail ? BE_CRC : s->rec[r].status;
      next.rec[r].state = BE_REC_EMPTY;
      next.head = (s->head + 1) % ring;
      next.count = next.count - 1;
      next.commit_busy = 0;
      if (s->rec[r].has_data && b != NONE) {
        if (status != BE_OK && next.recovery_held < cfg->recovery_slots) {
          next.buf[b].owner = BE_OWN_RECOVERY;
          next.buf[b].pending = 0;
          hand_at[b] = t + 1;
          hand_sector[b] = s->rec[r].sector;
          hand_status[b] = status;
          release_at[b] = cfg->recovery_hold > 0 ? t + 1 + cfg->recovery_hold : NONE;
          next.recovery_held++;
          result->rec_handovers++;
        } else {
          next.buf[b].owner = BE_OWN_FREE;
        }
      }
      sector->status = status;
      sector->has_data = s->rec[r].has_data;
      sector->commit_done = t;
      sector->committed = 1;
      sector->commit_index = committed++;
      sector->stream_index = result->stream_records++;
      commit.active = 0;
      result->committed++;
      result->status_count[status]++;
    }


    // Truncated line ends free their buffers for a sync mark of this cycle
    for (int i = 0; i < count; i++) {
      be_sector_t *sector = &sectors[i];
      int r = sector->record;
      if (!sector->admitted || sector->sync_cycle < 0 || sector->line_end_cycle != t) continue;
      if (s->rec[r].state != BE_REC_LINE || s->rec[r].no_buffer) continue;
      if (s->rec[r].truncated || sector->trunc_cycle == t) {
        int b = s->rec[r].buffer;
        decide(&next, r, BE_TRUNC, 0);
        next.rec[r].buffer = NONE;
        next.buf[b].owner = BE_OWN_FREE;
        sector->decided_cycle = t;
      }
    }

    // Sync marks, line events and parameter writes of the sectors
    for (int i = 0; i < count; i++) {
      be_sector_t *sector = &sectors[i];
      int r = sector->record;
      if (!sector->admitted) continue;

      if (sector->sync_cycle == t && s->rec[r].state == BE_REC_WAIT) {
        int held = 0;
        int free_buffer = NONE;
        for (int b = 0; b < buffers; b++) {
          if (holds_buffer(next.buf[b].owner)) held++;
          if (next.buf[b].owner == BE_OWN_FREE && free_buffer == NONE) free_buffer = b;
        }
        int take = NONE;
        if (held < cfg->slots) {
          take = free_buffer;
        } else {
          // Oldest record past its line pass that holds a buffer and is not committing
          int victim = NONE;
          for (int k = 0; k < s->count && victim == NONE; k++) {
            int v = (s->head + k) % ring;
            int state = s->rec[v].state;
            if (v == commit_start) continue;
            if ((state == BE_REC_PARAM || state == BE_REC_READY || state == BE_REC_DECODE ||
                 (state == BE_REC_DECIDED && s->rec[v].has_data)) &&
                s->rec[v].buffer != NONE) {
              victim = v;
            }
          }
          if (victim != NONE) {
            int vb = s->rec[victim].buffer;
            force_end = 1;
            if (s->rec[victim].state == BE_REC_DECODE) {
              int e = s->rec[victim].engine;
              eng_t *engine = &next.eng[e];
              engine->state = ENG_ABORTING;
              engine->abort_done_at =
                  engine->dispatch +
                  be_engine_abort_done(code, &sectors[engine->sector], engine->pass, t + 1 - engine->dispatch);
              trace_abort(cfg, t, e, "force", engine);
            }
            decide(&next, victim, BE_FORCED, 0);
            next.rec[victim].buffer = NONE;
            sectors[s->rec[victim].sector].forced = 1;
            sectors[s->rec[victim].sector].decided_cycle = t;
            result->forced++;
            if (next.recovery_held < cfg->recovery_slots) {
              next.buf[vb].owner = BE_OWN_RECOVERY;
              next.buf[vb].pending = 0;
              hand_at[vb] = t + 1;
              hand_sector[vb] = s->rec[victim].sector;
              hand_status[vb] = BE_FORCED;
              release_at[vb] = cfg->recovery_hold > 0 ? t + 1 + cfg->recovery_hold : NONE;
              next.recovery_held++;
              result->rec_handovers++;
              take = free_buffer;
            } else {
              take = vb;
            }
          }
        }

        next.rec[r].state = BE_REC_LINE;
        if (take == NONE) {
          // Ended at its own sync mark
          next.rec[r].no_buffer = 1;
          next.rec[r].buffer = NONE;
          sector->forced = 1;
          result->forced++;
          force_end = 1;
        } else {
          long offset = (cfg->slots - 1) * sector->zone.sector_time - sector->zone.commit_time;
          if (offset < 0) offset = 0;
          next.rec[r].buffer = take;
          next.buf[take].owner = BE_OWN_LINE;
          next.buf[take].record = r;
          next.buf[take].deadline = wrap(now + offset);
          next.buf[take].expired = 0;
          armed[take] = 1;
          next.buf[take].global_cost = sector->zone.global_cost;
          next.buf[take].global_limit = sector->zone.global_limit;
          sector->buffer = take;
          sector->deadline = t + offset;
        }
        new_sync = 1;
        budget = sector->zone.budget;
      } else if (sector->sync_cycle == t && s->rec[r].state == BE_REC_LINE && s->rec[r].buffer != NONE) {
        // Restarted sync mark re-arms the deadline and the global fields
        int b = s->rec[r].buffer;
        long offset = (cfg->slots - 1) * sector->zone.sector_time - sector->zone.commit_time;
        if (offset < 0) offset = 0;
        next.buf[b].deadline = wrap(now + offset);
        next.buf[b].expired = 0;
        next.buf[b].global_cost = sector->zone.global_cost;
        next.buf[b].global_limit = sector->zone.global_limit;
        armed[b] = 1;
        sector->deadline = t + offset;
      }

      // No sync mark: the line end cycle stands for i_nosync
      if (sector->sync_cycle < 0 && sector->line_end_cycle == t && s->rec[r].state == BE_REC_WAIT) {
        decide(&next, r, BE_NOSYNC, 0);
        sector->decided_cycle = t;
      }

      if (sector->trunc_cycle == t && s->rec[r].state == BE_REC_LINE) next.rec[r].truncated = 1;

      if (sector->sync_cycle >= 0 && sector->line_end_cycle == t && s->rec[r].state == BE_REC_LINE) {
        int b = s->rec[r].buffer;
        if (s->rec[r].no_buffer) {
          decide(&next, r, BE_FORCED, 0);
          sector->decided_cycle = t;
        } else if (next.rec[r].state == BE_REC_LINE) {
          next.rec[r].state = BE_REC_PARAM;
          next.buf[b].owner = BE_OWN_PARAM;
        }
      }

      if (sector->sync_cycle >= 0 && sector->line_end_cycle + cfg->param_latency == t &&
          s->rec[r].state == BE_REC_PARAM && next.rec[r].state == BE_REC_PARAM) {
        next.rec[r].state = BE_REC_READY;
        next.buf[s->rec[r].buffer].owner = BE_OWN_HELD;
      }
    }

    // A ready record with no idle engine aborts the lowest engine on a recovery job
    int record_waiting = 0;
    int engine_idle = 0;
    int engine_aborting = 0;
    int job_abort = NONE;
    for (int k = 0; k < s->count; k++) {
      int r = (s->head + k) % ring;
      if (s->rec[r].state == BE_REC_READY && !s->buf[s->rec[r].buffer].expired) record_waiting = 1;
    }
    for (int e = 0; e < cfg->engines; e++) {
      engine_idle |= s->eng[e].state == ENG_IDLE;
      engine_aborting |= s->eng[e].state == ENG_ABORTING;
    }
    if (record_waiting && !engine_idle && !engine_aborting) {
      for (int e = 0; e < cfg->engines && job_abort == NONE; e++) {
        if (s->eng[e].state == ENG_BUSY && s->eng[e].job) job_abort = e;
      }
    }
    if (job_abort != NONE) {
      eng_t *engine = &next.eng[job_abort];
      be_rec_result_t *job = &cfg->rec_result[engine->job_result];
      engine->state = ENG_ABORTING;
      engine->abort_done_at = engine->dispatch + job_abort_done(code, &sectors[engine->sector], &job->area,
                                                                t + 1 - engine->dispatch);
      next.buf[job->buffer].owner = BE_OWN_RECOVERY;
      result->rec_aborts++;
      if (cfg->trace) printf("be: cycle %ld job abort %d buffer %d\n", t, job_abort, job->buffer);
      trace_abort(cfg, t, job_abort, "job", engine);
    }

    // Recovery job completions: the buffer returns to recovery and o_rjob_done follows
    for (int e = 0; e < cfg->engines; e++) {
      eng_t *engine = &s->eng[e];
      if (engine->state != ENG_BUSY || !engine->job || engine->done_at != t || e == job_abort) continue;
      be_rec_result_t *job = &cfg->rec_result[engine->job_result];
      int pass = engine->pass;
      completed[e] = 1;
      next.buf[job->buffer].owner = BE_OWN_RECOVERY;
      next.buf[job->buffer].pending = 0;
      next.eng[e].state = ENG_IDLE;
      job->status = engine->plan.converged[pass] ? BE_OK : BE_ITER;
      job->has_data = job->status == BE_OK;
      job->iterations = 0;
      for (int p = 0; p <= pass; p++) job->iterations += engine->plan.iterations[p];
      if (job->iterations > 255) job->iterations = 255;
      job->globals = engine->globals;
      job->cycles = t - engine->dispatch;
      job->done_cycle = t;
      rjob_done_at[job->slot] = t + 1;
      if (cfg->trace) printf("be: cycle %ld job done %d buffer %d\n", t, e, job->buffer);
    }

    // Engine completions, applied unless the record is force-ended in this cycle
    for (int e = 0; e < cfg->engines; e++) {
      eng_t *engine = &s->eng[e];
      if (engine->state == ENG_BUSY && !engine->job && engine->done_at == t) {
        int r = engine->record;
        be_sector_t *sector = &sectors[engine->sector];
        if (next.rec[r].state == BE_REC_DECODE) {
          int pass = engine->pass;
          completed[e] = 1;
          decide(&next, r, engine->plan.converged[pass] ? BE_OK : BE_ITER, 1);
          next.rec[r].decoded = 1;
          next.buf[s->rec[r].buffer].owner = BE_OWN_HELD;
          next.eng[e].state = ENG_IDLE;
          sector->decoded = 1;
          sector->iterations = 0;
          for (int p = 0; p <= pass; p++) sector->iterations += engine->plan.iterations[p];
          if (sector->iterations > 255) sector->iterations = 255;
          sector->globals = engine->globals;
          sector->cycles = t - engine->dispatch;
          sector->done_cycle = t;
          sector->decided_cycle = t;
        }
      }
      if (engine->state == ENG_ABORTING && engine->abort_done_at == t) {
        next.eng[e].state = ENG_IDLE;
        if (cfg->trace) printf("be: cycle %ld abort_done %d\n", t, e);
      }
    }

    // Deadlines of waiting and decoding records
    for (int k = 0; k < s->count; k++) {
      int r = (s->head + k) % ring;
      int b = s->rec[r].buffer;
      if (b == NONE || !s->buf[b].expired) continue;
      if (s->rec[r].state == BE_REC_READY && next.rec[r].state == BE_REC_READY) {
        decide(&next, r, BE_DEADLINE, 1);
        sectors[s->rec[r].sector].decided_cycle = t;
      } else if (s->rec[r].state == BE_REC_DECODE && next.rec[r].state == BE_REC_DECODE) {
        int e = s->rec[r].engine;
        eng_t *engine = &next.eng[e];
        decide(&next, r, BE_DEADLINE, 1);
        next.buf[b].owner = BE_OWN_HELD;
        engine->state = ENG_ABORTING;
        engine->abort_done_at =
            engine->dispatch + be_engine_abort_done(code, &sectors[engine->sector], engine->pass,
                                                    t + 1 - engine->dispatch);
        trace_abort(cfg, t, e, "deadline", engine);
        sectors[s->rec[r].sector].decided_cycle = t;
      }
    }

    // Dispatch the oldest ready record to the lowest idle engine
    if (!force_end) {
      int engine_index = NONE;
      for (int e = 0; e < cfg->engines && engine_index == NONE; e++) {
        if (s->eng[e].state == ENG_IDLE) engine_index = e;
      }
      for (int k = 0; k < s->count && engine_index != NONE; k++) {
        int r = (s->head + k) % ring;
        int b = s->rec[r].buffer;
        if (s->rec[r].state != BE_REC_READY || next.rec[r].state != BE_REC_READY || s->buf[b].expired) continue;
        eng_t *engine = &next.eng[engine_index];
        be_sector_t *sector = &sectors[s->rec[r].sector];
        next.rec[r].state = BE_REC_DECODE;
        next.rec[r].engine = engine_index;
        next.buf[b].owner = BE_OWN_ENGINE;
        next.buf[b].engine = engine_index;
        engine->state = ENG_BUSY;
        engine->job = 0;
        engine->record = r;
        engine->gen ^= 1;
        engine->globals = 0;
        engine->sector = s->rec[r].sector;
        engine->dispatch = t + 1;
        engine->pass = 0;
        be_engine_plan(code, sector, &engine->plan);
        engine->done_at = engine->dispatch + engine->plan.done_offset[0];
        sector->dispatch_cycle = t + 1;
        sector->dispatch_engine = engine_index;
        break;
      }
    }

    // Recovery releases and job requests of this cycle, as the scheduler sees them
    int released[BE_BUFFERS_MAX] = {0};
    for (int b = 0; b < buffers; b++) {
      if (release_at[b] == t && cfg->trace)
        printf("be: cycle %ld release %d%s\n", t, b, s->buf[b].owner == BE_OWN_RECOVERY ? "" : " ignored");
      if (release_at[b] == t && s->buf[b].owner == BE_OWN_RECOVERY) released[b] = 1;
    }
    for (int k = 0; k < cfg->recovery_slots; k++) {
      const rslot_t *slot = &rslot[k];
      if (slot->state != BE_RSLOT_SETUP || slot->request_at != t) continue;
      int b = slot->buffer;
      if (cfg->trace) printf("be: cycle %ld request %d\n", t, b);
      if (s->buf[b].owner == BE_OWN_RECOVERY && !s->buf[b].pending && !released[b]) next.buf[b].pending = 1;
    }

    // A pending job goes to the lowest idle engine when no ready record waits
    if (!force_end && !record_waiting) {
      int engine_index = NONE;
      int job_buffer = NONE;
      for (int e = 0; e < cfg->engines && engine_index == NONE; e++) {
        if (s->eng[e].state == ENG_IDLE) engine_index = e;
      }
      for (int b = 0; b < buffers && job_buffer == NONE; b++) {
        if (s->buf[b].pending && s->buf[b].owner == BE_OWN_RECOVERY) job_buffer = b;
      }
      if (engine_index != NONE && job_buffer != NONE) {
        int slot_index = NONE;
        for (int k = 0; k < cfg->recovery_slots; k++) {
          if (rslot[k].buffer == job_buffer && rslot[k].state == BE_RSLOT_JOB) slot_index = k;
        }
        if (slot_index == NONE) return -3;
        be_rec_result_t *job = &cfg->rec_result[rslot[slot_index].result];
        eng_t *engine = &next.eng[engine_index];
        released[job_buffer] = 0;
        next.buf[job_buffer].owner = BE_OWN_RJOB;
        next.buf[job_buffer].engine = engine_index;
        engine->state = ENG_BUSY;
        engine->job = 1;
        engine->job_result = rslot[slot_index].result;
        engine->record = 0;
        engine->gen ^= 1;
        engine->globals = 0;
        engine->sector = job->sector;
        engine->dispatch = t + 1;
        engine->pass = 0;
        job_plan(code, &sectors[job->sector], &job->area, &engine->plan);
        if (engine->plan.passes == 0) return -3;
        engine->done_at = engine->dispatch + engine->plan.done_offset[0];
        if (job->dispatches == 0) job->dispatch_cycle = t + 1;
        job->dispatches++;
        job->engine = engine_index;
        result->rec_dispatches++;
        if (cfg->trace) printf("be: cycle %ld job dispatch %d buffer %d\n", t, engine_index, job_buffer);
      }
    }

    // Global iterations the engines start in this cycle
    for (int e = 0; e < cfg->engines; e++) {
      eng_t *engine = &next.eng[e];
      if (s->eng[e].state != ENG_BUSY || engine->state != ENG_BUSY || completed[e]) continue;
      int pass = engine->pass;
      int decision = engine->dispatch + engine->plan.decide_offset[pass] == t && !engine->plan.converged[pass] &&
                     pass + 1 < engine->plan.passes;
      if (decision && cfg->trace) {
        int why = engine->job ? 0 : s->global_why[e];
        printf("be: cycle %ld global %d %s%s%s%s%s\n", t, e, engine->job ? "job " : "",
               s->global_ok[e] || engine->job ? "grant" : "refuse", why & WHY_POOL ? " pool" : "",
               why & WHY_DEADLINE ? " deadline" : "", why & WHY_LIMIT ? " limit" : "");
      }
      if (decision && (s->global_ok[e] || engine->job)) {
        engine->pass = pass + 1;
        engine->done_at = engine->dispatch + engine->plan.done_offset[pass + 1];
        if (engine->globals < GLOBALS_MAX) engine->globals++;
        if (cfg->trace) printf("be: cycle %ld global_start %d\n", t, e);
      }
    }

    // Recovery releases its buffers
    for (int b = 0; b < buffers; b++) {
      if (!released[b]) continue;
      next.buf[b].owner = BE_OWN_FREE;
      next.buf[b].pending = 0;
      next.recovery_held--;
      result->rec_releases++;
      if (release_slot[b] == NONE) {
        for (int k = 0; k < cfg->recovery_slots; k++) {
          if (rslot[k].buffer == b && rslot[k].state == BE_RSLOT_HELD) {
            rnext[k].state = BE_RSLOT_EMPTY;
            rnext[k].buffer = NONE;
          }
        }
      }
      release_slot[b] = NONE;
    }

    // Recovery unit: handovers into the lowest empty slot
    for (int b = 0; b < buffers; b++) {
      if (hand_at[b] != t) continue;
      int k = 0;
      while (k < cfg->recovery_slots && (rslot[k].state != BE_RSLOT_EMPTY || rnext[k].state != BE_RSLOT_EMPTY)) k++;
      if (k == cfg->recovery_slots) return -4;
      memset(&rnext[k], 0, sizeof(rnext[k]));
      rnext[k].state = BE_RSLOT_HELD;
      rnext[k].buffer = b;
      rnext[k].sector = hand_sector[b];
      rnext[k].first = hand_status[b];
      rnext[k].result = NONE;
      sectors[hand_sector[b]].area_rewritten = 0;
    }

    // Commands decided in the cycle of the RCMD write
    while (next_command < cfg->rec_cmds && cfg->rec_cmd[next_command].cycle == t) {
      be_rec_cmd_t *command = &cfg->rec_cmd[next_command];
      int k = command->slot;
      int state = k >= 0 && k < cfg->recovery_slots ? rslot[k].state : BE_RSLOT_EMPTY;
      if (state == BE_RSLOT_EMPTY) {
        command->code = BE_RERR_EMPTY;
      } else if (state != BE_RSLOT_HELD) {
        command->code = BE_RERR_BUSY;
      } else if (command->op == 1 && !cfg->code_valid) {
        command->code = BE_RERR_CODE;
      } else if (command->op != 1 && command->op != 2) {
        command->code = BE_RERR_OP;
      } else if (command->op == 2) {
        command->code = BE_RERR_NONE;
        release_at[rslot[k].buffer] = t + 1;
        release_slot[rslot[k].buffer] = k;
        rnext[k].state = BE_RSLOT_EMPTY;
        rnext[k].buffer = NONE;
      } else {
        be_sector_t *sector = &sectors[rslot[k].sector];
        be_rec_result_t *job;
        if (result->rec_results >= BE_REC_RESULTS_MAX || !cfg->rec_result) return -5;
        command->code = BE_RERR_NONE;
        job = &cfg->rec_result[result->rec_results];
        memset(job, 0, sizeof(*job));
        job->slot = k;
        job->buffer = rslot[k].buffer;
        job->sector = rslot[k].sector;
        job->command = next_command;
        job->status = NONE;
        job->engine = NONE;
        job->dispatch_cycle = NONE;
        job->done_cycle = NONE;
        job->commit_start = NONE;
        job->commit_done = NONE;
        job->stream_index = NONE;

        // The buffer's area keeps the fields of earlier re-decodes
        if (!sector->area_rewritten) sector->job_area = sector->area;
        be_job_area(&sector->job_area, command->set_bits, &command->settings, &job->area);
        sector->job_area = job->area;
        sector->area_rewritten = 1;
        rnext[k].state = BE_RSLOT_SETUP;
        rnext[k].set_bits = command->set_bits;
        rnext[k].command = next_command;
        rnext[k].command_cycle = t;
        rnext[k].sequence = 0;
        rnext[k].result = result->rec_results++;
      }
      if (cfg->trace) printf("be: cycle %ld command slot %d op %d code %d\n", t, k, command->op, command->code);
      next_command++;
    }

    // One area rewrite at a time, the lower slot first
    if (sequence_slot != NONE && sequence_request == t) {
      rnext[sequence_slot].state = BE_RSLOT_JOB;
      cfg->rec_result[rslot[sequence_slot].result].request_cycle = t;
      sequence_slot = NONE;
    }
    if (sequence_slot == NONE) {
      for (int k = 0; k < cfg->recovery_slots && sequence_slot == NONE; k++) {
        if (rslot[k].state == BE_RSLOT_SETUP && !rslot[k].sequence && rslot[k].command_cycle < t &&
            rslot[k].request_at != t) {
          sequence_slot = k;
          sequence_request = t + be_job_request_offset(rslot[k].set_bits);
          rnext[k].sequence = 1;
          rnext[k].request_at = sequence_request;
        }
      }
    }

    // Job results reach their slots
    for (int k = 0; k < cfg->recovery_slots; k++) {
      if (rjob_done_at[k] != t) continue;
      rnext[k].state = BE_RSLOT_RESULT;
      rnext[k].offered_at = t + 1;
      rjob_done_at[k] = NONE;
    }

    // A result goes out only while no gate is open and no record is in the ring
    {
      int gate_open = 0;
      for (int i = 0; i < count && !gate_open; i++) {
        long last = sectors[i].gate_last > 0 ? sectors[i].gate_last : sectors[i].line_end_cycle;
        gate_open = sectors[i].gate_cycle <= t && t <= last;
      }
      int pick = NONE;
      for (int k = 0; k < cfg->recovery_slots; k++) {
        if (rslot[k].state != BE_RSLOT_RESULT || rslot[k].offered_at > t) continue;
        if (pick == NONE || rslot[k].offered_at < rslot[pick].offered_at) pick = k;
      }
      if (pick != NONE && !gate_open && s->count == 0 && !s->commit_busy && !commit.active && !rcommit.active) {
        be_rec_result_t *job = &cfg->rec_result[rslot[pick].result];
        rcommit.active = 1;
        rcommit.result = 1;
        rcommit.record = rslot[pick].result;
        rcommit.job_cycle = t + 1;
        rcommit.beats = job->has_data ? COMMIT_BEATS : 1;
        rcommit.queued = 0;
        rcommit.sent = 0;
        rcommit.done_cycle = NONE;
        job->commit_start = t + 1;
        rnext[pick].offered_at = LONG_MAX;
      }
    }

    // Gate edges open records while the ring has room
    while (next_gate < count && sectors[next_gate].gate_cycle == t) {
      be_sector_t *sector = &sectors[next_gate];
      if (s->count < ring) {
        int r = (s->head + s->count) % ring;
        memset(&next.rec[r], 0, sizeof(next.rec[r]));
        next.rec[r].state = BE_REC_WAIT;
        next.rec[r].sector = next_gate;
        next.rec[r].buffer = NONE;
        next.rec[r].engine = NONE;
        next.count++;
        sector->admitted = 1;
        sector->record = r;
      } else {
        sector->refused = 1;
        result->refused++;
      }
      next_gate++;
    }

    // Deadline flags
    for (int b = 0; b < buffers; b++) {
      if (armed[b]) continue;
      if (wrap(now - s->buf[b].deadline) < NOW_HALF) next.buf[b].expired = 1;
    }

    // Credit pool
    {
      int busy = 0;
      for (int e = 0; e < cfg->engines; e++) busy += s->eng[e].state == ENG_BUSY && !s->eng[e].job;
      long cap = cap_register;
      if (cap == 0) {
        cap = cfg->slots > cfg->engines + 2 ? (cfg->slots - cfg->engines - 2) * cap_budget : 0;
        if (cap > BE_POOL_MAX) cap = BE_POOL_MAX;
      }
      long pool = s->pool + (new_sync ? budget : 0) - busy;
      if (pool < BE_POOL_MIN) pool = BE_POOL_MIN;
      if (pool > cap) pool = cap;
      next.pool = pool;
      result->engine_busy += busy;
      for (int e = 0; e < cfg->engines; e++) {
        if (s->eng[e].state == ENG_BUSY && !s->eng[e].job) sectors[s->eng[e].sector].busy_cycles++;
      }
    }

    // Global permission of the next cycle
    for (int e = 0; e < cfg->engines; e++) {
      const eng_t *engine = &s->eng[e];
      int ok = 0;
      int why = 0;
      if (engine->state == ENG_BUSY && engine->job) {
        ok = 1;
      } else if (engine->state == ENG_BUSY) {
        int b = s->rec[engine->record].buffer;
        const buf_t *buffer = &s->buf[b];
        long left = wrap(buffer->deadline - now);
        if (s->pool < buffer->global_cost) why |= WHY_POOL;
        if (buffer->expired || left >= NOW_HALF || left < buffer->global_cost) why |= WHY_DEADLINE;
        if (engine->globals >= buffer->global_limit) why |= WHY_LIMIT;
        ok = why == 0;
      }
      next.global_ok[e] = ok;
      next.global_why[e] = why;
    }

    if (next.pool < result->pool_min) result->pool_min = next.pool;
    if (next.pool > result->pool_max) result->pool_max = next.pool;
    memcpy(s, &next, sizeof(next));
    memcpy(rslot, rnext, sizeof(rslot));

    if (cfg->trace && (commit_start != NONE || force_end)) {
      printf("be: cycle %ld pool %ld%s\n", t, s->pool, force_end ? " force-end" : "");
    }

    // Stop once every gate is in, the ring has drained and recovery is quiet
    int recovery_busy = next_command < cfg->rec_cmds || rcommit.active;
    for (int k = 0; k < cfg->recovery_slots; k++) {
      recovery_busy |= rslot[k].state == BE_RSLOT_SETUP || rslot[k].state == BE_RSLOT_JOB ||
                       rslot[k].state == BE_RSLOT_RESULT;
    }
    if (next_gate == count && s->count == 0 && !recovery_busy) {
      result->cycles = t + 1;
      break;
    }
  }

  // Check the commit order
  int expected = 0;
  for (int i = 0; i < count; i++) {
    if (!sectors[i].admitted) continue;
    if (sectors[i].commit_index != expected++) result->out_of_order++;
  }
  if (result->cycles == 0) return -2;
  return 0;
}
