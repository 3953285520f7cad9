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
    output logic [RECORD_W-1:0] o_energy_record
);

  localparam int WINDOW = 3 * LANES;
  localparam int FIR_DELAY = 3;
  localparam int TAIL = FIR_DELAY + 2;
  localparam int ROWS = ZROW_EQ_CTRL - ZROW_FIR + 1;
  localparam int SQ_W = 2 * ERR_W;
  localparam int SQ_SUM_W = SQ_W + 3;
  localparam int BEAT_COUNT_W = $clog2(ENERGY_BEATS) + 1;

  // Window of three beats per reader, beat 2 newest
  logic [READERS-1:0][2:0][LANES-1:0][SAMPLE_W-1:0] win_r;
  logic new_start_r;
  mark_t mid_mark_r;
  logic [LANES-1:0] mid_erase_r;
  logic [LANES-1:0] new_erase_r;
  mark_t new_mark_r;
  logic fir_valid_r;
  logic primed_r;

  // Zone rows and the taps
  logic [ROWS-1:0][ZROW_W-1:0] rows;
  logic [SET_W-1:0] hold_set;
  logic [READERS-1:0][TAPS-1:0][TAP_W-1:0] taps;
  logic [READERS-1:0][WINDOW-1:0][SAMPLE_W-1:0] fir_x;
  logic fir_out_valid;
  logic [LANES-1:0][EQ_W-1:0] fir_y;

  // Beat metadata along the FIR and slicer stages
  mark_t mark_pipe_r[TAIL];
  logic [LANES-1:0] erase_pipe_r[TAIL];
  logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] x_pipe_r[TAIL];

  // Slicer state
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
        win_r[r][0] <= win_r[r][1];
        win_r[r][1] <= win_r[r][2];
        win_r[r][2] <= i_x[r];
      end
      mid_erase_r <= new_erase_r;
      new_erase_r <= i_erase;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_start_r <= 1'b0;
      mid_mark_r <= '0;
      new_mark_r <= '0;
      fir_valid_r <= 1'b0;
      primed_r <= 1'b0;
    end else begin
      // Skip the first beat after reset, whose window has no middle beat yet
      fir_valid_r <= i_valid && primed_r;
      primed_r <= primed_r || i_valid;
      if (i_valid) begin
        new_start_r <= i_mark.start;
        mid_mark_r  <= new_mark_r;
        new_mark_r  <= i_mark;
      end
    end
  end

  // Switch taps when the gate's first beat becomes the middle beat
  mk_zone_hold #(
      .ROW_FIRST(ZROW_FIR),
      .ROWS     (ROWS)
  ) u_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_zrow (i_zrow),
      .i_mark (i_valid && new_start_r),
      .o_rows (rows),
      .o_set  (hold_set)
  );

  // Unpack the taps, reader r tap j at bit 12 (16 r + j) of rows 4 to 6
  always_comb begin
    logic [ZROW_FIR_ROWS*ZROW_W-1:0] packed_taps;
    packed_taps = {rows[2], rows[1], rows[0]};
    for (int r = 0; r < READERS; r++) begin
      for (int j = 0; j < TAPS; j++) begin
        taps[r][j] = packed_taps[TAP_W*(TAPS*r+j)+:TAP_W];
      end
    end
  end

  // Present the window oldest first
  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      for (int b = 0; b < 3; b++) begin
        for (int l = 0; l < LANES; l++) begin
          fir_x[r][LANES*b+l] = win_r[r][b][l];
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
      x_pipe_r[0][r] <= win_r[r][1];
    end
    for (int k = 1; k < TAIL; k++) begin
      erase_pipe_r[k] <= erase_pipe_r[k-1];
      x_pipe_r[k] <= x_pipe_r[k-1];
    end
  end

  // Take the target of the gate when its first beat reaches the slicer
  assign g1_use = mark_pipe_r[FIR_DELAY-1].start ? $signed(rows[ZROW_TARGET-ZROW_FIR][7:0]) : g1_r;
  assign g2_use = mark_pipe_r[FIR_DELAY-1].start ? $signed(rows[ZROW_TARGET-ZROW_FIR][15:8]) : g2_r;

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

  // Square the slicer errors of the output beat
  always_ff @(posedge i_clk) begin
    logic [SQ_SUM_W-1:0] sum;
    logic [LANES+1:0] symbols;
    symbols = {out_bits_r, out_prev_r[0], out_prev_r[1]};
    sum = '0;
    for (int l = 0; l < LANES; l++) begin
      logic signed [ERR_W-1:0] err;
      err = (ERR_W'(out_y_r[l]) <<< 2) - (symbols[l+2] ? ERR_W'(64) : -ERR_W'(64))
          - (symbols[l+1] ? ERR_W'(out_g1_r) : -ERR_W'(out_g1_r))
          - (symbols[l] ? ERR_W'(out_g2_r) : -ERR_W'(out_g2_r));
      sum = sum + SQ_SUM_W'(SQ_W'(err) * SQ_W'(err));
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
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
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
        acc_r <= ENERGY_ACC_W'(sq_sum_r);
        count_r <= BEAT_COUNT_W'(1);
        tag_r <= sq_mark_r.tag;
        record_r <= sq_mark_r.record;
      end else if (active_r && sq_valid_r) begin
        if (sq_mark_r.stop || count_r == BEAT_COUNT_W'(ENERGY_BEATS)) begin
          active_r <= 1'b0;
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

  // Adaptation fields are not used until LMS is built
  logic unused_rows;
  assign unused_rows = ^{rows[ZROW_TARGET-ZROW_FIR][ZROW_W-1:16], rows[ROWS-1], hold_set, sq_mark_r.set};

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
`endif

endmodule
