// Write test environment

module write_env;
  import mk_pkg::*;
  import mk_tb_pkg::*;
  import write_tb_pkg::*;

  // Write path model
  import "DPI-C" function void mkw_dpi_reset();
  import "DPI-C" function int mkw_dpi_code(
    input string dir,
    input string name
  );
  import "DPI-C" function void mkw_dpi_zone(
    input int set,
    input int row,
    input int word,
    input int value
  );
  import "DPI-C" function int mkw_dpi_gate(
    input longint t,
    input int set,
    input int tag,
    input int accepted
  );
  import "DPI-C" function void mkw_dpi_fall(input longint f);
  import "DPI-C" function void mkw_dpi_beat(
    input longint cycle,
    input longint data,
    input int user,
    input int last
  );
  import "DPI-C" function void mkw_dpi_pins(
    input longint cycle,
    input int enable,
    input int count,
    input int bits,
    input int precomp,
    input int tready
  );
  import "DPI-C" function int mkw_dpi_check(
    input longint upto,
    input int with_tready
  );
  import "DPI-C" function int mkw_dpi_outcome(
    input int gate,
    output longint t0,
    output longint t_last,
    output longint push,
    output int status,
    output int header
  );
  import "DPI-C" function longint mkw_dpi_gate_cycle(input int gate);
  import "DPI-C" function longint mkw_dpi_due(
    input int gate,
    input int word
  );

  localparam logic [APB_ADDR_W-1:0] CODE_CTRL = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] CODE_SHAPE = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] CODE_STATUS = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] ERRORS = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] IRQ_ENABLE = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] WSTAT = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] WSTAT_LEVEL = 16'h0054;
  localparam logic [31:0] ERR_CODE_LOAD_REFUSED = 32'h0000_0008;
  localparam logic [31:0] ERR_GATE_OVERLAP = 32'h0000_0001;
  localparam logic [31:0] ERR_GATE_CLOSE = 32'h0000_0002;
  localparam logic [31:0] ERR_GATE_REFUSED = 32'h0000_0004;
  localparam logic [31:0] IRQ_WSTAT_READY = 32'h0000_0200;
  localparam int STATUS_BITS = 22;
  localparam int DEFAULT_LEAD = -48;

  // Set by the selected write test
  bit active = 1'b0;

  // Test settings
  string codes_dir = "dv/tests/cases/codes";
  string parity_tool = "parity_check";
  string code_name = "";
  int code_mb = 0;
  bit check_tready = 1'b1;

  // Monitor state
  bit accept_next = 1'b1;
  int gates_seen = 0;
  bit gate_q = 1'b0;
  bit enable_q = 1'b0;
  bit run_bits[$];
  bit last_run[$];
  bit stream_abort = 1'b0;
  bit irq_level[longint];
  bit reset_q = 1'b0;
  bit record_q = 1'b0;

  initial begin
    string value;
    if ($value$plusargs("codes=%s", value)) codes_dir = value;
    if ($value$plusargs("parity=%s", value)) parity_tool = value;
  end

  // Record pins, transfers and gate edges for the model. Gates are ignored in the cycle in which
  // reset rises, so a gate held through reset rises in the cycle after it.
  always @(negedge h.clk iff active) begin
    if (h.rst_n && record_q) begin
      mkw_dpi_pins(h.cycle, int'(h.wr_enable), int'(h.wr_count), int'(h.wr_bits),
                   int'(h.wr_precomp), int'(h.ws_tready));
      if (h.ws_tvalid && h.ws_tready) begin
        mkw_dpi_beat(h.cycle, longint'(h.ws_tdata), int'(h.ws_tuser), int'(h.ws_tlast));
      end
      if (h.wr_gate && !gate_q) begin
        void'(mkw_dpi_gate(h.cycle, int'(h.gate_set), int'(h.gate_tag), int'(accept_next)));
        gates_seen++;
      end
      if (!h.wr_gate && gate_q) mkw_dpi_fall(h.cycle);
      gate_q = h.wr_gate;

      // Collect each run of write current as one sector
      if (h.wr_enable) begin
        for (int j = 0; j < int'(h.wr_count); j++) run_bits.push_back(h.wr_bits[j]);
      end else if (enable_q) begin
        last_run = run_bits;
        run_bits = {};
      end
      enable_q = h.wr_enable;
      irq_level[h.cycle] = h.irq;
    end
    record_q = h.rst_n;
  end

  // Writer and stream outputs stay idle in every cycle after one with reset low. The first cycle
  // with reset low still shows the registers of the cycle before, because reset is synchronous.
  always @(negedge h.clk iff active) begin
    if (!reset_q) begin
      if (h.wr_enable || h.wr_count != '0 || h.ws_tready) begin
        fail($sformatf(
             "reset: o_wr_enable %0d, o_wr_count %0d, o_ws_tready %0d in or right after reset",
             h.wr_enable,
             h.wr_count,
             h.ws_tready
             ));
      end
    end
    reset_q = h.rst_n;
  end

  function automatic void note(input string text);
    h.note(text);
  endfunction

  function automatic void fail(input string text);
    h.fail(text);
  endfunction

  task automatic wait_until(input longint target);
    while (h.cycle < target) @(posedge h.clk);
  endtask

  task automatic start(input longint watchdog);
    h.watchdog_limit = watchdog;
    h.reset(8);
    h.write_ok(ERRORS, 32'h0000_007f);
    h.write_ok(IRQ_ENABLE, IRQ_WSTAT_READY);
    note("write test: out of reset, interrupt on write status enabled");
  endtask

  // Reset the channel in mid-traffic and start the model afresh
  task automatic reset_channel(input int cycles);
    @(posedge h.clk);
    h.rst_n <= 1'b0;
    h.psel <= 1'b0;
    h.penable <= 1'b0;
    stream_abort = 1'b1;
    repeat (cycles) @(posedge h.clk);
    h.ws_tvalid <= 1'b0;
    h.ws_tlast  <= 1'b0;
    mkw_dpi_reset();
    gates_seen = 0;
    gate_q = 1'b0;
    enable_q = 1'b0;
    run_bits = {};
    stream_abort = 1'b0;
    h.rst_n <= 1'b1;
    note("write test: reset released");
  endtask

  // Program the write path rows of one set
  task automatic zone_write(input int set, input int row, input int word, input logic [31:0] value);
    h.write_ok(APB_ADDR_W'(16'h2000 + 16'h200 * set + 16'h10 * row + 4 * word), value);
    mkw_dpi_zone(set, row, word, int'(value));
  endtask

  task automatic program_zone(input int set, input zone_cfg_t zone);
    logic [127:0] row;
    row = '0;
    row[23:0] = zone.ratio;
    for (int w = 0; w < 4; w++) zone_write(set, ZROW_ITR, w, row[32*w+:32]);
    row = '0;
    row[11:0] = 12'(zone.pre_len);
    row[21:16] = 6'(zone.sm1_len);
    row[31:24] = 8'(zone.gap_len);
    row[63:32] = zone.sm1_pattern;
    row[71:64] = 8'(zone.pad_len);
    row[95:80] = zone.pad_pattern;
    for (int w = 0; w < 4; w++) zone_write(set, ZROW_FRAME, w, row[32*w+:32]);
    row = '0;
    row[5:0] = 6'(zone.sm2_len);
    row[7] = zone.sm2_en;
    row[63:32] = zone.sm2_pattern;
    for (int w = 0; w < 4; w++) zone_write(set, ZROW_MARKS, w, row[32*w+:32]);
    row = '0;
    row[15:0] = zone.seed;
    for (int w = 0; w < 4; w++) zone_write(set, ZROW_BACK, w, row[32*w+:32]);
    row = '0;
    row[63:0] = zone.precomp;
    for (int w = 0; w < 4; w++) zone_write(set, ZROW_WRITE, w, row[32*w+:32]);
    note($sformatf(
         "write test: set %0d programmed, ratio 0x%06x, header %0d bits, pad %0d bits",
         set,
         zone.ratio,
         header_bits(
             zone
         ),
         zone.pad_len
         ));
  endtask

  // Load a code over APB and give it to the model
  task automatic load_code(input string name);
    mk_tb_code code;
    logic [31:0] status;
    int polls;
    code = new();
    code.read({codes_dir, "/", name});
    h.write_ok(CODE_CTRL, 32'h1);
    h.write_ok(CODE_SHAPE, 32'(code.mb) | (32'(code.nb) << 8));
    foreach (code.dec[i]) h.write_ok(APB_ADDR_W'(16'h8000 + 4 * i), code.dec[i]);
    foreach (code.enc[i]) h.write_ok(APB_ADDR_W'(16'hA000 + 4 * i), code.enc[i]);
    h.write_ok(CODE_CTRL, 32'h2);
    polls = 0;
    do begin
      h.read_ok(CODE_STATUS, status);
      if (++polls > 200) fail($sformatf("code %s: CODE_STATUS stuck at 0x%08x", name, status));
    end while (status[1] || status[2]);
    if (!status[0] || status[7:4] != 0) begin
      fail($sformatf("code %s: CODE_STATUS 0x%08x after commit, expected valid", name, status));
    end
    if (mkw_dpi_code(codes_dir, name) != 0)
      fail($sformatf("code %s: model loader check failed", name));
    code_name = name;
    code_mb   = code.mb;
    note($sformatf("write test: code %s loaded and valid", name));
  endtask

  // Payload of 512 words from a named seed
  function automatic void make_payload(input logic [63:0] seed, output logic [63:0] data[$]);
    write_rng rng;
    rng  = new(seed);
    data = {};
    for (int k = 0; k < DATA_BEATS; k++) data.push_back(rng.next());
  endfunction

  // Drive one packet, beats past the last index are not sent
  task automatic send_packet(input logic [TAG_W-1:0] tag, input logic [63:0] data[$],
                             input pace_e pace, input int gate, input int lead[$],
                             input int unsigned seed, input int period);
    int unsigned state;
    bit gap;
    state = seed;
    for (int k = 0; k < data.size(); k++) begin
      @(posedge h.clk);
      state = state * 32'd1664525 + 32'd1013904223;
      gap = (pace == PACE_RANDOM) ? (state[31:30] == 2'b00) :
          (pace == PACE_EVERY) ? (k % period == 0) : 1'b0;
      if (gap) begin
        h.ws_tvalid <= 1'b0;
        @(posedge h.clk);
      end
      if (pace == PACE_DUE && k < DATA_BEATS) begin
        longint earliest;
        while (gates_seen <= gate && !stream_abort) begin
          h.ws_tvalid <= 1'b0;
          @(posedge h.clk);
        end
        earliest = mkw_dpi_due(gate, k) + ((k < lead.size()) ? lead[k] : DEFAULT_LEAD);
        while (h.cycle + 1 < earliest && !stream_abort) begin
          h.ws_tvalid <= 1'b0;
          @(posedge h.clk);
        end
      end
      h.ws_tvalid <= 1'b1;
      h.ws_tdata  <= data[k];
      h.ws_tuser  <= (k == 0) ? tag : TAG_W'(k);
      h.ws_tlast  <= (k == data.size() - 1);
      @(negedge h.clk);
      while (!h.ws_tready && !stream_abort) @(negedge h.clk);
      if (stream_abort) break;
    end
    @(posedge h.clk);
    h.ws_tvalid <= 1'b0;
    h.ws_tlast  <= 1'b0;
  endtask

  // Gate edges, the gate is high from the cycle after the call's first clock edge
  task automatic gate_rise(input int set, input logic [TAG_W-1:0] tag, input bit accepted);
    @(posedge h.clk);
    accept_next = accepted;
    h.wr_gate  <= 1'b1;
    h.gate_set <= SET_W'(set);
    h.gate_tag <= tag;
    @(posedge h.clk);
    h.gate_set <= ~SET_W'(set);
    h.gate_tag <= ~tag;
  endtask

  task automatic gate_rise_at(input longint cycle, input int set, input logic [TAG_W-1:0] tag,
                              input bit accepted);
    while (h.cycle + 2 < cycle) @(posedge h.clk);
    gate_rise(set, tag, accepted);
  endtask

  task automatic gate_fall_at(input longint cycle);
    while (h.cycle + 1 < cycle) @(posedge h.clk);
    h.wr_gate <= 1'b0;
    @(posedge h.clk);
  endtask

  // Compare every cycle so far with the model
  task automatic check_model(input string label);
    if (mkw_dpi_check(h.cycle, int'(check_tready)) != 0) begin
      fail($sformatf("%s: writer outputs differ from the model (first mismatch above)", label));
    end
    note($sformatf("%s: writer outputs match the model up to cycle %0d", label, h.cycle));
  endtask

  // Pop the next write status and compare it with the model
  task automatic check_status(input string label, input int gate);
    longint t0, t_last, push;
    int status, header;
    logic [31:0] value;
    void'(mkw_dpi_outcome(gate, t0, t_last, push, status, header));
    if (push < 0) fail($sformatf("%s: the model has no status for gate %0d", label, gate));
    wait_until(push + 4);
    h.read_ok(WSTAT, value);
    if (!value[31]) fail($sformatf("%s: write status FIFO empty in cycle %0d", label, h.cycle));
    if (value[STATUS_BITS-1:0] !== STATUS_BITS'(status)) begin
      fail($sformatf(
           "%s: write status 0x%06x, expected 0x%06x", label, value[STATUS_BITS-1:0], status));
    end
    note($sformatf("%s: write status 0x%06x as expected", label, status));
    check_push(label, push);
  endtask

  // The status push in cycle P raises WSTAT_READY in P + 1 and o_irq in P + 2 when the FIFO was
  // empty, which is the only view of the push cycle at the pins
  task automatic check_push(input string label, input longint push);
    bit at_push, at_next, at_rise;
    at_push = irq_level.exists(push) ? irq_level[push] : 1'b0;
    at_next = irq_level.exists(push + 1) ? irq_level[push+1] : 1'b0;
    at_rise = irq_level.exists(push + 2) ? irq_level[push+2] : 1'b0;
    if (!at_next && at_rise) begin
      note($sformatf(
           "%s: o_irq rose in cycle %0d, two cycles after the status push", label, push + 2));
    end else if (at_push && at_next) begin
      note($sformatf("%s: o_irq already high, push cycle not observable", label));
    end else begin
      fail($sformatf(
           "%s: o_irq %0d%0d%0d in cycles %0d to %0d, expected a rise in cycle %0d",
           label,
           at_push,
           at_next,
           at_rise,
           push,
           push + 2,
           push + 2
           ));
    end
  endtask

  task automatic check_no_status(input string label);
    logic [31:0] value;
    h.read_ok(WSTAT_LEVEL, value);
    if (value != 0) fail($sformatf("%s: %0d unexpected write status entries", label, value));
  endtask

  // Write the codeword of the last run and check it with the parity tool
  task automatic check_parity(input string label, input int gate);
    longint t0, t_last, push;
    int status;
    int header;
    int length;
    int fd;
    int result;
    string path;
    void'(mkw_dpi_outcome(gate, t0, t_last, push, status, header));
    length = PAYLOAD_BITS + Z_MAX * code_mb;
    if (last_run.size() < header + length) begin
      fail($sformatf(
           "%s: last run has %0d bits, fewer than %0d", label, last_run.size(), header + length));
    end
    path = $sformatf("%s.bits", label);
    fd   = $fopen(path, "w");
    if (fd == 0) fail($sformatf("%s: cannot write %s", label, path));
    $fdisplay(fd, "// Codeword taken from o_wr_bits");
    for (int base = 0; base < length; base += 64) begin
      logic [63:0] word;
      word = '0;
      for (int j = 0; j < 64 && base + j < length; j++) word[j] = last_run[header+base+j];
      $fdisplay(fd, "%016x", word);
    end
    $fclose(fd);
    result = $system($sformatf("%s -t %s/%s_dec.hex %s", parity_tool, codes_dir, code_name, path));
    if (result != 0) fail($sformatf("%s: parity check failed on %s", label, path));
    note($sformatf("%s: H.c = 0 on the codeword from o_wr_bits", label));
  endtask

  // Write one sector: gate, packet, checks against the model and the parity tool
  task automatic write_sector(
      input string label, input int set, input logic [TAG_W-1:0] tag, input logic [TAG_W-1:0] user,
      input logic [63:0] data[$], input pace_e pace, input int lead[$], input int unsigned seed,
      input int period, input fall_e fall, input int fall_offset, input bit parity);
    int gate;
    longint t0, t_last, push;
    int status, header;
    gate = gates_seen;
    note($sformatf(
         "%s: gate %0d, set %0d, tag 0x%04x, %0d beats", label, gate, set, tag, data.size()));
    fork
      send_packet(user, data, pace, gate, lead, seed, period);
      begin
        gate_rise(set, tag, 1'b1);
        void'(mkw_dpi_outcome(gate, t0, t_last, push, status, header));
        case (fall)
          FALL_T0: gate_fall_at(t0 + fall_offset);
          FALL_TLAST: gate_fall_at(t_last + fall_offset);
          default: gate_fall_at(t_last + 3);
        endcase
      end
    join
    void'(mkw_dpi_outcome(gate, t0, t_last, push, status, header));
    wait_until((push > t_last ? push : t_last) + 8);
    check_model(label);
    check_status(label, gate);
    if (parity) check_parity(label, gate);
  endtask

  // Check that sticky error bits are set, then clear them
  task automatic expect_errors(input string label, input logic [31:0] mask);
    logic [31:0] value;
    h.read_ok(ERRORS, value);
    if ((value & mask) != mask) begin
      fail($sformatf("%s: ERRORS 0x%08x, expected bits 0x%08x set", label, value, mask));
    end
    h.write_ok(ERRORS, value);
    note($sformatf("%s: ERRORS 0x%08x as expected", label, value));
  endtask

  task automatic expect_code_valid(input string label);
    logic [31:0] value;
    h.read_ok(CODE_STATUS, value);
    if (!value[0])
      fail($sformatf("%s: CODE_STATUS 0x%08x, expected the code still valid", label, value));
  endtask

  // Drain a packet for a gate that must be ignored or refused
  task automatic refused_packet(input string label, input int set, input logic [TAG_W-1:0] tag,
                                input logic [63:0] data[$]);
    int gate;
    int none [$];
    gate = gates_seen;
    note($sformatf("%s: gate %0d must be refused, tag 0x%04x", label, gate, tag));
    fork
      send_packet(tag, data, PACE_FAST, gate, none, 1, 1);
      begin
        gate_rise(set, tag, 1'b0);
        idle(300);
        gate_fall_at(h.cycle + 1);
      end
    join
    check_status(label, gate);
    check_model(label);
  endtask

  // Quiet gap between gates
  task automatic idle(input int cycles);
    repeat (cycles) @(posedge h.clk);
  endtask

  task automatic finish(input string label);
    idle(200);
    check_model(label);
    check_no_status(label);
    note($sformatf("%s: PASS", label));
    $finish;
  endtask

endmodule
