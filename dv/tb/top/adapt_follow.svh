// Working copy of an adaptation run against the model

// Write value to ADAPT_CTRL (at addr) after the first gate of the run, then compare the adaptive
// rows of set's working copy with the model settle cycles after every gate falls
task automatic follow_gates(input string name, input int set, input int settle,
                            input logic [APB_ADDR_W-1:0] addr, input logic [31:0] value,
                            inout int mismatches, inout int checked);
  longint fall_cycle;
  int landed;
  foreach (model.sectors[i]) begin
    while (!(h.rd_gate === 1'b1)) @(negedge h.clk);
    while (h.rd_gate === 1'b1) @(negedge h.clk);
    fall_cycle = h.cycle;
    if (i == 0) begin
      h.write_ok(addr, value);
      h.note($sformatf("%s: ADAPT_CTRL set after the first gate", name));
    end
    while (h.cycle < fall_cycle + settle) @(negedge h.clk);

    // Compare the adapted rows of this gate
    landed = model.apply_writebacks(i);
    model.check_working(name, set, mismatches);
    checked += $size(model.ADAPTIVE_ROWS);
    h.note($sformatf(
           "%s: gate %0d wrote back %0d rows in the model, working copy compared", name, i, landed
           ));
    if (i + 1 < model.sectors.size() &&
        h.cycle >= fall_cycle + longint'(model.sectors[i+1].first - model.sectors[i].last))
      h.fail($sformatf("%s: the working copy was read after the next gate rose", name));
  end
endtask

// Error energy of the first and the last decoded gate after the first whose energy the model
// knows, or -1
function automatic void energy_span(output int first_energy, output int last_energy);
  first_energy = -1;
  last_energy  = -1;
  foreach (model.sectors[i]) begin
    if (i == 0 || !model.sectors[i].energy_known || model.sectors[i].status > model.STATUS_CRC)
      continue;
    if (first_energy < 0) first_energy = model.sectors[i].energy;
    last_energy = model.sectors[i].energy;
  end
endfunction

// Report the run and fail on a record or row that differs from the model, or on a force-end
task automatic judge_run(input string name, input int mismatches, input int checked);
  model.read_forced();
  h.note($sformatf(
         "%s: %0d sectors, model OK %0d, delivered OK %0d, status mismatches %0d, field mismatches %0d, rows compared %0d, row mismatches %0d, force-ends %0d",
         name,
         model.sectors.size(),
         model.model_ok,
         model.delivered_ok,
         model.status_mismatches,
         model.field_mismatches,
         checked,
         mismatches,
         model.forced_count
         ));
  if (model.status_mismatches != 0 || model.field_mismatches != 0 || mismatches != 0)
    h.fail($sformatf("%s: records or working rows differ from the model", name));
  if (model.forced_count != 0) h.fail($sformatf("%s: force-ends during the run", name));
endtask
