// Combined readers decode a sector that reader 0 alone fails on

module rt_tdmr_gain_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_tdmr_gain");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_BOTH = 2;
  localparam int SET_ALONE = 9;
  localparam logic [15:0] SCRAMBLER = 16'h4A1E;
  localparam logic [63:0] SEED_PAYLOAD_GAIN = 64'h7D40_0009_6A17_0001;

  logic [DATA_W-1:0] data[$];
  logic [DATA_W-1:0] word;
  string both_rows;
  string alone_rows;
  int seed;
  real ratio;
  int status;
  int status_one;
  int differ;

  initial begin
    wait (active);
    td.start();
    if (!$value$plusargs("eq_alone=%s", alone_rows)) h.fail("missing +eq_alone=<zone rows file>");
    if (!$value$plusargs("tdmr_seed=%d", seed)) h.fail("missing +tdmr_seed=<channel seed>");
    if (!$value$plusargs("tdmr_ratio=%f", ratio)) h.fail("missing +tdmr_ratio=<samples per bit>");
    h.watchdog_limit = 400000;
    h.reset(8);

    // Reader 0 alone: the same build and samples, reader 1's taps zero, reader 0 fitted alone
    both_rows = rt.eq_rows;
    rt.program_set(SET_BOTH, ratio, SCRAMBLER);
    rt.eq_rows = alone_rows;
    rt.program_set(SET_ALONE, ratio, SCRAMBLER);
    rt.eq_rows = both_rows;
    for (int row = 5; row <= 6; row++) begin
      for (int bit_index = (row == 5) ? 64 : 0; bit_index < 128; bit_index++) begin
        if (rt.zone_image[SET_ALONE][row][bit_index] !== 1'b0) begin
          h.fail($sformatf(
                 "reader 1 tap bit %0d of row %0d is set in the reader 0 rows", bit_index, row));
        end
      end
    end

    rt.load("code_23x152");
    rt.make_payload(SEED_PAYLOAD_GAIN, data);
    rt.write_sector("gain", SET_BOTH, 16'h6A10, data);
    td.render("gain", $sformatf(
              "--ratio %0.4f --reader-delay 1.25 --seed %0d --tail 200", ratio, seed));
    td.program_delay(SET_BOTH, "gain");
    td.program_delay(SET_ALONE, "gain");

    // Both readers: the payload, and the model's status beat
    td.play("gain", SET_BOTH, 16'h6A11);
    rt.expect_record("gain_both", 16'h6A11, rt.STATUS_OK, data);
    td.check_model("gain", 0, rt.last_status, 2, status);

    // Reader 0 alone on the same words: the model and the RTL must both fail the sector
    td.play("gain", SET_ALONE, 16'h6A12);
    td.take_record("gain_alone", data, word, differ);
    td.check_model("gain", 0, word, 2, status);
    td.check_model("gain", 0, word, 1, status_one);
    if (status == rt.STATUS_OK) h.fail("tdmr: the model decodes the sector with reader 0 alone");
    if (int'(word[19:16]) == rt.STATUS_OK) h.fail("tdmr: reader 0 alone decoded the sector");
    if (differ == 0) h.fail("tdmr: a failed record carries the payload unchanged");

    rt.expect_quiet(2000);
    h.note($sformatf(
           "rt_tdmr_gain: both readers OK, reader 0 alone status %0d, %0d data beats wrong",
           word[19:16],
           differ
           ));
    h.note("rt_tdmr_gain: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_tdmr_gain_tb test_rt_tdmr_gain ();
