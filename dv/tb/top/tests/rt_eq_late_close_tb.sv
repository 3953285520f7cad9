// Read gates held open past the pad with equalizer adaptation

module rt_eq_late_close_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_eq_late_close");
    if (active) rt.active = 1'b1;
  end

  localparam logic [APB_ADDR_W-1:0] ADAPT_CTRL = 16'h0048;
  localparam logic [31:0] ADAPT_EQ = 32'h1;

  string run_dir = "";

  // Switch equalizer adaptation on once the first gate has fallen, before the second rises
  task automatic adapt_after_first();
    while (!(h.rd_gate === 1'b1)) @(negedge h.clk);
    while (h.rd_gate === 1'b1) @(negedge h.clk);
    h.write_ok(ADAPT_CTRL, ADAPT_EQ);
    if (h.rd_gate === 1'b1)
      h.fail("rt_eq_late_close: the second gate rose before ADAPT_CTRL was set");
    h.note("rt_eq_late_close: ADAPT_CTRL.EQ set after the first gate");
  endtask

  // Count the gates whose area the model takes at the capture request, the gate still open
  task automatic count_requests(output int requests, output int global_requests);
    int fd;
    string line;
    int gate;
    string how;
    requests = 0;
    global_requests = 0;
    fd = $fopen({run_dir, "/expect.txt"}, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s/expect.txt", run_dir));
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 6 || line.substr(0, 5) != "eqcap ") continue;
      if ($sscanf(line, "eqcap %d %s", gate, how) != 2 || gate < 0 || gate >= model.sectors.size())
        h.fail($sformatf("unparsed capture line: %s", line));
      if (how != "request" && how != "close") h.fail($sformatf("unparsed capture line: %s", line));
      if (gate == 0 || how != "request") continue;
      requests++;
      if (model.sectors[gate].globals > 0) global_requests++;
    end
    $fclose(fd);
  endtask

  initial begin
    int requests;
    int global_requests;
    int row_mismatches;
    wait (active);
    model.start_run(400000, run_dir);
    model.load_writebacks();

    // Every adapted gate must still be open at its request, and some of these sectors must take a
    // global pass on the captured taps, or the run checks nothing of the late capture
    count_requests(requests, global_requests);
    h.note($sformatf(
           "rt_eq_late_close: %0d adapted gates captured at the request, %0d of them with global iterations",
           requests,
           global_requests
           ));
    if (requests != model.sectors.size() - 1)
      h.fail("rt_eq_late_close: a gate of the model run closed before its capture request");
    if (global_requests == 0)
      h.fail("rt_eq_late_close: no sector of the model run uses its captured taps in a global pass");

    fork
      model.play_run();
      adapt_after_first();
      model.check_records("rt_eq_late_close", 60000);
    join
    model.read_forced();

    // Every write-back has landed; compare both sets' working copies
    h.wait_cycles(2000);
    foreach (model.sectors[i]) void'(model.apply_writebacks(i));
    row_mismatches = 0;
    model.check_working("rt_eq_late_close", 0, row_mismatches);
    model.check_working("rt_eq_late_close", 1, row_mismatches);
    h.note($sformatf(
           "rt_eq_late_close: %0d sectors, model OK %0d, delivered OK %0d, status mismatches %0d, field mismatches %0d, row mismatches %0d, force-ends %0d",
           model.sectors.size(),
           model.model_ok,
           model.delivered_ok,
           model.status_mismatches,
           model.field_mismatches,
           row_mismatches,
           model.forced_count
           ));
    if (model.status_mismatches != 0 || model.field_mismatches != 0 || row_mismatches != 0)
      h.fail("rt_eq_late_close: records or working rows differ from the model");
    if (model.forced_count != 0) h.fail("rt_eq_late_close: force-ends during the run");
    rt.expect_quiet(2000);
    h.note("rt_eq_late_close: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_eq_late_close_tb test_rt_eq_late_close ();
