// Round-trip test environment

module rt_env;
  import mk_pkg::*;

  // Set by the selected round-trip test
  bit active = 1'b0;

  localparam logic [APB_ADDR_W-1:0] ERRORS = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] WSTAT = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] ZONE_BASE = 16'h2000;

  `include "rt_record.svh"

  localparam int READERS_TB = 1;

  localparam int STATUS_OK = 0;
  localparam int STATUS_NOSYNC = 5;
  localparam int STATUS_TRUNC = 6;

  // Sector format of every round-trip set
  localparam int PRE_LEN = 200;
  localparam int SM1_LEN = 24;
  localparam logic [31:0] SM1_PATTERN = 32'h006D_9C37;
  localparam int PAD_LEN = 32;
  localparam logic [15:0] PAD_PATTERN = 16'hC3A5;
  localparam int SYNC_MARGIN = 16;
  localparam int SYNC_LEN = 32;
  localparam int SM1_TOL = 2;

  // The generator starts each read gate 48 bits into the written preamble
  localparam int PRE_GATE_BITS = 48;

  // Back end with the first pass only and no deadline inside a test
  localparam int ITER_LIMIT = 20;
  localparam int BUDGET = 200000;
  localparam int SECTOR_TIME = 20000;
  localparam int COMMIT_TIME = 1000;
  localparam int GLOBAL_COST = 60000;

  // Unity-gain conditioning that removes the generator asymmetry
  localparam int AGC_GAIN0 = 64;
  localparam int ASYM = -9;

  string root = "";
  string python = "python3";
  string outdir = ".";
  string eq_rows = "";
  real snr = 30.0;
  int rs_taken = 0;
  logic [DATA_W-1:0] last_status;

  // Model check of status beats: rows written, code, and the last single gate played
  bit model_status = 1'b0;
  logic [127:0] zone_image[16][32];
  bit zone_written[16][32];
  string code_name = "";
  string played_name = "";
  int played_first = 0;
  int played_last = 0;
  int played_set = 0;
  logic [TAG_W-1:0] played_tag = '0;
  bit played_pair = 1'b0;

  initial begin
    wait (active);
    if (!$value$plusargs("root=%s", root)) h.fail("missing +root=<repository>");
    if (!$value$plusargs("outdir=%s", outdir)) h.fail("missing +outdir=<folder>");
    if (!$value$plusargs("eq=%s", eq_rows)) h.fail("missing +eq=<zone rows file>");
    void'($value$plusargs("python=%s", python));
    void'($value$plusargs("snr=%f", snr));
    model_status = $test$plusargs("model_status");
  end

  // Write one zone row over APB
  task automatic zone_write(input int set, input int row, input logic [127:0] value);
    zone_image[set][row]   = value;
    zone_written[set][row] = 1'b1;
    for (int w = 0; w < 4; w++) begin
      h.write_ok(ZONE_BASE + APB_ADDR_W'(16'h200 * set + 16'h10 * row + 4 * w), value[32*w+:32]);
    end
  endtask

  // Program one set: rate, format, back end, and the fitted equalizer and detector rows
  task automatic program_set(input int set, input real ratio, input logic [15:0] seed);
    logic [127:0] row;
    int fd;
    int index;
    int got;
    string line;
    int rows_read;
    int kp;
    int ki;
    longint ratio_q;
    longint freq_q;

    // Timing recovery with the recommended gains
    kp = (ratio < 1.35) ? 12 : (ratio < 2.0) ? 11 : 10;
    ki = (ratio < 1.35) ? 20 : 18;
    ratio_q = longint'($floor(ratio * 4194304.0 + 0.5));
    freq_q = longint'($floor(16777216.0 / (4.0 * ratio) + 0.5));
    row = '0;
    row[23:0] = 24'(ratio_q);
    row[47:24] = 24'(freq_q);
    row[52:48] = 5'(kp);
    row[57:53] = 5'(ki);
    row[64:58] = 7'd48;
    row[72:65] = 8'(-25);
    row[80:73] = 8'd18;
    zone_write(set, ZROW_ITR, row);

    row = '0;
    row[15:8] = 8'(ASYM);
    row[23:16] = 8'(AGC_GAIN0);
    zone_write(set, ZROW_COND, row);

    row = '0;
    row[11:0] = 12'(PRE_LEN);
    row[21:16] = 6'(SM1_LEN);
    row[63:32] = SM1_PATTERN;
    row[71:64] = 8'(PAD_LEN);
    row[95:80] = PAD_PATTERN;
    zone_write(set, ZROW_FRAME, row);

    // Open the window a margin ahead of the nominal end of SM1 as the gate sees it
    row = '0;
    row[5:0] = 6'd8;
    row[79:64] = 16'(PRE_LEN + SM1_LEN - 1 - PRE_GATE_BITS - SYNC_MARGIN);
    row[95:80] = 16'(SYNC_LEN);
    row[103:96] = 8'(SYNC_MARGIN);
    row[107:104] = 4'(SM1_TOL);
    row[111:108] = 4'(SM1_TOL);
    zone_write(set, ZROW_MARKS, row);

    row = '0;
    row[15:0] = seed;
    zone_write(set, 24, row);

    row = '0;
    row[7:0] = 8'(ITER_LIMIT);
    row[27:8] = 20'(BUDGET);
    row[43:28] = 16'(SECTOR_TIME);
    row[59:44] = 16'(COMMIT_TIME);
    row[75:60] = 16'(GLOBAL_COST);
    zone_write(set, 25, row);

    zone_write(set, 26, '0);

    // Equalizer and detector rows from the fit
    fd = $fopen(eq_rows, "r");
    if (fd == 0) h.fail($sformatf("cannot open zone rows %s", eq_rows));
    rows_read = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      got = $sscanf(line, "%d %h", index, row);
      if (got != 2) h.fail($sformatf("unparsed line in %s: %s", eq_rows, line));
      zone_write(set, index, row);
      rows_read++;
    end
    $fclose(fd);
    if (rows_read != 16) h.fail($sformatf("%s holds %0d rows, expected 16", eq_rows, rows_read));
    h.note($sformatf(
           "rt: set %0d programmed, ratio %0.3f (0x%06x), seed 0x%04x", set, ratio, ratio_q, seed));
  endtask

  // Load a code and require VALID
  task automatic load(input string name);
    mk_tb_pkg::mk_tb_code code;
    logic [31:0] status;
    code = new();
    code.read({root, "/dv/tests/cases/codes/", name});
    h.load_code(code, status);
    if (status[0] !== 1'b1)
      h.fail($sformatf("code %s not valid, CODE_STATUS 0x%08x", name, status));
    code_name = name;
    h.note($sformatf("rt: code %s loaded", name));
  endtask

  // Seeded splitmix64 payload
  function automatic void make_payload(input logic [63:0] seed, output logic [DATA_W-1:0] data[$]);
    logic [63:0] state;
    logic [63:0] value;
    state = seed;
    data  = {};
    for (int k = 0; k < DATA_BEATS; k++) begin
      state = state + 64'h9e37_79b9_7f4a_7c15;
      value = state;
      value = (value ^ (value >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      value = (value ^ (value >> 27)) * 64'h94d0_49bb_1331_11eb;
      data.push_back(value ^ (value >> 31));
    end
  endfunction

  // Write one sector and keep its o_wr_bits in <outdir>/<name>.bits
  task automatic write_sector(input string name, input int set, input logic [TAG_W-1:0] tag,
                              input logic [DATA_W-1:0] data[$]);
    int first;
    int waited;
    bit seen;
    bit sent;
    int fd;
    int bits;
    logic [31:0] status;

    first = h.wr_log.size();
    h.gate_rise(h.GATE_WRITE, 4'(set), tag);
    sent = 1'b0;
    fork
      begin
        h.ws_send(tag, data);
        sent = 1'b1;
      end
    join_none

    // Hold the gate until the write current has been on and gone off again
    seen   = 1'b0;
    waited = 0;
    forever begin
      @(negedge h.clk);
      if (h.wr_enable) seen = 1'b1;
      else if (seen) break;
      waited++;
      if (waited > 60000) h.fail($sformatf("sector %s never finished on the media", name));
    end
    h.gate_fall(h.GATE_WRITE);
    wait (sent);
    h.wait_write_idle();

    // Require a clean write status
    h.read_ok(WSTAT, status);
    if (status !== {1'b1, 10'd0, 5'd0, tag}) begin
      h.fail(
          $sformatf(
          "sector %s write status 0x%08x, expected 0x%08x", name, status, {1'b1, 10'd0, 5'd0, tag}
          ));
    end

    // Keep the written bits for the generator
    fd = $fopen({outdir, "/", name, ".bits"}, "w");
    if (fd == 0) h.fail($sformatf("cannot write %s/%s.bits", outdir, name));
    $fdisplay(fd, "# o_wr_bits of sector %s, tag 0x%04x: count, then hex bits with bit 0 first",
              name, tag);
    bits = 0;
    for (int i = first; i < h.wr_log.size(); i++) begin
      if (h.wr_log[i].count != '0) begin
        $fdisplay(fd, "%0d %02x", h.wr_log[i].count, h.wr_log[i].bits);
        bits += int'(h.wr_log[i].count);
      end
    end
    $fclose(fd);
    h.note($sformatf("rt: sector %s written, tag 0x%04x, %0d bits on the media", name, tag, bits));
  endtask

  // Run the channel generator and fail on any error
  task automatic render(input string name, input string args);
    string command;
    int code;
    command = $sformatf(
        "cd %s && %s dv/gen/channel.py %s --snr %0.1f --out %s/%s > %s/%s.gen.log 2>&1",
        root,
        python,
        args,
        snr,
        outdir,
        name,
        outdir,
        name
    );
    h.note($sformatf("rt: %s", command));
    h.adc_offset = 0.0;
    for (int i = 0; i + 9 < args.len(); i++) begin
      if (args.substr(i, i + 8) == "--offset ") h.adc_offset = args.substr(i + 9, args.len() - 1).atoreal();
    end
    code = $system(command);
    if (code != 0) h.fail($sformatf("channel generator failed for %s, exit %0d", name, code));
  endtask

  // Play <name>.samples into i_adc_data with a read gate from its gate word for gate_words
  // words, or to the end of the written bits plus tail_words when gate_words is 0. A second
  // gate in the file gets its own read gate, tagged next_tag on set next_set (or set), when
  // next is set.
  task automatic play(input string name, input int set, input logic [TAG_W-1:0] tag,
                      input int gate_words, input int tail_words = 24,
                      input logic [TAG_W-1:0] next_tag = '0, input bit next = 1'b0,
                      input int next_set = -1);
    int fd;
    string line;
    int cycles;
    int readers;
    int gate;
    int stop;
    int next_gate;
    int next_stop;
    int length;
    int edges;
    logic [63:0] word;
    logic [7:0] sample;
    logic [READERS_TB-1:0][LANES-1:0][ADC_W-1:0] adc;
    logic [READERS_TB-1:0][LANES-1:0][ADC_W-1:0] words[$];
    int count;

    // Fill the queue at a falling edge, so the harness takes word 0 at the next rising edge
    @(negedge h.clk);
    if (h.adc_words.size() != 0) h.fail("ADC queue was not empty before a sample file");
    fd = $fopen({outdir, "/", name, ".samples"}, "r");
    if (fd == 0) h.fail($sformatf("cannot open %s/%s.samples", outdir, name));
    gate = -1;
    next_gate = -1;
    count = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0) continue;
      if (line[0] == "#") begin
        if ($sscanf(
                line, "# cycles %d readers %d gate %d stop %d", cycles, readers, gate, stop
            ) == 4 && readers != READERS_TB) begin
          h.fail($sformatf("%s has %0d readers", name, readers));
        end
        void'($sscanf(line, "# next gate %d stop %d", next_gate, next_stop));
        continue;
      end
      if ($sscanf(line, "%h", word) != 1) h.fail($sformatf("unparsed sample line: %s", line));

      // Take the conditioned-scale bytes back to 6-bit ADC codes
      for (int l = 0; l < LANES; l++) begin
        sample = word[8*l+:8];
        if (sample[1:0] != 2'b00) h.fail($sformatf("sample 0x%02x is not an ADC code", sample));
        adc[0][l] = sample[7:2];
      end
      words.push_back(adc);
      count++;
    end
    $fclose(fd);
    if (gate < 0) h.fail($sformatf("%s has no gate line", name));
    if (count != cycles)
      h.fail($sformatf("%s holds %0d words, header says %0d", name, count, cycles));
    if (next && next_gate < 0) h.fail($sformatf("%s has no second gate", name));
    length = (gate_words > 0) ? gate_words : stop - gate + tail_words;
    if (gate + length > cycles) h.fail($sformatf("gate of %s runs past its samples", name));
    if (next && gate + length >= next_gate) h.fail($sformatf("gates of %s overlap", name));

    // Word i is driven in the cycle of rising edge i + 1 from here
    foreach (words[i]) h.adc_words.push_back(words[i]);
    edges = 0;
    gate_words_of(gate, gate + length - 1, set, tag, words[gate], edges);
    played_name  = name;
    played_first = gate;
    played_last  = gate + length - 1;
    played_set   = set;
    played_tag   = tag;
    played_pair  = next;
    h.note($sformatf(
           "rt: read gate tag 0x%04x over %s words %0d to %0d", tag, name, gate, gate + length - 1
           ));
    if (next) begin
      length = next_stop - next_gate + tail_words;
      if (next_gate + length > cycles)
        h.fail($sformatf("second gate of %s runs past its samples", name));
      gate_words_of(next_gate, next_gate + length - 1, (next_set < 0) ? set : next_set, next_tag,
                    words[next_gate], edges);
      h.note($sformatf(
             "rt: read gate tag 0x%04x over %s words %0d to %0d",
             next_tag,
             name,
             next_gate,
             next_gate + length - 1
             ));
    end

    // Let the rest of the file drain
    while (h.adc_words.size() != 0) @(posedge h.clk);
  endtask

  // Raise the read gate with word first and lower it after word last, counting rising edges
  task automatic gate_words_of(
      input int first, input int last, input int set, input logic [TAG_W-1:0] tag,
      input logic [READERS_TB-1:0][LANES-1:0][ADC_W-1:0] word, inout int edges);
    repeat (first - edges) @(posedge h.clk);
    fork
      begin
        @(posedge h.clk);
        @(negedge h.clk);
        if (!h.rd_gate || h.adc_data !== word) begin
          h.fail($sformatf(
                 "read gate edge missed its first ADC word, gate %0b word 0x%012x expected 0x%012x",
                 h.rd_gate,
                 h.adc_data,
                 word
                 ));
        end
      end
    join_none
    h.gate_rise(h.GATE_READ, 4'(set), tag);
    edges = first + 2;
    repeat (last + 1 - edges) @(posedge h.clk);
    h.gate_fall(h.GATE_READ);
    edges = last + 2;
  endtask

  // Wait for the next record and compare it
  task automatic expect_record(input string name, input logic [TAG_W-1:0] tag, input int status,
                               input logic [DATA_W-1:0] data[$], input int limit = 200000);
    int end_index;
    logic [DATA_W-1:0] word;
    int beats;

    // Find the status beat of the next record, with TUSER and TLAST
    find_record($sformatf("%s (tag 0x%04x)", name, tag), rs_taken, limit, end_index);

    // Data beats, then the status beat
    beats = end_index - rs_taken;
    if (beats != data.size()) begin
      h.fail($sformatf("record %s has %0d data beats, expected %0d", name, beats, data.size()));
    end
    for (int k = 0; k < beats; k++) begin
      word = h.rs_log[rs_taken+k].data;
      if (word !== data[k]) begin
        h.fail($sformatf(
               "record %s data beat %0d is 0x%016x, expected 0x%016x", name, k, word, data[k]));
      end
    end
    word = h.rs_log[end_index].data;
    if (word[15:0] !== tag || int'(word[19:16]) != status) begin
      h.fail(
          $sformatf(
          "record %s status beat 0x%016x, expected tag 0x%04x status %0d", name, word, tag, status
          ));
    end
    rs_taken = end_index + 1;
    last_status = word;
    if (model_status) model.check_rt_status(name, tag, status, word);
    h.note($sformatf(
           "rt: record %s ok, tag 0x%04x, status %0d, %0d data beats, %0d LDPC iterations, %0d corrected bits, energy %0d",
           name,
           tag,
           status,
           beats,
           word[31:24],
           word[47:32],
           word[63:48]
           ));
  endtask

  // No beat may follow the last expected record
  task automatic expect_quiet(input int cycles);
    repeat (cycles) @(negedge h.clk);
    if (h.rs_log.size() != rs_taken) begin
      h.fail(
          $sformatf(
          "%0d read-stream beats arrived after the last expected record", h.rs_log.size() - rs_taken
          ));
    end
  endtask

  // Run the read chain model on one gate of a sample file with the set's rows as programmed
  task automatic run_read_chain(input string name, input int first, input int last, input int set,
                                input logic [TAG_W-1:0] tag, input string options,
                                input string result_path);
    string bin;
    string rows_path;
    int fd;
    int code;
    if (!$value$plusargs("model_bin=%s", bin)) h.fail("missing +model_bin=<model tools folder>");
    rows_path = {result_path, ".rows"};
    fd = $fopen(rows_path, "w");
    if (fd == 0) h.fail($sformatf("cannot write %s", rows_path));
    for (int row = 0; row < 32; row++) begin
      if (zone_written[set][row]) $fdisplay(fd, "%0d %0d %032h", set, row, zone_image[set][row]);
    end
    $fclose(fd);
    code = $system(
        $sformatf(
            "%s/read_chain --code %s/dv/tests/cases/codes %s --rows %s --samples %s/%s.samples --gate %0d %0d %0d 0x%04x %s > %s",
            bin,
            root,
            code_name,
            rows_path,
            outdir,
            name,
            first,
            last,
            set,
            tag,
            options,
            result_path
        )
    );
    if (code != 0) h.fail($sformatf("read chain model failed for %s, exit %0d", name, code));
  endtask

endmodule
