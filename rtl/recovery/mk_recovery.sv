// Recovery slots and re-decode commands

module mk_recovery
  import mk_pkg::*;
  import mk_recovery_pkg::*;
#(
    parameter  int RECOVERY_SLOTS = 2,
    parameter  int BUFFERS        = 10,
    parameter  int ENGINES        = 2,
    localparam int BUF_W          = $clog2(BUFFERS),
    localparam int SLOT_W         = (RECOVERY_SLOTS > 1) ? $clog2(RECOVERY_SLOTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register region
    input  logic                  i_reg_valid,
    input  logic                  i_reg_write,
    input  logic [REG_ADDR_W-1:0] i_reg_addr,
    input  logic [APB_DATA_W-1:0] i_reg_wdata,
    output logic                  o_reg_ready,
    output logic [APB_DATA_W-1:0] o_reg_rdata,
    output logic                  o_reg_error,

    // Code state
    input logic i_code_valid,

    // Buffers from and back to the scheduler
    input  logic                i_hand_valid,
    input  logic    [BUF_W-1:0] i_hand_buffer,
    input  logic    [TAG_W-1:0] i_hand_tag,
    input  status_e             i_hand_status,
    output logic                o_release,
    output logic    [BUF_W-1:0] o_release_buffer,

    // Parameter area port
    output logic                   o_area_rd_valid,
    output logic [      BUF_W-1:0] o_area_rd_buffer,
    output logic [AREA_WORD_W-1:0] o_area_rd_word,
    input  logic [     AREA_W-1:0] i_area_rd_data,
    output logic                   o_area_wr_valid,
    output logic [      BUF_W-1:0] o_area_wr_buffer,
    output logic [AREA_WORD_W-1:0] o_area_wr_word,
    output logic [     AREA_W-1:0] o_area_wr_data,

    // Jobs
    output logic                             o_rjob_request,
    output logic    [  BUF_W-1:0]            o_rjob_buffer,
    input  logic    [ENGINES-1:0]            i_rjob_done,
    input  logic    [ENGINES-1:0][BUF_W-1:0] i_rjob_buffer,
    input  status_e [ENGINES-1:0]            i_rjob_status,
    input  logic    [ENGINES-1:0][      7:0] i_rjob_iterations,
    input  logic    [ENGINES-1:0][      2:0] i_rjob_globals,

    // Result for the read stream
    output logic                     o_result_valid,
    output logic         [BUF_W-1:0] o_result_buffer,
    output status_beat_t             o_result_beat,
    output logic                     o_result_has_data,
    input  logic                     i_result_taken,

    output rslot_e [RECOVERY_SLOTS-1:0] o_slot_state
);

  // Slots
  rslot_e [RECOVERY_SLOTS-1:0] state_r, state_nxt;
  logic [RECOVERY_SLOTS-1:0][BUF_W-1:0] buffer_r;
  logic [RECOVERY_SLOTS-1:0][TAG_W-1:0] tag_r;
  status_e [RECOVERY_SLOTS-1:0] first_r;
  status_e [RECOVERY_SLOTS-1:0] last_r;
  logic [RECOVERY_SLOTS-1:0][7:0] last_iterations_r;
  logic [RECOVERY_SLOTS-1:0][2:0] last_globals_r;
  logic [RECOVERY_SLOTS-1:0] has_result_r;
  rerror_e [RECOVERY_SLOTS-1:0] error_r;
  rmask_t [RECOVERY_SLOTS-1:0] mask_r;
  rsettings_t [RECOVERY_SLOTS-1:0] settings_r;
  logic [RECOVERY_SLOTS-1:0][TAPS-1:0][TAP_W-1:0] taps_r;

  // Area sequence
  seq_e seq_r, seq_nxt, step;
  logic [SLOT_W-1:0] seq_slot_r, seq_slot;
  rmask_t seq_mask_r, seq_mask;
  logic setup_valid;
  logic [SLOT_W-1:0] setup_slot;
  logic [AREA_W-1:0] merged;
  logic [TAPS*TAP_W-1:0] taps_flat;

  // Register access of this cycle
  logic [3:0] acc_slot_field;
  logic [SLOT_W-1:0] acc_slot;
  logic [7:0] acc_offset;
  logic acc_tap;
  logic [4:0] acc_tap_index;
  logic acc_readable;
  logic acc_writable;
  logic acc_error;
  logic acc_write;
  logic [APB_DATA_W-1:0] acc_rdata;
  logic command;
  logic [1:0] command_op;
  rerror_e command_code;

  // Handover, results and registered outputs
  logic hand_room;
  logic [SLOT_W-1:0] hand_slot;
  logic result_valid, lowest_valid, offer_held_r;
  logic [SLOT_W-1:0] result_slot, lowest_slot, offer_slot_r;
  logic reg_ready_r, reg_error_r;
  logic [APB_DATA_W-1:0] reg_rdata_r;
  logic release_r;
  logic [BUF_W-1:0] release_buffer_r;
  logic area_rd_valid_r, area_wr_valid_r;
  logic [BUF_W-1:0] area_buffer_r;
  logic [AREA_WORD_W-1:0] area_word_r;
  logic [AREA_W-1:0] area_data_r;
  logic rjob_request_r;
  logic [BUF_W-1:0] rjob_buffer_r;

  // Decode the access
  always_comb begin
    acc_slot_field = i_reg_addr[11:8];
    acc_slot = SLOT_W'(acc_slot_field);
    acc_offset = i_reg_addr[7:0];
    acc_tap = acc_offset >= OFF_TAP && acc_offset < OFF_TAP + 8'(4 * TAPS) && acc_offset[1:0] == '0;
    acc_tap_index = 5'((acc_offset - OFF_TAP) >> 2);
    acc_readable = acc_tap || acc_offset inside {OFF_STATUS, OFF_FIRST, OFF_ERROR, OFF_LIMITS,
        OFF_ERASE, OFF_WINDOW, OFF_TARGET};
    acc_writable = acc_tap || acc_offset inside {OFF_CMD, OFF_LIMITS, OFF_ERASE, OFF_WINDOW,
        OFF_TARGET};
    acc_error = 32'(acc_slot_field) >= RECOVERY_SLOTS || (i_reg_write ? !acc_writable
        : !acc_readable);
    acc_write = i_reg_valid && i_reg_write && !acc_error;
  end

  // Read the addressed register
  always_comb begin
    rsettings_t set;
    logic held;
    set = settings_r[acc_slot];
    held = state_r[acc_slot] != RS_EMPTY;
    acc_rdata = '0;
    case (acc_offset)
      OFF_STATUS: acc_rdata = {held ? tag_r[acc_slot] : 16'd0, 13'd0, state_r[acc_slot]};
      OFF_FIRST:
      if (held)
        acc_rdata = {
          12'd0,
          has_result_r[acc_slot],
          last_globals_r[acc_slot],
          last_iterations_r[acc_slot],
          last_r[acc_slot],
          first_r[acc_slot]
        };
      OFF_ERROR: acc_rdata = {29'd0, error_r[acc_slot]};
      OFF_LIMITS: acc_rdata = {21'd0, set.global_limit, set.iter_limit};
      OFF_ERASE: acc_rdata = {30'd0, set.erase_mode};
      OFF_WINDOW: acc_rdata = {set.erase_length, set.erase_start};
      OFF_TARGET: acc_rdata = {16'd0, set.g2, set.g1};
      default: acc_rdata = {20'd0, taps_r[acc_slot][acc_tap_index]};
    endcase
  end

  // Decide a command in the cycle of its write
  always_comb begin
    command = acc_write && acc_offset == OFF_CMD;
    command_op = i_reg_wdata[1:0];
    if (state_r[acc_slot] == RS_EMPTY) command_code = RE_EMPTY;
    else if (state_r[acc_slot] != RS_HELD) command_code = RE_BUSY;
    else if (command_op == OP_REDECODE && !i_code_valid) command_code = RE_CODE;
    else if (command_op != OP_REDECODE && command_op != OP_RELEASE) command_code = RE_OP;
    else command_code = RE_NONE;
  end

  // Find the lowest empty slot, the lowest slot in setup and the lowest result
  always_comb begin
    hand_room = 1'b0;
    hand_slot = '0;
    setup_valid = 1'b0;
    setup_slot = '0;
    lowest_valid = 1'b0;
    lowest_slot = '0;
    for (int s = RECOVERY_SLOTS - 1; s >= 0; s--) begin
      if (state_r[s] == RS_EMPTY) begin
        hand_room = 1'b1;
        hand_slot = SLOT_W'(s);
      end
      if (state_r[s] == RS_SETUP) begin
        setup_valid = 1'b1;
        setup_slot  = SLOT_W'(s);
      end
      if (state_r[s] == RS_RESULT) begin
        lowest_valid = 1'b1;
        lowest_slot  = SLOT_W'(s);
      end
    end
  end

  // Take the next sequence step, starting a waiting slot when idle
  always_comb begin
    if (seq_r == SQ_IDLE) begin
      seq_slot = setup_slot;
      seq_mask = mask_r[setup_slot];
      if (!setup_valid) step = SQ_IDLE;
      else if (seq_mask.limits || seq_mask.erase || seq_mask.target) step = SQ_READ;
      else if (seq_mask.fir) step = SQ_FIR1;
      else step = SQ_REQUEST;
    end else begin
      seq_slot = seq_slot_r;
      seq_mask = seq_mask_r;
      step = seq_r;
    end

    case (step)
      SQ_READ:  seq_nxt = SQ_WAIT1;
      SQ_WAIT1: seq_nxt = SQ_WAIT2;
      SQ_WAIT2: seq_nxt = SQ_MERGE;
      SQ_MERGE: seq_nxt = seq_mask.fir ? SQ_FIR1 : SQ_REQUEST;
      SQ_FIR1:  seq_nxt = SQ_FIR2;
      SQ_FIR2:  seq_nxt = SQ_REQUEST;
      default:  seq_nxt = SQ_IDLE;
    endcase
  end

  // Merge the selected settings into area word 0
  always_comb begin
    rsettings_t set;
    set = settings_r[seq_slot];
    merged = i_area_rd_data;
    if (seq_mask.limits) begin
      merged[23:16] = set.iter_limit;
      merged[26:24] = set.global_limit;
    end
    if (seq_mask.erase) begin
      merged[49:48] = set.erase_mode;
      merged[79:64] = set.erase_start;
      merged[95:80] = set.erase_length;
    end
    if (seq_mask.target) begin
      merged[103:96]  = set.g1;
      merged[111:104] = set.g2;
    end
    taps_flat = taps_r[seq_slot];
  end

  // Slot next state
  always_comb begin
    state_nxt = state_r;
    for (int s = 0; s < RECOVERY_SLOTS; s++) begin
      // Take a handed-over buffer
      if (i_hand_valid && hand_room && hand_slot == SLOT_W'(s)) state_nxt[s] = RS_HELD;

      // Accept a command
      if (command && acc_slot == SLOT_W'(s) && command_code == RE_NONE)
        state_nxt[s] = command_op == OP_REDECODE ? RS_SETUP : RS_EMPTY;

      // Request the job after the area is written
      if (step == SQ_REQUEST && seq_slot == SLOT_W'(s)) state_nxt[s] = RS_JOB;

      // Take the job's result
      for (int e = 0; e < ENGINES; e++) begin
        if (i_rjob_done[e] && state_r[s] == RS_JOB && i_rjob_buffer[e] == buffer_r[s])
          state_nxt[s] = RS_RESULT;
      end

      // Hand the result to the read stream
      if (i_result_taken && result_valid && result_slot == SLOT_W'(s)) state_nxt[s] = RS_HELD;
    end
  end

  // Slot state, settings and outcome registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {RECOVERY_SLOTS{RS_EMPTY}};
      has_result_r <= '0;
      error_r <= {RECOVERY_SLOTS{RE_NONE}};
      settings_r <= '0;
      taps_r <= '0;
      seq_r <= SQ_IDLE;
    end else begin
      state_r <= state_nxt;
      seq_r   <= seq_nxt;
      for (int s = 0; s < RECOVERY_SLOTS; s++) begin
        if (i_hand_valid && hand_room && hand_slot == SLOT_W'(s)) has_result_r[s] <= 1'b0;
        for (int e = 0; e < ENGINES; e++) begin
          if (i_rjob_done[e] && state_r[s] == RS_JOB && i_rjob_buffer[e] == buffer_r[s])
            has_result_r[s] <= 1'b1;
        end
        if (command && acc_slot == SLOT_W'(s)) error_r[s] <= command_code;
      end

      // Write the settings registers
      if (acc_write) begin
        case (acc_offset)
          OFF_LIMITS: begin
            settings_r[acc_slot].iter_limit   <= i_reg_wdata[7:0];
            settings_r[acc_slot].global_limit <= i_reg_wdata[10:8];
          end
          OFF_ERASE: settings_r[acc_slot].erase_mode <= i_reg_wdata[1:0];
          OFF_WINDOW: begin
            settings_r[acc_slot].erase_start  <= i_reg_wdata[15:0];
            settings_r[acc_slot].erase_length <= i_reg_wdata[31:16];
          end
          OFF_TARGET: begin
            settings_r[acc_slot].g1 <= i_reg_wdata[7:0];
            settings_r[acc_slot].g2 <= i_reg_wdata[15:8];
          end
          OFF_CMD:   ;
          default:   taps_r[acc_slot][acc_tap_index] <= i_reg_wdata[TAP_W-1:0];
        endcase
      end
    end
  end

  // Slot fields, meaningful only while the slot holds a buffer
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < RECOVERY_SLOTS; s++) begin
      if (i_hand_valid && hand_room && hand_slot == SLOT_W'(s)) begin
        buffer_r[s] <= i_hand_buffer;
        tag_r[s] <= i_hand_tag;
        first_r[s] <= i_hand_status;
        last_r[s] <= ST_OK;
        last_iterations_r[s] <= '0;
        last_globals_r[s] <= '0;
      end
      if (command && acc_slot == SLOT_W'(s) && command_code == RE_NONE) begin
        mask_r[s] <= '{
            limits: i_reg_wdata[11],
            erase: i_reg_wdata[10],
            target: i_reg_wdata[9],
            fir: i_reg_wdata[8]
        };
      end
      for (int e = 0; e < ENGINES; e++) begin
        if (i_rjob_done[e] && state_r[s] == RS_JOB && i_rjob_buffer[e] == buffer_r[s]) begin
          last_r[s] <= i_rjob_status[e];
          last_iterations_r[s] <= i_rjob_iterations[e];
          last_globals_r[s] <= i_rjob_globals[e];
        end
      end
    end
    if (seq_r == SQ_IDLE) begin
      seq_slot_r <= seq_slot;
      seq_mask_r <= seq_mask;
    end
  end

  // Register response, release, area port and job request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_ready_r <= 1'b0;
      reg_error_r <= 1'b0;
      release_r <= 1'b0;
      area_rd_valid_r <= 1'b0;
      area_wr_valid_r <= 1'b0;
      rjob_request_r <= 1'b0;
    end else begin
      reg_ready_r <= i_reg_valid;
      reg_error_r <= i_reg_valid && acc_error;
      release_r <= command && command_code == RE_NONE && command_op == OP_RELEASE;
      area_rd_valid_r <= step == SQ_READ;
      area_wr_valid_r <= step inside {SQ_MERGE, SQ_FIR1, SQ_FIR2};
      rjob_request_r <= step == SQ_REQUEST;
    end
  end

  always_ff @(posedge i_clk) begin
    reg_rdata_r <= (i_reg_valid && !i_reg_write && !acc_error) ? acc_rdata : '0;
    release_buffer_r <= buffer_r[acc_slot];
    area_buffer_r <= buffer_r[seq_slot];
    rjob_buffer_r <= buffer_r[seq_slot];
    case (step)
      SQ_MERGE: begin
        area_word_r <= AREA_WORD_W'(0);
        area_data_r <= merged;
      end
      SQ_FIR1: begin
        area_word_r <= AREA_WORD_W'(1);
        area_data_r <= taps_flat[AREA_W-1:0];
      end
      SQ_FIR2: begin
        area_word_r <= AREA_WORD_W'(2);
        area_data_r <= AREA_W'(taps_flat[TAPS*TAP_W-1:AREA_W]);
      end
      default: begin
        area_word_r <= AREA_WORD_W'(0);
        area_data_r <= merged;
      end
    endcase
  end

  assign o_reg_ready = reg_ready_r;
  assign o_reg_rdata = reg_rdata_r;
  assign o_reg_error = reg_error_r;
  assign o_release = release_r;
  assign o_release_buffer = release_buffer_r;
  assign o_area_rd_valid = area_rd_valid_r;
  assign o_area_rd_buffer = area_buffer_r;
  assign o_area_rd_word = area_word_r;
  assign o_area_wr_valid = area_wr_valid_r;
  assign o_area_wr_buffer = area_buffer_r;
  assign o_area_wr_word = area_word_r;
  assign o_area_wr_data = area_data_r;
  assign o_rjob_request = rjob_request_r;
  assign o_rjob_buffer = rjob_buffer_r;
  assign o_slot_state = state_r;

  // Keep offering a result until it is taken. The read stream starts a result without naming its
  // slot, so a lower slot that finishes meanwhile must not take over the offer.
  assign result_valid = offer_held_r || lowest_valid;
  assign result_slot = offer_held_r ? offer_slot_r : lowest_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_held_r <= 1'b0;
      offer_slot_r <= '0;
    end else begin
      offer_held_r <= result_valid && !i_result_taken;
      offer_slot_r <= result_slot;
    end
  end

  // Drive the offered result
  always_comb begin
    o_result_valid = result_valid;
    o_result_buffer = buffer_r[result_slot];
    o_result_has_data = last_r[result_slot] == ST_OK;
    o_result_beat = '0;
    o_result_beat.tag = tag_r[result_slot];
    o_result_beat.status = last_r[result_slot];
    o_result_beat.recovery = 1'b1;
    o_result_beat.global_iterations = last_globals_r[result_slot];
    o_result_beat.iterations = last_iterations_r[result_slot];
  end

`ifndef SYNTHESIS
  logic done_matches;

  always_comb begin
    logic found;
    done_matches = 1'b1;
    for (int e = 0; e < ENGINES; e++) begin
      found = 1'b0;
      for (int s = 0; s < RECOVERY_SLOTS; s++)
      found = found || (state_r[s] == RS_JOB && buffer_r[s] == i_rjob_buffer[e]);
      done_matches = done_matches && (!i_rjob_done[e] || found);
    end
  end

  // The scheduler hands over only while a slot is empty
  recovery_hand_room :
  assert property (@(posedge i_clk) !i_rst_n || !i_hand_valid || hand_room);

  // A job result belongs to a slot that waits for one
  recovery_done_matches :
  assert property (@(posedge i_clk) !i_rst_n || done_matches);

  // A result is taken only while one is offered, and the offer stays on its slot until then
  recovery_taken_offered :
  assert property (@(posedge i_clk) !i_rst_n || !i_result_taken || result_valid);

  recovery_offer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_valid && !i_result_taken |=> result_valid && $stable(
      result_slot
  ));

  // The taken pulse returns the offered slot to HELD
  for (genvar s = 0; s < RECOVERY_SLOTS; s++) begin : g_taken
    recovery_taken_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_result_taken && result_slot == SLOT_W'(s) |=> state_r[s] == RS_HELD);
  end

  // A held offer names a slot with a result
  recovery_offer_held :
  assert property (@(posedge i_clk) !i_rst_n || !offer_held_r || state_r[offer_slot_r] == RS_RESULT);

  // The area port and job request serve a slot in setup
  recovery_sequence_setup :
  assert property (@(posedge i_clk) !i_rst_n || step == SQ_IDLE || state_r[seq_slot] == RS_SETUP);
`endif

endmodule
