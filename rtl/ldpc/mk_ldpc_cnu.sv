// Check node minimum search

// Checks run in simulation and in the formal build, which defines SYNTHESIS
`ifndef MK_LDPC_CHECKS
`ifndef SYNTHESIS
`define MK_LDPC_CHECKS
`elsif FORMAL
`define MK_LDPC_CHECKS
`endif
`endif

module mk_ldpc_cnu
  import mk_ldpc_pkg::*;
#(
    parameter int Z = 256
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    input  logic                         i_first,
    input  logic    [POS_W-1:0]          i_pos,
    input  logic    [    Z-1:0][Q_W-1:0] i_q,
    input  logic                         i_transfer,
    output cn_msg_t [    Z-1:0]          o_result
);

  cn_acc_t [Z-1:0] acc_r;
  cn_acc_t [Z-1:0] acc_nxt;
  cn_msg_t [Z-1:0] store;
  cn_msg_t [Z-1:0] result_r;

  // Fold one block into every lane
  always_comb begin
    acc_nxt = acc_r;
    for (int i = 0; i < Z; i++) begin
      logic [Q_W-1:0] absolute;
      logic [MAG_W-1:0] magnitude;
      logic sign;
      sign = i_q[i][Q_W-1];
      absolute = sign ? (~i_q[i] + Q_W'(1)) : i_q[i];
      magnitude = (absolute > Q_W'(MAG_MAX)) ? MAG_W'(MAG_MAX) : absolute[MAG_W-1:0];
      if (i_valid) begin
        if (i_first) begin
          acc_nxt[i].min1  = magnitude;
          acc_nxt[i].min2  = MAG_W'(MAG_MAX);
          acc_nxt[i].index = '0;
          acc_nxt[i].sign  = sign;
        end else begin
          if (magnitude < acc_r[i].min1) begin
            acc_nxt[i].min2  = acc_r[i].min1;
            acc_nxt[i].min1  = magnitude;
            acc_nxt[i].index = i_pos;
          end else if (magnitude < acc_r[i].min2) begin
            acc_nxt[i].min2 = magnitude;
          end
          acc_nxt[i].sign = acc_r[i].sign ^ sign;
        end
      end
    end
  end

  // Normalize the finished layer
  always_comb begin
    for (int i = 0; i < Z; i++) begin
      store[i].min1  = normalize(acc_r[i].min1);
      store[i].min2  = normalize(acc_r[i].min2);
      store[i].index = acc_r[i].index;
      store[i].sign  = acc_r[i].sign;
    end
  end

  // Minimum search state is datapath and starts with every layer
  always_ff @(posedge i_clk) begin
    acc_r <= acc_nxt;
  end

  // Hold the result for the write phase
  always_ff @(posedge i_clk) begin
    if (i_transfer) begin
      result_r <= store;
    end
  end

  assign o_result = result_r;

`ifdef MK_LDPC_CHECKS
  // Keep the block position within the stored index range
  a_first_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_valid && i_first && i_pos != '0));
`endif

endmodule
