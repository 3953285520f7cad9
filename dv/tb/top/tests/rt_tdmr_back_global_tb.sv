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
  int model_forced = 0;
  int model_needing = 0;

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

  initial begin
    wait (active);
    td.start();
    model.start_run(500000, run_dir);

    // The run must fund global iterations in the model, or it shows nothing
    foreach (model.sectors[i]) begin
      if (model.sectors[i].globals > 0) model_needing++;
      if (model.sectors[i].status == model.STATUS_FORCED) model_forced++;
    end
    h.note($sformatf(
           "rt_tdmr_back_global: the model gives global iterations to %0d of %0d sectors",
           model_needing,
           model.sectors.size()
           ));
    if (model_needing == 0)
      h.fail("rt_tdmr_back_global: no sector takes a global iteration in the model");

    fork
      play_pairs();
      model.check_records("rt_tdmr_back_global", 60000);
    join
    model.read_forced();

    h.note($sformatf(
           "rt_tdmr_back_global: %0d sectors, model OK %0d, delivered OK %0d, global iterations %0d (model %0d)",
           model.sectors.size(),
           model.model_ok,
           model.delivered_ok,
           model.rtl_globals,
           model.model_globals
           ));
    h.note($sformatf(
           "rt_tdmr_back_global: force-ends %0d (model %0d), status mismatches %0d, field mismatches %0d",
           model.forced_count,
           model_forced,
           model.status_mismatches,
           model.field_mismatches
           ));
    if (model.status_mismatches != 0 || model.field_mismatches != 0)
      h.fail("rt_tdmr_back_global: records differ from the model");
    if (model.forced_count != model_forced)
      h.fail("rt_tdmr_back_global: force-ends differ from the model");
    rt.expect_quiet(2000);
    h.note("rt_tdmr_back_global: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_tdmr_back_global_tb test_rt_tdmr_back_global ();
