// Adaptation from mistuned taps and flat predictors, sector by sector against the model

module rt_adapt_converge_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_adapt_converge");
    if (active) rt.active = 1'b1;
  end

  localparam logic [APB_ADDR_W-1:0] ADAPT_CTRL = 16'h0048;
  localparam logic [31:0] ADAPT_BOTH = 32'h3;
  localparam int SET = 0;

  // Write-backs land within this many cycles of the gate's fall
  localparam int SETTLE = 700;

  string run_dir = "";
  int row_mismatches = 0;
  int rows_checked = 0;

  // Switch adaptation on after the first gate, then check the working copy after every gate
  task automatic follow_gates();
    longint fall_cycle;
    int landed;
    foreach (model.sectors[i]) begin
      while (!(h.rd_gate === 1'b1)) @(negedge h.clk);
      while (h.rd_gate === 1'b1) @(negedge h.clk);
      fall_cycle = h.cycle;
      if (i == 0) begin
        h.write_ok(ADAPT_CTRL, ADAPT_BOTH);
        h.note("rt_adapt_converge: ADAPT_CTRL set after the first gate");
      end
      while (h.cycle < fall_cycle + SETTLE) @(negedge h.clk);

      // Compare the adapted rows of this gate
      landed = model.apply_writebacks(i);
      model.check_working("rt_adapt_converge", SET, row_mismatches);
      rows_checked += $size(model.ADAPTIVE_ROWS);
      h.note($sformatf(
             "rt_adapt_converge: gate %0d wrote back %0d rows in the model, working copy compared",
             i,
             landed
             ));
      if (i + 1 < model.sectors.size() &&
          h.cycle >= fall_cycle + longint'(model.sectors[i+1].first - model.sectors[i].last))
        h.fail("rt_adapt_converge: the working copy was read after the next gate rose");
    end
  endtask

  initial begin
    int first_energy;
    int last_energy;
    wait (active);
    model.start_run(400000, run_dir);
    model.load_writebacks();

    // The run must show adaptation at work, or it checks nothing
    first_energy = -1;
    last_energy  = -1;
    foreach (model.sectors[i]) begin
      if (i == 0 || !model.sectors[i].energy_known || model.sectors[i].status > model.STATUS_CRC)
        continue;
      if (first_energy < 0) first_energy = model.sectors[i].energy;
      last_energy = model.sectors[i].energy;
    end
    if (model.writebacks.size() == 0 || first_energy < 0 || last_energy >= first_energy)
      h.fail($sformatf(
             "rt_adapt_converge: the model shows no convergence (energy %0d to %0d, %0d rows)",
             first_energy,
             last_energy,
             model.writebacks.size()
             ));

    fork
      model.play_run();
      follow_gates();
      model.check_records("rt_adapt_converge", 60000);
    join
    model.read_forced();
    h.note($sformatf(
           "rt_adapt_converge: %0d sectors, model OK %0d, delivered OK %0d, status mismatches %0d, field mismatches %0d, rows compared %0d, row mismatches %0d, force-ends %0d",
           model.sectors.size(),
           model.model_ok,
           model.delivered_ok,
           model.status_mismatches,
           model.field_mismatches,
           rows_checked,
           row_mismatches,
           model.forced_count
           ));
    if (model.status_mismatches != 0 || model.field_mismatches != 0 || row_mismatches != 0)
      h.fail("rt_adapt_converge: records or working rows differ from the model");
    if (model.forced_count != 0) h.fail("rt_adapt_converge: force-ends during the run");
    rt.expect_quiet(2000);
    h.note("rt_adapt_converge: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_adapt_converge_tb test_rt_adapt_converge ();
