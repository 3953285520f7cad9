// Credit pool registers

module top_credit_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("top_credit");
    if (active) rt.active = 1'b1;
  end

  localparam logic [APB_ADDR_W-1:0] CREDIT_CAP = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] CREDIT = 16'h003C;
  localparam int SET_NORMAL = 5;
  localparam logic [15:0] SCRAMBLER = 16'h1D2C;
  localparam logic [63:0] SEED_PAYLOAD = 64'h52D7_00C4_ED17_0001;
  localparam int SEED_CHANNEL = 7501;
  localparam int SMALL_CAP = 64;

  logic [DATA_W-1:0] data[$];
  bit polling = 1'b0;
  int reads = 0;
  int lowest = 0;
  int highest = 0;
  int cap_now = 0;

  // Sample the pool while a read runs and check its sign extension and cap
  task automatic poll_credit();
    logic [31:0] value;
    while (polling) begin
      h.read_ok(CREDIT, value);
      if (value[31:24] !== {8{value[23]}})
        h.fail($sformatf("CREDIT 0x%08x not sign-extended", value));
      if (cap_now != 0 && int'(signed'(value)) > cap_now)
        h.fail($sformatf("CREDIT %0d above the cap %0d", int'(signed'(value)), cap_now));
      if (reads == 0 || int'(signed'(value)) < lowest) lowest = int'(signed'(value));
      if (reads == 0 || int'(signed'(value)) > highest) highest = int'(signed'(value));
      reads++;
    end
  endtask

  // Read one sector while polling the pool
  task automatic read_polled(input string name, input logic [TAG_W-1:0] tag);
    reads   = 0;
    polling = 1'b1;
    fork
      poll_credit();
      begin
        rt.play("credit", SET_NORMAL, tag, 0);
        rt.expect_record(name, tag, rt.STATUS_OK, data);
        h.wait_cycles(200);
        polling = 1'b0;
      end
    join
    h.note($sformatf("top_credit: %s, %0d pool reads from %0d to %0d", name, reads, lowest, highest
           ));
  endtask

  initial begin
    logic [31:0] first;
    logic [31:0] second;

    wait (active);
    h.watchdog_limit = 3000000;
    h.reset(8);

    // Check reset values, the cap field and the read-only pool
    h.note("top_credit: registers");
    h.read_expect(CREDIT_CAP, '0);
    h.read_expect(CREDIT, '0);
    h.write_ok(CREDIT_CAP, 32'hFFFF_FFFF);
    h.read_expect(CREDIT_CAP, 32'h007F_FFFF);
    h.write_err(CREDIT, 32'h1);
    h.read_expect(CREDIT, '0);

    // Hold the pool under a small cap, so the engine's busy cycles take it negative
    rt.program_set(SET_NORMAL, 1.5, SCRAMBLER);
    rt.load("code_23x152");
    rt.make_payload(SEED_PAYLOAD, data);
    rt.write_sector("credit", SET_NORMAL, 16'hC400, data);
    rt.render(
        "credit", $sformatf(
        "--bits-file %s/credit.bits --ratio 1.5 --seed %0d --tail 200", rt.outdir, SEED_CHANNEL));
    cap_now = SMALL_CAP;
    h.write_ok(CREDIT_CAP, 32'(SMALL_CAP));
    read_polled("capped", 16'hC401);
    if (lowest >= 0) h.fail("the pool never went below zero under a small cap");
    if (highest != SMALL_CAP) h.fail($sformatf("the pool peaked at %0d, not at the cap", highest));

    // The default cap lets the zone budget in at the next sync mark
    cap_now = 0;
    h.write_ok(CREDIT_CAP, '0);
    read_polled("default", 16'hC402);
    if (highest <= SMALL_CAP) h.fail("the budget never raised the pool under the default cap");

    // An idle pool stays put, and a lower cap brings it down in the next cycle
    h.read_ok(CREDIT, first);
    h.wait_cycles(100);
    h.read_ok(CREDIT, second);
    if (first !== second) h.fail($sformatf("idle pool moved from 0x%08x to 0x%08x", first, second));
    if (int'(signed'(first)) <= 1000) h.fail($sformatf("idle pool %0d too low to lower", first));
    h.write_ok(CREDIT_CAP, 32'd1000);
    h.read_expect(CREDIT, 32'd1000);
    h.write_ok(CREDIT_CAP, '0);
    h.read_expect(CREDIT, 32'd1000);

    // Reset clears both
    h.reset(8);
    h.read_expect(CREDIT, '0);
    h.read_expect(CREDIT_CAP, '0);
    h.note("top_credit: PASS");
    $finish;
  end

endmodule

bind mk_tb_top top_credit_tb test_top_credit ();
