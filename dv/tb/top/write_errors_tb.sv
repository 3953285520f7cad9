// Write errors, gate corners and reset through the top

module write_errors_tb;
  import mk_pkg::*;
  import write_tb_pkg::*;

  write_env e ();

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

    e.program_zone(SET_FAST, ZONE_FAST);
    e.program_zone(SET_SLOW, ZONE_SLOW);

    // Raise a write gate before any code is loaded
    e.make_payload(SEED_PAYLOAD_REFUSED, data);
    e.refused_packet("no_code", SET_FAST, 16'h3001, data);
    e.expect_errors("no_code", e.ERR_GATE_REFUSED);
    e.load_code("code_23x152");

    // Drop the gate in the middle of the codeword
    e.make_payload(SEED_PAYLOAD_EARLY, data);
    e.write_sector("early_data", SET_FAST, 16'h3002, 16'h3002, data, PACE_FAST, none, 1, 1, FALL_T0,
                   2000, 1'b0);

    // Drop the gate in the preamble
    e.make_payload(SEED_PAYLOAD_PREAMBLE, data);
    e.write_sector("early_preamble", SET_SLOW, 16'h3003, 16'h3003, data, PACE_RANDOM, none, 7, 1,
                   FALL_T0, 5, 1'b0);

    // Raise a write gate inside a read gate, then write the next sector from its own packet
    e.idle(100);
    e.make_payload(SEED_PAYLOAD_IGNORED, data);
    @(posedge e.h.clk);
    e.h.rd_gate  <= 1'b1;
    e.h.gate_set <= 4'(SET_FAST);
    e.h.gate_tag <= 16'h3F04;
    e.idle(80);
    e.refused_packet("ignored", SET_FAST, 16'h3004, data);
    @(posedge e.h.clk);
    e.h.rd_gate <= 1'b0;
    e.expect_errors("ignored", e.ERR_GATE_OVERLAP);
    e.idle(100);
    e.make_payload(SEED_PAYLOAD_OWN, data);
    e.write_sector("own_data", SET_FAST, 16'h3005, 16'h3005, data, PACE_FAST, none, 1, 1, FALL_LATE,
                   0, 1'b1);

    // Try a code load while a sector is being written
    e.make_payload(SEED_PAYLOAD_LOAD, data);
    fork
      e.write_sector("load_refused", SET_FAST, 16'h3006, 16'h3006, data, PACE_FAST, none, 1, 1,
                     FALL_LATE, 0, 1'b1);
      begin
        e.idle(1500);
        e.h.write_ok(e.CODE_CTRL, 32'h1);
        e.expect_errors("load_refused", e.ERR_CODE_LOAD_REFUSED);
        e.expect_code_valid("load_refused");
      end
    join

    // Raise a write gate inside a servo gate
    e.idle(100);
    e.make_payload(SEED_PAYLOAD_SERVO, data);
    @(posedge e.h.clk);
    e.h.sv_gate <= 1'b1;
    e.idle(80);
    e.refused_packet("servo", SET_FAST, 16'h3007, data);
    @(posedge e.h.clk);
    e.h.sv_gate <= 1'b0;
    e.expect_errors("servo", e.ERR_GATE_OVERLAP);

    // Raise write and read gates in the same cycle, so both are ignored
    e.idle(100);
    e.make_payload(SEED_PAYLOAD_SAME, data);
    gate = e.gates_seen;
    fork
      e.send_packet(16'h3008, data, PACE_FAST, gate, none, 1, 1);
      begin
        @(posedge e.h.clk);
        e.accept_next = 1'b0;
        e.h.wr_gate  <= 1'b1;
        e.h.rd_gate  <= 1'b1;
        e.h.gate_set <= 4'(SET_FAST);
        e.h.gate_tag <= 16'h3008;
        e.idle(300);
        e.h.wr_gate <= 1'b0;
        e.h.rd_gate <= 1'b0;
      end
    join
    e.check_status("same_cycle", gate);
    e.check_model("same_cycle");
    e.expect_errors("same_cycle", e.ERR_GATE_OVERLAP);

    // Try a code load with every gate low while an ignored gate's packet still drains
    e.idle(100);
    e.make_payload(SEED_PAYLOAD_DRAIN, data);
    gate = e.gates_seen;
    fork
      e.send_packet(16'h300B, data, PACE_EVERY, gate, none, 1, 1);
      begin
        @(posedge e.h.clk);
        e.h.sv_gate <= 1'b1;
        e.idle(80);
        e.gate_rise(SET_FAST, 16'h300B, 1'b0);
        e.idle(50);
        e.gate_fall_at(e.h.cycle + 1);
        @(posedge e.h.clk);
        e.h.sv_gate <= 1'b0;
        e.idle(200);
        e.h.write_ok(e.CODE_CTRL, 32'h1);
        e.expect_errors("drain_load", e.ERR_CODE_LOAD_REFUSED | e.ERR_GATE_OVERLAP);
        e.expect_code_valid("drain_load");
      end
    join
    e.check_status("drain_load", gate);
    e.check_model("drain_load");

    // Raise a write gate while a code load is open, then finish the load
    e.idle(100);
    e.h.write_ok(e.CODE_CTRL, 32'h1);
    e.make_payload(SEED_PAYLOAD_LOADING, data);
    e.refused_packet("loading", SET_FAST, 16'h3009, data);
    e.expect_errors("loading", e.ERR_GATE_REFUSED);
    e.load_code("code_23x152");
    e.make_payload(SEED_PAYLOAD_RELOADED, data);
    e.write_sector("reloaded", SET_FAST, 16'h300A, 16'h300A, data, PACE_FAST, none, 1, 1, FALL_LATE,
                   0, 1'b1);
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

    e.program_zone(SET_FAST, ZONE_FAST);
    e.program_zone(SET_SLOW, ZONE_SLOW);
    e.load_code("code_23x152");

    // Make words 0, 137, 138, 300 and 511 late, word 300 by 30 cycles
    e.make_payload(SEED_PAYLOAD_SCATTERED, data);
    lead = {};
    for (int k = 0; k < DATA_BEATS; k++) lead.push_back(ON_TIME);
    lead[0]   = 0;
    lead[137] = 0;
    lead[138] = 0;
    lead[300] = 30;
    lead[511] = 0;
    e.write_sector("scattered", SET_FAST, 16'h1001, 16'h1001, data, PACE_DUE, lead, 1, 1, FALL_LATE,
                   0, 1'b1);

    // Start the stream 100 cycles after the first word is due
    e.make_payload(SEED_PAYLOAD_LATE_START, data);
    lead = {};
    for (int k = 0; k < DATA_BEATS; k++) lead.push_back(ON_TIME);
    lead[0] = 100;
    e.write_sector("late_start", SET_FAST, 16'h1002, 16'h1002, data, PACE_DUE, lead, 1, 1,
                   FALL_LATE, 0, 1'b1);

    // Make one word late at the slowest rate
    e.make_payload(SEED_PAYLOAD_SLOW, data);
    lead = {};
    for (int k = 0; k < DATA_BEATS; k++) lead.push_back(ON_TIME);
    lead[50] = 0;
    e.write_sector("slow", SET_SLOW, 16'h1003, 16'h1003, data, PACE_DUE, lead, 1, 1, FALL_LATE, 0,
                   1'b1);

    // Write a clean sector after the underruns
    e.make_payload(SEED_PAYLOAD_AFTER, data);
    e.write_sector("after", SET_FAST, 16'h1004, 16'h1004, data, PACE_FAST, none, 1, 1, FALL_LATE, 0,
                   1'b1);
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

    e.program_zone(SET_FAST, ZONE_FAST);
    e.program_zone(SET_MID, ZONE_MID);
    e.load_code("code_17x152");

    // End the packet at beat 299
    e.make_payload(SEED_PAYLOAD_SHORT, data);
    data = data[0:299];
    e.write_sector("short", SET_FAST, 16'h2001, 16'h2001, data, PACE_FAST, none, 1, 1, FALL_LATE, 0,
                   1'b1);

    // Send eight beats past beat 511
    e.make_payload(SEED_PAYLOAD_LONG, data);
    for (int k = 0; k < 8; k++) data.push_back(64'hDEAD_0000_0000_0000 | 64'(k));
    e.write_sector("long", SET_MID, 16'h2002, 16'h2002, data, PACE_RANDOM, none, 32'h0123_4567, 1,
                   FALL_LATE, 0, 1'b1);

    // Send a first beat whose user field differs from the gate tag
    e.make_payload(SEED_PAYLOAD_MISMATCH, data);
    e.write_sector("mismatch", SET_FAST, 16'h2003, 16'h7777, data, PACE_FAST, none, 1, 1, FALL_LATE,
                   0, 1'b1);

    // End a short packet with a late last beat, so the words due before it are underruns
    e.make_payload(SEED_PAYLOAD_SHORT_LATE, data);
    data = data[0:99];
    for (int k = 0; k < 100; k++) lead.push_back(k < 99 ? -48 : 40);
    e.write_sector("short_late", SET_FAST, 16'h2005, 16'h2005, data, PACE_DUE, lead, 1, 1,
                   FALL_LATE, 0, 1'b1);

    // Send a packet of one beat
    e.make_payload(SEED_PAYLOAD_ONE, data);
    data = data[0:0];
    e.write_sector("one_beat", SET_MID, 16'h2006, 16'h2006, data, PACE_FAST, none, 1, 1, FALL_LATE,
                   0, 1'b1);

    // Send a long packet with a wrong tag for a gate ignored by the 64-cycle rule
    e.idle(100);
    e.make_payload(SEED_PAYLOAD_PULSE, data);
    e.make_payload(SEED_PAYLOAD_REFUSED, second);
    for (int k = 0; k < 3; k++) second.push_back(64'hFEED_0000_0000_0000 | 64'(k));
    gate = e.gates_seen;
    fork
      begin
        e.send_packet(16'h2007, data, PACE_FAST, gate, none, 1, 1);
        e.send_packet(16'h2F08, second, PACE_RANDOM, gate + 1, none, 3, 1);
      end
      begin
        e.gate_rise(SET_FAST, 16'h2007, 1'b1);
        e.gate_fall_at(e.h.cycle + 30);
        e.idle(10);
        e.gate_rise(SET_FAST, 16'h2008, 1'b0);
        e.idle(300);
        e.gate_fall_at(e.h.cycle + 1);
      end
    join
    e.check_status("pulse", gate);
    e.check_status("refused_long", gate + 1);
    e.check_model("refused_long");
    e.expect_errors("refused_long", e.ERR_GATE_CLOSE);

    // Write a clean sector after them
    e.make_payload(SEED_PAYLOAD_AFTER, data);
    e.write_sector("after", SET_MID, 16'h2004, 16'h2004, data, PACE_FAST, none, 1, 1, FALL_LATE, 0,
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

    e.program_zone(SET_FAST, ZONE_FAST);
    e.program_zone(SET_MID, ZONE_MID);
    e.load_code("code_23x152");

    // Drop the gate one cycle before the last written cycle, then two
    e.make_payload(SEED_PAYLOAD_EDGE_1, data);
    e.write_sector("tlast_minus_1", SET_FAST, 16'h5001, 16'h5001, data, PACE_FAST, none, 1, 1,
                   FALL_TLAST, -1, 1'b1);
    e.make_payload(SEED_PAYLOAD_EDGE_2, data);
    e.write_sector("tlast_minus_2", SET_FAST, 16'h5002, 16'h5002, data, PACE_FAST, none, 1, 1,
                   FALL_TLAST, -2, 1'b0);

    // Drop the gate in the parity, and while the packet is still arriving
    e.make_payload(SEED_PAYLOAD_PARITY, data);
    e.write_sector("fall_parity", SET_MID, 16'h5003, 16'h5003, data, PACE_FAST, none, 1, 1,
                   FALL_TLAST, -300, 1'b0);
    e.make_payload(SEED_PAYLOAD_ARRIVING, data);
    e.write_sector("fall_arriving", SET_FAST, 16'h5004, 16'h5004, data, PACE_DUE, none, 1, 1,
                   FALL_T0, 300, 1'b0);

    // Raise a short gate, then a second one 40 cycles after it, which must be ignored
    e.idle(100);
    e.make_payload(SEED_PAYLOAD_PULSE, data);
    e.make_payload(SEED_PAYLOAD_CLOSE, second);
    gate = e.gates_seen;
    fork
      begin
        e.send_packet(16'h5005, data, PACE_FAST, gate, none, 1, 1);
        e.send_packet(16'h5006, second, PACE_FAST, gate + 1, none, 1, 1);
      end
      begin
        e.gate_rise(SET_FAST, 16'h5005, 1'b1);
        e.gate_fall_at(e.h.cycle + 20);
        e.idle(16);
        e.gate_rise(SET_FAST, 16'h5006, 1'b0);
        e.idle(300);
        e.gate_fall_at(e.h.cycle + 1);
      end
    join
    e.check_status("pulse", gate);
    e.check_status("close", gate + 1);
    e.check_model("close");
    e.expect_errors("close", e.ERR_GATE_CLOSE);

    // Raise gates 63 and 64 cycles after a short accepted gate, only the second is accepted
    for (int spacing = 63; spacing <= 64; spacing++) begin
      longint edge_cycle;
      e.idle(100);
      e.make_payload(SEED_PAYLOAD_PULSE ^ 64'(spacing), data);
      e.make_payload(SEED_PAYLOAD_CLOSE ^ 64'(spacing), second);
      gate = e.gates_seen;
      fork
        begin
          e.send_packet(16'h5100, data, PACE_FAST, gate, none, 1, 1);
          e.send_packet(16'h5100 + 16'(spacing), second, PACE_FAST, gate + 1, none, 1, 1);
        end
        begin
          e.gate_rise(SET_FAST, 16'h5100, 1'b1);
          edge_cycle = e.h.cycle;
          e.gate_fall_at(edge_cycle + 12);
          e.gate_rise_at(edge_cycle + spacing, SET_FAST, 16'h5100 + 16'(spacing), spacing == 64);
          void'(e.mkw_dpi_outcome(gate + 1, t0, t_last, push, status, header));
          if (spacing == 64) e.gate_fall_at(t_last + 3);
          else e.gate_fall_at(e.h.cycle + 200);
        end
      join
      if (e.mkw_dpi_gate_cycle(gate + 1) - e.mkw_dpi_gate_cycle(gate) != spacing) begin
        e.fail($sformatf(
               "spacing_%0d: gates rose %0d cycles apart",
               spacing,
               e.mkw_dpi_gate_cycle(
                   gate + 1
               ) - e.mkw_dpi_gate_cycle(
                   gate
               )
               ));
      end
      e.check_status($sformatf("spacing_%0d_pulse", spacing), gate);
      e.check_status($sformatf("spacing_%0d", spacing), gate + 1);
      e.check_model($sformatf("spacing_%0d", spacing));
      if (spacing == 63) e.expect_errors("spacing_63", e.ERR_GATE_CLOSE);
    end

    // Let the previous packet end after the next gate rises, so its first words are late
    e.idle(100);
    e.make_payload(SEED_PAYLOAD_BEHIND, data);
    e.make_payload(SEED_PAYLOAD_QUEUED, second);
    for (int k = 0; k < DATA_BEATS; k++) lead.push_back(k < 400 ? -48 : 2000);
    gate = e.gates_seen;
    fork
      begin
        e.send_packet(16'h5007, data, PACE_DUE, gate, lead, 1, 1);
        e.send_packet(16'h5008, second, PACE_FAST, gate + 1, none, 1, 1);
      end
      begin
        e.gate_rise(SET_FAST, 16'h5007, 1'b1);
        void'(e.mkw_dpi_outcome(gate, t0, t_last, push, status, header));
        e.gate_fall_at(t_last + 3);
        e.gate_rise(SET_FAST, 16'h5008, 1'b1);
        void'(e.mkw_dpi_outcome(gate + 1, t0, t_last, push, status, header));
        e.gate_fall_at(t_last + 3);
      end
    join
    e.check_status("behind", gate);
    e.check_status("queued", gate + 1);
    e.check_model("queued");
    e.check_parity("queued", gate + 1);

    // Write a clean sector at the end
    e.make_payload(SEED_PAYLOAD_AFTER, data);
    e.write_sector("after", SET_MID, 16'h5009, 16'h5009, data, PACE_RANDOM, none, 99, 1, FALL_LATE,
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

    e.program_zone(SET_FAST, ZONE_FAST);
    e.load_code("code_23x152");
    e.make_payload(SEED_PAYLOAD_BEFORE, data);
    e.write_sector("before", SET_FAST, 16'h7001, 16'h7001, data, PACE_FAST, none, 1, 1, FALL_LATE,
                   0, 1'b1);

    // Reset in the middle of a sector with the gate held high through it
    e.make_payload(SEED_PAYLOAD_CUT, data);
    gate = e.gates_seen;
    fork
      e.send_packet(16'h7002, data, PACE_FAST, gate, none, 1, 1);
      begin
        e.gate_rise(SET_FAST, 16'h7002, 1'b1);
        e.idle(1500);
        e.check_model("cut");
        e.reset_channel(8);
      end
    join

    // The held gate rises in the first cycle after reset and is refused, since no code is valid.
    // The ID read below starts its access in that same cycle.
    e.accept_next = 1'b0;
    e.h.read_ok(16'h0000, value);
    if (value != 32'h4D4B_5244) e.fail($sformatf("first access after reset read ID 0x%08x", value));
    e.h.read_expect(e.WSTAT_LEVEL, 32'h0);
    e.h.write_ok(e.IRQ_ENABLE, e.IRQ_WSTAT_READY);
    e.make_payload(SEED_PAYLOAD_HELD, data);
    e.send_packet(16'h7003, data, PACE_FAST, 0, none, 1, 1);
    e.gate_fall_at(e.h.cycle + 2);
    e.check_status("held", 0);
    e.check_model("held");
    e.expect_errors("held", e.ERR_GATE_REFUSED);

    // Reload the code, the zone set survives reset
    e.idle(100);
    e.load_code("code_23x152");
    e.make_payload(SEED_PAYLOAD_AFTER, data);
    e.write_sector("after", SET_FAST, 16'h7004, 16'h7004, data, PACE_RANDOM, none, 5, 1, FALL_LATE,
                   0, 1'b1);

    // Reset while idle, then read in the first cycle after it
    e.idle(100);
    e.reset_channel(4);
    e.h.read_ok(16'h0000, value);
    if (value != 32'h4D4B_5244) e.fail($sformatf("first access after reset read ID 0x%08x", value));
    e.h.read_expect(e.CODE_STATUS, 32'h0, 32'h1);
    e.note("idle reset: ID read right after reset, code invalid");
  endtask

  initial begin
    e.start(400000);
    gates();
    underrun();
    packets();
    corner();
    reset();
    e.finish("write_errors");
  end

endmodule
