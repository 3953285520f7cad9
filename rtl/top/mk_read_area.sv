// Parameter area capture and writer

module mk_read_area
  import mk_pkg::*;
  import mk_slot_pkg::*;
  import mk_det_pkg::det_param_t;
#(
    parameter  int READERS = 1,
    parameter  int RECORDS = 16,
    parameter  int BUFFERS = 10,
    localparam int REC_W   = $clog2(RECORDS),
    localparam int BUF_W   = $clog2(BUFFERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Zone broadcast and the admitted gate
    input  zrow_t              i_zrow,
    input  logic               i_gate_mark,
    input  logic               i_gate_admit,
    input  logic  [ REC_W-1:0] i_gate_record,
    input  logic  [ SET_W-1:0] i_gate_set,
    input  logic  [ TAG_W-1:0] i_gate_tag,
    output logic  [ZROW_W-1:0] o_back_row,

    // Framed beats and the zone values of the gate
    input logic       i_cw_valid,
    input logic       i_cw_first,
    input logic       i_cw_last,
    input det_param_t i_det_param,

    // Adapted captures
    input logic i_eq_cap_valid,
    input logic [RECORD_W-1:0] i_eq_cap_record,
    input logic [READERS-1:0][mk_eq_pkg::TAPS-1:0][mk_eq_pkg::TAP_W-1:0] i_eq_cap_taps,
    input logic [mk_eq_pkg::TARGET_W-1:0] i_eq_cap_g1,
    input logic [mk_eq_pkg::TARGET_W-1:0] i_eq_cap_g2,
    input logic [RECORD_W-1:0] i_det_cap_record,
    input logic [ZROW_DET_ROWS-1:0][ZROW_W-1:0] i_det_cap_rows,

    // Line end and the scheduler's area request
    input logic             i_line_end,
    input logic [REC_W-1:0] i_line_end_record,
    input logic             i_param_valid,
    input logic [REC_W-1:0] i_param_record,
    input logic [BUF_W-1:0] i_param_buffer,

    // Area write to the slot store
    output logic                   o_area_valid,
    output logic [      REC_W-1:0] o_area_record,
    output logic [      BUF_W-1:0] o_area_buffer,
    output logic [AREA_ADDR_W-1:0] o_area_word,
    output logic [AREA_WORD_W-1:0] o_area_data,
    output logic                   o_area_done,
    output logic [      REC_W-1:0] o_area_done_record
);

  localparam int BACK_ROWS = 2;
  localparam int TAPS = 16;
  localparam int TAP_W = 12;
  localparam int CAPTURE_DEPTH = 4;
  localparam int FIRST_COND_WORD = 3;
  localparam int TARGET_W = mk_eq_pkg::TARGET_W;
  localparam int EQ_TAPS_W = READERS * TAPS * TAP_W;
  localparam int EQ_CAP_W = RECORD_W + 2 * TARGET_W + EQ_TAPS_W;

  // Equalizer captures kept per record until the record's line end
  logic [EQ_CAP_W-1:0] eq_cap_in;
  logic [EQ_CAP_W-1:0] eq_cap_out;
  logic [EQ_CAP_W-1:0] eq_cap_r;
  logic [EQ_CAP_W-1:0] eq_cap;
  logic [RECORD_W-1:0] eq_cap_record;
  logic [READERS-1:0][TAPS-1:0][TAP_W-1:0] eq_cap_taps;
  logic [TARGET_W-1:0] eq_cap_g1;
  logic [TARGET_W-1:0] eq_cap_g2;

  // Head and pad fields of the sector in framing, queued to the area write
  det_param_t sector_det_r;
  capture_t capture_in;
  capture_t capture;
  logic capture_push;
  logic capture_pop;
  logic capture_valid;
  logic capture_room;
  logic [$clog2(CAPTURE_DEPTH+1)-1:0] capture_level;

  // Back-end fields kept per record from the gate's broadcast
  logic [BACK_ROWS-1:0][ZROW_W-1:0] back_rows;
  logic [SET_W-1:0] back_set;
  logic bcast_armed_r;
  logic [REC_W-1:0] bcast_record_r;
  param_t [RECORDS-1:0] record_param_r;

  // Area writer
  logic line_end_r;
  logic area_busy_r;
  logic [AREA_ADDR_W-1:0] area_word_r;
  logic [REC_W-1:0] area_record_r;
  logic [BUF_W-1:0] area_buffer_r;
  area_t area_image;
  logic [AREA_WORDS-1:0][AREA_WORD_W-1:0] area_words;


  // Hold the detector parameters of the sector in framing
  always_ff @(posedge i_clk) begin
    if (i_cw_valid && i_cw_first) begin
      sector_det_r <= i_det_param;
    end
  end

  // Queue the head and pad fields as the sector's stop beat leaves framing
  always_comb begin
    capture_in.head_known = sector_det_r.head_known;
    capture_in.pad_known = sector_det_r.pad_known;
    capture_in.head = sector_det_r.head;
    capture_in.pad = sector_det_r.pad;
  end

  assign capture_push = i_cw_valid && i_cw_last;

  mk_fifo #(
      .WIDTH($bits(capture_t)),
      .DEPTH(CAPTURE_DEPTH)
  ) u_captures (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(capture_push),
      .o_ready(capture_room),
      .i_data (capture_in),
      .o_valid(capture_valid),
      .i_ready(capture_pop),
      .o_data (capture),
      .o_level(capture_level)
  );

  // Keep every gate's equalizer capture by record, because a later gate can close at the
  // equalizer before this sector's line end
  assign eq_cap_in = {i_eq_cap_record, i_eq_cap_g2, i_eq_cap_g1, i_eq_cap_taps};

  mk_ram_1r1w #(
      .WIDTH(EQ_CAP_W),
      .DEPTH(RECORDS)
  ) u_eq_captures (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_eq_cap_valid),
      .i_waddr(REC_W'(i_eq_cap_record)),
      .i_wdata(eq_cap_in),
      .i_re   (i_line_end),
      .i_raddr(i_line_end_record),
      .o_rdata(eq_cap_out)
  );

  // Keep the capture read at the line end for the whole area write. The store's output is valid
  // only in the cycle after the read, in which the capture passes straight through.
  always_ff @(posedge i_clk) begin
    if (line_end_r) begin
      eq_cap_r <= eq_cap_out;
    end
  end

  assign eq_cap = line_end_r ? eq_cap_out : eq_cap_r;
  assign {eq_cap_record, eq_cap_g2, eq_cap_g1, eq_cap_taps} = eq_cap;

  // Keep each record's back-end fields from its gate's broadcast
  mk_zone_hold #(
      .ROW_FIRST(ZROW_BACK),
      .ROWS     (BACK_ROWS)
  ) u_back_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_zrow (i_zrow),
      .i_mark (i_gate_mark),
      .o_rows (back_rows),
      .o_set  (back_set)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bcast_armed_r  <= 1'b0;
      bcast_record_r <= '0;
    end else if (i_gate_admit) begin
      bcast_armed_r  <= 1'b1;
      bcast_record_r <= i_gate_record;
    end else if (i_zrow.valid && i_zrow.index == ZROW_IDX_W'(ZROW_BACK + BACK_ROWS - 1)) begin
      bcast_armed_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_zrow.valid && bcast_armed_r) begin
      if (i_zrow.index == ZROW_IDX_W'(ZROW_BACK)) begin
        record_param_r[bcast_record_r].seed <= i_zrow.data[15:0];
      end
      if (i_zrow.index == ZROW_IDX_W'(ZROW_BACK + 1)) begin
        record_param_r[bcast_record_r].iteration_limit <= i_zrow.data[7:0];
        record_param_r[bcast_record_r].global_limit <= i_zrow.data[78:76];
      end
    end
    if (i_gate_admit) begin
      record_param_r[i_gate_record].set <= i_gate_set;
      record_param_r[i_gate_record].tag <= i_gate_tag;
    end
  end

  // Write the area from the captures and the gate's back-end fields, one word per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_end_r <= 1'b0;
      area_busy_r <= 1'b0;
      area_word_r <= '0;
      area_record_r <= '0;
      area_buffer_r <= '0;
    end else begin
      line_end_r <= i_line_end;
      if (i_param_valid) begin
        area_busy_r   <= 1'b1;
        area_word_r   <= AREA_ADDR_W'(1);
        area_record_r <= i_param_record;
        area_buffer_r <= i_param_buffer;
      end else if (area_busy_r) begin
        area_word_r <= area_word_r + 1'b1;
        if (o_area_done) area_busy_r <= 1'b0;
      end
    end
  end

  always_comb begin
    area_image = '0;
    area_image.seed = record_param_r[o_area_record].seed;
    area_image.iteration_limit = record_param_r[o_area_record].iteration_limit;
    area_image.global_limit = record_param_r[o_area_record].global_limit;
    area_image.set = record_param_r[o_area_record].set;
    area_image.tag = record_param_r[o_area_record].tag;
    area_image.head_known = capture.head_known;
    area_image.pad_known = capture.pad_known;
    area_image.head = capture.head;
    area_image.pad = capture.pad;

    // Take the adapted values the equalizer and the detector adaptation captured for the sector
    for (int r = 0; r < READERS; r++) begin
      area_image.taps[r] = eq_cap_taps[r];
    end
    area_image.g1   = eq_cap_g1;
    area_image.g2   = eq_cap_g2;
    area_image.cond = i_det_cap_rows;
  end

  assign o_area_record = i_param_valid ? i_param_record : area_record_r;
  assign o_area_buffer = i_param_valid ? i_param_buffer : area_buffer_r;
  assign o_area_word = i_param_valid ? '0 : area_word_r;
  assign area_words = area_image;
  assign o_area_valid = i_param_valid || area_busy_r;
  assign o_area_done = area_busy_r && area_word_r == AREA_ADDR_W'(AREA_WORDS - 1);

  // Drop the capture after its area is written, or at once for a line end without a request
  assign capture_pop = o_area_done || (line_end_r && !i_param_valid);

  assign o_area_data = area_words[o_area_word];
  assign o_area_done_record = area_record_r;
  assign o_back_row = back_rows[1];

  // Leave the fields the area does not take unused
  logic unused_capture;
  assign unused_capture = ^{capture_level, back_set, back_rows[0], sector_det_r.g1, sector_det_r.g2,
                            sector_det_r.cond};

`ifndef SYNTHESIS
  logic [RECORDS-1:0] eq_cap_ready_r;
  logic line_cap_ready_r;

  // Track which records hold a capture of their current gate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eq_cap_ready_r   <= '0;
      line_cap_ready_r <= 1'b0;
    end else begin
      if (i_gate_admit) begin
        eq_cap_ready_r[i_gate_record] <= 1'b0;
      end
      if (i_eq_cap_valid) begin
        eq_cap_ready_r[REC_W'(i_eq_cap_record)] <= 1'b1;
      end
      if (i_line_end) begin
        line_cap_ready_r <= eq_cap_ready_r[i_line_end_record];
      end
    end
  end

  // Check that both adapted captures belong to the sector whose parameter area is written. The
  // equalizer's capture comes at its gate's close or at the request two cycles before the line
  // end, and the detector's capture is complete by the first condition word.
  a_eq_capture_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_area_valid && o_area_word <= AREA_ADDR_W'(FIRST_COND_WORD - 1)
      |-> eq_cap_record == RECORD_W'(o_area_record));
  a_eq_capture_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_param_valid |-> line_cap_ready_r);
  a_det_capture_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_area_valid && o_area_word >= AREA_ADDR_W'(FIRST_COND_WORD)
      |-> i_det_cap_record == RECORD_W'(o_area_record));

  // Check that the capture queue never overflows and meets every line end
  a_capture_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture_push |-> capture_room);
  a_capture_line_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_line_end |-> capture_valid);

  // Check that an area write ends before the next line end
  a_area_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_line_end |-> !area_busy_r);
`endif

endmodule
