// Equalizer with tentative decisions

module mk_eq
  import mk_pkg::*;
  import mk_eq_pkg::*;
#(
    parameter int READERS = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Baud samples from timing recovery
    input logic                                         i_valid,
    input logic  [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] i_x,
    input logic  [  LANES-1:0]                          i_erase,
    input mark_t                                        i_mark,

    input zrow_t i_zrow,
    input logic  i_zrow_work,
    input logic  i_adapt,

    // Equalized beat with its tentative bits and its input samples
    output logic                                         o_valid,
    output logic  [  LANES-1:0][ EQ_W-1:0]               o_y,
    output logic  [  LANES-1:0]                          o_bits,
    output logic  [  LANES-1:0]                          o_erase,
    output logic  [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] o_x,
    output mark_t                                        o_mark,

    // Error energy of each gate
    output logic                o_energy_valid,
    output logic [        15:0] o_energy,
    output logic [   TAG_W-1:0] o_energy_tag,
    output logic [RECORD_W-1:0] o_energy_record,

    // Adapted rows for the working copy
    output logic                  o_wb_valid,
    input  logic                  i_wb_ready,
    output logic [     SET_W-1:0] o_wb_set,
    output logic [ZROW_IDX_W-1:0] o_wb_row,
    output logic [    ZROW_W-1:0] o_wb_data,

    // Final values of each gate, or its values at an earlier request
    input  logic                                     i_cap_req,
    input  logic [RECORD_W-1:0]                      i_cap_req_record,
    output logic                                     o_cap_valid,
    output logic [RECORD_W-1:0]                      o_cap_record,
    output logic [   SET_W-1:0]                      o_cap_set,
    output logic [ READERS-1:0][TAPS-1:0][TAP_W-1:0] o_cap_taps,
    output logic [TARGET_W-1:0]                      o_cap_g1,
    output logic [TARGET_W-1:0]                      o_cap_g2
);

  localparam int WINDOW = 3 * LANES;
  localparam int HISTORY = 9;
  localparam int TARGET_DELAY = 3;
  localparam int WB_ROWS = ZROW_TARGET - ZROW_FIR + 1;
  localparam int FIR_DELAY = 3;
  localparam int TAIL = FIR_DELAY + 2;
  localparam int ROWS = ZROW_EQ_CTRL - ZROW_FIR + 1;
  localparam int SQ_W = 2 * ERR_W;
  localparam int SQ_SUM_W = SQ_W + 3;
  localparam int BEAT_COUNT_W = $clog2(ENERGY_BEATS) + 1;

  // Nine input beats per reader, beat 8 newest, the FIR window in beats 6 to 8
  logic [READERS-1:0][HISTORY-1:0][LANES-1:0][SAMPLE_W-1:0] win;
  logic [READERS-1:0][HISTORY-2:0][LANES-1:0][SAMPLE_W-1:0] old_r;
  logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] newest_r;
  mark_t mid_mark_r;
  logic [LANES-1:0] mid_erase_r;
  logic [LANES-1:0] new_erase_r;
  mark_t new_mark_r;
  logic fir_valid_r;
  logic primed_r;
  logic first_r;

  // Zone rows of the next gate and the values in use
  logic [ROWS-1:0][ZROW_W-1:0] next_rows_r;
  logic [WB_ROWS-1:0] next_work_r;
  logic [SET_W-1:0] next_set_r;
  logic [READERS-1:0][TAPS-1:0][TAP_W-1:0] next_taps;
  logic [READERS-1:0][TAPS-1:0][TAP_W-1:0] taps;
  logic [READERS-1:0][WINDOW-1:0][SAMPLE_W-1:0] fir_x;
  logic [READERS-1:0][WINDOW-1:0][SAMPLE_W-1:0] lms_x;
  logic row_hit;
  logic [ZROW_IDX_W-1:0] row_offset;

  // Live values, write-back and capture
  logic load;
  logic close;
  logic keep_taps;
  logic keep_target;
  logic live_valid_r;
  logic [SET_W-1:0] live_set_r;
  logic [RECORD_W-1:0] live_record_r;
  logic [WB_ROWS-1:0][ZROW_W-1:0] live_rows_r;
  logic live_adapt_r;
  logic superseded_r;
  logic wb_due;
  logic wb_held_r;
  logic cap_pending_r;
  logic cap_take;
  logic supersede;
  logic wb_push;
  logic [WB_ROWS-1:0][ZROW_W-1:0] wb_rows;
  logic [TARGET_W-1:0] lms_g1;
  logic [TARGET_W-1:0] lms_g2;
  logic [TARGET_DELAY-1:0][2*TARGET_W-1:0] target_delay_r;
  logic [WB_ROWS-1:0][ZROW_W-1:0] final_rows;
  logic cap_valid_r;
  logic [RECORD_W-1:0] cap_record_r;
  logic [SET_W-1:0] cap_set_r;
  logic [READERS-1:0][TAPS-1:0][TAP_W-1:0] cap_taps_r;
  logic [TARGET_W-1:0] cap_g1_r;
  logic [TARGET_W-1:0] cap_g2_r;
  logic fir_out_valid;
  logic [LANES-1:0][EQ_W-1:0] fir_y;

  // Beat metadata along the FIR and slicer stages
  mark_t mark_pipe_r[TAIL];
  logic [LANES-1:0] erase_pipe_r[TAIL];
  logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] x_pipe_r[TAIL];

  // Slicer state
  logic [LANES-1:0][ERR_W-1:0] err;
  logic [LANES+1:0] symbols;
  logic signed [TARGET_W-1:0] g1_r;
  logic signed [TARGET_W-1:0] g2_r;
  logic signed [TARGET_W-1:0] g1_use;
  logic signed [TARGET_W-1:0] g2_use;
  logic cand_valid_r;
  logic [3:0] cand_r[LANES];
  logic signed [EQ_W-1:0] cand_y_r[LANES];
  logic [1:0] last_r;
  logic [LANES-1:0] bits;

  // Output registers
  logic out_valid_r;
  logic signed [EQ_W-1:0] out_y_r[LANES];
  logic [LANES-1:0] out_bits_r;
  logic [1:0] out_prev_r;
  logic signed [TARGET_W-1:0] out_g1_r;
  logic signed [TARGET_W-1:0] out_g2_r;

  // Energy
  logic sq_valid_r;
  logic [SQ_SUM_W-1:0] sq_sum_r;
  mark_t sq_mark_r;
  logic [ENERGY_ACC_W-1:0] acc_r;
  logic [BEAT_COUNT_W-1:0] count_r;
  logic active_r;
  logic ending_r;
  logic [TAG_W-1:0] tag_r;
  logic [RECORD_W-1:0] record_r;
  logic [RECORD_W-1:0] energy_record_r;
  logic energy_valid_r;
  logic [15:0] energy_r;
  logic [TAG_W-1:0] energy_tag_r;

  // Shift the window on every input beat
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int r = 0; r < READERS; r++) begin
        old_r[r] <= win[r][HISTORY-1:1];
      end
      mid_erase_r <= new_erase_r;
      new_erase_r <= i_erase;
    end
  end

  // Clear the newest beat at reset, because it becomes the sample before the first input beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      newest_r <= '0;
    end else if (i_valid) begin
      newest_r <= i_x;
    end
  end

  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      win[r] = {newest_r[r], old_r[r]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mid_mark_r <= '0;
      new_mark_r <= '0;
      fir_valid_r <= 1'b0;
      primed_r <= 1'b0;
      first_r <= 1'b0;
    end else begin
      // Skip the first beat after reset, whose window has no middle beat yet
      fir_valid_r <= i_valid && primed_r;
      primed_r <= primed_r || i_valid;
      first_r <= i_valid && !primed_r;
      if (i_valid) begin
        mid_mark_r <= new_mark_r;
        new_mark_r <= i_mark;
      end
    end
  end

  // Capture the next gate's rows with the copy each came from
  assign row_offset = i_zrow.index - ZROW_IDX_W'(ZROW_FIR);
  assign row_hit = i_zrow.valid && (int'(i_zrow.index) >= ZROW_FIR)
      && (int'(i_zrow.index) <= ZROW_EQ_CTRL);

  always_ff @(posedge i_clk) begin
    if (row_hit) begin
      next_rows_r[row_offset] <= i_zrow.data;
      if (int'(row_offset) < WB_ROWS) begin
        next_work_r[row_offset[$clog2(WB_ROWS)-1:0]] <= i_zrow_work;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_set_r <= '0;
    end else if (row_hit) begin
      next_set_r <= i_zrow.set;
    end
  end

  // Unpack the taps, reader r tap j at bit 12 (16 r + j) of rows 4 to 6
  always_comb begin
    logic [ZROW_FIR_ROWS*ZROW_W-1:0] packed_taps;
    packed_taps = {next_rows_r[2], next_rows_r[1], next_rows_r[0]};
    for (int r = 0; r < READERS; r++) begin
      for (int j = 0; j < TAPS; j++) begin
        next_taps[r][j] = packed_taps[TAP_W*(TAPS*r+j)+:TAP_W];
      end
    end
  end

  // Load in the cycle after the start beat is presented, an FIR event except after reset
  assign load = (fir_valid_r || first_r) && new_mark_r.start;

  // Keep live values for a gate on the same set sent from the working copy
  assign keep_taps = live_valid_r && (live_set_r == next_set_r) && (&next_work_r[ZROW_FIR_ROWS-1:0]);
  assign keep_target = live_valid_r && (live_set_r == next_set_r) && next_work_r[WB_ROWS-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_valid_r <= 1'b0;
      live_set_r <= '0;
      live_record_r <= '0;
      live_adapt_r <= 1'b0;
    end else if (load) begin
      live_valid_r <= 1'b1;
      live_set_r <= next_set_r;
      live_record_r <= new_mark_r.record;
      live_adapt_r <= i_adapt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      for (int k = 0; k < WB_ROWS; k++) begin
        if (!((k < ZROW_FIR_ROWS) ? keep_taps : keep_target)) begin
          live_rows_r[k] <= next_rows_r[k];
        end
      end
    end
  end

  mk_eq_lms #(
      .READERS(READERS)
  ) u_lms (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_event      (fir_valid_r),
      .i_first      (first_r),
      .i_x_old      (lms_x),
      .i_err_valid  (out_valid_r),
      .i_err        (err),
      .i_symbols    (symbols),
      .i_next_start (new_mark_r.start),
      .i_next_stop  (new_mark_r.stop),
      .i_taps       (next_taps),
      .i_g1         (next_rows_r[ZROW_TARGET-ZROW_FIR][7:0]),
      .i_g2         (next_rows_r[ZROW_TARGET-ZROW_FIR][15:8]),
      .i_keep_taps  (keep_taps),
      .i_keep_target(keep_target),
      .i_ctrl       (eq_ctrl_t'(next_rows_r[ROWS-1][$bits(eq_ctrl_t)-1:0])),
      .i_enable     (i_adapt),
      .o_taps       (taps),
      .o_g1         (lms_g1),
      .o_g2         (lms_g2),
      .o_close      (close)
  );

  // Delay the target by the FIR latency, so the slicer of a beat sees its own values
  always_ff @(posedge i_clk) begin
    target_delay_r[0] <= {lms_g2, lms_g1};
    for (int k = 1; k < TARGET_DELAY; k++) begin
      target_delay_r[k] <= target_delay_r[k-1];
    end
  end

  // Present the window oldest first
  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      for (int b = 0; b < 3; b++) begin
        for (int l = 0; l < LANES; l++) begin
          fir_x[r][LANES*b+l] = win[r][HISTORY-3+b][l];
          lms_x[r][LANES*b+l] = win[r][b][l];
        end
      end
    end
  end

  mk_fir #(
      .READERS(READERS),
      .TAPS   (TAPS),
      .TAP_W  (TAP_W)
  ) u_fir (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fir_valid_r),
      .i_x    (fir_x),
      .i_taps (taps),
      .o_valid(fir_out_valid),
      .o_y    (fir_y)
  );

  // Carry the middle beat's metadata alongside
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < TAIL; k++) begin
        mark_pipe_r[k] <= '0;
      end
    end else begin
      mark_pipe_r[0] <= fir_valid_r ? mid_mark_r : '0;
      for (int k = 1; k < TAIL; k++) begin
        mark_pipe_r[k] <= mark_pipe_r[k-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    erase_pipe_r[0] <= mid_erase_r;
    for (int r = 0; r < READERS; r++) begin
      x_pipe_r[0][r] <= win[r][HISTORY-2];
    end
    for (int k = 1; k < TAIL; k++) begin
      erase_pipe_r[k] <= erase_pipe_r[k-1];
      x_pipe_r[k] <= x_pipe_r[k-1];
    end
  end

  // Take the target in use for the beat at the slicer
  assign g1_use = $signed(target_delay_r[TARGET_DELAY-1][TARGET_W-1:0]);
  assign g2_use = $signed(target_delay_r[TARGET_DELAY-1][2*TARGET_W-1:TARGET_W]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g1_r <= '0;
      g2_r <= '0;
    end else begin
      g1_r <= g1_use;
      g2_r <= g2_use;
    end
  end

  // Precompute each lane's decision for the four histories
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else begin
      cand_valid_r <= fir_out_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int h = 0; h < 4; h++) begin
        logic signed [ERR_W-1:0] level;
        level = (h[0] ? ERR_W'(g1_use) : -ERR_W'(g1_use)) + (h[1] ? ERR_W'(g2_use) : -ERR_W'(g2_use));
        cand_r[l][h] <= (ERR_W'($signed(fir_y[l])) <<< 2) >= level;
      end
      cand_y_r[l] <= $signed(fir_y[l]);
    end
  end

  // Resolve the eight decisions in order, history index {a(k-2), a(k-1)}
  always_comb begin
    logic [1:0] history;
    history = last_r;
    for (int l = 0; l < LANES; l++) begin
      bits[l] = cand_r[l][history];
      history = {history[0], bits[l]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= '0;
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= cand_valid_r;
      if (cand_valid_r) begin
        last_r <= {bits[LANES-2], bits[LANES-1]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    out_bits_r <= bits;
    out_prev_r <= last_r;
    out_g1_r   <= g1_r;
    out_g2_r   <= g2_r;
    for (int l = 0; l < LANES; l++) begin
      out_y_r[l] <= cand_y_r[l];
    end
  end

  // Form the slicer errors of the output beat
  assign symbols = {out_bits_r, out_prev_r[0], out_prev_r[1]};

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      err[l] = (ERR_W'(out_y_r[l]) <<< 2) - (symbols[l+2] ? ERR_W'(64) : -ERR_W'(64))
          - (symbols[l+1] ? ERR_W'(out_g1_r) : -ERR_W'(out_g1_r))
          - (symbols[l] ? ERR_W'(out_g2_r) : -ERR_W'(out_g2_r));
    end
  end

  // Square the slicer errors of the output beat
  always_ff @(posedge i_clk) begin
    logic [SQ_SUM_W-1:0] sum;
    sum = '0;
    for (int l = 0; l < LANES; l++) begin
      sum = sum + SQ_SUM_W'(SQ_W'($signed(err[l])) * SQ_W'($signed(err[l])));
    end
    sq_sum_r <= sum;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_valid_r <= 1'b0;
      sq_mark_r  <= '0;
    end else begin
      sq_valid_r <= out_valid_r;
      sq_mark_r  <= out_valid_r ? mark_pipe_r[TAIL-1] : '0;
    end
  end

  // Accumulate from the gate's first beat for a fixed number of beats
  // A start beat that also carries a stop is the whole window, reported in the next cycle
  // because the start may be reporting the previous window in this one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      ending_r <= 1'b0;
      acc_r <= '0;
      count_r <= '0;
      tag_r <= '0;
      record_r <= '0;
      energy_record_r <= '0;
      energy_valid_r <= 1'b0;
      energy_r <= '0;
      energy_tag_r <= '0;
    end else begin
      energy_valid_r <= 1'b0;
      if (sq_valid_r && sq_mark_r.start) begin
        if (active_r) begin
          energy_valid_r <= 1'b1;
          energy_r <= (|acc_r[ENERGY_ACC_W-1:ENERGY_SHIFT+16]) ? 16'hffff : acc_r[ENERGY_SHIFT+:16];
          energy_tag_r <= tag_r;
          energy_record_r <= record_r;
        end
        active_r <= 1'b1;
        ending_r <= sq_mark_r.stop;
        acc_r <= ENERGY_ACC_W'(sq_sum_r);
        count_r <= BEAT_COUNT_W'(1);
        tag_r <= sq_mark_r.tag;
        record_r <= sq_mark_r.record;
      end else if (active_r && (sq_valid_r || ending_r)) begin
        if (ending_r || sq_mark_r.stop || count_r == BEAT_COUNT_W'(ENERGY_BEATS)) begin
          active_r <= 1'b0;
          ending_r <= 1'b0;
          energy_valid_r <= 1'b1;
          energy_r <= (|acc_r[ENERGY_ACC_W-1:ENERGY_SHIFT+16]) ? 16'hffff : acc_r[ENERGY_SHIFT+:16];
          energy_tag_r <= tag_r;
          energy_record_r <= record_r;
        end else begin
          acc_r   <= acc_r + ENERGY_ACC_W'(sq_sum_r);
          count_r <= count_r + 1'b1;
        end
      end
    end
  end

  // Drive the outputs
  assign o_valid = out_valid_r;
  assign o_bits = out_bits_r;
  assign o_erase = erase_pipe_r[TAIL-1];
  assign o_x = x_pipe_r[TAIL-1];
  assign o_mark = out_valid_r ? mark_pipe_r[TAIL-1] : '0;
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      o_y[l] = out_y_r[l];
    end
  end
  assign o_energy_valid = energy_valid_r;
  assign o_energy = energy_r;
  assign o_energy_tag = energy_tag_r;
  assign o_energy_record = energy_record_r;

  // Pack the final values into the rows as the gate loaded them
  always_comb begin
    logic [ZROW_FIR_ROWS*ZROW_W-1:0] packed_taps;
    packed_taps = {live_rows_r[2], live_rows_r[1], live_rows_r[0]};
    for (int r = 0; r < READERS; r++) begin
      for (int j = 0; j < TAPS; j++) begin
        packed_taps[TAP_W*(TAPS*r+j)+:TAP_W] = taps[r][j];
      end
    end
    for (int k = 0; k < ZROW_FIR_ROWS; k++) begin
      final_rows[k] = packed_taps[k*ZROW_W+:ZROW_W];
    end
    final_rows[WB_ROWS-1] = {live_rows_r[WB_ROWS-1][ZROW_W-1:2*TARGET_W], lms_g2, lms_g1};
  end

  // A later broadcast of the same set supersedes the gate's values
  assign supersede = live_valid_r && i_zrow.valid && (i_zrow.index == ZROW_IDX_W'(ZROW_FIR))
      && (i_zrow.set == live_set_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      superseded_r <= 1'b0;
    end else if (load) begin
      superseded_r <= 1'b0;
    end else if (supersede) begin
      superseded_r <= 1'b1;
    end
  end

  // Queue the rows at the close and send them in order
  // A short gate can close while the previous gate's rows are still queued. Its rows are then
  // held back until the queue is empty, which is safe because the values stay put until the
  // next load.
  assign wb_due  = (close && live_adapt_r && !superseded_r) || wb_held_r;
  assign wb_push = wb_due && !o_wb_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_held_r <= 1'b0;
    end else if (supersede) begin
      wb_held_r <= 1'b0;
    end else begin
      wb_held_r <= wb_due && o_wb_valid;
    end
  end

  mk_wb_queue #(
      .ROWS     (WB_ROWS),
      .FIRST_ROW(ZROW_FIR)
  ) u_wb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (wb_push),
      .i_rows       (final_rows),
      .i_update     (1'b0),
      .i_update_rows(final_rows),
      .i_push       (wb_push),
      .i_set        (live_set_r),
      .i_clear      (supersede),
      .i_hold       (1'b0),
      .o_wb_valid   (o_wb_valid),
      .i_wb_ready   (i_wb_ready),
      .o_wb_set     (o_wb_set),
      .o_wb_row     (o_wb_row),
      .o_wb_data    (o_wb_data),
      .o_rows       (wb_rows)
  );

  // Capture each gate once, at its close or at an earlier request naming its record
  assign cap_take = cap_pending_r && (close || (i_cap_req && i_cap_req_record == live_record_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_pending_r <= 1'b0;
      cap_valid_r   <= 1'b0;
    end else begin
      if (load) begin
        cap_pending_r <= 1'b1;
      end else if (cap_take) begin
        cap_pending_r <= 1'b0;
      end
      cap_valid_r <= cap_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cap_take) begin
      cap_record_r <= live_record_r;
      cap_set_r <= live_set_r;
      cap_taps_r <= taps;
      cap_g1_r <= lms_g1;
      cap_g2_r <= lms_g2;
    end
  end

  assign o_cap_valid = cap_valid_r;
  assign o_cap_record = cap_record_r;
  assign o_cap_set = cap_set_r;
  assign o_cap_taps = cap_taps_r;
  assign o_cap_g1 = cap_g1_r;
  assign o_cap_g2 = cap_g2_r;

  // Markers carry their set, which the equalizer does not need
  logic unused_mark;
  assign unused_mark = ^{sq_mark_r.set, sq_mark_r.prior_stop, next_rows_r[ROWS-1][ZROW_W-1:$bits(
      eq_ctrl_t
  )]};

  // The equalizer reads its queued rows only through the write-back port
  logic unused_rows;
  assign unused_rows = ^wb_rows;

`ifndef SYNTHESIS
  // Check that no marker reaches the output without a valid beat
  a_mark_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_mark.start || o_mark.stop) |-> o_valid);

  // Check that the FIR and the metadata stay aligned, looking back only past reset
  logic [FIR_DELAY-1:0] fir_sent_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fir_sent_r <= '0;
    end else begin
      fir_sent_r <= {fir_sent_r[FIR_DELAY-2:0], fir_valid_r};
    end
  end

  a_fir_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fir_out_valid == fir_sent_r[FIR_DELAY-1]);

  // Check that a gate's rows have all arrived when it loads
  a_rows_before_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> !row_hit);

  // Check that held rows leave before the next load changes the live values
  a_held_before_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> !wb_held_r);
`endif

endmodule
