// Write gates that find the queue full

module write_drop_tb;
  import mk_pkg::*;
  import write_tb_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("write_drop");
    if (active) wr.active = 1'b1;
  end

  localparam logic [31:0] ERR_WGATE_DROPPED = 32'h0000_0080;
  localparam int QUEUED = 8;
  localparam int SPACING = 100;
  localparam int SHORT_GATE = 20;
  localparam int CLOSE_GAP = 40;
  localparam int LONG_GATE = 6000;
  localparam int DRAIN_BEFORE_LATE = 3;
  localparam int SHORT_PACKET = 3;
  localparam logic [15:0] TAG_BASE = 16'h7000;
  localparam logic [15:0] USER_OTHER = 16'hD009;
  localparam logic [63:0] SEED_PAYLOAD_QUEUED = 64'hD409_0001_0E0E_0001;
  localparam logic [63:0] SEED_PAYLOAD_DROPPED = 64'hD409_0002_D409_0002;
  localparam logic [63:0] SEED_PAYLOAD_AFTER = 64'hD409_0003_600D_0003;

  logic [63:0] data[$];
  logic [63:0] packets[$][$];
  logic [15:0] users[$];
  int none[$];
  int first;

  // Read ERRORS, require exactly the expected bits and clear them
  task automatic errors_exactly(input string label, input logic [31:0] expected);
    h.read_expect(wr.ERRORS, expected);
    h.write_ok(wr.ERRORS, 32'h0000_00FF);
    wr.note($sformatf("%s: ERRORS 0x%08x as expected", label, expected));
  endtask

  // Short gate that writes nothing, accepted by the gate rules or not
  task automatic short_gate(input int index, input bit accepted, input int hold = SHORT_GATE);
    wr.gate_rise(SET_FAST, TAG_BASE + 16'(index), accepted);
    wr.gate_fall_at(h.cycle + hold);
  endtask

  // Send the packet of gate index and check the status the model expects for it
  task automatic drain(input int index);
    wr.send_packet(users[index], packets[index], PACE_FAST, first + index, none, 1, 1);
    wr.check_status($sformatf("gate_%0d", index), first + index);
  endtask

  initial begin
    wait (active);
    wr.start(200000);
    wr.program_zone(SET_FAST, ZONE_FAST);
    wr.load_code("code_23x152");
    errors_exactly("start", 32'h0);
    first = wr.gates_seen;

    // Packets of every gate, the dropped ones with their own first-beat tags
    for (int i = 0; i < QUEUED + 4; i++) begin
      wr.make_payload(SEED_PAYLOAD_QUEUED ^ 64'(i), data);
      users.push_back(TAG_BASE + 16'(i));
      packets.push_back(data);
    end
    users[QUEUED] = USER_OTHER;
    packets[QUEUED+1] = packets[QUEUED+1][0:SHORT_PACKET-1];
    wr.make_payload(SEED_PAYLOAD_DROPPED, data);
    packets[QUEUED+2] = data;

    // Fill the queue with eight short gates and no packets
    for (int i = 0; i < QUEUED; i++) begin
      short_gate(i, 1'b1);
      wr.idle(SPACING - SHORT_GATE);
    end
    errors_exactly("queue_full", 32'h0);

    // A ninth gate is dropped, a tenth too close to it is ignored and dropped, and an
    // eleventh held past a whole sector writes nothing
    short_gate(QUEUED, 1'b1);
    wr.idle(CLOSE_GAP - SHORT_GATE);
    short_gate(QUEUED + 1, 1'b0);
    wr.idle(SPACING);
    short_gate(QUEUED + 2, 1'b1, LONG_GATE);
    wr.idle(SPACING);
    wr.check_model("dropped");
    errors_exactly("dropped", ERR_WGATE_DROPPED | wr.ERR_GATE_CLOSE);

    // Drain a few queued gates, then raise a gate while dropped gates still wait
    for (int i = 0; i < DRAIN_BEFORE_LATE; i++) drain(i);
    short_gate(QUEUED + 3, 1'b1);
    wr.idle(SPACING);
    errors_exactly("late", ERR_WGATE_DROPPED);

    // Drain the rest in gate order, the dropped gates last
    for (int i = DRAIN_BEFORE_LATE; i < QUEUED + 4; i++) drain(i);
    wr.check_model("drained");
    wr.check_no_status("drained");
    errors_exactly("drained", 32'h0);

    // The next gate is accepted and writes its sector
    wr.idle(SPACING);
    wr.make_payload(SEED_PAYLOAD_AFTER, data);
    wr.write_sector("after", SET_FAST, TAG_BASE + 16'h100, TAG_BASE + 16'h100, data, PACE_FAST,
                    none, 1, 1, FALL_LATE, 0, 1'b1);
    errors_exactly("after", 32'h0);
    wr.finish("write_drop");
  end

endmodule

bind mk_tb_top write_drop_tb test_write_drop ();
