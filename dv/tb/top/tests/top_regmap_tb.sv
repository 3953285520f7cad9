// Register map from the documents

module top_regmap_tb;
  import mk_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("top_regmap");
  end

  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_WO,
    ACCESS_RC,
    ACCESS_LOAD_ONLY
  } access_e;

  // One register as the documents give it, with the value it must hold now
  typedef struct {
    string name;
    logic [APB_ADDR_W-1:0] address;
    access_e access;
    logic [APB_DATA_W-1:0] reset_value;
    logic [APB_DATA_W-1:0] fields;
    logic [APB_DATA_W-1:0] current;
  } register_t;

  localparam logic [APB_ADDR_W-1:0] CONTROL_SIZE = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] SCRATCH = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] VERSION = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] CODE_CTRL = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] CODE_STATUS = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] ERRORS = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] IRQ_ENABLE = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] IRQ_STATUS = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] OVERRUN = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] SW_WRITTEN = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] WSTAT = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] WSTAT_LEVEL = 16'h0054;
  localparam logic [APB_ADDR_W-1:0] RECOVERY_BASE = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] RECOVERY_STRIDE = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] RCMD = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] RERROR = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] RLIMITS = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] RTAP = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] PROGRAMMED_BASE = 16'h2000;
  localparam logic [APB_ADDR_W-1:0] WORKING_BASE = 16'h4000;
  localparam logic [APB_ADDR_W-1:0] DECODER_LIST = 16'h8000;
  localparam logic [APB_ADDR_W-1:0] ENCODER_LIST = 16'hA000;
  localparam int LIST_ENTRIES = 768;
  localparam int ZONE_SETS = 16;
  localparam int ZONE_ROWS = 32;
  localparam int ROW_WORDS = 4;
  localparam int TAP_READERS = 2;
  localparam int TAPS = 16;
  localparam int RERROR_EMPTY = 1;
  localparam logic [APB_DATA_W-1:0] ERROR_GATE_OVERLAP = 32'h0000_0001;
  localparam logic [APB_DATA_W-1:0] ERROR_GATE_REFUSED = 32'h0000_0004;
  localparam logic [APB_DATA_W-1:0] ERRORS_FIELDS = 32'h0000_04FF;
  localparam logic [APB_DATA_W-1:0] IRQ_WSTAT_READY = 32'h0000_0200;
  localparam logic [APB_DATA_W-1:0] WSTAT_VALID = 32'h8000_0000;
  localparam logic [APB_DATA_W-1:0] WSTAT_REFUSED = 32'h0010_0000;
  localparam logic [APB_DATA_W-1:0] CONFIG_SR = 32'h0802_0821;
  localparam logic [APB_DATA_W-1:0] VERSION_1_0 = {16'd1, 16'd0};
  localparam int LOG2_Z = 8;
  localparam int GATE_LENGTH = 40;
  localparam int STATUS_WAIT = 400;

  register_t control[$];
  register_t recovery[$];
  int mismatches = 0;
  int checks = 0;

  // Count write-stream beats per packet, so that a wrong write status can be told from a wrong
  // packet
  int packet_beats = 0;
  int packets_taken = 0;
  always @(negedge h.clk iff active) begin
    if (h.rst_n && h.ws_tvalid && h.ws_tready) begin
      if (h.ws_tlast) begin
        packets_taken++;
        if (packet_beats != DATA_BEATS - 1) begin
          mismatch($sformatf("stimulus: packet %0d ended on beat %0d", packets_taken, packet_beats
                   ));
        end
        h.note($sformatf(
               "top_regmap: packet %0d taken with %0d beats", packets_taken, packet_beats + 1));
        packet_beats = 0;
      end else begin
        packet_beats++;
      end
    end
  end

  // Record a mismatch and carry on, so that one run lists every case
  function automatic void mismatch(input string text);
    mismatches++;
    $display("[%0d] MISMATCH %s", h.cycle, text);
  endfunction

  function automatic void add(ref register_t registers[$], input string name,
                              input logic [APB_ADDR_W-1:0] address, input access_e access,
                              input logic [APB_DATA_W-1:0] reset_value,
                              input logic [APB_DATA_W-1:0] fields);
    register_t entry;
    entry.name = name;
    entry.address = address;
    entry.access = access;
    entry.reset_value = reset_value;
    entry.fields = fields;
    entry.current = reset_value;
    registers.push_back(entry);
  endfunction

  // Control block, typed from "Control register map"
  function automatic void build_control();
    logic [APB_DATA_W-1:0] config_value;
    config_value = {
      4'd0, 4'(LOG2_Z), 4'd0, 4'(h.RECOVERY_SLOTS), 3'd0, 5'(h.SLOTS), 4'(h.ENGINES), 4'(h.READERS)
    };
    if (h.READERS == 1 && h.ENGINES == 2 && h.SLOTS == 8 && config_value !== CONFIG_SR) begin
      h.fail($sformatf(
             "CONFIG fields give 0x%08x, the documented SR value is 0x%08x", config_value, CONFIG_SR
             ));
    end
    add(control, "ID", 16'h0000, ACCESS_RO, 32'h4D4B_5244, '0);
    add(control, "CONFIG", 16'h0004, ACCESS_RO, config_value, '0);
    add(control, "SCRATCH", SCRATCH, ACCESS_RW, '0, 32'hFFFF_FFFF);
    add(control, "VERSION", VERSION, ACCESS_RO, VERSION_1_0, '0);
    add(control, "CODE_CTRL", CODE_CTRL, ACCESS_WO, '0, 32'h0000_0003);
    add(control, "CODE_SHAPE", 16'h0014, ACCESS_LOAD_ONLY, '0, 32'h0000_FF1F);
    add(control, "CODE_STATUS", CODE_STATUS, ACCESS_RO, '0, '0);
    add(control, "CODE_PARAM", 16'h001C, ACCESS_RO, '0, '0);
    add(control, "ERRORS", ERRORS, ACCESS_W1C, '0, ERRORS_FIELDS);
    add(control, "IRQ_ENABLE", IRQ_ENABLE, ACCESS_RW, '0, 32'h0000_0FFF);
    add(control, "IRQ_STATUS", IRQ_STATUS, ACCESS_RO, '0, '0);
    add(control, "OVERRUN", OVERRUN, ACCESS_RO, '0, '0);
    add(control, "FORCED", 16'h0034, ACCESS_RO, '0, '0);
    add(control, "CREDIT_CAP", 16'h0038, ACCESS_RW, '0, 32'h007F_FFFF);
    add(control, "CREDIT", 16'h003C, ACCESS_RO, '0, '0);
    add(control, "RESTORE", 16'h0040, ACCESS_RW, '0, 32'h0000_FFFF);
    add(control, "SW_WRITTEN", SW_WRITTEN, ACCESS_RO, 32'h0000_FFFF, '0);
    add(control, "ADAPT_CTRL", 16'h0048, ACCESS_RW, '0, 32'h0000_0003);
    add(control, "WSTAT", WSTAT, ACCESS_RC, '0, '0);
    add(control, "WSTAT_LEVEL", WSTAT_LEVEL, ACCESS_RO, '0, '0);
    add(control, "STATS_LO", 16'h0060, ACCESS_RO, '0, '0);
    add(control, "STATS_HI", 16'h0064, ACCESS_RC, '0, '0);
    add(control, "STATS_LEVEL", 16'h0068, ACCESS_RO, '0, '0);
    add(control, "SERVO_DROP", 16'h0070, ACCESS_RO, '0, '0);
    add(control, "SERVO_MISS", 16'h0074, ACCESS_RO, '0, '0);
    add(control, "ERASE_STAT", 16'h0080, ACCESS_RC, '0, '0);
    add(control, "ERASE_LEVEL", 16'h0084, ACCESS_RO, '0, '0);
  endfunction

  // Recovery slots, typed from the recovery specification, "Registers"
  function automatic void build_recovery();
    for (int slot = 0; slot < h.RECOVERY_SLOTS; slot++) begin
      logic [APB_ADDR_W-1:0] base;
      base = RECOVERY_BASE + APB_ADDR_W'(slot) * RECOVERY_STRIDE;
      add(recovery, $sformatf("RSTATUS%0d", slot), base + 16'h00, ACCESS_RO, '0, '0);
      add(recovery, $sformatf("RFIRST%0d", slot), base + 16'h04, ACCESS_RO, '0, '0);
      add(recovery, $sformatf("RCMD%0d", slot), base + RCMD, ACCESS_WO, '0, 32'h0000_0F03);
      add(recovery, $sformatf("RERROR%0d", slot), base + RERROR, ACCESS_RO, '0, '0);
      add(recovery, $sformatf("RLIMITS%0d", slot), base + RLIMITS, ACCESS_RW, '0, 32'h0000_07FF);
      add(recovery, $sformatf("RERASE%0d", slot), base + 16'h14, ACCESS_RW, '0, 32'h0000_0003);
      add(recovery, $sformatf("RWINDOW%0d", slot), base + 16'h18, ACCESS_RW, '0, 32'hFFFF_FFFF);
      add(recovery, $sformatf("RTARGET%0d", slot), base + 16'h1C, ACCESS_RW, '0, 32'h0000_FFFF);
      for (int reader = 0; reader < TAP_READERS; reader++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          add(recovery, $sformatf("RTAP%0d[%0d][%0d]", slot, reader, tap),
              base + RTAP + APB_ADDR_W'(4 * (TAPS * reader + tap)), ACCESS_RW, '0, 32'h0000_0FFF);
        end
      end
    end
  endfunction

  // APB accesses that record mismatches
  task automatic expect_read(input string name, input logic [APB_ADDR_W-1:0] address,
                             input logic [APB_DATA_W-1:0] expected,
                             input logic [APB_DATA_W-1:0] mask = '1);
    logic [APB_DATA_W-1:0] data;
    logic error;
    checks++;
    h.apb_read(address, data, error);
    if (error) begin
      mismatch($sformatf(
               "%s at 0x%04x: read gave PSLVERR, expected 0x%08x", name, address, expected & mask));
    end else if ((data & mask) !== (expected & mask)) begin
      mismatch($sformatf(
               "%s at 0x%04x: read 0x%08x, expected 0x%08x under mask 0x%08x",
               name,
               address,
               data,
               expected & mask,
               mask
               ));
    end
  endtask

  task automatic expect_read_error(input string name, input logic [APB_ADDR_W-1:0] address);
    logic [APB_DATA_W-1:0] data;
    logic error;
    checks++;
    h.apb_read(address, data, error);
    if (!error) begin
      mismatch(
          $sformatf(
          "%s at 0x%04x: read gave 0x%08x without PSLVERR, expected PSLVERR", name, address, data));
    end
  endtask

  task automatic expect_write(input string name, input logic [APB_ADDR_W-1:0] address,
                              input logic [APB_DATA_W-1:0] data, input logic error_expected,
                              input logic [3:0] strobe = 4'hF);
    logic error;
    checks++;
    h.apb_write(address, data, error, strobe);
    if (error !== error_expected) begin
      mismatch($sformatf(
               "%s at 0x%04x: write 0x%08x strobe %b gave PSLVERR %b, expected %b",
               name,
               address,
               data,
               strobe,
               error,
               error_expected
               ));
    end
  endtask

  // Read a register as the table expects it now
  task automatic expect_current(input register_t entry);
    if (entry.access == ACCESS_WO) expect_read_error(entry.name, entry.address);
    else expect_read(entry.name, entry.address, entry.current);
  endtask

  // Walking one and walking zero through a writable register
  task automatic walk(input register_t entry);
    logic [APB_DATA_W-1:0] pattern;
    for (int bit_index = 0; bit_index < APB_DATA_W; bit_index++) begin
      pattern = APB_DATA_W'(1) << bit_index;
      expect_write(entry.name, entry.address, pattern, 1'b0);
      expect_read(entry.name, entry.address, pattern & entry.fields);
      expect_write(entry.name, entry.address, ~pattern, 1'b0);
      expect_read(entry.name, entry.address, ~pattern & entry.fields);
    end
  endtask

  // Exercise one register by its access type, leaving a known value behind
  task automatic exercise(inout register_t entry);
    logic [APB_DATA_W-1:0] signature;
    signature = (APB_DATA_W'(entry.address) + 32'h1) * 32'h85EB_CA6B;
    case (entry.access)
      ACCESS_RW: begin
        expect_write(entry.name, entry.address, '1, 1'b0);
        expect_read(entry.name, entry.address, entry.fields);
        expect_write(entry.name, entry.address, '0, 1'b0);
        expect_read(entry.name, entry.address, '0);
        walk(entry);
        entry.current = signature & entry.fields;
        expect_write(entry.name, entry.address, signature, 1'b0);
        expect_read(entry.name, entry.address, entry.current);
      end
      ACCESS_RO, ACCESS_RC, ACCESS_LOAD_ONLY: begin
        expect_write(entry.name, entry.address, '1, 1'b1);
        expect_read(entry.name, entry.address, entry.current);
        expect_write(entry.name, entry.address, '0, 1'b1);
        expect_read(entry.name, entry.address, entry.current);
      end
      ACCESS_W1C: begin
        // No cause can fire without a gate, so ones must clear nothing and set nothing
        expect_write(entry.name, entry.address, '1, 1'b0);
        expect_read(entry.name, entry.address, entry.current);
        expect_write(entry.name, entry.address, '0, 1'b0);
        expect_read(entry.name, entry.address, entry.current);
      end
      default: begin
        expect_read_error(entry.name, entry.address);
      end
    endcase
  endtask

  // Unique word for every zone address, so that aliasing shows
  function automatic logic [APB_DATA_W-1:0] zone_pattern(input int set, input int row,
                                                         input int word);
    return APB_DATA_W'((set * ZONE_ROWS + row) * ROW_WORDS + word + 1) * 32'h9E37_79B1;
  endfunction

  function automatic logic [APB_ADDR_W-1:0] zone_address(
      input logic [APB_ADDR_W-1:0] base, input int set, input int row, input int word);
    return base + APB_ADDR_W'(16'h200 * set + 16'h10 * row + 4 * word);
  endfunction

  function automatic bit adaptive_row(input int row);
    return (row >= 4 && row <= 7) || (row >= 12 && row <= 21);
  endfunction

  task automatic expect_zone_pattern(input string scenario);
    for (int set = 0; set < ZONE_SETS; set++) begin
      for (int row = 0; row < ZONE_ROWS; row++) begin
        for (int word = 0; word < ROW_WORDS; word++) begin
          expect_read($sformatf("%s: set %0d row %0d word %0d", scenario, set, row, word),
                      zone_address(PROGRAMMED_BASE, set, row, word), zone_pattern(set, row, word));
        end
      end
    end
  endtask

  task automatic expect_all(input string scenario);
    foreach (control[i]) expect_current(control[i]);
    foreach (recovery[i]) expect_current(recovery[i]);
    h.note($sformatf("top_regmap: %s, every register read as expected so far", scenario));
  endtask

  function automatic int find(input register_t registers[$], input logic [APB_ADDR_W-1:0] address);
    foreach (registers[i]) if (registers[i].address == address) return i;
    h.fail($sformatf("no register at 0x%04x in the expected table", address));
    return 0;
  endfunction

  // Every control word that the map does not list
  function automatic bit control_gap(input logic [APB_ADDR_W-1:0] address);
    foreach (control[i]) if (control[i].address == address) return 1'b0;
    return 1'b1;
  endfunction

  // Every slot word that the recovery map does not list
  function automatic bit recovery_gap(input logic [APB_ADDR_W-1:0] address);
    foreach (recovery[i]) if (recovery[i].address == address) return 1'b0;
    return 1'b1;
  endfunction

  // Outside every region, or beyond the last list entry or recovery slot
  function automatic void unmapped_addresses(output logic [APB_ADDR_W-1:0] addresses[$]);
    addresses = '{
        16'h0100,
        16'h0104,
        16'h0200,
        16'h0800,
        16'h0FFC,
        16'h6000,
        16'h6004,
        16'h6200,
        16'h7000,
        16'h7FFC,
        16'h8C00,
        16'h8C04,
        16'h9000,
        16'h9FFC,
        16'hAC00,
        16'hAC04,
        16'hB000,
        16'hC000,
        16'hC008,
        16'hE000,
        16'hE200,
        16'hFFFC
    };
    for (int slot = h.RECOVERY_SLOTS; slot < 16; slot++) begin
      addresses.push_back(RECOVERY_BASE + APB_ADDR_W'(slot) * RECOVERY_STRIDE);
      addresses.push_back(RECOVERY_BASE + APB_ADDR_W'(slot) * RECOVERY_STRIDE + RLIMITS);
      addresses.push_back(RECOVERY_BASE + APB_ADDR_W'(slot) * RECOVERY_STRIDE + RTAP);
    end
  endfunction

  initial begin
    logic [APB_ADDR_W-1:0] addresses[$];
    logic [APB_DATA_W-1:0] data;
    int index;

    wait (active);
    h.note("top_regmap: start");
    h.ws_auto = 1'b1;
    build_control();
    build_recovery();
    h.reset(8);

    // Read every reset value before any write
    expect_all("after reset");

    // Control block by access type
    foreach (control[i]) exercise(control[i]);

    // Write CODE_CTRL without LOAD, which is the only safe use of it here. COMMIT outside a load
    // must be refused, and a write of zero must leave the code loader idle.
    expect_write("CODE_CTRL", CODE_CTRL, 32'h0000_0000, 1'b0);
    expect_write("CODE_CTRL COMMIT outside a load", CODE_CTRL, 32'h0000_0002, 1'b1);
    expect_read("CODE_STATUS after CODE_CTRL writes", CODE_STATUS, '0);
    h.note("top_regmap: control registers done");

    // Recovery slots by access type
    foreach (recovery[i]) exercise(recovery[i]);

    // Send RCMD with OP 0 and OP 3 only. A re-decode or release would be a real command, and
    // an empty slot must refuse both before it looks at OP.
    for (int slot = 0; slot < h.RECOVERY_SLOTS; slot++) begin
      logic [APB_ADDR_W-1:0] base;
      base  = RECOVERY_BASE + APB_ADDR_W'(slot) * RECOVERY_STRIDE;
      index = find(recovery, base + RERROR);
      expect_write($sformatf("RCMD%0d OP 0", slot), base + RCMD, 32'h0000_0F00, 1'b0);
      recovery[index].current = RERROR_EMPTY;
      expect_read(recovery[index].name, base + RERROR, RERROR_EMPTY);
      expect_write($sformatf("RCMD%0d OP 3", slot), base + RCMD, 32'hFFFF_FFF3, 1'b0);
      expect_read(recovery[index].name, base + RERROR, RERROR_EMPTY);
      expect_read($sformatf("RSTATUS%0d after refused commands", slot), base, '0);
    end
    h.note("top_regmap: recovery registers done");

    // Zone sets: all ones and all zeros in every programmed word
    for (int set = 0; set < ZONE_SETS; set++) begin
      for (int row = 0; row < ZONE_ROWS; row++) begin
        for (int word = 0; word < ROW_WORDS; word++) begin
          string name;
          logic [APB_ADDR_W-1:0] address;
          name = $sformatf("zone set %0d row %0d word %0d", set, row, word);
          address = zone_address(PROGRAMMED_BASE, set, row, word);
          expect_write(name, address, '1, 1'b0);
          expect_read(name, address, '1);
          expect_write(name, address, '0, 1'b0);
          expect_read(name, address, '0);
        end
      end
      h.note($sformatf("top_regmap: zone set %0d ones and zeros done", set));
    end

    // Walk one bit through every word of both row parities
    for (int row = 0; row < 2; row++) begin
      for (int word = 0; word < ROW_WORDS; word++) begin
        logic [APB_ADDR_W-1:0] address;
        address = zone_address(PROGRAMMED_BASE, ZONE_SETS - 1, row, word);
        for (int bit_index = 0; bit_index < APB_DATA_W; bit_index++) begin
          expect_write("zone walking one", address, APB_DATA_W'(1) << bit_index, 1'b0);
          expect_read("zone walking one", address, APB_DATA_W'(1) << bit_index);
          expect_write("zone walking zero", address, ~(APB_DATA_W'(1) << bit_index), 1'b0);
          expect_read("zone walking zero", address, ~(APB_DATA_W'(1) << bit_index));
        end
      end
    end

    // Fill every word with its own pattern, then read all of them back
    for (int set = 0; set < ZONE_SETS; set++) begin
      for (int row = 0; row < ZONE_ROWS; row++) begin
        for (int word = 0; word < ROW_WORDS; word++) begin
          expect_write("zone pattern", zone_address(PROGRAMMED_BASE, set, row, word), zone_pattern(
                       set, row, word), 1'b0);
        end
      end
    end
    expect_zone_pattern("zone pattern");
    h.note("top_regmap: programmed zone copy done");

    // Working copy: fixed rows return the programmed copy, and writes are refused.
    // An adaptive row holds no defined value before its first broadcast, so only its
    // response is checked.
    for (int set = 0; set < ZONE_SETS; set++) begin
      for (int row = 0; row < ZONE_ROWS; row++) begin
        for (int word = 0; word < ROW_WORDS; word++) begin
          string name;
          logic [APB_ADDR_W-1:0] address;
          name = $sformatf("working set %0d row %0d word %0d", set, row, word);
          address = zone_address(WORKING_BASE, set, row, word);
          if (adaptive_row(row)) expect_read(name, address, '0, '0);
          else expect_read(name, address, zone_pattern(set, row, word));
          if (set == 0 || set == ZONE_SETS - 1 || word == row % ROW_WORDS) begin
            expect_write(name, address, ~zone_pattern(set, row, word), 1'b1);
          end
        end
      end
    end
    expect_read("SW_WRITTEN after zone writes", SW_WRITTEN, 32'h0000_FFFF);
    h.note("top_regmap: working zone copy done");

    // Code lists are write only and take no write outside a load
    addresses = '{
        DECODER_LIST,
        DECODER_LIST + 16'h4,
        DECODER_LIST + APB_ADDR_W'(4 * (LIST_ENTRIES - 1)),
        ENCODER_LIST,
        ENCODER_LIST + 16'h4,
        ENCODER_LIST + APB_ADDR_W'(4 * (LIST_ENTRIES - 1))
    };
    foreach (addresses[i]) begin
      expect_read_error("code list read", addresses[i]);
      expect_write("code list outside a load", addresses[i], '1, 1'b1);
    end
    expect_read("CODE_STATUS after list writes", CODE_STATUS, '0);
    h.note("top_regmap: code lists done");

    // Control gaps
    for (int address = 0; address < int'(CONTROL_SIZE); address += 4) begin
      if (control_gap(APB_ADDR_W'(address))) begin
        expect_read_error("control gap", APB_ADDR_W'(address));
        expect_write("control gap", APB_ADDR_W'(address), '1, 1'b1);
      end
    end

    // Gaps of every recovery slot
    for (int slot = 0; slot < h.RECOVERY_SLOTS; slot++) begin
      for (int offset = 0; offset < int'(RECOVERY_STRIDE); offset += 4) begin
        logic [APB_ADDR_W-1:0] address;
        address = RECOVERY_BASE + APB_ADDR_W'(slot) * RECOVERY_STRIDE + APB_ADDR_W'(offset);
        if (recovery_gap(address)) begin
          expect_read_error("recovery gap", address);
          expect_write("recovery gap", address, '1, 1'b1);
        end
      end
    end

    // Unmapped regions
    unmapped_addresses(addresses);
    foreach (addresses[i]) begin
      expect_read_error("unmapped", addresses[i]);
      expect_write("unmapped", addresses[i], '1, 1'b1);
    end
    h.note("top_regmap: gaps and unmapped regions done");

    // Unaligned addresses in every region
    addresses = '{
        SCRATCH + 16'h1,
        SCRATCH + 16'h2,
        SCRATCH + 16'h3,
        IRQ_ENABLE + 16'h2,
        RECOVERY_BASE + RLIMITS + 16'h1,
        RECOVERY_BASE + RLIMITS + 16'h3,
        PROGRAMMED_BASE + 16'h1,
        PROGRAMMED_BASE + 16'h2,
        PROGRAMMED_BASE + 16'h3,
        WORKING_BASE + 16'h2,
        DECODER_LIST + 16'h1,
        ENCODER_LIST + 16'h2
    };
    foreach (addresses[i]) begin
      expect_read_error("unaligned", addresses[i]);
      expect_write("unaligned", addresses[i], 32'h0F0F_0F0F, 1'b1);
    end

    // Partial strobes on every kind of writable word
    addresses = '{SCRATCH, IRQ_ENABLE, RECOVERY_BASE + RLIMITS, PROGRAMMED_BASE};
    foreach (addresses[i]) begin
      for (int strobe = 0; strobe < 15; strobe++) begin
        expect_write("partial strobe", addresses[i], 32'hC3C3_C3C3, 1'b1, 4'(strobe));
      end
    end

    // PPROT is ignored
    h.pprot <= 3'b111;
    index = find(control, SCRATCH);
    control[index].current = 32'h6A09_E667;
    expect_write("SCRATCH with PPROT 7", SCRATCH, control[index].current, 1'b0);
    expect_read("SCRATCH with PPROT 7", SCRATCH, control[index].current);
    h.pprot <= 3'b000;
    h.note("top_regmap: unaligned, strobe and protection cases done");

    // Nothing written by a refused access may have landed anywhere
    expect_all("after refused accesses");
    expect_zone_pattern("after refused accesses");

    // Refused gates give ERRORS and the write status FIFO a real entry. The code is not valid
    // after reset, so no gate can start a sector here.
    index = find(control, IRQ_ENABLE);
    control[index].current = '0;
    expect_write("IRQ_ENABLE", IRQ_ENABLE, '0, 1'b0);
    h.wait_cycles(2);
    if (h.irq !== 1'b0) mismatch("o_irq high with every enable clear");

    // A refused read gate sets GATE_REFUSED only
    h.gate_pulse(h.GATE_READ, 4'd2, 16'h5A01, GATE_LENGTH);
    h.wait_cycles(8);
    expect_read("ERRORS after a refused read gate", ERRORS, ERROR_GATE_REFUSED);
    expect_read("IRQ_STATUS after a refused read gate", IRQ_STATUS, ERROR_GATE_REFUSED);
    expect_read("OVERRUN after a refused read gate", OVERRUN, '0);
    if (h.irq !== 1'b0) mismatch("o_irq high with GATE_REFUSED not enabled");

    // Write 1 to clear: zeros and other bits leave the cause, its own bit clears it
    expect_write("IRQ_ENABLE", IRQ_ENABLE, ERROR_GATE_REFUSED, 1'b0);
    h.wait_cycles(2);
    if (h.irq !== 1'b1) mismatch("o_irq low with GATE_REFUSED set and enabled");
    expect_write("ERRORS", ERRORS, '0, 1'b0);
    expect_read("ERRORS after writing zeros", ERRORS, ERROR_GATE_REFUSED);
    expect_write("ERRORS", ERRORS, ~ERROR_GATE_REFUSED, 1'b0);
    expect_read("ERRORS after writing the other bits", ERRORS, ERROR_GATE_REFUSED);
    expect_write("ERRORS", ERRORS, ERROR_GATE_REFUSED, 1'b0);
    expect_read("ERRORS after writing its bit", ERRORS, '0);
    h.wait_cycles(2);
    if (h.irq !== 1'b0) mismatch("o_irq high after GATE_REFUSED was cleared");

    // A refused write gate consumes its packet and pushes one write status entry
    h.gate_pulse(h.GATE_WRITE, 4'd3, 16'h5A02, GATE_LENGTH);
    h.wait_write_idle();
    h.wait_cycles(STATUS_WAIT);
    expect_read("ERRORS after a refused write gate", ERRORS, ERROR_GATE_REFUSED);
    expect_read("WSTAT_LEVEL after a refused write gate", WSTAT_LEVEL, 32'd1);
    expect_read("IRQ_STATUS with a write status entry", IRQ_STATUS,
                ERROR_GATE_REFUSED | IRQ_WSTAT_READY);
    expect_write("IRQ_ENABLE", IRQ_ENABLE, IRQ_WSTAT_READY, 1'b0);
    h.wait_cycles(2);
    if (h.irq !== 1'b1) mismatch("o_irq low with WSTAT_READY set and enabled");
    expect_read("WSTAT_LEVEL after writing WSTAT", WSTAT_LEVEL, 32'd1);
    expect_read("WSTAT entry of a refused write gate", WSTAT,
                WSTAT_VALID | WSTAT_REFUSED | 32'h5A02);
    expect_read("WSTAT_LEVEL after reading WSTAT", WSTAT_LEVEL, '0);
    expect_read("WSTAT when empty", WSTAT, '0);
    h.wait_cycles(2);
    if (h.irq !== 1'b0) mismatch("o_irq high after the write status FIFO emptied");
    expect_write("ERRORS", ERRORS, ERRORS_FIELDS, 1'b0);
    expect_read("ERRORS after clearing every bit", ERRORS, '0);

    // Read and write gates rising together both break the overlap rule first
    @(posedge h.clk);
    h.rd_gate  <= 1'b1;
    h.wr_gate  <= 1'b1;
    h.gate_set <= 4'd4;
    h.gate_tag <= 16'h5A03;
    h.wait_cycles(GATE_LENGTH);
    h.rd_gate <= 1'b0;
    h.wr_gate <= 1'b0;
    h.wait_write_idle();
    h.wait_cycles(STATUS_WAIT);
    expect_read("ERRORS after gates rising together", ERRORS, ERROR_GATE_OVERLAP);
    expect_read("WSTAT entry of an ignored write gate", WSTAT,
                WSTAT_VALID | WSTAT_REFUSED | 32'h5A03);
    expect_write("ERRORS", ERRORS, ERROR_GATE_OVERLAP, 1'b0);
    expect_read("ERRORS after clearing GATE_OVERLAP", ERRORS, '0);
    index = find(control, IRQ_ENABLE);
    control[index].current = IRQ_WSTAT_READY;
    h.note("top_regmap: causes and interrupt done");

    // Reset clears every register but keeps the zone sets
    expect_write("IRQ_ENABLE", IRQ_ENABLE, IRQ_WSTAT_READY, 1'b0);
    h.reset(4);
    foreach (control[i]) control[i].current = control[i].reset_value;
    foreach (recovery[i]) recovery[i].current = recovery[i].reset_value;
    expect_all("after the second reset");
    expect_zone_pattern("after the second reset");

    h.note($sformatf("top_regmap: %0d checks, %0d mismatches", checks, mismatches));
    if (mismatches != 0) h.fail($sformatf("top_regmap: %0d mismatches", mismatches));
    h.note("top_regmap: PASS");
    $finish;
  end

endmodule

bind mk_tb_top top_regmap_tb test_top_regmap ();
