// Round trip through the RTL write path, compared with the C model sector by sector

module rt_write_model_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("rt_write_model");
    if (active) rt.active = 1'b1;
  end

  localparam int SET = 3;
  localparam real RATIO = 1.5;
  localparam logic [15:0] SCRAMBLER = 16'h1D2C;
  localparam real SNR_CLEAN = 30.0;
  localparam real SNR_NOISY = 23.0;

  int sectors = 0;

  // Written bits of the sector against the write path model run on the same payload seed
  task automatic compare_written(input string name, input string code, input int first,
                                 input logic [63:0] payload_seed, input logic [DATA_W-1:0] data[$]);
    string prefix;
    string command;
    string line;
    int fd;
    int status;
    int index;
    int cycle;
    int count;
    logic [7:0] bits;
    logic [31:0] precomp;
    logic [DATA_W-1:0] word;
    int words;

    prefix = {rt.outdir, "/", name, "_model"};
    command = $sformatf(
        "%s/wpath_vectors %s/dv/tests/cases/codes %s 0x%06x 200 24 0x6D9C37 0 0 0 32 0xC3A5 0 0x%04x 0x%016x %s > %s.log 2>&1",
        model_bin(),
        rt.root,
        code,
        longint'($floor(
            RATIO * 4194304.0 + 0.5
        )),
        SCRAMBLER,
        payload_seed,
        prefix,
        prefix
    );
    status = $system(command);
    if (status != 0) h.fail($sformatf("write path model failed for %s, exit %0d", name, status));

    // Payload of the model equals the stream sent
    fd = $fopen({prefix, "_payload.hex"}, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s_payload.hex", prefix));
    words = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h", word) != 1) h.fail($sformatf("unparsed payload line: %s", line));
      if (words >= data.size() || word !== data[words])
        h.fail($sformatf("%s: model payload word %0d differs from the stream", name, words));
      words++;
    end
    $fclose(fd);
    if (words != data.size()) h.fail($sformatf("%s: model payload has %0d words", name, words));

    // Every cycle with bits, in order
    fd = $fopen({prefix, "_pins.txt"}, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s_pins.txt", prefix));
    index = first;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%d %d %h %h", cycle, count, bits, precomp) != 4)
        h.fail($sformatf("unparsed pin line: %s", line));
      if (count == 0) continue;
      while (index < h.wr_log.size() && h.wr_log[index].count == '0) index++;
      if (index >= h.wr_log.size())
        h.fail($sformatf("%s: o_wr_bits ended before the model's cycle %0d", name, cycle));
      if (int'(h.wr_log[index].count) != count || h.wr_log[index].bits !== bits ||
          32'(h.wr_log[index].precomp) !== precomp)
        h.fail($sformatf(
               "%s: written cycle %0d has count %0d bits 0x%02x precomp 0x%08x, model %0d 0x%02x 0x%08x",
               name,
               cycle,
               h.wr_log[index].count,
               h.wr_log[index].bits,
               32'(h.wr_log[index].precomp),
               count,
               bits,
               precomp
               ));
      index++;
    end
    $fclose(fd);
    while (index < h.wr_log.size() && h.wr_log[index].count == '0) index++;
    if (index != h.wr_log.size())
      h.fail($sformatf("%s: o_wr_bits wrote past the model's sector", name));
    h.note($sformatf("rt_write_model: %s written bits equal the write path model", name));
  endtask

  function automatic string model_bin();
    string bin;
    if (!$value$plusargs("model_bin=%s", bin)) h.fail("missing +model_bin=<model tools folder>");
    return bin;
  endfunction

  // Write through the RTL, render, read back and compare the record with the read chain model
  task automatic sector(input string name, input string code, input logic [15:0] tag,
                        input logic [63:0] payload_seed, input int channel_seed, input real snr);
    logic [DATA_W-1:0] data[$];
    int first;
    rt.make_payload(payload_seed, data);
    first = h.wr_log.size();
    rt.write_sector(name, SET, tag, data);
    compare_written(name, code, first, payload_seed, data);
    rt.snr = snr;
    rt.render(name, $sformatf(
              "--bits-file %s/%s.bits --ratio %0.2f --seed %0d --tail 200",
              rt.outdir,
              name,
              RATIO,
              channel_seed
              ));
    rt.play(name, SET, tag, 0);
    rt.expect_record(name, tag, rt.STATUS_OK, data);
    sectors++;
  endtask

  initial begin
    wait (active);
    #1;
    if (!rt.model_status) h.fail("rt_write_model runs with +model_status only");
    h.watchdog_limit = 600000;
    h.reset(8);
    rt.program_set(SET, RATIO, SCRAMBLER);

    // Both codes, each at a clean and a noisy SNR
    rt.load("code_23x152");
    sector("wide_clean", "code_23x152", 16'h7A01, 64'h52D7_7A01_0000_0001, 7101, SNR_CLEAN);
    sector("wide_noisy", "code_23x152", 16'h7A02, 64'h52D7_7A02_0000_0002, 7102, SNR_NOISY);
    h.wait_cycles(50);
    rt.load("code_17x152");
    sector("narrow_clean", "code_17x152", 16'h7A03, 64'h52D7_7A03_0000_0003, 7103, SNR_CLEAN);
    sector("narrow_noisy", "code_17x152", 16'h7A04, 64'h52D7_7A04_0000_0004, 7104, SNR_NOISY);

    rt.expect_quiet(2000);
    h.note($sformatf(
           "rt_write_model: %0d sectors equal the write path and read chain models", sectors));
    h.note("rt_write_model: PASS");
    $finish;
  end

endmodule

bind mk_tb_top rt_write_model_tb test_rt_write_model ();
