// Force-ends with both recovery slots taken

module rt_held_full_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_held_full");
    if (active) rt.active = 1'b1;
  end

  localparam int HOLD_PERIOD = 1 << 30;
  localparam int RECOVERY_SLOTS = 2;

  string run_dir = "";
  int held_words = 0;

  // Buffers that the scheduler passes to recovery
  int handovers = 0;

  always @(negedge h.clk iff active) begin
    if (h.rst_n === 1'b1 && h.dut.u_read.u_back.recovery_valid === 1'b1) handovers++;
  end

  // Keep TREADY low until the run's word held_words has been driven
  task automatic hold_stream();
    int total;
    while (h.adc_words.size() == 0) @(negedge h.clk);
    total = h.adc_words.size();
    while (h.adc_words.size() > total - held_words) @(negedge h.clk);
    h.rs_ready_mode = 0;
    h.note($sformatf("rt_held_full: read stream released after %0d words", held_words));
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
    int failed;
    int expected_handovers;
    wait (active);
    if (!$value$plusargs("held=%d", held_words)) h.fail("missing +held=<words>");
    model.start_run(300000, run_dir);
    expected_handovers = model_handovers(run_dir);
    handovers = 0;

    h.rs_ready_period = HOLD_PERIOD;
    h.rs_ready_mode = 2;
    fork
      model.play_run();
      hold_stream();
      model.check_records("rt_held_full", 120000);
    join
    model.read_forced();

    // Every failed sector of this run is force-ended, so a force-end beyond the recovery slots
    // must have handed its buffer to the new sector
    forced = 0;
    failed = 0;
    foreach (model.sectors[i]) begin
      forced += model.sectors[i].status == model.STATUS_FORCED;
      failed += model.sectors[i].status > 0;
    end
    h.note($sformatf(
           "rt_held_full: %0d sectors, force-ends %0d (model %0d), buffers passed to recovery %0d (model %0d)",
           model.sectors.size(), model.forced_count, forced, handovers, expected_handovers));
    h.note($sformatf("rt_held_full: status mismatches %0d, field mismatches %0d",
                     model.status_mismatches, model.field_mismatches));
    if (failed != forced) h.fail("the model fails a sector without a force-end");
    if (forced <= RECOVERY_SLOTS || expected_handovers >= forced)
      h.fail("no force-end of the model finds both recovery slots taken, so the run shows nothing");
    if (model.forced_count != forced) h.fail("the FORCED count differs from the model");
    if (handovers != expected_handovers) h.fail("buffers passed to recovery differ from the model");
    if (model.status_mismatches != 0 || model.field_mismatches != 0) h.fail("records differ from the model");
    rt.expect_quiet(2000);
    h.note("rt_held_full: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_held_full_tb test_rt_held_full ();
