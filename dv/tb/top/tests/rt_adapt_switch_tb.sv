// Zone switch between back-to-back gates with adaptation on

module rt_adapt_switch_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_adapt_switch");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_FIRST = 7;
  localparam int SET_SECOND = 9;
  localparam logic [APB_ADDR_W-1:0] ADAPT_CTRL = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] PROGRAMMED = 16'h2000;
  localparam logic [APB_ADDR_W-1:0] WORKING = 16'h4000;
  localparam logic [63:0] SEED_PAYLOAD = 64'h52D7_00AD_5717_0001;
  localparam int SEED_PAIR = 4411;
  localparam int SETTLE = 3000;

  // Steps and limits of rows 8 and 23; the second set is frozen
  localparam logic [127:0] ROW8 = 128'(9) | 128'(9) << 4 | 128'(127) << 10 | 128'(127) << 17;
  localparam logic [127:0] ROW23 = 128'(10) | 128'(10) << 4;
  localparam logic [127:0] ROW8_FROZEN = ROW8 | 128'(3) << 8;
  localparam logic [127:0] ROW23_FROZEN = ROW23 | 128'(3) << 8;

  logic [DATA_W-1:0] data[$];
  int errors = 0;

  // Read one row of a copy
  task automatic read_row(input logic [APB_ADDR_W-1:0] base, input int set, input int row,
                          output logic [127:0] value);
    logic [31:0] word;
    for (int w = 0; w < 4; w++) begin
      h.read_ok(base + APB_ADDR_W'(16'h200 * set + 16'h10 * row + 4 * w), word);
      value[32*w+:32] = word;
    end
  endtask

  initial begin
    logic [127:0] value;
    logic [127:0] programmed;
    int moved;
    int rows[$];

    wait (active);
    h.watchdog_limit = 1000000;
    h.reset(8);
    rt.program_set(SET_FIRST, 1.5, 16'h1D2C);
    rt.program_set(SET_SECOND, 1.5, 16'h1D2C);
    rt.zone_write(SET_FIRST, 8, ROW8);
    rt.zone_write(SET_FIRST, 23, ROW23);
    rt.zone_write(SET_SECOND, 8, ROW8_FROZEN);
    rt.zone_write(SET_SECOND, 23, ROW23_FROZEN);
    rt.load("code_23x152");
    rt.make_payload(SEED_PAYLOAD, data);
    rt.write_sector("switch", SET_FIRST, 16'h5A70, data);
    h.write_ok(ADAPT_CTRL, 32'h3);

    // Read the sector on the first set, then at once on the second
    rt.render("pair", $sformatf(
              "--bits-file %s/switch.bits --ratio 1.5 --next-ratio 1.5 --gap 80 --seed %0d --tail 200",
              rt.outdir,
              SEED_PAIR
              ));
    rt.play("pair", SET_FIRST, 16'h5A71, 0, 24, 16'h5A72, 1'b1, SET_SECOND);
    rt.expect_record("first_set", 16'h5A71, rt.STATUS_OK, data);
    rt.expect_record("second_set", 16'h5A72, rt.STATUS_OK, data);
    h.wait_cycles(SETTLE);

    // The first set's adapted rows land, since the next gate selected another set
    rows  = {4, 5, 6, 7, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21};
    moved = 0;
    foreach (rows[i]) begin
      read_row(PROGRAMMED, SET_FIRST, rows[i], programmed);
      read_row(WORKING, SET_FIRST, rows[i], value);
      if (value !== programmed) moved++;
    end
    h.note($sformatf("rt_adapt_switch: %0d adaptive rows of set %0d adapted", moved, SET_FIRST));
    if (moved == 0) begin
      errors++;
      h.note("rt_adapt_switch: FAIL the first set's write-back did not land");
    end

    // The frozen second set loaded its own programmed rows and wrote them back unchanged
    foreach (rows[i]) begin
      read_row(PROGRAMMED, SET_SECOND, rows[i], programmed);
      read_row(WORKING, SET_SECOND, rows[i], value);
      if (value !== programmed) begin
        errors++;
        h.note($sformatf(
               "rt_adapt_switch: FAIL set %0d working row %0d is 0x%032x, programmed 0x%032x",
               SET_SECOND,
               rows[i],
               value,
               programmed
               ));
      end
    end

    rt.expect_quiet(2000);
    if (errors != 0) h.fail($sformatf("rt_adapt_switch: %0d checks failed", errors));
    h.note("rt_adapt_switch: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_adapt_switch_tb test_rt_adapt_switch ();
