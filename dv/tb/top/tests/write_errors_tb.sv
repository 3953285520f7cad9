// Write errors, gate corners and reset through the top

module write_errors_tb;
  import mk_pkg::*;
  import write_tb_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("write_errors");
    if (active) wr.active = 1'b1;
  end

  // Refused, ignored and early-ended gates, and a refused code load
  task automatic gates();
    localparam logic [63:0] SEED_PAYLOAD_REFUSED = 64'h6A7E_0001_2EF0_0001;
    localparam logic [63:0] SEED_PAYLOAD_EARLY = 64'h6A7E_0002_EA21_0002;
    localparam logic [63:0] SEED_PAYLOAD_PREAMBLE = 64'h6A7E_0003_97EA_0003;
    localparam logic [63:0] SEED_PAYLOAD_IGNORED = 64'h6A7E_0004_16E0_0004;
    localparam logic [63:0] SEED_PAYLOAD_OWN = 64'h6A7E_0005_0A7A_0005;
    localparam logic [63:0] SEED_PAYLOAD_LOAD = 64'h6A7E_0006_10AD_0006;
    localparam logic [63:0] SEED_PAYLOAD_SERVO = 64'h6A7E_0007_5E40_0007;
    localparam logic [63:0] SEED_PAYLOAD_SAME = 64'h6A7E_0008_5A3E_0008;
    localparam logic [63:0] SEED_PAYLOAD_LOADING = 64'h6A7E_0009_10AD_0009;
    localparam logic [63:0] SEED_PAYLOAD_RELOADED = 64'h6A7E_000A_4E10_000A;
    localparam logic [63:0] SEED_PAYLOAD_DRAIN = 64'h6A7E_000B_D4A1_000B;
    logic [63:0] data[$];
    int none[$];
    int gate;

    wr.program_zone(SET_FAST, ZONE_FAST);
    wr.program_zone(SET_SLOW, ZONE_SLOW);

    // Raise a write gate before any code is loaded
    wr.make_payload(SEED_PAYLOAD_REFUSED, data);
    wr.refused_packet("no_code", SET_FAST, 16'h3001, data);
    wr.expect_errors("no_code", wr.ERR_GATE_REFUSED);
    wr.load_code("code_23x152");

    // Drop the gate in the middle of the codeword
    wr.make_payload(SEED_PAYLOAD_EARLY, data);
    wr.write_sector("early_data", SET_FAST, 16'h3002, 16'h3002, data, PACE_FAST, none, 1, 1,
                    FALL_T0, 2000, 1'b0);

    // Drop the gate in the preamble
    wr.make_payload(SEED_PAYLOAD_PREAMBLE, data);
    wr.write_sector("early_preamble", SET_SLOW, 16'h3003, 16'h3003, data, PACE_RANDOM, none, 7, 1,
                    FALL_T0, 5, 1'b0);

    // Raise a write gate inside a read gate, then write the next sector from its own packet
    wr.idle(100);
    wr.make_payload(SEED_PAYLOAD_IGNORED, data);
    @(posedge h.clk);
    h.rd_gate  <= 1'b1;
    h.gate_set <= 4'(SET_FAST);
    h.gate_tag <= 16'h3F04;
    wr.idle(80);
    wr.refused_packet("ignored", SET_FAST, 16'h3004, data);
    @(posedge h.clk);
    h.rd_gate <= 1'b0;
    wr.expect_errors("ignored", wr.ERR_GATE_OVERLAP);
    wr.idle(100);
    wr.make_payload(SEED_PAYLOAD_OWN, data);
    wr.write_sector("own_data", SET_FAST, 16'h3005, 16'h3005, data, PACE_FAST, none, 1, 1,
                    FALL_LATE, 0, 1'b1);

    // Try a code load while a sector is being written
    wr.make_payload(SEED_PAYLOAD_LOAD, data);
    fork
      wr.write_sector("load_refused", SET_FAST, 16'h3006, 16'h3006, data, PACE_FAST, none, 1, 1,
                      FALL_LATE, 0, 1'b1);
      begin
        wr.idle(1500);
        h.write_ok(wr.CODE_CTRL, 32'h1);
        wr.expect_errors("load_refused", wr.ERR_CODE_LOAD_REFUSED);
        wr.expect_code_valid("load_refused");
      end
    join

    // Raise a write gate inside a servo gate
    wr.idle(100);
    wr.make_payload(SEED_PAYLOAD_SERVO, data);
    @(posedge h.clk);
    h.sv_gate <= 1'b1;
    wr.idle(80);
    wr.refused_packet("servo", SET_FAST, 16'h3007, data);
    @(posedge h.clk);
    h.sv_gate <= 1'b0;
    wr.expect_errors("servo", wr.ERR_GATE_OVERLAP);

    // Raise write and read gates in the same cycle, so both are ignored
    wr.idle(100);
    wr.make_payload(SEED_PAYLOAD_SAME, data);
    gate = wr.gates_seen;
    fork
      wr.send_packet(16'h3008, data, PACE_FAST, gate, none, 1, 1);
      begin
        @(posedge h.clk);
        wr.accept_next = 1'b0;
        h.wr_gate  <= 1'b1;
        h.rd_gate  <= 1'b1;
        h.gate_set <= 4'(SET_FAST);
        h.gate_tag <= 16'h3008;
        wr.idle(300);
        h.wr_gate <= 1'b0;
        h.rd_gate <= 1'b0;
      end
    join
    wr.check_status("same_cycle", gate);
    wr.check_model("same_cycle");
    wr.expect_errors("same_cycle", wr.ERR_GATE_OVERLAP);

    // Try a code load with every gate low while an ignored gate's packet still drains
    wr.idle(100);
    wr.make_payload(SEED_PAYLOAD_DRAIN, data);
    gate = wr.gates_seen;
    fork
      wr.send_packet(16'h300B, data, PACE_EVERY, gate, none, 1, 1);
      begin
        @(posedge h.clk);
        h.sv_gate <= 1'b1;
        wr.idle(80);
        wr.gate_rise(SET_FAST, 16'h300B, 1'b0);
        wr.idle(50);
        wr.gate_fall_at(h.cycle + 1);
        @(posedge h.clk);
        h.sv_gate <= 1'b0;
        wr.idle(200);
        h.write_ok(wr.CODE_CTRL, 32'h1);
        wr.expect_errors("drain_load", wr.ERR_CODE_LOAD_REFUSED | wr.ERR_GATE_OVERLAP);
        wr.expect_code_valid("drain_load");
      end
    join
    wr.check_status("drain_load", gate);
    wr.check_model("drain_load");

    // Raise a write gate while a code load is open, then finish the load
    wr.idle(100);
    h.write_ok(wr.CODE_CTRL, 32'h1);
    wr.make_payload(SEED_PAYLOAD_LOADING, data);
    wr.refused_packet("loading", SET_FAST, 16'h3009, data);
    wr.expect_errors("loading", wr.ERR_GATE_REFUSED);
    wr.load_code("code_23x152");
    wr.make_payload(SEED_PAYLOAD_RELOADED, data);
    wr.write_sector("reloaded", SET_FAST, 16'h300A, 16'h300A, data, PACE_FAST, none, 1, 1,
                    FALL_LATE, 0, 1'b1);
  endtask

  // Late words
  task automatic underrun();
    localparam logic [63:0] SEED_PAYLOAD_SCATTERED = 64'h0BAD_0001_5CA7_0001;
    localparam logic [63:0] SEED_PAYLOAD_LATE_START = 64'h0BAD_0002_1A7E_0002;
    localparam logic [63:0] SEED_PAYLOAD_SLOW = 64'h0BAD_0003_5104_0003;
    localparam logic [63:0] SEED_PAYLOAD_AFTER = 64'h0BAD_0004_600D_0004;
    localparam int ON_TIME = -48;
    logic [63:0] data[$];
    int lead[$];
    int none[$];

    wr.program_zone(SET_FAST, ZONE_FAST);
    wr.program_zone(SET_SLOW, ZONE_SLOW);
    wr.load_code("code_23x152");

    // Make words 0, 137, 138, 300 and 511 late, word 300 by 30 cycles
    wr.make_payload(SEED_PAYLOAD_SCATTERED, data);
    lead = {};
    for (int k = 0; k < DATA_BEATS; k++) lead.push_back(ON_TIME);
    lead[0]   = 0;
    lead[137] = 0;
    lead[138] = 0;
    lead[300] = 30;
    lead[511] = 0;
    wr.write_sector("scattered", SET_FAST, 16'h1001, 16'h1001, data, PACE_DUE, lead, 1, 1,
                    FALL_LATE, 0, 1'b1);

    // Start the stream 100 cycles after the first word is due
    wr.make_payload(SEED_PAYLOAD_LATE_START, data);
    lead = {};
    for (int k = 0; k < DATA_BEATS; k++) lead.push_back(ON_TIME);
    lead[0] = 100;
    wr.write_sector("late_start", SET_FAST, 16'h1002, 16'h1002, data, PACE_DUE, lead, 1, 1,
                    FALL_LATE, 0, 1'b1);

    // Make one word late at the slowest rate
    wr.make_payload(SEED_PAYLOAD_SLOW, data);
    lead = {};
    for (int k = 0; k < DATA_BEATS; k++) lead.push_back(ON_TIME);
    lead[50] = 0;
    wr.write_sector("slow", SET_SLOW, 16'h1003, 16'h1003, data, PACE_DUE, lead, 1, 1, FALL_LATE, 0,
                    1'b1);

    // Write a clean sector after the underruns
    wr.make_payload(SEED_PAYLOAD_AFTER, data);
    wr.write_sector("after", SET_FAST, 16'h1004, 16'h1004, data, PACE_FAST, none, 1, 1, FALL_LATE,
                    0, 1'b1);
  endtask

  // Packet length and tag cases
  task automatic packets();
    localparam logic [63:0] SEED_PAYLOAD_SHORT = 64'h9AC7_0001_5407_0001;
    localparam logic [63:0] SEED_PAYLOAD_LONG = 64'h9AC7_0002_1046_0002;
    localparam logic [63:0] SEED_PAYLOAD_MISMATCH = 64'h9AC7_0003_7A65_0003;
    localparam logic [63:0] SEED_PAYLOAD_AFTER = 64'h9AC7_0004_600D_0004;
    localparam logic [63:0] SEED_PAYLOAD_SHORT_LATE = 64'h9AC7_0005_5A7E_0005;
    localparam logic [63:0] SEED_PAYLOAD_ONE = 64'h9AC7_0006_0E0E_0006;
    localparam logic [63:0] SEED_PAYLOAD_PULSE = 64'h9AC7_0007_9015_0007;
    localparam logic [63:0] SEED_PAYLOAD_REFUSED = 64'h9AC7_0008_2EF0_0008;
    logic [63:0] data[$];
    logic [63:0] second[$];
    int none[$];
    int lead[$];
    int gate;

    wr.program_zone(SET_FAST, ZONE_FAST);
    wr.program_zone(SET_MID, ZONE_MID);
    wr.load_code("code_17x152");

    // End the packet at beat 299
    wr.make_payload(SEED_PAYLOAD_SHORT, data);
    data = data[0:299];
    wr.write_sector("short", SET_FAST, 16'h2001, 16'h2001, data, PACE_FAST, none, 1, 1, FALL_LATE,
                    0, 1'b1);

    // Send eight beats past beat 511
    wr.make_payload(SEED_PAYLOAD_LONG, data);
    for (int k = 0; k < 8; k++) data.push_back(64'hDEAD_0000_0000_0000 | 64'(k));
    wr.write_sector("long", SET_MID, 16'h2002, 16'h2002, data, PACE_RANDOM, none, 32'h0123_4567, 1,
                    FALL_LATE, 0, 1'b1);

    // Send a first beat whose user field differs from the gate tag
    wr.make_payload(SEED_PAYLOAD_MISMATCH, data);
    wr.write_sector("mismatch", SET_FAST, 16'h2003, 16'h7777, data, PACE_FAST, none, 1, 1,
                    FALL_LATE, 0, 1'b1);

    // End a short packet with a late last beat, so the words due before it are underruns
    wr.make_payload(SEED_PAYLOAD_SHORT_LATE, data);
    data = data[0:99];
    for (int k = 0; k < 100; k++) lead.push_back(k < 99 ? -48 : 40);
    wr.write_sector("short_late", SET_FAST, 16'h2005, 16'h2005, data, PACE_DUE, lead, 1, 1,
                    FALL_LATE, 0, 1'b1);

    // Send a packet of one beat
    wr.make_payload(SEED_PAYLOAD_ONE, data);
    data = data[0:0];
    wr.write_sector("one_beat", SET_MID, 16'h2006, 16'h2006, data, PACE_FAST, none, 1, 1, FALL_LATE,
                    0, 1'b1);

    // Send a long packet with a wrong tag for a gate ignored by the 64-cycle rule
    wr.idle(100);
    wr.make_payload(SEED_PAYLOAD_PULSE, data);
    wr.make_payload(SEED_PAYLOAD_REFUSED, second);
    for (int k = 0; k < 3; k++) second.push_back(64'hFEED_0000_0000_0000 | 64'(k));
    gate = wr.gates_seen;
    fork
      begin
        wr.send_packet(16'h2007, data, PACE_FAST, gate, none, 1, 1);
        wr.send_packet(16'h2F08, second, PACE_RANDOM, gate + 1, none, 3, 1);
      end
      begin
        wr.gate_rise(SET_FAST, 16'h2007, 1'b1);
        wr.gate_fall_at(h.cycle + 30);
        wr.idle(10);
        wr.gate_rise(SET_FAST, 16'h2008, 1'b0);
        wr.idle(300);
        wr.gate_fall_at(h.cycle + 1);
      end
    join
    wr.check_status("pulse", gate);
    wr.check_status("refused_long", gate + 1);
    wr.check_model("refused_long");
    wr.expect_errors("refused_long", wr.ERR_GATE_CLOSE);

    // Write a clean sector after them
    wr.make_payload(SEED_PAYLOAD_AFTER, data);
    wr.write_sector("after", SET_MID, 16'h2004, 16'h2004, data, PACE_FAST, none, 1, 1, FALL_LATE, 0,
                    1'b1);
  endtask

  // Gate timing corners and queued packets
  task automatic corner();
    localparam logic [63:0] SEED_PAYLOAD_EDGE_1 = 64'hC0E7_0001_ED6E_0001;
    localparam logic [63:0] SEED_PAYLOAD_EDGE_2 = 64'hC0E7_0002_ED6E_0002;
    localparam logic [63:0] SEED_PAYLOAD_PARITY = 64'hC0E7_0003_9A71_0003;
    localparam logic [63:0] SEED_PAYLOAD_ARRIVING = 64'hC0E7_0004_A771_0004;
    localparam logic [63:0] SEED_PAYLOAD_PULSE = 64'hC0E7_0005_9015_0005;
    localparam logic [63:0] SEED_PAYLOAD_CLOSE = 64'hC0E7_0006_C105_0006;
    localparam logic [63:0] SEED_PAYLOAD_BEHIND = 64'hC0E7_0007_BE41_0007;
    localparam logic [63:0] SEED_PAYLOAD_QUEUED = 64'hC0E7_0008_0E0E_0008;
    localparam logic [63:0] SEED_PAYLOAD_AFTER = 64'hC0E7_0009_600D_0009;
    logic [63:0] data[$];
    logic [63:0] second[$];
    int lead[$];
    int none[$];
    int gate;
    longint t0, t_last, push;
    int status, header;

    wr.program_zone(SET_FAST, ZONE_FAST);
    wr.program_zone(SET_MID, ZONE_MID);
    wr.load_code("code_23x152");

    // Drop the gate one cycle before the last written cycle, then two
    wr.make_payload(SEED_PAYLOAD_EDGE_1, data);
    wr.write_sector("tlast_minus_1", SET_FAST, 16'h5001, 16'h5001, data, PACE_FAST, none, 1, 1,
                    FALL_TLAST, -1, 1'b1);
    wr.make_payload(SEED_PAYLOAD_EDGE_2, data);
    wr.write_sector("tlast_minus_2", SET_FAST, 16'h5002, 16'h5002, data, PACE_FAST, none, 1, 1,
                    FALL_TLAST, -2, 1'b0);

    // Drop the gate in the parity, and while the packet is still arriving
    wr.make_payload(SEED_PAYLOAD_PARITY, data);
    wr.write_sector("fall_parity", SET_MID, 16'h5003, 16'h5003, data, PACE_FAST, none, 1, 1,
                    FALL_TLAST, -300, 1'b0);
    wr.make_payload(SEED_PAYLOAD_ARRIVING, data);
    wr.write_sector("fall_arriving", SET_FAST, 16'h5004, 16'h5004, data, PACE_DUE, none, 1, 1,
                    FALL_T0, 300, 1'b0);

    // Raise a short gate, then a second one 40 cycles after it, which must be ignored
    wr.idle(100);
    wr.make_payload(SEED_PAYLOAD_PULSE, data);
    wr.make_payload(SEED_PAYLOAD_CLOSE, second);
    gate = wr.gates_seen;
    fork
      begin
        wr.send_packet(16'h5005, data, PACE_FAST, gate, none, 1, 1);
        wr.send_packet(16'h5006, second, PACE_FAST, gate + 1, none, 1, 1);
      end
      begin
        wr.gate_rise(SET_FAST, 16'h5005, 1'b1);
        wr.gate_fall_at(h.cycle + 20);
        wr.idle(16);
        wr.gate_rise(SET_FAST, 16'h5006, 1'b0);
        wr.idle(300);
        wr.gate_fall_at(h.cycle + 1);
      end
    join
    wr.check_status("pulse", gate);
    wr.check_status("close", gate + 1);
    wr.check_model("close");
    wr.expect_errors("close", wr.ERR_GATE_CLOSE);

    // Raise gates 63 and 64 cycles after a short accepted gate, only the second is accepted
    for (int spacing = 63; spacing <= 64; spacing++) begin
      longint edge_cycle;
      wr.idle(100);
      wr.make_payload(SEED_PAYLOAD_PULSE ^ 64'(spacing), data);
      wr.make_payload(SEED_PAYLOAD_CLOSE ^ 64'(spacing), second);
      gate = wr.gates_seen;
      fork
        begin
          wr.send_packet(16'h5100, data, PACE_FAST, gate, none, 1, 1);
          wr.send_packet(16'h5100 + 16'(spacing), second, PACE_FAST, gate + 1, none, 1, 1);
        end
        begin
          wr.gate_rise(SET_FAST, 16'h5100, 1'b1);
          edge_cycle = h.cycle;
          wr.gate_fall_at(edge_cycle + 12);
          wr.gate_rise_at(edge_cycle + spacing, SET_FAST, 16'h5100 + 16'(spacing), spacing == 64);
          void'(wr.mkw_dpi_outcome(gate + 1, t0, t_last, push, status, header));
          if (spacing == 64) wr.gate_fall_at(t_last + 3);
          else wr.gate_fall_at(h.cycle + 200);
        end
      join
      if (wr.mkw_dpi_gate_cycle(gate + 1) - wr.mkw_dpi_gate_cycle(gate) != spacing) begin
        wr.fail($sformatf(
                "spacing_%0d: gates rose %0d cycles apart",
                spacing,
                wr.mkw_dpi_gate_cycle(
                    gate + 1
                ) - wr.mkw_dpi_gate_cycle(
                    gate
                )
                ));
      end
      wr.check_status($sformatf("spacing_%0d_pulse", spacing), gate);
      wr.check_status($sformatf("spacing_%0d", spacing), gate + 1);
      wr.check_model($sformatf("spacing_%0d", spacing));
      if (spacing == 63) wr.expect_errors("spacing_63", wr.ERR_GATE_CLOSE);
    end

    // Let the previous packet end after the next gate rises, so its first words are late
    wr.idle(100);
    wr.make_payload(SEED_PAYLOAD_BEHIND, data);
    wr.make_payload(SEED_PAYLOAD_QUEUED, second);
    for (int k = 0; k < DATA_BEATS; k++) lead.push_back(k < 400 ? -48 : 2000);
    gate = wr.gates_seen;
    fork
      begin
        wr.send_packet(16'h5007, data, PACE_DUE, gate, lead, 1, 1);
        wr.send_packet(16'h5008, second, PACE_FAST, gate + 1, none, 1, 1);
      end
      begin
        wr.gate_rise(SET_FAST, 16'h5007, 1'b1);
        void'(wr.mkw_dpi_outcome(gate, t0, t_last, push, status, header));
        wr.gate_fall_at(t_last + 3);
        wr.gate_rise(SET_FAST, 16'h5008, 1'b1);
        void'(wr.mkw_dpi_outcome(gate + 1, t0, t_last, push, status, header));
        wr.gate_fall_at(t_last + 3);
      end
    join
    wr.check_status("behind", gate);
    wr.check_status("queued", gate + 1);
    wr.check_model("queued");
    wr.check_parity("queued", gate + 1);

    // Write a clean sector at the end
    wr.make_payload(SEED_PAYLOAD_AFTER, data);
    wr.write_sector("after", SET_MID, 16'h5009, 16'h5009, data, PACE_RANDOM, none, 99, 1, FALL_LATE,
                    0, 1'b1);
  endtask

  // Reset in mid-write
  task automatic reset();
    localparam logic [63:0] SEED_PAYLOAD_BEFORE = 64'h4E5E_0001_BEF0_0001;
    localparam logic [63:0] SEED_PAYLOAD_CUT = 64'h4E5E_0002_C070_0002;
    localparam logic [63:0] SEED_PAYLOAD_HELD = 64'h4E5E_0003_4E1D_0003;
    localparam logic [63:0] SEED_PAYLOAD_AFTER = 64'h4E5E_0004_600D_0004;
    logic [63:0] data[$];
    logic [31:0] value;
    int none[$];
    int gate;

    wr.program_zone(SET_FAST, ZONE_FAST);
    wr.load_code("code_23x152");
    wr.make_payload(SEED_PAYLOAD_BEFORE, data);
    wr.write_sector("before", SET_FAST, 16'h7001, 16'h7001, data, PACE_FAST, none, 1, 1, FALL_LATE,
                    0, 1'b1);

    // Reset in the middle of a sector with the gate held high through it
    wr.make_payload(SEED_PAYLOAD_CUT, data);
    gate = wr.gates_seen;
    fork
      wr.send_packet(16'h7002, data, PACE_FAST, gate, none, 1, 1);
      begin
        wr.gate_rise(SET_FAST, 16'h7002, 1'b1);
        wr.idle(1500);
        wr.check_model("cut");
        wr.reset_channel(8);
      end
    join

    // The held gate rises in the first cycle after reset and is refused, since no code is valid.
    // The ID read below starts its access in that same cycle.
    wr.accept_next = 1'b0;
    h.read_ok(16'h0000, value);
    if (value != 32'h4D4B_5244)
      wr.fail($sformatf("first access after reset read ID 0x%08x", value));
    h.read_expect(wr.WSTAT_LEVEL, 32'h0);
    h.write_ok(wr.IRQ_ENABLE, wr.IRQ_WSTAT_READY);
    wr.make_payload(SEED_PAYLOAD_HELD, data);
    wr.send_packet(16'h7003, data, PACE_FAST, 0, none, 1, 1);
    wr.gate_fall_at(h.cycle + 2);
    wr.check_status("held", 0);
    wr.check_model("held");
    wr.expect_errors("held", wr.ERR_GATE_REFUSED);

    // Reload the code, the zone set survives reset
    wr.idle(100);
    wr.load_code("code_23x152");
    wr.make_payload(SEED_PAYLOAD_AFTER, data);
    wr.write_sector("after", SET_FAST, 16'h7004, 16'h7004, data, PACE_RANDOM, none, 5, 1, FALL_LATE,
                    0, 1'b1);

    // Reset while idle, then read in the first cycle after it
    wr.idle(100);
    wr.reset_channel(4);
    h.read_ok(16'h0000, value);
    if (value != 32'h4D4B_5244)
      wr.fail($sformatf("first access after reset read ID 0x%08x", value));
    h.read_expect(wr.CODE_STATUS, 32'h0, 32'h1);
    wr.note("idle reset: ID read right after reset, code invalid");
  endtask

  initial begin
    wait (active);
    wr.start(400000);
    gates();
    underrun();
    packets();
    corner();
    reset();
    wr.finish("write_errors");
  end

endmodule

bind mk_tb_top write_errors_tb test_write_errors ();
