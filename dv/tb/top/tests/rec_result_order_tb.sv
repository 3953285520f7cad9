// Two recovery results that meet on the read stream

module rec_result_order_tb;
  import mk_pkg::*;

  // Run only when selected, on one reader or on two
  bit active = 1'b0;
  bit two_readers = 1'b0;
  string name = "rec_result_order";
  initial begin
    two_readers = h.selected("rec_tdmr_result_order");
    active = h.selected("rec_result_order") || two_readers;
    if (two_readers) name = "rec_tdmr_result_order";
    if (active) rt.active = 1'b1;
  end

  localparam int SET_FAST = 5;
  localparam real RATIO = 1.02;
  localparam real READER_DELAY = -0.75;
  localparam logic [15:0] SCRAMBLER = 16'h5A3C;
  localparam int JOB_LIMITS = 12;
  localparam int STATUS_DEADLINE = 2;
  localparam int STATE_HELD = 1;
  localparam int STATE_SETUP = 2;
  localparam int STATE_JOB = 3;
  localparam int STATE_RESULT = 4;
  localparam int CRC_BITS = 32;

  // Slot 0 is commanded this many cycles after slot 1, within 200 to 600
  localparam int COMMAND_GAP = 400;
  localparam int COMMAND_GAP_MIN = 200;
  localparam int COMMAND_GAP_MAX = 600;

  // TREADY high one cycle in five
  localparam int READY_PERIOD = 5;

  // A status beat can be queued only once data beat 508 has left the four-entry output FIFO, so a
  // slot must still read RESULT up to the cycle in which its own data beat 504 is taken
  localparam int RESULT_UNTIL_BEAT = 504;

  // Cycles between the status beat taken at the pins and a read that must see HELD
  localparam int HELD_MARGIN = 2;

  localparam int RESULT_LIMIT = 200000;
  localparam int QUIET_CYCLES = 20000;

  // Sectors, one per slot in handover order
  logic [TAG_W-1:0] tags[2] = '{16'hA100, 16'hA101};
  logic [63:0] payload_seeds[2] = '{64'h52D7_00A1_0000_0001, 64'h52D7_00A1_0000_0002};
  int channel_seeds[2] = '{8101, 8102};
  logic [DATA_W-1:0] payload[2][$];
  logic [DATA_W-1:0] first_pass[2][$];

  // Every RSTATUS read of the result phase
  typedef struct {
    int slot;
    longint start;
    longint stop;
    logic [31:0] value;
  } poll_t;
  poll_t polls[$];
  longint command_cycle[2];
  bit commanded[2];

  // Records of the result phase, as indices into h.rs_log
  int record_first[$];
  int record_status[$];
  int errors = 0;

  function automatic logic [APB_ADDR_W-1:0] slot_base(input int slot);
    return (slot == 0) ? rec.SLOT0 : rec.SLOT1;
  endfunction

  function automatic void error(input string text);
    errors++;
    h.note($sformatf("%s: ERROR %s", name, text));
  endfunction

  function automatic int ones(input logic [DATA_W-1:0] word);
    int count;
    count = 0;
    for (int i = 0; i < DATA_W; i++) count += int'(word[i]);
    return count;
  endfunction

  // Write, render and read one sector, which must end at its deadline and stay in its slot
  task automatic read_sector(input int slot);
    string sector;
    logic [DATA_W-1:0] beats[$];
    logic [DATA_W-1:0] status;
    sector = $sformatf("sector%0d", slot);
    rt.make_payload(payload_seeds[slot], payload[slot]);
    rt.write_sector(sector, SET_FAST, tags[slot], payload[slot]);
    if (two_readers) begin
      td.render(sector, $sformatf(
                "--ratio %0.4f --reader-delay %0.5f --seed %0d --tail 200",
                RATIO,
                READER_DELAY,
                channel_seeds[slot]
                ));
      td.program_delay(SET_FAST, sector);
      td.play(sector, SET_FAST, tags[slot]);
    end else begin
      rt.render(sector, $sformatf(
                "--bits-file %s/%s.bits --ratio %0.4f --seed %0d --tail 200",
                rt.outdir,
                sector,
                RATIO,
                channel_seeds[slot]
                ));
      rt.play(sector, SET_FAST, tags[slot], 0);
    end
    rec.next_record(sector, 200000, beats, status);
    if (status[15:0] !== tags[slot] || status[20] !== 1'b0)
      h.fail($sformatf("line record %s status beat 0x%016x", sector, status));
    if (int'(status[19:16]) != STATUS_DEADLINE)
      h.fail($sformatf(
             "line record %s has status %0d, not DEADLINE, so the case is not set up",
             sector,
             status[19:16]
             ));
    if (beats.size() != DATA_BEATS)
      h.fail($sformatf("line record %s has %0d data beats", sector, beats.size()));
    first_pass[slot] = beats;
  endtask

  // Read RSTATUS of a slot and keep it with the cycles around the access
  task automatic poll(input int slot);
    poll_t entry;
    entry.slot  = slot;
    entry.start = h.cycle;
    h.read_ok(slot_base(slot) + rec.RSTATUS, entry.value);
    entry.stop = h.cycle;
    if (commanded[slot]) polls.push_back(entry);
    else if (entry.value !== {tags[slot], 13'd0, 3'(STATE_HELD)})
      h.fail($sformatf("slot %0d reads 0x%08x before its command", slot, entry.value));
  endtask

  // Split the read stream from index first into records at their status beats
  function automatic void split_records(input int first);
    int start;
    record_first = {};
    record_status = {};
    start = first;
    for (int i = first; i < h.rs_log.size(); i++) begin
      if (h.rs_log[i].user || h.rs_log[i].last) begin
        record_first.push_back(start);
        record_status.push_back(i);
        start = i + 1;
      end
    end
  endfunction

  // Check one result record against the sector of the tag it carries
  task automatic check_record(input int index, input int slot);
    logic [DATA_W-1:0] status;
    int beats;
    int owner;
    int differing;
    int first_difference;
    int lower;
    string label;
    status = h.rs_log[record_status[index]].data;
    beats  = record_status[index] - record_first[index];
    label  = $sformatf("result %0d (tag 0x%04x)", index, status[15:0]);
    h.note($sformatf(
           "%s: %s, status %0d, recovery %0b, %0d data beats, %0d iterations, %0d globals, %0d corrected, energy %0d, status beat taken in cycle %0d",
           name,
           label,
           status[19:16],
           status[20],
           beats,
           status[31:24],
           status[23:21],
           status[47:32],
           status[63:48],
           h.rs_log[record_status[index]].cycle
           ));

    // Tag of the slot whose job finished in this place
    if (status[15:0] !== tags[slot])
      error($sformatf(
            "%s carries tag 0x%04x, expected 0x%04x of slot %0d",
            label,
            status[15:0],
            tags[slot],
            slot
            ));

    // Status beat fields of a result
    if (!(h.rs_log[record_status[index]].user && h.rs_log[record_status[index]].last))
      error($sformatf("%s status beat lacks TUSER or TLAST", label));
    if (status[20] !== 1'b1) error($sformatf("%s lacks the recovery flag", label));
    if (status[19:16] !== 4'd0)
      error($sformatf("%s has status %0d, expected OK", label, status[19:16]));
    if (status[63:48] !== 16'd0) error($sformatf("%s has energy %0d", label, status[63:48]));
    if (status[31:24] == 8'd0 || int'(status[31:24]) > JOB_LIMITS)
      error($sformatf("%s has %0d LDPC iterations, limit %0d", label, status[31:24], JOB_LIMITS));
    if (beats != DATA_BEATS) begin
      error($sformatf("%s has %0d data beats", label, beats));
      return;
    end

    // Data of the sector that carries this tag, and corrected bits against its first pass
    owner = (status[15:0] === tags[0]) ? 0 : (status[15:0] === tags[1]) ? 1 : slot;
    differing = 0;
    first_difference = -1;
    lower = 0;
    for (int k = 0; k < DATA_BEATS; k++) begin
      if (h.rs_log[record_first[index]+k].data !== payload[owner][k]) begin
        differing++;
        if (first_difference < 0) first_difference = k;
      end
      lower += ones(payload[owner][k] ^ first_pass[owner][k]);
    end
    if (differing != 0)
      error($sformatf(
            "%s differs from sector 0x%04x's payload in %0d data beats, first beat %0d (0x%016x, expected 0x%016x)",
            label,
            tags[owner],
            differing,
            first_difference,
            h.rs_log[record_first[index]+first_difference].data,
            payload[owner][first_difference]
            ));
    else h.note($sformatf("%s: %s equals sector 0x%04x's payload", name, label, tags[owner]));

    // The CRC bits are not on the stream, so they widen the bound by 32
    if (int'(status[47:32]) < lower || int'(status[47:32]) > lower + CRC_BITS)
      error($sformatf(
            "%s has %0d corrected bits, the first pass of sector 0x%04x differs in %0d data bits",
            label,
            status[47:32],
            tags[owner],
            lower
            ));
  endtask

  // Report the first of a slot's reads that break one rule, and how many do
  function automatic void report(input int slot, input int count, input string first);
    if (count != 0) error($sformatf("slot %0d: %s (%0d reads in all)", slot, first, count));
  endfunction

  // Check one slot's reads of the result phase against its own record
  task automatic check_slot(input int slot, input int index);
    int rank;
    int state;
    longint result_until;
    longint held_from;
    longint first_result;
    longint first_held;
    int bad_tag;
    int bad_order;
    int bad_result;
    int bad_held;
    string first_tag;
    string first_order;
    string first_result_text;
    string first_held_text;
    rank = 0;
    first_result = -1;
    first_held = -1;
    result_until = -1;
    held_from = -1;
    bad_tag = 0;
    bad_order = 0;
    bad_result = 0;
    bad_held = 0;
    if (index < record_status.size() && record_status[index] - record_first[index] == DATA_BEATS)
    begin
      result_until = h.rs_log[record_first[index]+RESULT_UNTIL_BEAT].cycle;
      held_from = h.rs_log[record_status[index]].cycle + HELD_MARGIN;
    end
    foreach (polls[i]) begin
      if (polls[i].slot != slot) continue;
      state = int'(polls[i].value[2:0]);
      if (polls[i].value[31:16] !== tags[slot] || polls[i].value[15:3] !== '0) begin
        if (bad_tag == 0)
          first_tag = $sformatf(
              "reads 0x%08x in cycle %0d, expected tag 0x%04x",
              polls[i].value,
              polls[i].stop,
              tags[slot]
          );
        bad_tag++;
      end

      // SETUP, JOB, RESULT and HELD follow in this order once
      case (state)
        STATE_SETUP: rank = (rank <= 1) ? 1 : -rank;
        STATE_JOB: rank = (rank <= 2) ? 2 : -rank;
        STATE_RESULT: rank = (rank <= 3) ? 3 : -rank;
        STATE_HELD: rank = (rank == 3 || rank == 4) ? 4 : -rank;
        default: rank = -rank;
      endcase
      if (rank <= 0) begin
        if (bad_order == 0)
          first_order = $sformatf(
              "reads state %0d in cycle %0d out of the order SETUP, JOB, RESULT, HELD",
              state,
              polls[i].stop
          );
        bad_order++;
        rank = -rank;
      end
      if (state == STATE_RESULT && first_result < 0) first_result = polls[i].start;
      if (state == STATE_HELD && first_held < 0) first_held = polls[i].start;

      // RESULT until its own status beat can have been queued, HELD after it was taken
      if (first_result >= 0 && result_until >= 0 && polls[i].stop <= result_until &&
          state != STATE_RESULT) begin
        if (bad_result == 0)
          first_result_text = $sformatf(
              "reads state %0d in cycle %0d while its result waits, its own data beat %0d is taken in cycle %0d",
              state,
              polls[i].start,
              RESULT_UNTIL_BEAT,
              result_until
          );
        bad_result++;
      end
      if (held_from >= 0 && polls[i].start >= held_from && state != STATE_HELD) begin
        if (bad_held == 0)
          first_held_text = $sformatf(
              "reads state %0d in cycle %0d, after its own status beat was taken in cycle %0d",
              state,
              polls[i].start,
              held_from - HELD_MARGIN
          );
        bad_held++;
      end
    end
    report(slot, bad_tag, first_tag);
    report(slot, bad_order, first_order);
    report(slot, bad_result, first_result_text);
    report(slot, bad_held, first_held_text);
    if (first_result < 0) error($sformatf("slot %0d never reads RESULT", slot));
    if (held_from < 0)
      error($sformatf("slot %0d has no result record of 512 data beats in its place", slot));
    h.note($sformatf(
           "%s: slot %0d commanded in cycle %0d, RESULT first read in cycle %0d, HELD first read in cycle %0d, own status beat taken in cycle %0d",
           name,
           slot,
           command_cycle[slot],
           first_result,
           first_held,
           (held_from < 0) ? -1 : held_from - HELD_MARGIN
           ));
  endtask

  initial begin
    logic [127:0] row;
    logic [31:0] value;
    logic [DATA_W-1:0] status;
    int base;
    int own_record[2];
    longint stream_first;
    longint stream_status;
    longint settle;
    bit job_after_start;
    bit result_during;

    wait (active);
    rec.test_name = name;
    if (two_readers) td.start();
    h.watchdog_limit = 400000;
    h.reset(8);
    rec.clear_settings();

    // Fast set whose deadline passes before the line pass ends
    rt.program_set(SET_FAST, RATIO, SCRAMBLER);
    row = '0;
    row[7:0] = 8'(rt.ITER_LIMIT);
    row[27:8] = 20'(rt.BUDGET);
    row[43:28] = 16'd1;
    row[59:44] = 16'd0;
    row[75:60] = 16'(rt.GLOBAL_COST);
    rt.zone_write(SET_FAST, 25, row);
    rt.load("code_23x152");

    // Hold 0xA100 in slot 0 and 0xA101 in slot 1
    for (int s = 0; s < 2; s++) read_sector(s);
    h.wait_cycles(10);
    for (int s = 0; s < 2; s++) begin
      h.read_expect(slot_base(s) + rec.RSTATUS, {tags[s], 13'd0, 3'(STATE_HELD)});
      h.read_expect(slot_base(s) + rec.RFIRST, 32'(STATUS_DEADLINE));
      rec.write_limits(s, 32'(JOB_LIMITS));
    end
    h.note($sformatf("%s: both sectors held after DEADLINE, RLIMITS %0d written", name, JOB_LIMITS
           ));

    // Throttle the stream, then command slot 1 and, COMMAND_GAP cycles later, slot 0
    base = h.rs_log.size();
    if (base != rt.rs_taken) h.fail("read-stream beats arrived after the line records");
    h.rs_ready_period = READY_PERIOD;
    h.rs_ready_mode = 2;
    commanded = '{1'b0, 1'b0};
    command_cycle[1] = h.cycle;
    rec.command(rec.SLOT1, rec.CMD_REDECODE_LIMITS, rec.ERR_NONE);
    commanded[1] = 1'b1;
    while (h.cycle < command_cycle[1] + COMMAND_GAP) begin
      poll(0);
      poll(1);
    end
    command_cycle[0] = h.cycle;
    rec.command(rec.SLOT0, rec.CMD_REDECODE_LIMITS, rec.ERR_NONE);
    commanded[0] = 1'b1;
    if (command_cycle[0] - command_cycle[1] < COMMAND_GAP_MIN ||
        command_cycle[0] - command_cycle[1] > COMMAND_GAP_MAX)
      h.fail($sformatf(
             "slot 0 commanded %0d cycles after slot 1", command_cycle[0] - command_cycle[1]));
    h.note($sformatf(
           "%s: slot 1 commanded in cycle %0d, slot 0 in cycle %0d",
           name,
           command_cycle[1],
           command_cycle[0]
           ));

    // Poll both slots until two status beats have been taken, and a little longer
    split_records(base);
    while (record_status.size() < 2 && h.cycle < command_cycle[0] + RESULT_LIMIT) begin
      poll(0);
      poll(1);
      split_records(base);
    end
    settle = h.cycle + 40;
    while (h.cycle < settle) begin
      poll(0);
      poll(1);
    end
    split_records(base);
    h.note($sformatf(
           "%s: %0d records after the commands, %0d RSTATUS reads",
           name,
           record_status.size(),
           polls.size()
           ));
    if (record_status.size() == 0)
      h.fail($sformatf("no result record in %0d cycles", RESULT_LIMIT));

    // The case needs slot 0's job to end while the first result is on the stream
    stream_first = h.rs_log[record_first[0]].cycle;
    stream_status = h.rs_log[record_status[0]].cycle;
    job_after_start = 1'b0;
    result_during = 1'b0;
    foreach (polls[i]) begin
      if (polls[i].slot != 0) continue;
      if ((polls[i].value[2:0] == 3'(STATE_JOB) || polls[i].value[2:0] == 3'(STATE_SETUP)) &&
          polls[i].start >= stream_first)
        job_after_start = 1'b1;
      if (polls[i].value[2:0] == 3'(STATE_RESULT) && polls[i].stop < stream_status)
        result_during = 1'b1;
    end
    if (!job_after_start || !result_during || record_status[0] - record_first[0] != DATA_BEATS)
      h.fail($sformatf(
             "the stimulus did not create the overlap: slot 0 in JOB after the first result began %0b, in RESULT before its status beat %0b, %0d data beats",
             job_after_start,
             result_during,
             record_status[0] - record_first[0]
             ));
    h.note($sformatf(
           "%s: overlap created, the first result streams from cycle %0d to %0d while slot 0's job finishes",
           name,
           stream_first,
           stream_status
           ));

    // Results leave in the order in which their jobs finished, and a result is never placed
    // inside another record. Slot 1's result is on the stream before slot 0's job ends, so slot
    // 1's result must come first and slot 0's second.
    own_record = '{1, 0};
    if (record_status.size() != 2)
      error($sformatf("%0d result records, expected 2", record_status.size()));
    for (int r = 0; r < record_status.size() && r < 2; r++) check_record(r, (r == 0) ? 1 : 0);
    for (int s = 0; s < 2; s++) check_slot(s, own_record[s]);

    // Each held sector's tag exactly once
    for (int s = 0; s < 2; s++) begin
      int count;
      count = 0;
      foreach (record_status[r]) count += int'(h.rs_log[record_status[r]].data[15:0] === tags[s]);
      if (count != 1) error($sformatf("tag 0x%04x comes in %0d results", tags[s], count));
    end

    // Latest job of each slot in RFIRST, against its own record
    for (int s = 0; s < 2; s++) begin
      h.read_ok(slot_base(s) + rec.RFIRST, value);
      if (own_record[s] < record_status.size())
        status = h.rs_log[record_status[own_record[s]]].data;
      else status = '0;
      if (value[3:0] != 4'(STATUS_DEADLINE) || value[7:4] != 4'd0 || value[15:8] != status[31:24] ||
          value[18:16] != status[23:21] || value[19] != 1'b1 || value[31:20] != '0)
        error($sformatf(
              "slot %0d RFIRST 0x%08x, its own result's status beat 0x%016x", s, value, status));
    end

    // No third record
    rt.rs_taken = (record_status.size() != 0) ? record_status[$] + 1 : base;
    repeat (QUIET_CYCLES) @(negedge h.clk);
    if (h.rs_log.size() != rt.rs_taken)
      error($sformatf("%0d read-stream beats after the second result", h.rs_log.size() - rt.rs_taken
            ));
    h.read_expect(rec.FORCED, '0);

    if (errors != 0) h.fail($sformatf("%s: %0d errors, see the lines above", name, errors));
    h.note($sformatf("%s: PASS", name));
    $finish;
  end

endmodule

bind mk_tb_top rec_result_order_tb test_rec_result_order ();
