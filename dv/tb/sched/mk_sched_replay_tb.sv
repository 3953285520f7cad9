// Scheduler replay against the back-end model

module mk_sched_replay_tb;

  import mk_pkg::*;
  import mk_sched_pkg::*;

  localparam int SLOTS = 8;
  localparam int RECOVERY_SLOTS = 2;
  localparam int ENGINES = 2;
  localparam int RECORDS = 2 * SLOTS;
  localparam int BUFFERS = SLOTS + RECOVERY_SLOTS;
  localparam int REC_W = $clog2(RECORDS);
  localparam int BUF_W = $clog2(BUFFERS);
  localparam int ENG_W = $clog2(ENGINES);
  localparam int SECTORS_MAX = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Stimulus
  logic i_gate_start, i_sync, i_nosync, i_trunc, i_line_end, i_param_done;
  logic [TAG_W-1:0] i_gate_tag;
  logic [REC_W-1:0] i_sync_record, i_line_end_record, i_param_done_record;
  logic [ENGINES-1:0] i_done, i_done_gen, i_abort_done, i_global_start;
  logic [ENGINES-1:0][REC_W-1:0] i_done_record;
  status_e [ENGINES-1:0] i_done_status;
  logic [ENGINES-1:0][ITER_W-1:0] i_done_iterations;
  logic [ENGINES-1:0][CYCLES_W-1:0] i_done_cycles;
  logic i_commit_done, i_recovery_release, i_rjob_request;
  logic [BUF_W-1:0] i_recovery_release_buffer, i_rjob_buffer;

  // Responses
  logic o_gate_admit, o_gate_refuse, o_line_valid, o_line_has_buffer, o_param_valid;
  logic [REC_W-1:0] o_gate_record, o_line_record, o_param_record, o_dispatch_record;
  logic [BUF_W-1:0] o_line_buffer, o_param_buffer, o_dispatch_buffer;
  logic [ENGINES-1:0] o_dispatch_valid, o_dispatch_gen, o_abort, o_global_ok, o_rjob_done;
  logic [ENGINES-1:0][BUF_W-1:0] o_rjob_buffer;
  logic o_dispatch_recovery;
  logic o_commit_valid, o_commit_has_data, o_commit_decoded, o_recovery_valid;
  logic [REC_W-1:0] o_commit_record;
  logic [BUF_W-1:0] o_commit_buffer, o_recovery_buffer;
  status_e o_commit_status, o_recovery_status;
  logic [TAG_W-1:0] o_commit_tag;
  logic o_forced, o_busy;
  owner_e [BUFFERS-1:0] o_owner;
  logic signed [CREDIT_W-1:0] o_credit;

  // Zone fields of the sector whose gate came last
  longint budget, sector_time, commit_time, cost, limit, cap;

  mk_sched #(
      .SLOTS         (SLOTS),
      .RECOVERY_SLOTS(RECOVERY_SLOTS),
      .ENGINES       (ENGINES)
  ) u_dut (
      .i_clk                    (clk),
      .i_rst_n                  (rst_n),
      .i_gate_start             (i_gate_start),
      .i_gate_set               ('0),
      .i_gate_tag               (i_gate_tag),
      .o_gate_admit             (o_gate_admit),
      .o_gate_refuse            (o_gate_refuse),
      .o_gate_record            (o_gate_record),
      .i_sync                   (i_sync),
      .i_sync_record            (i_sync_record),
      .i_nosync                 (1'b0),
      .i_nosync_record          ('0),
      .i_trunc                  (1'b0),
      .i_trunc_record           ('0),
      .i_line_end               (i_line_end),
      .i_line_end_record        (i_line_end_record),
      .i_budget                 (BUDGET_W'(budget)),
      .i_credit_cap             ((CREDIT_W - 1)'(cap)),
      .i_sector_time            (SECTOR_TIME_W'(sector_time)),
      .i_commit_time            (SECTOR_TIME_W'(commit_time)),
      .i_global_cost            (COST_W'(cost)),
      .i_global_limit           (GLOBAL_W'(limit)),
      .o_line_valid             (o_line_valid),
      .o_line_record            (o_line_record),
      .o_line_has_buffer        (o_line_has_buffer),
      .o_line_buffer            (o_line_buffer),
      .o_param_valid            (o_param_valid),
      .o_param_record           (o_param_record),
      .o_param_buffer           (o_param_buffer),
      .o_param_set              (),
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
      .o_commit_set             (),
      .o_commit_iterations      (),
      .o_commit_globals         (),
      .o_commit_cycles          (),
      .i_commit_done            (i_commit_done),
      .i_commit_crc_fail        (1'b0),
      .o_recovery_valid         (o_recovery_valid),
      .o_recovery_buffer        (o_recovery_buffer),
      .o_recovery_tag           (),
      .o_recovery_status        (o_recovery_status),
      .i_recovery_release       (i_recovery_release),
      .i_recovery_release_buffer(i_recovery_release_buffer),
      .o_owner                  (o_owner),
      .o_owner_record           (),
      .o_owner_engine           (),
      .o_forced                 (o_forced),
      .o_busy                   (o_busy),
      .o_credit                 (o_credit),
      .o_dispatch_recovery      (o_dispatch_recovery),
      .i_rjob_request           (i_rjob_request),
      .i_rjob_buffer            (i_rjob_buffer),
      .o_rjob_done              (o_rjob_done),
      .o_rjob_buffer            (o_rjob_buffer),
      .o_rjob_status            (),
      .o_rjob_iterations        (),
      .o_rjob_globals           (),
      .o_rjob_cycles            ()
  );

  // Sector table of the model run
  int sectors;
  int tag[SECTORS_MAX];
  longint gate[SECTORS_MAX], sync[SECTORS_MAX], dispatch[SECTORS_MAX], done[SECTORS_MAX];
  longint deadline[SECTORS_MAX], commit[SECTORS_MAX], cycles[SECTORS_MAX], line_end[SECTORS_MAX];
  longint zone_budget[SECTORS_MAX], zone_sector_time[SECTORS_MAX], zone_commit_time[SECTORS_MAX];
  longint zone_cost[SECTORS_MAX], zone_limit[SECTORS_MAX], zone_cap[SECTORS_MAX];
  bit zone_known[SECTORS_MAX];
  int engine[SECTORS_MAX], iterations[SECTORS_MAX];
  status_e status[SECTORS_MAX];
  longint pool_at[longint];
  int model_forced;

  // Engine and recovery events of the model trace. Per-engine events are keyed by
  // cycle x ENGINES + engine.
  string abort_kind[longint];
  bit abort_done_at[longint];
  bit start_at[longint];
  bit decision_grant[longint];
  string decision_kind[longint];
  int job_dispatch_at[longint];
  int job_done_at[longint];
  int request_at[longint];
  int release_at[longint];
  bit release_ignored[longint];
  longint last_event;
  int model_job_dispatches;

  // Run state
  longint cycle;
  longint param_latency;
  int record_of[SECTORS_MAX];
  int sector_of[RECORDS];
  bit gen_of[SECTORS_MAX];
  bit engine_gen[ENGINES];
  bit dispatched[SECTORS_MAX];
  bit job_aborted[BUFFERS];
  int job_buffer[ENGINES];
  int admitted, committed, pools_checked, deadlines_checked, out_of_order, forces;
  int aborts_seen, decisions_seen, job_dispatches_seen, job_dones_seen;
  int seen[string];

  task automatic fail(string text);
    $display("MISMATCH cycle %0d: %s", cycle, text);
    $fatal(1, "scheduler differs from the back-end model");
  endtask

  function automatic longint key(longint at, int e);
    return at * ENGINES + longint'(e);
  endfunction

  function automatic void count_kind(string kind);
    if (seen.exists(kind)) seen[kind]++;
    else seen[kind] = 1;
  endfunction

  function automatic status_e status_of(string name);
    case (name)
      "OK": return ST_OK;
      "ITER": return ST_ITER;
      "DEADLINE": return ST_DEADLINE;
      "FORCED": return ST_FORCED;
      default: $fatal(1, "model status %s not usable for a replay", name);
    endcase
    return ST_OK;
  endfunction

  // Words of a line
  function automatic void split_into(string line, ref string words[$]);
    string word = "";
    words.delete();
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || line[i] inside {" ", "\t", "\n", "\r"}) begin
        if (word != "") words.push_back(word);
        word = "";
      end else begin
        word = {word, line.substr(i, i)};
      end
    end
  endfunction

  // Read the model's sector table, its zone fields and its event trace
  task automatic read_model(string path);
    int file = $fopen(path, "r");
    string line;
    if (file == 0) $fatal(1, "cannot read the model output %s", path);
    sectors = 0;
    model_forced = -1;
    model_job_dispatches = 0;
    last_event = 0;
    while ($fgets(
        line, file
    )) begin
      int index, t, e, it, gl, items, b;
      longint g, s, d, dn, dl, c, cy, busy, total, at;
      longint zb, zs, zc, zg, zl, zp;
      string word;
      string words[$];
      split_into(line, words);
      if (words.size() >= 4 && words[0] == "be:" && words[1] == "cycle") begin
        at = words[2].atoi();
        if (at > last_event) last_event = at;
        e  = words.size() >= 5 ? words[4].atoi() : 0;
        case (words[3])
          "pool": pool_at[at+1] = words[4].atoi();
          "abort": begin
            if (words.size() != 13) $fatal(1, "bad line: %s", line);
            if (abort_kind.exists(key(at + 1, e))) $fatal(1, "two aborts of one engine: %s", line);
            abort_kind[key(at+1, e)] = {"abort_", words[5], "_", words[6]};
          end
          "abort_done": abort_done_at[key(at, e)] = 1'b1;
          "global_start": start_at[key(at+1, e)] = 1'b1;
          "global": begin
            if (words.size() == 7 && words[5] == "job" && words[6] == "grant")
              decision_kind[key(at, e)] = "grant_job";
            else if (words.size() == 6 && words[5] == "grant") decision_kind[key(at, e)] = "grant";
            else if (words.size() == 7 && words[5] == "refuse")
              decision_kind[key(at, e)] = {"refuse_", words[6]};
            else if (words.size() > 7 && words[5] == "refuse")
              decision_kind[key(at, e)] = "refuse_several";
            else $fatal(1, "bad line: %s", line);
            decision_grant[key(at, e)] = words[5] != "refuse";
          end
          "job": begin
            if (words.size() != 8) $fatal(1, "bad line: %s", line);
            e = words[5].atoi();
            b = words[7].atoi();
            if (words[4] == "dispatch") begin
              job_dispatch_at[key(at+1, e)] = b;
              model_job_dispatches++;
            end else if (words[4] == "done") begin
              job_done_at[key(at, e)] = b;
            end else if (words[4] != "abort") begin
              $fatal(1, "bad line: %s", line);
            end
          end
          "request": begin
            if (request_at.exists(at)) $fatal(1, "two job requests in one cycle: %s", line);
            request_at[at] = words[4].atoi();
          end
          "release": begin
            if (release_at.exists(at)) $fatal(1, "two releases in one cycle: %s", line);
            release_at[at] = words[4].atoi();
            release_ignored[at] = words.size() > 5;
          end
          "command": ;
          default: $fatal(1, "model trace line not understood: %s", line);
        endcase
      end else if ($sscanf(
              line,
              "be: sector %d line_end %d budget %d sector_time %d commit_time %d cost %d limit %d cap %d",
              index,
              dn,
              zb,
              zs,
              zc,
              zg,
              zl,
              zp
          ) == 8) begin
        if (index < 0 || index >= SECTORS_MAX) $fatal(1, "model sector out of range: %s", line);
        line_end[index] = dn;
        zone_budget[index] = zb;
        zone_sector_time[index] = zs;
        zone_commit_time[index] = zc;
        zone_cost[index] = zg;
        zone_limit[index] = zl;
        zone_cap[index] = zp;
        zone_known[index] = 1'b1;
      end else if ($sscanf(
              line,
              "%d %d %d %d %d %d %d %d %d %s %d %d %d %d",
              index,
              t,
              g,
              s,
              d,
              e,
              dn,
              dl,
              c,
              word,
              it,
              gl,
              cy,
              busy
          ) == 14) begin
        if (index != sectors || !zone_known[index])
          $fatal(1, "model sector line not usable for a replay: %s", line);
        tag[sectors] = t;
        gate[sectors] = g;
        sync[sectors] = s;
        dispatch[sectors] = d;
        engine[sectors] = e;
        done[sectors] = dn;
        deadline[sectors] = dl;
        commit[sectors] = c;
        if (c > last_event) last_event = c;
        status[sectors] = status_of(word);
        iterations[sectors] = it;
        cycles[sectors] = cy;
        sectors++;
      end else if ($sscanf(
              line, "backend_run: %d cycles, %d committed, %d forced", total, items, model_forced
          ) == 3) begin
        $display("model: %0d cycles, %0d sectors, %0d forced", total, items, model_forced);
      end
    end
    $fclose(file);
    if (sectors == 0 || model_forced < 0) $fatal(1, "model run has no sectors or no summary");
  endtask

  // Drive the events of the model run in their cycles and check the responses
  always @(negedge clk) begin : drive
    int s;
    int e;
    longint want;
    i_gate_start = 1'b0;
    i_sync = 1'b0;
    i_line_end = 1'b0;
    i_param_done = 1'b0;
    i_done = '0;
    i_abort_done = '0;
    i_global_start = '0;
    i_commit_done = 1'b0;
    i_recovery_release = 1'b0;
    i_rjob_request = 1'b0;
    i_gate_tag = '0;
    i_sync_record = '0;
    i_line_end_record = '0;
    i_param_done_record = '0;
    i_recovery_release_buffer = '0;
    i_rjob_buffer = '0;
    for (int e = 0; e < ENGINES; e++) begin
      i_done_record[e] = '0;
      i_done_gen[e] = 1'b0;
      i_done_status[e] = ST_OK;
      i_done_iterations[e] = '0;
      i_done_cycles[e] = '0;
    end

    if (rst_n) begin
      // Responses of the previous edge
      if (o_gate_refuse) fail("gate refused");
      if (o_forced) forces++;
      if (o_gate_admit) begin
        record_of[admitted] = int'(o_gate_record);
        sector_of[o_gate_record] = admitted;
        admitted++;
      end
      if (o_line_valid) begin
        s = sector_of[o_line_record];
        want = deadline[s] % (64'd1 << TIME_W);
        if (!o_line_has_buffer) fail("sync mark without a buffer");
        if (longint'(u_dut.u_credit.deadline_r[o_line_buffer]) != want)
          fail($sformatf(
               "sector %0d deadline %0d, model %0d",
               s,
               u_dut.u_credit.deadline_r[o_line_buffer],
               want
               ));
        deadlines_checked++;
      end
      for (e = 0; e < ENGINES; e++) begin
        if (o_dispatch_valid[e]) engine_gen[e] = o_dispatch_gen[e];
        if (o_dispatch_valid[e] && o_dispatch_recovery) begin
          if (!job_dispatch_at.exists(key(cycle, e)) || job_dispatch_at[key(cycle, e)] != int'(o_dispatch_buffer))
            fail($sformatf("recovery job of buffer %0d on engine %0d, not in the model", o_dispatch_buffer, e));
          count_kind(job_aborted[o_dispatch_buffer] ? "job_redispatch" : "job_dispatch");
          job_aborted[o_dispatch_buffer] = 1'b0;
          job_buffer[e] = int'(o_dispatch_buffer);
          job_dispatches_seen++;
        end else if (o_dispatch_valid[e]) begin
          s = sector_of[o_dispatch_record];
          if (cycle != dispatch[s] || e != engine[s])
            fail($sformatf(
                 "sector %0d dispatched to engine %0d, model engine %0d in cycle %0d",
                 s,
                 e,
                 engine[s],
                 dispatch[s]
                 ));
          gen_of[s] = o_dispatch_gen[e];
          dispatched[s] = 1'b1;
        end else if (job_dispatch_at.exists(key(cycle, e))) begin
          fail($sformatf("no recovery job dispatch on engine %0d", e));
        end
        if (o_abort[e] != abort_kind.exists(key(cycle, e)))
          fail($sformatf("engine %0d abort %0b, model %0b", e, o_abort[e], !o_abort[e]));
        if (o_abort[e]) begin
          count_kind(abort_kind[key(cycle, e)]);
          if (abort_kind[key(cycle, e)].substr(0, 9) == "abort_job_") job_aborted[job_buffer[e]] = 1'b1;
          aborts_seen++;
        end
        if (o_rjob_done[e] != job_done_at.exists(key(cycle - 1, e)))
          fail($sformatf("engine %0d job result %0b, model %0b", e, o_rjob_done[e], !o_rjob_done[e]));
        if (o_rjob_done[e]) begin
          if (int'(o_rjob_buffer[e]) != job_done_at[key(cycle-1, e)])
            fail($sformatf("engine %0d job result for buffer %0d, model %0d", e, o_rjob_buffer[e],
                           job_done_at[key(cycle-1, e)]));
          count_kind("job_done");
          job_dones_seen++;
        end

        // Grant in the cycle of an engine's decision
        if (decision_kind.exists(key(cycle, e))) begin
          if (o_global_ok[e] != decision_grant[key(cycle, e)])
            fail($sformatf(
                 "engine %0d grant %0b at its decision, model %s",
                 e,
                 o_global_ok[e],
                 decision_kind[key(cycle, e)]
                 ));
          count_kind(decision_kind[key(cycle, e)]);
          decisions_seen++;
        end
      end
      if (o_commit_valid) begin
        s = sector_of[o_commit_record];
        if (s != committed) fail($sformatf("commit of sector %0d, expected %0d", s, committed));
        if (o_commit_tag != TAG_W'(tag[s]) || o_commit_status != status[s])
          fail($sformatf(
               "sector %0d committed with tag %0h status %0d, model %0d",
               s,
               o_commit_tag,
               o_commit_status,
               status[s]
               ));
        committed++;
      end
      if (release_at.exists(cycle - 1)) begin
        if ((o_owner[release_at[cycle-1]] == OWN_FREE) != !release_ignored[cycle-1])
          fail($sformatf("buffer %0d owner %s after its release", release_at[cycle-1],
                         o_owner[release_at[cycle-1]].name()));
        count_kind(release_ignored[cycle-1] ? "release_ignored" : "release");
      end
      if (pool_at.exists(cycle)) begin
        if (longint'(o_credit) != pool_at[cycle])
          fail($sformatf("pool %0d, model %0d", o_credit, pool_at[cycle]));
        pools_checked++;
      end

      // Events of this cycle
      for (s = 0; s < sectors; s++) begin
        if (gate[s] == cycle) begin
          i_gate_start = 1'b1;
          i_gate_tag = TAG_W'(tag[s]);
          budget = zone_budget[s];
          sector_time = zone_sector_time[s];
          commit_time = zone_commit_time[s];
          cost = zone_cost[s];
          limit = zone_limit[s];
          cap = zone_cap[s];
        end
        if (sync[s] == cycle) begin
          i_sync = 1'b1;
          i_sync_record = REC_W'(record_of[s]);
        end
        if (line_end[s] == cycle) begin
          i_line_end = 1'b1;
          i_line_end_record = REC_W'(record_of[s]);
        end
        if (line_end[s] + param_latency == cycle) begin
          i_param_done = 1'b1;
          i_param_done_record = REC_W'(record_of[s]);
        end
        if (done[s] == cycle) begin
          e = engine[s];
          if (!dispatched[s]) fail($sformatf("sector %0d done before its dispatch", s));
          for (int o = 0; o < sectors; o++)
          if (o < s && dispatched[o] && done[o] > cycle && engine[o] != e) out_of_order++;
          i_done[e] = 1'b1;
          i_done_record[e] = REC_W'(record_of[s]);
          i_done_gen[e] = gen_of[s];
          i_done_status[e] = status[s] == ST_OK ? ST_OK : ST_ITER;
          i_done_iterations[e] = ITER_W'(iterations[s]);
          i_done_cycles[e] = CYCLES_W'(cycles[s]);
        end
        if (commit[s] == cycle) i_commit_done = 1'b1;
      end
      for (e = 0; e < ENGINES; e++) begin
        if (abort_done_at.exists(key(cycle, e))) i_abort_done[e] = 1'b1;
        if (start_at.exists(key(cycle, e))) i_global_start[e] = 1'b1;
        if (job_done_at.exists(key(cycle, e))) begin
          if (i_done[e]) fail($sformatf("engine %0d finishes a sector and a job at once", e));
          i_done[e] = 1'b1;
          i_done_gen[e] = engine_gen[e];
          i_done_status[e] = ST_ITER;
        end
      end
      if (release_at.exists(cycle)) begin
        i_recovery_release = 1'b1;
        i_recovery_release_buffer = BUF_W'(release_at[cycle]);
      end
      if (request_at.exists(cycle)) begin
        i_rjob_request = 1'b1;
        i_rjob_buffer = BUF_W'(request_at[cycle]);
        count_kind("job_request");
      end
      cycle++;
    end
  end

  initial begin
    string path;
    string needs;
    string need_list[$];
    int need_out_of_order;
    int bad;
    if (!$value$plusargs("model=%s", path)) $fatal(1, "no +model file");
    if (!$value$plusargs("param_latency=%d", param_latency)) param_latency = 8;
    if (!$value$plusargs("need_out_of_order=%d", need_out_of_order)) need_out_of_order = 1;
    if (!$value$plusargs("need=%s", needs)) needs = "";
    read_model(path);
    $display("scheduler replay: %0d sectors, %0d pool samples, %0d aborts, %0d decisions, %0d job dispatches",
             sectors, pool_at.size(), abort_kind.size(), decision_kind.size(), model_job_dispatches);

    // Split the list of event kinds that the run must show
    begin
      string item = "";
      for (int i = 0; i <= needs.len(); i++) begin
        if (i == needs.len() || needs[i] == ":") begin
          if (item != "") need_list.push_back(item);
          item = "";
        end else begin
          item = {item, needs.substr(i, i)};
        end
      end
    end

    budget = zone_budget[0];
    sector_time = zone_sector_time[0];
    commit_time = zone_commit_time[0];
    cost = zone_cost[0];
    limit = zone_limit[0];
    cap = zone_cap[0];
    cycle = 0;
    admitted = 0;
    committed = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while ((committed < sectors || job_dones_seen < job_done_at.size() || cycle <= last_event + 2)
           && cycle < last_event + 100000) @(posedge clk);
    if (committed != sectors) $fatal(1, "%0d of %0d sectors committed", committed, sectors);
    foreach (dispatched[s])
    if (s < sectors && dispatch[s] >= 0 && !dispatched[s]) $fatal(1, "sector %0d not dispatched", s);
    if (deadlines_checked != sectors || pools_checked != pool_at.size())
      $fatal(1, "checked %0d deadlines and %0d pools", deadlines_checked, pools_checked);
    if (aborts_seen != abort_kind.size() || decisions_seen != decision_kind.size())
      $fatal(1, "%0d of %0d aborts and %0d of %0d decisions seen", aborts_seen, abort_kind.size(),
             decisions_seen, decision_kind.size());
    if (job_dispatches_seen != model_job_dispatches || job_dones_seen != job_done_at.size())
      $fatal(1, "%0d of %0d job dispatches and %0d of %0d job results seen", job_dispatches_seen,
             model_job_dispatches, job_dones_seen, job_done_at.size());
    if (need_out_of_order && out_of_order == 0)
      $fatal(1, "run has no completion ahead of an older sector");
    if (forces != model_forced) $fatal(1, "%0d force-ends, model %0d", forces, model_forced);

    // Every kind of event the case is meant to cover
    foreach (seen[kind]) $display("  %-24s %0d", kind, seen[kind]);
    bad = 0;
    foreach (need_list[i]) begin
      if (!seen.exists(need_list[i])) begin
        $display("FAIL: the run never shows %s", need_list[i]);
        bad++;
      end
    end
    if (bad != 0) $fatal(1, "%0d event kinds of the case not covered", bad);
    $display("  %0d force-ends as in the model", forces);
    $display("  %0d dispatches, %0d deadlines and %0d pool values match the model", sectors,
             deadlines_checked, pools_checked);
    $display("  %0d aborts, %0d grant decisions and %0d job results match the model", aborts_seen,
             decisions_seen, job_dones_seen);
    $display("  %0d completions ahead of an older sector", out_of_order);
    $display("PASS: scheduler replay, %0d sectors committed in order", committed);
    $finish;
  end

endmodule
