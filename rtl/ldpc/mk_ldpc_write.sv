// LDPC write phase and layer checks

// Checks run in simulation and in the formal build, which defines SYNTHESIS
`ifndef MK_LDPC_CHECKS
`ifndef SYNTHESIS
`define MK_LDPC_CHECKS
`elsif FORMAL
`define MK_LDPC_CHECKS
`endif
`endif

module mk_ldpc_write
  import mk_pkg::COL_W, mk_pkg::LAYER_W, mk_pkg::NNZ_W, mk_pkg::PAYLOAD_BITS;
  import mk_ldpc_pkg::*;
#(
    parameter int Z = 256,
    parameter int INFO_BITS = PAYLOAD_BITS,
    localparam int SHIFT_BITS = $clog2(Z)
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Block read from the FIFO in the previous cycle
    input  logic                                i_valid,
    input  logic       [  POS_W-1:0]            i_pos,
    input  logic                                i_last,
    input  logic                                i_iteration_end,
    input  logic       [LAYER_W-1:0]            i_layer,
    input  logic       [  NNZ_W-1:0]            i_entry,
    input  logic       [      Z-1:0]            i_hard,
    input  logic       [      Z-1:0][  Q_W-1:0] i_q,
    input  block_tag_t                          i_tag,
    input  cn_msg_t    [      Z-1:0]            i_msg,
    input  logic                                i_squash,
    input  logic                                i_squash_nxt,
    input  logic       [  COL_W-1:0]            i_info_columns,
    // Layer result for the stop rule
    output logic                                o_w1_valid,
    output logic                                o_layer_end,
    output logic                                o_iteration_end,
    output logic                                o_layer_satisfied,
    output logic                                o_layer_flipped,
    // Check message stores, with their writes of the next cycle
    output logic                                o_msg_we,
    output logic       [LAYER_W-1:0]            o_msg_layer,
    output logic                                o_sign_we,
    output logic       [  NNZ_W-1:0]            o_sign_entry,
    output logic       [      Z-1:0]            o_sign_data,
    output logic                                o_msg_we_nxt,
    output logic       [LAYER_W-1:0]            o_msg_layer_nxt,
    output logic                                o_sign_we_nxt,
    output logic       [  NNZ_W-1:0]            o_sign_entry_nxt,
    // APP write port
    output logic                                o_write_event,
    output logic                                o_write_enable,
    output logic       [  COL_W-1:0]            o_write_column,
    output logic       [      Z-1:0][APP_W-1:0] o_write_data,
    output logic                                o_write_enable_nxt,
    output logic       [  COL_W-1:0]            o_write_column_nxt,
    output logic                                o_busy
);

  localparam int INFO_COLUMN = INFO_BITS / Z;
  localparam int INFO_LANE = INFO_BITS % Z;

  typedef logic [Z-1:0][APP_W-1:0] app_col_t;

  logic                      w1_valid_r;
  logic        [  POS_W-1:0] w1_pos_r;
  logic                      w1_last_r;
  logic                      w1_end_r;
  logic        [LAYER_W-1:0] w1_layer_r;
  logic                      live;
  app_col_t                  w1_app;
  logic        [      Z-1:0] w1_flips;
  logic        [      Z-1:0] w1_decisions;
  logic        [      Z-1:0] parity;
  logic        [      Z-1:0] parity_r;
  logic                      flipped;
  logic                      flipped_r;
  app_col_t                  w2_app_r;
  write_side_t               w2_side_r;
  write_side_t               w3_side_r;
  // The write stage has no use for the shift
  /* verilator lint_off UNUSEDSIGNAL */
  write_side_t               wr_side_r;
  /* verilator lint_on UNUSEDSIGNAL */
  app_col_t                  write_rotated;

  // Block sideband
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_valid_r <= 1'b0;
    end else begin
      w1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    w1_pos_r   <= i_pos;
    w1_last_r  <= i_last;
    w1_end_r   <= i_iteration_end;
    w1_layer_r <= i_layer;
  end

  assign live = w1_valid_r && !i_squash;

  // Add the new check message and saturate
  always_comb begin
    for (int i = 0; i < Z; i++) begin
      logic [MAG_W-1:0] magnitude;
      logic [MSG_W-1:0] message;
      logic [Q_W:0] sum;
      magnitude = (i_msg[i].index == w1_pos_r) ? i_msg[i].min2 : i_msg[i].min1;
      message = (i_msg[i].sign ^ i_q[i][Q_W-1]) ? -{1'b0, magnitude} : {1'b0, magnitude};
      sum = {i_q[i][Q_W-1], i_q[i]} + {{(Q_W + 1 - MSG_W) {message[MSG_W-1]}}, message};
      if ($signed(sum) > $signed((Q_W + 1)'(APP_MAX))) begin
        w1_app[i] = APP_W'(APP_MAX);
      end else if ($signed(sum) < -$signed((Q_W + 1)'(APP_MAX))) begin
        w1_app[i] = APP_W'(-APP_MAX);
      end else begin
        w1_app[i] = sum[APP_W-1:0];
      end
      w1_decisions[i] = w1_app[i][APP_W-1];
      w1_flips[i] = w1_decisions[i] ^ i_hard[i];
    end
  end

  // Check the layer on the decisions it writes
  assign parity  = (w1_pos_r == '0) ? w1_decisions : (parity_r ^ w1_decisions);
  assign flipped = ((w1_pos_r != '0) && flipped_r) || (|w1_flips);

  always_ff @(posedge i_clk) begin
    if (w1_valid_r) begin
      parity_r  <= parity;
      flipped_r <= flipped;
    end
  end

  assign o_w1_valid        = w1_valid_r;
  assign o_layer_end       = w1_valid_r && w1_last_r;
  assign o_iteration_end   = w1_end_r;
  assign o_layer_satisfied = !(|parity);
  assign o_layer_flipped   = flipped;

  // Store the messages of a layer whose writes are made
  assign o_msg_we          = live && (w1_pos_r == '0);
  assign o_msg_layer       = w1_layer_r;
  assign o_sign_we         = live;
  assign o_sign_entry      = i_tag.entry;
  always_comb begin
    for (int i = 0; i < Z; i++) begin
      o_sign_data[i] = i_q[i][Q_W-1];
    end
  end

  // Decide the store writes one cycle early for the store port registers
  assign o_msg_we_nxt     = i_valid && (i_pos == '0) && !i_squash_nxt;
  assign o_msg_layer_nxt  = i_layer;
  assign o_sign_we_nxt    = i_valid && !i_squash_nxt;
  assign o_sign_entry_nxt = i_entry;

  // Carry the block to the write port
  always_ff @(posedge i_clk) begin
    w2_app_r <= w1_app;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w2_side_r <= '0;
      w3_side_r <= '0;
      wr_side_r <= '0;
    end else begin
      w2_side_r.valid <= w1_valid_r;
      w2_side_r.squash <= i_squash;
      w2_side_r.shift <= i_tag.shift;
      w2_side_r.column <= i_tag.column;
      w3_side_r <= w2_side_r;
      wr_side_r <= w3_side_r;
    end
  end

  // Decide the APP write one cycle early for the write port registers
  assign o_write_enable_nxt = w3_side_r.valid && !w3_side_r.squash;
  assign o_write_column_nxt = w3_side_r.column;

  // Rotate back into column order
  mk_ldpc_rotate #(
      .Z    (Z),
      .WIDTH(APP_W),
      .RIGHT(1'b1)
  ) u_write_rotate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (w2_app_r),
      .i_shift(w2_side_r.shift[SHIFT_BITS-1:0]),
      .o_data (write_rotated)
  );

  // Pin shortened bits
  always_comb begin
    for (int i = 0; i < Z; i++) begin
      logic known;
      known = (wr_side_r.column < i_info_columns) && ((int'(wr_side_r.column) > INFO_COLUMN) ||
          ((int'(wr_side_r.column) == INFO_COLUMN) && (i >= INFO_LANE)));
      o_write_data[i] = known ? APP_W'(APP_MAX) : write_rotated[i];
    end
  end

  assign o_write_event  = wr_side_r.valid;
  assign o_write_enable = wr_side_r.valid && !wr_side_r.squash;
  assign o_write_column = wr_side_r.column;
  assign o_busy         = w1_valid_r || w2_side_r.valid || w3_side_r.valid || wr_side_r.valid;

`ifdef MK_LDPC_CHECKS
  // Shortened bits are never negative before they are pinned
  logic [Z-1:0] pin_flips;

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      pin_flips[i] = o_write_data[i][APP_W-1] ^ write_rotated[i][APP_W-1];
    end
  end

  a_shortened_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_side_r.valid && (pin_flips != '0)));
`endif

endmodule
