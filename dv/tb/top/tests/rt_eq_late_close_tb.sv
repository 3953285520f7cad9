// Read gates held open past the pad with equalizer adaptation

module rt_eq_late_close_tb;
  import mk_pkg::*;

  // Run only when selected; the edge run places the close events next to the requests
  bit active = 1'b0;
  bit edge_run = 1'b0;
  string name = "rt_eq_late_close";
  initial begin
    edge_run = h.selected("rt_eq_late_close_edge");
    active = h.selected("rt_eq_late_close") || edge_run;
    if (edge_run) name = "rt_eq_late_close_edge";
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
      h.fail($sformatf("%s: the second gate rose before ADAPT_CTRL was set", name));
    h.note($sformatf("%s: ADAPT_CTRL.EQ set after the first gate", name));
  endtask

  // Count the adapted gates whose area the model takes at the capture request, the gate still
  // open, and mark the close events that come one cycle before, in and one cycle after the
  // request's cycle
  task automatic count_requests(output int requests, output int global_requests,
                                output bit [2:0] near);
    int fd;
    string line;
    int gate;
    string how;
    int margin;
    int got;
    requests = 0;
    global_requests = 0;
    near = '0;
    fd = $fopen({run_dir, "/expect.txt"}, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s/expect.txt", run_dir));
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 6 || line.substr(0, 5) != "eqcap ") continue;
      got = $sscanf(line, "eqcap %d %s margin %d", gate, how, margin);
      if (got < 2 || gate < 0 || gate >= model.sectors.size())
        h.fail($sformatf("unparsed capture line: %s", line));
      if (how != "request" && how != "close") h.fail($sformatf("unparsed capture line: %s", line));

      // A gate without a stop beat has no request and no margin
      if (got == 2 && how != "close") h.fail($sformatf("capture line without a margin: %s", line));
      if (gate == 0) continue;
      if (got == 3 && margin >= -1 && margin <= 1) near[margin+1] = 1'b1;
      if (how != "request") continue;
      requests++;
      if (model.sectors[gate].globals > 0) global_requests++;
    end
    $fclose(fd);
  endtask

  initial begin
    int requests;
    int global_requests;
    bit [2:0] near;
    int row_mismatches;
    wait (active);
    model.start_run(400000, run_dir);
    model.load_writebacks();

    // Every adapted gate must still be open at its request, and some of these sectors must take a
    // global pass on the captured taps, or the run checks nothing of the late capture. The edge
    // run must instead hold close events one cycle before, in and one cycle after the request.
    count_requests(requests, global_requests, near);
    h.note($sformatf(
           "%s: %0d adapted gates captured at the request, %0d of them with global iterations, close events next to the request %03b",
           name,
           requests,
           global_requests,
           near
           ));
    if (!edge_run && requests != model.sectors.size() - 1)
      h.fail($sformatf("%s: a gate of the model run closed before its capture request", name));
    if (edge_run && near != 3'b111)
      h.fail($sformatf("%s: the model run lacks a close event next to its request", name));
    if (global_requests == 0)
      h.fail($sformatf("%s: no sector of the model run uses its captured taps in a global pass", name));

    fork
      model.play_run();
      adapt_after_first();
      model.check_records(name, 60000);
    join
    model.read_forced();

    // Every write-back has landed; compare both sets' working copies
    h.wait_cycles(2000);
    foreach (model.sectors[i]) void'(model.apply_writebacks(i));
    row_mismatches = 0;
    model.check_working(name, 0, row_mismatches);
    model.check_working(name, 1, row_mismatches);
    h.note($sformatf(
           "%s: %0d sectors, model OK %0d, delivered OK %0d, status mismatches %0d, field mismatches %0d, row mismatches %0d, force-ends %0d",
           name,
           model.sectors.size(),
           model.model_ok,
           model.delivered_ok,
           model.status_mismatches,
           model.field_mismatches,
           row_mismatches,
           model.forced_count
           ));
    if (model.status_mismatches != 0 || model.field_mismatches != 0 || row_mismatches != 0)
      h.fail($sformatf("%s: records or working rows differ from the model", name));
    if (model.forced_count != 0) h.fail($sformatf("%s: force-ends during the run", name));
    rt.expect_quiet(2000);
    h.note($sformatf("%s: PASS", name));
    $finish;
  end

endmodule

bind mk_tb_top rt_eq_late_close_tb test_rt_eq_late_close ();
