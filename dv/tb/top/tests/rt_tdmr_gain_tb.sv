// Combined and reader 0 sets on the first gain case, both compared with the model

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
  int status;
  int status_one;
  int differ;

  // Take a record, compare its status beat with the model and its data with the payload if OK
  task automatic read_back(input string name, input int set, input logic [15:0] tag,
                           input int readers, output int model_status);
    td.play("gain", set, tag);
    td.take_record(name, data, word, differ);
    td.check_model("gain", 0, word, 2, model_status);
    if (model_status == rt.STATUS_OK && differ != 0)
      h.fail($sformatf("tdmr: %s is OK with %0d data beats wrong", name, differ));
    if (readers == 1) begin
      td.check_model("gain", 0, word, 1, status_one);
      if (status_one != model_status) h.fail("tdmr: the one-reader model differs from the two");
    end
  endtask

  initial begin
    wait (active);
    td.start();
    h.watchdog_limit = 400000;
    h.reset(8);
    td.write_pair("gain", SET_BOTH, SET_ALONE, SCRAMBLER, SEED_PAYLOAD_GAIN, 16'h6A10, data);

    // Both sets on the same words, each record equal to the model whatever its status
    read_back("gain_both", SET_BOTH, 16'h6A11, 2, status);
    h.note($sformatf("rt_tdmr_gain: joint set status %0d, equal to the model", status));
    read_back("gain_alone", SET_ALONE, 16'h6A12, 1, status);
    h.note($sformatf("rt_tdmr_gain: reader 0 set status %0d, equal to the model", status));

    rt.expect_quiet(2000);
    h.note($sformatf("rt_tdmr_gain: %0d status beats equal to the model", td.model_checks));
    h.note("rt_tdmr_gain: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_tdmr_gain_tb test_rt_tdmr_gain ();
