// Cycle-counted back-end model

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "mk_model_be.h"

#define NONE (-1)
#define NOW_MASK ((1L << BE_NOW_BITS) - 1)
#define NOW_HALF (1L << (BE_NOW_BITS - 1))
#define COMMIT_BEATS 513
#define GLOBALS_MAX 7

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
} state_t;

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
} commit_t;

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
    if (commit.active && t >= commit.job_cycle) {
      int ready = ready_at(&cfg->ready, t, &lcg);
      if (commit.sent < commit.queued && ready && commit.queue_cycle[commit.sent] < t) commit.sent++;
      if (commit.queued < commit.beats && t >= commit.job_cycle + cfg->commit_lead + commit.queued &&
          commit.queued - commit.sent < cfg->commit_queue) {
        commit.queue_cycle[commit.queued] = t;
        commit.queued++;
        if (commit.queued == commit.beats) commit.done_cycle = t;
      }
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
      commit.job_cycle = t + 1;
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
          next.buf[b].release_at = cfg->recovery_hold > 0 ? t + 1 + cfg->recovery_hold : NONE;
          next.recovery_held++;
        } else {
          next.buf[b].owner = BE_OWN_FREE;
        }
      }
      sector->status = status;
      sector->has_data = s->rec[r].has_data;
      sector->commit_done = t;
      sector->committed = 1;
      sector->commit_index = committed++;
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
            }
            decide(&next, victim, BE_FORCED, 0);
            next.rec[victim].buffer = NONE;
            sectors[s->rec[victim].sector].forced = 1;
            sectors[s->rec[victim].sector].decided_cycle = t;
            result->forced++;
            if (next.recovery_held < cfg->recovery_slots) {
              next.buf[vb].owner = BE_OWN_RECOVERY;
              next.buf[vb].release_at = cfg->recovery_hold > 0 ? t + 1 + cfg->recovery_hold : NONE;
              next.recovery_held++;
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

    // Engine completions, applied unless the record is force-ended in this cycle
    for (int e = 0; e < cfg->engines; e++) {
      eng_t *engine = &s->eng[e];
      if (engine->state == ENG_BUSY && engine->done_at == t) {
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
      if (engine->state == ENG_ABORTING && engine->abort_done_at == t) next.eng[e].state = ENG_IDLE;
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

    // Global iterations the engines start in this cycle
    for (int e = 0; e < cfg->engines; e++) {
      eng_t *engine = &next.eng[e];
      if (s->eng[e].state != ENG_BUSY || engine->state != ENG_BUSY || completed[e]) continue;
      int pass = engine->pass;
      if (engine->dispatch + engine->plan.decide_offset[pass] == t && !engine->plan.converged[pass] &&
          pass + 1 < engine->plan.passes && s->global_ok[e]) {
        engine->pass = pass + 1;
        engine->done_at = engine->dispatch + engine->plan.done_offset[pass + 1];
        if (engine->globals < GLOBALS_MAX) engine->globals++;
      }
    }

    // Recovery releases its buffers
    for (int b = 0; b < buffers; b++) {
      if (s->buf[b].owner == BE_OWN_RECOVERY && s->buf[b].release_at == t) {
        next.buf[b].owner = BE_OWN_FREE;
        next.recovery_held--;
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
      for (int e = 0; e < cfg->engines; e++) busy += s->eng[e].state == ENG_BUSY;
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
        if (s->eng[e].state == ENG_BUSY) sectors[s->eng[e].sector].busy_cycles++;
      }
    }

    // Global permission of the next cycle
    for (int e = 0; e < cfg->engines; e++) {
      const eng_t *engine = &s->eng[e];
      int ok = 0;
      if (engine->state == ENG_BUSY) {
        int b = s->rec[engine->record].buffer;
        const buf_t *buffer = &s->buf[b];
        long left = wrap(buffer->deadline - now);
        ok = !buffer->expired && s->pool >= buffer->global_cost && left < NOW_HALF &&
             left >= buffer->global_cost && engine->globals < buffer->global_limit;
      }
      next.global_ok[e] = ok;
    }

    if (next.pool < result->pool_min) result->pool_min = next.pool;
    if (next.pool > result->pool_max) result->pool_max = next.pool;
    memcpy(s, &next, sizeof(next));

    if (cfg->trace && (commit_start != NONE || force_end)) {
      printf("be: cycle %ld pool %ld%s\n", t, s->pool, force_end ? " force-end" : "");
    }

    // Stop once every gate is in and the ring has drained
    if (next_gate == count && s->count == 0) {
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
