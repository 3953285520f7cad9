// Erasure detectors on either reader, both records and erasure entries against the model

module rt_tdmr_erase_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_tdmr_erase");
    if (active) rt.active = 1'b1;
  end

  localparam int SET_ERASE = 7;
  localparam logic [15:0] SCRAMBLER = 16'h1D2C;
  localparam logic [63:0] SEED_PAYLOAD = 64'h7D40_000E_E2A5_0001;
  localparam logic [APB_ADDR_W-1:0] ERASE_STAT = 16'h0080;
  localparam int CASES = 4;

  // Events in the codeword, in bits from the gate
  localparam int CW_OFFSET = 176;
  localparam int DROP_BIT = CW_OFFSET + 12000;
  localparam int DROP_BITS = 150;
  localparam int TA_BIT = CW_OFFSET + 26000;
  localparam int TA_BITS = 60;

  // Detector fields
  localparam int AGC_TARGET = 50;
  localparam int TA_THRESHOLD = 112;
  localparam int TA_COUNT = 1;
  localparam int DROP_THRESHOLD = 64;
  localparam int DROP_COUNT = 2;
  localparam int PRE = 1;
  localparam int POST = 2;

  // Readers of the drop-out and of the asperity in each case, and its channel seed
  localparam string CASE_NAME[CASES] = '{"reader0", "reader1", "both", "split"};
  localparam string DROP_READERS[CASES] = '{"0", "1", "01", "0"};
  localparam string TA_READERS[CASES] = '{"0", "1", "01", "1"};
  localparam int SEED_CHANNEL[CASES] = '{4401, 4402, 4403, 4404};

  logic [DATA_W-1:0] data[$];
  logic [DATA_W-1:0] word;
  logic [31:0] value;
  logic [15:0] tag;
  int status;
  int differ;
  int count;
  int counts[CASES];

  function automatic logic [127:0] cond_row();
    logic [127:0] row;
    row = '0;
    row[15:8] = 8'(rt.ASYM);
    row[23:16] = 8'(rt.AGC_GAIN0);
    row[30:24] = 7'(AGC_TARGET);
    row[47:40] = 8'(TA_THRESHOLD);
    row[55:48] = 8'(DROP_THRESHOLD);
    row[56] = 1'b1;
    row[57] = 1'b1;
    row[59:58] = 2'(TA_COUNT);
    row[61:60] = 2'(DROP_COUNT);
    row[63:62] = 2'(PRE);
    row[71:64] = 8'(POST);
    return row;
  endfunction

  initial begin
    wait (active);
    td.start();
    h.watchdog_limit = 600000;
    h.reset(8);
    rt.program_set(SET_ERASE, 1.5, SCRAMBLER);
    rt.zone_write(SET_ERASE, ZROW_COND, cond_row());
    rt.load("code_23x152");
    rt.make_payload(SEED_PAYLOAD, data);
    rt.write_sector("erase", SET_ERASE, 16'hE2A0, data);

    for (int c = 0; c < CASES; c++) begin
      tag = 16'hE2A1 + 16'(c);
      h.note($sformatf(
             "rt_tdmr_erase: drop-out on readers %s, asperity on readers %s",
             DROP_READERS[c],
             TA_READERS[c]
             ));
      td.render(CASE_NAME[c], $sformatf(
                "--ratio 1.5 --reader-delay 1.25 --seed %0d --tail 200 --dropout 1:%0d:%0d:0.9:%s --asperity 1:%0d:%0d:3:2000:%s",
                SEED_CHANNEL[c],
                DROP_BIT,
                DROP_BITS,
                DROP_READERS[c],
                TA_BIT,
                TA_BITS,
                TA_READERS[c]
                ), "erase");
      td.program_delay(SET_ERASE, CASE_NAME[c]);
      td.play(CASE_NAME[c], SET_ERASE, tag);

      // Record against the model, and the payload when the model decodes it
      td.take_record(CASE_NAME[c], data, word, differ);
      td.check_model(CASE_NAME[c], 0, word, 2, status);
      if (status == rt.STATUS_OK && differ != 0)
        h.fail($sformatf("rt_tdmr_erase: %s is OK with %0d data beats wrong", CASE_NAME[c], differ
               ));

      // Erasure entry of the gate against the model's count of either reader's flags
      td.model_erase(CASE_NAME[c], 0, 2, count);
      if (count == 0)
        h.fail($sformatf("the model flags no bit of %s, so it shows nothing", CASE_NAME[c]));
      h.read_ok(ERASE_STAT, value);
      if (!value[31] || value[15:0] !== tag || int'(value[30:16]) != count)
        h.fail($sformatf(
               "rt_tdmr_erase: %s ERASE_STAT 0x%08x, expected VALID, tag 0x%04x and count %0d",
               CASE_NAME[c],
               value,
               tag,
               count
               ));
      counts[c] = count;
      h.note($sformatf(
             "rt_tdmr_erase: %s status %0d and %0d erased bits, equal to the model",
             CASE_NAME[c],
             status,
             count
             ));
    end
    h.read_expect(ERASE_STAT, '0);

    rt.expect_quiet(2000);
    h.note($sformatf(
           "rt_tdmr_erase: erased bits %0d (reader 0), %0d (reader 1), %0d (both), %0d (split)",
           counts[0],
           counts[1],
           counts[2],
           counts[3]
           ));
    h.note("rt_tdmr_erase: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_tdmr_erase_tb test_rt_tdmr_erase ();
