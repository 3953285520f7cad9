// Erased-bit counts and the erasure statistics FIFO

module rt_erase_stat_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_erase_stat");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_ERASE = 6;
  localparam logic [15:0] SCRAMBLER = 16'h1D2C;
  localparam logic [63:0] SEED_PAYLOAD = 64'h52D7_00E5_7A70_0001;
  localparam int SEED_EVENTS = 3171;
  localparam int SEED_CLEAN = 3172;
  localparam logic [15:0] TAG_EVENTS = 16'hE500;
  localparam logic [15:0] TAG_CLEAN = 16'hE5C0;
  localparam logic [15:0] TAG_TRUNC = 16'hE5D0;
  localparam logic [15:0] TAG_FILL = 16'hE600;

  // Registers
  localparam logic [APB_ADDR_W-1:0] ERRORS = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] IRQ_STATUS = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] ERASE_STAT = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] ERASE_LEVEL = 16'h0084;
  localparam int ERASE_OVERFLOW = 10;
  localparam int ERASE_READY = 11;
  localparam int FIFO_DEPTH = 16;

  // Events in the codeword of the first gate, in bits from the gate
  localparam int CW_OFFSET = 176;
  localparam int DROP_BIT = CW_OFFSET + 12000;
  localparam int DROP_BITS = 150;
  localparam int TA_BIT = CW_OFFSET + 26000;
  localparam int TA_BITS = 60;

  // Detector fields
  localparam int AGC_TARGET = 50;
  localparam int TA_THRESHOLD = 112;
  localparam int TA_COUNT = 1;
  localparam int DROP_THRESHOLD = 64;
  localparam int DROP_COUNT = 2;
  localparam int PRE = 1;
  localparam int POST = 2;

  // A gate that falls this many words after its start ends inside the codeword
  localparam int TRUNC_WORDS = 3000;

  function automatic logic [127:0] cond_row();
    logic [127:0] row;
    row = '0;
    row[15:8] = 8'(rt.ASYM);
    row[23:16] = 8'(rt.AGC_GAIN0);
    row[30:24] = 7'(AGC_TARGET);
    row[47:40] = 8'(TA_THRESHOLD);
    row[55:48] = 8'(DROP_THRESHOLD);
    row[56] = 1'b1;
    row[57] = 1'b1;
    row[59:58] = 2'(TA_COUNT);
    row[61:60] = 2'(DROP_COUNT);
    row[63:62] = 2'(PRE);
    row[71:64] = 8'(POST);
    return row;
  endfunction

  // Run the read chain model on a rendered gate and take its erased-bit count
  task automatic model_count(input string name, output int count);
    string result_path;
    string line;
    int fd;
    int gate;
    logic [15:0] tag;

    result_path = {rt.outdir, "/", name, ".model"};
    rt.run_read_chain(name, rt.played_first, rt.played_last, rt.played_set, rt.played_tag, "",
                      result_path);

    fd = $fopen(result_path, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s", result_path));
    count = -1;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 11 || line.substr(0, 10) != "erase gate ") continue;
      if ($sscanf(line, "erase gate %d tag 0x%h count %d", gate, tag, count) != 3)
        h.fail($sformatf("unparsed model line: %s", line));
    end
    $fclose(fd);
    if (count < 0) h.fail($sformatf("the model gives no erasure entry for %s", name));
    h.note($sformatf("rt_erase_stat: model count of %s is %0d", name, count));
  endtask

  // Wait for the next status beat on the read stream
  task automatic next_status(input string name, output logic [DATA_W-1:0] status);
    int waited;
    waited = 0;
    forever begin
      for (int i = rt.rs_taken; i < h.rs_log.size(); i++) begin
        if (h.rs_log[i].user) begin
          status = h.rs_log[i].data;
          rt.rs_taken = i + 1;
          h.note($sformatf(
                 "rt_erase_stat: record %s tag 0x%04x status %0d", name, status[15:0], status[19:16]
                 ));
          return;
        end
      end
      @(negedge h.clk);
      waited++;
      if (waited > 200000) h.fail($sformatf("record %s did not arrive", name));
    end
  endtask

  // Pop one entry and compare it
  task automatic expect_entry(input logic [15:0] tag, input int count);
    logic [31:0] value;
    h.read_ok(ERASE_STAT, value);
    if (!value[31] || value[15:0] !== tag || int'(value[30:16]) != count)
      h.fail($sformatf(
             "ERASE_STAT 0x%08x, expected VALID, tag 0x%04x and count %0d", value, tag, count));
  endtask

  initial begin
    logic [DATA_W-1:0] data[$];
    logic [DATA_W-1:0] status;
    logic [31:0] value;
    int events_count;
    int clean_count;

    wait (active);
    h.watchdog_limit = 4000000;
    h.reset(8);
    rt.program_set(SET_ERASE, 1.5, SCRAMBLER);
    rt.zone_write(SET_ERASE, ZROW_COND, cond_row());
    rt.load("code_23x152");

    // Check the empty FIFO
    h.note("rt_erase_stat: empty FIFO");
    h.read_expect(ERASE_LEVEL, '0);
    h.read_expect(ERASE_STAT, '0);
    h.read_expect(IRQ_STATUS, '0, 32'(1 << ERASE_READY));
    h.write_err(ERASE_LEVEL, '0);

    // Render a sector with a drop-out and an asperity, and a clean one
    rt.make_payload(SEED_PAYLOAD, data);
    rt.write_sector("events", SET_ERASE, TAG_EVENTS, data);
    rt.render("events", $sformatf(
              "--bits-file %s/events.bits --ratio 1.5 --seed %0d --tail 200 --dropout 1:%0d:%0d:0.9 --asperity 1:%0d:%0d:3:2000",
              rt.outdir,
              SEED_EVENTS,
              DROP_BIT,
              DROP_BITS,
              TA_BIT,
              TA_BITS
              ));
    rt.render("clean", $sformatf(
              "--bits-file %s/events.bits --ratio 1.5 --seed %0d --tail 200", rt.outdir, SEED_CLEAN
              ));

    // One entry per gate, compared with the model
    h.note("rt_erase_stat: sector with a drop-out and an asperity");
    rt.play("events", SET_ERASE, TAG_EVENTS, 0);
    model_count("events", events_count);
    if (events_count == 0)
      h.fail("the model flags no bit of the events sector, so it shows nothing");
    next_status("events", status);
    h.read_expect(ERASE_LEVEL, 32'd1);
    h.read_expect(IRQ_STATUS, 32'(1 << ERASE_READY), 32'(1 << ERASE_READY));
    expect_entry(TAG_EVENTS, events_count);
    h.read_expect(ERASE_LEVEL, '0);
    h.read_expect(ERASE_STAT, '0);
    h.read_expect(IRQ_STATUS, '0, 32'(1 << ERASE_READY));

    h.note("rt_erase_stat: clean sector");
    rt.play("clean", SET_ERASE, TAG_CLEAN, 0);
    model_count("clean", clean_count);
    next_status("clean", status);
    expect_entry(TAG_CLEAN, clean_count);

    // A gate that falls inside the codeword makes no entry
    h.note("rt_erase_stat: truncated gate");
    rt.play("events", SET_ERASE, TAG_TRUNC, TRUNC_WORDS);
    next_status("trunc", status);
    h.wait_cycles(200);
    h.read_expect(ERASE_LEVEL, '0);

    // Fill the FIFO and one more, which is dropped and flagged
    h.note("rt_erase_stat: seventeen entries without a read");
    h.write_ok(ERRORS, 32'(1 << ERASE_OVERFLOW));
    h.read_expect(ERRORS, '0, 32'(1 << ERASE_OVERFLOW));
    for (int k = 0; k <= FIFO_DEPTH; k++) begin
      rt.play("events", SET_ERASE, TAG_FILL + 16'(k), 0);
      next_status($sformatf("fill%0d", k), status);
      if (k == FIFO_DEPTH - 1) h.read_expect(ERRORS, '0, 32'(1 << ERASE_OVERFLOW));
    end
    h.read_expect(ERASE_LEVEL, 32'(FIFO_DEPTH));
    h.read_expect(ERRORS, 32'(1 << ERASE_OVERFLOW), 32'(1 << ERASE_OVERFLOW));

    // Pop in gate order, the dropped entry never appears
    for (int k = 0; k < FIFO_DEPTH; k++) begin
      expect_entry(TAG_FILL + 16'(k), events_count);
      h.read_expect(ERASE_LEVEL, 32'(FIFO_DEPTH - 1 - k));
    end
    h.read_expect(ERASE_STAT, '0);
    h.write_ok(ERRORS, 32'(1 << ERASE_OVERFLOW));
    h.read_expect(ERRORS, '0, 32'(1 << ERASE_OVERFLOW));

    // Reset empties the FIFO
    h.note("rt_erase_stat: reset with an entry held");
    rt.play("clean", SET_ERASE, TAG_CLEAN + 16'd1, 0);
    next_status("before_reset", status);
    h.read_expect(ERASE_LEVEL, 32'd1);
    h.reset(8);
    h.read_expect(ERASE_LEVEL, '0);
    h.read_expect(ERASE_STAT, '0);

    h.note("rt_erase_stat: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_erase_stat_tb test_rt_erase_stat ();
