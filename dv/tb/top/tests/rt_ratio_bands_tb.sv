// Round trips over the ratio bands with either offset sign

module rt_ratio_bands_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_ratio_bands");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_WRITE = 6;
  localparam int SET_FAST = 11;
  localparam int SET_MID = 13;
  localparam int SET_SLOW = 12;
  localparam logic [15:0] SCRAMBLER = 16'h1D2C;
  localparam real OFFSET = 0.003;
  localparam logic [63:0] SEED_PAYLOAD_BANDS = 64'h52D7_0010_BA4D_0001;
  localparam int SEED_CHANNEL_FAST_MINUS = 10211;
  localparam int SEED_CHANNEL_MID_MINUS = 15011;
  localparam int SEED_CHANNEL_MID_PLUS = 15012;
  localparam int SEED_CHANNEL_SLOW_PLUS = 24011;

  logic [DATA_W-1:0] data[$];

  // Render the written sector at one ratio and offset and read it back alone
  task automatic read_back(input string name, input int set, input real ratio, input real offset,
                           input logic [15:0] tag, input int channel_seed);
    rt.render(name, $sformatf(
              "--bits-file %s/bands.bits --ratio %0.4f --offset %0.4f --seed %0d --tail 200",
              rt.outdir,
              ratio,
              offset,
              channel_seed
              ));
    rt.play(name, set, tag, 0);
    rt.expect_record(name, tag, rt.STATUS_OK, data);
  endtask

  initial begin
    wait (active);
    h.watchdog_limit = 500000;
    h.reset(8);
    rt.program_set(SET_WRITE, 1.5, SCRAMBLER);
    rt.program_set(SET_FAST, 1.02, SCRAMBLER);
    rt.program_set(SET_MID, 1.5, SCRAMBLER);
    rt.program_set(SET_SLOW, 2.4, SCRAMBLER);
    rt.load("code_23x152");

    // Write once, since every set shares the format and the scrambler seed
    rt.make_payload(SEED_PAYLOAD_BANDS, data);
    rt.write_sector("bands", SET_WRITE, 16'hBA40, data);

    // Read back at the fastest rate slow, at 1.5 either way and at the slowest rate fast
    read_back("fast_minus", SET_FAST, 1.02, -OFFSET, 16'hBA41, SEED_CHANNEL_FAST_MINUS);
    read_back("mid_minus", SET_MID, 1.5, -OFFSET, 16'hBA42, SEED_CHANNEL_MID_MINUS);
    read_back("mid_plus", SET_MID, 1.5, OFFSET, 16'hBA43, SEED_CHANNEL_MID_PLUS);
    read_back("slow_plus", SET_SLOW, 2.4, OFFSET, 16'hBA44, SEED_CHANNEL_SLOW_PLUS);

    rt.expect_quiet(2000);
    h.note("rt_ratio_bands: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_ratio_bands_tb test_rt_ratio_bands ();
