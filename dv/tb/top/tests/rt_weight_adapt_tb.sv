// Detector weight and offset adaptation, sector by sector against the model

module rt_weight_adapt_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_weight_adapt");
    if (active) rt.active = 1'b1;
  end

  localparam logic [APB_ADDR_W-1:0] ADAPT_CTRL = 16'h0048;
  localparam logic [31:0] ADAPT_BOTH = 32'h3;
  localparam int SET = 0;
  localparam int DET_ROW = 12;
  localparam int DET_ROWS = 10;
  localparam int CONDITIONS = 32;
  localparam int CONDITION_BITS = 40;
  localparam int WEIGHT_LOW = 27;
  localparam int OFFSET_LOW = 35;
  localparam int WEIGHT_ADAPT_BIT = 14;

  // Write-backs land within this many cycles of the gate's fall
  localparam int SETTLE = 700;

  string run_dir = "";
  int row_mismatches = 0;
  int rows_checked = 0;

  // Weight and offset of condition c in detector rows 12 to 21
  function automatic void fields_of(input logic [127:0] rows[DET_ROWS], input int c,
                                    output int weight, output int offset);
    logic [DET_ROWS*128-1:0] vector;
    for (int r = 0; r < DET_ROWS; r++) vector[128*r+:128] = rows[r];
    weight = int'(vector[CONDITION_BITS*c+WEIGHT_LOW+:8]);
    offset = int'(vector[CONDITION_BITS*c+OFFSET_LOW+:5]);
  endfunction

  // Count the conditions whose weight or offset the model's write-backs move from the programmed
  // rows, taking each row's last write-back of the set
  function automatic int moved_conditions();
    logic [127:0] programmed[DET_ROWS];
    logic [127:0] adapted[DET_ROWS];
    int weight[2];
    int offset[2];
    int moved;
    for (int r = 0; r < DET_ROWS; r++) begin
      programmed[r] = rt.zone_image[SET][DET_ROW+r];
      adapted[r] = programmed[r];
    end
    foreach (model.writebacks[i]) begin
      if (model.writebacks[i].set == SET && model.writebacks[i].row >= DET_ROW &&
          model.writebacks[i].row < DET_ROW + DET_ROWS)
        adapted[model.writebacks[i].row-DET_ROW] = model.writebacks[i].value;
    end
    moved = 0;
    for (int c = 0; c < CONDITIONS; c++) begin
      fields_of(programmed, c, weight[0], offset[0]);
      fields_of(adapted, c, weight[1], offset[1]);
      if (weight[0] != weight[1] || offset[0] != offset[1]) moved++;
    end
    return moved;
  endfunction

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
        h.note("rt_weight_adapt: ADAPT_CTRL set after the first gate");
      end
      while (h.cycle < fall_cycle + SETTLE) @(negedge h.clk);

      // Compare the adapted rows of this gate, weights and offsets among them
      landed = model.apply_writebacks(i);
      model.check_working("rt_weight_adapt", SET, row_mismatches);
      rows_checked += $size(model.ADAPTIVE_ROWS);
      h.note($sformatf(
             "rt_weight_adapt: gate %0d wrote back %0d rows in the model, working copy compared",
             i,
             landed
             ));
      if (i + 1 < model.sectors.size() &&
          h.cycle >= fall_cycle + longint'(model.sectors[i+1].first - model.sectors[i].last))
        h.fail("rt_weight_adapt: the working copy was read after the next gate rose");
    end
  endtask

  initial begin
    int moved;
    wait (active);
    model.start_run(400000, run_dir);
    model.load_writebacks();

    // The set must adapt weights, and the model must move some, or the run checks nothing
    if (!rt.zone_image[SET][23][WEIGHT_ADAPT_BIT])
      h.fail("rt_weight_adapt: WEIGHT_ADAPT is clear in the programmed set");
    moved = moved_conditions();
    h.note($sformatf(
           "rt_weight_adapt: the model's write-backs move the weight or offset of %0d of %0d conditions",
           moved,
           CONDITIONS
           ));
    if (moved == 0) h.fail("rt_weight_adapt: the model adapts no weight or offset");

    fork
      model.play_run();
      follow_gates();
      model.check_records("rt_weight_adapt", 60000);
    join
    model.read_forced();
    h.note($sformatf(
           "rt_weight_adapt: %0d sectors, model OK %0d, delivered OK %0d, status mismatches %0d, field mismatches %0d, rows compared %0d, row mismatches %0d, force-ends %0d",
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
      h.fail("rt_weight_adapt: records or working rows differ from the model");
    if (model.forced_count != 0) h.fail("rt_weight_adapt: force-ends during the run");
    rt.expect_quiet(2000);
    h.note("rt_weight_adapt: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_weight_adapt_tb test_rt_weight_adapt ();
