// LDPC read rotation and old message removal

module mk_ldpc_read
  import mk_pkg::LAYER_W, mk_pkg::NNZ_W;
  import mk_ldpc_pkg::*;
#(
    parameter int Z = 256,
    parameter int MB_MAX = 24,
    parameter int NNZ_MAX = 768,
    localparam int SHIFT_BITS = $clog2(Z)
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Column after the bypass select
    input  logic    [         Z-1:0][APP_W-1:0] i_data,
    input  logic    [SHIFT_BITS-1:0]            i_shift,
    // Block one and three cycles after issue
    input  logic                                i_rd_valid,
    input  logic    [   LAYER_W-1:0]            i_rd_layer,
    input  logic    [     NNZ_W-1:0]            i_rd_entry,
    input  logic    [     POS_W-1:0]            i_qs_pos,
    input  logic                                i_qs_no_message,
    // Store writes of the next cycle, and the messages and signs to write in this one
    input  logic                                i_msg_we_nxt,
    input  logic    [   LAYER_W-1:0]            i_msg_layer_nxt,
    input  cn_msg_t [         Z-1:0]            i_msg,
    input  logic                                i_sign_we_nxt,
    input  logic    [     NNZ_W-1:0]            i_sign_entry_nxt,
    input  logic    [         Z-1:0]            i_sign,
    // Variable-to-check values and hard decisions
    output logic    [         Z-1:0][  Q_W-1:0] o_q,
    output logic    [         Z-1:0]            o_hard
);

  localparam int LAYER_BITS = $clog2(MB_MAX);
  localparam int ENTRY_BITS = $clog2(NNZ_MAX);

  localparam int MSG_LANES = (Z < MSG_GROUP_LANES) ? Z : MSG_GROUP_LANES;
  localparam int MSG_GROUPS = Z / MSG_LANES;
  localparam int SIGN_LANES = (Z < SIGN_GROUP_LANES) ? Z : SIGN_GROUP_LANES;
  localparam int SIGN_GROUPS = Z / SIGN_LANES;

  logic    [Z-1:0][APP_W-1:0] rotated;
  cn_msg_t [Z-1:0]            old_msg;
  logic    [Z-1:0]            old_sign;
  logic    [Z-1:0][  Q_W-1:0] q_nxt;

  // Rotate into check order
  mk_ldpc_rotate #(
      .Z    (Z),
      .WIDTH(APP_W),
      .RIGHT(1'b0)
  ) u_read_rotate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (i_data),
      .i_shift(i_shift),
      .o_data (rotated)
  );

  // Stores, one per lane group. Each group has its own port registers, loaded a cycle early, so
  // that no net drives the pins of more than one group's tiles. The message store is read two
  // cycles after issue, the layer's message again for every block.
  for (genvar g = 0; g < MSG_GROUPS; g++) begin : g_msg
    logic                  we_r;
    logic [LAYER_BITS-1:0] waddr_r;
    logic                  re_r;
    logic [LAYER_BITS-1:0] raddr_r;

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        we_r <= 1'b0;
        re_r <= 1'b0;
      end else begin
        we_r <= i_msg_we_nxt;
        re_r <= i_rd_valid;
      end
    end

    (* keep *)
    always_ff @(posedge i_clk) begin
      waddr_r <= i_msg_layer_nxt[LAYER_BITS-1:0];
      raddr_r <= i_rd_layer[LAYER_BITS-1:0];
    end

    mk_ram_1r1w #(
        .WIDTH(MSG_LANES * $bits(cn_msg_t)),
        .DEPTH(MB_MAX)
    ) u_msg (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (we_r && i_rst_n),
        .i_waddr(waddr_r),
        .i_wdata(i_msg[g*MSG_LANES+:MSG_LANES]),
        .i_re   (re_r && i_rst_n),
        .i_raddr(raddr_r),
        .o_rdata(old_msg[g*MSG_LANES+:MSG_LANES])
    );
  end

  for (genvar g = 0; g < SIGN_GROUPS; g++) begin : g_sign
    logic                  we_r;
    logic [ENTRY_BITS-1:0] waddr_r;
    logic                  re_r;
    logic [ENTRY_BITS-1:0] raddr_r;

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        we_r <= 1'b0;
        re_r <= 1'b0;
      end else begin
        we_r <= i_sign_we_nxt;
        re_r <= i_rd_valid;
      end
    end

    (* keep *)
    always_ff @(posedge i_clk) begin
      waddr_r <= i_sign_entry_nxt[ENTRY_BITS-1:0];
      raddr_r <= i_rd_entry[ENTRY_BITS-1:0];
    end

    mk_ram_1r1w #(
        .WIDTH(SIGN_LANES),
        .DEPTH(NNZ_MAX)
    ) u_sign (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (we_r && i_rst_n),
        .i_waddr(waddr_r),
        .i_wdata(i_sign[g*SIGN_LANES+:SIGN_LANES]),
        .i_re   (re_r && i_rst_n),
        .i_raddr(raddr_r),
        .o_rdata(old_sign[g*SIGN_LANES+:SIGN_LANES])
    );
  end

  // Subtract the old check message
  always_comb begin
    for (int i = 0; i < Z; i++) begin
      logic [MAG_W-1:0] magnitude;
      logic [MSG_W-1:0] message;
      magnitude = (old_msg[i].index == i_qs_pos) ? old_msg[i].min2 : old_msg[i].min1;
      message   = (old_msg[i].sign ^ old_sign[i]) ? -{1'b0, magnitude} : {1'b0, magnitude};
      if (i_qs_no_message) begin
        message = '0;
      end
      q_nxt[i] = {rotated[i][APP_W-1], rotated[i]} - {{(Q_W - MSG_W) {message[MSG_W-1]}}, message};
    end
  end

  always_ff @(posedge i_clk) begin
    o_q <= q_nxt;
    for (int i = 0; i < Z; i++) begin
      o_hard[i] <= rotated[i][APP_W-1];
    end
  end

`ifndef SYNTHESIS
  // Layers and entries written since reset at the first group's RAM ports, and whether the block
  // in the subtract stage found its message and signs written when it read them
  logic [MB_MAX-1:0] msg_written_r;
  logic [NNZ_MAX-1:0] sign_written_r;
  logic qs_valid_r;
  logic qs_msg_written_r;
  logic qs_sign_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msg_written_r  <= '0;
      sign_written_r <= '0;
      qs_valid_r     <= 1'b0;
    end else begin
      if (g_msg[0].u_msg.i_we) begin
        msg_written_r[g_msg[0].u_msg.i_waddr] <= 1'b1;
      end
      if (g_sign[0].u_sign.i_we) begin
        sign_written_r[g_sign[0].u_sign.i_waddr] <= 1'b1;
      end
      qs_valid_r <= g_msg[0].u_msg.i_re;
    end
    qs_msg_written_r  <= msg_written_r[g_msg[0].u_msg.i_raddr];
    qs_sign_written_r <= sign_written_r[g_sign[0].u_sign.i_raddr];
  end

  // Check that a block that subtracts an old message read a written one
  a_message_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      qs_valid_r && !i_qs_no_message |-> qs_msg_written_r);

  // Check that a block that subtracts an old message read written signs
  a_signs_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      qs_valid_r && !i_qs_no_message |-> qs_sign_written_r);
`endif

endmodule
