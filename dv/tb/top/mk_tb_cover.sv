// Top-level functional coverage

`ifdef MK_FUNC_COVER

module mk_tb_cover;
  import mk_pkg::*;

  localparam int KIND_READ = 0;
  localparam int KIND_WRITE = 1;
  localparam int KIND_SERVO = 2;
  localparam int BACK_TO_BACK_CYCLES = 256;
  localparam int RATIO_FRACTION = 22;
  localparam real RATIO_LSB = 1.0 / 4194304.0;
  localparam int MB_SHORT = 17;
  localparam int MB_LONG = 23;

  // Values of the latest sample of each group
  int gate_kind;
  int zone_change;
  int gate_spacing;
  int overlap_kind;
  int code_mb;
  int ratio_band;
  int offset_sign;
  int sync_kind;
  int globals;
  int decision;
  int forced_kind;
  int rec_op;
  int rec_error;
  int record_kind;
  int record_stall;
  int servo_word;
  int servo_sign;
  int erase_reader;
  int erase_kind;
  int mark_kind;
  int qual_timing;

  covergroup cg_gate;
    kind: coverpoint gate_kind {
      bins read = {KIND_READ}; bins write = {KIND_WRITE}; bins servo = {KIND_SERVO};
    }
  endgroup

  covergroup cg_zone;
    kind: coverpoint gate_kind {
      bins read = {KIND_READ}; bins write = {KIND_WRITE}; bins servo = {KIND_SERVO};
    }
    zone: coverpoint zone_change {bins same_set = {0}; bins set_switch = {1};}
    spacing: coverpoint gate_spacing {bins back_to_back = {0}; bins spaced = {1};}
    kind_zone: cross kind, zone;
    zone_spacing: cross zone, spacing;
  endgroup

  covergroup cg_overlap;
    rising: coverpoint overlap_kind {
      bins read_in_open_gate = {KIND_READ};
      bins write_in_open_gate = {KIND_WRITE};
      bins servo_in_open_gate = {KIND_SERVO};
      bins two_in_one_cycle = {3};
    }
  endgroup

  covergroup cg_code;
    kind: coverpoint gate_kind {bins read = {KIND_READ}; bins write = {KIND_WRITE};}
    code: coverpoint code_mb {bins code_17x152 = {MB_SHORT}; bins code_23x152 = {MB_LONG};}
    kind_code: cross kind, code;
  endgroup

  covergroup cg_ratio;
    band: coverpoint ratio_band {
      bins ratio_1p02_to_1p2 = {0}; bins ratio_1p2_to_1p5 = {1}; bins ratio_1p5_to_2p4 = {2};
    }
    offset: coverpoint offset_sign {bins negative = {-1}; bins positive = {1};}
    band_offset: cross band, offset;
  endgroup

  covergroup cg_sync;
    mark: coverpoint sync_kind {bins sm1 = {1}; bins sm2_enabled = {2}; bins missed = {0};}
  endgroup

  covergroup cg_globals;
    count: coverpoint globals {
      bins none = {0}; bins one = {1}; bins two = {2}; bins more = {[3 : 7]};
    }
  endgroup

  covergroup cg_grant;
    outcome: coverpoint decision {
      bins granted = {0};
      bins refused_pool = {1};
      bins refused_deadline = {2};
      bins refused_limit = {3};
      bins refused_several = {4};
    }
  endgroup

  covergroup cg_forced;
    kind: coverpoint forced_kind {
      bins to_recovery_slot = {0}; bins no_free_slot = {1}; bins at_own_sync = {2};
    }
  endgroup

  covergroup cg_recovery;
    command: coverpoint rec_op {bins redecode = {1}; bins release_buffer = {2}; bins bad_op = {0, 3};}
    error: coverpoint rec_error {
      bins none = {0}; bins empty = {1}; bins busy = {2}; bins code = {3}; bins op = {4};
    }
  endgroup

  covergroup cg_commit;
    kind: coverpoint record_kind {bins with_data = {1}; bins status_only = {0};}
    stall: coverpoint record_stall {bins ready = {0}; bins backpressure = {1};}
    kind_stall: cross kind, stall;
  endgroup

  covergroup cg_servo;
    word: coverpoint servo_word {
      bins tag_set = {0};
      bins time_stamp = {1};
      bins track_sector = {2};
      bins bursts_ab = {3};
      bins bursts_cd = {4};
      bins pes_qpes = {5};
    }
  endgroup

  covergroup cg_servo_sign;
    pes: coverpoint servo_sign {
      bins pes_negative = {0};
      bins pes_positive = {1};
      bins qpes_negative = {2};
      bins qpes_positive = {3};
    }
  endgroup

  covergroup cg_erase;
    reader: coverpoint erase_reader {bins reader0 = {0}; bins reader1 = {1};}
    kind: coverpoint erase_kind {bins asperity = {0}; bins dropout = {1};}
    reader_kind: cross reader, kind;
  endgroup

  covergroup cg_mark;
    found: coverpoint mark_kind {bins sm1 = {1}; bins sm2 = {2};}
  endgroup

  covergroup cg_qual;
    timing: coverpoint qual_timing {bins before_window = {0}; bins late = {1};}
  endgroup

  cg_gate cover_gate = new;
  cg_zone cover_zone = new;
  cg_overlap cover_overlap = new;
  cg_code cover_code = new;
  cg_ratio cover_ratio = new;
  cg_sync cover_sync = new;
  cg_globals cover_globals = new;
  cg_grant cover_grant = new;
  cg_forced cover_forced = new;
  cg_recovery cover_recovery = new;
  cg_commit cover_commit = new;
  cg_servo cover_servo = new;
  cg_servo_sign cover_servo_sign = new;
  cg_erase cover_erase = new;
  cg_mark cover_mark = new;
  cg_qual cover_qual = new;

  // Events of the bound probes
  int unexplained = 0;

  function automatic void grant_event(input int kind);
    decision = kind;
    if (kind > 4) unexplained++;
    else cover_grant.sample();
  endfunction

  function automatic void forced_event(input int kind);
    forced_kind = kind;
    cover_forced.sample();
  endfunction

  function automatic void recovery_event(input int op, input int error);
    rec_op = op;
    rec_error = error;
    cover_recovery.sample();
  endfunction

  function automatic void erase_event(input int reader, input int kind);
    erase_reader = reader;
    erase_kind = kind;
    cover_erase.sample();
  endfunction

  function automatic void mark_event(input int kind);
    mark_kind = kind;
    cover_mark.sample();
  endfunction

  function automatic void qual_event(input int late);
    qual_timing = late;
    cover_qual.sample();
  endfunction

  // Shadow of the programmed zone rows 0 to 3 and of the code shape, from APB writes
  logic [APB_DATA_W-1:0] zone_word[16][4][4];
  int shape_mb = 0;

  always @(negedge h.clk) begin
    if (h.rst_n && h.psel && h.penable && h.pready && h.pwrite && !h.pslverr) begin
      if (h.paddr >= 16'h2000 && h.paddr < 16'h4000 && h.paddr[7:6] == 2'b00)
        if (!h.paddr[8]) zone_word[h.paddr[12:9]][h.paddr[5:4]][h.paddr[3:2]] = h.pwdata;
      if (h.paddr == 16'h0014) shape_mb = int'(h.pwdata[4:0]);
    end
  end

  // Accepted gate starts, the set switch and the spacing from the previous gate
  longint last_stop = -1;
  int last_set = -1;
  int set_of_tag[int];

  always @(negedge h.clk) begin
    int kind;
    real ratio;
    if (h.rst_n) begin
      if (h.dut.rd_stop || h.dut.wr_stop || h.dut.sv_stop) last_stop = h.cycle;
      kind = h.dut.rd_start ? KIND_READ : h.dut.wr_start ? KIND_WRITE : h.dut.sv_start ? KIND_SERVO : -1;
      if (kind >= 0) begin
        gate_kind = kind;
        zone_change = (last_set >= 0 && last_set != int'(h.dut.gate_set)) ? 1 : 0;
        gate_spacing = (last_stop >= 0 && h.cycle - last_stop < BACK_TO_BACK_CYCLES) ? 0 : 1;
        cover_gate.sample();
        if (last_set >= 0) cover_zone.sample();
        last_set = int'(h.dut.gate_set);
        if (kind != KIND_SERVO) begin
          code_mb = shape_mb;
          cover_code.sample();
        end
        if (kind == KIND_READ) begin
          set_of_tag[int'(h.dut.gate_tag)] = int'(h.dut.gate_set);
          ratio = real'(zone_word[h.dut.gate_set][0][0][23:0]) / real'(64'd1 << RATIO_FRACTION);
          ratio_band = ratio <= 1.2 ? 0 : ratio <= 1.5 ? 1 : 2;
          offset_sign = h.adc_offset > 0.0 ? 1 : h.adc_offset < 0.0 ? -1 : 0;
          // Allow one LSB of Q2.22 at the ends, because 1.02 and 2.4 round to either side
          if (ratio >= 1.02 - RATIO_LSB && ratio <= 2.4 + RATIO_LSB) cover_ratio.sample();
        end
      end
    end
  end

  // Gates that rise while another gate is high, or two in one cycle
  logic [2:0] gate_level_r = '0;

  always @(negedge h.clk) begin
    logic [2:0] level;
    logic [2:0] rising;
    level  = {h.sv_gate, h.wr_gate, h.rd_gate};
    rising = level & ~gate_level_r;
    if (h.rst_n) begin
      if ($countones(rising) > 1) begin
        overlap_kind = 3;
        cover_overlap.sample();
      end else begin
        for (int k = 0; k < 3; k++) begin
          if (rising[k] && (gate_level_r & ~(3'b1 << k)) != '0) begin
            overlap_kind = k;
            cover_overlap.sample();
          end
        end
      end
    end
    gate_level_r = h.rst_n ? level : '0;
  end

  // Read-stream records: status beat fields and backpressure inside the record
  bit record_stalled = 1'b0;
  bit record_data = 1'b0;

  always @(negedge h.clk) begin
    logic [DATA_W-1:0] beat;
    if (!h.rst_n) begin
      record_stalled = 1'b0;
      record_data = 1'b0;
    end else if (h.rs_tvalid) begin
      if (!h.rs_tready) record_stalled = 1'b1;
      if (h.rs_tready && !h.rs_tuser) record_data = 1'b1;
      if (h.rs_tready && h.rs_tuser) begin
        beat = h.rs_tdata;
        record_kind = record_data ? 1 : 0;
        record_stall = record_stalled ? 1 : 0;
        cover_commit.sample();
        record_stalled = 1'b0;
        record_data = 1'b0;

        // Sync outcome and global iterations of a normal record
        if (!beat[20]) begin
          status_e status;
          int set;
          status = status_e'(beat[19:16]);
          set = set_of_tag.exists(int'(beat[15:0])) ? set_of_tag[int'(beat[15:0])] : -1;
          if (status == ST_NOSYNC) sync_kind = 0;
          else if (set >= 0 && zone_word[set][3][0][7]) sync_kind = 2;
          else sync_kind = 1;
          cover_sync.sample();
          if (status inside {ST_OK, ST_ITER, ST_DEADLINE, ST_CRC}) begin
            globals = int'(beat[23:21]);
            cover_globals.sample();
          end
        end
      end
    end
  end

  // Servo frame words and the signs of PES and QPES
  int servo_index = 0;

  always @(negedge h.clk) begin
    if (!h.rst_n) begin
      servo_index = 0;
    end else if (h.ss_tvalid && h.ss_tready) begin
      servo_word = servo_index;
      cover_servo.sample();
      if (servo_index == 5) begin
        servo_sign = h.ss_tdata[15] ? 0 : 1;
        cover_servo_sign.sample();
        servo_sign = h.ss_tdata[31] ? 2 : 3;
        cover_servo_sign.sample();
      end
      servo_index = h.ss_tlast ? 0 : servo_index + 1;
    end
  end

  final begin
    if (unexplained != 0)
      $display("coverage: %0d refused grants without a mirrored reason, left out of the bins", unexplained);
  end

endmodule

// Scheduler probe: grant decisions and force-ends from the scheduler's own ports
module mk_tb_cover_sched
  import mk_pkg::*;
#(
    parameter int SLOTS = 8,
    parameter int RECOVERY_SLOTS = 2,
    parameter int ENGINES = 2
) (
    input logic                                             i_clk,
    input logic                                             i_rst_n,
    input logic                                             i_sync,
    input logic [                 $clog2(2*SLOTS)-1:0]      i_sync_record,
    input logic                                             o_line_valid,
    input logic [                 $clog2(2*SLOTS)-1:0]      o_line_record,
    input logic                                             o_line_has_buffer,
    input logic [$clog2(SLOTS+RECOVERY_SLOTS)-1:0]          o_line_buffer,
    input logic [                              15:0]        i_sector_time,
    input logic [                              15:0]        i_commit_time,
    input logic [                              15:0]        i_global_cost,
    input logic [                               2:0]        i_global_limit,
    input logic signed [                       23:0]        o_credit,
    input logic [                       ENGINES-1:0]        o_dispatch_valid,
    input logic [$clog2(SLOTS+RECOVERY_SLOTS)-1:0]          o_dispatch_buffer,
    input logic                                             o_dispatch_recovery,
    input logic [                       ENGINES-1:0]        i_global_start,
    input logic [                       ENGINES-1:0]        o_global_ok,
    input logic [                       ENGINES-1:0]        i_done,
    input status_e [                    ENGINES-1:0]        i_done_status,
    input logic [                       ENGINES-1:0]        o_abort,
    input logic                                             o_forced,
    input logic                                             o_recovery_valid,
    input status_e                                          o_recovery_status
);

  localparam int BUFFERS = SLOTS + RECOVERY_SLOTS;
  localparam int RECORDS = 2 * SLOTS;
  localparam int WRITE_PHASE = 133;
  localparam int HISTORY = 256;

  // Mirror of the per-buffer deadline, cost and limit, armed at each sync mark
  longint now;
  longint deadline[BUFFERS];
  longint cost[BUFFERS];
  int limit[BUFFERS];
  int buffer_of_record[RECORDS];
  longint sector_time_history[3];
  longint commit_time_history[3];
  longint sync_cycle;
  int sync_record;
  longint sync_offset;
  longint sync_cost;
  int sync_limit;
  bit sync_pending;

  // Per engine: buffer, job flag, started global iterations, and the refusal reasons by cycle
  int engine_buffer[ENGINES];
  bit engine_job[ENGINES];
  int engine_globals[ENGINES];
  int why[ENGINES][HISTORY];
  bit ok_at[ENGINES][HISTORY];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      now <= 0;
      sync_pending <= 1'b0;
    end else begin
      longint offset;
      now <= now + 1;

      // Arm a buffer at its sync mark, or re-arm it at a restart
      offset = longint'(SLOTS - 1) * sector_time_history[1] - commit_time_history[1];
      if (offset < 0) offset = 0;
      if (sync_pending) begin
        if (o_line_valid && o_line_has_buffer && int'(o_line_record) == sync_record) begin
          buffer_of_record[o_line_record] = int'(o_line_buffer);
          deadline[o_line_buffer] = sync_cycle + sync_offset;
          cost[o_line_buffer] = sync_cost;
          limit[o_line_buffer] = sync_limit;
        end else if (buffer_of_record[sync_record] >= 0) begin
          deadline[buffer_of_record[sync_record]] = sync_cycle + sync_offset;
          cost[buffer_of_record[sync_record]] = sync_cost;
          limit[buffer_of_record[sync_record]] = sync_limit;
        end
      end
      sync_pending <= i_sync;
      sync_cycle <= now;
      sync_record <= int'(i_sync_record);
      sync_offset <= offset;
      sync_cost <= longint'(i_global_cost);
      sync_limit <= int'(i_global_limit);
      sector_time_history[1] <= sector_time_history[0];
      sector_time_history[0] <= longint'(i_sector_time);
      commit_time_history[1] <= commit_time_history[0];
      commit_time_history[0] <= longint'(i_commit_time);

      for (int e = 0; e < ENGINES; e++) begin
        int b;
        int reasons;
        if (o_dispatch_valid[e]) begin
          engine_buffer[e] = int'(o_dispatch_buffer);
          engine_job[e] = o_dispatch_recovery;
          engine_globals[e] = 0;
        end

        // Conditions that hold the grant back in this cycle
        b = engine_buffer[e];
        reasons = 0;
        if (b >= 0 && !engine_job[e]) begin
          if (longint'(o_credit) < cost[b]) reasons |= 1;
          if (now + cost[b] > deadline[b]) reasons |= 2;
          if (engine_globals[e] >= limit[b]) reasons |= 4;
        end
        why[e][now%HISTORY] = reasons;
        ok_at[e][now%HISTORY] = o_global_ok[e];
        if (i_global_start[e]) begin
          engine_globals[e]++;
          if (!engine_job[e]) mk_tb_top.cov.grant_event(0);
        end

        // A completion without convergence follows a decision without a grant by the write phase
        if (i_done[e] && i_done_status[e] != ST_OK && !engine_job[e] && now > WRITE_PHASE) begin
          longint decided;
          decided = now - WRITE_PHASE;
          if (!ok_at[e][decided%HISTORY]) begin
            case (why[e][(decided-1)%HISTORY])
              0: mk_tb_top.cov.grant_event(5);
              1: mk_tb_top.cov.grant_event(1);
              2: mk_tb_top.cov.grant_event(2);
              4: mk_tb_top.cov.grant_event(3);
              default: mk_tb_top.cov.grant_event(4);
            endcase
          end
        end
      end

      // Force-ends: the victim's buffer to recovery, to the new sector, or the sector itself
      if (o_forced) begin
        if (o_line_valid && !o_line_has_buffer) mk_tb_top.cov.forced_event(2);
        else if (o_recovery_valid && o_recovery_status == ST_FORCED) mk_tb_top.cov.forced_event(0);
        else mk_tb_top.cov.forced_event(1);
      end
    end
  end

  initial begin
    foreach (buffer_of_record[r]) buffer_of_record[r] = -1;
    foreach (engine_buffer[e]) engine_buffer[e] = -1;
    foreach (engine_job[e]) engine_job[e] = 1'b0;
    foreach (engine_globals[e]) engine_globals[e] = 0;
    foreach (deadline[b]) deadline[b] = 0;
    foreach (cost[b]) cost[b] = 0;
    foreach (limit[b]) limit[b] = 0;
  end

endmodule

// Recovery probe: each command and its outcome as the recovery specification decides it
module mk_tb_cover_recovery #(
    parameter int RECOVERY_SLOTS = 2
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_reg_valid,
    input logic        i_reg_write,
    input logic [11:0] i_reg_addr,
    input logic [31:0] i_reg_wdata,
    input logic        i_code_valid,
    input logic [RECOVERY_SLOTS-1:0][2:0] o_slot_state
);

  localparam int RCMD = 8'h08;

  always @(posedge i_clk) begin
    if (i_rst_n && i_reg_valid && i_reg_write && i_reg_addr[7:0] == 8'(RCMD)
        && int'(i_reg_addr[11:8]) < RECOVERY_SLOTS) begin
      int op;
      int state;
      int error;
      op = int'(i_reg_wdata[1:0]);
      state = int'(o_slot_state[i_reg_addr[8]]);
      if (state == 0) error = 1;
      else if (state != 1) error = 2;
      else if (op == 1 && !i_code_valid) error = 3;
      else if (op == 0 || op == 3) error = 4;
      else error = 0;
      mk_tb_top.cov.recovery_event(op, error);
    end
  end

endmodule

// Conditioning probe: flagged words of each reader, by the detector that the set enables
module mk_tb_cover_cond
  import mk_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input zrow_t            i_zrow,
    input logic [LANES-1:0] o_erase
);

  localparam int TA_EN = 56;
  localparam int DROP_EN = 57;

  int reader;
  bit ta_enabled = 1'b0;
  bit drop_enabled = 1'b0;
  bit flagged = 1'b0;

  // Take the reader from the instance path, the last index in it
  initial begin
    string path;
    path = $sformatf("%m");
    reader = 0;
    for (int i = 0; i + 2 < path.len(); i++) begin
      if (path[i] == "[" && path[i+2] == "]" && path[i+1] inside {"0", "1"}) reader = path[i+1] - "0";
    end
    $display("coverage: conditioning probe %s counts as reader %0d", path, reader);
  end

  // Sample one event per run of flagged words, by the detector that the last row 1 enables
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      flagged <= 1'b0;
    end else begin
      if (i_zrow.valid && int'(i_zrow.index) == 1) begin
        ta_enabled   <= i_zrow.data[TA_EN];
        drop_enabled <= i_zrow.data[DROP_EN];
      end
      if (o_erase != '0 && !flagged) begin
        if (ta_enabled && !drop_enabled) mk_tb_top.cov.erase_event(reader, 0);
        if (drop_enabled && !ta_enabled) mk_tb_top.cov.erase_event(reader, 1);
      end
      flagged <= o_erase != '0;
    end
  end

endmodule

// Framing probe: the mark of each gate's first candidate, and whether the preamble qualified only
// after the SM1 window had opened. Neither shows at a specified port, so the probe reads the
// framing's own stage registers and would need updating if they were renamed.
module mk_tb_cover_frame
  import mk_pkg::*;
  import mk_frame_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic       [1:0] state_r,
    input logic             take1,
    input logic             take2,
    input logic             s2_valid_r,
    input mark_t            s2_mark_r,
    input logic             s2_qual_r,
    input logic [POS_W-1:0] s2_base_r,
    input logic [POS_W-1:0] start1_r
);

  localparam logic [1:0] HUNT = 2'd1;

  bit qualified = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      qualified <= 1'b0;
    end else begin
      // Count the first candidate of a gate by its mark
      if (state_r == HUNT && take1) mk_tb_top.cov.mark_event(1);
      else if (state_r == HUNT && take2) mk_tb_top.cov.mark_event(2);

      // Sort the first qualified beat of a gate by where the SM1 window opened
      if (s2_valid_r && s2_mark_r.start) begin
        qualified <= 1'b0;
      end else if (s2_valid_r && s2_qual_r && !qualified) begin
        qualified <= 1'b1;
        mk_tb_top.cov.qual_event(start1_r < s2_base_r ? 1 : 0);
      end
    end
  end

endmodule

bind mk_frame mk_tb_cover_frame cover_frame (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .state_r   (state_r),
    .take1     (take1),
    .take2     (take2),
    .s2_valid_r(s2_valid_r),
    .s2_mark_r (s2_mark_r),
    .s2_qual_r (s2_qual_r),
    .s2_base_r (s2_base_r),
    .start1_r  (start1_r)
);

bind mk_sched mk_tb_cover_sched #(
    .SLOTS         (SLOTS),
    .RECOVERY_SLOTS(RECOVERY_SLOTS),
    .ENGINES       (ENGINES)
) cover_sched (.*);

bind mk_recovery mk_tb_cover_recovery #(.RECOVERY_SLOTS(RECOVERY_SLOTS)) cover_recovery (.*);

bind mk_cond mk_tb_cover_cond cover_cond (.*);

`endif
