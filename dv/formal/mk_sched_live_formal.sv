// Scheduler commit-in-time harness

module mk_sched_live_formal
  import mk_pkg::*;
  import mk_sched_pkg::*;
#(
    parameter  int SLOTS          = 4,
    parameter  int RECOVERY_SLOTS = 2,
    parameter  int ENGINES        = 2,
    parameter  int SECTOR_TIME    = 7,
    parameter  int COMMIT_TIME    = 3,
    parameter  int SPACING        = 3,
    parameter  int SYNC_WINDOW    = 2,
    parameter  int LINE_TIME      = 3,
    parameter  int PARAM_TIME     = 2,
    parameter  int COMMIT_LATENCY = 2,
    parameter  int AGE_W          = 6,
    localparam int RECORDS        = 2 * SLOTS,
    localparam int BUFFERS        = SLOTS + RECOVERY_SLOTS,
    localparam int REC_W          = $clog2(RECORDS),
    localparam int BUF_W          = $clog2(BUFFERS),
    localparam int ENG_W          = (ENGINES > 1) ? $clog2(ENGINES) : 1,
    localparam int OFFSET         = (SLOTS - 1) * SECTOR_TIME - COMMIT_TIME,
    localparam int BOUND          = OFFSET + COMMIT_TIME
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_gate_start,
    input  logic    [   SET_W-1:0]               i_gate_set,
    input  logic    [   TAG_W-1:0]               i_gate_tag,
    input  logic                                 i_sync,
    input  logic                                 i_nosync,
    input  logic    [   REC_W-1:0]               i_nosync_record,
    input  logic                                 i_trunc,
    input  logic    [   REC_W-1:0]               i_trunc_record,
    input  logic                                 i_line_end,
    input  logic    [   REC_W-1:0]               i_line_end_record,
    input  logic    [BUDGET_W-1:0]               i_budget,
    input  logic    [CREDIT_W-2:0]               i_credit_cap,
    input  logic    [  COST_W-1:0]               i_global_cost,
    input  logic    [GLOBAL_W-1:0]               i_global_limit,
    input  logic                                 i_param_done,
    input  logic    [   REC_W-1:0]               i_param_done_record,
    input  logic    [ ENGINES-1:0]               i_abort_done,
    input  logic    [ ENGINES-1:0]               i_done,
    input  logic    [ ENGINES-1:0][   REC_W-1:0] i_done_record,
    input  logic    [ ENGINES-1:0]               i_done_gen,
    input  status_e [ ENGINES-1:0]               i_done_status,
    input  logic    [ ENGINES-1:0][  ITER_W-1:0] i_done_iterations,
    input  logic    [ ENGINES-1:0][CYCLES_W-1:0] i_done_cycles,
    input  logic    [ ENGINES-1:0]               i_global_start,
    input  logic                                 i_commit_done,
    input  logic                                 i_commit_crc_fail,
    input  logic                                 i_recovery_release,
    input  logic    [   BUF_W-1:0]               i_recovery_release_buffer,
    input  logic                                 i_rjob_request,
    input  logic    [   BUF_W-1:0]               i_rjob_buffer,
    output logic                                 o_commit_valid,
    output status_e                              o_commit_status,
    output logic                                 o_forced,
    output logic                                 o_recovery_valid,
    output logic    [ ENGINES-1:0]               o_dispatch_valid,
    output logic                                 o_dispatch_recovery
);

  localparam int AGE_MAX = (1 << AGE_W) - 1;

  // Check the sizes against the age counters
  if (OFFSET < LINE_TIME + PARAM_TIME + 1 || COMMIT_TIME < COMMIT_LATENCY + 1
      || SPACING < COMMIT_LATENCY + 1 || SYNC_WINDOW >= SPACING || BOUND >= AGE_MAX
      || COMMIT_LATENCY < 1) begin : g_range
    $fatal(1, "mk_sched_live_formal: timing parameters out of range");
  end

  // Start every trace in reset, and count the cycles that the deadline offset takes to settle
  logic [1:0] warm_r = 2'd0;
  logic started;

  always_ff @(posedge i_clk) begin
    if (warm_r != 2'd3) warm_r <= warm_r + 1'b1;
  end

  assign started = warm_r != 2'd0;

  always_comb begin
    if (!started) assume (!i_rst_n);
  end

  // Scheduler state read by the environment and the checks
  rec_state_e [RECORDS-1:0] state;
  logic [RECORDS-1:0] has_slot;
  logic [RECORDS-1:0][BUF_W-1:0] slot;
  logic [REC_W-1:0] head;
  logic [REC_W-1:0] tail;
  logic [REC_W-1:0] youngest;
  logic [$clog2(RECORDS+1)-1:0] count;
  logic commit_busy;
  engine_state_e [ENGINES-1:0] engine_state;

  assign state = u_sched.u_records.state_r;
  assign has_slot = u_sched.u_records.has_slot_r;
  assign slot = u_sched.u_records.slot_r;
  assign head = u_sched.u_records.head_r;
  assign tail = u_sched.u_records.tail_r;
  assign count = u_sched.u_records.count_r;
  assign commit_busy = u_sched.u_records.commit_busy_r;
  assign engine_state = u_sched.u_engines.state_r;
  assign youngest = (tail == '0) ? REC_W'(RECORDS - 1) : tail - 1'b1;

  // Environment counters
  logic [RECORDS-1:0][AGE_W-1:0] age_r;
  logic [AGE_W-1:0] since_gate_r;
  logic [AGE_W-1:0] since_sync_r;
  logic [AGE_W-1:0] commit_wait_r;

  // Bound the line path, the parameter writer and the commit unit
  logic waiting;
  logic wait_due;
  logic line_due;
  logic [REC_W-1:0] line_due_record;
  logic param_due;
  logic [REC_W-1:0] param_due_record;

  always_comb begin
    waiting = 1'b0;
    line_due = 1'b0;
    line_due_record = '0;
    param_due = 1'b0;
    param_due_record = '0;
    for (int i = 0; i < RECORDS; i++) begin
      if (state[i] == REC_WAIT) waiting = 1'b1;
      if (state[i] == REC_LINE && 32'(age_r[i]) >= LINE_TIME && !line_due) begin
        line_due = 1'b1;
        line_due_record = REC_W'(i);
      end
      if (state[i] == REC_PARAM && 32'(age_r[i]) >= LINE_TIME + PARAM_TIME && !param_due) begin
        param_due = 1'b1;
        param_due_record = REC_W'(i);
      end
    end
    wait_due = count != '0 && state[youngest] == REC_WAIT && 32'(age_r[youngest]) >= SYNC_WINDOW;
  end

  // Space gates and sync marks, and aim every sync mark at the newest record
  logic sync;
  logic gate_start;
  logic nosync;
  logic [REC_W-1:0] nosync_record;
  logic line_end;
  logic [REC_W-1:0] line_end_record;
  logic param_done;
  logic [REC_W-1:0] param_done_record;
  logic commit_done;
  logic [ENGINES-1:0] done;
  logic [ENGINES-1:0] abort_done;

  always_comb begin
    sync = i_sync && warm_r >= 2'd2 && 32'(since_sync_r) >= SPACING && count != '0;
    gate_start = i_gate_start && !sync && !waiting && 32'(since_gate_r) >= SPACING
        && 32'(since_sync_r) >= SPACING;
    nosync = i_nosync || wait_due;
    nosync_record = wait_due ? youngest : i_nosync_record;
    line_end = i_line_end || line_due;
    line_end_record = line_due ? line_due_record : i_line_end_record;
    param_done = i_param_done || param_due;
    param_done_record = param_due ? param_due_record : i_param_done_record;
    commit_done = commit_busy && (i_commit_done || 32'(commit_wait_r) >= COMMIT_LATENCY - 1);
    for (int e = 0; e < ENGINES; e++) begin
      done[e] = i_done[e] && engine_state[e] != ENG_IDLE;
      abort_done[e] = i_abort_done[e] && engine_state[e] == ENG_ABORT;
    end
  end

  // Count cycles since each record's gate or latest sync mark
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
      since_gate_r <= '0;
      since_sync_r <= '0;
      commit_wait_r <= '0;
    end else begin
      for (int i = 0; i < RECORDS; i++) begin
        if ((u_sched.admit && tail == REC_W'(i))
            || ((u_sched.sync_new || u_sched.sync_again) && youngest == REC_W'(i)))
          age_r[i] <= '0;
        else if (age_r[i] != AGE_W'(AGE_MAX)) age_r[i] <= age_r[i] + 1'b1;
      end
      if (gate_start) since_gate_r <= '0;
      else if (since_gate_r != AGE_W'(AGE_MAX)) since_gate_r <= since_gate_r + 1'b1;
      if (sync) since_sync_r <= '0;
      else if (since_sync_r != AGE_W'(AGE_MAX)) since_sync_r <= since_sync_r + 1'b1;
      if (commit_busy && !commit_done) commit_wait_r <= commit_wait_r + 1'b1;
      else commit_wait_r <= '0;
    end
  end

  // Count cycles since each buffer's deadline was armed
  logic [BUFFERS-1:0][AGE_W-1:0] armed_age_r;
  logic [BUFFERS-1:0] armed_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (!i_rst_n) begin
        armed_r[b] <= 1'b0;
      end else if (u_sched.arm && u_sched.arm_buffer == BUF_W'(b)) begin
        armed_r[b] <= 1'b1;
        armed_age_r[b] <= '0;
      end else if (armed_age_r[b] == AGE_W'(AGE_MAX)) begin
        armed_r[b] <= 1'b0;
      end else begin
        armed_age_r[b] <= armed_age_r[b] + 1'b1;
      end
    end
  end

  mk_sched #(
      .SLOTS         (SLOTS),
      .RECOVERY_SLOTS(RECOVERY_SLOTS),
      .ENGINES       (ENGINES)
  ) u_sched (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_gate_start(gate_start),
      .i_gate_set(i_gate_set),
      .i_gate_tag(i_gate_tag),
      .i_sync(sync),
      .i_sync_record(youngest),
      .i_nosync(nosync),
      .i_nosync_record(nosync_record),
      .i_trunc(i_trunc),
      .i_trunc_record(i_trunc_record),
      .i_line_end(line_end),
      .i_line_end_record(line_end_record),
      .i_budget(i_budget),
      .i_credit_cap(i_credit_cap),
      .i_sector_time(SECTOR_TIME_W'(SECTOR_TIME)),
      .i_commit_time(SECTOR_TIME_W'(COMMIT_TIME)),
      .i_global_cost(i_global_cost),
      .i_global_limit(i_global_limit),
      .i_param_done(param_done),
      .i_param_done_record(param_done_record),
      .i_abort_done(abort_done),
      .i_done(done),
      .i_done_record(i_done_record),
      .i_done_gen(i_done_gen),
      .i_done_status(i_done_status),
      .i_done_iterations(i_done_iterations),
      .i_done_cycles(i_done_cycles),
      .i_global_start(i_global_start),
      .i_commit_done(commit_done),
      .i_commit_crc_fail(i_commit_crc_fail),
      .i_recovery_release(i_recovery_release),
      .i_recovery_release_buffer(i_recovery_release_buffer),
      .i_rjob_request(i_rjob_request),
      .i_rjob_buffer(i_rjob_buffer),
      .o_rjob_done(),
      .o_rjob_buffer(),
      .o_rjob_status(),
      .o_rjob_iterations(),
      .o_rjob_globals(),
      .o_rjob_cycles(),
      .o_gate_admit(),
      .o_gate_refuse(),
      .o_gate_record(),
      .o_line_valid(),
      .o_line_record(),
      .o_line_has_buffer(),
      .o_line_buffer(),
      .o_param_valid(),
      .o_param_record(),
      .o_param_buffer(),
      .o_param_set(),
      .o_dispatch_valid(o_dispatch_valid),
      .o_dispatch_record(),
      .o_dispatch_buffer(),
      .o_dispatch_gen(),
      .o_dispatch_recovery(o_dispatch_recovery),
      .o_abort(),
      .o_global_ok(),
      .o_commit_valid(o_commit_valid),
      .o_commit_record(),
      .o_commit_buffer(),
      .o_commit_status(o_commit_status),
      .o_commit_has_data(),
      .o_commit_decoded(),
      .o_commit_tag(),
      .o_commit_set(),
      .o_commit_iterations(),
      .o_commit_globals(),
      .o_commit_cycles(),
      .o_recovery_valid(o_recovery_valid),
      .o_recovery_buffer(),
      .o_recovery_tag(),
      .o_recovery_status(),
      .o_owner(),
      .o_owner_record(),
      .o_owner_engine(),
      .o_forced(o_forced),
      .o_busy(),
      .o_credit()
  );

  // Commit bound and its helper invariants
  logic live_ok;
  logic stages_ok;
  logic armed_ok;
  logic holders_ok;
  logic expired_ok;
  logic chain_ok;
  logic head_ok;
  logic offset_ok;

  always_comb begin
    logic [REC_W-1:0] index;
    logic [REC_W-1:0] next;
    live_ok = 1'b1;
    stages_ok = 1'b1;
    holders_ok = 1'b1;
    expired_ok = 1'b1;
    for (int i = 0; i < RECORDS; i++) begin
      if (state[i] != REC_EMPTY) live_ok = live_ok && 32'(age_r[i]) <= BOUND;
      case (state[i])
        REC_WAIT: stages_ok = stages_ok && 32'(age_r[i]) <= SYNC_WINDOW && REC_W'(i) == youngest;
        REC_LINE: stages_ok = stages_ok && 32'(age_r[i]) <= LINE_TIME;
        REC_PARAM: stages_ok = stages_ok && 32'(age_r[i]) <= LINE_TIME + PARAM_TIME;
        REC_READY, REC_DECODE: stages_ok = stages_ok && 32'(age_r[i]) <= OFFSET;
        default: ;
      endcase
      for (int b = 0; b < BUFFERS; b++) begin
        if (has_slot[i] && slot[i] == BUF_W'(b)) begin
          holders_ok = holders_ok && armed_r[b] && armed_age_r[b] == age_r[i];
          expired_ok = expired_ok && u_sched.u_credit.expired_r[b] == (32'(age_r[i]) >= OFFSET);
        end
      end
    end

    // Each armed buffer counts toward its deadline with the cycle count
    armed_ok = 1'b1;
    for (int b = 0; b < BUFFERS; b++) begin
      if (armed_r[b]) begin
        armed_ok = armed_ok
            && u_sched.u_credit.elapsed[b] == TIME_W'(armed_age_r[b]) + 1'b1 - TIME_W'(OFFSET)
            && u_sched.u_credit.expired_r[b] == (32'(armed_age_r[b]) >= OFFSET);
      end
    end

    // Each record is at least the spacing younger than the one ahead of it
    chain_ok = 1'b1;
    index = head;
    for (int k = 0; k < RECORDS - 1; k++) begin
      next = (index == REC_W'(RECORDS - 1)) ? '0 : index + 1'b1;
      if (k + 1 < 32'(count))
        chain_ok = chain_ok && 32'(age_r[index]) >= 32'(age_r[next]) + SPACING;
      index = next;
    end
    if (count != '0) begin
      chain_ok = chain_ok && (age_r[youngest] >= since_gate_r || age_r[youngest] >= since_sync_r);
    end

    // The head leaves within the commit latency of its decision
    head_ok = commit_busy || commit_wait_r == '0;
    if (count != '0 && state[head] == REC_DECIDED) begin
      head_ok = head_ok && 32'(age_r[head]) + COMMIT_LATENCY <= BOUND;
    end
    if (count != '0 && state[head] == REC_COMMIT) begin
      head_ok = head_ok && 32'(commit_wait_r) <= COMMIT_LATENCY - 1
          && 32'(age_r[head]) + COMMIT_LATENCY - 1 - 32'(commit_wait_r) <= BOUND;
    end

    // Deadline offset settles two cycles after the start
    offset_ok = (warm_r == 2'd0 || (32'(u_sched.u_credit.scaled_r) == (SLOTS - 1) * SECTOR_TIME
        && 32'(u_sched.u_credit.commit_time_r) == COMMIT_TIME))
        && (warm_r < 2'd2 || u_sched.u_credit.offset_r == TIME_W'(OFFSET));
  end

  // Every open record commits by its deadline plus the commit time. The proof checks the state of
  // the same cycle, so that an induction step of one cycle sees every helper invariant.
`ifdef FORMAL
  logic [7:0] held_r;

  // Hold every invariant of the previous cycle as a hypothesis, so that one invariant at a time can
  // be proved
  always_ff @(posedge i_clk) begin
    held_r <= started ? {
      live_ok, stages_ok, armed_ok, holders_ok, expired_ok, chain_ok, head_ok, offset_ok
    } : '1;
  end

  always_comb begin
    assume (held_r == '1);
    if (started) begin
      live_commit_bound : assert (live_ok);
      live_stages : assert (stages_ok);
      live_armed : assert (armed_ok);
      live_holders : assert (holders_ok);
      live_expired : assert (expired_ok);
      live_chain : assert (chain_ok);
      live_head : assert (head_ok);
      live_offset : assert (offset_ok);
    end
  end
`else
  live_commit_bound :
  assert property (@(posedge i_clk) !i_rst_n || live_ok);

  // Helper invariants
  live_stages :
  assert property (@(posedge i_clk) !i_rst_n || stages_ok);
  live_armed :
  assert property (@(posedge i_clk) !i_rst_n || armed_ok);
  live_holders :
  assert property (@(posedge i_clk) !i_rst_n || holders_ok);
  live_expired :
  assert property (@(posedge i_clk) !i_rst_n || expired_ok);
  live_chain :
  assert property (@(posedge i_clk) !i_rst_n || chain_ok);
  live_head :
  assert property (@(posedge i_clk) !i_rst_n || head_ok);
  live_offset :
  assert property (@(posedge i_clk) offset_ok);
`endif

  // Reach the bound and every way of ending a sector
  live_cover_bound :
  cover property (@(posedge i_clk) i_rst_n && commit_done && 32'(age_r[head]) == BOUND);
  live_cover_deadline :
  cover property (@(posedge i_clk) i_rst_n && u_sched.eng_deadline != '0);
  live_cover_forced :
  cover property (@(posedge i_clk) i_rst_n && o_forced && o_recovery_valid);
  live_cover_job :
  cover property (@(posedge i_clk) i_rst_n && o_dispatch_recovery && o_dispatch_valid != '0
      && count > 2);

endmodule
