// Adaptation write-back, restore and software writes on one set

module rt_adapt_rules_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_adapt_rules");
    if (active) rt.active = 1'b1;
  end

  localparam int SET = 5;
  localparam logic [APB_ADDR_W-1:0] RESTORE = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] SW_WRITTEN = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] ADAPT_CTRL = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] PROGRAMMED = 16'h2000;
  localparam logic [APB_ADDR_W-1:0] WORKING = 16'h4000;
  localparam logic [63:0] SEED_PAYLOAD = 64'h52D7_00AD_A970_0001;
  localparam int SEED_SINGLE = 4401;
  localparam int SEED_PAIR = 4402;
  localparam int MID_GATE = 2500;
  localparam int SETTLE = 3000;

  // Steps and limits of rows 8 and 23, and their freeze bits
  localparam logic [127:0] ROW8 = 128'(9) | 128'(9) << 4 | 128'(127) << 10 | 128'(127) << 17;
  localparam logic [127:0] ROW8_FROZEN = ROW8 | 128'(3) << 8;
  localparam logic [127:0] ROW23 = 128'(10) | 128'(10) << 4;
  localparam logic [127:0] ROW23_FROZEN = ROW23 | 128'(3) << 8;

  logic [DATA_W-1:0] data[$];
  logic [127:0] programmed[32];
  int errors = 0;

  // Read one row of a copy
  task automatic read_row(input logic [APB_ADDR_W-1:0] base, input int row,
                          output logic [127:0] value);
    logic [31:0] word;
    for (int w = 0; w < 4; w++) begin
      h.read_ok(base + APB_ADDR_W'(16'h200 * SET + 16'h10 * row + 4 * w), word);
      value[32*w+:32] = word;
    end
  endtask

  // Compare the working copy of the adaptive rows with what the rules leave there
  task automatic expect_working(input string step, input logic [127:0] row4);
    logic [127:0] value;
    logic [127:0] want;
    int rows[$];
    rows = {4, 5, 6, 7, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21};
    foreach (rows[i]) begin
      read_row(WORKING, rows[i], value);
      want = (rows[i] == 4) ? row4 : programmed[rows[i]];
      if (value !== want) begin
        errors++;
        h.note($sformatf(
               "rt_adapt_rules: FAIL %s: working row %0d is 0x%032x, expected 0x%032x",
               step,
               rows[i],
               value,
               want
               ));
      end
    end
    h.note($sformatf("rt_adapt_rules: %s, working copy checked", step));
  endtask

  // Require no software-write mark on the set
  task automatic expect_unmarked(input string step);
    logic [31:0] marks;
    h.read_ok(SW_WRITTEN, marks);
    if (marks[SET] !== 1'b0) begin
      errors++;
      h.note($sformatf("rt_adapt_rules: FAIL %s: SW_WRITTEN 0x%08x", step, marks));
    end
  endtask

  initial begin
    logic [127:0] value;
    logic [127:0] row4_new;
    int moved_eq;
    int moved_det;

    wait (active);
    h.watchdog_limit = 2000000;
    h.reset(8);
    rt.program_set(SET, 1.5, 16'h1D2C);
    rt.zone_write(SET, 8, ROW8);
    rt.zone_write(SET, 23, ROW23);
    rt.load("code_23x152");
    rt.make_payload(SEED_PAYLOAD, data);
    rt.write_sector("adapt", SET, 16'hADA0, data);
    for (int r = 0; r < 32; r++) read_row(PROGRAMMED, r, programmed[r]);
    h.write_ok(ADAPT_CTRL, 32'h3);

    // Adapt over one gate and let the rows come back
    rt.render("single", $sformatf(
              "--bits-file %s/adapt.bits --ratio 1.5 --seed %0d --tail 200", rt.outdir, SEED_SINGLE
              ));
    rt.play("single", SET, 16'hADA1, 0, 24);
    rt.expect_record("single", 16'hADA1, rt.STATUS_OK, data);
    h.wait_cycles(SETTLE);
    moved_eq  = 0;
    moved_det = 0;
    for (int r = 4; r <= 21; r++) begin
      if (r > 7 && r < 12) continue;
      read_row(WORKING, r, value);
      if (value !== programmed[r]) begin
        if (r <= 7) moved_eq++;
        else moved_det++;
      end
    end
    h.note($sformatf(
           "rt_adapt_rules: after one gate %0d equalizer and %0d detector rows adapted",
           moved_eq,
           moved_det
           ));
    if (moved_eq == 0 || moved_det == 0) begin
      errors++;
      h.note("rt_adapt_rules: FAIL no adapted row came back to the working copy");
    end
    expect_unmarked("single gate");

    // Back-to-back gates: set RESTORE and freeze in the first gate, so the second gate reloads
    // the programmed copy and writes it back unchanged
    rt.render("pair", $sformatf(
              "--bits-file %s/adapt.bits --ratio 1.5 --next-ratio 1.5 --gap 80 --seed %0d --tail 200",
              rt.outdir,
              SEED_PAIR
              ));
    fork
      rt.play("pair", SET, 16'hADA2, 0, 24, 16'hADA3, 1'b1);
      begin
        wait (h.rd_gate);
        h.wait_cycles(MID_GATE);
        h.write_ok(RESTORE, 32'(1) << SET);
        rt.zone_write(SET, 8, ROW8_FROZEN);
        rt.zone_write(SET, 23, ROW23_FROZEN);
        h.note("rt_adapt_rules: RESTORE and freeze written in the first gate");
      end
    join
    rt.expect_record("restore_first", 16'hADA2, rt.STATUS_OK, data);
    rt.expect_record("restore_second", 16'hADA3, rt.STATUS_OK, data);
    h.wait_cycles(SETTLE);
    expect_working("restore", programmed[4]);
    h.write_ok(RESTORE, 32'h0);

    // Back-to-back gates, still frozen: a software write of row 4 in the first gate must reach
    // the second gate and survive both write-backs
    row4_new = programmed[4];
    row4_new[11:0] = row4_new[11:0] + 12'd1;
    fork
      rt.play("pair", SET, 16'hADA4, 0, 24, 16'hADA5, 1'b1);
      begin
        wait (h.rd_gate);
        h.wait_cycles(MID_GATE);
        rt.zone_write(SET, 4, row4_new);
        h.note("rt_adapt_rules: row 4 written in the first gate");
      end
    join
    rt.expect_record("write_first", 16'hADA4, rt.STATUS_OK, data);
    rt.expect_record("write_second", 16'hADA5, rt.STATUS_OK, data);
    h.wait_cycles(SETTLE);
    expect_working("software write", row4_new);
    expect_unmarked("software write");

    rt.expect_quiet(2000);
    if (errors != 0) h.fail($sformatf("rt_adapt_rules: %0d checks failed", errors));
    h.note("rt_adapt_rules: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_adapt_rules_tb test_rt_adapt_rules ();
