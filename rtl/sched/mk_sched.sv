// Sector scheduler

module mk_sched
  import mk_pkg::*;
  import mk_sched_pkg::*;
#(
    parameter  int SLOTS          = 8,
    parameter  int RECOVERY_SLOTS = 2,
    parameter  int ENGINES        = 2,
    localparam int RECORDS        = 2 * SLOTS,
    localparam int BUFFERS        = SLOTS + RECOVERY_SLOTS,
    localparam int REC_W          = $clog2(RECORDS),
    localparam int BUF_W          = $clog2(BUFFERS),
    localparam int ENG_W          = (ENGINES > 1) ? $clog2(ENGINES) : 1,
    localparam int FILL_W         = $clog2(RECORDS + 1),
    localparam int HELD_W         = $clog2(BUFFERS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Accepted read gate
    input  logic             i_gate_start,
    input  logic [SET_W-1:0] i_gate_set,
    input  logic [TAG_W-1:0] i_gate_tag,
    output logic             o_gate_admit,
    output logic             o_gate_refuse,
    output logic [REC_W-1:0] o_gate_record,

    // Framing and line detector events
    input logic             i_sync,
    input logic [REC_W-1:0] i_sync_record,
    input logic             i_nosync,
    input logic [REC_W-1:0] i_nosync_record,
    input logic             i_trunc,
    input logic [REC_W-1:0] i_trunc_record,
    input logic             i_line_end,
    input logic [REC_W-1:0] i_line_end_record,

    // Zone and register fields of the sector at its sync mark
    input logic [     BUDGET_W-1:0] i_budget,
    input logic [     CREDIT_W-2:0] i_credit_cap,
    input logic [SECTOR_TIME_W-1:0] i_sector_time,
    input logic [SECTOR_TIME_W-1:0] i_commit_time,
    input logic [       COST_W-1:0] i_global_cost,
    input logic [     GLOBAL_W-1:0] i_global_limit,

    // Line writer grant
    output logic             o_line_valid,
    output logic [REC_W-1:0] o_line_record,
    output logic             o_line_has_buffer,
    output logic [BUF_W-1:0] o_line_buffer,

    // Parameter area write
    output logic             o_param_valid,
    output logic [REC_W-1:0] o_param_record,
    output logic [BUF_W-1:0] o_param_buffer,
    output logic [SET_W-1:0] o_param_set,
    input  logic             i_param_done,
    input  logic [REC_W-1:0] i_param_done_record,

    // Engines
    output logic    [ENGINES-1:0]               o_dispatch_valid,
    output logic    [  REC_W-1:0]               o_dispatch_record,
    output logic    [  BUF_W-1:0]               o_dispatch_buffer,
    output logic    [ENGINES-1:0]               o_dispatch_gen,
    output logic                                o_dispatch_recovery,
    output logic    [ENGINES-1:0]               o_abort,
    input  logic    [ENGINES-1:0]               i_abort_done,
    input  logic    [ENGINES-1:0]               i_done,
    input  logic    [ENGINES-1:0][   REC_W-1:0] i_done_record,
    input  logic    [ENGINES-1:0]               i_done_gen,
    input  status_e [ENGINES-1:0]               i_done_status,
    input  logic    [ENGINES-1:0][  ITER_W-1:0] i_done_iterations,
    input  logic    [ENGINES-1:0][CYCLES_W-1:0] i_done_cycles,
    input  logic    [ENGINES-1:0]               i_global_start,
    output logic    [ENGINES-1:0]               o_global_ok,

    // Commit
    output logic                   o_commit_valid,
    output logic    [   REC_W-1:0] o_commit_record,
    output logic    [   BUF_W-1:0] o_commit_buffer,
    output status_e                o_commit_status,
    output logic                   o_commit_has_data,
    output logic                   o_commit_decoded,
    output logic    [   TAG_W-1:0] o_commit_tag,
    output logic    [   SET_W-1:0] o_commit_set,
    output logic    [  ITER_W-1:0] o_commit_iterations,
    output logic    [GLOBAL_W-1:0] o_commit_globals,
    output logic    [CYCLES_W-1:0] o_commit_cycles,
    input  logic                   i_commit_done,
    input  logic                   i_commit_crc_fail,

    // Recovery slots
    output logic                o_recovery_valid,
    output logic    [BUF_W-1:0] o_recovery_buffer,
    output logic    [TAG_W-1:0] o_recovery_tag,
    output status_e             o_recovery_status,
    input  logic                i_recovery_release,
    input  logic    [BUF_W-1:0] i_recovery_release_buffer,

    // Recovery jobs on engines
    input logic i_rjob_request,
    input logic [BUF_W-1:0] i_rjob_buffer,
    output logic [ENGINES-1:0] o_rjob_done,
    output logic [ENGINES-1:0][BUF_W-1:0] o_rjob_buffer,
    output status_e [ENGINES-1:0] o_rjob_status,
    output logic [ENGINES-1:0][ITER_W-1:0] o_rjob_iterations,
    output logic [ENGINES-1:0][GLOBAL_W-1:0] o_rjob_globals,
    output logic [ENGINES-1:0][CYCLES_W-1:0] o_rjob_cycles,

    // Buffer owner map
    output owner_e [BUFFERS-1:0]            o_owner,
    output logic   [BUFFERS-1:0][REC_W-1:0] o_owner_record,
    output logic   [BUFFERS-1:0][ENG_W-1:0] o_owner_engine,

    // Status
    output logic                       o_forced,
    output logic                       o_busy,
    output logic signed [CREDIT_W-1:0] o_credit
);

  // Record ring
  rec_state_e [RECORDS-1:0] state;
  logic [RECORDS-1:0][TAG_W-1:0] tag;
  logic [RECORDS-1:0][SET_W-1:0] set;
  logic [RECORDS-1:0] has_slot;
  logic [RECORDS-1:0][BUF_W-1:0] slot;
  status_e [RECORDS-1:0] status;
  logic [RECORDS-1:0] has_data;
  logic [RECORDS-1:0] decoded;
  logic [RECORDS-1:0] trunc;
  logic [RECORDS-1:0][ENG_W-1:0] engine;
  logic [RECORDS-1:0][ITER_W-1:0] iterations;
  logic [RECORDS-1:0][GLOBAL_W-1:0] globals;
  logic [RECORDS-1:0][CYCLES_W-1:0] cycles;
  logic [REC_W-1:0] head;
  logic [REC_W-1:0] tail;
  logic [FILL_W-1:0] count;
  logic commit_busy;
  logic open_nxt;

  // Owner map and engine table
  owner_e [BUFFERS-1:0] owner;
  logic [BUFFERS-1:0][REC_W-1:0] owner_record;
  logic [BUFFERS-1:0][ENG_W-1:0] owner_engine;
  engine_state_e [ENGINES-1:0] eng_state;
  logic [ENGINES-1:0][REC_W-1:0] eng_record;
  logic [ENGINES-1:0][BUF_W-1:0] eng_buffer;
  logic [ENGINES-1:0] eng_gen;
  logic [ENGINES-1:0][GLOBAL_W-1:0] eng_globals;
  logic owner_idle_nxt;
  logic engines_idle_nxt;

  // Decisions of this cycle
  logic admit;
  logic refuse;
  logic [HELD_W-1:0] normal_held;
  logic [HELD_W-1:0] recovery_held;
  logic [HELD_W:0] leaving;
  logic [BUFFERS-1:0] freeing;
  logic commit_frees;
  logic trunc_frees;
  logic free_valid;
  logic [BUF_W-1:0] free_buffer;
  logic slots_full;
  logic commit_start;
  logic commit_finish;
  logic commit_failed;
  logic handover_commit;
  logic sync_new;
  logic sync_again;
  logic nosync_hit;
  logic trunc_hit;
  logic line_end_hit;
  logic line_end_drop;
  logic param_hit;
  logic [RECORDS-1:0] victim_request;
  logic victim_valid;
  logic [RECORDS-1:0] victim_onehot;
  logic [REC_W-1:0] victim;
  logic [BUF_W-1:0] victim_slot;
  logic force_end;
  logic self_forced;
  logic handover_force;
  logic alloc;
  logic [BUF_W-1:0] alloc_buffer;
  logic arm;
  logic [BUF_W-1:0] arm_buffer;
  logic [RECORDS-1:0] ready_request;
  logic ready_valid;
  logic [RECORDS-1:0] ready_onehot;
  logic [REC_W-1:0] ready_record;
  logic [BUF_W-1:0] ready_slot;
  logic engine_free_valid;
  logic [ENG_W-1:0] engine_free;
  logic dispatch;
  logic rjob_valid;
  logic [BUF_W-1:0] rjob_buffer;
  logic rjob_dispatch;
  logic dispatch_any;
  logic [BUF_W-1:0] dispatch_buffer;
  logic [ENGINES-1:0] rjob_busy;
  logic [ENGINES-1:0] rjob_done;
  logic [ENGINES-1:0] aborting;
  logic [ENGINES-1:0] eng_recovery;
  logic [ENGINES-1:0] preempt;
  logic [ENGINES-1:0] done_hit;
  logic [ENGINES-1:0] eng_deadline;
  logic [ENGINES-1:0] eng_forced;
  logic [ENGINES-1:0] engine_busy;
  logic [BUFFERS-1:0] expired;

  // Admit or refuse a gate on the ring count
  assign admit = i_gate_start && count < FILL_W'(RECORDS);
  assign refuse = i_gate_start && !admit;

  // Start commit of a decided head
  assign commit_start = count != '0 && state[head] == REC_DECIDED && !commit_busy;
  assign commit_finish = i_commit_done && commit_busy;
  assign commit_failed = status[head] != ST_OK || i_commit_crc_fail;

  // Match framing and line events to records
  assign sync_new = i_sync && 32'(i_sync_record) < RECORDS && state[i_sync_record] == REC_WAIT;
  assign sync_again = i_sync && 32'(i_sync_record) < RECORDS && state[i_sync_record] == REC_LINE
      && has_slot[i_sync_record];
  assign nosync_hit = i_nosync && 32'(i_nosync_record) < RECORDS
      && state[i_nosync_record] == REC_WAIT && !(sync_new && i_sync_record == i_nosync_record);
  assign trunc_hit = i_trunc && 32'(i_trunc_record) < RECORDS && state[i_trunc_record] == REC_LINE;
  assign line_end_hit = i_line_end && 32'(i_line_end_record) < RECORDS
      && state[i_line_end_record] == REC_LINE;
  assign line_end_drop = !has_slot[i_line_end_record] || trunc[i_line_end_record]
      || (trunc_hit && i_trunc_record == i_line_end_record);
  assign param_hit = i_param_done && 32'(i_param_done_record) < RECORDS
      && state[i_param_done_record] == REC_PARAM
      && !(force_end && victim_onehot[i_param_done_record]);

  // Victim is the oldest slot holder past its line pass and before commit
  always_comb begin
    for (int i = 0; i < RECORDS; i++) begin
      victim_request[i] = has_slot[i]
          && state[i] inside {REC_PARAM, REC_READY, REC_DECODE, REC_DECIDED}
          && !(commit_start && head == REC_W'(i));
    end
  end

  mk_sched_pick #(
      .WIDTH(RECORDS)
  ) u_victim (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(victim_request),
      .i_head   (head),
      .o_valid  (victim_valid),
      .o_onehot (victim_onehot),
      .o_index  (victim)
  );

  // Hand a failed sector to recovery at commit while a recovery slot is free
  assign handover_commit = commit_finish && has_data[head] && commit_failed
      && recovery_held < HELD_W'(RECOVERY_SLOTS);

  // Free the buffers that a commit or a truncated line end gives back this cycle.
  // A sync mark of the same cycle sees them, so no sector is ended while one is freed.
  always_comb begin
    commit_frees = commit_finish && has_slot[head] && !handover_commit;
    trunc_frees  = line_end_hit && line_end_drop && has_slot[i_line_end_record];
    for (int b = 0; b < BUFFERS; b++) begin
      freeing[b] = (commit_frees && slot[head] == BUF_W'(b))
          || (trunc_frees && slot[i_line_end_record] == BUF_W'(b));
    end
    leaving = (HELD_W + 1)'(commit_finish && has_slot[head]) + (HELD_W + 1)'(trunc_frees);
    slots_full = (HELD_W + 1)'(normal_held) >= (HELD_W + 1)'(SLOTS) + leaving;
  end

  // Take a buffer at a new sync mark, ending the victim when every slot is held.
  // With no victim, the new sector runs its line pass without a buffer and ends as forced.
  always_comb begin
    force_end = sync_new && slots_full && victim_valid;
    self_forced = sync_new && slots_full && !victim_valid;
    handover_force = force_end && recovery_held < HELD_W'(RECOVERY_SLOTS);
    alloc = sync_new && !self_forced;
    alloc_buffer = (force_end && !handover_force) ? victim_slot : free_buffer;
    arm = alloc || sync_again;
    arm_buffer = alloc ? alloc_buffer : slot[i_sync_record];
  end

  // Dispatch the oldest ready record to the lowest free engine
  always_comb begin
    for (int i = 0; i < RECORDS; i++) begin
      ready_request[i] = state[i] == REC_READY && !expired[slot[i]];
    end
  end

  mk_sched_pick #(
      .WIDTH(RECORDS)
  ) u_ready (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(ready_request),
      .i_head   (head),
      .o_valid  (ready_valid),
      .o_onehot (ready_onehot),
      .o_index  (ready_record)
  );

  assign dispatch = ready_valid && engine_free_valid && !force_end;

  // Run a recovery job on a free engine only while no normal sector waits
  assign rjob_dispatch = !ready_valid && rjob_valid && engine_free_valid && !force_end;
  assign dispatch_any = dispatch || rjob_dispatch;
  assign dispatch_buffer = dispatch ? ready_slot : rjob_buffer;

  // Abort the lowest recovery job when a normal sector waits and no engine is idle or draining.
  // Only one job yields per engine that frees up, so jobs are not aborted in bulk.
  always_comb begin
    logic found;
    found = 1'b0;
    for (int e = 0; e < ENGINES; e++) begin
      preempt[e] = 1'b0;
      if (ready_valid && !engine_free_valid && aborting == '0 && rjob_busy[e] && !found) begin
        preempt[e] = 1'b1;
        found = 1'b1;
      end
    end
  end

  // Look up the buffers of both winners from their one-hot vectors
  always_comb begin
    victim_slot = '0;
    ready_slot  = '0;
    for (int i = 0; i < RECORDS; i++) begin
      if (victim_onehot[i]) victim_slot = victim_slot | slot[i];
      if (ready_onehot[i]) ready_slot = ready_slot | slot[i];
    end
  end

  // Engine table
  mk_sched_engines #(
      .ENGINES(ENGINES),
      .RECORDS(RECORDS),
      .BUFFERS(BUFFERS)
  ) u_engines (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_dispatch         (dispatch_any),
      .i_dispatch_recovery(rjob_dispatch),
      .i_dispatch_record  (ready_record),
      .i_dispatch_buffer  (dispatch_buffer),
      .i_preempt          (preempt),
      .i_force_end        (force_end),
      .i_victim_onehot    (victim_onehot),
      .i_expired          (expired),
      .i_done             (i_done),
      .i_done_record      (i_done_record),
      .i_done_gen         (i_done_gen),
      .i_abort_done       (i_abort_done),
      .i_global_start     (i_global_start),
      .o_free_valid       (engine_free_valid),
      .o_free             (engine_free),
      .o_busy             (engine_busy),
      .o_rjob_busy        (rjob_busy),
      .o_aborting         (aborting),
      .o_done_hit         (done_hit),
      .o_rjob_done        (rjob_done),
      .o_deadline         (eng_deadline),
      .o_forced           (eng_forced),
      .o_state            (eng_state),
      .o_record           (eng_record),
      .o_buffer           (eng_buffer),
      .o_gen              (eng_gen),
      .o_recovery         (eng_recovery),
      .o_globals          (eng_globals),
      .o_idle_nxt         (engines_idle_nxt)
  );

  // Record ring
  mk_sched_records #(
      .ENGINES(ENGINES),
      .RECORDS(RECORDS),
      .BUFFERS(BUFFERS)
  ) u_records (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_admit          (admit),
      .i_gate_set       (i_gate_set),
      .i_gate_tag       (i_gate_tag),
      .i_sync_new       (sync_new),
      .i_sync_record    (i_sync_record),
      .i_self_forced    (self_forced),
      .i_alloc_buffer   (alloc_buffer),
      .i_nosync         (nosync_hit),
      .i_nosync_record  (i_nosync_record),
      .i_trunc          (trunc_hit),
      .i_trunc_record   (i_trunc_record),
      .i_line_end       (line_end_hit),
      .i_line_end_record(i_line_end_record),
      .i_line_end_drop  (line_end_drop),
      .i_param          (param_hit),
      .i_param_record   (i_param_done_record),
      .i_dispatch       (dispatch),
      .i_dispatch_onehot(ready_onehot),
      .i_dispatch_engine(engine_free),
      .i_done_hit       (done_hit),
      .i_engine_deadline(eng_deadline),
      .i_done_status    (i_done_status),
      .i_done_iterations(i_done_iterations),
      .i_done_cycles    (i_done_cycles),
      .i_engine_globals (eng_globals),
      .i_expired        (expired),
      .i_force_end      (force_end),
      .i_victim_onehot  (victim_onehot),
      .i_commit_start   (commit_start),
      .i_commit_finish  (commit_finish),
      .o_state          (state),
      .o_tag            (tag),
      .o_set            (set),
      .o_has_slot       (has_slot),
      .o_slot           (slot),
      .o_status         (status),
      .o_has_data       (has_data),
      .o_decoded        (decoded),
      .o_trunc          (trunc),
      .o_engine         (engine),
      .o_iterations     (iterations),
      .o_globals        (globals),
      .o_cycles         (cycles),
      .o_head           (head),
      .o_tail           (tail),
      .o_count          (count),
      .o_commit_busy    (commit_busy),
      .o_open_nxt       (open_nxt)
  );

  // Owner map
  mk_sched_owner #(
      .ENGINES(ENGINES),
      .RECORDS(RECORDS),
      .BUFFERS(BUFFERS)
  ) u_owner (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_line_end            (line_end_hit && has_slot[i_line_end_record]),
      .i_line_end_buffer     (slot[i_line_end_record]),
      .i_line_end_drop       (line_end_drop),
      .i_param               (param_hit),
      .i_param_buffer        (slot[i_param_done_record]),
      .i_dispatch            (dispatch_any),
      .i_dispatch_recovery   (rjob_dispatch),
      .i_dispatch_buffer     (dispatch_buffer),
      .i_dispatch_engine     (engine_free),
      .i_engine_return       (done_hit | eng_deadline),
      .i_engine_buffer       (eng_buffer),
      .i_rjob_return         (rjob_done | preempt),
      .i_rjob_finish         (rjob_done),
      .i_rjob_request        (i_rjob_request),
      .i_rjob_buffer         (i_rjob_buffer),
      .i_commit_start        (commit_start && has_slot[head]),
      .i_commit_start_buffer (slot[head]),
      .i_commit_finish       (commit_finish && has_slot[head]),
      .i_commit_finish_buffer(slot[head]),
      .i_commit_to_recovery  (handover_commit),
      .i_release             (i_recovery_release),
      .i_release_buffer      (i_recovery_release_buffer),
      .i_victim_to_recovery  (handover_force),
      .i_victim_buffer       (victim_slot),
      .i_alloc               (alloc),
      .i_alloc_buffer        (alloc_buffer),
      .i_alloc_record        (i_sync_record),
      .i_freeing             (freeing),
      .o_normal_held         (normal_held),
      .o_recovery_held       (recovery_held),
      .o_free_valid          (free_valid),
      .o_free_buffer         (free_buffer),
      .o_rjob_valid          (rjob_valid),
      .o_rjob_buffer         (rjob_buffer),
      .o_owner               (owner),
      .o_owner_record        (owner_record),
      .o_owner_engine        (owner_engine),
      .o_idle_nxt            (owner_idle_nxt)
  );

  // Credit pool and deadlines
  mk_sched_credit #(
      .SLOTS         (SLOTS),
      .RECOVERY_SLOTS(RECOVERY_SLOTS),
      .ENGINES       (ENGINES)
  ) u_credit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_budget        (i_budget),
      .i_credit_cap    (i_credit_cap),
      .i_sector_time   (i_sector_time),
      .i_commit_time   (i_commit_time),
      .i_global_cost   (i_global_cost),
      .i_global_limit  (i_global_limit),
      .i_arm           (arm),
      .i_arm_buffer    (arm_buffer),
      .i_credit_add    (sync_new),
      .i_engine_busy   (engine_busy),
      .i_engine_rjob   (rjob_busy),
      .i_engine_buffer (eng_buffer),
      .i_engine_globals(eng_globals),
      .o_expired       (expired),
      .o_global_ok     (o_global_ok),
      .o_pool          (o_credit)
  );

  // Output registers
  mk_sched_out #(
      .ENGINES(ENGINES),
      .RECORDS(RECORDS),
      .BUFFERS(BUFFERS)
  ) u_out (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_admit(admit),
      .i_refuse(refuse),
      .i_sync_new(sync_new),
      .i_alloc(alloc),
      .i_alloc_buffer(alloc_buffer),
      .i_line_end_hit(line_end_hit),
      .i_line_end_drop(line_end_drop),
      .i_dispatch_any(dispatch_any),
      .i_rjob_dispatch(rjob_dispatch),
      .i_ready_record(ready_record),
      .i_dispatch_buffer(dispatch_buffer),
      .i_engine_free(engine_free),
      .i_preempt(preempt),
      .i_commit_start(commit_start),
      .i_force_end(force_end),
      .i_self_forced(self_forced),
      .i_handover_force(handover_force),
      .i_handover_commit(handover_commit),
      .i_victim(victim),
      .i_victim_slot(victim_slot),
      .i_open_nxt(open_nxt),
      .i_owner_idle_nxt(owner_idle_nxt),
      .i_engines_idle_nxt(engines_idle_nxt),
      .i_sync_record(i_sync_record),
      .i_line_end_record(i_line_end_record),
      .i_commit_crc_fail(i_commit_crc_fail),
      .i_tag(tag),
      .i_set(set),
      .i_slot(slot),
      .i_status(status),
      .i_has_data(has_data),
      .i_decoded(decoded),
      .i_iterations(iterations),
      .i_globals(globals),
      .i_cycles(cycles),
      .i_head(head),
      .i_tail(tail),
      .i_engine_deadline(eng_deadline),
      .i_engine_forced(eng_forced),
      .i_rjob_done(rjob_done),
      .i_engine_buffer(eng_buffer),
      .i_engine_globals(eng_globals),
      .i_done_status(i_done_status),
      .i_done_iterations(i_done_iterations),
      .i_done_cycles(i_done_cycles),
      .o_gate_admit(o_gate_admit),
      .o_gate_refuse(o_gate_refuse),
      .o_gate_record(o_gate_record),
      .o_line_valid(o_line_valid),
      .o_line_record(o_line_record),
      .o_line_has_buffer(o_line_has_buffer),
      .o_line_buffer(o_line_buffer),
      .o_param_valid(o_param_valid),
      .o_param_record(o_param_record),
      .o_param_buffer(o_param_buffer),
      .o_param_set(o_param_set),
      .o_dispatch_valid(o_dispatch_valid),
      .o_dispatch_record(o_dispatch_record),
      .o_dispatch_buffer(o_dispatch_buffer),
      .o_dispatch_recovery(o_dispatch_recovery),
      .o_abort(o_abort),
      .o_rjob_done(o_rjob_done),
      .o_rjob_buffer(o_rjob_buffer),
      .o_rjob_status(o_rjob_status),
      .o_rjob_iterations(o_rjob_iterations),
      .o_rjob_globals(o_rjob_globals),
      .o_rjob_cycles(o_rjob_cycles),
      .o_commit_valid(o_commit_valid),
      .o_commit_record(o_commit_record),
      .o_commit_buffer(o_commit_buffer),
      .o_commit_status(o_commit_status),
      .o_commit_has_data(o_commit_has_data),
      .o_commit_decoded(o_commit_decoded),
      .o_commit_tag(o_commit_tag),
      .o_commit_set(o_commit_set),
      .o_commit_iterations(o_commit_iterations),
      .o_commit_globals(o_commit_globals),
      .o_commit_cycles(o_commit_cycles),
      .o_recovery_valid(o_recovery_valid),
      .o_recovery_buffer(o_recovery_buffer),
      .o_recovery_tag(o_recovery_tag),
      .o_recovery_status(o_recovery_status),
      .o_forced(o_forced),
      .o_busy(o_busy)
  );

  assign o_dispatch_gen = eng_gen;
  assign o_owner = owner;
  assign o_owner_record = owner_record;
  assign o_owner_engine = owner_engine;

  // Refuse sizes outside the specified range. The ring must fit the record number of the gate marker.
  if (SLOTS < 4 || SLOTS > 16 || RECORDS > (1 << RECORD_W) || ENGINES < 1 || ENGINES > 4
      || RECOVERY_SLOTS < 1 || RECOVERY_SLOTS > 2) begin : g_range
    $fatal(
        1,
        "mk_sched: SLOTS %0d, ENGINES %0d or RECOVERY_SLOTS %0d outside 4-16, 1-4 and 1-2",
        SLOTS,
        ENGINES,
        RECOVERY_SLOTS
    );
  end

