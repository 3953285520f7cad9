// Combined readers decode a sector that reader 0 alone fails on

module rt_tdmr_combine_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_tdmr_combine");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_BOTH = 2;
  localparam int SET_ALONE = 9;
  localparam logic [15:0] SCRAMBLER = 16'h4A1E;
  localparam logic [63:0] SEED_PAYLOAD_GAIN = 64'h7D40_0009_6A17_0001;

  logic [DATA_W-1:0] data[$];
  logic [DATA_W-1:0] word;
  int status;
  int status_one;
  int differ;

  initial begin
    wait (active);
    td.start();
    h.watchdog_limit = 400000;
    h.reset(8);
    td.write_pair("combine", SET_BOTH, SET_ALONE, SCRAMBLER, SEED_PAYLOAD_GAIN, 16'h6B10, data);

    // Both readers: the model's status beat, which must be OK, and the payload
    td.play("combine", SET_BOTH, 16'h6B11);
    td.take_record("combine_both", data, word, differ);
    td.check_model("combine", 0, word, 2, status);
    if (status != rt.STATUS_OK)
      h.fail("tdmr: the model no longer decodes the sector with both readers");
    if (differ != 0) h.fail($sformatf("tdmr: both readers OK with %0d data beats wrong", differ));

    // Reader 0 alone on the same words: the model and the RTL must both fail the sector
    td.play("combine", SET_ALONE, 16'h6B12);
    td.take_record("combine_alone", data, word, differ);
    td.check_model("combine", 0, word, 2, status);
    td.check_model("combine", 0, word, 1, status_one);
    if (status == rt.STATUS_OK || status_one == rt.STATUS_OK)
      h.fail("tdmr: the model decodes the sector with reader 0 alone");
    if (int'(word[19:16]) == rt.STATUS_OK) h.fail("tdmr: reader 0 alone decoded the sector");
    if (differ == 0) h.fail("tdmr: a failed record carries the payload unchanged");

    rt.expect_quiet(2000);
    h.note($sformatf(
           "rt_tdmr_combine: both readers OK, reader 0 alone status %0d, %0d data beats wrong",
           word[19:16],
           differ
           ));
    h.note("rt_tdmr_combine: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_tdmr_combine_tb test_rt_tdmr_combine ();
