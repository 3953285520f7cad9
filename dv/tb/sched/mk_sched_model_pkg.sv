// Scheduler reference model

package mk_sched_model_pkg;

  import mk_pkg::*;
  import mk_sched_pkg::*;

  // Inputs of one cycle
  typedef struct {
    bit rst_n;
    bit gate_start;
    int gate_set;
    int gate_tag;
    bit sync;
    int sync_record;
    bit nosync;
    int nosync_record;
    bit trunc;
    int trunc_record;
    bit line_end;
    int line_end_record;
    longint budget;
    longint credit_cap;
    longint sector_time;
    longint commit_time;
    longint global_cost;
    int global_limit;
    bit param_done;
    int param_done_record;
    bit abort_done[4];
    bit done[4];
    int done_record[4];
    bit done_gen[4];
    int done_status[4];
    int done_iterations[4];
    int done_cycles[4];
    bit global_start[4];
    bit commit_done;
    bit commit_crc_fail;
    bit release_valid;
    int release_buffer;
    bit rjob_request;
    int rjob_buffer;
  } stim_t;

  // Registered outputs after one cycle
  typedef struct {
    bit gate_admit;
    bit gate_refuse;
    int gate_record;
    bit line_valid;
    int line_record;
    bit line_has_buffer;
    int line_buffer;
    bit param_valid;
    int param_record;
    int param_buffer;
    int param_set;
    bit dispatch_valid[4];
    int dispatch_record;
    int dispatch_buffer;
    bit dispatch_gen[4];
    bit dispatch_recovery;
    bit rjob_done[4];
    int rjob_buffer[4];
    int rjob_status[4];
    int rjob_iterations[4];
    int rjob_globals[4];
    int rjob_cycles[4];
    bit abort[4];
    bit global_ok[4];
    bit commit_valid;
    int commit_record;
    int commit_buffer;
    int commit_status;
    bit commit_has_data;
    bit commit_decoded;
    int commit_tag;
    int commit_set;
    int commit_iterations;
    int commit_globals;
    int commit_cycles;
    bit recovery_valid;
    int recovery_buffer;
    int recovery_tag;
    int recovery_status;
    int owner[32];
    int owner_record[32];
    int owner_engine[32];
    bit forced;
    bit busy;
    longint credit;
  } expect_t;

  typedef enum int {
    M_EMPTY,
    M_WAIT,
    M_LINE,
    M_PARAM,
    M_READY,
    M_DECODE,
    M_DECIDED,
    M_COMMIT
  } mstate_e;

  typedef struct {
    mstate_e state;
    int tag;
    int set;
    bit has_slot;
    int slot;
    int status;
    bit has_data;
    bit decoded;
    bit trunc;
    int engine;
    int iterations;
    int globals;
    int cycles;
  } mrec_t;

  // Event counts that show which rules a run reached
  typedef struct {
    int admits;
    int refusals;
    int commits;
    int force_ends;
    int force_with_done;
    int force_decided;
    int force_decoding;
    int force_waiting;
    int self_forced;
    int deadline_decode;
    int deadline_ready;
    int deadline_with_done;
    int handovers;
    int dispatch_after_abort;
    int sync_with_commit;
    int truncations;
    int nosyncs;
    int restarts;
    int stale_done;
    int sync_with_free;
    int two_busy;
    int out_of_order;
    int global_granted;
    int global_pool_block;
    int global_time_block;
    int global_limit_block;
    int done_pair;
    int done_with_globals;
    int rjob_dispatches;
    int rjob_requeues;
    int rjob_preempts;
    int rjob_done;
    int rjob_global_ok;
    int release_at_dispatch;
  } hits_t;

  class sched_model #(
      int SLOTS = 8,
      int RECOVERY_SLOTS = 2,
      int ENGINES = 2
  );
    localparam int RECORDS = 2 * SLOTS;
    localparam int BUFFERS = SLOTS + RECOVERY_SLOTS;
    localparam longint TIME_MOD = 64'd1 << TIME_W;
    localparam longint CAP_MAX = (64'd1 << (CREDIT_W - 1)) - 1;
    localparam longint POOL_MIN = -(64'd1 << (CREDIT_W - 1));

    mrec_t rec[RECORDS];
    int head, tail, count;
    bit commit_busy;
    owner_e owner[BUFFERS];
    int owner_record[BUFFERS];
    int owner_engine[BUFFERS];
    engine_state_e eng_state[ENGINES];
    int eng_record[ENGINES];
    int eng_buffer[ENGINES];
    bit eng_gen[ENGINES];
    bit eng_recovery[ENGINES];
    bit pending[BUFFERS];
    bit preempted[BUFFERS];
    int eng_globals[ENGINES];
    longint abort_done_at[ENGINES];

    // Credit and deadline state
    longint now;
    longint scaled, commit_time_d, offset;
    longint cap;
    longint pool;
    longint deadline[BUFFERS];
    longint cost[BUFFERS];
    int limit[BUFFERS];
    bit expired[BUFFERS];
    bit global_ok[ENGINES];

    expect_t exp;
    hits_t hits;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (rec[i]) begin
        rec[i].state = M_EMPTY;
        rec[i].has_slot = 0;
        rec[i].trunc = 0;
      end
      head = 0;
      tail = 0;
      count = 0;
      commit_busy = 0;
      foreach (owner[b]) begin
        owner[b] = OWN_FREE;
        pending[b] = 0;
        preempted[b] = 0;
      end
      foreach (eng_state[e]) begin
        eng_state[e] = ENG_IDLE;
        eng_gen[e] = 0;
        eng_globals[e] = 0;
        eng_buffer[e] = 0;
        abort_done_at[e] = -2;
      end
      now  = 0;
      pool = 0;
      foreach (expired[b]) expired[b] = 0;
      foreach (global_ok[e]) global_ok[e] = 0;
      exp.gate_admit = 0;
      exp.gate_refuse = 0;
      exp.line_valid = 0;
      exp.param_valid = 0;
      foreach (exp.dispatch_valid[e]) begin
        exp.dispatch_valid[e] = 0;
        exp.abort[e] = 0;
        exp.global_ok[e] = 0;
        exp.dispatch_gen[e] = 0;
        exp.rjob_done[e] = 0;
      end
      exp.commit_valid = 0;
      exp.recovery_valid = 0;
      exp.forced = 0;
      exp.busy = 0;
      exp.credit = 0;
      foreach (owner[b]) exp.owner[b] = OWN_FREE;
    endfunction

    function int ring_age(int index);
      return (index - head + RECORDS) % RECORDS;
    endfunction

    function bit holds_record(owner_e kind);
      return kind inside {OWN_LINE, OWN_PARAM, OWN_HELD, OWN_ENGINE, OWN_COMMIT};
    endfunction

    function bit valid_record(int index);
      return index >= 0 && index < RECORDS;
    endfunction

    // Advance one clock edge with the inputs of the cycle
    function void step(stim_t in);
      int normal_held = 0, recovery_held = 0, free_buffer = -1;
      bit commit_start, commit_finish, failed;
      bit
          sync_new = 0,
          sync_again = 0,
          nosync_hit = 0,
          trunc_hit = 0,
          line_end_hit = 0,
          param_hit = 0;
      bit drop = 0;
      int victim = -1;
      bit force_end = 0, self_forced = 0, handover_force = 0, handover_commit = 0, alloc = 0;
      int alloc_buffer = -1;
      int arm_buffer = -1;
      int ready = -1, free_engine = -1;
      bit dispatch;
      bit done_hit[ENGINES], eng_deadline[ENGINES], eng_forced[ENGINES];
      bit release_hit;
      int rjob = -1;
      bit rjob_dispatch = 0;
      bit preempt[ENGINES], rjob_done[ENGINES];
      bit any_aborting = 0;
      bit preempt_found = 0;
      int leaving = 0;
      bit freed_now[BUFFERS];
      int busy_engines = 0;
      expect_t nx;
      mrec_t prior[RECORDS];
      owner_e owner_before[BUFFERS];
      engine_state_e eng_state_before[ENGINES];
      int eng_globals_before[ENGINES];
      bit eng_recovery_before[ENGINES];
      int eng_buffer_before[ENGINES];
      int count_before;

      if (!in.rst_n) begin
        step_fields(in);
        reset();
        return;
      end

      nx = exp;
      prior = rec;
      owner_before = owner;
      eng_state_before = eng_state;
      eng_globals_before = eng_globals;
      eng_recovery_before = eng_recovery;
      eng_buffer_before = eng_buffer;
      count_before = count;

      // Buffer counts from the owner map
      foreach (owner[b]) begin
        if (holds_record(owner[b])) normal_held++;
        if (owner[b] inside {OWN_RECOVERY, OWN_RJOB}) recovery_held++;
      end

      commit_start  = count > 0 && rec[head].state == M_DECIDED && !commit_busy;
      commit_finish = in.commit_done && commit_busy;

      // Events matched against record states
      if (in.sync && valid_record(in.sync_record)) begin
        sync_new   = rec[in.sync_record].state == M_WAIT;
        sync_again = rec[in.sync_record].state == M_LINE && rec[in.sync_record].has_slot;
      end
      if (in.nosync && valid_record(in.nosync_record))
        nosync_hit = rec[in.nosync_record].state == M_WAIT
            && !(sync_new && in.sync_record == in.nosync_record);
      if (in.trunc && valid_record(in.trunc_record))
        trunc_hit = rec[in.trunc_record].state == M_LINE;
      if (in.line_end && valid_record(in.line_end_record)) begin
        line_end_hit = rec[in.line_end_record].state == M_LINE;
        drop = !rec[in.line_end_record].has_slot || rec[in.line_end_record].trunc
            || (trunc_hit && in.trunc_record == in.line_end_record);
      end

      // Buffers that a commit or a truncated line end frees this cycle count as free
      foreach (freed_now[b]) freed_now[b] = 0;
      failed = rec[head].status != ST_OK || in.commit_crc_fail;
      handover_commit = commit_finish && rec[head].has_data && failed
          && recovery_held < RECOVERY_SLOTS;
      if (commit_finish && rec[head].has_slot) begin
        leaving++;
        if (!handover_commit) freed_now[rec[head].slot] = 1;
      end
      if (line_end_hit && drop && rec[in.line_end_record].has_slot) begin
        leaving++;
        freed_now[rec[in.line_end_record].slot] = 1;
      end
      for (int b = BUFFERS - 1; b >= 0; b--) begin
        if (owner[b] == OWN_FREE || freed_now[b]) free_buffer = b;
      end
      if (sync_new && leaving > 0 && normal_held >= SLOTS) hits.sync_with_free++;

      // Victim search from the oldest record
      if (sync_new && normal_held - leaving >= SLOTS) begin
        for (int k = 0; k < count; k++) begin
          int i = (head + k) % RECORDS;
          if (k == 0 && commit_start) continue;
          if (rec[i].has_slot && rec[i].state inside {M_PARAM, M_READY, M_DECODE, M_DECIDED}) begin
            victim = i;
            break;
          end
        end
        if (victim >= 0) begin
          force_end = 1;
          if (rec[victim].state == M_DECIDED) hits.force_decided++;
          if (rec[victim].state == M_DECODE) hits.force_decoding++;
          if (rec[victim].state inside {M_PARAM, M_READY}) hits.force_waiting++;
        end else self_forced = 1;
      end
      handover_force = force_end && recovery_held < RECOVERY_SLOTS;
      alloc = sync_new && !self_forced;
      if (alloc) alloc_buffer = (force_end && !handover_force) ? rec[victim].slot : free_buffer;
      if (alloc) arm_buffer = alloc_buffer;
      else if (sync_again) arm_buffer = rec[in.sync_record].slot;
      if (sync_new && commit_start) hits.sync_with_commit++;
      if (sync_again) hits.restarts++;

      if (in.param_done && valid_record(in.param_done_record))
        param_hit = rec[in.param_done_record].state == M_PARAM && in.param_done_record != victim;

      // Dispatch picks the oldest unexpired ready record
      for (int k = 0; k < count; k++) begin
        int i = (head + k) % RECORDS;
        if (rec[i].state == M_READY && !expired[rec[i].slot]) begin
          ready = i;
          break;
        end
      end
      for (int e = ENGINES - 1; e >= 0; e--) if (eng_state[e] == ENG_IDLE) free_engine = e;
      dispatch = ready >= 0 && free_engine >= 0 && !force_end;

      // Recovery jobs take a free engine only while no normal sector waits
      for (int b = BUFFERS - 1; b >= 0; b--) if (owner[b] == OWN_RECOVERY && pending[b]) rjob = b;
      rjob_dispatch = ready < 0 && rjob >= 0 && free_engine >= 0 && !force_end;
      foreach (eng_state[e]) if (eng_state[e] == ENG_ABORT) any_aborting = 1;
      for (int e = 0; e < ENGINES; e++) begin
        preempt[e] = 0;
        if (ready >= 0 && free_engine < 0 && !any_aborting && eng_state[e] == ENG_BUSY
            && eng_recovery[e] && !preempt_found) begin
          preempt[e] = 1;
          preempt_found = 1;
          hits.rjob_preempts++;
        end
      end

      // Engine outcomes, the force-end first
      for (int e = 0; e < ENGINES; e++) begin
        bit busy = eng_state[e] == ENG_BUSY && !eng_recovery[e];
        bit hit_victim = force_end && busy && eng_record[e] == victim;
        rjob_done[e] = eng_state[e] == ENG_BUSY && eng_recovery[e] && in.done[e]
            && in.done_gen[e] == eng_gen[e] && !preempt[e];
        if (rjob_done[e]) hits.rjob_done++;
        eng_forced[e] = hit_victim;
        done_hit[e] = busy && in.done[e] && in.done_record[e] == eng_record[e]
            && in.done_gen[e] == eng_gen[e] && !hit_victim;
        eng_deadline[e] = busy && expired[eng_buffer[e]] && !done_hit[e] && !hit_victim;
        if (hit_victim && in.done[e]) hits.force_with_done++;
        if (busy && in.done[e] && !done_hit[e] && !hit_victim) hits.stale_done++;
        if (busy && expired[eng_buffer[e]] && done_hit[e]) hits.deadline_with_done++;
        if (busy) busy_engines++;
      end
      if (busy_engines >= 2) hits.two_busy++;
      begin
        int finishing = 0;
        foreach (done_hit[e]) finishing += int'(done_hit[e]);
        if (finishing >= 2) hits.done_pair++;
      end
      for (int e = 0; e < ENGINES; e++) begin
        for (int o = 0; o < ENGINES; o++) begin
          if (done_hit[e] && o != e && eng_state[o] == ENG_BUSY && !eng_recovery[o] && ring_age(
                  eng_record[o]
              ) < ring_age(
                  eng_record[e]
              ))
            hits.out_of_order++;
        end
      end

      release_hit = in.release_valid && in.release_buffer >= 0 && in.release_buffer < BUFFERS
          && owner[in.release_buffer] == OWN_RECOVERY
          && !(rjob_dispatch && rjob == in.release_buffer);
      if (in.release_valid && rjob_dispatch && rjob == in.release_buffer)
        hits.release_at_dispatch++;

      // Records
      if (in.gate_start && count < RECORDS) begin
        rec[tail].state = M_WAIT;
        rec[tail].tag = in.gate_tag;
        rec[tail].set = in.gate_set;
        rec[tail].has_slot = 0;
        rec[tail].status = ST_OK;
        rec[tail].has_data = 0;
        rec[tail].decoded = 0;
        rec[tail].trunc = 0;
        rec[tail].iterations = 0;
        rec[tail].globals = 0;
        rec[tail].cycles = 0;
        hits.admits++;
      end else if (in.gate_start) begin
        hits.refusals++;
      end
      if (sync_new) begin
        rec[in.sync_record].state = M_LINE;
        if (self_forced) begin
          rec[in.sync_record].status   = ST_FORCED;
          rec[in.sync_record].has_data = 0;
          hits.self_forced++;
        end else begin
          rec[in.sync_record].has_slot = 1;
          rec[in.sync_record].slot = alloc_buffer;
        end
      end
      if (nosync_hit) begin
        rec[in.nosync_record].state = M_DECIDED;
        rec[in.nosync_record].status = ST_NOSYNC;
        rec[in.nosync_record].has_data = 0;
        hits.nosyncs++;
      end
      if (trunc_hit) rec[in.trunc_record].trunc = 1;
      if (line_end_hit) begin
        int i = in.line_end_record;
        if (drop) begin
          rec[i].state = M_DECIDED;
          if (prior[i].has_slot) begin
            rec[i].status = ST_TRUNC;
            owner[prior[i].slot] = OWN_FREE;
            hits.truncations++;
          end
          rec[i].has_slot = 0;
          rec[i].has_data = 0;
        end else begin
          rec[i].state = M_PARAM;
          owner[prior[i].slot] = OWN_PARAM;
        end
      end
      if (param_hit) begin
        rec[in.param_done_record].state = M_READY;
        owner[prior[in.param_done_record].slot] = OWN_HELD;
      end
      if (dispatch) begin
        rec[ready].state = M_DECODE;
        rec[ready].engine = free_engine;
        owner[prior[ready].slot] = OWN_ENGINE;
        owner_engine[prior[ready].slot] = free_engine;
        if (abort_done_at[free_engine] == now - 1) hits.dispatch_after_abort++;
      end
      if (rjob_dispatch) begin
        owner[rjob] = OWN_RJOB;
        owner_engine[rjob] = free_engine;
        hits.rjob_dispatches++;
        if (preempted[rjob]) hits.rjob_requeues++;
      end
      for (int e = 0; e < ENGINES; e++) begin
        if (rjob_done[e] || preempt[e]) owner[eng_buffer[e]] = OWN_RECOVERY;
        if (preempt[e]) preempted[eng_buffer[e]] = 1;
      end

      // Job requests stay until the job finishes or the buffer is released
      if (in.rjob_request && in.rjob_buffer >= 0 && in.rjob_buffer < BUFFERS
          && owner_before[in.rjob_buffer] == OWN_RECOVERY)
        pending[in.rjob_buffer] = 1;
      for (int e = 0; e < ENGINES; e++) begin
        if (rjob_done[e]) begin
          pending[eng_buffer[e]]   = 0;
          preempted[eng_buffer[e]] = 0;
        end
      end
      if (release_hit) begin
        pending[in.release_buffer]   = 0;
        preempted[in.release_buffer] = 0;
      end
      for (int e = 0; e < ENGINES; e++) begin
        if (done_hit[e]) begin
          int i = eng_record[e];
          rec[i].state = M_DECIDED;
          rec[i].status = in.done_status[e];
          rec[i].has_data = 1;
          rec[i].decoded = 1;
          rec[i].iterations = in.done_iterations[e];
          rec[i].globals = eng_globals[e];
          rec[i].cycles = in.done_cycles[e];
          if (eng_globals[e] != 0) hits.done_with_globals++;
          owner[eng_buffer[e]] = OWN_HELD;
        end else if (eng_deadline[e]) begin
          int i = eng_record[e];
          rec[i].state = M_DECIDED;
          rec[i].status = ST_DEADLINE;
          rec[i].has_data = 1;
          rec[i].globals = eng_globals[e];
          owner[eng_buffer[e]] = OWN_HELD;
          hits.deadline_decode++;
        end
      end
      for (int i = 0; i < RECORDS; i++) begin
        if (prior[i].state == M_READY && expired[prior[i].slot] && i != victim) begin
          rec[i].state = M_DECIDED;
          rec[i].status = ST_DEADLINE;
          rec[i].has_data = 1;
          hits.deadline_ready++;
        end
      end
      if (commit_start && prior[head].has_slot) owner[prior[head].slot] = OWN_COMMIT;
      if (commit_finish && prior[head].has_slot)
        owner[prior[head].slot] = handover_commit ? OWN_RECOVERY : OWN_FREE;
      if (release_hit) owner[in.release_buffer] = OWN_FREE;
      if (force_end) begin
        if (handover_force) owner[prior[victim].slot] = OWN_RECOVERY;
        rec[victim].state = M_DECIDED;
        rec[victim].status = ST_FORCED;
        rec[victim].has_data = 0;
        rec[victim].decoded = 0;
        rec[victim].has_slot = 0;
        hits.force_ends++;
      end
      if (alloc) begin
        owner[alloc_buffer] = OWN_LINE;
        owner_record[alloc_buffer] = in.sync_record;
      end
      if (commit_start) begin
        rec[head].state = M_COMMIT;
        hits.commits++;
      end
      if (commit_finish) begin
        rec[head].state = M_EMPTY;
        rec[head].has_slot = 0;
      end

      // Engines
      for (int e = 0; e < ENGINES; e++) begin
        bit busy = eng_state[e] == ENG_BUSY;
        if (busy && in.global_start[e] && eng_globals[e] != 7) eng_globals[e]++;
        if (rjob_dispatch && free_engine == e) begin
          eng_state[e] = ENG_BUSY;
          eng_buffer[e] = rjob;
          eng_gen[e] = !eng_gen[e];
          eng_recovery[e] = 1;
          eng_globals[e] = 0;
        end
        if (rjob_done[e]) eng_state[e] = ENG_IDLE;
        if (preempt[e]) eng_state[e] = ENG_ABORT;
        if (eng_state[e] == ENG_ABORT && in.abort_done[e]) begin
          eng_state[e] = ENG_IDLE;
          abort_done_at[e] = now;
        end
        if (dispatch && free_engine == e) begin
          eng_state[e] = ENG_BUSY;
          eng_record[e] = ready;
          eng_buffer[e] = prior[ready].slot;
          eng_gen[e] = !eng_gen[e];
          eng_recovery[e] = 0;
          eng_globals[e] = 0;
        end
        if (done_hit[e]) eng_state[e] = ENG_IDLE;
        if (eng_deadline[e] || eng_forced[e]) eng_state[e] = ENG_ABORT;
      end

      // Ring pointers
      if (in.gate_start && count < RECORDS) begin
        tail = (tail + 1) % RECORDS;
        count++;
      end
      if (commit_finish) begin
        head = (head + 1) % RECORDS;
        count--;
      end
      commit_busy = commit_start || (commit_busy && !commit_finish);

      // Registered outputs
      nx.gate_admit = in.gate_start && count_before < RECORDS;
      nx.gate_refuse = in.gate_start && count_before >= RECORDS;
      nx.gate_record = (tail - int'(nx.gate_admit) + RECORDS) % RECORDS;
      nx.line_valid = sync_new;
      nx.line_record = in.sync_record;
      nx.line_has_buffer = alloc;
      nx.line_buffer = alloc_buffer;
      nx.param_valid = line_end_hit && !drop;
      nx.param_record = in.line_end_record;
      if (line_end_hit) begin
        nx.param_buffer = prior[in.line_end_record].slot;
        nx.param_set = prior[in.line_end_record].set;
      end
      for (int e = 0; e < ENGINES; e++) begin
        nx.dispatch_valid[e] = (dispatch || rjob_dispatch) && free_engine == e;
        nx.dispatch_gen[e] = eng_gen[e];
        nx.abort[e] = eng_deadline[e] || eng_forced[e] || preempt[e];
        nx.rjob_done[e] = rjob_done[e];
        nx.rjob_buffer[e] = eng_buffer_before[e];
        nx.rjob_status[e] = in.done_status[e];
        nx.rjob_iterations[e] = in.done_iterations[e];
        nx.rjob_globals[e] = eng_globals_before[e];
        nx.rjob_cycles[e] = in.done_cycles[e];
      end
      nx.dispatch_record   = rjob_dispatch ? 0 : ready;
      nx.dispatch_recovery = rjob_dispatch;
      if (dispatch) nx.dispatch_buffer = prior[ready].slot;
      if (rjob_dispatch) nx.dispatch_buffer = rjob;
      nx.commit_valid = commit_start;
      if (commit_start) begin
        nx.commit_record = head_before(commit_finish);
        nx.commit_buffer = prior[nx.commit_record].slot;
        nx.commit_status = prior[nx.commit_record].status;
        nx.commit_has_data = prior[nx.commit_record].has_data;
        nx.commit_decoded = prior[nx.commit_record].decoded;
        nx.commit_tag = prior[nx.commit_record].tag;
        nx.commit_set = prior[nx.commit_record].set;
        nx.commit_iterations = prior[nx.commit_record].iterations;
        nx.commit_globals = prior[nx.commit_record].globals;
        nx.commit_cycles = prior[nx.commit_record].cycles;
      end
      nx.recovery_valid = handover_force || handover_commit;
      if (handover_force) begin
        nx.recovery_buffer = prior[victim].slot;
        nx.recovery_tag = prior[victim].tag;
        nx.recovery_status = ST_FORCED;
      end else if (handover_commit) begin
        int h = head_before(commit_finish);
        nx.recovery_buffer = prior[h].slot;
        nx.recovery_tag = prior[h].tag;
        nx.recovery_status = in.commit_crc_fail ? ST_CRC : prior[h].status;
      end
      if (nx.recovery_valid) hits.handovers++;
      foreach (owner[b]) begin
        nx.owner[b] = owner[b];
        nx.owner_record[b] = owner_record[b];
        nx.owner_engine[b] = owner_engine[b];
      end
      nx.forced = force_end || self_forced;
      nx.busy   = count != 0;
      foreach (owner[b]) if (owner[b] != OWN_FREE) nx.busy = 1;
      foreach (eng_state[e]) if (eng_state[e] != ENG_IDLE) nx.busy = 1;

      // Credit pool, deadlines and global iteration decisions
      begin
        longint sum = pool - busy_engines + (sync_new ? in.budget : 0);
        bit ok[ENGINES];
        for (int e = 0; e < ENGINES; e++) begin
          int b = eng_buffer_before[e];
          longint remaining = (deadline[b] - now + TIME_MOD) % TIME_MOD;
          bit pool_ok = pool >= cost[b];
          bit time_ok = remaining < TIME_MOD / 2 && remaining >= cost[b];
          bit limit_ok = eng_globals_before[e] < limit[b];
          bit normal = eng_state_before[e] == ENG_BUSY && !eng_recovery_before[e];
          ok[e] = normal && !expired[b] && pool_ok && time_ok && limit_ok;
          if (eng_state_before[e] == ENG_BUSY && eng_recovery_before[e]) begin
            ok[e] = 1;
            hits.rjob_global_ok++;
          end
          if (normal && !expired[b]) begin
            if (!pool_ok && time_ok && limit_ok) hits.global_pool_block++;
            if (pool_ok && !time_ok && limit_ok) hits.global_time_block++;
            if (pool_ok && time_ok && !limit_ok) hits.global_limit_block++;
          end
        end
        for (int b = 0; b < BUFFERS; b++) begin
          longint elapsed = (now - deadline[b] + TIME_MOD) % TIME_MOD;
          if (b == arm_buffer) expired[b] = 0;
          else if (elapsed < TIME_MOD / 2) expired[b] = 1;
        end
        if (arm_buffer >= 0) begin
          deadline[arm_buffer] = (now + offset) % TIME_MOD;
          cost[arm_buffer] = in.global_cost;
          limit[arm_buffer] = in.global_limit;
        end
        if (sum > cap) pool = cap;
        else if (sum < POOL_MIN) pool = POOL_MIN;
        else pool = sum;
        foreach (ok[e]) begin
          nx.global_ok[e] = ok[e];
          if (ok[e]) hits.global_granted++;
        end
      end
      step_fields(in);
      now = (now + 1) % TIME_MOD;
      nx.credit = pool;
      exp = nx;
    endfunction

    function int head_before(bit finished);
      return finished ? (head - 1 + RECORDS) % RECORDS : head;
    endfunction

    // Field pipelines that run in and out of reset
    function void step_fields(stim_t in);
      longint d;
      if (scaled > commit_time_d) offset = scaled - commit_time_d;
      else offset = 0;
      scaled = (SLOTS - 1) * in.sector_time;
      commit_time_d = in.commit_time;
      if (in.credit_cap != 0) cap = in.credit_cap;
      else begin
        d   = longint'((SLOTS > ENGINES + 2) ? SLOTS - ENGINES - 2 : 0) * in.budget;
        cap = d > CAP_MAX ? CAP_MAX : d;
      end
    endfunction

  endclass

endpackage