`ifndef SYNTHESIS
  // Ring, serial and ownership invariants
  mk_sched_check #(
      .SLOTS(SLOTS),
      .RECOVERY_SLOTS(RECOVERY_SLOTS),
      .ENGINES(ENGINES)
  ) u_check (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_commit_valid(o_commit_valid),
      .i_admit(admit),
      .i_commit_start(commit_start),
      .i_state(state),
      .i_has_slot(has_slot),
      .i_slot(slot),
      .i_status(status),
      .i_has_data(has_data),
      .i_engine(engine),
      .i_head(head),
      .i_tail(tail),
      .i_count(count),
      .i_commit_busy(commit_busy),
      .i_normal_held(normal_held),
      .i_recovery_held(recovery_held),
      .i_owner(owner),
      .i_owner_record(owner_record),
      .i_owner_engine(owner_engine),
      .i_engine_state(eng_state),
      .i_engine_recovery(eng_recovery),
      .i_engine_record(eng_record),
      .i_engine_buffer(eng_buffer)
  );

  // Ownership: buffers taken only from free or from the victim
  slot_alloc_from_free :
  assert property (@(posedge i_clk) !i_rst_n || !alloc || owner[alloc_buffer] == OWN_FREE
      || freeing[alloc_buffer] || (force_end && !handover_force && alloc_buffer == slot[victim]));
  slot_victim_line_ended :
  assert property (@(posedge i_clk) !i_rst_n || !force_end || state[victim] != REC_LINE);
  slot_free_exists :
  assert property (@(posedge i_clk) !i_rst_n || !alloc || (force_end && !handover_force)
      || free_valid);
  slot_commit_owned :
  assert property (@(posedge i_clk) !i_rst_n || !o_commit_valid || !o_commit_has_data
      || owner[o_commit_buffer] == OWN_COMMIT);
  slot_dispatch_owned :
  assert property (@(posedge i_clk) !i_rst_n || o_dispatch_valid == '0
      || (owner[o_dispatch_buffer] == (o_dispatch_recovery ? OWN_RJOB : OWN_ENGINE)
      && (o_dispatch_valid & (o_dispatch_valid - 1'b1)) == '0));

`ifndef FORMAL
  // Inputs keep to the commit handshake
  commit_done_while_busy :
  assert property (@(posedge i_clk) !i_rst_n || !i_commit_done || commit_busy);
`endif
`endif

endmodule
