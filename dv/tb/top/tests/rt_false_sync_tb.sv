// False sync marks in the preamble

module rt_false_sync_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_false_sync");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_NARROW = 6;
  localparam int SET_WIDE = 7;
  localparam logic [15:0] SCRAMBLER_NARROW = 16'h1D2C;
  localparam logic [15:0] SCRAMBLER_WIDE = 16'h2E3D;
  localparam logic [63:0] SEED_PAYLOAD_BEFORE = 64'h52D7_0010_FA15_0001;
  localparam logic [63:0] SEED_PAYLOAD_INSIDE = 64'h52D7_0011_FA15_0002;
  localparam int SEED_CHANNEL_BEFORE = 15101;
  localparam int SEED_CHANNEL_INSIDE = 14301;
  localparam logic [63:0] SEED_PAYLOAD_ALONE = 64'h52D7_0012_FA15_0003;
  localparam int SEED_CHANNEL_ALONE = 14302;
  localparam logic [63:0] SEED_PAYLOAD_EARLY = 64'h52D7_0013_FA15_0004;
  localparam int SEED_CHANNEL_EARLY = 15102;

  // Gate positions of the true SM1 end and of each false mark's end
  localparam int TRUE_END = 175;
  localparam int BEFORE_END = 151;
  localparam int INSIDE_END = 143;

  // The wide set opens the window a full SM1 plus margin ahead of the true mark and closes
  // it where the standard window closes
  localparam int WIDE_START = 135;
  localparam int WIDE_LEN = 56;

  // Mark bit flipped in every false mark
  localparam int FLIP_BIT = 5;

  // True SM1 bits flipped in the control, one more than the tolerance
  localparam logic [31:0] TRUE_DAMAGE = 32'h0008_0804;

  // The timing loop acquires on the first 96 bits of the gate
  localparam int ACQUISITION_BITS = 96;

  int narrow_start;

  // Mismatches between SM1 and the written bits ending at written bit last
  function automatic int mismatches(input bit media[$], input int last);
    int count;
    count = 0;
    for (int i = 0; i < rt.SM1_LEN; i++) begin
      if (media[last-rt.SM1_LEN+1+i] != rt.SM1_PATTERN[i]) count++;
    end
    return count;
  endfunction

  // Overwrite the written preamble with SM1 ending at gate position mark_end, one bit wrong,
  // and flip the true SM1 bits set in damage
  task automatic plant_mark(input string name, input int mark_end, input logic [31:0] damage);
    string path;
    string line;
    int fd;
    int count;
    int value;
    int counts[$];
    bit media[$];
    int first;
    int offset;

    // Read the saved o_wr_bits
    path = {rt.outdir, "/", name, ".bits"};
    fd   = $fopen(path, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s", path));
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %h", count, value) != 2) h.fail($sformatf("unparsed line: %s", line));
      counts.push_back(count);
      for (int b = 0; b < count; b++) media.push_back(value[b]);
    end
    $fclose(fd);

    // Require the 2T preamble and a clean SM1 where the format puts them
    if (media.size() < rt.PRE_LEN + rt.SM1_LEN) h.fail($sformatf("%s is too short", path));
    for (int i = 2; i < rt.PRE_LEN; i++) begin
      if (media[i] == media[i-2]) h.fail($sformatf("%s preamble breaks at bit %0d", path, i));
    end
    if (mismatches(media, rt.PRE_LEN + rt.SM1_LEN - 1) != 0)
      h.fail($sformatf(
             "%s has no clean SM1 at bits %0d..%0d", path, rt.PRE_LEN, rt.PRE_LEN + rt.SM1_LEN - 1
             ));

    // Place the mark inside the preamble and past the acquisition bits
    first = mark_end + rt.PRE_GATE_BITS - rt.SM1_LEN + 1;
    if (first < rt.PRE_GATE_BITS + ACQUISITION_BITS || first + rt.SM1_LEN > rt.PRE_LEN)
      h.fail($sformatf(
             "false mark at bits %0d..%0d leaves the preamble tail", first, first + rt.SM1_LEN - 1
             ));
    for (int i = 0; i < rt.SM1_LEN; i++) media[first+i] = rt.SM1_PATTERN[i] ^ (i == FLIP_BIT);
    if (mismatches(media, first + rt.SM1_LEN - 1) != 1)
      h.fail($sformatf("false mark in %s does not carry exactly one error", name));
    if (mismatches(media, rt.PRE_LEN + rt.SM1_LEN - 1) != 0)
      h.fail($sformatf("false mark in %s touched the true SM1", name));
    for (int i = 0; i < rt.SM1_LEN; i++) media[rt.PRE_LEN+i] ^= damage[i];
    if (mismatches(
            media, rt.PRE_LEN + rt.SM1_LEN - 1
        ) != $countones(
            damage & 32'((64'd1 << rt.SM1_LEN) - 1)
        ))
      h.fail($sformatf("true SM1 of %s not damaged as asked", name));

    // List every match within the tolerance up to the end of both windows
    for (int last = rt.SM1_LEN - 1; last < rt.PRE_GATE_BITS + WIDE_START + WIDE_LEN; last++) begin
      count = mismatches(media, last);
      if (count <= rt.SM1_TOL) begin
        h.note($sformatf(
               "rt: %s SM1 match ending at gate position %0d, %0d mismatches",
               name,
               last - rt.PRE_GATE_BITS,
               count
               ));
        if (last != first + rt.SM1_LEN - 1 && last != rt.PRE_LEN + rt.SM1_LEN - 1)
          h.fail($sformatf("%s has a stray SM1 match at written bit %0d", name, last));
      end
    end

    // Write the edited bits back with the same cycle counts
    fd = $fopen(path, "w");
    if (fd == 0) h.fail($sformatf("cannot write %s", path));
    $fdisplay(
        fd,
        "# o_wr_bits of sector %s with SM1 at bits %0d..%0d, mark bit %0d flipped, true SM1 bits 0x%06x flipped",
        name, first, first + rt.SM1_LEN - 1, FLIP_BIT, damage[23:0]);
    offset = 0;
    foreach (counts[k]) begin
      value = 0;
      for (int b = 0; b < counts[k]; b++) value[b] = media[offset+b];
      $fdisplay(fd, "%0d %02x", counts[k], value[7:0]);
      offset += counts[k];
    end
    $fclose(fd);
    h.note($sformatf(
           "rt: %s false SM1 planted at written bits %0d..%0d (gate positions %0d..%0d)",
           name,
           first,
           first + rt.SM1_LEN - 1,
           first - rt.PRE_GATE_BITS,
           mark_end
           ));
  endtask

  // Take the next record and require sync found with the data wrong
  task automatic expect_misframed(input string name, input logic [TAG_W-1:0] tag,
                                  input logic [DATA_W-1:0] data[$], input int limit = 200000);
    int waited;
    int end_index;
    int status;
    int wrong;
    logic [DATA_W-1:0] word;

    // Find the status beat
    waited = 0;
    end_index = -1;
    while (end_index < 0) begin
      for (int i = rt.rs_taken; i < h.rs_log.size(); i++) begin
        if (h.rs_log[i].user || h.rs_log[i].last) begin
          end_index = i;
          break;
        end
      end
      if (end_index >= 0) break;
      @(negedge h.clk);
      waited++;
      if (waited > limit) h.fail($sformatf("record %s did not arrive in %0d cycles", name, limit));
    end

    // Require a full record with a failure status and wrong data
    word   = h.rs_log[end_index].data;
    status = int'(word[19:16]);
    if (!(h.rs_log[end_index].user && h.rs_log[end_index].last) || word[15:0] !== tag)
      h.fail($sformatf("record %s status beat 0x%016x, expected tag 0x%04x", name, word, tag));
    if (status == rt.STATUS_OK || status > 3)
      h.fail($sformatf("record %s has status %0d, expected ITER, DEADLINE or CRC", name, status));
    if (end_index - rt.rs_taken != data.size())
      h.fail(
          $sformatf(
          "record %s has %0d data beats, expected %0d", name, end_index - rt.rs_taken, data.size()
          ));
    wrong = 0;
    for (int k = 0; k < data.size(); k++) begin
      if (h.rs_log[rt.rs_taken+k].data !== data[k]) wrong++;
    end
    if (wrong == 0) h.fail($sformatf("record %s matches the payload", name));
    rt.rs_taken = end_index + 1;
    h.note($sformatf(
           "rt: record %s misframed as expected, status %0d, %0d of %0d beats wrong",
           name,
           status,
           wrong,
           data.size()
           ));
  endtask

  // Write a sector, plant the false mark, render it and read it back
  task automatic round_trip(input string name, input int set, input int mark_end,
                            input logic [15:0] tag, input logic [63:0] payload_seed,
                            input int channel_seed, input logic [31:0] damage = '0);
    logic [DATA_W-1:0] data[$];
    logic [DATA_W-1:0] none[$];
    int set_start;
    set_start = (set == SET_WIDE) ? WIDE_START : narrow_start;
    rt.make_payload(payload_seed, data);
    rt.write_sector(name, set, tag, data);
    plant_mark(name, mark_end, damage);
    rt.render(
        name, $sformatf(
        "--bits-file %s/%s.bits --ratio 1.5 --seed %0d --tail 200", rt.outdir, name, channel_seed));
    rt.play(name, set, tag, 0);
    if (damage == '0) rt.expect_record(name, tag, rt.STATUS_OK, data);
    else if (mark_end < set_start) rt.expect_record(name, tag, rt.STATUS_NOSYNC, none, 20000);
    else expect_misframed(name, tag, data);
  endtask

  initial begin
    logic [127:0] row;

    wait (active);

    h.watchdog_limit = 600000;
    h.reset(8);
    rt.program_set(SET_NARROW, 1.5, SCRAMBLER_NARROW);
    rt.program_set(SET_WIDE, 1.5, SCRAMBLER_WIDE);

    // Widen the window of the second set
    row = '0;
    row[5:0] = 6'd8;
    row[79:64] = 16'(WIDE_START);
    row[95:80] = 16'(WIDE_LEN);
    row[103:96] = 8'(rt.SYNC_MARGIN);
    row[107:104] = 4'(rt.SM1_TOL);
    row[111:108] = 4'(rt.SM1_TOL);
    rt.zone_write(SET_WIDE, ZROW_MARKS, row);

    // Check each case against the window it runs in
    narrow_start = rt.PRE_LEN + rt.SM1_LEN - 1 - rt.PRE_GATE_BITS - rt.SYNC_MARGIN;
    if (BEFORE_END >= narrow_start || TRUE_END < narrow_start ||
        TRUE_END >= narrow_start + rt.SYNC_LEN)
      h.fail("before-window case does not fit the standard window");
    if (INSIDE_END < WIDE_START || TRUE_END >= WIDE_START + WIDE_LEN ||
        TRUE_END > INSIDE_END + rt.SYNC_MARGIN + rt.SM1_LEN)
      h.fail("inside-window case does not fit the wide window and tentative span");
    rt.load("code_23x152");

    // A false mark that ends before the window opens is ignored
    round_trip("before_window", SET_NARROW, BEFORE_END, 16'hFA01, SEED_PAYLOAD_BEFORE,
               SEED_CHANNEL_BEFORE);

    // A false mark inside the window is replaced by the true SM1
    round_trip("inside_window", SET_WIDE, INSIDE_END, 16'hFA02, SEED_PAYLOAD_INSIDE,
               SEED_CHANNEL_INSIDE);

    // Controls with the true SM1 out of tolerance, so only the false mark can frame the sector.
    // The first case passes even if framing takes its false mark, because the true SM1 still
    // lies in that mark's tentative span, so its control must end without sync.
    round_trip("before_window_alone", SET_NARROW, BEFORE_END, 16'hFA03, SEED_PAYLOAD_EARLY,
               SEED_CHANNEL_EARLY, TRUE_DAMAGE);
    round_trip("inside_window_alone", SET_WIDE, INSIDE_END, 16'hFA04, SEED_PAYLOAD_ALONE,
               SEED_CHANNEL_ALONE, TRUE_DAMAGE);

    rt.expect_quiet(2000);
    h.note("rt_false_sync: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_false_sync_tb test_rt_false_sync ();
