// Servo demodulator

module mk_servo
  import mk_pkg::*;
  import mk_servo_pkg::*;
#(
    parameter int GATE_LAG  = 10,
    parameter int STAMP_LAG = 11,
    parameter int FRAMES    = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Reader 0 conditioned samples
    input logic signed [LANES-1:0][SAMPLE_W-1:0] i_x,

    // Servo gate events
    input logic             i_start,
    input logic             i_stop,
    input logic [SET_W-1:0] i_set,
    input logic [TAG_W-1:0] i_tag,

    input zrow_t i_zrow,

    // Servo stream
    output logic               o_ss_tvalid,
    input  logic               i_ss_tready,
    output logic [SERVO_W-1:0] o_ss_tdata,
    output logic               o_ss_tlast,

    // Counters for the registers
    output logic [SERVO_COUNT_W-1:0] o_drop_count,
    output logic [SERVO_COUNT_W-1:0] o_miss_count,
    output logic [SERVO_COUNT_W-1:0] o_trunc_count
);

  // Stages after the input register at which the mark decision is made
  localparam int ALIGN = 6;
  localparam int PUSH_DELAY = RESULT_WORDS - ALIGN - 1;
  localparam int REL_W = 11;
  localparam logic [WORD_W-1:0] WORD_MAX = '1;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SEARCH,
    ST_FIELD,
    ST_DONE
  } state_e;

  // Gate events aligned with the input register
  logic [GATE_LAG:0] start_r;
  logic [GATE_LAG:0] stop_r;
  logic [SET_W-1:0] gate_set_r;
  logic [TAG_W-1:0] gate_tag_r;

  // Input register and word count
  logic signed [LANES-1:0][SAMPLE_W-1:0] x_r;
  logic signed [LANES-1:0][SAMPLE_W-1:0] x_prev_r;
  logic [WORD_W-1:0] count_r;
  logic [WORD_W-1:0] word;
  logic start_in;
  logic stop_in;

  // Zone fields
  logic [1:0][ZROW_W-1:0] rows;
  logic [SET_W-1:0] rows_set;
  servo_fields_t fields;
  logic [WORD_W-1:0] acq_first_word;
  logic acq;
  logic acq_first;

  // Boundary stream and mark test
  logic signed [FILT_W-1:0] y4;
  logic flag4;
  logic signed [FILT_W-1:0] y_r[3];
  logic [MARK_LEN-1:0] history_r;
  logic [$clog2(MARK_LEN+1)-1:0] mismatch_r;
  logic match_r;

  // Control delayed to the decision stage
  logic start_d_r[ALIGN];
  logic stop_d_r[ALIGN];
  logic [WORD_W-1:0] word_d_r[ALIGN];
  logic start7;
  logic stop7;
  logic [WORD_W-1:0] word7;
  logic signed [FILT_W-1:0] y7;

  // Frame control
  state_e state_r;
  state_e state_nxt;
  logic [REL_W-1:0] rel_r;
  logic [REL_W-1:0] rel_nxt;
  logic [REL_W-1:0] rel;
  logic [REL_W-1:0] end_r;
  logic [WORD_W:0] search_first;
  logic search_open;
  logic hit;
  logic mark;
  logic miss;
  logic trunc;
  logic complete;
  logic in_field;
  logic [BURSTS-1:0] burst_active;
  logic [BURSTS-1:0] burst_negate;
  logic [STAMP_W-1:0] stamp_r;

  // Frame results
  logic signed [BURSTS-1:0][ACC_W-1:0] sum_i;
  logic signed [BURSTS-1:0][ACC_W-1:0] sum_q;
  logic code_done;
  logic [TRACK_BITS-1:0] track;
  logic [SECTOR_BITS-1:0] sector;
  logic complete_r;
  logic complete_d_r;
  logic result_valid;
  logic [BURSTS-1:0][AMP_W-1:0] amp;
  logic signed [1:0][PES_W-1:0] pes;
  logic [PUSH_DELAY-1:0] push_r;
  servo_frame_t frame_r;
  servo_frame_t frame;
  logic drop;

  // Counters
  logic [SERVO_COUNT_W-1:0] drop_count_r;
  logic [SERVO_COUNT_W-1:0] miss_count_r;
  logic [SERVO_COUNT_W-1:0] trunc_count_r;

  // Delay the gate events to the input register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= '0;
      stop_r <= '0;
      gate_set_r <= '0;
      gate_tag_r <= '0;
    end else begin
      start_r <= {start_r[GATE_LAG-1:0], i_start};
      stop_r  <= {stop_r[GATE_LAG-1:0], i_stop};
      if (i_start) begin
        gate_set_r <= i_set;
        gate_tag_r <= i_tag;
      end
    end
  end

  assign start_in = start_r[GATE_LAG];
  assign stop_in  = stop_r[GATE_LAG];

  // Register the input words
  always_ff @(posedge i_clk) begin
    x_r <= i_x;
    x_prev_r <= x_r;
  end

  // Count the words of the gate, saturating
  assign word = start_in ? '0 : count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= WORD_MAX;
    end else if (word != WORD_MAX) begin
      count_r <= word + 1'b1;
    end
  end

  // Take the servo rows one word before they are used
  mk_zone_hold #(
      .ROW_FIRST(ZROW_SERVO),
      .ROWS     (2)
  ) u_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_zrow (i_zrow),
      .i_mark (word == WORD_W'(FIELDS_AT - 1)),
      .o_rows (rows),
      .o_set  (rows_set)
  );

  assign fields = servo_fields(rows);

  // Flag the acquisition window
  assign acq_first_word = WORD_W'(FIELDS_AT) + WORD_W'(fields.acq_delay);
  assign acq = (word >= acq_first_word) && (word < acq_first_word + WORD_W'(ACQ_WORDS));
  assign acq_first = (word == acq_first_word);

  mk_servo_phase u_phase (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_x        (x_r),
      .i_x_prev   (x_prev_r),
      .i_acq      (acq),
      .i_acq_first(acq_first),
      .i_threshold(fields.threshold),
      .o_y        (y4),
      .o_flag     (flag4)
  );

  // Count mismatches against the mark, newest flag in the top bit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r <= '0;
      mismatch_r <= '0;
      match_r <= 1'b0;
    end else begin
      logic [$clog2(MARK_LEN+1)-1:0] count;
      history_r <= {flag4, history_r[MARK_LEN-1:1]};
      count = '0;
      for (int i = 0; i < MARK_LEN; i++) begin
        count = count + 5'(history_r[i] ^ fields.sam_pattern[i]);
      end
      mismatch_r <= count;
      match_r <= (mismatch_r <= 5'(fields.sam_tol));
    end
  end

  // Delay the boundary samples to the decision
  always_ff @(posedge i_clk) begin
    y_r[0] <= y4;
    y_r[1] <= y_r[0];
    y_r[2] <= y_r[1];
  end

  assign y7 = y_r[2];

  // Delay the word control to the decision
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < ALIGN; k++) begin
        start_d_r[k] <= 1'b0;
        stop_d_r[k]  <= 1'b0;
        word_d_r[k]  <= WORD_MAX;
      end
    end else begin
      start_d_r[0] <= start_in;
      stop_d_r[0]  <= stop_in;
      word_d_r[0]  <= word;
      for (int k = 1; k < ALIGN; k++) begin
        start_d_r[k] <= start_d_r[k-1];
        stop_d_r[k]  <= stop_d_r[k-1];
        word_d_r[k]  <= word_d_r[k-1];
      end
    end
  end

  assign start7 = start_d_r[ALIGN-1];
  assign stop7  = stop_d_r[ALIGN-1];
  assign word7  = word_d_r[ALIGN-1];

  // Find the last word of the frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_r <= REL_W'(FIELD_WORDS + 1);
    end else begin
      logic [REL_W-1:0] last;
      last = REL_W'(FIELD_WORDS + 1);
      for (int x = 0; x < BURSTS; x++) begin
        if (REL_W'(fields.offset[x]) + REL_W'(fields.burst_len) > last + 1'b1) begin
          last = REL_W'(fields.offset[x]) + REL_W'(fields.burst_len) - 1'b1;
        end
      end
      end_r <= last;
    end
  end

  // Open the search once sixteen flags follow the boundary start
  assign search_first = (WORD_W + 1)'(FIELDS_AT + BOUNDARY_AFTER + MARK_LEN - 1)
      + (WORD_W + 1)'(fields.acq_delay);
  assign search_open = ({1'b0, word7} >= search_first);
  assign hit = search_open && (word7 <= WORD_W'(fields.sam_limit)) && match_r;

  // Step the frame state at the decision stage
  always_comb begin
    state_nxt = state_r;
    rel_nxt = rel_r;
    mark = 1'b0;
    miss = 1'b0;
    trunc = 1'b0;
    complete = 1'b0;
    case (state_r)
      ST_IDLE: begin
        if (start7) begin
          state_nxt = ST_SEARCH;
        end
      end
      ST_SEARCH: begin
        if (stop7) begin
          state_nxt = ST_IDLE;
          miss = 1'b1;
        end else if (hit) begin
          state_nxt = ST_FIELD;
          mark = 1'b1;
          rel_nxt = REL_W'(1);
        end else if (search_open && (word7 >= WORD_W'(fields.sam_limit))) begin
          state_nxt = ST_DONE;
          miss = 1'b1;
        end
      end
      ST_FIELD: begin
        if (stop7) begin
          state_nxt = ST_IDLE;
          trunc = 1'b1;
        end else begin
          rel_nxt = rel_r + 1'b1;
          if (rel_r == end_r) begin
            state_nxt = ST_DONE;
            complete  = 1'b1;
          end
        end
      end
      default: begin
        if (stop7) begin
          state_nxt = ST_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      rel_r   <= '0;
    end else begin
      state_r <= state_nxt;
      rel_r   <= rel_nxt;
    end
  end

  // Place each word of the frame in the burst windows
  assign in_field = mark || ((state_r == ST_FIELD) && !stop7);
  assign rel = mark ? '0 : rel_r;

  always_comb begin
    for (int x = 0; x < BURSTS; x++) begin
      logic [REL_W-1:0] first;
      first = REL_W'(fields.offset[x]);
      burst_active[x] = in_field && (rel >= first) && (rel < first + REL_W'(fields.burst_len));
      burst_negate[x] = burst_active[x] && (rel[0] ^ first[0]);
    end
  end

  mk_servo_dft u_dft (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_x     (x_r),
      .i_clear (mark),
      .i_active(burst_active),
      .i_negate(burst_negate),
      .o_i     (sum_i),
      .o_q     (sum_q)
  );

  mk_servo_viterbi u_viterbi (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (mark),
      .i_u_valid  (in_field && !mark && rel_r[0] && (rel_r < REL_W'(FIELD_WORDS))),
      .i_v_valid  (in_field && !mark && !rel_r[0] && (rel_r <= REL_W'(FIELD_WORDS))),
      .i_end_valid(in_field && !mark && (rel_r == REL_W'(FIELD_WORDS + 1))),
      .i_y        (y7),
      .i_level    (fields.level),
      .o_done     (code_done),
      .o_track    (track),
      .o_sector   (sector)
  );

  // Count words from reset so that the stamp names the word at the pins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_r <= STAMP_W'(-(ALIGN + 1 + STAMP_LAG));
    end else begin
      stamp_r <= stamp_r + 1'b1;
    end
  end

  // Compute amplitudes and position errors once the windows have closed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      complete_r   <= 1'b0;
      complete_d_r <= 1'b0;
    end else begin
      complete_r   <= complete;
      complete_d_r <= complete_r;
    end
  end

  mk_servo_pes u_pes (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(complete_d_r),
      .i_i    (sum_i),
      .i_q    (sum_q),
      .i_shift(fields.burst_shift),
      .o_valid(result_valid),
      .o_amp  (amp),
      .o_pes  (pes)
  );

  // Keep the frame header from the mark
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r <= '0;
    end else if (mark) begin
      frame_r.tag   <= gate_tag_r;
      frame_r.set   <= gate_set_r;
      frame_r.stamp <= stamp_r;
    end
  end

  always_comb begin
    frame = frame_r;
    frame.track = track;
    frame.sector = sector;
    frame.amp = amp;
    frame.pes = pes[0];
    frame.qpes = pes[1];
  end

  // Offer the frame a fixed time after its last word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r <= '0;
    end else begin
      push_r <= {push_r[PUSH_DELAY-2:0], complete};
    end
  end

  mk_servo_out #(
      .FRAMES(FRAMES)
  ) u_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (push_r[PUSH_DELAY-1]),
      .i_frame    (frame),
      .o_drop     (drop),
      .o_ss_tvalid(o_ss_tvalid),
      .i_ss_tready(i_ss_tready),
      .o_ss_tdata (o_ss_tdata),
      .o_ss_tlast (o_ss_tlast)
  );

  // Count dropped frames and gates without a frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_count_r  <= '0;
      miss_count_r  <= '0;
      trunc_count_r <= '0;
    end else begin
      if (drop && (drop_count_r != '1)) begin
        drop_count_r <= drop_count_r + 1'b1;
      end
      if (miss && (miss_count_r != '1)) begin
        miss_count_r <= miss_count_r + 1'b1;
      end
      if (trunc && (trunc_count_r != '1)) begin
        trunc_count_r <= trunc_count_r + 1'b1;
      end
    end
  end

  assign o_drop_count  = drop_count_r;
  assign o_miss_count  = miss_count_r;
  assign o_trunc_count = trunc_count_r;

  logic unused_servo;
  assign unused_servo = ^rows_set;

`ifndef SYNTHESIS
  // A gate starts only when the previous one has been closed
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start7 |-> state_r == ST_IDLE);

  // The results and the numbers are ready before the frame is offered
  logic pes_seen_r;
  logic code_seen_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pes_seen_r  <= 1'b0;
      code_seen_r <= 1'b0;
    end else begin
      if (push_r[PUSH_DELAY-1]) begin
        pes_seen_r  <= 1'b0;
        code_seen_r <= 1'b0;
      end
      if (result_valid) begin
        pes_seen_r <= 1'b1;
      end
      if (code_done) begin
        code_seen_r <= 1'b1;
      end
    end
  end

  a_results_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push_r[PUSH_DELAY-1] |-> pes_seen_r && code_seen_r);

  // Each frame ends in exactly one way
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({mark, miss, trunc, complete}));
`endif

endmodule
