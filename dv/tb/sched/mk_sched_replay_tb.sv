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
  logic [ENGINES-1:0] i_done, i_done_gen, i_abort_done;
  logic [ENGINES-1:0][REC_W-1:0] i_done_record;
  status_e [ENGINES-1:0] i_done_status;
  logic [ENGINES-1:0][ITER_W-1:0] i_done_iterations;
  logic [ENGINES-1:0][CYCLES_W-1:0] i_done_cycles;
  logic i_commit_done, i_recovery_release;
  logic [BUF_W-1:0] i_recovery_release_buffer;

  // Responses
  logic o_gate_admit, o_gate_refuse, o_line_valid, o_line_has_buffer, o_param_valid;
  logic [REC_W-1:0] o_gate_record, o_line_record, o_param_record, o_dispatch_record;
  logic [BUF_W-1:0] o_line_buffer, o_param_buffer, o_dispatch_buffer;
  logic [ENGINES-1:0] o_dispatch_valid, o_dispatch_gen, o_abort, o_global_ok;
  logic o_commit_valid, o_commit_has_data, o_commit_decoded, o_recovery_valid;
  logic [REC_W-1:0] o_commit_record;
  logic [BUF_W-1:0] o_commit_buffer, o_recovery_buffer;
  status_e o_commit_status, o_recovery_status;
  logic [TAG_W-1:0] o_commit_tag;
  logic o_forced, o_busy;
  logic signed [CREDIT_W-1:0] o_credit;

  // Budget fields of the run, constant for every sector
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
      .i_global_start           ('0),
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
      .o_owner                  (),
      .o_owner_record           (),
      .o_owner_engine           (),
      .o_forced                 (o_forced),
      .o_busy                   (o_busy),
      .o_credit                 (o_credit),
      .o_dispatch_recovery      (),
      .i_rjob_request           (1'b0),
      .i_rjob_buffer            ('0),
      .o_rjob_done              (),
      .o_rjob_buffer            (),
      .o_rjob_status            (),
      .o_rjob_iterations        (),
      .o_rjob_globals           (),
      .o_rjob_cycles            ()
  );

  // Sector table of the model run
  int sectors;
  int tag[SECTORS_MAX];
  longint gate[SECTORS_MAX], sync[SECTORS_MAX], dispatch[SECTORS_MAX], done[SECTORS_MAX];
  longint deadline[SECTORS_MAX], commit[SECTORS_MAX], cycles[SECTORS_MAX];
  int engine[SECTORS_MAX], iterations[SECTORS_MAX];
  bit converged[SECTORS_MAX];
  bit forced[SECTORS_MAX];
  longint pool_at[longint];
  int model_forced;

  // Run state
  longint cycle;
  longint line_delay, param_latency, hold;
  int record_of[SECTORS_MAX];
  int sector_of[RECORDS];
  bit gen_of[SECTORS_MAX];
  bit dispatched[SECTORS_MAX];
  int admitted, committed, pools_checked, deadlines_checked, out_of_order, forces;
  longint release_at[longint];
  int release_buffer[longint];

  task automatic fail(string text);
    $display("MISMATCH cycle %0d: %s", cycle, text);
    $fatal(1, "scheduler differs from the back-end model");
  endtask

  // Read the model's sector table and its pool trace
  task automatic read_model(string path);
    int file = $fopen(path, "r");
    string line;
    if (file == 0) $fatal(1, "cannot read the model output %s", path);
    sectors = 0;
    model_forced = -1;
    while ($fgets(
        line, file
    )) begin
      int index, t, e, it, gl, items;
      longint g, s, d, dn, dl, c, cy, busy, p, total;
      string status;
      if ($sscanf(line, "be: cycle %d pool %d", t, p) == 2) begin
        pool_at[t+1] = p;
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
              status,
              it,
              gl,
              cy,
              busy
          ) == 14) begin
        if (index != sectors || !(status inside {"OK", "ITER", "FORCED"}))
          $fatal(1, "model sector line not usable for a replay: %s", line);
        tag[sectors] = t;
        gate[sectors] = g;
        sync[sectors] = s;
        dispatch[sectors] = d;
        engine[sectors] = e;
        done[sectors] = dn;
        deadline[sectors] = dl;
        commit[sectors] = c;
        converged[sectors] = status == "OK";
        forced[sectors] = status == "FORCED";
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
    i_commit_done = 1'b0;
    i_recovery_release = 1'b0;
    i_gate_tag = '0;
    i_sync_record = '0;
    i_line_end_record = '0;
    i_param_done_record = '0;
    i_recovery_release_buffer = '0;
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
      if (o_abort != '0) fail("engine aborted");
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
        if (o_dispatch_valid[e]) begin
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
        end
      end
      if (o_commit_valid) begin
        s = sector_of[o_commit_record];
        if (s != committed) fail($sformatf("commit of sector %0d, expected %0d", s, committed));
        if (o_commit_tag != TAG_W'(tag[s])
            || o_commit_status != (forced[s] ? ST_FORCED : converged[s] ? ST_OK : ST_ITER))
          fail($sformatf(
               "sector %0d committed with tag %0h status %0d", s, o_commit_tag, o_commit_status));
        committed++;
      end
      if (pool_at.exists(cycle)) begin
        if (longint'(o_credit) != pool_at[cycle])
          fail($sformatf("pool %0d, model %0d", o_credit, pool_at[cycle]));
        pools_checked++;
      end
      if (o_recovery_valid) begin
        release_at[cycle+hold] = 1;
        release_buffer[cycle+hold] = int'(o_recovery_buffer);
      end

      // Events of this cycle
      for (s = 0; s < sectors; s++) begin
        if (gate[s] == cycle) begin
          i_gate_start = 1'b1;
          i_gate_tag   = TAG_W'(tag[s]);
        end
        if (sync[s] == cycle) begin
          i_sync = 1'b1;
          i_sync_record = REC_W'(record_of[s]);
        end
        if (sync[s] + line_delay == cycle) begin
          i_line_end = 1'b1;
          i_line_end_record = REC_W'(record_of[s]);
        end
        if (sync[s] + line_delay + param_latency == cycle) begin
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
          i_done_status[e] = converged[s] ? ST_OK : ST_ITER;
          i_done_iterations[e] = ITER_W'(iterations[s]);
          i_done_cycles[e] = CYCLES_W'(cycles[s]);
        end
        if (commit[s] == cycle) i_commit_done = 1'b1;
      end
      if (release_at.exists(cycle)) begin
        i_recovery_release = 1'b1;
        i_recovery_release_buffer = BUF_W'(release_buffer[cycle]);
      end
      cycle++;
    end
  end

  initial begin
    string path;
    int need_out_of_order;
    if (!$value$plusargs("model=%s", path)) $fatal(1, "no +model file");
    if (!$value$plusargs("line_delay=%d", line_delay)) line_delay = 2000;
    if (!$value$plusargs("param_latency=%d", param_latency)) param_latency = 8;
    if (!$value$plusargs("hold=%d", hold)) hold = 3000;
    if (!$value$plusargs("budget=%d", budget)) budget = 9902;
    if (!$value$plusargs("sector_time=%d", sector_time)) sector_time = 4951;
    if (!$value$plusargs("commit_time=%d", commit_time)) commit_time = 600;
    if (!$value$plusargs("cost=%d", cost)) cost = 7300;
    if (!$value$plusargs("limit=%d", limit)) limit = 0;
    if (!$value$plusargs("cap=%d", cap)) cap = 0;
    if (!$value$plusargs("need_out_of_order=%d", need_out_of_order)) need_out_of_order = 1;
    read_model(path);
    $display("scheduler replay: %0d sectors, %0d pool samples from the model", sectors,
             pool_at.size());
    cycle = 0;
    admitted = 0;
    committed = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (committed < sectors && cycle < commit[sectors-1] + 100) @(posedge clk);
    if (committed != sectors) $fatal(1, "%0d of %0d sectors committed", committed, sectors);
    foreach (dispatched[s])
    if (s < sectors && !dispatched[s]) $fatal(1, "sector %0d not dispatched", s);
    if (deadlines_checked != sectors || pools_checked != pool_at.size())
      $fatal(1, "checked %0d deadlines and %0d pools", deadlines_checked, pools_checked);
    if (need_out_of_order && out_of_order == 0)
      $fatal(1, "run has no completion ahead of an older sector");
    if (forces != model_forced) $fatal(1, "%0d force-ends, model %0d", forces, model_forced);
    $display("  %0d force-ends as in the model", forces);
    $display("  %0d dispatches, %0d deadlines and %0d pool values match the model", sectors,
             deadlines_checked, pools_checked);
    $display("  %0d completions ahead of an older sector", out_of_order);
    $display("PASS: scheduler replay, %0d sectors committed in order", committed);
    $finish;
  end

endmodule
