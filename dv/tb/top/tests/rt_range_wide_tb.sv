// Back-to-back runs on four engines and sixteen slots

module rt_range_wide_tb;
  import mk_pkg::*;

  // Run only when selected, as the throughput run or as the low-SNR run
  bit active = 1'b0;
  string name = "rt_range_wide";
  initial begin
    bit wide_run;
    bit global_run;
    wide_run = h.selected("rt_range_wide");
    global_run = h.selected("rt_range_global");
    if (global_run) name = "rt_range_global";
    active = wide_run || global_run;
    if (active) rt.active = 1'b1;
  end

  localparam int ENGINES = 4;

  string run_dir = "";

  // Engines inside a global iteration, from the start pulse to the end of the engine's run
  logic [ENGINES-1:0] in_global = '0;
  int all_global_cycles = 0;
  int all_global_spans = 0;
  int global_starts = 0;

  always @(negedge h.clk) begin
    logic [ENGINES-1:0] was;
    was = in_global;
    if (h.rst_n !== 1'b1) begin
      in_global = '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        if (h.dut.u_read.u_back.global_start[e]) begin
          in_global[e] = 1'b1;
          global_starts++;
        end
        if (h.dut.u_read.u_back.done[e] || h.dut.u_read.u_back.abort[e]
            || h.dut.u_read.u_back.dispatch_valid[e])
          in_global[e] = 1'b0;
      end
    end
    if (&in_global) begin
      all_global_cycles++;
      if (!(&was)) all_global_spans++;
    end
  end

  initial begin
    wait (active);
    if ($bits(h.dut.u_read.u_back.global_start) != ENGINES)
      h.fail($sformatf("the build has %0d engines, the test needs %0d",
                       $bits(h.dut.u_read.u_back.global_start), ENGINES));
    model.start_run(420000, run_dir);

    // Play every sector back to back with the read stream always ready
    fork
      model.play_run();
      model.check_records(name, 60000);
    join
    model.read_forced();

    // Report the target first, then fail on any difference
    h.note($sformatf(
           "%s: %0d sectors, model decodes %0d within the budget, %0d of them delivered OK in order",
           name, model.sectors.size(), model.model_ok, model.delivered_ok));
    h.note($sformatf(
           "%s: force-ends %0d, global iterations %0d (model %0d), status mismatches %0d, field mismatches %0d",
           name, model.forced_count, model.rtl_globals, model.model_globals, model.status_mismatches,
           model.field_mismatches));
    h.note($sformatf(
           "%s: %0d global starts, all four engines in a global iteration for %0d cycles in %0d spans",
           name, global_starts, all_global_cycles, all_global_spans));
    if (model.forced_count != 0) h.fail("force-ends during the run");
    if (model.delivered_ok != model.model_ok) h.fail("a sector the model decodes was not delivered OK");
    if (model.status_mismatches != 0 || model.field_mismatches != 0) h.fail("records differ from the model");
    if (all_global_spans == 0) h.fail("the four engines never ran global iterations at once");
    rt.expect_quiet(2000);
    h.note($sformatf("%s: PASS", name));
    $finish;
  end

endmodule

bind mk_tb_top rt_range_wide_tb test_rt_range_wide ();
