// Sync mark search and codeword alignment

module mk_frame
  import mk_pkg::*;
  import mk_frame_pkg::*;
#(
    parameter int READERS = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Equalized beats with tentative bits
    input logic                                         i_valid,
    input logic  [  LANES-1:0][ EQ_W-1:0]               i_y,
    input logic  [  LANES-1:0]                          i_bits,
    input logic  [  LANES-1:0]                          i_erase,
    input logic  [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] i_x,
    input mark_t                                        i_mark,

    input zrow_t               i_zrow,
    input logic  [LAYER_W-1:0] i_code_mb,

    // Codeword beats, codeword bit 0 in lane 0 of the first beat
    output logic                                        o_valid,
    output logic                                        o_first,
    output logic                                        o_last,
    output logic [  LANES-1:0][ EQ_W-1:0]               o_y,
    output logic [  LANES-1:0]                          o_erase,
    output logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] o_x,

    // Sector events of the current gate
    output logic                o_sync,
    output logic                o_nosync,
    output logic                o_trunc,
    output logic                o_done,
    output logic [   TAG_W-1:0] o_tag,
    output logic [RECORD_W-1:0] o_record
);

  localparam int WIDE = MARK_W + LANES;
  localparam int BEATS_W = 13;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_HUNT,
    ST_SYNC,
    ST_DONE
  } state_e;

  // Beats still owed to the detector by a sector whose gate ended early
  typedef enum logic [1:0] {
    CLOSE_NONE,
    CLOSE_STOP,
    CLOSE_BOTH
  } close_e;

  typedef struct packed {
    logic [EQ_W-1:0] y;
    logic erase;
    logic [READERS-1:0][SAMPLE_W-1:0] x;
  } lane_t;

  // Fields of the next and current gate
  logic [1:0][ZROW_W-1:0] next_rows_r;
  frame_fields_t next;
  frame_fields_t cur_r;
  logic [MARK_W-1:0] rev1_r;
  logic [MARK_W-1:0] rev2_r;
  logic [MARK_W-1:0] mask1_r;
  logic [MARK_W-1:0] mask2_r;
  logic [POS_W-1:0] start1_r;
  logic [POS_W-1:0] end1_r;
  logic [POS_W-1:0] start2_r;
  logic [POS_W-1:0] end2_r;
  logic [POS_W-1:0] offset1_r;
  logic [POS_W-1:0] tent1_r;
  logic [POS_W-1:0] tent2_r;
  logic [BEATS_W-1:0] nbeats_r;
  logic [BREAK_HIST-1:0] common_mask_r;
  logic [BREAKS_W-1:0] leave_skip_r;
  logic [BREAKS_W-1:0] window_last_r;

  // Stage 0, input beat and bit history
  logic s0_valid_r;
  logic [WIDE-1:0] s0_wide_r;
  logic [MARK_W-1:0] hist_r;
  logic [POS_W-1:0] s0_base_r;
  logic [POS_W-1:0] base_r;
  mark_t s0_mark_r;
  lane_t s0_lane_r[LANES];

  // Stage 1, mismatches and preamble breaks per window
  logic s1_valid_r;
  logic [MARK_W-1:0] s1_miss1_r[LANES];
  logic [MARK_W-1:0] s1_miss2_r[LANES];
  logic [POS_W-1:0] s1_base_r;
  mark_t s1_mark_r;
  lane_t s1_lane_r[LANES];
  logic [BREAK_HIST-1:0] break_hist_r;
  logic [BREAKS_W-1:0] s1_breaks_r[LANES];
  logic [LANES-1:0] s1_whole_r;
  logic qual_r;

  // Stage 2, distances
  logic s2_valid_r;
  logic [DIST_W-1:0] s2_dist1_r[LANES];
  logic [DIST_W-1:0] s2_dist2_r[LANES];
  logic [POS_W-1:0] s2_base_r;
  mark_t s2_mark_r;
  lane_t s2_lane_r[LANES];
  logic s2_qual_r;

  // Stage 3, best match of each mark
  logic s3_valid_r;
  logic [POS_W-1:0] s3_base_r;
  mark_t s3_mark_r;
  lane_t s3_lane_r[LANES];
  logic s3_hit1_r;
  logic s3_hit2_r;
  logic [POS_W-1:0] s3_pos1_r;
  logic [POS_W-1:0] s3_pos2_r;
  logic [DIST_W-1:0] s3_dist1_r;
  logic [DIST_W-1:0] s3_dist2_r;

  // Stage 4, decisions
  state_e state_r;
  logic kind2_r;
  logic [DIST_W-1:0] best_r;
  logic [POS_W-1:0] tent_end_r;
  logic [POS_W-1:0] cw_start_r;
  logic [3:0] shift_r;
  logic emitting_r;
  close_e close_r;
  logic [BEATS_W-1:0] sent_r;
  lane_t prev_r[LANES];
  logic [TAG_W-1:0] tag_r;
  logic [TAG_W-1:0] event_tag_r;
  logic [RECORD_W-1:0] record_r;
  logic [RECORD_W-1:0] event_record_r;

  // Output registers
  logic out_valid_r;
  logic out_first_r;
  logic out_last_r;
  lane_t out_lane_r[LANES];
  logic sync_r;
  logic nosync_r;
  logic trunc_r;
  logic done_r;

  // Capture rows 2 and 3 of the next gate
  always_ff @(posedge i_clk) begin
    if (i_zrow.valid && i_zrow.index == ZROW_IDX_W'(ZROW_FRAME)) begin
      next_rows_r[0] <= i_zrow.data;
    end
    if (i_zrow.valid && i_zrow.index == ZROW_IDX_W'(ZROW_MARKS)) begin
      next_rows_r[1] <= i_zrow.data;
    end
  end

  assign next = frame_fields(next_rows_r);

  // Derive the per-gate constants when the gate's first beat enters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_r <= '0;
      rev1_r <= '0;
      rev2_r <= '0;
      mask1_r <= '0;
      mask2_r <= '0;
      start1_r <= '0;
      end1_r <= '0;
      start2_r <= '0;
      end2_r <= '0;
      offset1_r <= '0;
      tent1_r <= '0;
      tent2_r <= '0;
      nbeats_r <= '0;
      common_mask_r <= '0;
      leave_skip_r <= '0;
      window_last_r <= '0;
    end else if (i_valid && i_mark.start) begin
      logic [POS_W-1:0] sm2_span;
      int window;
      sm2_span = next.sm2_en ? POS_W'(next.sm2_len) : '0;
      window   = QUAL_BITS + int'(next.qual_ext);
      cur_r <= next;
      for (int m = 0; m < MARK_W; m++) begin
        rev1_r[m] <= (m < int'(next.sm1_len)) ? next.sm1_pattern[(int'(next.sm1_len)-1-m)%MARK_W] : 1'b0;
        rev2_r[m] <= (m < int'(next.sm2_len)) ? next.sm2_pattern[(int'(next.sm2_len)-1-m)%MARK_W] : 1'b0;
        mask1_r[m] <= m < int'(next.sm1_len);
        mask2_r[m] <= m < int'(next.sm2_len);
      end
      start1_r <= next.sync_start;
      end1_r <= next.sync_start + next.sync_len;
      start2_r <= next.sync_start + POS_W'(next.gap_len) + sm2_span;
      end2_r <= next.sync_start + next.sync_len + POS_W'(next.gap_len) + sm2_span;
      offset1_r <= POS_W'(1) + POS_W'(next.gap_len) + sm2_span;
      tent1_r <= POS_W'(next.sync_margin) + POS_W'(next.sm1_len);
      tent2_r <= POS_W'(next.sync_margin) + POS_W'(next.sm2_len);
      nbeats_r <= BEATS_W'(PAYLOAD_BITS / LANES) + (BEATS_W'(i_code_mb) << 5);

      // Split each lane's window into history common to all lanes and a per-lane rest
      for (int j = 0; j < BREAK_HIST; j++) begin
        common_mask_r[j] <= j >= BREAK_HIST + LANES - window;
      end
      leave_skip_r  <= BREAKS_W'(BREAK_HIST + 1 - window);
      window_last_r <= BREAKS_W'(window - 1);
    end
  end

  // Stage 0: register the beat and its bit position in the gate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
      s0_mark_r <= '0;
      base_r <= '0;
      hist_r <= '0;
    end else begin
      s0_valid_r <= i_valid;
      s0_mark_r  <= i_valid ? i_mark : '0;
      if (i_valid) begin
        hist_r <= {i_bits, hist_r[MARK_W-1:LANES]};
        if (i_mark.start) begin
          base_r <= POS_W'(LANES);
        end else if (base_r <= {POS_W{1'b1}} - POS_W'(LANES)) begin
          base_r <= base_r + POS_W'(LANES);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s0_wide_r <= {i_bits, hist_r};
      s0_base_r <= i_mark.start ? '0 : base_r;
      for (int l = 0; l < LANES; l++) begin
        s0_lane_r[l].y <= i_y[l];
        s0_lane_r[l].erase <= i_erase[l];
        for (int r = 0; r < READERS; r++) begin
          s0_lane_r[l].x[r] <= i_x[r][l];
        end
      end
    end
  end

  // Stage 1: compare the marks ending in each lane, newest bit against mark bit 0 of the reversed pattern
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int m = 0; m < MARK_W; m++) begin
        s1_miss1_r[l][m] <= mask1_r[m] && (s0_wide_r[MARK_W+l-m] != rev1_r[m]);
        s1_miss2_r[l][m] <= mask2_r[m] && (s0_wide_r[MARK_W+l-m] != rev2_r[m]);
      end
      s1_lane_r[l] <= s0_lane_r[l];
    end
    s1_base_r <= s0_base_r;
  end

  // Count the breaks of the 2T preamble in the window ending at each lane
  logic [LANES-1:0] breaks_new;
  logic [LANES-2:0] breaks_leaving;
  logic [BREAKS_W-1:0] breaks_common;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      breaks_new[l] = s0_wide_r[MARK_W+l] == s0_wide_r[MARK_W+l-2];
    end
    breaks_leaving = (LANES - 1)'(break_hist_r >> leave_skip_r);
    breaks_common  = BREAKS_W'($countones(break_hist_r & common_mask_r));
  end

  always_ff @(posedge i_clk) begin
    if (s0_valid_r) begin
      break_hist_r <= {breaks_new, break_hist_r[BREAK_HIST-1:LANES]};
    end
    for (int l = 0; l < LANES; l++) begin
      logic [LANES-1:0] new_mask;
      logic [LANES-2:0] leaving_mask;
      new_mask = LANES'((2 << l) - 1);
      leaving_mask = ~(LANES - 1)'((1 << l) - 1);
      s1_breaks_r[l] <= breaks_common + BREAKS_W'($countones(
          breaks_new & new_mask
      )) + BREAKS_W'($countones(
          breaks_leaving & leaving_mask
      ));
      s1_whole_r[l] <= {1'b0, s0_base_r} + (POS_W + 1)'(l) >= (POS_W + 1)'(window_last_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_mark_r  <= '0;
    end else begin
      s1_valid_r <= s0_valid_r;
      s1_mark_r  <= s0_mark_r;
    end
  end

  // Stage 2: count the mismatches
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      s2_dist1_r[l] <= DIST_W'($countones(s1_miss1_r[l]));
      s2_dist2_r[l] <= DIST_W'($countones(s1_miss2_r[l]));
      s2_lane_r[l]  <= s1_lane_r[l];
    end
    s2_base_r <= s1_base_r;
  end

  // Qualify the preamble from the beat after the first passing window
  logic window_pass;

  always_comb begin
    window_pass = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (s1_whole_r[l] && s1_breaks_r[l] <= BREAKS_W'(cur_r.qual_breaks)) begin
        window_pass = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_mark_r  <= '0;
      s2_qual_r  <= 1'b0;
      qual_r     <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_mark_r  <= s1_mark_r;
      if (s1_valid_r) begin
        s2_qual_r <= s1_mark_r.start ? 1'b0 : qual_r;
        qual_r    <= (s1_mark_r.start ? 1'b0 : qual_r) || window_pass;
      end
    end
  end

  // Stage 3: find the best match of each mark in the beat
  logic hit1;
  logic hit2;
  logic [2:0] lane1;
  logic [2:0] lane2;
  logic [DIST_W-1:0] dist1;
  logic [DIST_W-1:0] dist2;

  always_comb begin
    hit1  = 1'b0;
    hit2  = 1'b0;
    lane1 = '0;
    lane2 = '0;
    dist1 = '1;
    dist2 = '1;
    for (int l = 0; l < LANES; l++) begin
      logic [POS_W-1:0] pos;
      pos = s2_base_r + POS_W'(l);
      if (s2_qual_r && s2_dist1_r[l] <= DIST_W'(cur_r.sm1_tol) && pos >= start1_r
          && pos < end1_r && s2_dist1_r[l] < dist1) begin
        hit1  = 1'b1;
        lane1 = 3'(l);
        dist1 = s2_dist1_r[l];
      end
      if (s2_qual_r && cur_r.sm2_en && s2_dist2_r[l] <= DIST_W'(cur_r.sm2_tol)
          && pos >= start2_r && pos < end2_r && s2_dist2_r[l] < dist2) begin
        hit2  = 1'b1;
        lane2 = 3'(l);
        dist2 = s2_dist2_r[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s3_mark_r  <= '0;
      s3_hit1_r  <= 1'b0;
      s3_hit2_r  <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      s3_mark_r  <= s2_mark_r;
      s3_hit1_r  <= s2_valid_r && hit1;
      s3_hit2_r  <= s2_valid_r && hit2;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_base_r  <= s2_base_r;
    s3_lane_r  <= s2_lane_r;
    s3_pos1_r  <= s2_base_r + POS_W'(lane1);
    s3_pos2_r  <= s2_base_r + POS_W'(lane2);
    s3_dist1_r <= dist1;
    s3_dist2_r <= dist2;
  end

  // Stage 4: track the candidate and emit aligned beats
  logic [POS_W-1:0] pos1;
  logic [POS_W-1:0] pos2;
  logic [DIST_W-1:0] dist1_r;
  logic [DIST_W-1:0] dist2_r;
  logic hit1_r;
  logic hit2_r;
  logic [POS_W-1:0] emit_pos;
  logic take1;
  logic take2;
  logic closed;
  lane_t shifted[LANES];

  assign pos1 = s3_pos1_r;
  assign pos2 = s3_pos2_r;
  assign dist1_r = s3_dist1_r;
  assign dist2_r = s3_dist2_r;
  assign hit1_r = s3_hit1_r;
  assign hit2_r = s3_hit2_r;
  assign closed = s3_base_r >= end1_r && (!cur_r.sm2_en || s3_base_r >= end2_r);
  assign take1 = hit1_r && (state_r == ST_HUNT
      || (state_r == ST_SYNC && !kind2_r && dist1_r < best_r && pos1 <= tent_end_r));
  assign take2 = hit2_r && !take1 && (state_r == ST_HUNT
      || (state_r == ST_SYNC && kind2_r && dist2_r < best_r && pos2 <= tent_end_r));
  assign emit_pos = (shift_r == 4'd8) ? s3_base_r : s3_base_r - POS_W'(LANES) + POS_W'(shift_r);

  // A gate that starts and ends in one beat
  logic whole_gate;
  logic gate_open;
  logic own_event;
  logic nosync_next_r;

  assign whole_gate = s3_valid_r && s3_mark_r.start && s3_mark_r.stop;
  assign gate_open  = state_r == ST_HUNT || state_r == ST_SYNC;
  assign own_event  = whole_gate && !gate_open;

  // Take lanes from the previous and the current beat
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      int source;
      source = l + int'(shift_r);
      shifted[l] = (source < LANES) ? prev_r[source%LANES] : s3_lane_r[source%LANES];
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      prev_r <= s3_lane_r;
    end
    event_tag_r <= own_event ? s3_mark_r.tag : tag_r;
    event_record_r <= own_event ? s3_mark_r.record : record_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      kind2_r <= 1'b0;
      best_r <= '0;
      tent_end_r <= '0;
      cw_start_r <= '0;
      shift_r <= 4'd8;
      emitting_r <= 1'b0;
      close_r <= CLOSE_NONE;
      sent_r <= '0;
      tag_r <= '0;
      record_r <= '0;
      nosync_next_r <= 1'b0;
      out_valid_r <= 1'b0;
      out_first_r <= 1'b0;
      out_last_r <= 1'b0;
      sync_r <= 1'b0;
      nosync_r <= 1'b0;
      trunc_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      out_valid_r <= 1'b0;
      out_first_r <= 1'b0;
      out_last_r <= 1'b0;
      sync_r <= 1'b0;
      nosync_r <= 1'b0;
      trunc_r <= 1'b0;
      done_r <= 1'b0;
      nosync_next_r <= 1'b0;

      // Close a truncated sector with a start beat if none was sent, then a stop beat
      if (close_r != CLOSE_NONE) begin
        out_valid_r <= 1'b1;
        out_first_r <= close_r == CLOSE_BOTH;
        out_last_r <= close_r == CLOSE_STOP;
        close_r <= (close_r == CLOSE_BOTH) ? CLOSE_STOP : CLOSE_NONE;
      end

      if (s3_valid_r) begin
        if (s3_mark_r.start) begin
          // Start a new gate, closing any sector the previous gate left open
          state_r <= s3_mark_r.stop ? ST_IDLE : ST_HUNT;
          tag_r <= s3_mark_r.tag;
          record_r <= s3_mark_r.record;
          emitting_r <= 1'b0;
          trunc_r <= state_r == ST_SYNC;
          nosync_r <= state_r == ST_HUNT || own_event;
          if (state_r == ST_SYNC) begin
            close_r <= emitting_r ? CLOSE_STOP : CLOSE_BOTH;
          end

          // Report a gate that also ends here after the previous gate's event
          nosync_next_r <= whole_gate && gate_open;
        end else if (s3_mark_r.stop) begin
          // End the gate
          state_r <= ST_IDLE;
          emitting_r <= 1'b0;
          trunc_r <= state_r == ST_SYNC;
          nosync_r <= state_r == ST_HUNT;
          if (state_r == ST_SYNC) begin
            close_r <= emitting_r ? CLOSE_STOP : CLOSE_BOTH;
          end
        end else if (take1 || take2) begin
          // Take or replace the candidate, restarting the codeword
          logic [POS_W-1:0] start;
          start = take1 ? pos1 + offset1_r : pos2 + POS_W'(1);
          sync_r  <= state_r == ST_HUNT;
          state_r <= ST_SYNC;
          kind2_r <= take2;
          best_r  <= take1 ? dist1_r : dist2_r;
          if (state_r == ST_HUNT) begin
            tent_end_r <= take1 ? pos1 + tent1_r : pos2 + tent2_r;
          end
          cw_start_r <= start;
          shift_r <= (start[2:0] == 3'd0) ? 4'd8 : {1'b0, start[2:0]};
          emitting_r <= 1'b0;
          sent_r <= '0;
        end else if (state_r == ST_HUNT && closed) begin
          // Close the window with no match
          state_r  <= ST_DONE;
          nosync_r <= 1'b1;
        end else if (state_r == ST_SYNC && (emitting_r || emit_pos == cw_start_r)) begin
          // Emit the next codeword beat, then the pad beat
          out_valid_r <= 1'b1;
          out_first_r <= !emitting_r;
          out_last_r <= sent_r == nbeats_r;
          out_lane_r <= shifted;
          emitting_r <= 1'b1;
          sent_r <= sent_r + 1'b1;
          if (sent_r == nbeats_r) begin
            state_r <= ST_DONE;
            emitting_r <= 1'b0;
            done_r <= 1'b1;
          end
        end
      end

      // Follow the previous gate's event with the whole gate's own
      if (nosync_next_r) begin
        nosync_r <= 1'b1;
      end
    end
  end

  // Drive the outputs
  assign o_valid  = out_valid_r;
  assign o_first  = out_first_r;
  assign o_last   = out_last_r;
  assign o_sync   = sync_r;
  assign o_nosync = nosync_r;
  assign o_trunc  = trunc_r;
  assign o_done   = done_r;
  assign o_tag    = event_tag_r;
  assign o_record = event_record_r;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      o_y[l] = out_lane_r[l].y;
      o_erase[l] = out_lane_r[l].erase;
      for (int r = 0; r < READERS; r++) begin
        o_x[r][l] = out_lane_r[l].x[r];
      end
    end
  end

  // Keep fields used only by the write path or by the derived constants
  logic unused_fields;
  assign unused_fields = ^{cur_r, i_zrow.set, s1_mark_r.set, s3_mark_r.set, s1_mark_r.record};

`ifndef SYNTHESIS
  // Check that codeword beats come only inside a synced sector
  a_emit_synced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(
      state_r == ST_SYNC || close_r != CLOSE_NONE
  ));

  // Check that exactly one outcome leaves per sector event
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_sync, o_nosync, o_done}));

  // Check that the gate's stop comes before the next start, in an earlier beat or ahead of it
  a_stop_before_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (s3_valid_r && s3_mark_r.start) |-> state_r
      inside {ST_IDLE, ST_DONE} || s3_mark_r.prior_stop);

  // Check that a gate ending in its start beat reports no sync with its own tag
  a_whole_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) whole_gate |=> nosync_next_r || (o_nosync
      && o_tag == tag_r && o_record == record_r));

  a_whole_gate_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) nosync_next_r |=> o_nosync && !o_trunc
      && o_tag == tag_r && o_record == record_r);
`endif

endmodule
