// Write path

module mk_wpath
  import mk_pkg::*;
  import mk_wpath_pkg::*;
#(
    parameter int Z = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    // Gate events
    input logic             i_start,
    input logic             i_stop,
    input logic             i_ignore,
    input logic [SET_W-1:0] i_set,
    input logic [TAG_W-1:0] i_tag,

    // Zone rows
    input zrow_t i_zrow,

    // Code from the loader
    input logic               i_enc_we,
    input logic [  NNZ_W-1:0] i_enc_addr,
    input logic [       16:0] i_enc_entry,
    input logic [LAYER_W-1:0] i_code_mb,
    input logic [  COL_W-1:0] i_code_nb,
    input logic [SHIFT_W-1:0] i_code_x,
    input logic [LAYER_W-1:0] i_code_m,

    // Write stream
    input  logic              i_ws_tvalid,
    output logic              o_ws_tready,
    input  logic [DATA_W-1:0] i_ws_tdata,
    input  logic [ TAG_W-1:0] i_ws_tuser,
    input  logic              i_ws_tlast,

    // Writer driver
    output logic                              o_wr_enable,
    output logic [  LANES-1:0]                o_wr_bits,
    output logic [COUNT_W-1:0]                o_wr_count,
    output logic [  LANES-1:0][PRECOMP_W-1:0] o_wr_precomp,

    // Write status
    output logic          o_status_valid,
    output write_status_t o_status,

    output logic o_busy,
    output logic o_dropped
);

  localparam int MEDIA_STAGES = 4;
  localparam int MEDIA_WAIT = LEAD - MEDIA_STAGES - 1;
  localparam int WAIT_W = $clog2(LEAD);
  localparam logic [ZROW_IDX_W-1:0] ROW_LAUNCH = ZROW_IDX_W'(ZROW_WRITE);
  localparam logic [POS_W-1:0] PAYLOAD_LEN = POS_W'(PAYLOAD_BITS);

  // Sector control
  logic                                            drop;
  logic                                            start;
  logic                                            armed_r;
  logic                                            active_r;
  logic       [          SET_W-1:0]                set_r;
  logic                                            launch;
  logic                                            kill;
  logic                                            sector_end;
  logic                                            media_pending_r;
  logic       [         WAIT_W-1:0]                media_wait_r;
  logic                                            media_start;

  // Zone fields
  logic       [        RATIO_W-1:0]                ratio_r;
  logic       [         LFSR_W-1:0]                seed_r;
  logic       [PRECOMP_ENTRIES-1:0][PRECOMP_W-1:0] precomp_r;
  format_t                                         format_r;
  logic       [        LAYER_W-1:0]                mb_r;
  enc_entry_t                                      enc_entry;

  // Field boundaries
  logic       [          POS_W-1:0]                sm1_start_r;
  logic       [          POS_W-1:0]                gap_start_r;
  logic       [          POS_W-1:0]                sm2_start_r;
  logic       [          POS_W-1:0]                code_start_r;
  logic       [          POS_W-1:0]                pad_start_r;
  logic       [          POS_W-1:0]                length_r;
  logic       [          POS_W-1:0]                marks_len_r;
  logic       [          POS_W-1:0]                code_len_r;

  // Intake timing
  logic                                            lead_valid;
  logic       [        COUNT_W-1:0]                lead_count;
  logic       [          POS_W-1:0]                lead_pos;
  logic       [          POS_W-1:0]                lead_end;
  logic                                            lead_last;
  logic       [          POS_W-1:0]                boundary_r;
  logic       [         BEAT_W-1:0]                due_count_r;
  logic                                            due;

  // Payload words
  logic                                            word_valid;
  logic       [         DATA_W-1:0]                word;
  logic                                            missing;
  logic                                            crc_feed_r;
  logic       [          CRC_W-1:0]                crc;
  logic                                            scramble_valid;
  logic       [         DATA_W-1:0]                scramble_in;
  logic                                            scrambled_valid;
  logic       [         DATA_W-1:0]                scrambled;
  logic       [      TX_WORD_W-1:0]                scrambled_index_r;
  logic                                            scrambled_live;
  logic                                            payload_valid;
  logic                                            crc_word_valid;

  // Media
  logic                                            media_valid;
  logic       [        COUNT_W-1:0]                media_count;
  logic       [          POS_W-1:0]                media_pos;
  logic       [          POS_W-1:0]                media_end;
  logic                                            media_last;
  logic                                            bits_valid;
  logic       [        COUNT_W-1:0]                bits_count;
  logic       [          LANES-1:0]                bits;
  logic                                            bits_last;
  logic                                            parity_ready;
  logic                                            parity_re;
  logic       [        LAYER_W-1:0]                parity_index;
  logic       [              Z-1:0]                parity;

  // Keep the used fields of a list entry
  assign enc_entry = '{
          last: i_enc_entry[16],
          shift: i_enc_entry[15:8],
          layer: i_enc_entry[LAYER_W-1:0]
      };

  // Start only gates that the intake keeps
  assign start = i_start && !drop;

  // Launch with row 26 in cycle t + 28, which puts the first media cycle at t + 94
  assign launch = armed_r && i_zrow.valid && (i_zrow.index == ROW_LAUNCH);
  assign kill = i_stop && active_r && !sector_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r         <= 1'b0;
      active_r        <= 1'b0;
      media_pending_r <= 1'b0;
      media_wait_r    <= '0;
    end else begin
      if (start) begin
        armed_r  <= 1'b1;
        active_r <= 1'b1;
      end else begin
        if (launch || kill) begin
          armed_r <= 1'b0;
        end
        if (kill || sector_end) begin
          active_r <= 1'b0;
        end
      end
      if (kill) begin
        media_pending_r <= 1'b0;
      end else if (launch) begin
        media_pending_r <= 1'b1;
        media_wait_r    <= WAIT_W'(MEDIA_WAIT);
      end else if (media_pending_r) begin
        media_wait_r <= media_wait_r - 1'b1;
        if (media_wait_r == '0) begin
          media_pending_r <= 1'b0;
        end
      end
    end
  end

  assign media_start = media_pending_r && (media_wait_r == '0) && !kill;

  // Capture the rows of the gate's set
  always_ff @(posedge i_clk) begin
    if (start) begin
      set_r <= i_set;
      mb_r  <= i_code_mb;
    end
    if (armed_r && i_zrow.valid) begin
      case (int'(i_zrow.index))
        ZROW_ITR: begin
          if (i_zrow.data[RATIO_W-1:0] < RATIO_MIN) begin
            ratio_r <= RATIO_MIN;
          end else if (i_zrow.data[RATIO_W-1:0] > RATIO_MAX) begin
            ratio_r <= RATIO_MAX;
          end else begin
            ratio_r <= i_zrow.data[RATIO_W-1:0];
          end
        end
        ZROW_FRAME: begin
          format_r.pre_len     <= i_zrow.data[11:0];
          format_r.sm1_len     <= i_zrow.data[21:16];
          format_r.gap_len     <= i_zrow.data[31:24];
          format_r.sm1_pattern <= i_zrow.data[63:32];
          format_r.pad_len     <= i_zrow.data[71:64];
          format_r.pad_pattern <= i_zrow.data[95:80];
        end
        ZROW_MARKS: begin
          format_r.sm2_len     <= i_zrow.data[5:0];
          format_r.sm2_en      <= i_zrow.data[7];
          format_r.sm2_pattern <= i_zrow.data[63:32];
        end
        ZROW_BACK: seed_r <= i_zrow.data[LFSR_W-1:0];
        ZROW_WRITE: precomp_r <= i_zrow.data[PRECOMP_ENTRIES*PRECOMP_W-1:0];
        default: ;
      endcase
    end
  end

  // Add up the field boundaries over three cycles, long before launch
  always_ff @(posedge i_clk) begin
    marks_len_r  <= POS_W'(format_r.gap_len) + (format_r.sm2_en ? POS_W'(format_r.sm2_len) : '0);
    code_len_r   <= PAYLOAD_LEN + (POS_W'(mb_r) << $clog2(Z));
    sm1_start_r  <= POS_W'(format_r.pre_len);
    gap_start_r  <= POS_W'(format_r.pre_len) + POS_W'(format_r.sm1_len);
    sm2_start_r  <= gap_start_r + POS_W'(format_r.gap_len);
    code_start_r <= gap_start_r + marks_len_r;
    pad_start_r  <= code_start_r + code_len_r;
    length_r     <= pad_start_r + POS_W'(format_r.pad_len);
  end

  // Run the intake copy of the bit rate 64 cycles ahead
  mk_wpath_rate u_lead_rate (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (launch),
      .i_kill  (kill),
      .i_ratio (ratio_r),
      .i_length(length_r),
      .o_valid (lead_valid),
      .o_count (lead_count),
      .o_pos   (lead_pos),
      .o_end   (lead_end),
      .o_last  (lead_last)
  );

  // Mark a word due when the lead cycle reaches its first bit
  assign due = lead_valid && active_r && !kill && (due_count_r < BEAT_W'(DATA_BEATS)) && (boundary_r < lead_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      boundary_r  <= '0;
      due_count_r <= BEAT_W'(DATA_BEATS);
    end else if (launch) begin
      boundary_r  <= code_start_r;
      due_count_r <= '0;
    end else if (due) begin
      boundary_r  <= boundary_r + POS_W'(DATA_W);
      due_count_r <= due_count_r + 1'b1;
    end
  end

  mk_wpath_intake u_intake (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_ignore      (i_ignore),
      .i_tag         (i_tag),
      .o_drop        (drop),
      .o_dropped     (o_dropped),
      .i_due         (due),
      .i_kill        (kill),
      .i_end         (sector_end),
      .i_ws_tvalid   (i_ws_tvalid),
      .o_ws_tready   (o_ws_tready),
      .i_ws_tdata    (i_ws_tdata),
      .i_ws_tuser    (i_ws_tuser),
      .i_ws_tlast    (i_ws_tlast),
      .o_word_valid  (word_valid),
      .o_word        (word),
      .o_missing     (missing),
      .o_status_valid(o_status_valid),
      .o_status      (o_status),
      .o_busy        (o_busy)
  );

  // Check and scramble the payload
  mk_wpath_crc u_crc (
      .i_clk  (i_clk),
      .i_init (launch),
      .i_valid(word_valid),
      .i_data (word),
      .o_crc  (crc)
  );

  // Follow the last word with the CRC, inverted when a word was missing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill) begin
      crc_feed_r <= 1'b0;
    end else begin
      crc_feed_r <= word_valid && (due_count_r == BEAT_W'(DATA_BEATS));
    end
  end

  assign scramble_valid = word_valid || crc_feed_r;
  assign scramble_in = crc_feed_r ? DATA_W'(crc ^ {CRC_W{missing}}) : word;

  mk_wpath_scrambler u_scrambler (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (launch),
      .i_seed (seed_r),
      .i_valid(scramble_valid),
      .i_data (scramble_in),
      .o_valid(scrambled_valid),
      .o_data (scrambled)
  );

  always_ff @(posedge i_clk) begin
    if (launch) begin
      scrambled_index_r <= '0;
    end else if (scrambled_valid) begin
      scrambled_index_r <= scrambled_index_r + 1'b1;
    end
  end

  // Drop words still in the scrambler when the gate fell early
  assign scrambled_live = scrambled_valid && active_r;
  assign payload_valid  = scrambled_live && (scrambled_index_r < TX_WORD_W'(DATA_BEATS));
  assign crc_word_valid = scrambled_live && (scrambled_index_r == TX_WORD_W'(DATA_BEATS));

  // Encode as the words pass
  mk_wpath_encoder #(
      .Z(Z)
  ) u_encoder (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (launch),
      .i_kill        (kill),
      .i_mb          (mb_r),
      .i_x           (i_code_x),
      .i_m           (i_code_m),
      .i_word_valid  (scrambled_live),
      .i_word        (scrambled),
      .i_enc_we      (i_enc_we),
      .i_enc_addr    (i_enc_addr),
      .i_enc_entry   (enc_entry),
      .o_parity_ready(parity_ready),
      .i_parity_re   (parity_re),
      .i_parity_index(parity_index),
      .o_parity      (parity)
  );

  // Run the media copy of the bit rate
  mk_wpath_rate u_media_rate (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (media_start),
      .i_kill  (kill),
      .i_ratio (ratio_r),
      .i_length(length_r),
      .o_valid (media_valid),
      .o_count (media_count),
      .o_pos   (media_pos),
      .o_end   (media_end),
      .o_last  (media_last)
  );

  mk_wpath_media #(
      .Z(Z)
  ) u_media (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_setup       (launch),
      .i_kill        (kill),
      .i_sm1_pattern (format_r.sm1_pattern),
      .i_sm2_pattern (format_r.sm2_pattern),
      .i_pad_pattern (format_r.pad_pattern),
      .i_sm1_start   (sm1_start_r),
      .i_gap_start   (gap_start_r),
      .i_sm2_start   (sm2_start_r),
      .i_code_start  (code_start_r),
      .i_pad_start   (pad_start_r),
      .i_mb          (mb_r),
      .i_valid       (media_valid),
      .i_count       (media_count),
      .i_pos         (media_pos),
      .i_last        (media_last),
      .i_word_valid  (payload_valid),
      .i_word_index  (scrambled_index_r),
      .i_word        (scrambled),
      .i_crc_valid   (crc_word_valid),
      .i_crc         (scrambled[CRC_W-1:0]),
      .i_parity_ready(parity_ready),
      .o_parity_re   (parity_re),
      .o_parity_index(parity_index),
      .i_parity      (parity),
      .o_valid       (bits_valid),
      .o_count       (bits_count),
      .o_bits        (bits),
      .o_last        (bits_last)
  );

  mk_wpath_precomp u_precomp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_setup     (media_start),
      .i_kill      (kill),
      .i_table     (precomp_r),
      .i_valid     (bits_valid),
      .i_count     (bits_count),
      .i_bits      (bits),
      .i_last      (bits_last),
      .o_wr_enable (o_wr_enable),
      .o_wr_bits   (o_wr_bits),
      .o_wr_count  (o_wr_count),
      .o_wr_precomp(o_wr_precomp),
      .o_end       (sector_end)
  );

`ifndef SYNTHESIS
  a_one_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !active_r);
  a_rows_of_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (armed_r && i_zrow.valid) |-> (i_zrow.set == set_r));
  a_code_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    launch |-> (int'(i_code_nb) - int'(mb_r) >= INFO_COLUMNS && int'(i_code_m) > 0 && i_code_m < mb_r - 1'b1));
  a_entry_zero_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enc_we |-> (i_enc_entry[7:5] == '0));
  a_lead_matches_media :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    media_valid |-> (media_end - POS_W'(media_count) == media_pos));
  a_due_inside_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    due |-> (boundary_r >= lead_pos && lead_end == lead_pos + POS_W'(lead_count)));
  a_words_due_before_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (lead_valid && lead_last && active_r) |-> (due_count_r == BEAT_W'(DATA_BEATS)));
`endif

endmodule
