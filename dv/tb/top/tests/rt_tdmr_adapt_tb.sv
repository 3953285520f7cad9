// Two-reader adaptation from mistuned taps, sector by sector against the model

module rt_tdmr_adapt_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_tdmr_adapt");
    if (active) rt.active = 1'b1;
  end

  localparam logic [APB_ADDR_W-1:0] ADAPT_CTRL = 16'h0048;
  localparam logic [31:0] ADAPT_BOTH = 32'h3;
  localparam int SET = 0;

  // Row holding reader 1's taps 5 to 15
  localparam int READER1_ROW = 6;
  localparam int SECTORS = 6;
  localparam real RATIO = 1.02;
  localparam real READER_DELAY = 1.25;
  localparam logic [15:0] FIRST_TAG = 16'h7A00;
  localparam logic [63:0] SEED_PAYLOAD = 64'h7D40_000A_DA97_0000;
  localparam int SEED_CHANNEL = 4500;

  // Timing recovery on both readers, as the rows of the run set it
  localparam string TIMING = "--kp 13 --ki 21 --kp-frac 3 --ki-frac 3 --both-readers";

  // Words between sectors, so the working copy can be read before the next gate
  localparam int GAP = 1500;

  // Write-backs land within this many cycles of the gate's fall
  localparam int SETTLE = 700;

  // Cycles the run starts after the model has been run on it
  localparam int START_MARGIN = 200;

  int row_mismatches = 0;
  int rows_checked = 0;

  `include "adapt_follow.svh"

  initial begin
    logic [DATA_W-1:0] data[$];
    string rows_path;
    string name;
    longint lead;
    int first_energy;
    int last_energy;
    int reader1_rows;
    wait (active);
    td.start();
    if (!$value$plusargs("rows=%s", rows_path)) h.fail("missing +rows=<zone rows file>");
    h.watchdog_limit = 600000;
    h.reset(8);
    model.program_rows(rows_path);
    rt.load("code_23x152");

    // Write every sector and render both readers, one file each
    for (int i = 0; i < SECTORS; i++) begin
      name = $sformatf("sector%0d", i);
      rt.make_payload(SEED_PAYLOAD + 64'(i), data);
      rt.write_sector(name, SET, FIRST_TAG + 16'(i), data);
      td.render(name, $sformatf(
                "--ratio %0.4f --reader-delay %0.5f --seed %0d --lead 8 --tail %0d %s",
                RATIO,
                READER_DELAY,
                SEED_CHANNEL + i,
                40 + GAP,
                TIMING
                ));
      if (i == 0) td.program_delay(SET, name);
      td.run_append(name, SET, FIRST_TAG + 16'(i), data);
    end

    // Model of the whole run, ADAPT_CTRL 3 from the second gate on
    lead = h.cycle - model.reset_cycle + START_MARGIN;
    td.run_model(SET, FIRST_TAG, lead, "--backend 8 2 2 --adapt 3 1");
    model.load_writebacks();

    // The run must show adaptation at work on both readers, or it checks nothing
    energy_span(first_energy, last_energy);
    reader1_rows = 0;
    foreach (model.writebacks[i]) begin
      if (model.writebacks[i].row == READER1_ROW &&
          model.writebacks[i].value !== rt.zone_image[SET][READER1_ROW])
        reader1_rows++;
    end
    if (model.writebacks.size() == 0 || reader1_rows == 0 || first_energy < 0 ||
        last_energy >= first_energy)
      h.fail($sformatf(
             "rt_tdmr_adapt: the model shows no convergence (energy %0d to %0d, %0d rows, %0d moving reader 1)",
             first_energy,
             last_energy,
             model.writebacks.size(),
             reader1_rows
             ));
    // Require every adapted gate to decode; the first runs before ADAPT_CTRL is set
    for (int i = 1; i < model.sectors.size(); i++) begin
      if (model.sectors[i].status != model.STATUS_OK)
        h.fail($sformatf(
               "rt_tdmr_adapt: the model leaves adapted gate %0d with status %0d",
               i,
               model.sectors[i].status
               ));
    end

    h.note($sformatf(
           "rt_tdmr_adapt: model energy %0d to %0d, %0d rows written back",
           first_energy,
           last_energy,
           model.writebacks.size()
           ));

    fork
      td.play_run(lead, SET);
      follow_gates("rt_tdmr_adapt", SET, SETTLE, ADAPT_CTRL, ADAPT_BOTH, row_mismatches,
                   rows_checked);
      model.check_records("rt_tdmr_adapt", 60000);
    join
    judge_run("rt_tdmr_adapt", row_mismatches, rows_checked);
    rt.expect_quiet(2000);
    h.note("rt_tdmr_adapt: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_tdmr_adapt_tb test_rt_tdmr_adapt ();
