// Scheduler testbench

module mk_sched_tb;

  import mk_pkg::*;
  import mk_sched_pkg::*;
  import mk_sched_model_pkg::*;

  parameter int SLOTS = 8;
  parameter int RECOVERY_SLOTS = 2;
  parameter int ENGINES = 2;

  localparam int RECORDS = 2 * SLOTS;
  localparam int BUFFERS = SLOTS + RECOVERY_SLOTS;
  localparam int REC_W = $clog2(RECORDS);
  localparam int BUF_W = $clog2(BUFFERS);
  localparam int ENG_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;

  // Event kinds
  typedef enum int {
    EV_GATE,
    EV_SYNC,
    EV_NOSYNC,
    EV_TRUNC,
    EV_LINE_END,
    EV_PARAM,
    EV_DONE,
    EV_ABORT_DONE,
    EV_GLOBAL,
    EV_COMMIT_DONE,
    EV_RELEASE,
    EV_RJOB,
    EV_RESET
  } ev_kind_e;

  typedef struct {
    longint at;
    ev_kind_e kind;
    int a;
    int b;
    int c;
    int d;
    int f;
  } ev_t;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // Stimulus
  logic i_gate_start;
  logic [SET_W-1:0] i_gate_set;
  logic [TAG_W-1:0] i_gate_tag;
  logic i_sync, i_nosync, i_trunc, i_line_end, i_param_done;
  logic [REC_W-1:0] i_sync_record, i_nosync_record, i_trunc_record, i_line_end_record;
  logic [REC_W-1:0] i_param_done_record;
  logic [BUDGET_W-1:0] i_budget;
  logic [CREDIT_W-2:0] i_credit_cap;
  logic [SECTOR_TIME_W-1:0] i_sector_time, i_commit_time;
  logic [  COST_W-1:0] i_global_cost;
  logic [GLOBAL_W-1:0] i_global_limit;
  logic [ENGINES-1:0] i_abort_done, i_done, i_done_gen, i_global_start;
  logic [ENGINES-1:0][REC_W-1:0] i_done_record;
  status_e [ENGINES-1:0] i_done_status;
  logic [ENGINES-1:0][ITER_W-1:0] i_done_iterations;
  logic [ENGINES-1:0][CYCLES_W-1:0] i_done_cycles;
  logic i_commit_done, i_commit_crc_fail;
  logic i_recovery_release;
  logic [BUF_W-1:0] i_recovery_release_buffer;
  logic i_rjob_request;
  logic [BUF_W-1:0] i_rjob_buffer;

  // Responses
  logic o_gate_admit, o_gate_refuse;
  logic [REC_W-1:0] o_gate_record;
  logic o_line_valid, o_line_has_buffer;
  logic [REC_W-1:0] o_line_record;
  logic [BUF_W-1:0] o_line_buffer;
  logic o_param_valid;
  logic [REC_W-1:0] o_param_record;
  logic [BUF_W-1:0] o_param_buffer;
  logic [SET_W-1:0] o_param_set;
  logic [ENGINES-1:0] o_dispatch_valid, o_dispatch_gen, o_abort, o_global_ok;
  logic [REC_W-1:0] o_dispatch_record;
  logic [BUF_W-1:0] o_dispatch_buffer;
  logic o_commit_valid, o_commit_has_data, o_commit_decoded;
  logic [REC_W-1:0] o_commit_record;
  logic [BUF_W-1:0] o_commit_buffer;
  status_e o_commit_status;
  logic [TAG_W-1:0] o_commit_tag;
  logic [SET_W-1:0] o_commit_set;
  logic [ITER_W-1:0] o_commit_iterations;
  logic [GLOBAL_W-1:0] o_commit_globals;
  logic [CYCLES_W-1:0] o_commit_cycles;
  logic o_recovery_valid;
  logic [BUF_W-1:0] o_recovery_buffer;
  logic [TAG_W-1:0] o_recovery_tag;
  status_e o_recovery_status;
  owner_e [BUFFERS-1:0] o_owner;
  logic [BUFFERS-1:0][REC_W-1:0] o_owner_record;
  logic [BUFFERS-1:0][ENG_W-1:0] o_owner_engine;
  logic o_forced, o_busy;
  logic o_dispatch_recovery;
  logic [ENGINES-1:0] o_rjob_done;
  logic [ENGINES-1:0][BUF_W-1:0] o_rjob_buffer;
  status_e [ENGINES-1:0] o_rjob_status;
  logic [ENGINES-1:0][ITER_W-1:0] o_rjob_iterations;
  logic [ENGINES-1:0][GLOBAL_W-1:0] o_rjob_globals;
  logic [ENGINES-1:0][CYCLES_W-1:0] o_rjob_cycles;
  logic signed [CREDIT_W-1:0] o_credit;

  mk_sched #(
      .SLOTS         (SLOTS),
      .RECOVERY_SLOTS(RECOVERY_SLOTS),
      .ENGINES       (ENGINES)
  ) u_dut (
      .i_clk                    (clk),
      .i_rst_n                  (rst_n),
      .i_gate_start             (i_gate_start),
      .i_gate_set               (i_gate_set),
      .i_gate_tag               (i_gate_tag),
      .o_gate_admit             (o_gate_admit),
      .o_gate_refuse            (o_gate_refuse),
      .o_gate_record            (o_gate_record),
      .i_sync                   (i_sync),
      .i_sync_record            (i_sync_record),
      .i_nosync                 (i_nosync),
      .i_nosync_record          (i_nosync_record),
      .i_trunc                  (i_trunc),
      .i_trunc_record           (i_trunc_record),
      .i_line_end               (i_line_end),
      .i_line_end_record        (i_line_end_record),
      .i_budget                 (i_budget),
      .i_credit_cap             (i_credit_cap),
      .i_sector_time            (i_sector_time),
      .i_commit_time            (i_commit_time),
      .i_global_cost            (i_global_cost),
      .i_global_limit           (i_global_limit),
      .o_line_valid             (o_line_valid),
      .o_line_record            (o_line_record),
      .o_line_has_buffer        (o_line_has_buffer),
      .o_line_buffer            (o_line_buffer),
      .o_param_valid            (o_param_valid),
      .o_param_record           (o_param_record),
      .o_param_buffer           (o_param_buffer),
      .o_param_set              (o_param_set),
      .i_param_done             (i_param_done),
      .i_param_done_record      (i_param_done_record),
      .o_dispatch_valid         (o_dispatch_valid),
      .o_dispatch_record        (o_dispatch_record),
      .o_dispatch_buffer        (o_dispatch_buffer),
      .o_dispatch_gen           (o_dispatch_gen),
      .o_abort                  (o_abort),
      .i_abort_done             (i_abort_done),
      .i_done                   (i_done),
      .i_done_record            (i_done_record),
      .i_done_gen               (i_done_gen),
      .i_done_status            (i_done_status),
      .i_done_iterations        (i_done_iterations),
      .i_done_cycles            (i_done_cycles),
      .i_global_start           (i_global_start),
      .o_global_ok              (o_global_ok),
      .o_commit_valid           (o_commit_valid),
      .o_commit_record          (o_commit_record),
      .o_commit_buffer          (o_commit_buffer),
      .o_commit_status          (o_commit_status),
      .o_commit_has_data        (o_commit_has_data),
      .o_commit_decoded         (o_commit_decoded),
      .o_commit_tag             (o_commit_tag),
      .o_commit_set             (o_commit_set),
      .o_commit_iterations      (o_commit_iterations),
      .o_commit_globals         (o_commit_globals),
      .o_commit_cycles          (o_commit_cycles),
      .i_commit_done            (i_commit_done),
      .i_commit_crc_fail        (i_commit_crc_fail),
      .o_recovery_valid         (o_recovery_valid),
      .o_recovery_buffer        (o_recovery_buffer),
      .o_recovery_tag           (o_recovery_tag),
      .o_recovery_status        (o_recovery_status),
      .i_recovery_release       (i_recovery_release),
      .i_recovery_release_buffer(i_recovery_release_buffer),
      .o_owner                  (o_owner),
      .o_owner_record           (o_owner_record),
      .o_owner_engine           (o_owner_engine),
      .o_forced                 (o_forced),
      .o_busy                   (o_busy),
      .o_credit                 (o_credit),
      .o_dispatch_recovery      (o_dispatch_recovery),
      .i_rjob_request           (i_rjob_request),
      .i_rjob_buffer            (i_rjob_buffer),
      .o_rjob_done              (o_rjob_done),
      .o_rjob_buffer            (o_rjob_buffer),
      .o_rjob_status            (o_rjob_status),
      .o_rjob_iterations        (o_rjob_iterations),
      .o_rjob_globals           (o_rjob_globals),
      .o_rjob_cycles            (o_rjob_cycles)
  );

  sched_model #(
      .SLOTS(SLOTS),
      .RECOVERY_SLOTS(RECOVERY_SLOTS),
      .ENGINES(ENGINES)
  ) model;
  stim_t st;
  ev_t events[$];
  longint cycle;
  longint watchdog;
  longint rng;
  int reset_left;
  int next_tag;

  // Environment settings
  bit auto_gates, auto_framing, auto_param, auto_engine, auto_commit, auto_recovery;
  int rjob_pct;
  int recovery_seen[$];
  int release_retries;
  int gate_gap_min, gate_gap_max;
  int line_min, line_max;
  int engine_min, engine_max;
  int abort_min, abort_max;
  int commit_min, commit_max;
  int nosync_pct, trunc_pct, restart_pct, crc_pct;
  int param_stall_pct, align_pct;
  longint next_gate_at;
  longint last_global[ENGINES];
  longint last_dispatch[ENGINES];
  bit start_next[ENGINES];
  bit [ENGINES-1:0] grant_seen[longint];
  longint trace_from = -1;
  int zone_sector_time, zone_commit_time, zone_budget, zone_cap, zone_cost, zone_limit;

  // Scoreboard of tags in gate order
  int gate_tags[$];
  int admitted [$];
  int committed[$];

  // Draw from a 64-bit LCG
  function automatic int unsigned draw();
    rng = rng * 64'd6364136223846793005 + 64'd1442695040888963407;
    return int'(rng >>> 33);
  endfunction

  function automatic int pick(int low, int high);
    if (high <= low) return low;
    return low + int'(draw() % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return pick(0, 99) < percent;
  endfunction

  task automatic push(longint at, ev_kind_e kind, int a = 0, int b = 0, int c = 0, int d = 0,
                      int f = 0);
    ev_t ev;
    ev.at = at;
    ev.kind = kind;
    ev.a = a;
    ev.b = b;
    ev.c = c;
    ev.d = d;
    ev.f = f;
    events.push_back(ev);
  endtask

  // Compare every registered output with the model
  task automatic expect_eq(string name, longint seen, longint want);
    if (seen != want) begin
      $display("MISMATCH cycle %0d %s: expected %0d, seen %0d", cycle, name, want, seen);
      $fatal(1, "scheduler output differs from the model");
    end
  endtask

  task automatic check_outputs();
    expect_t x;
    x = model.exp;
    expect_eq("gate_admit", o_gate_admit, x.gate_admit);
    expect_eq("gate_refuse", o_gate_refuse, x.gate_refuse);
    if (x.gate_admit) expect_eq("gate_record", o_gate_record, x.gate_record);
    expect_eq("line_valid", o_line_valid, x.line_valid);
    if (x.line_valid) begin
      expect_eq("line_record", o_line_record, x.line_record);
      expect_eq("line_has_buffer", o_line_has_buffer, x.line_has_buffer);
      if (x.line_has_buffer) expect_eq("line_buffer", o_line_buffer, x.line_buffer);
    end
    expect_eq("param_valid", o_param_valid, x.param_valid);
    if (x.param_valid) begin
      expect_eq("param_record", o_param_record, x.param_record);
      expect_eq("param_buffer", o_param_buffer, x.param_buffer);
      expect_eq("param_set", o_param_set, x.param_set);
    end
    for (int e = 0; e < ENGINES; e++) begin
      expect_eq($sformatf("dispatch_valid[%0d]", e), o_dispatch_valid[e], x.dispatch_valid[e]);
      if (x.dispatch_valid[e]) begin
        expect_eq("dispatch_record", o_dispatch_record, x.dispatch_record);
        expect_eq("dispatch_buffer", o_dispatch_buffer, x.dispatch_buffer);
        expect_eq("dispatch_gen", o_dispatch_gen[e], x.dispatch_gen[e]);
        expect_eq("dispatch_recovery", o_dispatch_recovery, x.dispatch_recovery);
      end
      expect_eq($sformatf("abort[%0d]", e), o_abort[e], x.abort[e]);
      expect_eq($sformatf("global_ok[%0d]", e), o_global_ok[e], x.global_ok[e]);
      expect_eq($sformatf("rjob_done[%0d]", e), o_rjob_done[e], x.rjob_done[e]);
      if (x.rjob_done[e]) begin
        expect_eq("rjob_buffer", o_rjob_buffer[e], x.rjob_buffer[e]);
        expect_eq("rjob_status", o_rjob_status[e], x.rjob_status[e]);
        expect_eq("rjob_iterations", o_rjob_iterations[e], x.rjob_iterations[e]);
        expect_eq("rjob_globals", o_rjob_globals[e], x.rjob_globals[e]);
        expect_eq("rjob_cycles", o_rjob_cycles[e], x.rjob_cycles[e]);
      end
    end
    expect_eq("commit_valid", o_commit_valid, x.commit_valid);
    if (x.commit_valid) begin
      expect_eq("commit_record", o_commit_record, x.commit_record);
      expect_eq("commit_status", o_commit_status, x.commit_status);
      expect_eq("commit_has_data", o_commit_has_data, x.commit_has_data);
      if (x.commit_has_data) begin
        expect_eq("commit_buffer", o_commit_buffer, x.commit_buffer);
        expect_eq("commit_decoded", o_commit_decoded, x.commit_decoded);
      end
      expect_eq("commit_tag", o_commit_tag, x.commit_tag);
      expect_eq("commit_set", o_commit_set, x.commit_set);
      expect_eq("commit_iterations", o_commit_iterations, x.commit_iterations);
      expect_eq("commit_globals", o_commit_globals, x.commit_globals);
      expect_eq("commit_cycles", o_commit_cycles, x.commit_cycles);
    end
    expect_eq("recovery_valid", o_recovery_valid, x.recovery_valid);
    if (x.recovery_valid) begin
      expect_eq("recovery_buffer", o_recovery_buffer, x.recovery_buffer);
      expect_eq("recovery_tag", o_recovery_tag, x.recovery_tag);
      expect_eq("recovery_status", o_recovery_status, x.recovery_status);
    end
    for (int b = 0; b < BUFFERS; b++) begin
      expect_eq($sformatf("owner[%0d]", b), o_owner[b], x.owner[b]);
      if (!(x.owner[b] inside {OWN_FREE, OWN_RECOVERY, OWN_RJOB}))
        expect_eq($sformatf("owner_record[%0d]", b), o_owner_record[b], x.owner_record[b]);
      if (x.owner[b] inside {OWN_ENGINE, OWN_RJOB})
        expect_eq($sformatf("owner_engine[%0d]", b), o_owner_engine[b], x.owner_engine[b]);
    end
    expect_eq("forced", o_forced, x.forced);
    expect_eq("busy", o_busy, x.busy);
    expect_eq("credit", o_credit, x.credit);
  endtask

  // Time of the earliest pending event of a kind within a window, else the window end
  function automatic longint pending_at(ev_kind_e kind, longint earliest, longint latest,
                                        int skip_engine);
    longint best = latest;
    foreach (events[k]) begin
      if (events[k].kind == kind && events[k].at >= earliest && events[k].at < best
          && !(kind == EV_DONE && events[k].a == skip_engine))
        best = events[k].at;
    end
    return best;
  endfunction

  // Respond to the scheduler as framing, engines, commit and recovery would
  task automatic react();
    if (o_gate_admit) admitted.push_back(gate_tags[0]);
    if (o_gate_admit || o_gate_refuse) void'(gate_tags.pop_front());
    if (o_commit_valid) begin
      committed.push_back(int'(o_commit_tag));
      if (committed.size() > admitted.size() || committed[$] != admitted[committed.size()-1]) begin
        $display("MISMATCH cycle %0d commit %0d has tag %0h", cycle, committed.size() - 1,
                 committed[$]);
        $fatal(1, "commit out of gate order");
      end
    end

    if (auto_framing && o_gate_admit) begin
      int r = int'(o_gate_record);
      if (chance(nosync_pct)) begin
        push(cycle + pick(3, 60), EV_NOSYNC, r);
      end else begin
        longint sync_at = cycle + pick(3, 30);
        int run_cycles = pick(line_min, line_max);
        push(sync_at, EV_SYNC, r);
        if (chance(restart_pct)) push(sync_at + pick(1, 4), EV_SYNC, r);
        if (chance(trunc_pct)) push(sync_at + pick(1, run_cycles - 1), EV_TRUNC, r);
        push(sync_at + run_cycles, EV_LINE_END, r);
      end
    end

    // Let the parameter writer stall now and then
    if (auto_param && o_param_valid)
      push(cycle + (chance(param_stall_pct) ? pick(7, 300) : pick(0, 6)), EV_PARAM,
           int'(o_param_record));

    grant_seen[cycle] = o_global_ok;
    if (grant_seen.exists(cycle - 64)) grant_seen.delete(cycle - 64);
    if ((o_dispatch_valid & (o_dispatch_valid - 1'b1)) != '0)
      $fatal(1, "two dispatches in one cycle");
    for (int e = 0; e < ENGINES; e++) begin
      if (o_dispatch_valid[e]) last_dispatch[e] = cycle;
      if (auto_engine && o_dispatch_valid[e]) begin
        longint done_at = cycle + pick(engine_min, engine_max);
        int globals = pick(0, 2);

        // Sometimes finish together with another engine's pending completion
        if (chance(align_pct)) done_at = pending_at(EV_DONE, cycle + engine_min, done_at, e);
        for (int g = 0; g < globals; g++) push(cycle + pick(1, engine_min), EV_GLOBAL, e);
        push(done_at, EV_DONE, e, int'(o_dispatch_record), int'(o_dispatch_gen[e]), chance(80
             ) ? int'(ST_OK) : int'(ST_ITER), pick(1, 40));
      end
      if (o_abort[e]) begin
        start_next[e] = 1'b0;
        foreach (events[k]) begin
          if (events[k].kind inside {EV_DONE, EV_GLOBAL} && events[k].a == e) events[k].at = -1;
        end
        if (auto_engine) push(cycle + pick(abort_min, abort_max), EV_ABORT_DONE, e);
      end
    end

    // Sometimes finish a commit in the cycle of a pending sync mark
    if (auto_commit && o_commit_valid) begin
      longint done_at = cycle + pick(commit_min, commit_max);
      if (chance(align_pct)) begin
        longint sync_at = pending_at(EV_SYNC, cycle + 1, done_at + 200, -1);
        if (sync_at < done_at + 200) done_at = sync_at;
      end
      push(done_at, EV_COMMIT_DONE, (o_commit_has_data && chance(crc_pct)) ? 1 : 0);
    end

    if (o_recovery_valid) recovery_seen.push_back(int'(o_recovery_buffer));

    // Release a buffer again once its job has finished
    for (int e = 0; e < ENGINES; e++) begin
      if (auto_recovery && o_rjob_done[e])
        push(cycle + pick(1, 50), EV_RELEASE, int'(o_rjob_buffer[e]));
    end

    // Recovery re-decodes some buffers, and releases each one later
    if (auto_recovery && o_recovery_valid) begin
      if (chance(rjob_pct)) push(cycle + pick(1, 100), EV_RJOB, int'(o_recovery_buffer));
      push(cycle + pick(20, 400), EV_RELEASE, int'(o_recovery_buffer));
    end

    if (auto_gates && cycle >= next_gate_at) begin
      push(cycle, EV_GATE, next_tag, pick(0, SETS - 1));
      next_tag = (next_tag + 1) % 65536;
      next_gate_at = cycle + pick(gate_gap_min, gate_gap_max);
    end
  endtask

  // Apply due events, at most one per port and cycle
  task automatic drive();
    ev_t keep[$];
    bit used[ev_kind_e];
    bit engine_used[int];

    i_gate_start = 1'b0;
    i_sync = 1'b0;
    i_nosync = 1'b0;
    i_trunc = 1'b0;
    i_line_end = 1'b0;
    i_param_done = 1'b0;
    i_abort_done = '0;
    i_done = '0;
    i_global_start = '0;
    i_commit_done = 1'b0;
    i_commit_crc_fail = 1'b0;
    i_recovery_release = 1'b0;
    i_rjob_request = 1'b0;

    // Zone fields change only on the falling edge
    i_sector_time = SECTOR_TIME_W'(zone_sector_time);
    i_commit_time = SECTOR_TIME_W'(zone_commit_time);
    i_budget = BUDGET_W'(zone_budget);
    i_credit_cap = (CREDIT_W - 1)'(zone_cap);
    i_global_cost = COST_W'(zone_cost);
    i_global_limit = GLOBAL_W'(zone_limit);

    // Idle fields carry noise, so the scheduler must ignore them
    i_gate_tag = TAG_W'(draw());
    i_gate_set = SET_W'(draw());
    i_sync_record = REC_W'(draw());
    i_nosync_record = REC_W'(draw());
    i_trunc_record = REC_W'(draw());
    i_line_end_record = REC_W'(draw());
    i_param_done_record = REC_W'(draw());
    i_recovery_release_buffer = BUF_W'(draw());
    i_rjob_buffer = BUF_W'(draw());
    for (int e = 0; e < ENGINES; e++) begin
      i_done_record[e] = REC_W'(draw());
      i_done_gen[e] = draw() % 2 == 1;
      i_done_status[e] = status_e'(draw() % 7);
      i_done_iterations[e] = ITER_W'(draw());
      i_done_cycles[e] = CYCLES_W'(draw());
    end

    if (reset_left > 0) reset_left--;

    // Raise the start pulses decided in the previous cycle
    for (int e = 0; e < ENGINES; e++) begin
      i_global_start[e] = start_next[e];
      start_next[e] = 1'b0;
    end

    foreach (events[k]) begin
      ev_t ev = events[k];
      if (ev.at < 0) continue;
      if (ev.at > cycle) begin
        keep.push_back(ev);
        continue;
      end
      if (ev.kind inside {EV_DONE, EV_ABORT_DONE, EV_GLOBAL}) begin
        if (engine_used.exists(ev.a * 16 + int'(ev.kind))) begin
          keep.push_back(ev);
          continue;
        end
        engine_used[ev.a*16+int'(ev.kind)] = 1'b1;
      end else if (used.exists(ev.kind)) begin
        keep.push_back(ev);
        continue;
      end
      used[ev.kind] = 1'b1;
      case (ev.kind)
        EV_GATE: begin
          i_gate_start = 1'b1;
          i_gate_tag   = TAG_W'(ev.a);
          i_gate_set   = SET_W'(ev.b);
          gate_tags.push_back(ev.a);
        end
        EV_SYNC: begin
          i_sync = 1'b1;
          i_sync_record = REC_W'(ev.a);
        end
        EV_NOSYNC: begin
          i_nosync = 1'b1;
          i_nosync_record = REC_W'(ev.a);
        end
        EV_TRUNC: begin
          i_trunc = 1'b1;
          i_trunc_record = REC_W'(ev.a);
        end
        EV_LINE_END: begin
          i_line_end = 1'b1;
          i_line_end_record = REC_W'(ev.a);
        end
        EV_PARAM: begin
          i_param_done = 1'b1;
          i_param_done_record = REC_W'(ev.a);
        end
        EV_DONE: begin
          i_done[ev.a] = 1'b1;
          i_done_record[ev.a] = REC_W'(ev.b);
          i_done_gen[ev.a] = ev.c[0];
          i_done_status[ev.a] = status_e'(ev.d);
          i_done_iterations[ev.a] = ITER_W'(ev.f);
          i_done_cycles[ev.a] = CYCLES_W'(cycle);
        end
        EV_ABORT_DONE: i_abort_done[ev.a] = 1'b1;
        // Decide on the grant, at least three cycles apart, and start in the next cycle
        EV_GLOBAL: begin
          if (o_global_ok[ev.a] && cycle - last_global[ev.a] >= 3) begin
            last_global[ev.a] = cycle;
            start_next[ev.a]  = 1'b1;
          end
        end
        EV_COMMIT_DONE: begin
          i_commit_done = 1'b1;
          i_commit_crc_fail = ev.a[0];
        end
        // A release meets a running job, which ignores it, so try again later
        EV_RELEASE: begin
          i_recovery_release = 1'b1;
          i_recovery_release_buffer = BUF_W'(ev.a);
          if (model.owner[ev.a] == OWN_RJOB) release_retries++;
          if (model.owner[ev.a] == OWN_RJOB)
            keep.push_back('{cycle + pick(50, 300), EV_RELEASE, ev.a, 0, 0, 0, 0});
        end
        EV_RJOB: begin
          i_rjob_request = 1'b1;
          i_rjob_buffer  = BUF_W'(ev.a);
        end
        EV_RESET: reset_left = ev.a;
        default: ;
      endcase
    end
    events = keep;
    rst_n  = reset_left == 0;

    // Reset drops every pending event, as the units around the scheduler are reset too
    if (!rst_n) begin
      events.delete();
      gate_tags.delete();
      admitted.delete();
      committed.delete();
      i_gate_start = 1'b0;
    end

    st.rst_n = rst_n;
    st.gate_start = i_gate_start;
    st.gate_set = int'(i_gate_set);
    st.gate_tag = int'(i_gate_tag);
    st.sync = i_sync;
    st.sync_record = int'(i_sync_record);
    st.nosync = i_nosync;
    st.nosync_record = int'(i_nosync_record);
    st.trunc = i_trunc;
    st.trunc_record = int'(i_trunc_record);
    st.line_end = i_line_end;
    st.line_end_record = int'(i_line_end_record);
    st.budget = longint'(i_budget);
    st.credit_cap = longint'(i_credit_cap);
    st.sector_time = longint'(i_sector_time);
    st.commit_time = longint'(i_commit_time);
    st.global_cost = longint'(i_global_cost);
    st.global_limit = int'(i_global_limit);
    st.param_done = i_param_done;
    st.param_done_record = int'(i_param_done_record);
    for (int e = 0; e < ENGINES; e++) begin
      st.abort_done[e] = i_abort_done[e];
      st.done[e] = i_done[e];
      st.done_record[e] = int'(i_done_record[e]);
      st.done_gen[e] = i_done_gen[e];
      st.done_status[e] = int'(i_done_status[e]);
      st.done_iterations[e] = int'(i_done_iterations[e]);
      st.done_cycles[e] = int'(i_done_cycles[e]);
      st.global_start[e] = i_global_start[e];
    end
    st.commit_done = i_commit_done;
    st.commit_crc_fail = i_commit_crc_fail;
    st.release_valid = i_recovery_release;
    st.release_buffer = int'(i_recovery_release_buffer);
    st.rjob_request = i_rjob_request;
    st.rjob_buffer = int'(i_rjob_buffer);
  endtask

  // Check, respond and drive once per cycle, ahead of the rising edge
  always @(negedge clk) begin
    cycle++;
    if (cycle > watchdog) $fatal(1, "watchdog expired at cycle %0d", cycle);
    if (trace_from >= 0 && cycle >= trace_from && cycle < trace_from + 40)
      $display(
          "trace %0d: credit %0d model %0d cap %0d budget %0d sync %b busy %b",
          cycle,
          o_credit,
          model.exp.credit,
          model.cap,
          i_budget,
          i_sync,
          u_dut.engine_busy
      );
    check_outputs();
    react();
    drive();
    model.step(st);
    if (cycle % 50000 == 0)
      $display(
          "cycle %0d: %0d admitted, %0d committed, %0d forced, %0d refused",
          cycle,
          model.hits.admits,
          model.hits.commits,
          model.hits.force_ends,
          model.hits.refusals
      );
  end

  // Sequences wait on the rising edge, after the cycle was driven
  task automatic tick();
    @(posedge clk);
  endtask

  task automatic ticks(int n);
    repeat (n) tick();
  endtask

  task automatic settle(int limit);
    int n = 0;
    while ((events.size() != 0 || model.exp.busy || model.count != 0) && n < limit) begin
      tick();
      n++;
    end
    if (n >= limit) $fatal(1, "traffic did not drain within %0d cycles", limit);
  endtask

  // Zone fields of a deadline profile
  task automatic set_zone(int sector_time, int commit_time, int budget, int cap, int cost,
                          int limit);
    zone_sector_time = sector_time;
    zone_commit_time = commit_time;
    zone_budget = budget;
    zone_cap = cap;
    zone_cost = cost;
    zone_limit = limit;
  endtask

  task automatic defaults();
    auto_gates = 0;
    auto_framing = 1;
    auto_param = 1;
    auto_engine = 1;
    auto_commit = 1;
    auto_recovery = 1;
    rjob_pct = 0;
    gate_gap_min = 64;
    gate_gap_max = 400;
    line_min = 100;
    line_max = 500;
    engine_min = 100;
    engine_max = 1000;
    abort_min = 0;
    abort_max = 12;
    commit_min = 1;
    commit_max = 100;
    nosync_pct = 8;
    trunc_pct = 8;
    restart_pct = 8;
    crc_pct = 5;
    param_stall_pct = 0;
    align_pct = 0;
    set_zone(150, 100, 300, 0, 200, 3);
  endtask

  task automatic do_reset(int run_cycles);
    push(cycle + 1, EV_RESET, run_cycles);
    ticks(run_cycles + 1);
  endtask

  task automatic check_drained(string name);
    if (admitted.size() != committed.size()) begin
      $display("%s: %0d admitted, %0d committed", name, admitted.size(), committed.size());
      $fatal(1, "an admitted gate was not committed");
    end
    $display("%s: %0d gates committed in order", name, committed.size());
  endtask

  task automatic require(string name, int count);
    if (count == 0) $fatal(1, "directed case did not reach %s", name);
    $display("  reached %s (%0d)", name, count);
  endtask

  // Wait until the model shows a condition, with a bound
  task automatic wait_records(int state, int want, int limit);
    int n = 0;
    forever begin
      int have = 0;
      foreach (model.rec[i]) if (int'(model.rec[i].state) == state) have++;
      if (have >= want) break;
      if (n++ >= limit) $fatal(1, "timed out waiting for %0d records in state %0d", want, state);
      tick();
    end
  endtask

  function automatic int oldest_in(int state);
    for (int k = 0; k < model.count; k++) begin
      int i = (model.head + k) % RECORDS;
      if (int'(model.rec[i].state) == state) return i;
    end
    return -1;
  endfunction

  // Gate in the first cycle after reset
  task automatic case_gate_after_reset();
    $display("directed: gate in the first cycle after reset");
    defaults();
    push(cycle + 1, EV_RESET, 4);
    ticks(4);
    push(cycle + 1, EV_GATE, 16'h0a01, 3);
    ticks(2);
    if (model.hits.admits == 0 || admitted.size() != 1) $fatal(1, "gate after reset not admitted");
    settle(5000);
    check_drained("gate after reset");
  endtask

  // Ring full: refusal, count and tag
  task automatic case_ring_full();
    int prior;
    $display("directed: record ring full");
    defaults();
    auto_commit = 0;
    nosync_pct = 100;
    prior = model.hits.refusals;
    for (int g = 0; g < RECORDS + 3; g++) begin
      push(cycle + 1, EV_GATE, 16'h0b00 + g, g % SETS);
      ticks(64);
    end
    require("ring refusals", model.hits.refusals - prior);
    if (model.hits.refusals - prior != 3) $fatal(1, "%0d refusals", model.hits.refusals - prior);
    auto_commit = 1;
    push(cycle + 1, EV_COMMIT_DONE, 0);
    settle(20000);
    check_drained("ring full");
  endtask

  // Fill every slot, then a sync mark force-ends the oldest decoding sector
  // while its engine reports done in the same cycle
  task automatic case_force_end_tie();
    int victim, engine, before_tie, before_after;
    $display("directed: sync mark with every slot busy, completion in the same cycle");
    defaults();
    auto_commit = 0;
    auto_engine = 0;
    nosync_pct = 0;
    trunc_pct = 0;
    restart_pct = 0;
    line_min = 100;
    line_max = 100;
    set_zone(4000, 0, 300, 0, 200, 3);
    for (int g = 0; g < SLOTS; g++) begin
      push(cycle + 1, EV_GATE, 16'h0c00 + g, 1);
      ticks(64);
    end
    wait_records(int'(M_LINE), 0, 0);
    ticks(200);

    // Every slot is held, engines run the two oldest
    victim = oldest_in(int'(M_DECODE));
    if (victim < 0) $fatal(1, "no decoding record to end");
    engine = model.rec[victim].engine;
    before_tie = model.hits.force_with_done;
    auto_framing = 0;
    push(cycle + 1, EV_GATE, 16'h0cff, 2);
    ticks(10);

    // Sync mark and completion meet in one cycle
    push(cycle + 1, EV_SYNC, (model.tail - 1 + RECORDS) % RECORDS);
    push(cycle + 1, EV_DONE, engine, victim, int'(model.eng_gen[engine]), int'(ST_OK), 5);
    ticks(1);
    require("force-end beating a completion", model.hits.force_with_done - before_tie);
    if (model.rec[victim].status != ST_FORCED) $fatal(1, "victim not force-ended");

    // Abort-done frees the engine, which takes the next ready record at once
    before_after = model.hits.dispatch_after_abort;
    push(cycle + 3, EV_ABORT_DONE, engine);
    ticks(6);
    require("dispatch right after abort-done", model.hits.dispatch_after_abort - before_after);
    push(cycle + 1, EV_LINE_END, (model.tail - 1 + RECORDS) % RECORDS);
    auto_engine = 1;
    auto_commit = 1;
    engine_min  = 10;
    engine_max  = 50;
    foreach (model.eng_state[e]) begin
      if (model.eng_state[e] == ENG_BUSY)
        push(cycle + 2, EV_DONE, e, model.eng_record[e], int'(model.eng_gen[e]), int'(ST_OK), 3);
    end
    push(cycle + 2, EV_COMMIT_DONE, 0);
    auto_framing = 1;
    settle(40000);
    check_drained("force-end tie");
  endtask

  // Deadlines of a decoding and of a waiting sector
  task automatic case_deadlines();
    int before_decode, before_ready, before_tie;
    $display("directed: deadline expiry while decoding and while waiting");
    defaults();
    auto_engine = 1;
    engine_min = 5000;
    engine_max = 5000;
    abort_min = 400;
    abort_max = 400;
    nosync_pct = 0;
    trunc_pct = 0;
    restart_pct = 0;
    line_min = 60;
    line_max = 60;
    set_zone(40, 0, 300, 0, 200, 3);
    before_decode = model.hits.deadline_decode;
    before_ready  = model.hits.deadline_ready;
    for (int g = 0; g < ENGINES + 1; g++) begin
      push(cycle + 1, EV_GATE, 16'h0d00 + g, 4);
      ticks(64);
    end
    settle(20000);
    require("deadline while decoding", model.hits.deadline_decode - before_decode);
    require("deadline while waiting", model.hits.deadline_ready - before_ready);
    check_drained("deadlines");

    // Completion in the cycle the deadline takes effect wins
    $display("directed: completion and deadline in the same cycle");
    auto_engine = 0;
    before_tie  = model.hits.deadline_with_done;
    push(cycle + 1, EV_GATE, 16'h0d10, 4);
    wait_records(int'(M_DECODE), 1, 2000);
    begin
      int r = oldest_in(int'(M_DECODE));
      int e = model.rec[r].engine;
      int n = 0;
      while (!model.expired[model.eng_buffer[e]]) begin
        if (n++ > 5000) $fatal(1, "deadline never expired");
        tick();
      end
      push(cycle + 1, EV_DONE, e, r, int'(model.eng_gen[e]), int'(ST_OK), 7);
      ticks(1);
      if (model.rec[r].status != ST_OK) $fatal(1, "completion lost to the deadline");
    end
    require("completion on the deadline cycle", model.hits.deadline_with_done - before_tie);
    auto_engine = 1;
    settle(20000);
    check_drained("deadline tie");
  endtask

  // A completion with the wrong generation is dropped
  task automatic case_stale_done();
    int prior;
    $display("directed: completion with a stale generation");
    defaults();
    auto_engine = 0;
    nosync_pct = 0;
    trunc_pct = 0;
    restart_pct = 0;
    prior = model.hits.stale_done;
    push(cycle + 1, EV_GATE, 16'h0e00, 5);
    wait_records(int'(M_DECODE), 1, 2000);
    begin
      int r = oldest_in(int'(M_DECODE));
      int e = model.rec[r].engine;
      push(cycle + 1, EV_DONE, e, r, int'(!model.eng_gen[e]), int'(ST_OK), 9);
      ticks(2);
      if (model.rec[r].state != M_DECODE) $fatal(1, "stale completion applied");
      push(cycle + 1, EV_DONE, e, r, int'(model.eng_gen[e]), int'(ST_ITER), 9);
      ticks(2);
    end
    require("stale completion dropped", model.hits.stale_done - prior);
    auto_engine = 1;
    settle(5000);
    check_drained("stale completion");
  endtask

  // Two engines finish out of order and commit stays in gate order
  task automatic case_two_engines();
    int younger, older, prior_pair;
    longint both_done_at;
    $display("directed: two engines, completions out of order");
    defaults();
    auto_engine = 0;
    nosync_pct = 0;
    trunc_pct = 0;
    restart_pct = 0;
    line_min = 60;
    line_max = 60;
    set_zone(4000, 0, 300, 0, 200, 3);
    if (ENGINES < 2) $fatal(1, "case needs two engines");
    for (int g = 0; g < 5; g++) begin
      push(cycle + 1, EV_GATE, 16'h0f00 + g, 6);
      ticks(64);
    end
    wait_records(int'(M_READY), 3, 2000);
    if (model.eng_state[0] != ENG_BUSY || model.eng_state[1] != ENG_BUSY)
      $fatal(1, "both engines should run");

    // The younger record finishes first and waits for the older one
    older   = model.eng_record[0];
    younger = model.eng_record[1];
    if (model.ring_age(younger) < model.ring_age(older)) begin
      int t = older;
      older   = younger;
      younger = t;
    end
    push(cycle + 1, EV_DONE, model.rec[younger].engine, younger,
         int'(model.eng_gen[model.rec[younger].engine]), int'(ST_OK), 4);
    ticks(3);
    if (model.rec[younger].state != M_DECIDED || model.rec[older].state != M_DECODE)
      $fatal(1, "younger completion not applied ahead of the older decode");
    if (committed.size() != admitted.size() - 5) $fatal(1, "a record committed ahead of its turn");
    if (model.eng_state[0] != ENG_BUSY || model.eng_state[1] != ENG_BUSY)
      $fatal(1, "freed engine did not take the next ready record");
    $display("  younger record %0d decided while record %0d decodes", younger, older);

    // Both engines finish in one cycle, then take one dispatch per cycle
    prior_pair = model.hits.done_pair;
    for (int e = 0; e < 2; e++) begin
      push(cycle + 1, EV_DONE, e, model.eng_record[e], int'(model.eng_gen[e]), int'(ST_OK), 6);
    end
    ticks(1);
    require("completions of two engines in one cycle", model.hits.done_pair - prior_pair);
    both_done_at = cycle;
    ticks(4);
    if (last_dispatch[0] <= both_done_at || last_dispatch[1] != last_dispatch[0] + 1)
      $fatal(1, "dispatches of the two freed engines not in consecutive cycles");
    $display("  engines 0 and 1 dispatched in consecutive cycles");

    auto_engine = 1;
    engine_min  = 10;
    engine_max  = 60;
    foreach (model.eng_state[e]) begin
      if (model.eng_state[e] == ENG_BUSY)
        push(cycle + 2 + e, EV_DONE, e, model.eng_record[e], int'(model.eng_gen[e]), int'(ST_OK),
             3);
    end
    settle(20000);
    check_drained("two engines");
  endtask

  // A sync mark with every slot held takes a buffer freed in its own cycle
  task automatic case_sync_meets_free(bit crc_fail, bit by_trunc);
    int head_slot, trunc_record, new_record, forced_before, free_before, want_slot;
    bit to_recovery;
    string source = by_trunc ? "a truncated line end" : "commit done";
    string where = crc_fail ? ", CRC failed" : "";
    $display("directed: sync mark meets a buffer freed by %s%s", source, where);
    defaults();
    auto_commit = 0;
    nosync_pct = 0;
    trunc_pct = 0;
    restart_pct = 0;
    line_min = 60;
    line_max = 60;
    engine_min = 10;
    engine_max = 20;
    set_zone(4000, 0, 300, 0, 200, 3);

    // Fill every slot, the last one still in its line pass when truncating
    for (int g = 0; g < SLOTS; g++) begin
      if (by_trunc && g == SLOTS - 1) auto_framing = 0;
      push(cycle + 1, EV_GATE, 16'h1000 + g, 7);
      ticks(64);
    end
    if (by_trunc) begin
      trunc_record = (model.tail - 1 + RECORDS) % RECORDS;
      push(cycle + 1, EV_SYNC, trunc_record);
      ticks(3);
      push(cycle + 1, EV_TRUNC, trunc_record);
      ticks(3);
    end
    ticks(200);
    if (model.count != SLOTS) $fatal(1, "expected %0d open records", SLOTS);

    // Open one more record and wait for its sync mark
    auto_framing = 0;
    push(cycle + 1, EV_GATE, 16'h10ff, 8);
    ticks(4);
    new_record  = (model.tail - 1 + RECORDS) % RECORDS;
    head_slot   = model.rec[model.head].slot;
    to_recovery = crc_fail || model.rec[model.head].status != ST_OK;

    // Expect the lowest buffer that is free or freed in the sync cycle
    want_slot   = -1;
    for (int b = BUFFERS - 1; b >= 0; b--) begin
      if (model.owner[b] == OWN_FREE) want_slot = b;
      if (by_trunc && b == model.rec[trunc_record].slot) want_slot = b;
      if (!by_trunc && !to_recovery && b == head_slot) want_slot = b;
    end
    forced_before = model.hits.force_ends + model.hits.self_forced;
    free_before   = model.hits.sync_with_free;
    push(cycle + 1, EV_SYNC, new_record);
    if (by_trunc) push(cycle + 1, EV_LINE_END, trunc_record);
    else push(cycle + 1, EV_COMMIT_DONE, int'(crc_fail));
    ticks(1);
    require("sync mark with a buffer freed in its cycle", model.hits.sync_with_free - free_before);
    ticks(1);

    // Check against the rule itself as well as the model
    if (o_forced || model.hits.force_ends + model.hits.self_forced != forced_before)
      $fatal(1, "sector force-ended although a buffer was freed");
    if (!o_line_valid || !o_line_has_buffer || int'(o_line_buffer) != want_slot)
      $fatal(1, "new sector did not take buffer %0d", want_slot);
    $display("  record %0d took buffer %0d without a force-end", new_record,
             model.rec[new_record].slot);

    auto_framing = 1;
    auto_commit  = 1;
    push(cycle + 1, EV_LINE_END, new_record);
    if (by_trunc) push(cycle + 1, EV_COMMIT_DONE, 0);
    settle(40000);
    check_drained("sync meets free");
  endtask

  // Recovery jobs use idle engines and yield to a normal sector
  task automatic case_recovery_jobs();
    int job[2], before_preempt, before_requeue, before_done, before_retry;
    $display("directed: recovery jobs on idle engines, abort and requeue for a normal sector");
    defaults();
    auto_recovery = 0;
    nosync_pct = 0;
    trunc_pct = 0;
    restart_pct = 0;
    line_min = 60;
    line_max = 60;
    engine_min = 30;
    engine_max = 40;
    crc_pct = 100;
    set_zone(4000, 0, 300, 0, 200, 3);
    if (ENGINES < 2 || RECOVERY_SLOTS < 2) $fatal(1, "case needs two engines and two slots");

    // Two sectors fail their CRC and pass to recovery
    recovery_seen.delete();
    for (int g = 0; g < 2; g++) begin
      push(cycle + 1, EV_GATE, 16'h1100 + g, 9);
      ticks(64);
    end
    for (int n = 0; recovery_seen.size() < 2 || model.count != 0; n++) begin
      if (n > 5000) $fatal(1, "expected two recovery buffers");
      tick();
    end
    job[0] = recovery_seen[0];
    job[1] = recovery_seen[1];
    crc_pct = 0;

    // Both jobs start on idle engines, one dispatch per cycle
    auto_engine = 0;
    before_retry = model.hits.release_at_dispatch;
    push(cycle + 1, EV_RJOB, job[0]);
    push(cycle + 2, EV_RELEASE, job[0]);
    push(cycle + 3, EV_RJOB, job[1]);
    ticks(8);
    require("release in the cycle of the job's dispatch ignored",
            model.hits.release_at_dispatch - before_retry);
    if (model.owner[job[0]] != OWN_RJOB || model.owner[job[1]] != OWN_RJOB
        || !model.eng_recovery[0] || !model.eng_recovery[1])
      $fatal(1, "recovery jobs did not start on both engines");
    $display("  jobs on buffers %0d and %0d run on engines 0 and 1", job[0], job[1]);

    // A release of a running job is ignored
    before_retry = release_retries;
    push(cycle + 1, EV_RELEASE, job[1]);
    ticks(2);
    if (model.owner[job[1]] != OWN_RJOB) $fatal(1, "release took a running job's buffer");
    require("release of a running job ignored", release_retries - before_retry);

    // A normal sector becomes ready, so engine 0 drops its job and takes the sector
    before_preempt = model.hits.rjob_preempts;
    before_requeue = model.hits.rjob_requeues;
    before_done = model.hits.rjob_done;
    auto_engine = 1;
    engine_min = 200;
    engine_max = 300;
    abort_min = 2;
    abort_max = 5;
    push(cycle + 1, EV_GATE, 16'h11ff, 9);
    wait_records(int'(M_DECODE), 1, 3000);
    require("recovery job aborted for a normal sector", model.hits.rjob_preempts - before_preempt);
    if (model.eng_recovery[0] || !model.eng_recovery[1])
      $fatal(1, "the lowest engine's job should have yielded");
    $display("  engine 0 yielded its job to record %0d", oldest_in(int'(M_DECODE)));

    // The job runs again once no normal sector waits, and both finish
    settle_until_requeue(before_requeue, 3000);
    push(cycle + 1, EV_DONE, 1, 0, int'(model.eng_gen[1]), int'(ST_OK), 4);
    for (int n = 0; model.hits.rjob_done - before_done < 2; n++) begin
      if (n > 10000) $fatal(1, "both recovery jobs should finish");
      tick();
    end
    require("requeued recovery job", model.hits.rjob_requeues - before_requeue);
    $display("  both jobs finished, %0d results", model.hits.rjob_done - before_done);
    for (int j = 0; j < 2; j++) push(cycle + 1 + j, EV_RELEASE, job[j]);
    settle(2000);
    check_drained("recovery jobs");
  endtask

  task automatic settle_until_requeue(int prior, int limit);
    int n = 0;
    while (model.hits.rjob_requeues == prior) begin
      if (n++ >= limit) $fatal(1, "preempted job did not run again");
      tick();
    end
  endtask

  // A start decided on the grant is counted two cycles later and ends the grant at the limit
  task automatic case_global_handshake();
    int r, e, n;
    longint decided;
    $display("directed: global iteration grant, start and count");
    defaults();
    auto_engine = 0;
    nosync_pct  = 0;
    trunc_pct   = 0;
    restart_pct = 0;
    set_zone(4000, 0, 3000, 0, 200, 1);
    push(cycle + 1, EV_GATE, 16'h1200, 10);
    wait_records(int'(M_DECODE), 1, 2000);
    r = oldest_in(int'(M_DECODE));
    e = model.rec[r].engine;
    n = 0;
    while (!o_global_ok[e]) begin
      if (n++ > 200) $fatal(1, "no grant for a sector below its limit");
      tick();
    end
    push(cycle + 1, EV_GLOBAL, e);
    ticks(6);
    decided = last_global[e];
    if (!grant_seen[decided][e] || !grant_seen[decided+1][e] || !grant_seen[decided+2][e]
        || grant_seen[decided+3][e])
      $fatal(
          1,
          "grant around a start decided in cycle %0d: %b %b %b %b",
          decided,
          grant_seen[decided][e],
          grant_seen[decided+1][e],
          grant_seen[decided+2][e],
          grant_seen[decided+3][e]
      );
    $display("  grant high in D to D + 2 and low from D + 3 at the limit of one");
    push(cycle + 1, EV_DONE, e, r, int'(model.eng_gen[e]), int'(ST_OK), 3);
    ticks(4);
    if (model.rec[r].globals != 1) $fatal(1, "record did not take one global iteration");
    auto_engine = 1;
    settle(5000);
    check_drained("global handshake");
  endtask

  // Random traffic with stalls on the read stream
  task automatic random_run(int run_cycles, bit mid_reset);
    longint phase_end = 0;
    bit stalled = 0;
    defaults();
    auto_gates = 1;
    next_gate_at = cycle + 1;
    param_stall_pct = 10;
    align_pct = 25;
    rjob_pct = 40;
    for (int n = 0; n < run_cycles; n++) begin
      if (cycle >= phase_end) begin
        stalled = chance(20);
        phase_end = cycle + pick(1000, 8000);
        commit_min = stalled ? 500 : 1;
        commit_max = stalled ? 3000 : 150;
        gate_gap_max = chance(50) ? 120 : 600;
        // Favour small global limits, so that the limit also holds back iterations
        set_zone(pick(60, 220), pick(0, 150), pick(100, 600), chance(50) ? 0 : pick(1, 4000), pick(
                 50, 500), chance(50) ? pick(0, 2) : pick(0, 7));
      end
      if (mid_reset && n == run_cycles / 2) begin
        $display("cycle %0d: reset in mid-traffic", cycle);
        push(cycle + 1, EV_RESET, 3);
        ticks(3);
        push(cycle + 1, EV_GATE, next_tag, 7);
        next_tag = (next_tag + 1) % 65536;
        next_gate_at = cycle + 64;
      end
      tick();
    end
    auto_gates = 0;
    commit_min = 1;
    commit_max = 40;
    settle(200000);
    check_drained("random");
  endtask

  initial begin
    string mode;
    int seed, run_cycles;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("trace=%d", trace_from));
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 200000;
    rng = longint'(seed) * 64'd2654435761 + 64'd12345;
    model = new();
    cycle = 0;
    watchdog = 64'd3000000;
    next_tag = 1;
    reset_left = 0;
    rst_n = 1'b0;
    defaults();
    $display("scheduler testbench: SLOTS %0d, ENGINES %0d, RECOVERY_SLOTS %0d, mode %s, seed %0d",
             SLOTS, ENGINES, RECOVERY_SLOTS, mode, seed);
    do_reset(5);

    if (mode == "directed") begin
      case_gate_after_reset();
      case_ring_full();
      case_force_end_tie();
      case_deadlines();
      case_stale_done();
      case_two_engines();
      case_sync_meets_free(1'b0, 1'b0);
      case_sync_meets_free(1'b1, 1'b0);
      case_sync_meets_free(1'b0, 1'b1);
      case_recovery_jobs();
      case_global_handshake();
    end else begin
      random_run(run_cycles, 1'b1);

      // Fail a random run that no longer reaches the rules it exists for
      require("ring refusals", model.hits.refusals);
      require("force-end of a decided sector", model.hits.force_decided);
      require("force-end of a decoding sector", model.hits.force_decoding);
      require("force-end of a waiting sector", model.hits.force_waiting);
      require("deadline while decoding", model.hits.deadline_decode);
      require("deadline while waiting", model.hits.deadline_ready);
      require("recovery handovers", model.hits.handovers);
      require("dispatch right after abort-done", model.hits.dispatch_after_abort);
      require("sync mark with a commit start", model.hits.sync_with_commit);
      require("truncations", model.hits.truncations);
      require("gates without sync", model.hits.nosyncs);
      require("sync restarts", model.hits.restarts);
      require("sync mark with a buffer freed in its cycle", model.hits.sync_with_free);
      require("two engines busy at once", model.hits.two_busy);
      require("completion ahead of an older decode", model.hits.out_of_order);
      require("global iteration granted", model.hits.global_granted);
      require("completion after granted global iterations", model.hits.done_with_globals);
      require("global iteration held back by the pool", model.hits.global_pool_block);
      require("global iteration held back by the deadline", model.hits.global_time_block);
      require("global iteration held back by the limit", model.hits.global_limit_block);
      if (ENGINES >= 2) require("completions of two engines in one cycle", model.hits.done_pair);
      require("recovery jobs dispatched", model.hits.rjob_dispatches);
      require("recovery jobs aborted for a normal sector", model.hits.rjob_preempts);
      require("recovery jobs run again", model.hits.rjob_requeues);
      require("recovery jobs finished", model.hits.rjob_done);
      require("global grant on a recovery job", model.hits.rjob_global_ok);
      require("release of a running job ignored", release_retries);
      if (SLOTS <= 5) require("sector ended at its own sync", model.hits.self_forced);
    end

    $display("hits: admits %0d refusals %0d commits %0d force_ends %0d force_with_done %0d",
             model.hits.admits, model.hits.refusals, model.hits.commits, model.hits.force_ends,
             model.hits.force_with_done);
    $display("hits: self_forced %0d deadline_decode %0d deadline_ready %0d deadline_with_done %0d",
             model.hits.self_forced, model.hits.deadline_decode, model.hits.deadline_ready,
             model.hits.deadline_with_done);
    $display("hits: handovers %0d dispatch_after_abort %0d sync_with_commit %0d truncations %0d",
             model.hits.handovers, model.hits.dispatch_after_abort, model.hits.sync_with_commit,
             model.hits.truncations);
    $display("hits: nosyncs %0d restarts %0d stale_done %0d", model.hits.nosyncs,
             model.hits.restarts, model.hits.stale_done);
    $display("hits: sync_with_free %0d two_busy %0d out_of_order %0d global_granted %0d",
             model.hits.sync_with_free, model.hits.two_busy, model.hits.out_of_order,
             model.hits.global_granted);
    $display("hits: rjob_dispatches %0d rjob_preempts %0d rjob_requeues %0d rjob_done %0d",
             model.hits.rjob_dispatches, model.hits.rjob_preempts, model.hits.rjob_requeues,
             model.hits.rjob_done);
    $display("hits: release_retries %0d release_at_dispatch %0d", release_retries,
             model.hits.release_at_dispatch);
    $display("PASS: scheduler %s test, %0d cycles", mode, cycle);
    $finish;
  end

endmodule
