// Commit timing testbench

module mk_commit_timing_tb;

  import mk_pkg::*;
  import mk_commit_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic i_job_valid, o_job_ready;
  commit_job_t i_job;
  logic o_rd_valid, i_rsp_valid;
  logic [WORD_IDX_W-1:0] o_rd_word;
  logic [WORD_W-1:0] i_rsp_bits, i_rsp_signs;
  logic o_done, o_stat_valid;
  status_e o_done_status;
  status_beat_t o_stat;
  logic o_rs_tvalid, o_rs_tuser, o_rs_tlast, i_rs_tready;
  logic [DATA_W-1:0] o_rs_tdata;

  mk_commit u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_job_valid  (i_job_valid),
      .o_job_ready  (o_job_ready),
      .i_job        (i_job),
      .o_rd_valid   (o_rd_valid),
      .i_rd_ready   (1'b1),
      .o_rd_word    (o_rd_word),
      .i_rsp_valid  (i_rsp_valid),
      .i_rsp_bits   (i_rsp_bits),
      .i_rsp_signs  (i_rsp_signs),
      .o_done       (o_done),
      .o_done_status(o_done_status),
      .o_stat_valid (o_stat_valid),
      .o_stat       (o_stat),
      .o_rs_tvalid  (o_rs_tvalid),
      .i_rs_tready  (i_rs_tready),
      .o_rs_tdata   (o_rs_tdata),
      .o_rs_tuser   (o_rs_tuser),
      .o_rs_tlast   (o_rs_tlast)
  );

  // Answer every word request two cycles later, as the slot store does
  logic [1:0] rsp_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) rsp_pipe <= '0;
    else rsp_pipe <= {rsp_pipe[0], o_rd_valid};
  end

  assign i_rsp_valid = rsp_pipe[1];
  assign i_rsp_bits  = '0;
  assign i_rsp_signs = '0;
  assign i_rs_tready = 1'b1;

  longint cycle = 0;
  longint done_at, first_beat_at, status_at, ready_at;
  int beats;
  int requests;
  longint first_request_at;

  always @(posedge clk) cycle <= cycle + 1;

  // Record the cycles of the stream, the word requests in order and the outcome
  always @(posedge clk) begin
    if (rst_n && o_rs_tvalid && i_rs_tready) begin
      if (beats == 0) first_beat_at = cycle;
      beats++;
      if (o_rs_tlast) status_at = cycle;
    end
    if (rst_n && o_rd_valid) begin
      if (int'(o_rd_word) != requests) begin
        $fatal(1, "word %0d requested as request %0d", o_rd_word, requests);
      end
      if (requests == 0) first_request_at = cycle;
      requests++;
    end
    if (rst_n && o_done) done_at = cycle;
    if (rst_n && o_job_ready && ready_at < 0 && done_at >= 0) ready_at = cycle;
  end

  task automatic expect_at(string name, longint seen, longint want);
    if (seen != want) $fatal(1, "%s in cycle J + %0d, expected J + %0d", name, seen, want);
    $display("  %s in cycle J + %0d", name, seen);
  endtask

  // Clear the records of the last job
  task automatic clear_records();
    beats = 0;
    requests = 0;
    done_at = -1;
    status_at = -1;
    ready_at = -1;
  endtask

  // Drive a job onto the port
  task automatic drive_job(bit has_data, logic [15:0] seed);
    i_job = '0;
    i_job.has_data = has_data;
    i_job.decoded = has_data;
    i_job.seed = seed;
    i_job_valid = 1'b1;
  endtask

  // Wait for the status beat of a job taken in cycle J
  task automatic wait_status(longint job_at);
    while (status_at < 0 && cycle < job_at + 2000) @(posedge clk);
    @(negedge clk);
  endtask

  // Check the recorded cycles of a job taken in cycle J against the specified ones
  task automatic check_job(bit has_data, longint job_at);
    string kind;
    kind = has_data ? "with" : "without";
    $display("commit job %s data", kind);
    expect_at("o_done", done_at - job_at, has_data ? 518 : 1);
    expect_at("status beat", status_at - job_at, has_data ? 519 : 2);
    expect_at("ready again", ready_at - job_at, has_data ? 519 : 2);
    if (has_data) expect_at("first data beat", first_beat_at - job_at, 6);
    if (has_data) expect_at("first word request", first_request_at - job_at, 1);
    if (requests != (has_data ? 129 : 0)) $fatal(1, "%0d word requests", requests);
    if (beats != (has_data ? 513 : 1)) $fatal(1, "%0d beats", beats);
    $display("  %0d beats", beats);
  endtask

  // Offer one job in a cycle J and check the specified cycles
  task automatic run_job(bit has_data);
    longint job_at;
    @(negedge clk);
    drive_job(has_data, 16'h1234);
    clear_records();
    @(posedge clk);
    job_at = cycle;
    if (!o_job_ready) $fatal(1, "commit not ready for a job");
    @(negedge clk);
    i_job_valid = 1'b0;
    wait_status(job_at);
    @(posedge clk);
    check_job(has_data, job_at);
  endtask

  // Offer the next job while one streams and hold it until it is taken
  task automatic run_overlapped(bit second_has_data, int offer_delay);
    longint first_at;
    longint second_at;
    longint offered_at;
    @(negedge clk);
    drive_job(1'b1, 16'h1234);
    clear_records();
    @(posedge clk);
    first_at = cycle;
    if (!o_job_ready) $fatal(1, "commit not ready for a job");
    @(negedge clk);
    i_job_valid = 1'b0;
    repeat (offer_delay) @(negedge clk);
    drive_job(second_has_data, 16'h4321);
    offered_at = cycle;
    $display("next job offered in cycle J + %0d", offered_at - first_at);

    // Hold the offer until a rising edge sees the unit idle
    do begin
      @(negedge clk);
    end while (!o_job_ready && cycle < first_at + 2000);
    @(posedge clk);
    second_at = cycle;
    @(negedge clk);
    i_job_valid = 1'b0;
    expect_at("held job taken", second_at - first_at, 519);

    // The first job keeps its cycles and beats despite the waiting offer
    check_job(1'b1, first_at);

    // The held job then runs from the cycle it was taken
    clear_records();
    wait_status(second_at);
    @(posedge clk);
    check_job(second_has_data, second_at);
  endtask

  initial begin
    i_job_valid = 1'b0;
    i_job = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    run_job(1'b1);
    run_job(1'b0);
    run_job(1'b1);
    run_overlapped(1'b1, 20);
    run_overlapped(1'b0, 400);
    run_overlapped(1'b1, 516);
    run_job(1'b0);
    $display("PASS: commit timing test");
    $finish;
  end

endmodule
