// Code loader test through the top

module top_loader_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("top_loader");
  end

  string codes_dir;
  logic [31:0] dec_seen[$];
  logic [31:0] enc_seen[$];
  longint commit_cycle;
  longint load_cycle;
  longint wr_start_cycle;
  longint valid_cycle;
  logic valid_q = 1'b0;
  int checks_accesses = 0;

  // Capture the code store writes and the commit timing
  always @(negedge h.clk iff active) begin
    if (h.rst_n) begin
      if (h.dut.dec_we) begin
        if (int'(h.dut.dec_addr) != dec_seen.size()) h.fail("decoder store address out of order");
        dec_seen.push_back(32'(h.dut.dec_entry));
      end
      if (h.dut.enc_we) begin
        if (int'(h.dut.enc_addr) != enc_seen.size()) h.fail("encoder store address out of order");
        enc_seen.push_back(32'(h.dut.enc_entry));
      end
      if (h.dut.u_regs.commit_req) commit_cycle = h.cycle;
      if (h.dut.u_regs.load_req) load_cycle = h.cycle;
      if (h.dut.wr_start) wr_start_cycle = h.cycle;
      if (h.dut.code_valid && !valid_q) valid_cycle = h.cycle;
      if (h.dut.u_regs.access && h.dut.u_regs.checking) checks_accesses++;
      valid_q = h.dut.code_valid;
    end
  end

  // Load a code and check the status it ends with
  task automatic load_expect(input mk_tb_pkg::mk_tb_code code, input int check,
                             input string scenario);
    logic [31:0] status;
    logic [31:0] enc_store[$];
    longint valid_before;
    dec_seen = {};
    enc_seen = {};
    valid_before = valid_cycle;
    h.load_code(code, status);
    if (status[0] !== (check == 0) || int'(status[7:4]) != check) begin
      h.fail($sformatf("%s: CODE_STATUS 0x%08x, expected error %0d", scenario, status, check));
    end
    if (check != 0 && (valid_cycle != valid_before || h.dut.code_valid !== 1'b0)) begin
      h.fail($sformatf("%s: VALID rose during a failing load", scenario));
    end
    if (int'(status[17:8]) != code.dec.size() || int'(status[27:18]) != code.enc.size()) begin
      h.fail($sformatf("%s: CODE_STATUS counts 0x%08x", scenario, status));
    end
    h.read_expect(16'h0014, {16'd0, 8'(code.nb), 3'd0, 5'(code.mb)});

    // Expect encoder entries stored with bits 7:5 cleared
    foreach (code.enc[i]) enc_store.push_back(code.enc[i] & ~ENC_ZERO_MASK);
    if (dec_seen != code.dec || enc_seen != enc_store) begin
      h.fail($sformatf("%s: code store writes differ from the lists", scenario));
    end
    h.note($sformatf("%s: CODE_STATUS 0x%08x as expected", scenario, status));
  endtask

  // Layer of every decoder entry
  function automatic void dec_layers(input mk_tb_pkg::mk_tb_code code, output int layers[$]);
    int layer = 0;
    layers = {};
    foreach (code.dec[i]) begin
      layers.push_back(layer);
      if (code.dec[i][16]) layer++;
    end
  endfunction

  function automatic int dec_weight(input mk_tb_pkg::mk_tb_code code, input int column);
    int weight = 0;
    foreach (code.dec[i]) if (int'(code.dec[i][7:0]) == column) weight++;
    return weight;
  endfunction

  localparam int DAMAGES = 21;
  localparam logic [31:0] ENC_ZERO_MASK = 32'h0000_00E0;
  localparam int LONG_LAYER = 5;

  // Build a 23 x 152 code whose layer LONG_LAYER holds the given number of information blocks
  function automatic mk_tb_pkg::mk_tb_code long_layer_code(input int info_blocks);
    mk_tb_pkg::mk_tb_code code = new();
    int others[$];
    int col_layers[][$];
    bit [7:0] shift;

    code.mb = 23;
    code.nb = 152;
    code.k  = code.nb - code.mb;
    code.x  = 1;
    code.m  = 11;
    for (int r = 0; r < code.mb; r++) if (r != LONG_LAYER) others.push_back(r);
    col_layers = new[code.nb];

    // Place three blocks per information column
    for (int c = 0; c < code.k; c++) begin
      if (c < info_blocks) begin
        col_layers[c] = {LONG_LAYER, others[c%22], others[(c+11)%22]};
      end else begin
        col_layers[c] = {others[c%22], others[(c+7)%22], others[(c+14)%22]};
      end
    end

    // Place the dual-diagonal parity part
    col_layers[code.k] = {0, code.m, code.mb - 1};
    for (int j = 1; j < code.mb; j++) col_layers[code.k+j] = {j - 1, j};

    // Write the decoder list layer by layer
    for (int r = 0; r < code.mb; r++) begin
      for (int c = 0; c < code.nb; c++) begin
        foreach (col_layers[c][i]) begin
          if (col_layers[c][i] != r) continue;
          if (c < code.k) shift = 8'((c * 37 + r * 11) % 256);
          else if (c == code.k && r != code.m) shift = 8'(code.x);
          else shift = 8'd0;
          code.dec.push_back({16'd0, shift, 8'(c)});
        end
      end
      code.dec[code.dec.size()-1][16] = 1'b1;
    end

    // Write the encoder list column by column
    for (int c = 0; c < code.k; c++) begin
      foreach (col_layers[c][i]) begin
        shift = 8'((c * 37 + col_layers[c][i] * 11) % 256);
        code.enc.push_back({16'd0, shift, 3'd0, 5'(col_layers[c][i])});
      end
      code.enc[code.enc.size()-1][16] = 1'b1;
    end
    return code;
  endfunction

  // Blocks of the longest decoder layer
  function automatic int longest_layer(input mk_tb_pkg::mk_tb_code code);
    int blocks = 0;
    int longest = 0;
    foreach (code.dec[i]) begin
      blocks++;
      if (blocks > longest) longest = blocks;
      if (code.dec[i][16]) blocks = 0;
    end
    return longest;
  endfunction

  // Copy a good code and damage it so that the given check is the first to fail
  function automatic void damage(input int n, input mk_tb_pkg::mk_tb_code good,
                                 output mk_tb_pkg::mk_tb_code bad, output int check,
                                 output string name);
    int layers[$];
    int index = -1;
    bad = good.copy();
    dec_layers(bad, layers);
    case (n)
      0: begin
        bad.mb = 0;
        check  = 1;
        name   = "check 1, MB of 0";
      end
      1: begin
        bad.nb = 153;
        check  = 1;
        name   = "check 1, NB of 153";
      end
      2: begin
        bad.mb = 24;
        check  = 1;
        name   = "check 1, K of 128";
      end
      3: begin
        bad.dec[bad.dec.size()-1][16] = 1'b0;
        check = 2;
        name = "check 2, last entry ends no layer";
      end
      4: begin
        bad.dec[3][7:0] = 8'd152;
        check = 2;
        name = "check 2, column beyond NB";
      end
      5: begin
        bad.dec[10][16] = 1'b1;
        check = 2;
        name = "check 2, one layer end too many";
      end
      6: begin
        if (layers[1] != layers[0]) h.fail("layer 0 has one entry");
        bad.dec[1][7:0] = bad.dec[0][7:0];
        check = 3;
        name = "check 3, duplicate column";
      end
      7: begin
        foreach (bad.dec[i]) if (int'(bad.dec[i][7:0]) == bad.k + 1 && index < 0) index = i;
        bad.dec[index][15:8] = 8'd1;
        check = 4;
        name = "check 4, diagonal shift not zero";
      end
      8: begin
        foreach (bad.dec[i]) if (int'(bad.dec[i][7:0]) == bad.k && index < 0) index = i;
        bad.dec[index][15:8] = bad.dec[index][15:8] + 8'd1;
        check = 4;
        name = "check 4, unequal x";
      end
      9: begin
        foreach (bad.dec[i]) begin
          if (int'(bad.dec[i][7:0]) == bad.k + 2 && layers[i] == 2 && index < 0) index = i;
        end
        bad.dec[index][7:0] = 8'(bad.k + 4);
        check = 4;
        name = "check 4, block off the diagonal";
      end
      10: begin
        bad.enc[bad.enc.size()-1][16] = 1'b0;
        check = 5;
        name = "check 5, last entry ends no column";
      end
      11: begin
        bad.enc[7][4:0] = 5'(bad.mb);
        check = 5;
        name = "check 5, layer beyond MB";
      end
      12: begin
        foreach (bad.dec[i]) begin
          if (int'(bad.dec[i][7:0]) < bad.k && !bad.dec[i][16] && index < 0 && dec_weight(
                  bad, int'(bad.dec[i][7:0])
              ) == 3) begin
            index = i;
          end
        end
        if (index < 0) h.fail("no weight-3 column found");
        bad.dec.delete(index);
        check = 6;
        name  = "check 6, column of weight 2";
      end
      13: begin
        bad.enc[20][4:0] = 5'((int'(bad.enc[20][4:0]) + 1) % bad.mb);
        check = 7;
        name = "check 7, encoder block in another layer";
      end
      14: begin
        foreach (bad.enc[i]) if (!bad.enc[i][16] && index < 0) index = i;
        bad.enc.delete(index);
        check = 7;
        name  = "check 7, encoder block missing";
      end
      15: begin
        bad.enc[33][15:8] = bad.enc[33][15:8] ^ 8'h40;
        check = 8;
        name = "check 8, encoder shift differs";
      end
      16: begin
        bad.dec[5][15:8] = bad.dec[5][15:8] ^ 8'h01;
        check = 8;
        name = "check 8, decoder shift differs";
      end
      17: begin
        // Two encoder blocks of one column trade shifts, which keeps every count and the
        // sum of the block keys
        foreach (bad.enc[i]) begin
          if (i + 1 < bad.enc.size() && !bad.enc[i][16] && index < 0
              && bad.enc[i][15:8] != bad.enc[i+1][15:8]) begin
            index = i;
          end
        end
        if (index < 0) h.fail("no column with two different shifts found");
        {bad.enc[index][15:8], bad.enc[index+1][15:8]} = {bad.enc[index+1][15:8], bad.enc[index][15:8]};
        check = 8;
        name  = "check 8, two encoder blocks of a column trade shifts";
      end
      19: begin
        foreach (bad.enc[i]) if (int'(bad.enc[i][4:0]) == 1 && index < 0) index = i;
        if (index < 0) h.fail("no encoder block in layer 1 found");
        bad.enc[index][7:5] = 3'b001;
        check = 5;
        name = "check 5, encoder entry for layer 33, read as layer 1 from bits 4:0";
      end
      20: begin
        bad.enc[bad.enc.size()-1][7:5] = 3'b100;
        check = 5;
        name = "check 5, bit 7 set in the last encoder entry";
      end
      default: begin
        // Drop the first parity column's block in layer 0, keeping the layer end
        foreach (bad.dec[i])
        if (int'(bad.dec[i][7:0]) == bad.k && layers[i] == 0 && index < 0) index = i;
        if (index < 0 || (index == 0 && bad.dec[0][16])) begin
          h.fail("no removable layer-0 block of the first parity column");
        end
        if (bad.dec[index][16]) bad.dec[index-1][16] = 1'b1;
        bad.dec.delete(index);
        check = 4;
        name  = "check 4, first parity column without its layer-0 block";
      end
    endcase
  endfunction

  initial begin
    mk_tb_pkg::mk_tb_code good[2];
    mk_tb_pkg::mk_tb_code bad;
    logic [31:0] value;

    wait (active);

    h.note("top_loader: start");
    if (!$value$plusargs("codes=%s", codes_dir)) h.fail("missing +codes=<folder>");
    h.reset(4);
    h.ws_auto = 1'b1;

    // Both target codes are accepted
    good[0]   = new();
    good[0].read({codes_dir, "/code_23x152"});
    good[1] = new();
    good[1].read({codes_dir, "/code_17x152"});
    foreach (good[i]) begin
      load_expect(good[i], 0, $sformatf("target code %0d x %0d", good[i].mb, good[i].nb));
      h.read_expect(16'h001C, {11'd0, 5'(good[i].m), 8'(good[i].x), 8'(good[i].k)});
      if (h.dut.code_k != 8'(good[i].k) || h.dut.code_x != 8'(good[i].x)
          || h.dut.code_m != 5'(good[i].m) || h.dut.code_mb != 5'(good[i].mb)
          || h.dut.code_nb != 8'(good[i].nb)) begin
        h.fail("code parameters to the write path differ from the code header");
      end
      h.note($sformatf("COMMIT to VALID took %0d cycles", valid_cycle - commit_cycle));
      if (valid_cycle - commit_cycle != 8) h.fail("COMMIT latency differs from 8 cycles");
    end

    // Damaged codes, each failing one check
    for (int n = 0; n < DAMAGES; n++) begin
      int check;
      string name;
      damage(n, good[1], bad, check, name);
      load_expect(bad, check, name);
    end

    // A layer of exactly 64 blocks is accepted and one of 65 fails check 9
    bad = long_layer_code(62);
    if (longest_layer(bad) != 64) h.fail("long-layer code does not reach 64 blocks");
    load_expect(bad, 0, "layer of 64 blocks");
    bad = long_layer_code(63);
    if (longest_layer(bad) != 65) h.fail("long-layer code does not reach 65 blocks");
    load_expect(bad, 9, "check 9, layer of 65 blocks");
    bad = long_layer_code(129);
    load_expect(bad, 9, "check 9, layer of 131 blocks");

    // A failed load is repaired by a good one
    load_expect(good[0], 0, "reload after failures");

    // Write and read errors around a load
    dec_seen = {};
    enc_seen = {};
    h.write_err(16'h8000, good[0].dec[0]);
    h.write_err(16'h0014, 32'h0000_9811);
    h.write_err(16'h0010, 32'h2);
    h.read_expect(16'h0018, 32'h1, 32'h7);
    h.write_ok(16'h0010, 32'h1);
    h.read_expect(16'h0018, 32'h2, 32'h7);
    h.write_ok(16'h0014, {16'd0, 8'(good[0].nb), 3'd0, 5'(good[0].mb)});
    h.write_err(16'h8004, good[0].dec[1]);
    h.write_ok(16'h8000, good[0].dec[0]);
    h.write_err(16'h8000, good[0].dec[0]);
    h.write_err(16'h0014, 32'h0000_9811);
    h.write_err(16'hA004, good[0].enc[1]);
    h.read_err(16'h8000);
    h.read_err(16'hA000);
    h.write_err(16'h8000, good[0].dec[0], 4'h7);
    h.read_expect(16'h0018, 32'h0000_0102, 32'h0FFF_FFFF);
    h.note("list writes out of order, shape after entries and list reads give PSLVERR");
    load_expect(good[0], 0, "reload after a partial load");

    // A code load while a read gate is open is refused
    h.wait_cycles(70);
    h.gate_rise(h.GATE_READ, 4'd1, 16'h0101);
    h.write_ok(16'h0010, 32'h1);
    h.read_expect(16'h0018, 32'h1, 32'h7);
    h.read_expect(16'h0020, 32'h8);
    h.write_ok(16'h0020, 32'h7F);
    h.gate_fall(h.GATE_READ);
    h.note("a code load while a read gate is open is refused");

    // A code load while a write is in progress is refused
    h.wait_cycles(70);
    h.gate_rise(h.GATE_WRITE, 4'd2, 16'h0202);
    h.write_ok(16'h0010, 32'h1);
    h.read_expect(16'h0018, 32'h1, 32'h7);
    h.read_expect(16'h0020, 32'h8);
    h.write_ok(16'h0020, 32'h7F);
    h.gate_fall(h.GATE_WRITE);
    h.note("a code load while a write is in progress is refused");

    // A load that takes effect in the cycle of a gate edge is refused, the gate accepted
    h.wait_cycles(70);
    fork
      h.write_ok(16'h0010, 32'h1);
      begin
        @(posedge h.clk);
        h.gate_rise(h.GATE_WRITE, 4'd3, 16'h0303);
      end
    join
    if (load_cycle != h.last_rise_cycle) h.fail("LOAD did not meet the gate edge");
    if (wr_start_cycle != h.last_rise_cycle + 1) h.fail("write gate not accepted");
    h.read_expect(16'h0018, 32'h1, 32'h7);
    h.read_expect(16'h0020, 32'h8);
    h.write_ok(16'h0020, 32'h7F);
    h.gate_fall(h.GATE_WRITE);
    h.note("a code load in the cycle of a write-gate edge is refused");

    // With the gates closed and the packets drained the load is accepted
    h.wait_cycles(4);
    if (!h.dut.wpath_busy || h.dut.gate_open) h.fail("write path not draining");
    h.write_ok(16'h0010, 32'h1);
    h.read_expect(16'h0020, 32'h8);
    h.write_ok(16'h0020, 32'h7F);
    h.note("a code load while the write path drains its packet is refused");
    h.wait_write_idle();
    h.write_ok(16'h0010, 32'h1);
    h.read_expect(16'h0018, 32'h2, 32'h7);
    h.read_expect(16'h0020, 32'h0);
    load_expect(good[1], 0, "load with the gates closed");

    // A list or shape write while the checks run is refused and leaves the load as it was
    for (int target = 0; target < 2; target++) begin
      logic [31:0] status;
      dec_seen = {};
      enc_seen = {};
      h.write_ok(16'h0010, 32'h1);
      h.write_ok(16'h0014, {16'd0, 8'(good[0].nb), 3'd0, 5'(good[0].mb)});
      foreach (good[0].dec[i]) h.write_ok(16'h8000 + 16'(4 * i), good[0].dec[i]);
      foreach (good[0].enc[i]) h.write_ok(16'hA000 + 16'(4 * i), good[0].enc[i]);
      h.write_ok(16'h0010, 32'h2);
      checks_accesses = 0;
      if (target == 0) begin
        h.write_err(16'h8000 + 16'(4 * good[0].dec.size()), good[0].dec[0]);
      end else begin
        h.write_err(16'h0014, 32'h0000_9811);
      end
      if (checks_accesses != 1) h.fail("the refused write did not meet the checks");
      do h.read_ok(16'h0018, status); while (status[2:1] != 2'b00);
      if (status[0] !== 1'b1 || status[7:4] != 4'd0 || int'(status[17:8]) != good[0].dec.size()) begin
        h.fail($sformatf("write during the checks: CODE_STATUS 0x%08x", status));
      end
      h.read_expect(16'h0014, {16'd0, 8'(good[0].nb), 3'd0, 5'(good[0].mb)});
      if (dec_seen != good[0].dec) h.fail("write during the checks reached the code store");
    end
    h.note("list and shape writes while the checks run give PSLVERR and change nothing");

    // Reset in the middle of a load leaves no code and no load
    dec_seen = {};
    enc_seen = {};
    h.write_ok(16'h0010, 32'h1);
    h.write_ok(16'h0014, {16'd0, 8'(good[0].nb), 3'd0, 5'(good[0].mb)});
    for (int i = 0; i < 40; i++) h.write_ok(16'h8000 + 16'(4 * i), good[0].dec[i]);
    h.reset(4);
    h.read_expect(16'h0018, 32'h0);
    h.read_expect(16'h0014, 32'h0);
    h.write_err(16'h8000, good[0].dec[0]);
    h.write_err(16'h0010, 32'h2);
    load_expect(good[0], 0, "load after a reset in mid-load");

    // Reset while the checks run
    dec_seen = {};
    enc_seen = {};
    h.write_ok(16'h0010, 32'h1);
    h.write_ok(16'h0014, {16'd0, 8'(good[1].nb), 3'd0, 5'(good[1].mb)});
    foreach (good[1].dec[i]) h.write_ok(16'h8000 + 16'(4 * i), good[1].dec[i]);
    foreach (good[1].enc[i]) h.write_ok(16'hA000 + 16'(4 * i), good[1].enc[i]);
    fork
      h.write_ok(16'h0010, 32'h2);
      begin
        repeat (4) @(posedge h.clk);
        h.rst_n <= 1'b0;
        repeat (3) @(posedge h.clk);
        h.rst_n <= 1'b1;
      end
    join
    h.wait_cycles(12);
    h.read_expect(16'h0018, 32'h0);
    h.note("reset during the checks leaves the code invalid");
    load_expect(good[1], 0, "load after a reset during the checks");

    h.note("top_loader: PASS");
    $finish;
  end

endmodule

bind mk_tb_top top_loader_tb test_top_loader ();
