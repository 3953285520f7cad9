// Zone writes while sectors of the set are in flight

module rt_zone_write_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_zone_write");
    if (active) rt.active = 1'b1;
  end

  localparam int BROADCAST_CYCLES = 48;
  localparam int RESTORE_MARGIN = 400;

  string run_dir = "";
  logic [127:0] good_rows[int];
  int overwrites = 0;

  // Keep the programmed rows of set 0 that the overwrite touches
  task automatic keep_rows(input string path);
    int fd;
    string line;
    int set;
    int row;
    logic [127:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s", path));
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %h", set, row, value) == 3 && set == 0) good_rows[row] = value;
    end
    $fclose(fd);
  endtask

  // Rewrite the back-end, equalizer and detector rows with other values
  task automatic overwrite(input int index);
    logic [127:0] value;
    foreach (good_rows[row]) begin
      if (row < 4 || row == 8) continue;
      value = ~good_rows[row] ^ {4{32'(index * 32'h9E37_79B9)}};
      if (row == 25) value[7:0] = 8'd1;
      rt.zone_write(0, row, value);
    end
    overwrites++;
  endtask

  task automatic restore();
    foreach (good_rows[row]) begin
      if (row < 4 || row == 8) continue;
      rt.zone_write(0, row, good_rows[row]);
    end
  endtask

  // After each gate's broadcast, overwrite the set, and put it back before the next gate. The
  // restore starts early enough that it ends RESTORE_MARGIN cycles before the next edge.
  task automatic disturb();
    longint edge_cycle;
    longint written;
    longint due;
    foreach (model.sectors[i]) begin
      while (!(h.rd_gate === 1'b1)) @(negedge h.clk);
      edge_cycle = h.cycle;
      repeat (BROADCAST_CYCLES) @(negedge h.clk);
      written = h.cycle;
      overwrite(i);
      if (i + 1 < model.sectors.size()) begin
        due = edge_cycle + longint'(model.sectors[i+1].first - model.sectors[i].first) - RESTORE_MARGIN -
            (h.cycle - written);
        if (h.cycle >= due) h.fail("rt_zone_write: no time to restore the set before the next gate");
        while (h.cycle < due) @(negedge h.clk);
      end
      restore();
      if (i + 1 < model.sectors.size() &&
          h.cycle >= edge_cycle + longint'(model.sectors[i+1].first - model.sectors[i].first) - 40)
        h.fail("rt_zone_write: the set was restored too close to the next gate");
      while (h.rd_gate === 1'b1) @(negedge h.clk);
    end
  endtask

  initial begin
    wait (active);
    model.start_run(300000, run_dir);
    keep_rows({run_dir, "/rows.txt"});

    fork
      model.play_run();
      disturb();
      model.check_records("rt_zone_write", 60000);
    join
    model.read_forced();
    h.note($sformatf(
           "rt_zone_write: %0d sectors, %0d set overwrites, model OK %0d, delivered OK %0d, status mismatches %0d, field mismatches %0d, force-ends %0d",
           model.sectors.size(), overwrites, model.model_ok, model.delivered_ok,
           model.status_mismatches, model.field_mismatches, model.forced_count));
    if (model.status_mismatches != 0 || model.field_mismatches != 0) h.fail("records differ from the model");
    if (model.forced_count != 0) h.fail("force-ends during the run");
    rt.expect_quiet(2000);
    h.note("rt_zone_write: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_zone_write_tb test_rt_zone_write ();
