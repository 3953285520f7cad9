// Two-reader back-end run with global iterations

module rt_tdmr_back_global_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_tdmr_back_global");
    if (active) rt.active = 1'b1;
  end

  typedef logic [1:0][LANES-1:0][ADC_W-1:0] pair_word_t;

  string run_dir = "";

  // Queue both readers' words of the run and drive a read gate over every sector. Word 0
  // reaches the pins +run_lead cycles after reset rises, the lead the model was run with.
  task automatic play_pairs();
    int run_lead;
    int fd;
    string line;
    logic [63:0] lanes[2];
    logic [7:0] sample;
    pair_word_t adc;
    pair_word_t words[$];
    int edges;

    @(negedge h.clk);
    if (h.adc_words.size() != 0) h.fail("ADC queue was not empty before the run");
    fd = $fopen({model.model_dir, "/run.samples"}, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s/run.samples", model.model_dir));
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h", lanes[0], lanes[1]) != 2)
        h.fail($sformatf("sample line without both readers: %s", line));
      for (int r = 0; r < 2; r++) begin
        for (int l = 0; l < LANES; l++) begin
          sample = lanes[r][8*l+:8];
          if (sample[1:0] != 2'b00) h.fail($sformatf("sample 0x%02x is not an ADC code", sample));
          adc[r][l] = sample[7:2];
        end
      end
      words.push_back(adc);
    end
    $fclose(fd);
    if (!$value$plusargs("run_lead=%d", run_lead)) h.fail("missing +run_lead=<cycles>");
    if (h.cycle >= model.reset_cycle + run_lead)
      h.fail($sformatf(
             "the run should start %0d cycles after reset, it is %0d already",
             run_lead,
             h.cycle - model.reset_cycle
             ));
    while (h.cycle < model.reset_cycle + run_lead - 1) @(negedge h.clk);
    h.note($sformatf(
           "rt_tdmr_back_global: %0d words of both readers queued, word 0 at the pins %0d cycles after reset",
           words.size(),
           run_lead
           ));

    foreach (words[i]) h.adc_words.push_back(words[i]);
    edges = 0;
    foreach (model.sectors[i]) begin
      td.gate_words_of(model.sectors[i].first, model.sectors[i].last, model.sectors[i].set,
                       model.sectors[i].tag, words[model.sectors[i].first], edges);
    end
    while (h.adc_words.size() != 0) @(posedge h.clk);
  endtask

  // Play one run folder and compare every record with the model. The rescue run must hold a
  // sector that the model decodes only after a global iteration.
  task automatic run_folder(input string name, input string dir, input bit rescue);
    int needing;
    int rescued;
    int model_forced;
    h.reset(8);
    model.program_rows({dir, "/rows.txt"});
    rt.load("code_23x152");
    model.load_run(dir);

    // The run must fund global iterations in the model, or it shows nothing
    needing = 0;
    rescued = 0;
    model_forced = 0;
    foreach (model.sectors[i]) begin
      if (model.sectors[i].globals > 0) needing++;
      if (model.sectors[i].globals > 0 && model.sectors[i].status == model.STATUS_OK) rescued++;
      if (model.sectors[i].status == model.STATUS_FORCED) model_forced++;
    end
    h.note($sformatf(
           "rt_tdmr_back_global: %s run, the model gives global iterations to %0d of %0d sectors and decodes %0d of them",
           name,
           needing,
           model.sectors.size(),
           rescued
           ));
    if (needing == 0)
      h.fail(
          $sformatf(
          "rt_tdmr_back_global: no sector of the %s run takes a global iteration in the model", name
          ));
    if (rescue && rescued == 0)
      h.fail(
          "rt_tdmr_back_global: no sector of the rescue run is decoded after a global iteration in the model");

    fork
      play_pairs();
      model.check_records($sformatf("rt_tdmr_back_global %s", name), 60000);
    join
    model.read_forced();

    h.note($sformatf(
           "rt_tdmr_back_global: %s run, %0d sectors, model OK %0d, delivered OK %0d, global iterations %0d (model %0d)",
           name,
           model.sectors.size(),
           model.model_ok,
           model.delivered_ok,
           model.rtl_globals,
           model.model_globals
           ));
    h.note($sformatf(
           "rt_tdmr_back_global: %s run, force-ends %0d (model %0d), status mismatches %0d, field mismatches %0d",
           name,
           model.forced_count,
           model_forced,
           model.status_mismatches,
           model.field_mismatches
           ));
    if (model.status_mismatches != 0 || model.field_mismatches != 0)
      h.fail($sformatf("rt_tdmr_back_global: records of the %s run differ from the model", name));
    if (model.forced_count != model_forced)
      h.fail($sformatf("rt_tdmr_back_global: force-ends of the %s run differ from the model", name
             ));
    rt.expect_quiet(2000);
  endtask

  initial begin
    string rescue_dir;
    wait (active);
    td.start();
    h.watchdog_limit = 600000;
    if (!$value$plusargs("model=%s", run_dir)) h.fail("missing +model=<run folder>");
    if (!$value$plusargs("model_rescue=%s", rescue_dir))
      h.fail("missing +model_rescue=<run folder>");
    run_folder("slip", run_dir, 1'b0);
    run_folder("rescue", rescue_dir, 1'b1);
    h.note("rt_tdmr_back_global: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_tdmr_back_global_tb test_rt_tdmr_back_global ();
