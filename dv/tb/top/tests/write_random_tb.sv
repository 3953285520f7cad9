// Random write traffic through the top

module write_random_tb;
  import mk_pkg::*;
  import write_tb_pkg::*;

  // Run only when selected
  bit active = 1'b0;
  initial begin
    active = h.selected("write_random");
    if (active) wr.active = 1'b1;
  end

  localparam logic [63:0] SEED_RANDOM_TRAFFIC = 64'h4A4D_0001_7EAF_F1C0;
  localparam int SECTORS = 16;

  // Gates, packets and status reads in three threads, so packets queue behind earlier gates
  task automatic queued_traffic(input write_rng rng, input int gates);
    int kind[$];
    int set[$];
    int pace[$];
    int next_status;
    bit gates_done;
    int first;
    first = wr.gates_seen;

    // Plan every gate: 0 full sector, 1 early fall, 2 short pulse then a gate inside 64 cycles
    for (int n = 0; n < gates; n++) begin
      logic [63:0] draw;
      draw = rng.next();
      kind.push_back((draw[3:0] < 11) ? 0 : (draw[3:0] < 13) ? 1 : 2);
      set.push_back((draw[5:4] == 0) ? SET_SLOW : (draw[5:4] == 1) ? SET_MID : SET_FAST);
      pace.push_back(int'(draw[9:8] % 3));
      if (kind[n] == 2) begin
        kind.push_back(3);
        set.push_back(SET_FAST);
        pace.push_back(0);
        n++;
      end
    end
    wr.note($sformatf("queued: %0d gates planned", kind.size()));

    gates_done  = 1'b0;
    next_status = 0;
    fork
      // Drive the gates
      begin
        for (int n = 0; n < kind.size(); n++) begin
          longint t0, t_last, push;
          int status, header;
          logic [63:0] draw;
          draw = rng.next();
          wr.gate_rise(set[n], TAG_W'(16'h8000 + n), kind[n] != 3);
          void'(wr.mkw_dpi_outcome(first + n, t0, t_last, push, status, header));
          case (kind[n])
            0: wr.gate_fall_at(t_last + 1 + longint'(draw[4:0]));
            1: wr.gate_fall_at(t0 + 3 + longint'(draw[27:16] % 3000));
            2: wr.gate_fall_at(h.cycle + 12);
            default: wr.gate_fall_at(h.cycle + 200);
          endcase
          if (kind[n] == 2) wr.idle(10);
          else wr.idle(70 + int'(draw[39:32] % 40));
        end
        gates_done = 1'b1;
      end

      // Send every packet in gate order
      begin
        for (int n = 0; n < kind.size(); n++) begin
          logic [63:0] data[$];
          int none[$];
          wr.make_payload(rng.next(), data);
          wr.send_packet(TAG_W'(16'h8000 + n), data, pace_e'(pace[n]), first + n, none,
                         32'(rng.next()), 2);
        end
      end

      // Pop each status once the model has it
      begin
        while (next_status < kind.size()) begin
          longint t0, t_last, push;
          int status, header;
          logic [31:0] value;
          wr.idle(300);
          if (wr.gates_seen <= first + next_status) continue;
          void'(wr.mkw_dpi_outcome(first + next_status, t0, t_last, push, status, header));
          if (push < 0 || push + 4 > h.cycle) continue;
          h.read_ok(wr.WSTAT, value);
          if (!value[31] || value[20:0] !== 21'(status)) begin
            wr.fail($sformatf(
                    "queued: gate %0d status 0x%08x, expected 0x%06x", next_status, value, status));
          end
          wr.note($sformatf("queued: gate %0d write status 0x%06x as expected", next_status, status
                  ));
          next_status++;
        end
        wr.note($sformatf("queued: %0d write statuses as expected", next_status));
      end
    join
    wr.check_model("queued");
  endtask

  initial begin
    write_rng rng;
    logic [63:0] data[$];
    int lead[$];
    int none[$];
    int sets[3];
    string label;

    logic [63:0] seed;
    int sectors;
    int queued;

    wait (active);

    // Take another seed or length from the command line when exploring
    seed = SEED_RANDOM_TRAFFIC;
    sectors = SECTORS;
    void'($value$plusargs("random_seed=%h", seed));
    void'($value$plusargs("random_sectors=%d", sectors));
    queued = sectors;
    wr.note($sformatf("write_random: seed 0x%016x, %0d sectors", seed, sectors));
    rng  = new(seed);
    sets = '{SET_FAST, SET_SLOW, SET_MID};
    wr.start(64'(sectors) * 40000 + 20000);
    wr.program_zone(SET_FAST, ZONE_FAST);
    wr.program_zone(SET_SLOW, ZONE_SLOW);
    wr.program_zone(SET_MID, ZONE_MID);
    wr.load_code("code_23x152");

    for (int n = 0; n < sectors; n++) begin
      logic [63:0] draw;
      logic [63:0] shape;
      pace_e pace;
      fall_e fall;
      int offset;
      int set;
      int period;
      logic [TAG_W-1:0] tag;
      logic [TAG_W-1:0] user;

      // Change code halfway
      if (n == sectors / 2) wr.load_code("code_17x152");

      // Draw the sector's shape
      draw = rng.next();
      shape = rng.next();
      set = sets[draw[1:0]%3];
      tag = draw[31:16];
      user = (draw[35:32] == 0) ? ~tag : tag;
      period = 2 + int'(draw[37:36]);
      wr.make_payload(rng.next(), data);
      case (draw[41:40])
        2'd0: pace = PACE_FAST;
        2'd1: pace = PACE_RANDOM;
        2'd2: pace = PACE_EVERY;
        default: pace = PACE_DUE;
      endcase
      if (shape[4:0] == 0) data = data[0:int'(shape[13:5])];
      else if (shape[4:0] == 1)
        for (int k = 0; k < 1 + int'(shape[8:5]); k++) data.push_back(rng.next());
      lead = {};
      for (int k = 0; k < DATA_BEATS; k++) begin
        logic [63:0] word_draw;
        word_draw = rng.next();
        lead.push_back(
            (word_draw[5:0] == 0) ? int'(word_draw[13:8] % 40) : -1 - int'(word_draw[23:16] % 150));
      end
      fall   = FALL_LATE;
      offset = 0;
      if (shape[20:16] == 0) begin
        fall   = FALL_T0;
        offset = 3 + int'(shape[31:24] % 3000);
      end else if (shape[20:16] == 1) begin
        fall   = FALL_TLAST;
        offset = -1 - int'(shape[31:24] % 400);
      end
      label = $sformatf("random_%0d", n);
      wr.write_sector(label, set, tag, user, data, pace, lead, 32'(draw[63:48]), period, fall,
                      offset, fall == FALL_LATE || (fall == FALL_TLAST && offset == -1));
    end

    queued_traffic(rng, queued);
    wr.finish("write_random");
  end

endmodule

bind mk_tb_top write_random_tb test_write_random ();
