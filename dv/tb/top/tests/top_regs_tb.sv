// Register map test through the top

module top_regs_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("top_regs");
  end

  typedef struct {
    int unsigned   offset;
    string access;
    logic [31:0]   reset_value;
    logic [31:0]   wmask;
    string         name;
  } reg_line_t;

  localparam logic [15:0] UNMAPPED[14] = '{
      16'h0002,
      16'h0102,
      16'h0100,
      16'h0FFC,
      16'h1020,
      16'h1FFC,
      16'h6000,
      16'h7FFC,
      16'h8C00,
      16'h9000,
      16'hAC00,
      16'hB000,
      16'hC000,
      16'hFFFC
  };

  // Words of the control block that the register map leaves free
  localparam int CONTROL_GAPS = 37;

  // Release in the register map, major 1 and minor 0
  localparam logic [31:0] VERSION_EXPECTED = 32'h0001_0000;

  reg_line_t regs[$];
  logic [31:0] zone_model[SETS][ZROWS][4];
  bit zone_known[SETS][ZROWS];
  logic [127:0] work_model[SETS][ZROWS];
  bit written_model[SETS][ZROWS];
  logic [SETS-1:0] restore_model = '0;
  int unsigned seed = 32'h2E65_0003;

  function automatic logic [31:0] next_random();
    seed = seed * 32'd1664525 + 32'd1013904223;
    return seed ^ (seed >> 13);
  endfunction

  // Read the register list that the header dump wrote
  task automatic read_header_dump();
    int fd;
    string line;
    fd = $fopen("regs.txt", "r");
    if (fd == 0) h.fail("cannot open regs.txt from the header dump");
    while ($fgets(
        line, fd
    ) != 0) begin
      reg_line_t entry;
      if ($sscanf(
              line,
              "%h %s %h %h %s",
              entry.offset,
              entry.access,
              entry.reset_value,
              entry.wmask,
              entry.name
          ) != 5) begin
        h.fail({"cannot parse header dump line: ", line});
      end
      regs.push_back(entry);
    end
    $fclose(fd);
    if (regs.size() == 0) h.fail("header dump is empty");
    h.note($sformatf("read %0d registers from the header dump", regs.size()));
  endtask

  function automatic bit is_register(input int unsigned offset);
    foreach (regs[i]) if (regs[i].offset == offset) return 1'b1;
    return 1'b0;
  endfunction

  // Check reset values and writable bits of every register
  task automatic check_registers();
    logic [31:0] value;
    foreach (regs[i]) begin
      reg_line_t r = regs[i];
      logic [15:0] addr = 16'(r.offset);
      case (r.access)
        "RW": begin
          h.read_expect(addr, r.reset_value);
          h.write_ok(addr, 32'hFFFF_FFFF);
          h.read_expect(addr, r.wmask);
          h.write_ok(addr, 32'h0000_0000);
          h.read_expect(addr, 32'h0);
          value = next_random();
          h.write_ok(addr, value);
          h.read_expect(addr, value & r.wmask);
          h.write_err(addr, 32'h0, 4'h7);
          h.read_expect(addr, value & r.wmask);
          h.write_ok(addr, r.reset_value);
        end
        "RO", "RC": begin
          h.read_expect(addr, r.reset_value);
          h.write_err(addr, 32'hFFFF_FFFF);
          h.read_expect(addr, r.reset_value);
        end
        "W1C": begin
          h.read_expect(addr, r.reset_value);
          h.write_ok(addr, r.wmask);
          h.read_expect(addr, 32'h0);
          h.write_err(addr, 32'hFFFF_FFFF, 4'hE);
        end
        "WO": begin
          h.read_err(addr);
          h.write_ok(addr, 32'h0);
        end
        "RWL": begin
          h.read_expect(addr, r.reset_value);
          h.write_err(addr, r.wmask);
          h.read_expect(addr, r.reset_value);
        end
        default: h.fail({"unknown access type ", r.access, " for ", r.name});
      endcase
      h.note($sformatf("register %s at 0x%02x (%s) checked", r.name, r.offset, r.access));
    end
  endtask

  // Every unused word of the control block and every unmapped region errors
  task automatic check_gaps();
    int gaps = 0;
    for (int offset = 0; offset < 256; offset += 4) begin
      if (!is_register(offset)) begin
        h.read_err(16'(offset));
        h.write_err(16'(offset), 32'h1);
        gaps++;
      end
    end
    if (gaps != CONTROL_GAPS) begin
      h.fail($sformatf("%0d gap addresses in the control block, the map has %0d", gaps, CONTROL_GAPS));
    end
    h.note($sformatf("%0d gap addresses of the control block give PSLVERR", gaps));
    foreach (UNMAPPED[i]) begin
      h.read_err(UNMAPPED[i]);
      h.write_err(UNMAPPED[i], 32'h1);
    end
    h.read_err(16'h8000);
    h.read_err(16'hA000);
    h.write_err(16'h8000, 32'h1);
    h.write_err(16'hA000, 32'h1);
    h.write_err(16'h4000, 32'h1);
    h.note(
        "unmapped regions, list reads, writes outside a load and working-copy writes give PSLVERR");
  endtask

  // Program rows and read them back from both copies
  task automatic program_set(input int set);
    for (int row = 0; row < ZROWS; row++) begin
      for (int word = 0; word < 4; word++) begin
        zone_model[set][row][word] = next_random();
        h.write_ok(16'h2000 + 16'(set * 'h200 + row * 'h10 + word * 4), zone_model[set][row][word]);
      end
      zone_known[set][row] = 1'b1;
      if (adaptive(row)) written_model[set][row] = 1'b1;
    end
  endtask

  task automatic check_prog(input int set);
    for (int row = 0; row < ZROWS; row++) begin
      for (int word = 0; word < 4; word++) begin
        h.read_expect(16'h2000 + 16'(set * 'h200 + row * 'h10 + word * 4),
                      zone_model[set][row][word]);
      end
    end
  endtask

  task automatic check_work(input int set);
    for (int row = 0; row < ZROWS; row++) begin
      for (int word = 0; word < 4; word++) begin
        h.read_expect(16'h4000 + 16'(set * 'h200 + row * 'h10 + word * 4), adaptive(row
                      ) ? work_model[set][row][word*32+:32] : zone_model[set][row][word]);
      end
    end
  endtask

  // Row holder on the broadcast bus as a unit would use it
  logic hold_mark = 1'b0;
  logic [2:0][ZROW_W-1:0] hold_rows;
  logic [SET_W-1:0] hold_set;

  mk_zone_hold #(
      .ROW_FIRST(ZROW_FIR),
      .ROWS(3)
  ) u_hold (
      .i_clk  (h.clk),
      .i_rst_n(h.rst_n),
      .i_zrow (h.dut.zrow),
      .i_mark (hold_mark),
      .o_rows (hold_rows),
      .o_set  (hold_set)
  );

  // Count zone reads that had to wait for the broadcast's RAM cycle
  int late_reads = 0;
  always @(negedge h.clk iff active) begin
    if (h.dut.u_regs.zone_read_late) late_reads++;
  end

  function automatic logic [127:0] prog_row(input int set, input int row);
    return {
      zone_model[set][row][3],
      zone_model[set][row][2],
      zone_model[set][row][1],
      zone_model[set][row][0]
    };
  endfunction

  function automatic bit adaptive(input int row);
    return ZROW_ADAPTIVE[row];
  endfunction

  // Rows a broadcast must carry, updating the working copy and flags as the registers do
  function automatic void broadcast_rows(input int set, output logic [127:0] rows[ZROWS],
                                        output bit work[ZROWS]);
    for (int row = 0; row < ZROWS; row++) begin
      work[row] = adaptive(row) && !restore_model[set] && !written_model[set][row];
      if (work[row]) begin
        rows[row] = work_model[set][row];
      end else begin
        rows[row] = prog_row(set, row);
        if (adaptive(row)) work_model[set][row] = prog_row(set, row);
      end
      written_model[set][row] = 1'b0;
    end
  endfunction

  // Watch the row broadcast after every accepted edge
  int broadcasts = 0;
  always @(negedge h.clk iff active) begin
    if (h.rst_n && (h.dut.rd_start || h.dut.wr_start || h.dut.sv_start)) begin
      automatic int set = int'(h.dut.gate_set);
      automatic logic [127:0] rows[ZROWS];
      automatic bit work[ZROWS];
      broadcast_rows(set, rows, work);
      fork
        begin
          automatic bit cut = 1'b0;
          for (int row = 0; row < ZROWS; row++) begin
            @(negedge h.clk);
            if (!h.rst_n) begin
              cut = 1'b1;
              break;
            end
            if (!h.dut.zrow.valid || (int'(h.dut.zrow.index) != row)
                || (int'(h.dut.zrow.set) != set)) begin
              h.fail($sformatf(
                     "broadcast row %0d of set %0d missing in cycle %0d", row, set, h.cycle));
            end
            if (h.dut.zrow_work !== work[row]) begin
              h.fail($sformatf("broadcast row %0d of set %0d has copy flag %b, expected %b", row,
                               set, h.dut.zrow_work, work[row]));
            end
            if (zone_known[set][row] && (h.dut.zrow.data !== rows[row])) begin
              h.fail($sformatf(
                     "broadcast row %0d of set %0d carries 0x%032x, expected 0x%032x",
                     row,
                     set,
                     h.dut.zrow.data,
                     rows[row]
                     ));
            end
          end
          @(negedge h.clk);
          if (cut && h.dut.zrow.valid) h.fail("broadcast runs on after reset");
          if (!cut && h.dut.zrow.valid) h.fail("broadcast runs past row 31");
          if (!cut) broadcasts++;
        end
      join_none
    end
  end

  // Write-back through the registers' port, which no unit drives yet
  task automatic write_back(input int set, input int row, input logic [127:0] data);
    @(negedge h.clk);
    force h.dut.u_regs.i_wb_valid = 1'b1;
    force h.dut.u_regs.i_wb_set = 4'(set);
    force h.dut.u_regs.i_wb_row = 5'(row);
    force h.dut.u_regs.i_wb_data = data;
    while (!h.dut.u_regs.o_wb_ready) @(negedge h.clk);
    if (adaptive(row) && !written_model[set][row]) work_model[set][row] = data;
    @(negedge h.clk);
    release h.dut.u_regs.i_wb_valid;
    release h.dut.u_regs.i_wb_set;
    release h.dut.u_regs.i_wb_row;
    release h.dut.u_regs.i_wb_data;
  endtask

  // SW_WRITTEN must match the model's flags
  task automatic check_flags();
    logic [31:0] expected = '0;
    for (int set = 0; set < SETS; set++) begin
      for (int row = 0; row < ZROWS; row++) if (written_model[set][row]) expected[set] = 1'b1;
    end
    h.read_expect(16'h0044, expected);
  endtask

  // Push entries into a FIFO input that no unit drives yet
  task automatic push_stat(input logic [63:0] beat);
    @(negedge h.clk);
    force h.dut.u_regs.i_stat_valid = 1'b1;
    force h.dut.u_regs.i_stat = beat;
    @(negedge h.clk);
    release h.dut.u_regs.i_stat_valid;
    release h.dut.u_regs.i_stat;
  endtask

  task automatic push_wstat(input logic [21:0] status);
    @(negedge h.clk);
    force h.dut.u_regs.i_wstat_valid = 1'b1;
    force h.dut.u_regs.i_wstat = status;
    @(negedge h.clk);
    release h.dut.u_regs.i_wstat_valid;
    release h.dut.u_regs.i_wstat;
  endtask

  task automatic push_erase(input logic [30:0] entry);
    @(negedge h.clk);
    force h.dut.u_regs.i_erase_valid = 1'b1;
    force h.dut.u_regs.i_erase = entry;
    @(negedge h.clk);
    release h.dut.u_regs.i_erase_valid;
    release h.dut.u_regs.i_erase;
  endtask

  task automatic pulse_scheduler(input bit overrun, input bit forced, input logic [15:0] tag);
    @(negedge h.clk);
    force h.dut.u_regs.i_overrun = overrun;
    force h.dut.u_regs.i_overrun_tag = tag;
    force h.dut.u_regs.i_forced = forced;
    @(negedge h.clk);
    release h.dut.u_regs.i_overrun;
    release h.dut.u_regs.i_overrun_tag;
    release h.dut.u_regs.i_forced;
  endtask

  function automatic logic [127:0] random_row();
    return {next_random(), next_random(), next_random(), next_random()};
  endfunction

  initial begin
    int count;
    logic [31:0] value;
    logic err;

    wait (active);

    h.note("top_regs: start");
    read_header_dump();
    for (int set = 0; set < SETS; set++) begin
      for (int row = 0; row < ZROWS; row++) written_model[set][row] = adaptive(row);
    end

    // Hold an access through reset, no response may come
    h.psel <= 1'b1;
    h.penable <= 1'b1;
    h.pwrite <= 1'b1;
    h.paddr <= 16'h0008;
    h.pwdata <= 32'hDEAD_BEEF;
    h.pstrb <= 4'hF;
    h.rst_n <= 1'b0;
    repeat (6) begin
      @(negedge h.clk);
      if (h.pready || h.irq || h.ws_tready || h.rs_tvalid || h.ss_tvalid || h.wr_enable
          || (h.wr_count != 0)) begin
        h.fail("an output is active during reset");
      end
    end
    h.psel <= 1'b0;
    h.penable <= 1'b0;
    h.reset(4);
    @(negedge h.clk);
    if (h.pready) h.fail("PREADY in the cycle reset rises");

    // First access after reset
    h.read_expect(16'h0000, 32'h4D4B_5244);
    h.note("access in the first cycle after reset completed");

    // Access phase in the cycle reset rises, which gets one extra wait state
    @(posedge h.clk);
    h.rst_n <= 1'b0;
    h.psel <= 1'b1;
    h.penable <= 1'b0;
    h.pwrite <= 1'b0;
    h.paddr <= 16'h0000;
    h.pstrb <= 4'h0;
    repeat (3) @(posedge h.clk);
    h.rst_n <= 1'b1;
    h.penable <= 1'b1;
    begin
      int waits;
      waits = 0;
      forever begin
        @(negedge h.clk);
        if (h.pready) break;
        waits++;
        if (waits > 8) h.fail("access phase begun as reset rose never completed");
        @(posedge h.clk);
      end
      if (waits != 2) begin
        h.fail($sformatf("access phase begun as reset rose had %0d wait states, expected 2", waits));
      end
      if (h.prdata != 32'h4D4B_5244 || h.pslverr) h.fail("access phase begun as reset rose read wrong");
    end
    @(posedge h.clk);
    h.psel <= 1'b0;
    h.penable <= 1'b0;
    h.note("access phase begun in the cycle reset rose took two wait states");

    check_registers();
    check_gaps();

    // Read the release number and try to overwrite it
    h.read_expect(16'h000C, VERSION_EXPECTED);
    h.write_err(16'h000C, 32'h0002_0001);
    h.read_expect(16'h000C, VERSION_EXPECTED);
    h.note("VERSION reads 1.0 and ignores a write");

    // Zone sets
    program_set(0);
    program_set(5);
    program_set(15);
    check_prog(0);
    check_prog(5);
    check_prog(15);
    h.read_expect(16'h0044, 32'h0000_FFFF);
    h.note("three sets programmed and read back");

    // A servo edge broadcasts set 5 and loads its working copy
    h.gate_pulse(h.GATE_SERVO, 4'd5, 16'h1234, 20);
    h.wait_cycles(40);
    if (broadcasts != 1) h.fail("no broadcast after the servo edge");
    check_work(5);
    h.read_expect(16'h0044, 32'h0000_FFDF);
    h.note("set 5 broadcast, working copy equals the programmed copy");

    // Only adaptive rows set the software-write flag
    h.write_ok(16'h2000 + 16'(5 * 'h200 + 0 * 'h10), zone_model[5][0][0]);
    h.read_expect(16'h0044, 32'h0000_FFDF);
    zone_model[5][4][1] = next_random();
    h.write_ok(16'h2000 + 16'(5 * 'h200 + 4 * 'h10 + 4), zone_model[5][4][1]);
    written_model[5][4] = 1'b1;
    h.read_expect(16'h0044, 32'h0000_FFFF);
    h.note("software-write flags follow adaptive rows only");

    // Zone reads while the broadcast holds the RAM port
    fork
      h.gate_pulse(h.GATE_SERVO, 4'd0, 16'h0001, 10);
      begin
        h.wait_cycles(1);
        check_prog(0);
      end
    join
    h.wait_cycles(40);
    if (broadcasts != 2) h.fail("second broadcast missing");
    check_work(0);
    if (late_reads == 0) h.fail("no zone read met a broadcast RAM cycle");
    h.note($sformatf(
           "zone reads during a broadcast return the right words (%0d deferred)", late_reads));

    // The row holder switches to the new rows only at its marker
    begin
      logic [2:0][ZROW_W-1:0] previous_rows;
      @(posedge h.clk);
      hold_mark <= 1'b1;
      @(posedge h.clk);
      hold_mark <= 1'b0;
      @(negedge h.clk);
      previous_rows = hold_rows;
      h.gate_pulse(h.GATE_SERVO, 4'd15, 16'h0015, 10);
      h.wait_cycles(40);
      if (hold_rows !== previous_rows) h.fail("row holder changed before its marker");
      @(posedge h.clk);
      hold_mark <= 1'b1;
      @(posedge h.clk);
      hold_mark <= 1'b0;
      @(negedge h.clk);
      for (int row = 0; row < 3; row++) begin
        if (hold_rows[row] !== prog_row(15, ZROW_FIR + row)) begin
          h.fail($sformatf("row holder row %0d differs from set 15", ZROW_FIR + row));
        end
      end
      if (hold_set != 4'd15) h.fail("row holder set differs");
      h.note("row holder takes its rows at the marker");
    end

    // Write-back skips rows software wrote, and the next gate sends the working copy
    write_back(5, 4, random_row());
    write_back(5, 5, random_row());
    write_back(5, 12, random_row());
    write_back(5, 21, random_row());
    write_back(5, 0, random_row());
    check_work(5);
    h.wait_cycles(70);
    h.gate_pulse(h.GATE_SERVO, 4'd5, 16'h0005, 10);
    h.wait_cycles(40);
    check_work(5);
    h.note("write-back lands in the working copy, a software-written row is kept");

    // RESTORE sends the programmed copy and reloads the working copy
    write_back(5, 13, random_row());
    write_back(5, 6, random_row());
    h.write_ok(16'h0040, 32'h0000_0020);
    restore_model = 16'h0020;
    h.wait_cycles(70);
    h.gate_pulse(h.GATE_SERVO, 4'd5, 16'h0006, 10);
    h.wait_cycles(40);
    check_work(5);
    h.write_ok(16'h0040, 32'h0);
    restore_model = '0;
    h.note("RESTORE sends and reloads the programmed copy");

    // Write-back waits while a broadcast runs
    fork
      h.gate_pulse(h.GATE_SERVO, 4'd5, 16'h0007, 10);
      begin
        h.wait_cycles(3);
        if (h.dut.u_regs.o_wb_ready) h.fail("write-back ready during a broadcast");
        write_back(5, 7, random_row());
      end
    join
    h.wait_cycles(40);
    check_work(5);
    h.note("write-back held off during the broadcast");

    check_flags();

    // Statistics FIFO: 16 entries, overflow flagged, the high word pops
    begin
      logic [63:0] beats[$];
      for (int i = 0; i < 17; i++) begin
        beats.push_back({next_random(), next_random()});
        push_stat(beats[i]);
      end
      h.read_expect(16'h0068, 32'd16);
      h.read_expect(16'h0020, 32'h20);
      h.read_expect(16'h0028, 32'h120);
      h.write_ok(16'h0020, 32'h20);

      // An entry that meets the pop of a full FIFO is still dropped
      h.read_expect(16'h0060, beats[0][31:0]);
      fork
        h.read_expect(16'h0064, beats[0][63:32]);
        begin
          repeat (2) @(posedge h.clk);
          @(negedge h.clk);
          force h.dut.u_regs.i_stat_valid = 1'b1;
          force h.dut.u_regs.i_stat = {next_random(), next_random()};
          if (!h.dut.u_regs.stats_pop) h.fail("statistics push misses the cycle of the pop");
          @(negedge h.clk);
          release h.dut.u_regs.i_stat_valid;
          release h.dut.u_regs.i_stat;
        end
      join
      h.read_expect(16'h0020, 32'h20);
      h.write_ok(16'h0020, 32'h20);
      h.read_expect(16'h0068, 32'd15);
      for (int i = 1; i < 16; i++) begin
        h.read_expect(16'h0060, beats[i][31:0]);
        h.read_expect(16'h0060, beats[i][31:0]);
        h.read_expect(16'h0064, beats[i][63:32]);
        h.read_expect(16'h0068, 32'(15 - i));
      end
      h.read_expect(16'h0060, 32'h0);
      h.read_expect(16'h0064, 32'h0);
      h.read_expect(16'h0028, 32'h0);
      h.note("statistics FIFO holds 16 entries, flags the 17th and one that meets a pop, and pops on the high word");
    end

    // Write-status FIFO: 8 entries, overflow flagged, each read pops
    begin
      logic [21:0] entries[$];
      for (int i = 0; i < 9; i++) begin
        entries.push_back(22'(next_random()));
        push_wstat(entries[i]);
      end
      h.read_expect(16'h0054, 32'd8);
      h.read_expect(16'h0020, 32'h40);
      h.read_expect(16'h0028, 32'h240);
      h.write_ok(16'h0020, 32'h40);
      for (int i = 0; i < 8; i++) begin
        h.read_expect(16'h0050, {1'b1, 9'd0, entries[i]});
        h.read_expect(16'h0054, 32'(7 - i));
      end
      h.read_expect(16'h0050, 32'h0);
      h.note("write-status FIFO holds 8 entries, flags the 9th and pops on read");
    end

    // Erasure FIFO: 16 entries, overflow flagged, each read of ERASE_STAT pops
    begin
      logic [30:0] entries[$];
      h.read_expect(16'h0080, 32'h0);
      h.read_expect(16'h0028, 32'h0);
      for (int i = 0; i < 17; i++) begin
        entries.push_back(31'(next_random()));
        push_erase(entries[i]);
        if (i == 0) begin
          h.read_expect(16'h0084, 32'd1);
          h.read_expect(16'h0028, 32'h800);
        end
      end
      h.read_expect(16'h0084, 32'd16);
      h.read_expect(16'h0020, 32'h400);
      h.read_expect(16'h0028, 32'hC00);
      h.write_ok(16'h0024, 32'h0000_0800);
      h.wait_cycles(2);
      if (!h.irq) h.fail("no interrupt from ERASE_READY");
      h.write_ok(16'h0024, 32'h0000_0000);
      h.write_ok(16'h0020, 32'h400);
      h.read_expect(16'h0020, 32'h0);

      // An entry that meets the read of a full FIFO is still dropped
      fork
        h.read_expect(16'h0080, {1'b1, entries[0]});
        begin
          repeat (2) @(posedge h.clk);
          @(negedge h.clk);
          force h.dut.u_regs.i_erase_valid = 1'b1;
          force h.dut.u_regs.i_erase = 31'(next_random());
          if (!h.dut.u_regs.u_erase.pop) h.fail("erasure push misses the cycle of the read");
          @(negedge h.clk);
          release h.dut.u_regs.i_erase_valid;
          release h.dut.u_regs.i_erase;
        end
      join
      h.read_expect(16'h0020, 32'h400);
      h.write_ok(16'h0020, 32'h400);
      for (int i = 1; i < 16; i++) begin
        h.read_expect(16'h0084, 32'(16 - i));
        h.read_expect(16'h0080, {1'b1, entries[i]});
      end
      h.read_expect(16'h0084, 32'd0);
      h.read_expect(16'h0080, 32'h0);
      h.read_expect(16'h0028, 32'h0);
      h.note("erasure FIFO holds 16 entries, flags the 17th and one that meets a read, raises ERASE_READY and pops on read");
    end

    // Overrun and forced-end counters
    pulse_scheduler(1'b1, 1'b0, 16'h1111);
    pulse_scheduler(1'b1, 1'b1, 16'h2222);
    pulse_scheduler(1'b0, 1'b1, 16'h3333);
    pulse_scheduler(1'b1, 1'b0, 16'h4444);
    h.read_expect(16'h0030, 32'h4444_0003);
    h.read_expect(16'h0034, 32'h0000_0002);
    h.read_expect(16'h0020, 32'h10);
    h.write_ok(16'h0020, 32'h10);
    h.note("overrun count, last refused tag and forced count");

    // Back-to-back accesses with no idle cycle, a zone write then its read
    begin
      logic [15:0] addr = 16'h2000 + 16'(15 * 'h200 + 9 * 'h10 + 8);
      logic [31:0] data = next_random();
      @(posedge h.clk);
      h.psel <= 1'b1;
      h.penable <= 1'b0;
      h.pwrite <= 1'b1;
      h.paddr <= addr;
      h.pwdata <= data;
      h.pstrb <= 4'hF;
      @(posedge h.clk);
      h.penable <= 1'b1;
      @(negedge h.clk);
      if (h.pready) h.fail("back-to-back write ready without a wait state");
      @(negedge h.clk);
      if (!h.pready || h.pslverr) h.fail("back-to-back write not completed");
      @(posedge h.clk);
      h.penable <= 1'b0;
      h.pwrite  <= 1'b0;
      @(posedge h.clk);
      h.penable <= 1'b1;
      @(negedge h.clk);
      if (h.pready) h.fail("back-to-back read ready without a wait state");
      @(negedge h.clk);
      if (!h.pready || h.pslverr || h.prdata !== data) begin
        h.fail($sformatf("back-to-back read gave 0x%08x, expected 0x%08x", h.prdata, data));
      end
      @(posedge h.clk);
      h.psel <= 1'b0;
      h.penable <= 1'b0;
      zone_model[15][9][2] = data;
      h.note("back-to-back write and read of one zone word");
    end

    // Interrupt from a gate overlap
    h.write_ok(16'h0024, 32'h0000_0001);
    h.wait_cycles(70);
    fork
      h.gate_pulse(h.GATE_SERVO, 4'd15, 16'h0002, 30);
      begin
        h.wait_cycles(5);
        h.gate_pulse(h.GATE_READ, 4'd15, 16'h0003, 10);
      end
    join
    h.wait_cycles(3);
    if (!h.irq) h.fail("no interrupt after a gate overlap");
    h.read_expect(16'h0020, 32'h0000_0001);
    h.read_expect(16'h0028, 32'h0000_0001, 32'h0000_0001);
    h.write_ok(16'h0020, 32'h0000_0001);
    h.read_expect(16'h0020, 32'h0000_0000);
    h.wait_cycles(2);
    if (h.irq) h.fail("interrupt stays after the clear");
    h.note("interrupt raised and cleared");

    // Reset in the middle of a zone write leaves the set untouched
    @(posedge h.clk);
    h.psel <= 1'b1;
    h.penable <= 1'b0;
    h.pwrite <= 1'b1;
    h.paddr <= 16'h2000 + 16'(15 * 'h200 + 3 * 'h10);
    h.pwdata <= ~zone_model[15][3][0];
    h.pstrb <= 4'hF;
    h.rst_n <= 1'b0;
    @(posedge h.clk);
    h.penable <= 1'b1;
    @(posedge h.clk);
    @(posedge h.clk);
    h.psel <= 1'b0;
    h.penable <= 1'b0;
    h.reset(3);
    for (int set = 0; set < SETS; set++) begin
      for (int row = 0; row < ZROWS; row++) written_model[set][row] = adaptive(row);
    end
    h.read_expect(16'h2000 + 16'(15 * 'h200 + 3 * 'h10), zone_model[15][3][0]);
    h.read_expect(16'h0008, 32'h0);
    h.note("access cut by reset took no effect, access right after reset completed");

    // Reset that starts in the first access cycle of a zone write leaves the set untouched
    @(posedge h.clk);
    h.psel <= 1'b1;
    h.penable <= 1'b0;
    h.pwrite <= 1'b1;
    h.paddr <= 16'h2000 + 16'(15 * 'h200 + 3 * 'h10 + 4);
    h.pwdata <= ~zone_model[15][3][1];
    h.pstrb <= 4'hF;
    @(posedge h.clk);
    h.penable <= 1'b1;
    h.rst_n <= 1'b0;
    @(posedge h.clk);
    @(posedge h.clk);
    h.psel <= 1'b0;
    h.penable <= 1'b0;
    h.reset(3);
    h.read_expect(16'h2000 + 16'(15 * 'h200 + 3 * 'h10 + 4), zone_model[15][3][1]);
    h.note("zone write cut by reset in its first access cycle took no effect");

    // Zone sets survive reset
    check_prog(5);
    h.read_expect(16'h0044, 32'h0000_FFFF);

    // Reset in the middle of a broadcast ends it, and the next gate loads the programmed copy
    h.wait_cycles(70);
    count = broadcasts;
    fork
      h.gate_pulse(h.GATE_SERVO, 4'd15, 16'h0021, 10);
      begin
        h.wait_cycles(12);
        h.reset(3);
      end
    join
    for (int set = 0; set < SETS; set++) begin
      for (int row = 0; row < ZROWS; row++) written_model[set][row] = adaptive(row);
    end
    h.read_expect(16'h0044, 32'h0000_FFFF);
    if (broadcasts != count) h.fail("the broadcast was not cut by reset");
    h.wait_cycles(70);
    h.gate_pulse(h.GATE_SERVO, 4'd15, 16'h0022, 10);
    h.wait_cycles(40);
    if (broadcasts != count + 1)
      h.fail($sformatf("no broadcast after reset (%0d, %0d)", broadcasts, count));
    check_work(15);
    check_flags();
    h.note("reset cut a broadcast, the next gate reloaded the working copy");

    // ADC words from a sample file reach the pins in order
    begin
      int fd;
      fd = $fopen("adc_samples.txt", "w");
      for (int c = 0; c < 5; c++) begin
        for (int l = 0; l < LANES; l++) $fwrite(fd, "%0d ", (c * 8 + l) % 64 - 32);
        $fwrite(fd, "\n");
      end
      $fclose(fd);
      h.adc_load("adc_samples.txt");
      @(negedge h.clk);
      for (int c = 0; c < 5; c++) begin
        for (int l = 0; l < LANES; l++) begin
          if (h.adc_data[0][l] !== ADC_W'((c * 8 + l) % 64 - 32))
            h.fail("ADC word differs from file");
        end
        @(negedge h.clk);
      end
      if (h.adc_data !== '0) h.fail("ADC input not zero after the file");
      h.note("ADC samples from a file reach the pins");
    end

    h.note("top_regs: PASS");
    $finish;
  end

endmodule

bind mk_tb_top top_regs_tb test_top_regs ();
