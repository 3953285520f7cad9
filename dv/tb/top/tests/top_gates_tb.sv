// Gate rule test through the top

module top_gates_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("top_gates");
  end

  string events[$];
  string codes_dir;

  // Log gate events as "cycle name set tag"
  always @(negedge h.clk iff active) begin
    if (h.rst_n) begin
      if (h.dut.rd_start) events.push_back(event_text("rd_start", 1'b1));
      if (h.dut.wr_start) events.push_back(event_text("wr_start", 1'b1));
      if (h.dut.sv_start) events.push_back(event_text("sv_start", 1'b1));
      if (h.dut.wr_ignore) events.push_back(event_text("wr_ignore", 1'b1));
      if (h.dut.rd_stop) events.push_back(event_text("rd_stop", 1'b0));
      if (h.dut.wr_stop) events.push_back(event_text("wr_stop", 1'b0));
      if (h.dut.sv_stop) events.push_back(event_text("sv_stop", 1'b0));
    end
  end

  function automatic string event_text(input string name, input bit fields);
    if (fields) return $sformatf("%0d %s %0d %04x", h.cycle, name, h.dut.gate_set, h.dut.gate_tag);
    return $sformatf("%0d %s", h.cycle, name);
  endfunction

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
      h.fail($sformatf("%s: %0d events seen, %0d expected", scenario, events.size(), expected.size()
             ));
    end
    foreach (expected[i]) begin
      if (events[i] != expected[i]) begin
        h.fail($sformatf("%s: event '%s' seen, '%s' expected", scenario, events[i], expected[i]));
      end
    end
    events = {};
    h.note({scenario, ": events as expected"});
  endtask

  // Check and clear the sticky errors
  task automatic expect_errors(input logic [31:0] expected, input string scenario);
    h.read_expect(16'h0020, expected);
    h.write_ok(16'h0020, 32'h7F);
    h.read_expect(16'h0020, 32'h0);
  endtask

  // Every start is followed by the row broadcast from the next cycle
  always @(negedge h.clk iff active) begin
    if (h.rst_n && (h.dut.rd_start || h.dut.wr_start || h.dut.sv_start)) begin
      automatic int set = int'(h.dut.gate_set);
      fork
        begin
          @(negedge h.clk);
          if (!h.dut.zrow.valid || (h.dut.zrow.index != 0) || (int'(h.dut.zrow.set) != set)) begin
            h.fail("row 0 is not broadcast two cycles after the edge");
          end
        end
      join_none
    end
  end

  initial begin
    mk_tb_pkg::mk_tb_code code;
    logic [31:0] status;
    longint rise;
    longint edge_cycle;
    string expected[$];

    wait (active);

    h.note("top_gates: start");
    h.ws_auto = 1'b1;
    if (!$value$plusargs("codes=%s", codes_dir)) h.fail("missing +codes=<folder>");

    // A servo gate held through reset rises in the first cycle after reset
    h.sv_gate  <= 1'b1;
    h.gate_set <= 4'd3;
    h.gate_tag <= 16'h00A1;
    h.reset(4);
    @(negedge h.clk);
    edge_cycle = h.cycle + 1;
    h.wait_cycles(80);
    h.gate_fall(h.GATE_SERVO);
    h.wait_cycles(4);
    expected = {
      start_text(edge_cycle + 1, "sv_start", 3, 'h00A1), stop_text(h.last_fall_cycle + 1, "sv_stop")
    };
    expect_events(expected, "gate high through reset");
    expect_errors(32'h0, "gate high through reset");

    // Read and write gates are refused while no code is valid
    h.wait_cycles(70);
    h.gate_pulse(h.GATE_READ, 4'd1, 16'h0101, 20);
    h.wait_cycles(70);
    h.gate_pulse(h.GATE_WRITE, 4'd2, 16'h0202, 20);
    rise = h.last_rise_cycle;
    h.wait_cycles(4);
    expected = {start_text(rise + 1, "wr_ignore", 2, 'h0202)};
    expect_events(expected, "refused without a code");
    expect_errors(32'h4, "refused without a code");

    // Load a valid code once the refused write gate's packet is drained
    h.wait_write_idle();
    code = new();
    code.read({codes_dir, "/code_17x152"});
    h.load_code(code, status);
    if (status[0] !== 1'b1) h.fail($sformatf("code not accepted, CODE_STATUS 0x%08x", status));

    // An accepted read gate gives a start and a stop
    h.wait_cycles(70);
    h.gate_pulse(h.GATE_READ, 4'd7, 16'hBEEF, 100);
    rise = h.last_rise_cycle;
    h.wait_cycles(4);
    expected = {
      start_text(rise + 1, "rd_start", 7, 'hBEEF), stop_text(h.last_fall_cycle + 1, "rd_stop")
    };
    expect_events(expected, "accepted read gate");

    // Close rule: 63 cycles after an edge is ignored, 64 is accepted
    h.wait_cycles(70);
    h.gate_pulse(h.GATE_READ, 4'd4, 16'h0004, 10);
    edge_cycle = h.last_rise_cycle;
    expected = {
      start_text(edge_cycle + 1, "rd_start", 4, 'h0004), stop_text(h.last_fall_cycle + 1, "rd_stop")
    };
    while (h.cycle < edge_cycle + 62) @(negedge h.clk);
    h.gate_rise(h.GATE_WRITE, 4'd5, 16'h0005);
    if (h.last_rise_cycle != edge_cycle + 63) h.fail("close-rule stimulus misplaced");
    expected.push_back(start_text(edge_cycle + 64, "wr_ignore", 5, 'h0005));
    h.gate_fall(h.GATE_WRITE);
    h.wait_cycles(70);
    h.gate_pulse(h.GATE_WRITE, 4'd6, 16'h0006, 10);
    edge_cycle = h.last_rise_cycle;
    expected.push_back(start_text(edge_cycle + 1, "wr_start", 6, 'h0006));
    expected.push_back(stop_text(h.last_fall_cycle + 1, "wr_stop"));
    while (h.cycle < edge_cycle + 63) @(negedge h.clk);
    h.gate_pulse(h.GATE_READ, 4'd8, 16'h0008, 10);
    if (h.last_rise_cycle != edge_cycle + 64) h.fail("close-rule stimulus misplaced");
    expected.push_back(start_text(edge_cycle + 65, "rd_start", 8, 'h0008));
    expected.push_back(stop_text(h.last_fall_cycle + 1, "rd_stop"));
    h.wait_cycles(4);
    expect_events(expected, "close rule at 63 and 64 cycles");
    expect_errors(32'h2, "close rule");

    // Overlap: a write gate rising under a read gate is ignored until it falls
    h.wait_cycles(70);
    h.gate_rise(h.GATE_READ, 4'd9, 16'h0009);
    expected = {start_text(h.last_rise_cycle + 1, "rd_start", 9, 'h0009)};
    h.wait_cycles(70);
    h.gate_rise(h.GATE_WRITE, 4'd10, 16'h000A);
    expected.push_back(start_text(h.last_rise_cycle + 1, "wr_ignore", 10, 'h000A));
    h.wait_cycles(10);
    h.gate_fall(h.GATE_READ);
    expected.push_back(stop_text(h.last_fall_cycle + 1, "rd_stop"));
    h.wait_cycles(70);
    h.gate_pulse(h.GATE_READ, 4'd11, 16'h000B, 10);
    h.wait_cycles(10);
    h.gate_fall(h.GATE_WRITE);
    h.wait_cycles(4);
    expect_events(expected, "overlapping gates");
    expect_errors(32'h1, "overlapping gates");

    // Read and write gates rising in one cycle are both ignored
    h.wait_cycles(70);
    fork
      h.gate_pulse(h.GATE_READ, 4'd12, 16'h000C, 20);
      h.gate_pulse(h.GATE_WRITE, 4'd12, 16'h000C, 20);
    join
    expected = {start_text(h.last_rise_cycle + 1, "wr_ignore", 12, 'h000C)};
    h.wait_cycles(4);
    expect_events(expected, "gates rising together");
    expect_errors(32'h1, "gates rising together");

    // A servo gate is not held back by the code, a read gate under it is ignored
    h.wait_cycles(70);
    h.gate_rise(h.GATE_SERVO, 4'd13, 16'h000D);
    expected = {start_text(h.last_rise_cycle + 1, "sv_start", 13, 'h000D)};
    h.wait_cycles(5);
    h.gate_pulse(h.GATE_READ, 4'd13, 16'h000E, 5);
    h.gate_fall(h.GATE_SERVO);
    expected.push_back(stop_text(h.last_fall_cycle + 1, "sv_stop"));
    h.wait_cycles(4);
    expect_events(expected, "read gate under a servo gate");
    expect_errors(32'h1, "read gate under a servo gate");

    // A started load invalidates the code and gates are refused again
    h.wait_write_idle();
    h.write_ok(16'h0010, 32'h1);
    h.read_expect(16'h0018, 32'h2, 32'h7);
    h.wait_cycles(70);
    h.gate_pulse(h.GATE_READ, 4'd14, 16'h000F, 10);
    h.wait_cycles(4);
    expected = {};
    expect_events(expected, "read gate during a load");
    expect_errors(32'h4, "read gate during a load");

    // A gate that goes high in the cycle reset rises is seen rising in the next cycle
    fork
      h.reset(4);
      begin
        repeat (5) @(posedge h.clk);
        h.sv_gate  <= 1'b1;
        h.gate_set <= 4'd1;
        h.gate_tag <= 16'h0011;
      end
    join
    @(negedge h.clk);
    if (!h.sv_gate || !h.rst_n) h.fail("reset-edge stimulus misplaced");
    edge_cycle = h.cycle + 1;
    h.wait_cycles(80);
    h.gate_fall(h.GATE_SERVO);
    h.wait_cycles(4);
    expected = {
      start_text(edge_cycle + 1, "sv_start", 1, 'h0011), stop_text(h.last_fall_cycle + 1, "sv_stop")
    };
    expect_events(expected, "gate rising with reset");
    expect_errors(32'h0, "gate rising with reset");

    // Reset leaves the code invalid
    h.gate_pulse(h.GATE_READ, 4'd2, 16'h0012, 10);
    h.wait_cycles(4);
    expected = {};
    expect_events(expected, "read gate after reset");
    expect_errors(32'h4, "read gate after reset");

    h.note("top_gates: PASS");
    $finish;
  end

endmodule

bind mk_tb_top top_gates_tb test_top_gates ();
