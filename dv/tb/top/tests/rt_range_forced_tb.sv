// Force-ends on one engine and four slots

module rt_range_forced_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_range_forced");
    if (active) rt.active = 1'b1;
  end

  localparam logic [APB_ADDR_W-1:0] OVERRUN = 16'h0030;
  localparam int HOLD_PERIOD = 1 << 30;

  string run_dir = "";
  int held_words = 0;

  // Buffers that the scheduler passes to recovery
  int handovers = 0;

  always @(negedge h.clk) begin
    if (h.rst_n === 1'b1 && h.dut.u_read.u_back.recovery_valid === 1'b1) handovers++;
  end

  // Keep TREADY low until the run's word held_words has been driven
  task automatic hold_stream();
    int total;
    while (h.adc_words.size() == 0) @(negedge h.clk);
    total = h.adc_words.size();
    while (h.adc_words.size() > total - held_words) @(negedge h.clk);
    h.rs_ready_mode = 0;
    h.note($sformatf("rt_range_forced: read stream released after %0d words", held_words));
  endtask

  // Take the model's count of buffers passed to recovery from its summary line
  function automatic int model_handovers(input string dir);
    int fd;
    int value;
    int count;
    string line;
    string first;
    string second;
    count = -1;
    fd = $fopen({dir, "/expect.txt"}, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s/expect.txt", dir));
    while ($fgets(
        line, fd
    ) != 0) begin
      // The back end's first summary line has the same start, so compare the words after the count
      if ($sscanf(line, "read_chain: back end %d %s %s", value, first, second) == 3
          && first == "buffers" && second == "passed") begin
        count = value;
        break;
      end
    end
    $fclose(fd);
    if (count < 0) h.fail("the model gives no count of buffers passed to recovery");
    return count;
  endfunction

  initial begin
    int forced;
    int refused;
    int failed;
    int expected_handovers;
    logic [31:0] overrun;
    wait (active);
    if ($bits(h.dut.u_read.u_back.global_start) != 1) h.fail("the test needs a build of one engine");
    if (!$value$plusargs("held=%d", held_words)) h.fail("missing +held=<words>");
    model.start_run(300000, run_dir);
    expected_handovers = model_handovers(run_dir);
    handovers = 0;

    h.rs_ready_period = HOLD_PERIOD;
    h.rs_ready_mode = 2;
    fork
      model.play_run();
      hold_stream();
      model.check_records("rt_range_forced", 120000);
    join
    model.read_forced();
    h.read_ok(OVERRUN, overrun);

    // Count the model's force-ends, refusals and failed records
    forced = 0;
    refused = 0;
    failed = 0;
    foreach (model.sectors[i]) begin
      forced += model.sectors[i].status == model.STATUS_FORCED;
      refused += model.sectors[i].status < 0;
      failed += model.sectors[i].status > 0;
    end
    h.note($sformatf(
           "rt_range_forced: %0d sectors, force-ends %0d (model %0d), refused %0d (model %0d), failed statuses in the model %0d",
           model.sectors.size(), model.forced_count, forced, overrun[15:0], refused, failed));
    h.note($sformatf(
           "rt_range_forced: buffers passed to recovery %0d (model %0d), status mismatches %0d, field mismatches %0d",
           handovers, expected_handovers, model.status_mismatches, model.field_mismatches));
    if (forced == 0) h.fail("the model ends no sector, so the run shows nothing");
    if (model.forced_count != forced) h.fail("the FORCED count differs from the model");
    if (int'(overrun[15:0]) != refused) h.fail("the OVERRUN count differs from the model");
    if (handovers != expected_handovers) h.fail("buffers passed to recovery differ from the model");
    if (model.status_mismatches != 0 || model.field_mismatches != 0) h.fail("records differ from the model");
    rt.expect_quiet(2000);
    h.note("rt_range_forced: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_range_forced_tb test_rt_range_forced ();
