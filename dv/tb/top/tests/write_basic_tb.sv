// Write sectors, stream pacing and zone fields through the top

module write_basic_tb;
  import mk_pkg::*;
  import write_tb_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("write_basic");
    if (active) wr.active = 1'b1;
  end

  // Draw the write path fields of one set
  function automatic zone_cfg_t draw_zone(input write_rng rng, input int index);
    zone_cfg_t zone;
    logic [63:0] value;
    value = rng.next();
    zone.ratio = 24'h3F0000 + 24'(value[31:0] % 32'h63_0000);
    if (index == 0) zone.ratio = 24'h3F_FFFF;
    if (index == 1) zone.ratio = 24'hFF_FFFF;
    zone.pre_len = (index == 2) ? 4095 : 96 + int'(value[47:32] % 400);
    value = rng.next();
    zone.sm1_len = 1 + int'(value[5:0] % 63);
    zone.sm1_pattern = value[63:32];
    zone.gap_len = int'(value[15:8]);
    value = rng.next();
    zone.sm2_en = value[0];
    zone.sm2_len = 1 + int'(value[7:1] % 63);
    zone.sm2_pattern = value[63:32];
    zone.pad_len = int'(value[23:16]);
    zone.pad_pattern = value[31:24] * 16'h0101 ^ 16'h0F0F;
    zone.precomp = rng.next();
    value = rng.next();
    zone.seed = (index == 3) ? 16'h0000 : value[15:0];
    return zone;
  endfunction

  // Sectors for both codes at three rates
  task automatic sectors();
    localparam logic [63:0] SEED_PAYLOAD_FAST = 64'h5EC7_0001_FA57_0001;
    localparam logic [63:0] SEED_PAYLOAD_SLOW = 64'h5EC7_0002_5104_0002;
    localparam logic [63:0] SEED_PAYLOAD_LATEST = 64'h5EC7_0003_1A7E_0003;
    localparam logic [63:0] SEED_PAYLOAD_MID = 64'h5EC7_0004_0A1D_0004;
    localparam logic [63:0] SEED_PAYLOAD_TAGS = 64'h5EC7_0005_7A65_0005;
    logic [63:0] data[$];
    int just_in_time[$];
    int none[$];
    bit first_run[$];

    wr.program_zone(SET_FAST, ZONE_FAST);
    wr.program_zone(SET_SLOW, ZONE_SLOW);
    wr.program_zone(SET_MID, ZONE_MID);
    wr.load_code("code_23x152");

    // Write at the fastest rate with a continuous stream
    wr.make_payload(SEED_PAYLOAD_FAST, data);
    wr.write_sector("fast", SET_FAST, 16'h0101, 16'h0101, data, PACE_FAST, none, 1, 1, FALL_LATE, 0,
                    1'b1);

    // Write at the slowest rate with random TVALID gaps
    wr.make_payload(SEED_PAYLOAD_SLOW, data);
    wr.write_sector("slow", SET_SLOW, 16'h0202, 16'h0202, data, PACE_RANDOM, none, 32'h0BAD_5EED, 1,
                    FALL_LATE, 0, 1'b1);

    // Send every word one cycle before it is due, the last one included
    wr.make_payload(SEED_PAYLOAD_LATEST, data);
    for (int k = 0; k < DATA_BEATS; k++) just_in_time.push_back(-1);
    wr.write_sector("latest", SET_FAST, 16'h0303, 16'h0303, data, PACE_DUE, just_in_time, 1, 1,
                    FALL_LATE, 0, 1'b1);

    // Change to the second code
    wr.idle(20);
    wr.load_code("code_17x152");
    wr.make_payload(SEED_PAYLOAD_MID, data);
    wr.write_sector("mid", SET_MID, 16'h0404, 16'h0404, data, PACE_EVERY, none, 1, 2, FALL_LATE, 0,
                    1'b1);

    // Write one payload under two tags, which must give the same sector
    wr.make_payload(SEED_PAYLOAD_TAGS, data);
    wr.write_sector("tag_a", SET_FAST, 16'h0505, 16'h0505, data, PACE_FAST, none, 1, 1, FALL_LATE,
                    0, 1'b1);
    first_run = wr.last_run;
    wr.write_sector("tag_b", SET_FAST, 16'hA0A0, 16'hA0A0, data, PACE_FAST, none, 1, 1, FALL_LATE,
                    0, 1'b1);
    if (first_run != wr.last_run)
      wr.fail("tag_b: the sector differs from the one written as tag_a");
    wr.note("tag_b: same bits as tag_a, so the CRC does not depend on the tag");
  endtask

  // Write-stream backpressure and TREADY
  task automatic stream();
    localparam logic [63:0] SEED_PAYLOAD_FULL = 64'h57AE_0001_F011_0001;
    localparam logic [63:0] SEED_PAYLOAD_RANDOM = 64'h57AE_0002_2A4D_0002;
    localparam logic [63:0] SEED_PAYLOAD_EVERY = 64'h57AE_0003_E4E2_0003;
    localparam logic [63:0] SEED_PAYLOAD_AHEAD = 64'h57AE_0004_A4EA_0004;
    localparam logic [63:0] SEED_PAYLOAD_SLOW = 64'h57AE_0005_5104_0005;
    logic [63:0] data[$];
    int lead[$];
    int none[$];

    wr.program_zone(SET_FAST, ZONE_FAST);
    wr.program_zone(SET_SLOW, ZONE_SLOW);
    wr.load_code("code_23x152");

    // Offer the whole packet at once, so the FIFO fills
    wr.make_payload(SEED_PAYLOAD_FULL, data);
    wr.write_sector("full", SET_FAST, 16'h4001, 16'h4001, data, PACE_FAST, none, 1, 1, FALL_LATE, 0,
                    1'b1);

    // Leave random TVALID gaps
    wr.make_payload(SEED_PAYLOAD_RANDOM, data);
    wr.write_sector("random", SET_FAST, 16'h4002, 16'h4002, data, PACE_RANDOM, none, 32'h7777_1234,
                    1, FALL_LATE, 0, 1'b1);

    // Leave a gap before every third beat
    wr.make_payload(SEED_PAYLOAD_EVERY, data);
    wr.write_sector("every_third", SET_FAST, 16'h4003, 16'h4003, data, PACE_EVERY, none, 1, 3,
                    FALL_LATE, 0, 1'b1);

    // Keep each word 120 cycles ahead of its due cycle
    wr.make_payload(SEED_PAYLOAD_AHEAD, data);
    lead = {};
    for (int k = 0; k < DATA_BEATS; k++) lead.push_back(-120);
    wr.write_sector("ahead", SET_FAST, 16'h4004, 16'h4004, data, PACE_DUE, lead, 1, 1, FALL_LATE, 0,
                    1'b1);

    // Leave random gaps at the slowest rate
    wr.make_payload(SEED_PAYLOAD_SLOW, data);
    wr.write_sector("slow", SET_SLOW, 16'h4005, 16'h4005, data, PACE_RANDOM, none, 32'h0000_BEEF, 1,
                    FALL_LATE, 0, 1'b1);
  endtask

  // Random zone fields and set switches
  task automatic zones();
    localparam logic [63:0] SEED_ZONES = 64'h2035_0001_F1E1_D500;
    localparam int SECTORS = 6;
    write_rng rng;
    logic [63:0] data[$];
    int none[$];
    zone_cfg_t zone;
    int set;
    int gate;
    longint t0, t_last, push;
    int status, header;

    rng = new(SEED_ZONES);
    wr.load_code("code_17x152");

    // Write each sector under freshly drawn fields in a drawn set
    for (int n = 0; n < SECTORS; n++) begin
      logic [63:0] draw;
      draw = rng.next();
      set  = int'(draw[3:0]);
      zone = draw_zone(rng, n);
      wr.program_zone(set, zone);
      wr.make_payload(rng.next(), data);
      wr.write_sector($sformatf("zone_%0d", n), set, 16'(16'h6000 + n), 16'(16'h6000 + n), data,
                      PACE_RANDOM, none, 32'(draw[63:32]), 1, FALL_LATE, 0, 1'b1);
    end

    // Rewrite the set in use during a sector, which keeps the fields of its edge
    wr.program_zone(11, ZONE_FAST);
    wr.make_payload(rng.next(), data);
    gate = wr.gates_seen;
    fork
      wr.write_sector("rewrite", 11, 16'h6100, 16'h6100, data, PACE_FAST, none, 1, 1, FALL_LATE, 0,
                      1'b1);
      begin
        wr.idle(600);
        wr.program_zone(11, ZONE_SLOW);
      end
    join

    // Switch sets between back-to-back gates
    wr.program_zone(12, ZONE_MID);
    wr.make_payload(rng.next(), data);
    wr.write_sector("switch_a", 11, 16'h6101, 16'h6101, data, PACE_FAST, none, 1, 1, FALL_LATE, 0,
                    1'b1);
    wr.make_payload(rng.next(), data);
    wr.write_sector("switch_b", 12, 16'h6102, 16'h6102, data, PACE_FAST, none, 1, 1, FALL_LATE, 0,
                    1'b1);
  endtask

  initial begin
    wait (active);
    wr.start(400000);
    sectors();
    stream();
    zones();
    wr.finish("write_basic");
  end

endmodule

bind mk_tb_top write_basic_tb test_write_basic ();
