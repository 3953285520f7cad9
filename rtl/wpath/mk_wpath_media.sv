// Media bit sequencer

module mk_wpath_media
  import mk_pkg::*;
  import mk_wpath_pkg::*;
#(
    parameter int Z = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    // Sector setup and abort
    input logic               i_setup,
    input logic               i_kill,
    input logic [ MARK_W-1:0] i_sm1_pattern,
    input logic [ MARK_W-1:0] i_sm2_pattern,
    input logic [  PAD_W-1:0] i_pad_pattern,
    input logic [  POS_W-1:0] i_sm1_start,
    input logic [  POS_W-1:0] i_gap_start,
    input logic [  POS_W-1:0] i_sm2_start,
    input logic [  POS_W-1:0] i_code_start,
    input logic [  POS_W-1:0] i_pad_start,
    input logic [LAYER_W-1:0] i_mb,

    // Bits of one sector cycle from the rate accumulator
    input logic               i_valid,
    input logic [COUNT_W-1:0] i_count,
    input logic [  POS_W-1:0] i_pos,
    input logic               i_last,

    // Scrambled payload words and CRC
    input logic                 i_word_valid,
    input logic [TX_WORD_W-1:0] i_word_index,
    input logic [   DATA_W-1:0] i_word,
    input logic                 i_crc_valid,
    input logic [    CRC_W-1:0] i_crc,

    // Parity columns
    input  logic               i_parity_ready,
    output logic               o_parity_re,
    output logic [LAYER_W-1:0] o_parity_index,
    input  logic [      Z-1:0] i_parity,

    // Sector bits in order
    output logic               o_valid,
    output logic [COUNT_W-1:0] o_count,
    output logic [  LANES-1:0] o_bits,
    output logic               o_last
);

  localparam int WINDOW_WORDS = 3;
  localparam int CODE_IDX_W = 7;
  localparam int MARK_IDX_W = 5;
  localparam int PAD_IDX_W = 4;
  localparam int PARITY_WORDS = Z / DATA_W;
  localparam int HALF_W = DATA_W / 2;
  localparam logic [TX_WORD_W-1:0] FIRST_PARITY_WORD = TX_WORD_W'(DATA_BEATS);

  // Sector fields
  logic [      MARK_W-1:0]                 sm1_pattern_r;
  logic [      MARK_W-1:0]                 sm2_pattern_r;
  logic [       PAD_W-1:0]                 pad_pattern_r;
  logic [       POS_W-1:0]                 sm1_start_r;
  logic [       POS_W-1:0]                 gap_start_r;
  logic [       POS_W-1:0]                 sm2_start_r;
  logic [       POS_W-1:0]                 code_start_r;
  logic [       POS_W-1:0]                 pad_start_r;
  logic [     LAYER_W-1:0]                 mb_r;
  logic [   TX_WORD_W-1:0]                 tx_words_r;

  // Stage A, lane positions
  logic                                    a_valid_r;
  logic [     COUNT_W-1:0]                 a_count_r;
  logic                                    a_last_r;
  logic [       LANES-1:0][     POS_W-1:0] a_pos_r;
  logic [   TX_WORD_W-1:0]                 a_base_r;
  logic [       POS_W-1:0]                 code_offset;

  // Stage B, field bits and codeword indices
  logic                                    b_valid_r;
  logic [     COUNT_W-1:0]                 b_count_r;
  logic                                    b_last_r;
  logic [       LANES-1:0]                 b_code_r;
  logic [       LANES-1:0]                 b_bit_r;
  logic [       LANES-1:0][CODE_IDX_W-1:0] b_index_r;
  logic [       LANES-1:0]                 lane_code;
  logic [       LANES-1:0]                 lane_bit;
  logic [       LANES-1:0][CODE_IDX_W-1:0] lane_index;

  // Codeword window, words base to base + 2
  logic [   TX_WORD_W-1:0]                 base_r;
  logic [WINDOW_WORDS-1:0][    DATA_W-1:0] slot_r;
  logic [WINDOW_WORDS-1:0]                 slot_valid_r;
  logic [WINDOW_WORDS-1:0][    DATA_W-1:0] slot_shift;
  logic [WINDOW_WORDS-1:0]                 slot_valid_shift;
  logic                                    advance;
  logic [   TX_WORD_W-1:0]                 fetch_r;
  logic                                    fetch;
  logic                                    fetch_parity;
  logic                                    reply_valid_r;
  logic                                    reply_parity_r;
  logic [   TX_WORD_W-1:0]                 reply_index_r;
  logic [      DATA_W-1:0]                 reply_parity_word_r;
  logic [      DATA_W-1:0]                 reply_word;
  logic [   TX_WORD_W-1:0]                 reply_slot;
  logic [    2*DATA_W-1:0]                 window;

  // Payload word buffer
  logic [   TX_WORD_W-1:0]                 words_written_r;
  logic [      DATA_W-1:0]                 buffer_data;

  // Parity serializer
  logic [       CRC_W-1:0]                 crc_r;
  logic                                    crc_valid_r;
  logic [           Z-1:0]                 row0_r;
  logic [           Z-1:0]                 row1_r;
  logic [     LAYER_W-1:0]                 row_next_r;
  logic [             1:0]                 row_load_r;
  logic                                    row_reply_r;
  logic                                    rows_ready_r;
  logic                                    first_parity_r;
  logic [             1:0]                 part_r;
  logic [      DATA_W-1:0]                 parity_word;
  logic [         2*Z-1:0]                 rows;

  // Keep the sector fields
  always_ff @(posedge i_clk) begin
    if (i_setup) begin
      sm1_pattern_r <= i_sm1_pattern;
      sm2_pattern_r <= i_sm2_pattern;
      pad_pattern_r <= i_pad_pattern;
      sm1_start_r <= i_sm1_start;
      gap_start_r <= i_gap_start;
      sm2_start_r <= i_sm2_start;
      code_start_r <= i_code_start;
      pad_start_r <= i_pad_start;
      mb_r <= i_mb;
      tx_words_r <= TX_WORD_W'((POS_W'(PAYLOAD_BITS + DATA_W - 1) + (POS_W'(i_mb) << $clog2(
          Z
      ))) >> $clog2(
          DATA_W
      ));
    end
  end

  // Stage A, place the lanes
  assign code_offset = i_pos - code_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    a_count_r <= i_count;
    a_last_r  <= i_last;
    for (int j = 0; j < LANES; j++) begin
      a_pos_r[j] <= i_pos + POS_W'(j);
    end
    a_base_r <= (i_pos < code_start_r) ? '0 : TX_WORD_W'(code_offset >> $clog2(DATA_W));
  end

  // Stage B, choose each lane's field
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      logic [POS_W-1:0] pos;
      logic [MARK_IDX_W-1:0] sm1_index;
      logic [MARK_IDX_W-1:0] sm2_index;
      logic [PAD_IDX_W-1:0] pad_index;
      logic gap_high;
      pos = a_pos_r[j];
      sm1_index = MARK_IDX_W'(pos - sm1_start_r);
      sm2_index = MARK_IDX_W'(pos - sm2_start_r);
      pad_index = PAD_IDX_W'(pos - pad_start_r);
      gap_high = 2'(pos - gap_start_r) >= 2'd2;
      lane_index[j] = CODE_IDX_W'(pos - code_start_r) - {a_base_r[0], 6'd0};
      lane_code[j] = 1'b0;
      if (pos < sm1_start_r) begin
        lane_bit[j] = !pos[1];
      end else if (pos < gap_start_r) begin
        lane_bit[j] = sm1_pattern_r[sm1_index];
      end else if (pos < sm2_start_r) begin
        lane_bit[j] = !gap_high;
      end else if (pos < code_start_r) begin
        lane_bit[j] = sm2_pattern_r[sm2_index];
      end else if (pos < pad_start_r) begin
        lane_bit[j]  = 1'b0;
        lane_code[j] = 1'b1;
      end else begin
        lane_bit[j] = pad_pattern_r[pad_index];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b_count_r <= a_count_r;
    b_last_r  <= a_last_r;
    b_code_r  <= lane_code;
    b_bit_r   <= lane_bit;
    b_index_r <= lane_index;
  end

  // Move the window as stage A's word base advances
  assign advance = a_valid_r && (a_base_r != base_r);

  always_comb begin
    slot_shift       = slot_r;
    slot_valid_shift = slot_valid_r;
    if (advance) begin
      slot_shift       = {DATA_W'(0), slot_r[WINDOW_WORDS-1:1]};
      slot_valid_shift = {1'b0, slot_valid_r[WINDOW_WORDS-1:1]};
    end
  end

  // Fetch the next codeword word into the window
  assign fetch_parity = (fetch_r >= FIRST_PARITY_WORD);
  assign fetch = !reply_valid_r && (fetch_r < tx_words_r) && (fetch_r < base_r + TX_WORD_W'(WINDOW_WORDS)) &&
      (fetch_parity ? (rows_ready_r && crc_valid_r) : (fetch_r < words_written_r));

  assign reply_word = reply_parity_r ? reply_parity_word_r : buffer_data;
  assign reply_slot = reply_index_r - base_r - TX_WORD_W'(advance);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill || i_setup) begin
      base_r        <= '0;
      slot_valid_r  <= '0;
      fetch_r       <= '0;
      reply_valid_r <= 1'b0;
    end else begin
      base_r        <= base_r + TX_WORD_W'(advance);
      slot_valid_r  <= slot_valid_shift;
      fetch_r       <= fetch_r + TX_WORD_W'(fetch);
      reply_valid_r <= fetch;
      if (reply_valid_r) begin
        slot_valid_r[reply_slot[1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    slot_r <= slot_shift;
    if (reply_valid_r) begin
      slot_r[reply_slot[1:0]] <= reply_word;
    end
    reply_parity_r <= fetch_parity;
    reply_index_r  <= fetch_r;
    if (fetch && fetch_parity) begin
      reply_parity_word_r <= parity_word;
    end
  end

  // Hold the scrambled payload until the media needs it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill || i_setup) begin
      words_written_r <= '0;
      crc_valid_r     <= 1'b0;
    end else begin
      words_written_r <= words_written_r + TX_WORD_W'(i_word_valid);
      if (i_crc_valid) begin
        crc_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_crc_valid) begin
      crc_r <= i_crc;
    end
  end

  mk_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(WORD_BUF_DEPTH)
  ) u_words (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_word_valid),
      .i_waddr(i_word_index[WORD_BUF_W-1:0]),
      .i_wdata(i_word),
      .i_re   (fetch && !fetch_parity),
      .i_raddr(fetch_r[WORD_BUF_W-1:0]),
      .o_rdata(buffer_data)
  );

  // Load two parity columns, then one more after every fourth word
  assign rows = {row1_r, row0_r};

  always_comb begin
    parity_word = rows[HALF_W+DATA_W*int'(part_r)+:DATA_W];
    if (first_parity_r) begin
      parity_word = {row0_r[HALF_W-1:0], crc_r};
    end
  end

  always_comb begin
    o_parity_re    = 1'b0;
    o_parity_index = row_next_r;
    if (i_parity_ready && row_load_r != '0 && row_next_r < mb_r) begin
      o_parity_re = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill || i_setup) begin
      row_next_r     <= '0;
      row_load_r     <= 2'd2;
      row_reply_r    <= 1'b0;
      rows_ready_r   <= 1'b0;
      first_parity_r <= 1'b1;
      part_r         <= '0;
    end else begin
      row_reply_r <= o_parity_re;
      if (o_parity_re) begin
        row_next_r <= row_next_r + 1'b1;
        row_load_r <= row_load_r - 1'b1;
      end else if (i_parity_ready && row_load_r != '0) begin
        row_load_r <= row_load_r - 1'b1;
      end
      if (row_reply_r && row_next_r == LAYER_W'(2)) begin
        rows_ready_r <= 1'b1;
      end
      if (fetch && fetch_parity) begin
        first_parity_r <= 1'b0;
        if (!first_parity_r) begin
          part_r <= part_r + 1'b1;
          if (part_r == 2'(PARITY_WORDS - 1)) begin
            row_load_r <= 2'd1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_reply_r) begin
      if (!rows_ready_r && row_next_r == LAYER_W'(1)) begin
        row0_r <= i_parity;
      end else begin
        row1_r <= i_parity;
      end
    end else if (fetch && fetch_parity && !first_parity_r && part_r == 2'(PARITY_WORDS - 1)) begin
      row0_r <= row1_r;
    end
  end

  // Stage C, take codeword lanes from the window
  assign window = {slot_r[1], slot_r[0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_count <= b_count_r;
    o_last  <= b_last_r;
    for (int j = 0; j < LANES; j++) begin
      o_bits[j] <= b_code_r[j] ? window[b_index_r[j]] : b_bit_r[j];
    end
  end

`ifndef SYNTHESIS
  logic [LANES-1:0] lane_starved;
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      lane_starved[j] = (j < int'(b_count_r)) && b_code_r[j] && !slot_valid_r[{1'b0, b_index_r[j][CODE_IDX_W-1]}];
    end
  end

  a_words_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_word_valid |-> (i_word_index == words_written_r && i_word_index < FIRST_PARITY_WORD));
  a_window_steps_by_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) advance |-> (a_base_r == base_r + 1'b1));
  a_window_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r |-> (lane_starved == '0));
  a_reply_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reply_valid_r |-> (reply_slot < TX_WORD_W'(WINDOW_WORDS)));
  a_parity_row_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fetch && fetch_parity && !first_parity_r && part_r == 2'(PARITY_WORDS - 1)) |-> !row_reply_r);
`endif

endmodule
