// Recovery unit testbench

module mk_recovery_tb;

  import mk_pkg::*;
  import mk_recovery_pkg::*;
  import mk_recovery_model_pkg::*;

  localparam int RECOVERY_SLOTS = 2;
  localparam int BUFFERS = 10;
  localparam int ENGINES = 2;
  localparam int BUF_W = $clog2(BUFFERS);

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // Stimulus
  logic i_reg_valid, i_reg_write;
  logic [REG_ADDR_W-1:0] i_reg_addr;
  logic [APB_DATA_W-1:0] i_reg_wdata;
  logic i_code_valid;
  logic i_hand_valid;
  logic [BUF_W-1:0] i_hand_buffer;
  logic [TAG_W-1:0] i_hand_tag;
  status_e i_hand_status;
  logic [AREA_W-1:0] i_area_rd_data;
  logic [ENGINES-1:0] i_rjob_done;
  logic [ENGINES-1:0][BUF_W-1:0] i_rjob_buffer;
  status_e [ENGINES-1:0] i_rjob_status;
  logic [ENGINES-1:0][7:0] i_rjob_iterations;
  logic [ENGINES-1:0][2:0] i_rjob_globals;
  logic i_result_taken;

  // Responses
  logic o_reg_ready, o_reg_error;
  logic [APB_DATA_W-1:0] o_reg_rdata;
  logic o_release;
  logic [BUF_W-1:0] o_release_buffer;
  logic o_area_rd_valid, o_area_wr_valid;
  logic [BUF_W-1:0] o_area_rd_buffer, o_area_wr_buffer;
  logic [AREA_WORD_W-1:0] o_area_rd_word, o_area_wr_word;
  logic [AREA_W-1:0] o_area_wr_data;
  logic o_rjob_request;
  logic [BUF_W-1:0] o_rjob_buffer;
  logic o_result_valid, o_result_has_data;
  logic [BUF_W-1:0] o_result_buffer;
  status_beat_t o_result_beat;
  rslot_e [RECOVERY_SLOTS-1:0] o_slot_state;

  mk_recovery #(
      .RECOVERY_SLOTS(RECOVERY_SLOTS),
      .BUFFERS       (BUFFERS),
      .ENGINES       (ENGINES)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_reg_valid      (i_reg_valid),
      .i_reg_write      (i_reg_write),
      .i_reg_addr       (i_reg_addr),
      .i_reg_wdata      (i_reg_wdata),
      .o_reg_ready      (o_reg_ready),
      .o_reg_rdata      (o_reg_rdata),
      .o_reg_error      (o_reg_error),
      .i_code_valid     (i_code_valid),
      .i_hand_valid     (i_hand_valid),
      .i_hand_buffer    (i_hand_buffer),
      .i_hand_tag       (i_hand_tag),
      .i_hand_status    (i_hand_status),
      .o_release        (o_release),
      .o_release_buffer (o_release_buffer),
      .o_area_rd_valid  (o_area_rd_valid),
      .o_area_rd_buffer (o_area_rd_buffer),
      .o_area_rd_word   (o_area_rd_word),
      .i_area_rd_data   (i_area_rd_data),
      .o_area_wr_valid  (o_area_wr_valid),
      .o_area_wr_buffer (o_area_wr_buffer),
      .o_area_wr_word   (o_area_wr_word),
      .o_area_wr_data   (o_area_wr_data),
      .o_rjob_request   (o_rjob_request),
      .o_rjob_buffer    (o_rjob_buffer),
      .i_rjob_done      (i_rjob_done),
      .i_rjob_buffer    (i_rjob_buffer),
      .i_rjob_status    (i_rjob_status),
      .i_rjob_iterations(i_rjob_iterations),
      .i_rjob_globals   (i_rjob_globals),
      .o_result_valid   (o_result_valid),
      .o_result_buffer  (o_result_buffer),
      .o_result_beat    (o_result_beat),
      .o_result_has_data(o_result_has_data),
      .i_result_taken   (i_result_taken),
      .o_slot_state     (o_slot_state)
  );

  recovery_model #(
      .RECOVERY_SLOTS(RECOVERY_SLOTS),
      .ENGINES(ENGINES)
  ) model;
  rstim_t st;
  longint cycle;
  longint rng;

  // Environment: area memory, scheduler stub and result taker
  logic [AREA_W-1:0] area[BUFFERS][8];
  logic [AREA_W-1:0] read_pipe[2];
  bit read_pending[2];
  bit in_recovery[BUFFERS];
  longint done_at[ENGINES];
  int done_buffer[ENGINES];
  int reset_left;
  int code_off_left;
  int access_pct, hand_pct, take_pct, error_pct;

  // Result taker, which starts an offered result and takes it later as the read stream does
  bit result_started;
  int started_slot, started_buffer, started_tag;
  int taken_slot;
  int taken_buffers[$], taken_tags[$];

  // Directed case: scripted accesses and handovers, fixed job time, takes only when allowed
  typedef struct {
    bit write;
    int addr;
    int unsigned data;
  } access_t;
  typedef struct {
    int buffer;
    int tag;
    status_e status;
  } hand_t;
  bit directed;
  bit take_allowed;
  int job_cycles;
  access_t access_queue[$];
  hand_t hand_queue[$];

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

  function automatic logic [AREA_W-1:0] random_word();
    logic [AREA_W-1:0] w;
    for (int k = 0; k < AREA_W / 32; k++) w[32*k+:32] = draw();
    return w;
  endfunction

  task automatic expect_eq(string name, longint seen, longint want);
    if (seen != want) begin
      $display("MISMATCH cycle %0d %s: expected %0h, seen %0h", cycle, name, want, seen);
      $fatal(1, "recovery output differs from the model");
    end
  endtask

  // Compare every output with the model
  task automatic check_outputs();
    rexp_t x = model.exp;
    int result_slot = model.offer();
    expect_eq("reg_ready", o_reg_ready, x.reg_ready);
    expect_eq("reg_error", o_reg_error, x.reg_error);
    if (x.reg_ready) expect_eq("reg_rdata", o_reg_rdata, x.reg_rdata);
    expect_eq("release", o_release, x.release_valid);
    if (x.release_valid) expect_eq("release_buffer", o_release_buffer, x.release_buffer);
    expect_eq("area_rd_valid", o_area_rd_valid, x.area_rd_valid);
    if (x.area_rd_valid) begin
      expect_eq("area_rd_buffer", o_area_rd_buffer, x.area_rd_buffer);
      expect_eq("area_rd_word", o_area_rd_word, x.area_rd_word);
    end
    expect_eq("area_wr_valid", o_area_wr_valid, x.area_wr_valid);
    if (x.area_wr_valid) begin
      expect_eq("area_wr_buffer", o_area_wr_buffer, x.area_wr_buffer);
      expect_eq("area_wr_word", o_area_wr_word, x.area_wr_word);
      if (o_area_wr_data !== x.area_wr_data) begin
        $display("MISMATCH cycle %0d area_wr_data word %0d: expected %h, seen %h", cycle,
                 x.area_wr_word, x.area_wr_data, o_area_wr_data);
        $fatal(1, "recovery output differs from the model");
      end
    end
    expect_eq("rjob_request", o_rjob_request, x.rjob_request);
    if (x.rjob_request) expect_eq("rjob_buffer", o_rjob_buffer, x.rjob_buffer);
    for (int s = 0; s < RECOVERY_SLOTS; s++) begin
      expect_eq($sformatf("slot_state[%0d]", s), o_slot_state[s], model.slot[s].state);
    end
    expect_eq("result_valid", o_result_valid, result_slot >= 0);
    if (result_slot >= 0) begin
      rslot_t r = model.slot[result_slot];
      expect_eq("result_buffer", o_result_buffer, r.buffer);
      expect_eq("result_tag", o_result_beat.tag, r.tag);
      expect_eq("result_status", o_result_beat.status, r.last);
      expect_eq("result_recovery", o_result_beat.recovery, 1);
      expect_eq("result_iterations", o_result_beat.iterations, r.last_iterations);
      expect_eq("result_globals", o_result_beat.global_iterations, r.last_globals);
      expect_eq("result_has_data", o_result_has_data, r.last == ST_OK);
    end

    // Check that a started result stays offered and that its own slot returns to HELD
    if (result_started) begin
      expect_eq("started result_valid", o_result_valid, 1);
      expect_eq("started result_buffer", o_result_buffer, started_buffer);
      expect_eq("started result_tag", o_result_beat.tag, started_tag);
    end
    if (taken_slot >= 0) begin
      expect_eq($sformatf("taken slot_state[%0d]", taken_slot), o_slot_state[taken_slot], RS_HELD);
      taken_slot = -1;
    end
  endtask

  // Drive one register access at random
  task automatic drive_access();
    int s = chance(error_pct) ? pick(0, 15) : pick(0, RECOVERY_SLOTS - 1);
    int kind = pick(0, 99);
    int offset;
    i_reg_valid = 1'b1;
    i_reg_wdata = draw();
    if (kind < 30) begin
      // Command, mostly re-decode or release
      offset = 'h08;
      i_reg_write = 1'b1;
      i_reg_wdata[1:0] = chance(85) ?
          (chance(65) ? OP_REDECODE : OP_RELEASE) : (chance(50) ? 2'd0 : 2'd3);
    end else if (kind < 60) begin
      // Settings write
      int pickset = pick(0, 5);
      i_reg_write = 1'b1;
      offset = pickset < 4 ? 'h10 + 4 * pickset : 'h40 + 4 * pick(0, 31);
    end else begin
      // Read, sometimes of an unmapped or write-only offset
      i_reg_write = 1'b0;
      offset = chance(error_pct) ?
          pick(0, 255) : (chance(50) ? 4 * pick(0, 7) : 'h40 + 4 * pick(0, 31));
    end
    if (chance(error_pct / 2)) begin
      i_reg_write = !i_reg_write;
    end
    i_reg_addr = REG_ADDR_W'((s << 8) | offset);
  endtask

  // Respond as the scheduler, slot store and read stream would, then drive the cycle
  task automatic drive();
    int held = 0;
    i_reg_valid = 1'b0;
    i_reg_write = 1'b0;
    i_reg_addr = REG_ADDR_W'(draw());
    i_reg_wdata = draw();
    i_hand_valid = 1'b0;
    i_hand_buffer = BUF_W'(draw());
    i_hand_tag = TAG_W'(draw());
    i_hand_status = status_e'(draw() % 7);
    i_rjob_done = '0;
    i_result_taken = 1'b0;
    for (int e = 0; e < ENGINES; e++) begin
      i_rjob_buffer[e] = BUF_W'(draw());
      i_rjob_status[e] = status_e'(draw() % 2);
      i_rjob_iterations[e] = 8'(draw());
      i_rjob_globals[e] = 3'(draw());
    end

    // Area reads return two cycles after the request, writes land at once
    i_area_rd_data = read_pending[1] ? read_pipe[1] : random_word();
    read_pipe[1] = read_pipe[0];
    read_pending[1] = read_pending[0];
    read_pending[0] = o_area_rd_valid;
    if (o_area_rd_valid) read_pipe[0] = area[o_area_rd_buffer][o_area_rd_word];
    if (o_area_wr_valid) area[o_area_wr_buffer][o_area_wr_word] = o_area_wr_data;

    // Hand over a buffer while fewer than two are in recovery, a release of this cycle included
    foreach (in_recovery[b]) held += int'(in_recovery[b]);
    if (held < RECOVERY_SLOTS && chance(hand_pct)) begin
      int b;
      do b = pick(0, BUFFERS - 1); while (in_recovery[b]);
      in_recovery[b] = 1'b1;
      i_hand_valid   = 1'b1;
      i_hand_buffer  = BUF_W'(b);
      i_hand_status  = status_e'(pick(1, 4));
    end
    if (o_release) begin
      if (!in_recovery[o_release_buffer]) $fatal(1, "release of a buffer not in recovery");
      in_recovery[o_release_buffer] = 1'b0;
    end

    // Run each requested job on an idle engine for a while
    if (o_rjob_request) begin
      int e = pick(0, ENGINES - 1);
      if (done_at[e] >= 0) e = 1 - e;
      if (done_at[e] >= 0) $fatal(1, "more jobs than engines");
      done_at[e] = cycle + (directed ? job_cycles : pick(2, 60));
      done_buffer[e] = int'(o_rjob_buffer);
    end
    for (int e = 0; e < ENGINES; e++) begin
      if (done_at[e] >= 0 && cycle >= done_at[e]) begin
        i_rjob_done[e] = 1'b1;
        i_rjob_buffer[e] = BUF_W'(done_buffer[e]);
        done_at[e] = -1;
      end
    end

    // Start an offered result, then take it after a random wait
    if (result_started && (directed ? take_allowed : chance(take_pct))) begin
      i_result_taken = 1'b1;
      result_started = 1'b0;
      taken_slot = started_slot;
      taken_buffers.push_back(started_buffer);
      taken_tags.push_back(started_tag);
    end else if (!result_started && o_result_valid && (directed || chance(50))) begin
      result_started = 1'b1;
      started_slot = model.offer();
      started_buffer = int'(o_result_buffer);
      started_tag = int'(o_result_beat.tag);
    end

    // Code validity drops now and then
    if (directed) code_off_left = 0;
    else if (code_off_left > 0) code_off_left--;
    else if (chance(1)) code_off_left = pick(5, 60);
    i_code_valid = code_off_left == 0;

    if (chance(access_pct)) drive_access();

    // Apply the directed case's next access and handover
    if (directed && access_queue.size() > 0) begin
      access_t a = access_queue.pop_front();
      i_reg_valid = 1'b1;
      i_reg_write = a.write;
      i_reg_addr  = REG_ADDR_W'(a.addr);
      i_reg_wdata = a.data;
    end
    if (directed && hand_queue.size() > 0) begin
      hand_t h = hand_queue.pop_front();
      in_recovery[h.buffer] = 1'b1;
      i_hand_valid = 1'b1;
      i_hand_buffer = BUF_W'(h.buffer);
      i_hand_tag = TAG_W'(h.tag);
      i_hand_status = h.status;
    end

    if (reset_left > 0) reset_left--;
    rst_n = reset_left == 0;
    if (!rst_n) begin
      foreach (in_recovery[b]) in_recovery[b] = 1'b0;
      foreach (done_at[e]) done_at[e] = -1;
      result_started = 1'b0;
      taken_slot = -1;
      i_reg_valid = 1'b0;
      i_hand_valid = 1'b0;
      i_rjob_done = '0;
    end

    st.rst_n = rst_n;
    st.reg_valid = i_reg_valid;
    st.reg_write = i_reg_write;
    st.reg_addr = int'(i_reg_addr);
    st.reg_wdata = i_reg_wdata;
    st.code_valid = i_code_valid;
    st.hand_valid = i_hand_valid;
    st.hand_buffer = int'(i_hand_buffer);
    st.hand_tag = int'(i_hand_tag);
    st.hand_status = int'(i_hand_status);
    for (int e = 0; e < ENGINES; e++) begin
      st.rjob_done[e] = i_rjob_done[e];
      st.rjob_buffer[e] = int'(i_rjob_buffer[e]);
      st.rjob_status[e] = int'(i_rjob_status[e]);
      st.rjob_iterations[e] = int'(i_rjob_iterations[e]);
      st.rjob_globals[e] = int'(i_rjob_globals[e]);
    end
    st.result_taken = i_result_taken;
    st.area_rd_data = i_area_rd_data;
  endtask

  // Check, respond and drive once per cycle, ahead of the rising edge
  always @(negedge clk) begin
    cycle++;
    check_outputs();
    drive();
    model.step(st);
    if (cycle % 20000 == 0)
      $display(
          "cycle %0d: %0d commands, %0d re-decodes, %0d results, %0d releases",
          cycle,
          model.hits.commands,
          model.hits.redecodes,
          model.hits.results,
          model.hits.releases
      );
  end

  task automatic require(string name, int count);
    if (count == 0) $fatal(1, "run did not reach %s", name);
    $display("  reached %s (%0d)", name, count);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Finish slot 0's job while slot 1's result is started and not yet taken
  task automatic run_offer_case();
    const int tags[2] = '{'hA100, 'hA101};
    const int buffers[2] = '{3, 7};
    directed = 1'b1;
    access_pct = 0;
    hand_pct = 0;
    job_cycles = 40;
    take_allowed = 1'b0;
    while (!rst_n) @(posedge clk);
    $display("cycle %0d: hand over tags %0h and %0h", cycle, tags[0], tags[1]);
    hand_queue.push_back('{buffers[0], tags[0], ST_DEADLINE});
    hand_queue.push_back('{buffers[1], tags[1], ST_DEADLINE});
    access_queue.push_back('{1'b1, 'h010, 12});
    access_queue.push_back('{1'b1, 'h110, 12});
    access_queue.push_back('{1'b1, 'h108, 'h801});

    // Start slot 1's result, then re-decode slot 0 behind it
    while (!result_started) @(posedge clk);
    expect_eq("first started tag", started_tag, tags[1]);
    $display("cycle %0d: slot 1 result started, re-decode slot 0", cycle);
    access_queue.push_back('{1'b1, 'h008, 'h801});
    while (model.slot[0].state != model.S_RESULT) @(posedge clk);
    $display("cycle %0d: slot 0 in RESULT behind the started result", cycle);
    wait_cycles(20);

    // Let both results be taken, one after the other
    take_allowed = 1'b1;
    while (taken_tags.size() < 2) @(posedge clk);
    wait_cycles(4);
    foreach (tags[k]) begin
      expect_eq($sformatf("taken tag %0d", k), taken_tags[k], tags[1-k]);
      expect_eq($sformatf("taken buffer %0d", k), taken_buffers[k], buffers[1-k]);
      expect_eq($sformatf("slot_state[%0d] at the end", k), o_slot_state[k], RS_HELD);
    end
    expect_eq("results offered", o_result_valid, 0);
    require("result finished behind the offered one", model.hits.behind_offer);
    $display("PASS: recovery offer case, %0d cycles", cycle);
    $finish;
  endtask

  // Run random traffic with a reset halfway
  task automatic run_random(int seed, int run_cycles);
    $display("recovery testbench: RECOVERY_SLOTS %0d, ENGINES %0d, seed %0d, %0d cycles",
             RECOVERY_SLOTS, ENGINES, seed, run_cycles);

    repeat (run_cycles / 2) @(posedge clk);
    $display("cycle %0d: reset in mid-traffic", cycle);
    reset_left = 3;
    repeat (run_cycles / 2) @(posedge clk);

    require("accepted commands", model.hits.refused[0]);
    require("command to an empty slot", model.hits.refused[1]);
    require("command to a busy slot", model.hits.refused[2]);
    require("re-decode while the code is invalid", model.hits.refused[3]);
    require("unknown operation", model.hits.refused[4]);
    require("re-decodes", model.hits.redecodes);
    require("re-decode waiting for the other slot's sequence", model.hits.queued_sequences);
    require("re-decode with no field set", model.hits.mask_seen[0]);
    require("re-decode with only the taps set", model.hits.mask_seen[1]);
    require("re-decode with every field set", model.hits.mask_seen[15]);
    require("job results", model.hits.results);
    require("results taken", model.hits.taken);
    require("result finished behind the offered one", model.hits.behind_offer);
    require("releases", model.hits.releases);
    require("register access errors", model.hits.reg_errors);
    $display("PASS: recovery test, %0d cycles", cycle);
    $finish;
  endtask

  initial begin
    int seed, run_cycles;
    string test_case;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 100000;
    rng   = longint'(seed) * 64'd2654435761 + 64'd777;
    model = new();
    cycle = 0;
    foreach (area[b, w]) area[b][w] = random_word();
    foreach (done_at[e]) done_at[e] = -1;
    read_pending = '{0, 0};
    code_off_left = 0;
    access_pct = 30;
    hand_pct = 5;
    take_pct = 20;
    error_pct = 8;
    reset_left = 4;
    rst_n = 1'b0;
    result_started = 1'b0;
    taken_slot = -1;
    directed = 1'b0;
    if (!$value$plusargs("case=%s", test_case)) test_case = "random";
    if (test_case == "offer") begin
      $display("recovery testbench: offer case");
      run_offer_case();
    end else if (test_case == "random") begin
      run_random(seed, run_cycles);
    end else begin
      $fatal(1, "unknown case %s", test_case);
    end
  end

endmodule
