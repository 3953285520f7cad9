// Code list loader and checks

module mk_code_loader
  import mk_pkg::*;
  import mk_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Requests from the register file
    input  logic i_load,
    input  logic i_commit,
    input  logic i_busy,
    output logic o_load_refused,

    input logic               i_shape_we,
    input logic [LAYER_W-1:0] i_shape_mb,
    input logic [  COL_W-1:0] i_shape_nb,

    input logic               i_dec_we,
    input logic               i_enc_we,
    input logic [ENTRY_W-1:0] i_entry,

    // Load state
    output logic               o_loading,
    output logic               o_checking,
    output logic               o_started,
    output logic [  NNZ_W-1:0] o_dec_count,
    output logic [  NNZ_W-1:0] o_enc_count,
    output logic               o_valid,
    output logic [CHECK_W-1:0] o_error,

    // Code parameters
    output logic [LAYER_W-1:0] o_mb,
    output logic [  COL_W-1:0] o_nb,
    output logic [  COL_W-1:0] o_k,
    output logic [SHIFT_W-1:0] o_x,
    output logic [LAYER_W-1:0] o_m,

    // Code store writes
    output logic               o_dec_we,
    output logic [  NNZ_W-1:0] o_dec_addr,
    output logic [ENTRY_W-1:0] o_dec_entry,
    output logic               o_enc_we,
    output logic [  NNZ_W-1:0] o_enc_addr,
    output logic [ENTRY_W-1:0] o_enc_entry
);

  localparam int CNT_W = 3;
  localparam int LCNT_W = 8;
  localparam int RC_W = 12;
  localparam int COMMIT_STEPS = 7;
  localparam int STEP_W = 3;

  // Load control
  logic                                  load_ok;
  logic                                  loading_r;
  logic                                  checking_r;
  logic                                  started_r;
  logic                                  valid_r;
  logic [       CHECK_W-1:0]             error_r;
  logic [        STEP_W-1:0]             step_r;
  logic                                  refused_r;

  // Shape
  logic [       LAYER_W-1:0]             mb_r;
  logic [         COL_W-1:0]             nb_r;
  logic [         COL_W-1:0]             k_r;
  logic                                  shape_bad_r;
  logic [       SHIFT_W-1:0]             x_r;
  logic [       LAYER_W-1:0]             m_r;

  // Decoder list state
  logic [         NNZ_W-1:0]             dec_count_r;
  logic [       LAYER_W-1:0]             dec_layer_r;
  logic                                  dec_last_end_r;
  logic                                  dec_bad_r;
  logic                                  dup_r;
  logic [        NB_MAX-1:0]             seen_r;
  logic [LAYER_BLOCKS_W-1:0]             layer_blocks_r;
  logic                                  layer_long_r;

  // Encoder list state
  logic [         NNZ_W-1:0]             enc_count_r;
  logic [         COL_W-1:0]             enc_col_r;
  logic                                  enc_last_end_r;
  logic                                  enc_bad_r;

  // Block counts
  logic [        NB_MAX-1:0][ CNT_W-1:0] dec_col_cnt_r;
  logic [        NB_MAX-1:0][ CNT_W-1:0] enc_col_cnt_r;
  logic [        MB_MAX-1:0][LCNT_W-1:0] dec_layer_cnt_r;
  logic [        MB_MAX-1:0][LCNT_W-1:0] enc_layer_cnt_r;

  // Parity part state
  logic                                  parity_bad_r;
  logic                                  x_seen_r;
  logic                                  top_seen_r;
  logic                                  bottom_seen_r;
  logic                                  mid_seen_r;
  logic [        MB_MAX-1:0]             upper_seen_r;
  logic [        MB_MAX-1:0]             lower_seen_r;

  // Entry fields
  logic [         COL_W-1:0]             entry_col;
  logic [       SHIFT_W-1:0]             entry_shift;
  logic                                  entry_end;
  logic [       LAYER_W-1:0]             entry_layer;
  logic [         COL_W-1:0]             dec_col;
  logic [       LAYER_W-1:0]             dec_layer;
  logic                                  dec_info;
  logic                                  dec_parity;
  logic [         COL_W-1:0]             parity_j;
  logic                                  enc_info;
  logic                                  enc_zero_bad;
  logic [       ENTRY_W-1:0]             enc_store_entry;

  // Checksum pipeline
  logic                                  sum_valid_r;
  logic                                  sum_negate_r;
  logic [          RC_W-1:0]             sum_rc_r;
  logic [       SHIFT_W-1:0]             sum_shift_r;
  logic                                  part_valid_r;
  logic                                  part_negate_r;
  logic [              31:0]             part_low_r;
  logic [              31:0]             part_high_r;
  logic                                  prod_valid_r;
  logic                                  prod_negate_r;
  logic [              31:0]             prod_r;
  logic [              31:0]             checksum_r;
  logic [              19:0]             block_key;

  // Commit results
  logic [        NB_MAX-1:0]             weight_ok_r;
  logic [        NB_MAX-1:0]             col_match_r;
  logic [        MB_MAX-1:0]             layer_match_r;
  logic [          CHECKS:1]             check_ok_r;
  logic [       CHECK_W-1:0]             first_fail;

  assign load_ok = i_load && !i_busy;

  assign entry_col = i_entry[7:0];
  assign entry_shift = i_entry[15:8];
  assign entry_end = i_entry[ENTRY_END];
  assign entry_layer = i_entry[4:0];

  assign dec_col = entry_col;
  assign dec_layer = dec_layer_r;
  assign dec_info = dec_col < k_r;
  assign dec_parity = !dec_info && (dec_col < nb_r);
  assign parity_j = dec_col - k_r;
  assign enc_info = enc_col_r < k_r;
  assign enc_zero_bad = i_entry[ENC_ZERO_MSB:ENC_ZERO_LSB] != '0;

  // Load, commit and result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loading_r <= 1'b0;
      checking_r <= 1'b0;
      valid_r <= 1'b0;
      error_r <= '0;
      step_r <= '0;
      refused_r <= 1'b0;
    end else begin
      refused_r <= i_load && i_busy;
      if (load_ok) begin
        loading_r <= 1'b1;
        checking_r <= 1'b0;
        valid_r <= 1'b0;
        error_r <= '0;
        step_r <= '0;
      end else if (i_commit && loading_r && !checking_r) begin
        checking_r <= 1'b1;
        step_r <= '0;
      end else if (checking_r) begin
        step_r <= step_r + 1'b1;
        if (step_r == STEP_W'(COMMIT_STEPS - 1)) begin
          checking_r <= 1'b0;
          loading_r <= 1'b0;
          valid_r <= (first_fail == '0);
          error_r <= first_fail;
        end
      end
    end
  end

  // Shape and derived parameters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mb_r <= '0;
      nb_r <= '0;
      k_r <= '0;
      shape_bad_r <= 1'b1;
    end else if (load_ok) begin
      mb_r <= '0;
      nb_r <= '0;
      k_r <= '0;
      shape_bad_r <= 1'b1;
    end else if (i_shape_we) begin
      mb_r <= i_shape_mb;
      nb_r <= i_shape_nb;
      k_r <= i_shape_nb - COL_W'(i_shape_mb);
      shape_bad_r <= (i_shape_mb == '0) || (int'(i_shape_mb) > MB_MAX) || (int'(i_shape_nb) > NB_MAX)
          || (int'(i_shape_nb) < int'(i_shape_mb) + K_MIN);
    end
  end

  // Decoder list stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || load_ok) begin
      dec_count_r <= '0;
      dec_layer_r <= '0;
      dec_last_end_r <= 1'b0;
      dec_bad_r <= 1'b0;
      dup_r <= 1'b0;
      seen_r <= '0;
      layer_blocks_r <= '0;
      layer_long_r <= 1'b0;
    end else if (i_dec_we) begin
      dec_count_r <= dec_count_r + 1'b1;
      dec_last_end_r <= entry_end;
      if (entry_end && (dec_layer_r != '1)) begin
        dec_layer_r <= dec_layer_r + 1'b1;
      end
      if ((dec_col >= nb_r) || (dec_layer >= mb_r)) begin
        dec_bad_r <= 1'b1;
      end
      if ((int'(dec_col) < NB_MAX) && seen_r[dec_col]) begin
        dup_r <= 1'b1;
      end
      if (entry_end) begin
        seen_r <= '0;
      end else if (int'(dec_col) < NB_MAX) begin
        seen_r[dec_col] <= 1'b1;
      end

      // Count the blocks of the current layer, saturating one past the limit
      if (layer_blocks_r == LAYER_BLOCKS_W'(LAYER_BLOCKS_MAX)) begin
        layer_long_r <= 1'b1;
      end
      if (entry_end) begin
        layer_blocks_r <= '0;
      end else if (layer_blocks_r != LAYER_BLOCKS_W'(LAYER_BLOCKS_MAX)) begin
        layer_blocks_r <= layer_blocks_r + 1'b1;
      end
    end
  end

  // Encoder list stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || load_ok) begin
      enc_count_r <= '0;
      enc_col_r <= '0;
      enc_last_end_r <= 1'b0;
      enc_bad_r <= 1'b0;
    end else if (i_enc_we) begin
      enc_count_r <= enc_count_r + 1'b1;
      enc_last_end_r <= entry_end;
      if (entry_end && (enc_col_r != '1)) begin
        enc_col_r <= enc_col_r + 1'b1;
      end
      if ((entry_layer >= mb_r) || !enc_info || enc_zero_bad) begin
        enc_bad_r <= 1'b1;
      end
    end
  end

  // Count blocks per information column and per layer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || load_ok) begin
      dec_col_cnt_r   <= '0;
      enc_col_cnt_r   <= '0;
      dec_layer_cnt_r <= '0;
      enc_layer_cnt_r <= '0;
    end else begin
      for (int c = 0; c < NB_MAX; c++) begin
        if (i_dec_we && dec_info && (int'(dec_col) == c) && (dec_col_cnt_r[c] != '1)) begin
          dec_col_cnt_r[c] <= dec_col_cnt_r[c] + 1'b1;
        end
        if (i_enc_we && enc_info && (int'(enc_col_r) == c) && (enc_col_cnt_r[c] != '1)) begin
          enc_col_cnt_r[c] <= enc_col_cnt_r[c] + 1'b1;
        end
      end
      for (int r = 0; r < MB_MAX; r++) begin
        if (i_dec_we && dec_info && (int'(dec_layer) == r) && (dec_layer_cnt_r[r] != '1)) begin
          dec_layer_cnt_r[r] <= dec_layer_cnt_r[r] + 1'b1;
        end
        if (i_enc_we && (int'(entry_layer) == r) && (enc_layer_cnt_r[r] != '1)) begin
          enc_layer_cnt_r[r] <= enc_layer_cnt_r[r] + 1'b1;
        end
      end
    end
  end

  // Check the dual-diagonal parity part as it streams
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || load_ok) begin
      parity_bad_r <= 1'b0;
      x_seen_r <= 1'b0;
      top_seen_r <= 1'b0;
      bottom_seen_r <= 1'b0;
      mid_seen_r <= 1'b0;
      upper_seen_r <= '0;
      lower_seen_r <= '0;
      x_r <= '0;
      m_r <= '0;
    end else if (i_dec_we && dec_parity) begin
      if (parity_j == '0) begin
        if ((dec_layer == '0) || (dec_layer == mb_r - 1'b1)) begin
          x_r <= entry_shift;
          x_seen_r <= 1'b1;
          if ((entry_shift == '0) || (x_seen_r && (entry_shift != x_r))) begin
            parity_bad_r <= 1'b1;
          end
          if (dec_layer == '0) begin
            top_seen_r <= 1'b1;
          end
          if (dec_layer == mb_r - 1'b1) begin
            bottom_seen_r <= 1'b1;
          end
        end else begin
          m_r <= dec_layer;
          mid_seen_r <= 1'b1;
          if ((entry_shift != '0) || mid_seen_r || (dec_layer >= mb_r)) begin
            parity_bad_r <= 1'b1;
          end
        end
      end else if ((entry_shift != '0) || (int'(parity_j) >= MB_MAX)) begin
        parity_bad_r <= 1'b1;
      end else if (COL_W'(dec_layer) + 1'b1 == parity_j) begin
        upper_seen_r[parity_j[LAYER_W-1:0]] <= 1'b1;
      end else if (COL_W'(dec_layer) == parity_j) begin
        lower_seen_r[parity_j[LAYER_W-1:0]] <= 1'b1;
      end else begin
        parity_bad_r <= 1'b1;
      end
    end
  end

  // Checksum stage 1, block index
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || load_ok) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= (i_dec_we && dec_info) || (i_enc_we && enc_info);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dec_we) begin
      sum_negate_r <= 1'b0;
      sum_rc_r <= RC_W'(dec_layer) * RC_W'(NB_MAX) + RC_W'(dec_col);
    end else begin
      sum_negate_r <= 1'b1;
      sum_rc_r <= RC_W'(entry_layer) * RC_W'(NB_MAX) + RC_W'(enc_col_r);
    end
    sum_shift_r <= entry_shift;
  end

  // Checksum stage 2, partial products by the constant
  assign block_key = {sum_rc_r, sum_shift_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || load_ok) begin
      part_valid_r <= 1'b0;
    end else begin
      part_valid_r <= sum_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    part_negate_r <= sum_negate_r;
    part_low_r <= 32'(block_key[9:0]) * CHECKSUM_FACTOR;
    part_high_r <= 32'(block_key[19:10]) * CHECKSUM_FACTOR;
  end

  // Checksum stage 3, block term
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || load_ok) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= part_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    prod_negate_r <= part_negate_r;
    prod_r <= part_low_r + (part_high_r << 10);
  end

  // Checksum stage 4, decoder terms add and encoder terms subtract. Each product is mixed
  // first, because a plain sum of key times a constant checks only the sum of the keys and
  // would pass two blocks that trade shifts. The three-way rotation XOR is invertible, so a
  // single changed block still changes the sum.
  always_ff @(posedge i_clk) begin
    logic [31:0] term;
    term = prod_r ^ {prod_r[18:0], prod_r[31:19]} ^ {prod_r[4:0], prod_r[31:5]};
    if (!i_rst_n || load_ok) begin
      checksum_r <= '0;
    end else if (prod_valid_r) begin
      checksum_r <= prod_negate_r ? checksum_r - term : checksum_r + term;
    end
  end

  // Commit step 1, per column and per layer results
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NB_MAX; c++) begin
      weight_ok_r[c] <= (c >= int'(k_r)) || ((dec_col_cnt_r[c] >= 3'd3) && (dec_col_cnt_r[c] <= 3'd5));
      col_match_r[c] <= (c >= int'(k_r)) || (dec_col_cnt_r[c] == enc_col_cnt_r[c]);
    end
    for (int r = 0; r < MB_MAX; r++) begin
      layer_match_r[r] <= (r >= int'(mb_r)) || (dec_layer_cnt_r[r] == enc_layer_cnt_r[r]);
    end
  end

  // Commit step 2, one flag per check
  always_ff @(posedge i_clk) begin
    logic parity_pairs;
    parity_pairs = 1'b1;
    for (int j = 1; j < MB_MAX; j++) begin
      if ((j < int'(mb_r)) && !(upper_seen_r[j] && lower_seen_r[j])) begin
        parity_pairs = 1'b0;
      end
    end
    check_ok_r[1] <= !shape_bad_r;
    check_ok_r[2] <= !dec_bad_r && dec_last_end_r && (dec_layer_r == mb_r);
    check_ok_r[3] <= !dup_r;
    check_ok_r[4] <= !parity_bad_r && x_seen_r && top_seen_r && bottom_seen_r && mid_seen_r
        && parity_pairs;
    check_ok_r[5] <= !enc_bad_r && enc_last_end_r && (enc_col_r == k_r);
    check_ok_r[6] <= &weight_ok_r;
    check_ok_r[7] <= (&col_match_r) && (&layer_match_r);
    check_ok_r[8] <= (checksum_r == '0) && !sum_valid_r && !part_valid_r && !prod_valid_r;
    check_ok_r[9] <= !layer_long_r;
  end

  // Pick the first failing check
  always_comb begin
    first_fail = '0;
    for (int n = CHECKS; n >= 1; n--) begin
      if (!check_ok_r[n]) begin
        first_fail = CHECK_W'(n);
      end
    end
  end

  // Forward entries to the code stores
  assign enc_store_entry = {
    i_entry[ENTRY_W-1:ENC_ZERO_MSB+1],
    (ENC_ZERO_MSB - ENC_ZERO_LSB + 1)'(0),
    i_entry[ENC_ZERO_LSB-1:0]
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dec_we <= 1'b0;
      o_enc_we <= 1'b0;
    end else begin
      o_dec_we <= i_dec_we;
      o_enc_we <= i_enc_we;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dec_we) begin
      o_dec_addr  <= dec_count_r;
      o_dec_entry <= i_entry;
    end
    if (i_enc_we) begin
      o_enc_addr  <= enc_count_r;
      o_enc_entry <= enc_store_entry;
    end
  end

  // Shape writes are taken only before the first entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || load_ok) begin
      started_r <= 1'b0;
    end else if (i_dec_we || i_enc_we) begin
      started_r <= 1'b1;
    end
  end

  assign o_load_refused = refused_r;
  assign o_loading = loading_r;
  assign o_checking = checking_r;
  assign o_started = started_r;
  assign o_dec_count = dec_count_r;
  assign o_enc_count = enc_count_r;
  assign o_valid = valid_r;
  assign o_error = error_r;
  assign o_mb = mb_r;
  assign o_nb = nb_r;
  assign o_k = k_r;
  assign o_x = x_r;
  assign o_m = m_r;

`ifndef SYNTHESIS
  // Entries arrive one at a time and only during a load
  a_one_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_dec_we && i_enc_we));
  a_entry_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_dec_we || i_enc_we || i_shape_we) |-> loading_r && !checking_r);
  a_layer_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(layer_blocks_r) <= LAYER_BLOCKS_MAX);
  a_list_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(dec_count_r) <= NNZ_MAX) && (int'(enc_count_r) <= NNZ_MAX));

  // An encoder entry with bits 7:5 set fails check 5 and is stored without them
  a_enc_zero_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enc_we && enc_zero_bad |=> enc_bad_r);
  a_enc_store_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_enc_we |-> (o_enc_entry[ENC_ZERO_MSB:ENC_ZERO_LSB] == '0));

  // A valid code is never being loaded
  a_valid_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> !loading_r && !checking_r);

  // A refused load leaves the code as it was
  a_refuse_keeps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load && i_busy |=> $stable(
      valid_r
  ) && $stable(
      mb_r
  ) && $stable(
      nb_r
  ));

  // The result is taken with the checksum pipeline drained
  a_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking_r && (step_r == STEP_W'(COMMIT_STEPS - 1))
      |-> !sum_valid_r && !part_valid_r && !prod_valid_r);
`endif

endmodule
