// Round trips with a bit-rate offset

module rt_offset_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_offset");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_FAST = 11;
  localparam int SET_SLOW = 12;
  localparam logic [63:0] SEED_PAYLOAD_FAST = 64'h52D7_000B_0FF5_0102;
  localparam logic [63:0] SEED_PAYLOAD_SLOW = 64'h52D7_000C_0FF5_0240;
  localparam int SEED_CHANNEL_FAST = 10203;
  localparam int SEED_CHANNEL_SLOW = 24003;

  // Write at the nominal rate and render the read-back with an offset
  task automatic round_trip(input string name, input int set, input real ratio, input real offset,
                            input logic [15:0] tag, input logic [63:0] payload_seed,
                            input int channel_seed);
    logic [DATA_W-1:0] data[$];
    rt.make_payload(payload_seed, data);
    rt.write_sector(name, set, tag, data);
    rt.render(name, $sformatf(
              "--bits-file %s/%s.bits --ratio %0.4f --offset %0.4f --seed %0d --tail 200",
              rt.outdir,
              name,
              ratio,
              offset,
              channel_seed
              ));
    rt.play(name, set, tag, 0);
    rt.expect_record(name, tag, rt.STATUS_OK, data);
  endtask

  initial begin
    wait (active);
    h.watchdog_limit = 400000;
    h.reset(8);
    rt.program_set(SET_FAST, 1.02, 16'hB00F);
    rt.program_set(SET_SLOW, 2.4, 16'h51A0);
    rt.load("code_23x152");

    // The fastest rate with +0.3% keeps the elastic buffer nearly full
    round_trip("fast_plus", SET_FAST, 1.02, 0.003, 16'h0F01, SEED_PAYLOAD_FAST, SEED_CHANNEL_FAST);
    round_trip("slow_minus", SET_SLOW, 2.4, -0.003, 16'h0F02, SEED_PAYLOAD_SLOW, SEED_CHANNEL_SLOW);

    rt.expect_quiet(2000);
    h.note("rt_offset: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_offset_tb test_rt_offset ();
