// Interpolated timing recovery

module mk_itr
  import mk_pkg::*;
  import mk_itr_pkg::*;
#(
    parameter int READERS = 1,
    parameter int ELASTIC_DEPTH = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Conditioned samples, lane 0 first in time
    input logic  [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] i_data,
    input logic  [READERS-1:0][LANES-1:0]               i_erase,
    input mark_t                                        i_mark,
    input zrow_t                                        i_zrow,

    // Baud beats
    output logic                                               o_valid,
    output logic  [      READERS-1:0][LANES-1:0][SAMPLE_W-1:0] o_data,
    output logic  [      READERS-1:0][LANES-1:0]               o_erase,
    output mark_t                                              o_mark,
    output logic  [$clog2(LANES)-1:0]                          o_start_lane,
    output logic  [$clog2(LANES)-1:0]                          o_stop_lane
);

  localparam int LANE_W = $clog2(LANES);
  localparam int WORD_W = $bits(itr_word_t);
  localparam int FILL_W = $clog2(LINE_DEPTH + 2);

  // Input stage
  itr_word_t in_r;
  mark_t in_gate_r;
  logic [0:0][ZROW_W-1:0] zone_rows;
  logic [SET_W-1:0] zone_set;
  itr_zone_t zone_in;

  // Delay line
  logic [$clog2(LINE_DEPTH)-1:0] line_ptr_r;
  logic [WORD_W-1:0] line_out;
  logic [FILL_W-1:0] fill_r;
  itr_word_t head;
  itr_word_t window_r[3];

  // NCO side, which reads every row field but the estimator's, the slicer
  // threshold and the reserved bits
  /* verilator lint_off UNUSEDSIGNAL */
  itr_zone_t zone_nco_r;
  /* verilator lint_on UNUSEDSIGNAL */
  mark_t nco_gate_r;
  logic gate_r;
  logic gate_now;
  logic stepped_r;
  logic [BIT_W:0] acq_end_r;
  logic stop_held_r;
  logic restarted_r;
  logic [LANES-1:0][POS_W-1:0] pos;
  logic [OUT_COUNT_W-1:0] count;
  logic [BIT_W-1:0] bit_index;
  logic signed [FREQ_W-1:0] loop_freq;
  logic signed [LOOP_PHASE_W-1:0] loop_phase;
  logic signed [LOOP_PHASE_W-1:0] loop_phase_last_r;
  logic signed [OFFSET_W-1:0] phase_offset;
  logic est_freq_valid;
  logic signed [FREQ_W-1:0] est_freq;
  logic est_step_valid;
  logic freq_take;
  logic step_take;
  logic [MU_W-1:0] est_step;

  // Interpolator side
  logic [LANES-1:0][POS_W-1:0] pos_r;
  logic [OUT_COUNT_W-1:0] side_count_r[4];
  logic [LANES-1:0] side_track_r[4];
  logic side_acquire_r[4];
  logic side_start_r[4];
  logic side_stop_r[4];
  logic [1:0][LANES-1:0][SAMPLE_W-1:0] baud_data;
  logic [1:0][LANES-1:0] baud_erase;
  logic [WINDOW-1:0][SAMPLE_W-1:0] window_data[2];
  logic [WINDOW-1:0] window_erase[2];

  // Elastic buffer side
  itr_baud_t [LANES-1:0] elastic_in;
  itr_baud_t [LANES-1:0] elastic_out;
  logic elastic_valid;
  logic [$clog2(ELASTIC_DEPTH+1)-1:0] elastic_level;
  mark_t out_gate_r;

  // Register the input word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_r.start <= 1'b0;
      in_r.stop  <= 1'b0;
    end else begin
      in_r.start <= i_mark.start;
      in_r.stop  <= i_mark.stop;
    end
    in_r.data0  <= i_data[0];
    in_r.erase0 <= i_erase[0];
    if (READERS > 1) begin
      in_r.data1  <= i_data[READERS-1];
      in_r.erase1 <= i_erase[READERS-1];
    end else begin
      in_r.data1  <= '0;
      in_r.erase1 <= '0;
    end
    if (i_mark.start) begin
      in_gate_r <= i_mark;
    end
  end

  // Hold the zone row, switching with the port's marker so that the row is
  // current when the registered word reaches the estimator
  mk_zone_hold #(
      .ROW_FIRST(ZROW_ITR),
      .ROWS     (1)
  ) u_zone (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_zrow (i_zrow),
      .i_mark (i_mark.start),
      .o_rows (zone_rows),
      .o_set  (zone_set)
  );

  assign zone_in = itr_zone_t'(zone_rows[0]);

  // Estimate phase and frequency ahead of the delay line
  mk_itr_est #(
      .READERS(READERS)
  ) u_est (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (in_r.start),
      .i_data      ({in_r.data1, in_r.data0}),
      .i_erase     ({in_r.erase1, in_r.erase0}),
      .i_ratio     (zone_in.ratio),
      .i_pre_freq  (zone_in.pre_freq),
      .i_delay     (zone_in.reader_delay),
      .i_both      (zone_in.both_readers),
      .i_nco_ready (restarted_r | window_r[0].start),
      .i_bit       (bit_index),
      .o_freq_valid(est_freq_valid),
      .o_freq      (est_freq),
      .o_step_valid(est_step_valid),
      .o_step      (est_step)
  );

  // Delay the words for the interpolator
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_ptr_r <= '0;
      fill_r <= '0;
    end else begin
      line_ptr_r <= line_ptr_r + 1'b1;
      if (fill_r != FILL_W'(LINE_DEPTH + 1)) begin
        fill_r <= fill_r + 1'b1;
      end
    end
  end

  mk_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(LINE_DEPTH)
  ) u_line (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (1'b1),
      .i_waddr(line_ptr_r),
      .i_wdata(in_r),
      .i_re   (1'b1),
      .i_raddr(line_ptr_r),
      .o_rdata(line_out)
  );

  // Mask markers until the line has filled after reset
  always_comb begin
    head = itr_word_t'(line_out);
    if (fill_r != FILL_W'(LINE_DEPTH + 1)) begin
      head.start = 1'b0;
      head.stop  = 1'b0;
    end
  end

  // Shift the three windows around the NCO
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int w = 0; w < 3; w++) begin
        window_r[w].start <= 1'b0;
        window_r[w].stop  <= 1'b0;
      end
    end else begin
      window_r[0].start <= head.start;
      window_r[0].stop  <= head.stop;
      window_r[1].start <= window_r[0].start;
      window_r[1].stop  <= window_r[0].stop;
      window_r[2].start <= window_r[1].start;
      window_r[2].stop  <= window_r[1].stop;
    end
    window_r[0].data0  <= head.data0;
    window_r[0].data1  <= head.data1;
    window_r[0].erase0 <= head.erase0;
    window_r[0].erase1 <= head.erase1;
    for (int w = 1; w < 3; w++) begin
      window_r[w].data0  <= window_r[w-1].data0;
      window_r[w].data1  <= window_r[w-1].data1;
      window_r[w].erase0 <= window_r[w-1].erase0;
      window_r[w].erase1 <= window_r[w-1].erase1;
    end
  end

  // Load the NCO's zone one window early
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zone_nco_r <= '0;
    end else if (head.start) begin
      zone_nco_r <= zone_in;
    end
    if (head.start) begin
      nco_gate_r <= in_gate_r;
    end
  end

  // Track the gate and the combined step at the NCO
  assign gate_now  = window_r[0].start | (gate_r & ~window_r[0].stop);

  // Drop a correction that arrives after a short gate has ended
  assign freq_take = est_freq_valid & gate_now;
  assign step_take = est_step_valid & gate_now;

  // Hold the estimator's frequency until the NCO has restarted on its gate,
  // because the previous gate can still be running at the NCO
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_r <= 1'b0;
      stepped_r <= 1'b0;
      restarted_r <= 1'b0;
    end else begin
      gate_r <= gate_now;
      if (in_r.start) begin
        restarted_r <= 1'b0;
      end else if (window_r[0].start) begin
        restarted_r <= 1'b1;
      end
      if (window_r[0].start) begin
        stepped_r <= 1'b0;
      end else if (step_take) begin
        stepped_r <= 1'b1;
      end
    end
  end

  // Mark the end of the acquisition gains, counted from the step window's
  // first bit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_end_r <= '0;
    end else if (step_take) begin
      acq_end_r <= {1'b0, bit_index} + ((BIT_W + 1)'(zone_nco_r.acq_len) << ACQ_UNIT_W);
    end
  end

  mk_itr_nco u_nco (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (window_r[0].start),
      .i_ratio     (head.start ? zone_in.ratio : zone_nco_r.ratio),
      .i_freq      (head.start ? '0 : loop_freq),
      .i_phase     (loop_phase),
      .i_step_valid(step_take),
      .i_step      (est_step),
      .o_pos       (pos),
      .o_count     (count),
      .o_bit       (bit_index)
  );

  // Hold a stop whose window yields no instant
  // A phase gain far above the recommended one can push mu past the stop
  // window, so the marker moves to the next window that has an instant. That
  // can be the next gate's start window, whose first instant then carries both.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_held_r <= 1'b0;
    end else if (count != '0) begin
      stop_held_r <= 1'b0;
    end else if (window_r[0].stop) begin
      stop_held_r <= 1'b1;
    end
  end

  // Register the instants and their side band
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < 4; s++) begin
        side_count_r[s] <= '0;
        side_start_r[s] <= 1'b0;
        side_stop_r[s]  <= 1'b0;
      end
    end else begin
      for (int s = 1; s < 4; s++) begin
        side_count_r[s] <= side_count_r[s-1];
        side_start_r[s] <= side_start_r[s-1];
        side_stop_r[s]  <= side_stop_r[s-1];
      end
      side_count_r[0] <= count;
      side_start_r[0] <= window_r[0].start;
      side_stop_r[0]  <= (window_r[0].stop | stop_held_r) && (count != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    pos_r <= pos;
    if (!i_rst_n) begin
      loop_phase_last_r <= '0;
      for (int s = 0; s < 4; s++) begin
        side_track_r[s]   <= '0;
        side_acquire_r[s] <= 1'b0;
      end
    end else begin
      loop_phase_last_r <= loop_phase;
      for (int s = 1; s < 4; s++) begin
        side_track_r[s]   <= side_track_r[s-1];
        side_acquire_r[s] <= side_acquire_r[s-1];
      end
      side_acquire_r[0] <= gate_now && !window_r[0].start && stepped_r &&
          ({1'b0, bit_index} < acq_end_r);
      for (int j = 0; j < LANES; j++) begin
        side_track_r[0][j] <= gate_now && !window_r[0].start && stepped_r &&
            ({1'b0, bit_index} + (BIT_W + 1)'(j) >= (BIT_W + 1)'(zone_nco_r.handover));
      end
    end
  end

  // Offset the laid instants by the corrections that their mu missed
  assign phase_offset = OFFSET_W'(loop_phase) + OFFSET_W'(loop_phase_last_r);

  // Interpolate each reader
  always_comb begin
    window_data[0]  = {window_r[0].data0, window_r[1].data0, window_r[2].data0};
    window_data[1]  = {window_r[0].data1, window_r[1].data1, window_r[2].data1};
    window_erase[0] = {window_r[0].erase0, window_r[1].erase0, window_r[2].erase0};
    window_erase[1] = {window_r[0].erase1, window_r[1].erase1, window_r[2].erase1};
  end

  for (genvar r = 0; r < 2; r++) begin : g_reader
    if (r < READERS) begin : g_on
      mk_itr_interp u_interp (
          .i_clk   (i_clk),
          .i_pos   (pos_r),
          .i_offset(phase_offset),
          .i_delay (r == 0 ? '0 : zone_nco_r.reader_delay),
          .i_window(window_data[r]),
          .i_erase (window_erase[r]),
          .o_data  (baud_data[r]),
          .o_erase (baud_erase[r])
      );
    end else begin : g_off
      assign baud_data[r]  = '0;
      assign baud_erase[r] = '0;
    end
  end

  // Close the tracking loop on reader 0, or on both readers
  mk_itr_track #(
      .READERS(READERS)
  ) u_track (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_data          (baud_data),
      .i_count         (side_count_r[3]),
      .i_track         (side_track_r[3]),
      .i_both          (zone_nco_r.both_readers),
      .i_tap           (zone_nco_r.tap),
      .i_weight0       (zone_nco_r.weight0),
      .i_weight1       (zone_nco_r.weight1),
      .i_kp            (zone_nco_r.kp),
      .i_kp_frac       (zone_nco_r.kp_frac),
      .i_ki            (zone_nco_r.ki),
      .i_ki_frac       (zone_nco_r.ki_frac),
      .i_threshold_load(head.start),
      .i_threshold     (zone_in.threshold),
      .i_acquire       (side_acquire_r[3]),
      .i_kp_acq        (zone_nco_r.kp_acq),
      .i_kp_acq_frac   (zone_nco_r.kp_acq_frac),
      .i_ki_acq        (zone_nco_r.ki_acq),
      .i_ki_acq_frac   (zone_nco_r.ki_acq_frac),
      .i_clear         (head.start),
      .i_load          (freq_take),
      .i_load_value    (est_freq),
      .o_freq          (loop_freq),
      .o_phase         (loop_phase)
  );

  // Pack the baud samples for the elastic buffer
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      elastic_in[j].start = side_start_r[3] && (j == 0);
      elastic_in[j].stop  = side_stop_r[3] && (j == 0);
      elastic_in[j].erase = {baud_erase[1][j], baud_erase[0][j]};
      elastic_in[j].data  = {baud_data[1][j], baud_data[0][j]};
    end
  end

  mk_elastic #(
      .WIDTH($bits(itr_baud_t)),
      .DEPTH(ELASTIC_DEPTH),
      .LANES(LANES)
  ) u_elastic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_count(side_count_r[3]),
      .i_data (elastic_in),
      .o_valid(elastic_valid),
      .o_data (elastic_out),
      .o_level(elastic_level)
  );

  // Unpack the beat and its markers, taking the last stop of the beat
  always_comb begin
    logic has_start;
    logic has_stop;
    logic has_prior;
    has_start = 1'b0;
    has_stop = 1'b0;
    has_prior = 1'b0;
    o_start_lane = '0;
    o_stop_lane = '0;
    for (int j = LANES - 1; j >= 0; j--) begin
      if (elastic_out[j].start) begin
        has_start = elastic_valid;
        o_start_lane = LANE_W'(j);
      end
    end
    for (int j = 0; j < LANES; j++) begin
      if (elastic_out[j].stop) begin
        has_stop = elastic_valid;
        o_stop_lane = LANE_W'(j);
        if (LANE_W'(j) <= o_start_lane) has_prior = elastic_valid;
      end
    end

    // Carry the gate's set, tag and record with its start
    o_mark = has_start ? nco_gate_r : out_gate_r;
    o_mark.start = has_start;

    // Mark a stop on a start beat only when it ends the new gate
    // A stop at or before the start lane belongs to the previous gate, which
    // the start already ends downstream. Marking it would end the new gate too.
    o_mark.stop = has_stop && (!has_start || o_stop_lane > o_start_lane);
    o_mark.prior_stop = has_start && has_prior;

    for (int r = 0; r < READERS; r++) begin
      for (int j = 0; j < LANES; j++) begin
        o_data[r][j]  = elastic_out[j].data[r];
        o_erase[r][j] = elastic_out[j].erase[r];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_mark.start) begin
      out_gate_r <= nco_gate_r;
    end
  end

  assign o_valid = elastic_valid;

`ifndef SYNTHESIS
  // Take the row of the gate's own set
  a_zone_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_r.start |-> zone_set == in_gate_r.set);

  // Keep gates apart by more than the delay line
  int unsigned since_start_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_start_r <= LINE_DEPTH + 2;
    end else if (in_r.start) begin
      since_start_r <= 0;
    end else if (since_start_r < LINE_DEPTH + 2) begin
      since_start_r <= since_start_r + 1;
    end
  end

  a_gate_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_r.start |-> since_start_r >= LINE_DEPTH + 1);

  // Take one step per gate
  a_step_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_take |-> !stepped_r);

  // Carry every laid stop into the elastic buffer
  a_stop_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (window_r[0].stop || stop_held_r) |=>
      stop_held_r || side_stop_r[0]);

  // Never let the elastic level reach its size
  a_elastic_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(elastic_level) < ELASTIC_DEPTH);
`endif

endmodule
