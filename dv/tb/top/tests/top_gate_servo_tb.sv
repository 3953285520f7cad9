// Servo gates rising in an open read or write gate

module top_gate_servo_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("top_gate_servo");
  end

  localparam logic [APB_ADDR_W-1:0] ERRORS = 16'h0020;
  localparam logic [31:0] GATE_OVERLAP = 32'h1;
  localparam int SPACING = 70;

  string events[$];
  string codes_dir;

  // Log gate events as "cycle name set tag"
  always @(negedge h.clk iff active) begin
    if (h.rst_n) begin
      if (h.dut.rd_start) events.push_back(start_text(h.cycle, "rd_start", h.dut.gate_set, h.dut.gate_tag));
      if (h.dut.wr_start) events.push_back(start_text(h.cycle, "wr_start", h.dut.gate_set, h.dut.gate_tag));
      if (h.dut.sv_start) events.push_back(start_text(h.cycle, "sv_start", h.dut.gate_set, h.dut.gate_tag));
      if (h.dut.wr_ignore) events.push_back(start_text(h.cycle, "wr_ignore", h.dut.gate_set, h.dut.gate_tag));
      if (h.dut.rd_stop) events.push_back(stop_text(h.cycle, "rd_stop"));
      if (h.dut.wr_stop) events.push_back(stop_text(h.cycle, "wr_stop"));
      if (h.dut.sv_stop) events.push_back(stop_text(h.cycle, "sv_stop"));
    end
  end

  function automatic string start_text(input longint cycle, input string name, input int set,
                                       input int tag);
    return $sformatf("%0d %s %0d %04x", cycle, name, set, tag);
  endfunction

  function automatic string stop_text(input longint cycle, input string name);
    return $sformatf("%0d %s", cycle, name);
  endfunction

  // Compare the logged events with the expected list and clear the log
  task automatic expect_events(input string expected[$], input string scenario);
    if (events.size() != expected.size()) begin
      foreach (events[i]) $display("  seen     %s", events[i]);
      foreach (expected[i]) $display("  expected %s", expected[i]);
      h.fail($sformatf("%s: %0d events seen, %0d expected", scenario, events.size(), expected.size()));
    end
    foreach (expected[i]) begin
      if (events[i] != expected[i])
        h.fail($sformatf("%s: event '%s' seen, '%s' expected", scenario, events[i], expected[i]));
    end
    events = {};
    h.note({scenario, ": events as expected"});
  endtask

  // Check and clear the sticky errors
  task automatic expect_errors(input logic [31:0] expected);
    h.read_expect(ERRORS, expected);
    h.write_ok(ERRORS, 32'h7F);
    h.read_expect(ERRORS, 32'h0);
  endtask

  // Raise a servo gate inside an open gate of the given kind, close the outer gate first, then
  // show that the servo gate is ignored until it falls and is accepted at its next edge
  task automatic servo_inside(input mk_tb_pkg::gate_kind_e outer, input string outer_name,
                              input logic [3:0] set, input logic [15:0] tag, input string scenario);
    string expected[$];
    h.wait_cycles(SPACING);
    h.gate_rise(outer, set, tag);
    expected = {start_text(h.last_rise_cycle + 1, {outer_name, "_start"}, set, tag)};
    h.wait_cycles(SPACING);
    h.gate_rise(h.GATE_SERVO, set + 4'd1, tag + 16'd1);
    h.wait_cycles(10);
    h.gate_fall(outer);
    expected.push_back(stop_text(h.last_fall_cycle + 1, {outer_name, "_stop"}));
    h.wait_cycles(SPACING);
    h.gate_fall(h.GATE_SERVO);
    h.wait_cycles(SPACING);
    h.gate_pulse(h.GATE_SERVO, set + 4'd2, tag + 16'd2, 20);
    expected.push_back(start_text(h.last_rise_cycle + 1, "sv_start", set + 4'd2, tag + 16'd2));
    expected.push_back(stop_text(h.last_fall_cycle + 1, "sv_stop"));
    h.wait_cycles(4);
    expect_events(expected, scenario);
    expect_errors(GATE_OVERLAP);
  endtask

  initial begin
    mk_tb_pkg::mk_tb_code code;
    logic [31:0] status;

    wait (active);
    h.note("top_gate_servo: start");
    h.ws_auto = 1'b1;
    if (!$value$plusargs("codes=%s", codes_dir)) h.fail("missing +codes=<folder>");
    h.reset(8);

    // Load a valid code, so that read and write gates are accepted
    code = new();
    code.read({codes_dir, "/code_17x152"});
    h.load_code(code, status);
    if (status[0] !== 1'b1) h.fail($sformatf("code not accepted, CODE_STATUS 0x%08x", status));
    expect_errors(32'h0);

    // Servo gate inside a read gate, then inside a write gate
    servo_inside(h.GATE_READ, "rd", 4'd2, 16'h5A10, "servo gate in an open read gate");
    h.wait_write_idle();
    servo_inside(h.GATE_WRITE, "wr", 4'd6, 16'h5A20, "servo gate in an open write gate");
    h.wait_write_idle();

    h.note("top_gate_servo: PASS");
    $finish;
  end

endmodule

bind mk_tb_top top_gate_servo_tb test_top_gate_servo ();
