// Top-level testbench harness

module mk_tb_harness
  import mk_pkg::*;
#(
    parameter int READERS = 1,
    parameter int ENGINES = 2,
    parameter int SLOTS = 8,
    parameter int RECOVERY_SLOTS = 2,
    parameter int Z = 256
);

  localparam real HALF_PERIOD = 1.389;

  // Gate kinds, kept as constants here so that tests reach them through h
  localparam mk_tb_pkg::gate_kind_e GATE_READ = mk_tb_pkg::KIND_READ;
  localparam mk_tb_pkg::gate_kind_e GATE_WRITE = mk_tb_pkg::KIND_WRITE;
  localparam mk_tb_pkg::gate_kind_e GATE_SERVO = mk_tb_pkg::KIND_SERVO;

  // One cycle of the writer-driver outputs
  typedef struct {
    longint                          cycle;
    logic                            enable;
    logic [LANES-1:0]                bits;
    logic [COUNT_W-1:0]              count;
    logic [LANES-1:0][PRECOMP_W-1:0] precomp;
  } wr_cycle_t;

  // One read-stream beat
  typedef struct {
    longint            cycle;
    logic [DATA_W-1:0] data;
    logic              user;
    logic              last;
  } rs_beat_t;

  // DUT pins
  logic                                                   clk = 1'b0;
  logic                                                   rst_n = 1'b0;
  logic        [   READERS-1:0][    LANES-1:0][ADC_W-1:0] adc_data = '0;
  logic                                                   rd_gate = 1'b0;
  logic                                                   wr_gate = 1'b0;
  logic                                                   sv_gate = 1'b0;
  logic        [     SET_W-1:0]                           gate_set = '0;
  logic        [     TAG_W-1:0]                           gate_tag = '0;
  logic                                                   rs_tvalid;
  logic                                                   rs_tready = 1'b0;
  logic        [    DATA_W-1:0]                           rs_tdata;
  logic                                                   rs_tuser;
  logic                                                   rs_tlast;
  logic                                                   ws_tvalid = 1'b0;
  logic                                                   ws_tready;
  logic        [    DATA_W-1:0]                           ws_tdata = '0;
  logic        [     TAG_W-1:0]                           ws_tuser = '0;
  logic                                                   ws_tlast = 1'b0;
  logic                                                   ss_tvalid;
  logic                                                   ss_tready = 1'b1;
  logic        [   SERVO_W-1:0]                           ss_tdata;
  logic                                                   ss_tlast;
  logic                                                   psel = 1'b0;
  logic                                                   penable = 1'b0;
  logic                                                   pwrite = 1'b0;
  logic        [APB_ADDR_W-1:0]                           paddr = '0;
  logic        [APB_DATA_W-1:0]                           pwdata = '0;
  logic        [           3:0]                           pstrb = '0;
  logic        [           2:0]                           pprot = '0;
  logic        [APB_DATA_W-1:0]                           prdata;
  logic                                                   pready;
  logic                                                   pslverr;
  logic                                                   wr_enable;
  logic        [     LANES-1:0]                           wr_bits;
  logic        [   COUNT_W-1:0]                           wr_count;
  logic        [     LANES-1:0][PRECOMP_W-1:0]            wr_precomp;
  logic                                                   irq;

  // Harness state
  longint                                                 cycle = 0;
  longint                                                 watchdog_limit = 200000;
  longint                                                 last_rise_cycle = 0;
  longint                                                 last_fall_cycle = 0;
  wr_cycle_t                                              wr_log                        [$];
  rs_beat_t                                               rs_log                        [$];
  int                                                     rs_ready_mode = 0;
  int                                                     rs_ready_period = 4;
  int unsigned                                            rs_ready_seed = 32'h5EED_0001;
  logic        [   READERS-1:0][    LANES-1:0][ADC_W-1:0] adc_words                     [$];

  // Bit-rate offset that the generator was given for the words being played
  real                                                    adc_offset = 0.0;

  mk_channel #(
      .READERS       (READERS),
      .ENGINES       (ENGINES),
      .SLOTS         (SLOTS),
      .RECOVERY_SLOTS(RECOVERY_SLOTS),
      .Z             (Z)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_adc_data  (adc_data),
      .i_rd_gate   (rd_gate),
      .i_wr_gate   (wr_gate),
      .i_sv_gate   (sv_gate),
      .i_gate_set  (gate_set),
      .i_gate_tag  (gate_tag),
      .o_rs_tvalid (rs_tvalid),
      .i_rs_tready (rs_tready),
      .o_rs_tdata  (rs_tdata),
      .o_rs_tuser  (rs_tuser),
      .o_rs_tlast  (rs_tlast),
      .i_ws_tvalid (ws_tvalid),
      .o_ws_tready (ws_tready),
      .i_ws_tdata  (ws_tdata),
      .i_ws_tuser  (ws_tuser),
      .i_ws_tlast  (ws_tlast),
      .o_ss_tvalid (ss_tvalid),
      .i_ss_tready (ss_tready),
      .o_ss_tdata  (ss_tdata),
      .o_ss_tlast  (ss_tlast),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_paddr     (paddr),
      .i_pwdata    (pwdata),
      .i_pstrb     (pstrb),
      .i_pprot     (pprot),
      .o_prdata    (prdata),
      .o_pready    (pready),
      .o_pslverr   (pslverr),
      .o_wr_enable (wr_enable),
      .o_wr_bits   (wr_bits),
      .o_wr_count  (wr_count),
      .o_wr_precomp(wr_precomp),
      .o_irq       (irq)
  );

  // Clock and cycle count
  always #(HALF_PERIOD) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_limit) begin
      $fatal(1, "harness: watchdog expired at cycle %0d", cycle);
    end
  end

  // Keep assertions off until the first reset edge, because no register holds a defined
  // value before it and the RAM wrappers check addresses without a reset
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  initial begin
    longint limit;
    if ($value$plusargs("watchdog=%d", limit)) begin
      watchdog_limit = limit;
    end
  end

  // Test selection by +test=NAME
  string test_name = "";
  string test_names[$];

  // Register a test and tell whether it is the selected one
  function automatic bit selected(input string name);
    foreach (test_names[i]) begin
      if (test_names[i] == name) $fatal(1, "harness: test %s is bound twice", name);
    end
    test_names.push_back(name);
    void'($value$plusargs("test=%s", test_name));
    return test_name == name;
  endfunction

  // Fail unless exactly one bound test answers to +test
  initial begin
    bit found;
    #1;
    if (!$value$plusargs("test=%s", test_name)) begin
      $fatal(1, "harness: no +test=<name>, this build holds %0d tests", test_names.size());
    end
    found = 1'b0;
    foreach (test_names[i]) found |= (test_names[i] == test_name);
    if (!found) begin
      $fatal(1, "harness: no test %s in this build (READERS %0d)", test_name, READERS);
    end
    $display("harness: running %s, one of %0d tests in this build (READERS %0d)", test_name,
             test_names.size(), READERS);
  end

  // Report progress
  function automatic void note(input string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  function automatic void fail(input string text);
    $fatal(1, "[%0d] FAIL %s", cycle, text);
  endfunction

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Hold reset for a number of cycles and return in the cycle reset rises, so that
  // the next access or gate starts in the first cycle after reset
  task automatic reset(input int cycles = 8);
    @(posedge clk);
    rst_n <= 1'b0;
    psel <= 1'b0;
    penable <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // APB write with one wait state expected
  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                           output logic err, input logic [3:0] strb = 4'hF);
    logic [APB_DATA_W-1:0] unused;
    apb_access(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                          output logic err);
    apb_access(1'b0, addr, '0, 4'h0, data, err);
  endtask

  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] data, input logic [3:0] strb,
                            output logic [APB_DATA_W-1:0] rdata, output logic err);
    int waits;
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    pstrb <= strb;
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    forever begin
      @(negedge clk);
      if (pready) break;
      waits++;
      if (waits > 8) fail($sformatf("APB access to 0x%04x never completed", addr));
      @(posedge clk);
    end
    if (waits != 1) begin
      fail($sformatf("APB access to 0x%04x had %0d wait states", addr, waits));
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // APB helpers that expect a response
  task automatic write_ok(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data);
    logic err;
    apb_write(addr, data, err);
    if (err) fail($sformatf("write 0x%08x to 0x%04x gave PSLVERR", data, addr));
  endtask

  task automatic write_err(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                           input logic [3:0] strb = 4'hF);
    logic err;
    apb_write(addr, data, err, strb);
    if (!err) fail($sformatf("write 0x%08x to 0x%04x gave no PSLVERR", data, addr));
  endtask

  task automatic read_ok(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    logic err;
    apb_read(addr, data, err);
    if (err) fail($sformatf("read of 0x%04x gave PSLVERR", addr));
  endtask

  task automatic read_err(input logic [APB_ADDR_W-1:0] addr);
    logic [APB_DATA_W-1:0] data;
    logic err;
    apb_read(addr, data, err);
    if (!err) fail($sformatf("read of 0x%04x gave no PSLVERR", addr));
  endtask

  task automatic read_expect(input logic [APB_ADDR_W-1:0] addr,
                             input logic [APB_DATA_W-1:0] expected,
                             input logic [APB_DATA_W-1:0] mask = '1);
    logic [APB_DATA_W-1:0] data;
    read_ok(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      fail($sformatf(
           "read of 0x%04x gave 0x%08x, expected 0x%08x under mask 0x%08x",
           addr,
           data,
           expected,
           mask
           ));
    end
  endtask

  // Load a code over APB and return CODE_STATUS once the checks end
  task automatic load_code(input mk_tb_pkg::mk_tb_code code, output logic [APB_DATA_W-1:0] status);
    logic [APB_DATA_W-1:0] value;
    write_ok(16'h0010, 32'h1);
    write_ok(16'h0014, {16'd0, 8'(code.nb), 3'd0, 5'(code.mb)});
    foreach (code.dec[i]) write_ok(16'h8000 + 16'(4 * i), code.dec[i]);
    foreach (code.enc[i]) write_ok(16'hA000 + 16'(4 * i), code.enc[i]);
    write_ok(16'h0010, 32'h2);
    do read_ok(16'h0018, value); while (value[2:1] != 2'b00);
    status = value;
  endtask

  // Gate drivers
  task automatic gate_drive(input mk_tb_pkg::gate_kind_e kind, input logic level);
    case (kind)
      GATE_READ: rd_gate <= level;
      GATE_WRITE: wr_gate <= level;
      default: sv_gate <= level;
    endcase
  endtask

  task automatic gate_rise(input mk_tb_pkg::gate_kind_e kind, input logic [SET_W-1:0] set,
                           input logic [TAG_W-1:0] tag);
    @(posedge clk);
    gate_drive(kind, 1'b1);
    gate_set <= set;
    gate_tag <= tag;
    @(negedge clk);
    last_rise_cycle = cycle;
    @(posedge clk);
    gate_set <= ~set;
    gate_tag <= ~tag;
  endtask

  task automatic gate_fall(input mk_tb_pkg::gate_kind_e kind);
    @(posedge clk);
    gate_drive(kind, 1'b0);
    @(negedge clk);
    last_fall_cycle = cycle;
  endtask

  task automatic gate_pulse(input mk_tb_pkg::gate_kind_e kind, input logic [SET_W-1:0] set,
                            input logic [TAG_W-1:0] tag, input int length);
    gate_rise(kind, set, tag);
    repeat (length - 1) @(posedge clk);
    gate_fall(kind);
  endtask

  // Write-stream packet with TVALID gaps: mode 0 none, 1 random, 2 before every period-th beat
  task automatic ws_send(input logic [TAG_W-1:0] tag, input logic [DATA_W-1:0] beats[$],
                         input int mode = 0, input int period = 4,
                         input int unsigned seed = 32'h5EED_0002);
    int unsigned state;
    logic gap;
    state = seed;
    for (int index = 0; index < beats.size(); index++) begin
      state = state * 32'd1664525 + 32'd1013904223;
      gap   = (mode == 1) ? (state[31:30] == 2'b00) : (mode == 2) ? (index % period == 0) : 1'b0;
      @(posedge clk);
      if (gap) begin
        ws_tvalid <= 1'b0;
        @(posedge clk);
      end
      ws_tvalid <= 1'b1;
      ws_tdata  <= beats[index];
      ws_tuser  <= (index == 0) ? tag : '0;
      ws_tlast  <= (index == beats.size() - 1);
      @(negedge clk);
      while (!ws_tready) begin
        @(negedge clk);
      end
    end
    @(posedge clk);
    ws_tvalid <= 1'b0;
    ws_tlast  <= 1'b0;
  endtask

  // Optionally feed one packet of 512 counting beats for every write-gate event, so that
  // a test about other rules keeps the write path draining
  bit ws_auto = 1'b0;
  int ws_auto_pending = 0;
  logic [TAG_W-1:0] ws_auto_tags[$];

  always @(negedge clk) begin
    if (ws_auto && rst_n && (dut.wr_start || dut.wr_ignore)) begin
      ws_auto_tags.push_back(dut.gate_tag);
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      if (ws_auto_tags.size() != 0) begin
        logic [DATA_W-1:0] beats[$];
        logic [ TAG_W-1:0] tag;
        tag = ws_auto_tags.pop_front();
        // Empty the queue first, because it is static and keeps the previous packet
        beats = {};
        for (int i = 0; i < DATA_BEATS; i++) beats.push_back({tag, 16'(i), 32'(i)});
        ws_send(tag, beats);
      end
    end
  end

  // Wait until the write path has drained, failing after a limit
  task automatic wait_write_idle(input int limit = 20000);
    int waited = 0;
    while (dut.wpath_busy || (ws_auto_tags.size() != 0) || ws_tvalid) begin
      @(posedge clk);
      waited++;
      if (waited > limit) fail("write path still busy");
    end
  endtask

  // Writer-driver capture
  always @(negedge clk) begin
    if (rst_n && (wr_enable || (wr_count != '0))) begin
      wr_log.push_back('{cycle, wr_enable, wr_bits, wr_count, wr_precomp});
    end
  end

  // Read-stream sink: mode 0 always ready, 1 random, 2 ready one cycle in rs_ready_period
  always @(posedge clk) begin
    case (rs_ready_mode)
      0: rs_tready <= 1'b1;
      1: begin
        rs_ready_seed = rs_ready_seed * 32'd1664525 + 32'd1013904223;
        rs_tready <= rs_ready_seed[31];
      end
      default: rs_tready <= (cycle % rs_ready_period) == 0;
    endcase
  end

  always @(negedge clk) begin
    if (rst_n && rs_tvalid && rs_tready) begin
      rs_log.push_back('{cycle, rs_tdata, rs_tuser, rs_tlast});
    end
  end

  // ADC samples from a file, one line per cycle of READERS x 8 signed samples
  task automatic adc_load(input string path);
    int fd;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open sample file %s", path));
    while (!$feof(
        fd
    )) begin
      logic [READERS-1:0][LANES-1:0][ADC_W-1:0] word;
      int got;
      got = 0;
      for (int r = 0; r < READERS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          if ($fscanf(fd, "%d", value) == 1) begin
            word[r][l] = ADC_W'(value);
            got++;
          end
        end
      end
      if (got == READERS * LANES) adc_words.push_back(word);
      else if (got != 0) fail($sformatf("short line in sample file %s", path));
    end
    $fclose(fd);
    note($sformatf("loaded %0d ADC words from %s", adc_words.size(), path));
  endtask

  always @(posedge clk) begin
    if (adc_words.size() != 0) begin
      adc_data <= adc_words.pop_front();
    end else begin
      adc_data <= '0;
    end
  end

  // AXI4-Stream rule on the read stream
  a_rs_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_tvalid && !rs_tready |=> rs_tvalid && $stable(
      rs_tdata
  ) && $stable(
      rs_tlast
  ));

endmodule
