// Scheduler commit-in-time testbench

module mk_sched_live_tb;

  import mk_pkg::*;
  import mk_sched_pkg::*;

  parameter int SLOTS = 4;
  parameter int RECOVERY_SLOTS = 2;
  parameter int ENGINES = 2;
  parameter int SECTOR_TIME = 7;
  parameter int COMMIT_TIME = 3;
  parameter int SPACING = 3;
  parameter int SYNC_WINDOW = 2;
  parameter int LINE_TIME = 3;
  parameter int PARAM_TIME = 2;
  parameter int COMMIT_LATENCY = 2;
  parameter int AGE_W = 6;

  localparam int RECORDS = 2 * SLOTS;
  localparam int BUFFERS = SLOTS + RECOVERY_SLOTS;
  localparam int REC_W = $clog2(RECORDS);
  localparam int BUF_W = $clog2(BUFFERS);
  localparam int OFFSET = (SLOTS - 1) * SECTOR_TIME - COMMIT_TIME;
  localparam int BOUND = OFFSET + COMMIT_TIME;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // Raw stimulus, shaped by the harness into the rules of the proof
  logic i_gate_start;
  logic [SET_W-1:0] i_gate_set;
  logic [TAG_W-1:0] i_gate_tag;
  logic i_sync, i_nosync, i_trunc, i_line_end, i_param_done;
  logic [REC_W-1:0] i_nosync_record, i_trunc_record, i_line_end_record, i_param_done_record;
  logic [BUDGET_W-1:0] i_budget;
  logic [CREDIT_W-2:0] i_credit_cap;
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

  logic o_commit_valid;
  status_e o_commit_status;
  logic o_forced;
  logic o_recovery_valid;
  logic [ENGINES-1:0] o_dispatch_valid;
  logic o_dispatch_recovery;

  mk_sched_live_formal #(
      .SLOTS         (SLOTS),
      .RECOVERY_SLOTS(RECOVERY_SLOTS),
      .ENGINES       (ENGINES),
      .SECTOR_TIME   (SECTOR_TIME),
      .COMMIT_TIME   (COMMIT_TIME),
      .SPACING       (SPACING),
      .SYNC_WINDOW   (SYNC_WINDOW),
      .LINE_TIME     (LINE_TIME),
      .PARAM_TIME    (PARAM_TIME),
      .COMMIT_LATENCY(COMMIT_LATENCY),
      .AGE_W         (AGE_W)
  ) u_live (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_gate_start(i_gate_start),
      .i_gate_set(i_gate_set),
      .i_gate_tag(i_gate_tag),
      .i_sync(i_sync),
      .i_nosync(i_nosync),
      .i_nosync_record(i_nosync_record),
      .i_trunc(i_trunc),
      .i_trunc_record(i_trunc_record),
      .i_line_end(i_line_end),
      .i_line_end_record(i_line_end_record),
      .i_budget(i_budget),
      .i_credit_cap(i_credit_cap),
      .i_global_cost(i_global_cost),
      .i_global_limit(i_global_limit),
      .i_param_done(i_param_done),
      .i_param_done_record(i_param_done_record),
      .i_abort_done(i_abort_done),
      .i_done(i_done),
      .i_done_record(i_done_record),
      .i_done_gen(i_done_gen),
      .i_done_status(i_done_status),
      .i_done_iterations(i_done_iterations),
      .i_done_cycles(i_done_cycles),
      .i_global_start(i_global_start),
      .i_commit_done(i_commit_done),
      .i_commit_crc_fail(i_commit_crc_fail),
      .i_recovery_release(i_recovery_release),
      .i_recovery_release_buffer(i_recovery_release_buffer),
      .i_rjob_request(i_rjob_request),
      .i_rjob_buffer(i_rjob_buffer),
      .o_commit_valid(o_commit_valid),
      .o_commit_status(o_commit_status),
      .o_forced(o_forced),
      .o_recovery_valid(o_recovery_valid),
      .o_dispatch_valid(o_dispatch_valid),
      .o_dispatch_recovery(o_dispatch_recovery)
  );

  // Engine completions per thousand cycles, and gate starts in percent
  int done_rate;
  int gate_rate;

  // Percent chance
  function automatic logic chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Draw every raw input, aiming engine completions at the running record
  task automatic drive();
    i_gate_start = chance(gate_rate);
    i_gate_set = SET_W'($urandom);
    i_gate_tag = TAG_W'($urandom);
    i_sync = chance(40);
    i_nosync = chance(3);
    i_nosync_record = REC_W'($urandom);
    i_trunc = chance(2);
    i_trunc_record = REC_W'($urandom);
    i_line_end = chance(10);
    i_line_end_record = REC_W'($urandom);
    i_budget = BUDGET_W'($urandom % 64);
    i_credit_cap = chance(50) ? '0 : CREDIT_W'($urandom % 256);
    i_global_cost = COST_W'($urandom % 8);
    i_global_limit = GLOBAL_W'($urandom);
    i_param_done = chance(20);
    i_param_done_record = REC_W'($urandom);
    for (int e = 0; e < ENGINES; e++) begin
      i_abort_done[e] = chance(30);
      i_done[e] = ($urandom % 1000) < done_rate;
      i_done_record[e] = chance(90) ? u_live.u_sched.u_engines.record_r[e] : REC_W'($urandom);
      i_done_gen[e] = chance(90) ? u_live.u_sched.u_engines.gen_r[e] : 1'($urandom);
      i_done_status[e] = chance(70) ? ST_OK : status_e'($urandom % 4);
      i_done_iterations[e] = ITER_W'($urandom);
      i_done_cycles[e] = CYCLES_W'($urandom);
      i_global_start[e] = chance(5);
    end
    i_commit_done = chance(40);
    i_commit_crc_fail = chance(10);
    i_recovery_release = chance(8);
    i_recovery_release_buffer = BUF_W'($urandom % BUFFERS);
    i_rjob_request = chance(15);
    i_rjob_buffer = BUF_W'($urandom % BUFFERS);
  endtask

  // Outcome counts that show the run reached every path
  int commits, commit_deadline, commit_forced, commit_nosync, forced, handovers, refused;
  int jobs, expired_ready, expired_engine, reached_bound;
  int need_ready;
  int oldest;

  always @(posedge clk) begin
    if (rst_n) begin
      if (o_commit_valid) begin
        commits++;
        if (o_commit_status == ST_DEADLINE) commit_deadline++;
        if (o_commit_status == ST_FORCED) commit_forced++;
        if (o_commit_status == ST_NOSYNC) commit_nosync++;
      end
      if (o_forced) forced++;
      if (o_forced && o_recovery_valid) handovers++;
      if (u_live.u_sched.refuse) refused++;
      if (o_dispatch_valid != '0 && o_dispatch_recovery) jobs++;
      if (u_live.u_sched.u_engines.o_deadline != '0) expired_engine++;
      for (int i = 0; i < RECORDS; i++) begin
        if (u_live.state[i] == REC_READY && u_live.u_sched.expired[u_live.slot[i]]) expired_ready++;
      end
      if (u_live.commit_done) begin
        if (32'(u_live.age_r[u_live.head]) > oldest) oldest = 32'(u_live.age_r[u_live.head]);
        if (32'(u_live.age_r[u_live.head]) >= OFFSET + COMMIT_LATENCY + 1) reached_bound++;
      end
    end
  end

  int cycles;
  int reset_at;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 100000;
    if (!$value$plusargs("done=%d", done_rate)) done_rate = 120;
    if (!$value$plusargs("gate=%d", gate_rate)) gate_rate = 60;
    if (!$value$plusargs("need_ready=%d", need_ready)) need_ready = 1;
    reset_at = cycles / 2;
    $display("sched_live: SLOTS %0d ENGINES %0d RECOVERY_SLOTS %0d, offset %0d, bound %0d cycles",
             SLOTS, ENGINES, RECOVERY_SLOTS, OFFSET, BOUND);
    rst_n = 1'b0;
    drive();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Run random traffic with one reset in mid-traffic
    for (int t = 0; t < cycles; t++) begin
      @(negedge clk);
      drive();
      rst_n = (t != reset_at);
      if (t % 25000 == 0) $display("sched_live: cycle %0d, %0d commits", t, commits);
    end

    $display("sched_live: %0d commits (%0d deadline, %0d forced, %0d no sync), %0d force-ends",
             commits, commit_deadline, commit_forced, commit_nosync, forced);
    $display("sched_live: %0d handovers, %0d refused gates, %0d jobs, %0d engine deadlines",
             handovers, refused, jobs, expired_engine);
    $display("sched_live: %0d ready records expired, oldest commit %0d of %0d cycles, %0d at %0d",
             expired_ready, oldest, BOUND, reached_bound, OFFSET + COMMIT_LATENCY + 1);
    if (commits == 0 || commit_deadline == 0 || commit_forced == 0 || commit_nosync == 0
        || handovers == 0 || jobs == 0 || expired_engine == 0 || (expired_ready == 0 && need_ready != 0)
        || reached_bound == 0) begin
      $display("sched_live: FAIL, a path was never reached");
      $fatal(1);
    end
    $display("sched_live: PASS");
    $finish;
  end

endmodule
