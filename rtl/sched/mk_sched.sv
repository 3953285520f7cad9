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

    // Overrun register fields
    output logic [OVERRUN_W-1:0] o_overrun_count,
    output logic [    TAG_W-1:0] o_overrun_tag,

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

    // Buffer owner map
    output owner_e [BUFFERS-1:0]            o_owner,
    output logic   [BUFFERS-1:0][REC_W-1:0] o_owner_record,
    output logic   [BUFFERS-1:0][ENG_W-1:0] o_owner_engine,

    // Status
    output logic                       o_forced,
    output logic                       o_busy,
    output logic signed [CREDIT_W-1:0] o_credit
);

  // Records
  rec_state_e [RECORDS-1:0] state_r, state_nxt;
  logic [RECORDS-1:0][TAG_W-1:0] tag_r, tag_nxt;
  logic [RECORDS-1:0][SET_W-1:0] set_r, set_nxt;
  logic [RECORDS-1:0] has_slot_r, has_slot_nxt;
  logic [RECORDS-1:0][BUF_W-1:0] slot_r, slot_nxt;
  status_e [RECORDS-1:0] status_r, status_nxt;
  logic [RECORDS-1:0] has_data_r, has_data_nxt;
  logic [RECORDS-1:0] decoded_r, decoded_nxt;
  logic [RECORDS-1:0] trunc_r, trunc_nxt;
  logic [RECORDS-1:0][ENG_W-1:0] engine_r, engine_nxt;
  logic [RECORDS-1:0][ITER_W-1:0] iterations_r, iterations_nxt;
  logic [RECORDS-1:0][GLOBAL_W-1:0] globals_r, globals_nxt;
  logic [RECORDS-1:0][CYCLES_W-1:0] cycles_r, cycles_nxt;

  // Ring pointers
  logic [REC_W-1:0] head_r, head_nxt;
  logic [REC_W-1:0] tail_r, tail_nxt;
  logic [FILL_W-1:0] count_r, count_nxt;
  logic commit_busy_r, commit_busy_nxt;

  // Buffers
  owner_e [BUFFERS-1:0] owner_r, owner_nxt;
  logic [BUFFERS-1:0][REC_W-1:0] owner_record_r, owner_record_nxt;
  logic [BUFFERS-1:0][ENG_W-1:0] owner_engine_r, owner_engine_nxt;

  // Engines
  engine_state_e [ENGINES-1:0] eng_state_r, eng_state_nxt;
  logic [ENGINES-1:0][REC_W-1:0] eng_record_r, eng_record_nxt;
  logic [ENGINES-1:0][BUF_W-1:0] eng_buffer_r, eng_buffer_nxt;
  logic [ENGINES-1:0] eng_gen_r, eng_gen_nxt;
  logic [ENGINES-1:0][GLOBAL_W-1:0] eng_globals_r, eng_globals_nxt;

  // Decisions of this cycle
  logic admit;
  logic refuse;
  logic [HELD_W-1:0] normal_held;
  logic [HELD_W-1:0] recovery_held;
  logic [BUFFERS-1:0] free_vec;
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
  logic [ENGINES-1:0] done_hit;
  logic [ENGINES-1:0] eng_deadline;
  logic [ENGINES-1:0] eng_forced;
  logic [ENGINES-1:0] engine_busy;
  logic [BUFFERS-1:0] expired;
  logic release_hit;

  // Registered outputs
  logic gate_admit_r, gate_refuse_r;
  logic [REC_W-1:0] gate_record_r;
  logic [OVERRUN_W-1:0] overrun_count_r;
  logic [TAG_W-1:0] overrun_tag_r;
  logic line_valid_r, line_has_buffer_r;
  logic [REC_W-1:0] line_record_r;
  logic [BUF_W-1:0] line_buffer_r;
  logic param_valid_r;
  logic [REC_W-1:0] param_record_r;
  logic [BUF_W-1:0] param_buffer_r;
  logic [SET_W-1:0] param_set_r;
  logic [ENGINES-1:0] dispatch_valid_r;
  logic [REC_W-1:0] dispatch_record_r;
  logic [BUF_W-1:0] dispatch_buffer_r;
  logic [ENGINES-1:0] abort_r;
  logic commit_valid_r;
  logic [REC_W-1:0] commit_record_r;
  logic [BUF_W-1:0] commit_buffer_r;
  status_e commit_status_r;
  logic commit_has_data_r, commit_decoded_r;
  logic [TAG_W-1:0] commit_tag_r;
  logic [SET_W-1:0] commit_set_r;
  logic [ITER_W-1:0] commit_iterations_r;
  logic [GLOBAL_W-1:0] commit_globals_r;
  logic [CYCLES_W-1:0] commit_cycles_r;
  logic recovery_valid_r;
  logic [BUF_W-1:0] recovery_buffer_r;
  logic [TAG_W-1:0] recovery_tag_r;
  status_e recovery_status_r;
  logic forced_r;
  logic busy_r;

  function automatic logic [REC_W-1:0] ring_next(input logic [REC_W-1:0] index);
    if (index == REC_W'(RECORDS - 1)) return '0;
    return index + 1'b1;
  endfunction

  function automatic logic holds_record(input owner_e owner);
    return owner inside {OWN_LINE, OWN_PARAM, OWN_HELD, OWN_ENGINE, OWN_COMMIT};
  endfunction

  // Count buffer owners and find the lowest free buffer
  always_comb begin
    normal_held = '0;
    recovery_held = '0;
    free_valid = 1'b0;
    free_buffer = '0;
    for (int b = 0; b < BUFFERS; b++) begin
      free_vec[b] = owner_r[b] == OWN_FREE;
      if (holds_record(owner_r[b])) normal_held = normal_held + 1'b1;
      if (owner_r[b] == OWN_RECOVERY) recovery_held = recovery_held + 1'b1;
    end
    for (int b = BUFFERS - 1; b >= 0; b--) begin
      if (free_vec[b]) begin
        free_valid  = 1'b1;
        free_buffer = BUF_W'(b);
      end
    end
    slots_full = normal_held >= HELD_W'(SLOTS);
  end

  // Admit or refuse a gate on the ring count
  assign admit = i_gate_start && count_r < FILL_W'(RECORDS);
  assign refuse = i_gate_start && !admit;

  // Start commit of a decided head
  assign commit_start = count_r != '0 && state_r[head_r] == REC_DECIDED && !commit_busy_r;
  assign commit_finish = i_commit_done && commit_busy_r;
  assign commit_failed = status_r[head_r] != ST_OK || i_commit_crc_fail;

  // Match framing and line events to records
  assign sync_new = i_sync && 32'(i_sync_record) < RECORDS && state_r[i_sync_record] == REC_WAIT;
  assign sync_again = i_sync && 32'(i_sync_record) < RECORDS && state_r[i_sync_record] == REC_LINE
      && has_slot_r[i_sync_record];
  assign nosync_hit = i_nosync && 32'(i_nosync_record) < RECORDS
      && state_r[i_nosync_record] == REC_WAIT && !(sync_new && i_sync_record == i_nosync_record);
  assign trunc_hit = i_trunc && 32'(i_trunc_record) < RECORDS
      && state_r[i_trunc_record] == REC_LINE;
  assign line_end_hit = i_line_end && 32'(i_line_end_record) < RECORDS
      && state_r[i_line_end_record] == REC_LINE;
  assign line_end_drop = !has_slot_r[i_line_end_record] || trunc_r[i_line_end_record]
      || (trunc_hit && i_trunc_record == i_line_end_record);
  assign param_hit = i_param_done && 32'(i_param_done_record) < RECORDS
      && state_r[i_param_done_record] == REC_PARAM
      && !(force_end && victim_onehot[i_param_done_record]);

  // Victim is the oldest slot holder past its line pass and before commit
  always_comb begin
    for (int i = 0; i < RECORDS; i++) begin
      victim_request[i] = has_slot_r[i]
          && state_r[i] inside {REC_PARAM, REC_READY, REC_DECODE, REC_DECIDED}
          && !(commit_start && head_r == REC_W'(i));
    end
  end

  mk_sched_pick #(
      .WIDTH(RECORDS)
  ) u_victim (
      .i_request(victim_request),
      .i_head   (head_r),
      .o_valid  (victim_valid),
      .o_onehot (victim_onehot),
      .o_index  (victim)
  );

  // Take a buffer at a new sync mark, ending the victim when every slot is held.
  // With no victim, the new sector runs its line pass without a buffer and ends as forced.
  always_comb begin
    force_end = sync_new && slots_full && victim_valid;
    self_forced = sync_new && slots_full && !victim_valid;
    handover_force = force_end && recovery_held < HELD_W'(RECOVERY_SLOTS);
    alloc = sync_new && !self_forced;
    alloc_buffer = (force_end && !handover_force) ? victim_slot : free_buffer;
    arm = alloc || sync_again;
    arm_buffer = alloc ? alloc_buffer : slot_r[i_sync_record];
  end

  // Hand a failed sector to recovery at commit when no force-end took the slot
  assign handover_commit = commit_finish && has_data_r[head_r] && commit_failed
      && (recovery_held + HELD_W'(handover_force)) < HELD_W'(RECOVERY_SLOTS);

  assign release_hit = i_recovery_release && 32'(i_recovery_release_buffer) < BUFFERS
      && owner_r[i_recovery_release_buffer] == OWN_RECOVERY;

  // Dispatch the oldest ready record to the lowest free engine
  always_comb begin
    for (int i = 0; i < RECORDS; i++) begin
      ready_request[i] = state_r[i] == REC_READY && !expired[slot_r[i]];
    end
    engine_free_valid = 1'b0;
    engine_free = '0;
    for (int e = ENGINES - 1; e >= 0; e--) begin
      if (eng_state_r[e] == ENG_IDLE) begin
        engine_free_valid = 1'b1;
        engine_free = ENG_W'(e);
      end
    end
  end

  mk_sched_pick #(
      .WIDTH(RECORDS)
  ) u_ready (
      .i_request(ready_request),
      .i_head   (head_r),
      .o_valid  (ready_valid),
      .o_onehot (ready_onehot),
      .o_index  (ready_record)
  );

  assign dispatch = ready_valid && engine_free_valid && !force_end;

  // Look up the buffers of both winners from their one-hot vectors
  always_comb begin
    victim_slot = '0;
    ready_slot  = '0;
    for (int i = 0; i < RECORDS; i++) begin
      if (victim_onehot[i]) victim_slot = victim_slot | slot_r[i];
      if (ready_onehot[i]) ready_slot = ready_slot | slot_r[i];
    end
  end

  // Apply completions, deadlines and force-ends per engine
  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      logic forced_here;
      forced_here = force_end && victim_onehot[eng_record_r[e]];
      engine_busy[e] = eng_state_r[e] == ENG_BUSY;
      done_hit[e] = i_done[e] && engine_busy[e] && i_done_record[e] == eng_record_r[e]
          && i_done_gen[e] == eng_gen_r[e] && !forced_here;
      eng_deadline[e] = engine_busy[e] && expired[eng_buffer_r[e]] && !done_hit[e] && !forced_here;
      eng_forced[e] = engine_busy[e] && forced_here;
    end
  end

  // Record next state
  always_comb begin
    state_nxt = state_r;
    tag_nxt = tag_r;
    set_nxt = set_r;
    has_slot_nxt = has_slot_r;
    slot_nxt = slot_r;
    status_nxt = status_r;
    has_data_nxt = has_data_r;
    decoded_nxt = decoded_r;
    trunc_nxt = trunc_r;
    engine_nxt = engine_r;
    iterations_nxt = iterations_r;
    globals_nxt = globals_r;
    cycles_nxt = cycles_r;

    for (int i = 0; i < RECORDS; i++) begin
      // Open a record at the tail
      if (admit && tail_r == REC_W'(i)) begin
        state_nxt[i] = REC_WAIT;
        tag_nxt[i] = i_gate_tag;
        set_nxt[i] = i_gate_set;
        has_slot_nxt[i] = 1'b0;
        status_nxt[i] = ST_OK;
        has_data_nxt[i] = 1'b0;
        decoded_nxt[i] = 1'b0;
        trunc_nxt[i] = 1'b0;
        iterations_nxt[i] = '0;
        globals_nxt[i] = '0;
        cycles_nxt[i] = '0;
      end

      // Start the line pass, with or without a buffer
      if (sync_new && i_sync_record == REC_W'(i)) begin
        state_nxt[i] = REC_LINE;
        if (self_forced) begin
          status_nxt[i]   = ST_FORCED;
          has_data_nxt[i] = 1'b0;
        end else begin
          has_slot_nxt[i] = 1'b1;
          slot_nxt[i] = alloc_buffer;
        end
      end

      // Close a gate without sync
      if (nosync_hit && i_nosync_record == REC_W'(i)) begin
        state_nxt[i] = REC_DECIDED;
        status_nxt[i] = ST_NOSYNC;
        has_data_nxt[i] = 1'b0;
      end

      // Note a truncated gate
      if (trunc_hit && i_trunc_record == REC_W'(i)) trunc_nxt[i] = 1'b1;

      // End the line pass
      if (line_end_hit && i_line_end_record == REC_W'(i)) begin
        if (line_end_drop) begin
          state_nxt[i] = REC_DECIDED;
          if (has_slot_r[i]) status_nxt[i] = ST_TRUNC;
          has_slot_nxt[i] = 1'b0;
          has_data_nxt[i] = 1'b0;
        end else begin
          state_nxt[i] = REC_PARAM;
        end
      end

      // Mark the parameter area written
      if (param_hit && i_param_done_record == REC_W'(i)) state_nxt[i] = REC_READY;

      // Dispatch
      if (dispatch && ready_onehot[i]) begin
        state_nxt[i]  = REC_DECODE;
        engine_nxt[i] = engine_free;
      end

      // Take a completion or end at the deadline
      if (state_r[i] == REC_DECODE) begin
        if (done_hit[engine_r[i]]) begin
          state_nxt[i] = REC_DECIDED;
          status_nxt[i] = i_done_status[engine_r[i]];
          has_data_nxt[i] = 1'b1;
          decoded_nxt[i] = 1'b1;
          iterations_nxt[i] = i_done_iterations[engine_r[i]];
          globals_nxt[i] = eng_globals_r[engine_r[i]];
          cycles_nxt[i] = i_done_cycles[engine_r[i]];
        end else if (eng_deadline[engine_r[i]]) begin
          state_nxt[i] = REC_DECIDED;
          status_nxt[i] = ST_DEADLINE;
          has_data_nxt[i] = 1'b1;
          globals_nxt[i] = eng_globals_r[engine_r[i]];
        end
      end

      // Decide a waiting record at its deadline
      if (state_r[i] == REC_READY && expired[slot_r[i]]) begin
        state_nxt[i] = REC_DECIDED;
        status_nxt[i] = ST_DEADLINE;
        has_data_nxt[i] = 1'b1;
      end

      // Force-end the victim, which wins over every other event
      if (force_end && victim_onehot[i]) begin
        state_nxt[i] = REC_DECIDED;
        status_nxt[i] = ST_FORCED;
        has_data_nxt[i] = 1'b0;
        decoded_nxt[i] = 1'b0;
        has_slot_nxt[i] = 1'b0;
      end

      // Commit start and retire at the head
      if (commit_start && head_r == REC_W'(i)) state_nxt[i] = REC_COMMIT;
      if (commit_finish && head_r == REC_W'(i)) begin
        state_nxt[i] = REC_EMPTY;
        has_slot_nxt[i] = 1'b0;
      end
    end
  end

  // Ring pointers
  always_comb begin
    tail_nxt = admit ? ring_next(tail_r) : tail_r;
    head_nxt = commit_finish ? ring_next(head_r) : head_r;
    count_nxt = count_r + FILL_W'(admit) - FILL_W'(commit_finish);
    commit_busy_nxt = commit_start || (commit_busy_r && !commit_finish);
  end

  // Owner map next state
  always_comb begin
    owner_nxt = owner_r;
    owner_record_nxt = owner_record_r;
    owner_engine_nxt = owner_engine_r;

    for (int b = 0; b < BUFFERS; b++) begin
      // Line pass end
      if (line_end_hit && has_slot_r[i_line_end_record] && slot_r[i_line_end_record] == BUF_W'(b))
        owner_nxt[b] = line_end_drop ? OWN_FREE : OWN_PARAM;

      // Parameter area written
      if (param_hit && slot_r[i_param_done_record] == BUF_W'(b)) owner_nxt[b] = OWN_HELD;

      // Dispatch
      if (dispatch && ready_slot == BUF_W'(b)) begin
        owner_nxt[b] = OWN_ENGINE;
        owner_engine_nxt[b] = engine_free;
      end

      // Engine finished or ended at the deadline
      for (int e = 0; e < ENGINES; e++) begin
        if ((done_hit[e] || eng_deadline[e]) && eng_buffer_r[e] == BUF_W'(b))
          owner_nxt[b] = OWN_HELD;
      end

      // Commit start and end
      if (commit_start && has_slot_r[head_r] && slot_r[head_r] == BUF_W'(b))
        owner_nxt[b] = OWN_COMMIT;
      if (commit_finish && has_slot_r[head_r] && slot_r[head_r] == BUF_W'(b))
        owner_nxt[b] = handover_commit ? OWN_RECOVERY : OWN_FREE;

      // Recovery release
      if (release_hit && i_recovery_release_buffer == BUF_W'(b)) owner_nxt[b] = OWN_FREE;

      // Victim buffer to recovery
      if (handover_force && victim_slot == BUF_W'(b)) owner_nxt[b] = OWN_RECOVERY;

      // New sector takes its buffer
      if (alloc && alloc_buffer == BUF_W'(b)) begin
        owner_nxt[b] = OWN_LINE;
        owner_record_nxt[b] = i_sync_record;
      end
    end
  end

  // Engine next state
  always_comb begin
    eng_state_nxt = eng_state_r;
    eng_record_nxt = eng_record_r;
    eng_buffer_nxt = eng_buffer_r;
    eng_gen_nxt = eng_gen_r;
    eng_globals_nxt = eng_globals_r;

    for (int e = 0; e < ENGINES; e++) begin
      // Count global iterations of the running sector
      if (engine_busy[e] && i_global_start[e] && eng_globals_r[e] != '1)
        eng_globals_nxt[e] = eng_globals_r[e] + 1'b1;

      if (dispatch && engine_free == ENG_W'(e)) begin
        eng_state_nxt[e] = ENG_BUSY;
        eng_record_nxt[e] = ready_record;
        eng_buffer_nxt[e] = ready_slot;
        eng_gen_nxt[e] = !eng_gen_r[e];
        eng_globals_nxt[e] = '0;
      end

      if (done_hit[e]) eng_state_nxt[e] = ENG_IDLE;
      if (eng_deadline[e] || eng_forced[e]) eng_state_nxt[e] = ENG_ABORT;
      if (eng_state_r[e] == ENG_ABORT && i_abort_done[e]) eng_state_nxt[e] = ENG_IDLE;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {RECORDS{REC_EMPTY}};
      has_slot_r <= '0;
      trunc_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      commit_busy_r <= 1'b0;
      owner_r <= {BUFFERS{OWN_FREE}};
      eng_state_r <= {ENGINES{ENG_IDLE}};
      eng_gen_r <= '0;
    end else begin
      state_r <= state_nxt;
      has_slot_r <= has_slot_nxt;
      trunc_r <= trunc_nxt;
      head_r <= head_nxt;
      tail_r <= tail_nxt;
      count_r <= count_nxt;
      commit_busy_r <= commit_busy_nxt;
      owner_r <= owner_nxt;
      eng_state_r <= eng_state_nxt;
      eng_gen_r <= eng_gen_nxt;
    end
  end

  // Record fields, meaningful only in the states that set them
  always_ff @(posedge i_clk) begin
    tag_r <= tag_nxt;
    set_r <= set_nxt;
    slot_r <= slot_nxt;
    status_r <= status_nxt;
    has_data_r <= has_data_nxt;
    decoded_r <= decoded_nxt;
    engine_r <= engine_nxt;
    iterations_r <= iterations_nxt;
    globals_r <= globals_nxt;
    cycles_r <= cycles_nxt;
    owner_record_r <= owner_record_nxt;
    owner_engine_r <= owner_engine_nxt;
    eng_record_r <= eng_record_nxt;
    eng_buffer_r <= eng_buffer_nxt;
    eng_globals_r <= eng_globals_nxt;
  end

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
      .i_engine_buffer (eng_buffer_r),
      .i_engine_globals(eng_globals_r),
      .o_expired       (expired),
      .o_global_ok     (o_global_ok),
      .o_pool          (o_credit)
  );

  // Gate response and overrun fields
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_admit_r <= 1'b0;
      gate_refuse_r <= 1'b0;
      overrun_count_r <= '0;
      overrun_tag_r <= '0;
    end else begin
      gate_admit_r  <= admit;
      gate_refuse_r <= refuse;
      if (refuse) begin
        if (overrun_count_r != '1) overrun_count_r <= overrun_count_r + 1'b1;
        overrun_tag_r <= i_gate_tag;
      end
    end
  end

  always_ff @(posedge i_clk) gate_record_r <= tail_r;

  // Pulses to the line writer, slot store, engines, commit and recovery
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= 1'b0;
      param_valid_r <= 1'b0;
      dispatch_valid_r <= '0;
      abort_r <= '0;
      commit_valid_r <= 1'b0;
      recovery_valid_r <= 1'b0;
      forced_r <= 1'b0;
      busy_r <= 1'b0;
    end else begin
      line_valid_r  <= sync_new;
      param_valid_r <= line_end_hit && !line_end_drop;
      for (int e = 0; e < ENGINES; e++) dispatch_valid_r[e] <= dispatch && engine_free == ENG_W'(e);
      abort_r <= eng_deadline | eng_forced;
      commit_valid_r <= commit_start;
      recovery_valid_r <= handover_force || handover_commit;
      forced_r <= force_end || self_forced;
      busy_r <= count_nxt != '0 || owner_nxt != {BUFFERS{OWN_FREE}}
          || eng_state_nxt != {ENGINES{ENG_IDLE}};
    end
  end

  always_ff @(posedge i_clk) begin
    line_record_r <= i_sync_record;
    line_has_buffer_r <= alloc;
    line_buffer_r <= alloc_buffer;
    param_record_r <= i_line_end_record;
    param_buffer_r <= slot_r[i_line_end_record];
    param_set_r <= set_r[i_line_end_record];
    dispatch_record_r <= ready_record;
    dispatch_buffer_r <= ready_slot;
    commit_record_r <= head_r;
    commit_buffer_r <= slot_r[head_r];
    commit_status_r <= status_r[head_r];
    commit_has_data_r <= has_data_r[head_r];
    commit_decoded_r <= decoded_r[head_r];
    commit_tag_r <= tag_r[head_r];
    commit_set_r <= set_r[head_r];
    commit_iterations_r <= iterations_r[head_r];
    commit_globals_r <= globals_r[head_r];
    commit_cycles_r <= cycles_r[head_r];
    if (handover_force) begin
      recovery_buffer_r <= victim_slot;
      recovery_tag_r <= tag_r[victim];
      recovery_status_r <= ST_FORCED;
    end else begin
      recovery_buffer_r <= slot_r[head_r];
      recovery_tag_r <= tag_r[head_r];
      recovery_status_r <= i_commit_crc_fail ? ST_CRC : status_r[head_r];
    end
  end

  assign o_gate_admit = gate_admit_r;
  assign o_gate_refuse = gate_refuse_r;
  assign o_gate_record = gate_record_r;
  assign o_overrun_count = overrun_count_r;
  assign o_overrun_tag = overrun_tag_r;
  assign o_line_valid = line_valid_r;
  assign o_line_record = line_record_r;
  assign o_line_has_buffer = line_has_buffer_r;
  assign o_line_buffer = line_buffer_r;
  assign o_param_valid = param_valid_r;
  assign o_param_record = param_record_r;
  assign o_param_buffer = param_buffer_r;
  assign o_param_set = param_set_r;
  assign o_dispatch_valid = dispatch_valid_r;
  assign o_dispatch_record = dispatch_record_r;
  assign o_dispatch_buffer = dispatch_buffer_r;
  assign o_dispatch_gen = eng_gen_r;
  assign o_abort = abort_r;
  assign o_commit_valid = commit_valid_r;
  assign o_commit_record = commit_record_r;
  assign o_commit_buffer = commit_buffer_r;
  assign o_commit_status = commit_status_r;
  assign o_commit_has_data = commit_has_data_r;
  assign o_commit_decoded = commit_decoded_r;
  assign o_commit_tag = commit_tag_r;
  assign o_commit_set = commit_set_r;
  assign o_commit_iterations = commit_iterations_r;
  assign o_commit_globals = commit_globals_r;
  assign o_commit_cycles = commit_cycles_r;
  assign o_recovery_valid = recovery_valid_r;
  assign o_recovery_buffer = recovery_buffer_r;
  assign o_recovery_tag = recovery_tag_r;
  assign o_recovery_status = recovery_status_r;
  assign o_owner = owner_r;
  assign o_owner_record = owner_record_r;
  assign o_owner_engine = owner_engine_r;
  assign o_forced = forced_r;
  assign o_busy = busy_r;

`ifndef SYNTHESIS
  // Ghost admission serials, used only by the assertions below
  logic [SERIAL_W-1:0] admits_r;
  logic [SERIAL_W-1:0] commits_r;
  logic [RECORDS-1:0][SERIAL_W-1:0] serial_r;
  logic [SERIAL_W-1:0] commit_serial_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admits_r  <= '0;
      commits_r <= '0;
    end else begin
      if (admit) admits_r <= admits_r + 1'b1;
      if (commit_start) commits_r <= commits_r + 1'b1;
    end
    if (admit) serial_r[tail_r] <= admits_r;
    commit_serial_r <= serial_r[head_r];
  end

  // Ring and serial invariants
  logic ring_ok;
  logic order_ok;
  logic [SERIAL_W-1:0] first_serial;

  always_comb begin
    logic [REC_W-1:0] index;
    ring_ok = count_r <= FILL_W'(RECORDS) && 32'(head_r) < RECORDS && 32'(tail_r) < RECORDS;
    ring_ok = ring_ok && commit_busy_r == (count_r != '0 && state_r[head_r] == REC_COMMIT);
    first_serial = commits_r - SERIAL_W'(commit_busy_r);
    order_ok = admits_r == first_serial + SERIAL_W'(count_r);
    index = head_r;
    for (int k = 0; k < RECORDS; k++) begin
      if (k < 32'(count_r)) begin
        ring_ok = ring_ok && state_r[index] != REC_EMPTY
            && (k == 0 || state_r[index] != REC_COMMIT);
        order_ok = order_ok && serial_r[index] == first_serial + SERIAL_W'(k);
      end else begin
        ring_ok = ring_ok && state_r[index] == REC_EMPTY;
      end
      if (k == 32'(count_r) % RECORDS) ring_ok = ring_ok && index == tail_r;
      index = ring_next(index);
    end
  end

  // Owner map and engine invariants
  logic slots_ok;
  logic engines_ok;
  logic [BUFFERS-1:0][HELD_W-1:0] claims;

  always_comb begin
    slots_ok = normal_held <= HELD_W'(SLOTS) && recovery_held <= HELD_W'(RECOVERY_SLOTS);
    engines_ok = 1'b1;
    claims = '0;

    // Each record's buffer names it back
    for (int i = 0; i < RECORDS; i++) begin
      case (state_r[i])
        REC_EMPTY, REC_WAIT: slots_ok = slots_ok && !has_slot_r[i];
        REC_LINE: slots_ok = slots_ok && (has_slot_r[i] || status_r[i] == ST_FORCED);
        REC_PARAM, REC_READY, REC_DECODE: slots_ok = slots_ok && has_slot_r[i];
        default: slots_ok = slots_ok && has_slot_r[i] == has_data_r[i];
      endcase
      if (has_slot_r[i]) begin
        slots_ok = slots_ok && 32'(slot_r[i]) < BUFFERS && holds_record(owner_r[slot_r[i]]) &&
            owner_record_r[slot_r[i]] == REC_W'(i);
        for (int b = 0; b < BUFFERS; b++) begin
          if (slot_r[i] == BUF_W'(b)) claims[b] = claims[b] + 1'b1;
        end
      end
      if (state_r[i] == REC_DECODE) begin
        engines_ok = engines_ok && 32'(engine_r[i]) < ENGINES
            && eng_state_r[engine_r[i]] == ENG_BUSY
            && eng_record_r[engine_r[i]] == REC_W'(i);
      end
    end

    // Each buffer has one owner, and a record owner matches its state
    for (int b = 0; b < BUFFERS; b++) begin
      logic [REC_W-1:0] r;
      r = owner_record_r[b];
      slots_ok = slots_ok && claims[b] == HELD_W'(holds_record(owner_r[b])) && owner_r[b]
          inside {OWN_FREE, OWN_RECOVERY, OWN_LINE, OWN_PARAM, OWN_HELD, OWN_ENGINE, OWN_COMMIT};
      if (holds_record(owner_r[b])) begin
        slots_ok = slots_ok && 32'(r) < RECORDS && has_slot_r[r] && slot_r[r] == BUF_W'(b);
        case (owner_r[b])
          OWN_LINE: slots_ok = slots_ok && state_r[r] == REC_LINE;
          OWN_PARAM: slots_ok = slots_ok && state_r[r] == REC_PARAM;
          OWN_HELD: slots_ok = slots_ok && state_r[r] inside {REC_READY, REC_DECIDED};
          OWN_ENGINE:
          slots_ok = slots_ok && state_r[r] == REC_DECODE && engine_r[r] == owner_engine_r[b];
          default: slots_ok = slots_ok && state_r[r] == REC_COMMIT;
        endcase
      end
    end

    // A busy engine decodes exactly the record that names it
    for (int e = 0; e < ENGINES; e++) begin
      if (eng_state_r[e] == ENG_BUSY) begin
        engines_ok = engines_ok && 32'(eng_record_r[e]) < RECORDS
            && state_r[eng_record_r[e]] == REC_DECODE && engine_r[eng_record_r[e]] == ENG_W'(e)
            && slot_r[eng_record_r[e]] == eng_buffer_r[e];
      end
      engines_ok = engines_ok && eng_state_r[e] != 2'd3;
    end
  end

  // Ordering: every commit is the next admission, once
  order_commit_next :
  assert property (@(posedge i_clk) !i_rst_n || !commit_valid_r
      || commit_serial_r + 1'b1 == commits_r);
  order_ring :
  assert property (@(posedge i_clk) !i_rst_n || ring_ok);
  order_serials :
  assert property (@(posedge i_clk) !i_rst_n || order_ok);

  // Ownership: one owner per buffer, taken only from free or from the victim
  slot_owners :
  assert property (@(posedge i_clk) !i_rst_n || slots_ok);
  slot_alloc_from_free :
  assert property (@(posedge i_clk) !i_rst_n || !alloc || owner_r[alloc_buffer] == OWN_FREE
      || (force_end && !handover_force && alloc_buffer == slot_r[victim]));
  slot_victim_line_ended :
  assert property (@(posedge i_clk) !i_rst_n || !force_end || state_r[victim] != REC_LINE);
  slot_free_exists :
  assert property (@(posedge i_clk) !i_rst_n || !alloc || (force_end && !handover_force)
      || free_valid);
  slot_engines :
  assert property (@(posedge i_clk) !i_rst_n || engines_ok);
  slot_commit_owned :
  assert property (@(posedge i_clk) !i_rst_n || !commit_valid_r || !commit_has_data_r
      || owner_r[commit_buffer_r] == OWN_COMMIT);
  slot_dispatch_owned :
  assert property (@(posedge i_clk) !i_rst_n || o_dispatch_valid == '0
      || (owner_r[dispatch_buffer_r] == OWN_ENGINE
      && (o_dispatch_valid & (o_dispatch_valid - 1'b1)) == '0));

`ifndef FORMAL
  // Inputs keep to the engine and commit handshakes
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine_checks
    engine_done_while_busy :
    assert property (@(posedge i_clk) !i_rst_n || !i_done[e] || eng_state_r[e] != ENG_IDLE);
    engine_abort_done_after_abort :
    assert property (@(posedge i_clk) !i_rst_n || !i_abort_done[e] || eng_state_r[e] == ENG_ABORT);
  end
  commit_done_while_busy :
  assert property (@(posedge i_clk) !i_rst_n || !i_commit_done || commit_busy_r);
`endif
`endif

endmodule
