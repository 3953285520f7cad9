// Global iterations on a sector's own taps after the next gate switched sets

module rt_adapt_global_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_adapt_global");
    if (active) rt.active = 1'b1;
  end

  localparam logic [APB_ADDR_W-1:0] ADAPT_CTRL = 16'h0048;
  localparam logic [31:0] ADAPT_BOTH = 32'h3;

  string run_dir = "";

  // Switch adaptation on once the first gate has fallen, before the second rises
  task automatic adapt_after_first();
    while (!(h.rd_gate === 1'b1)) @(negedge h.clk);
    while (h.rd_gate === 1'b1) @(negedge h.clk);
    h.write_ok(ADAPT_CTRL, ADAPT_BOTH);
    if (h.rd_gate === 1'b1)
      h.fail("rt_adapt_global: the second gate rose before ADAPT_CTRL was set");
    h.note("rt_adapt_global: ADAPT_CTRL set after the first gate");
  endtask

  initial begin
    int cases;
    int row_mismatches;
    wait (active);
    model.start_run(400000, run_dir);
    model.load_writebacks();

    // The case needs a decoded sector with a global iteration whose next gate selects another set
    cases = 0;
    for (int i = 1; i + 1 < model.sectors.size(); i++) begin
      if (model.sectors[i].globals > 0 && model.sectors[i].status == model.STATUS_OK &&
          model.sectors[i+1].set != model.sectors[i].set) begin
        cases++;
        h.note($sformatf(
               "rt_adapt_global: sector %0d on set %0d takes %0d global iterations, the next on set %0d",
               i,
               model.sectors[i].set,
               model.sectors[i].globals,
               model.sectors[i+1].set
               ));
      end
    end
    if (cases == 0) h.fail("rt_adapt_global: the model run holds no such sector");

    fork
      model.play_run();
      adapt_after_first();
      model.check_records("rt_adapt_global", 60000);
    join
    model.read_forced();

    // Every write-back has landed; compare both sets' working copies
    h.wait_cycles(2000);
    foreach (model.sectors[i]) void'(model.apply_writebacks(i));
    row_mismatches = 0;
    model.check_working("rt_adapt_global", 0, row_mismatches);
    model.check_working("rt_adapt_global", 1, row_mismatches);
    h.note($sformatf(
           "rt_adapt_global: %0d sectors, %0d cases, model OK %0d, delivered OK %0d, status mismatches %0d, field mismatches %0d, row mismatches %0d, force-ends %0d",
           model.sectors.size(),
           cases,
           model.model_ok,
           model.delivered_ok,
           model.status_mismatches,
           model.field_mismatches,
           row_mismatches,
           model.forced_count
           ));
    if (model.status_mismatches != 0 || model.field_mismatches != 0 || row_mismatches != 0)
      h.fail("rt_adapt_global: records or working rows differ from the model");
    if (model.forced_count != 0) h.fail("rt_adapt_global: force-ends during the run");
    rt.expect_quiet(2000);
    h.note("rt_adapt_global: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_adapt_global_tb test_rt_adapt_global ();
