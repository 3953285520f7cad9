// Detector store schedule proof harness

module mk_det_sched_formal
  import mk_pkg::*;
  import mk_det_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n
);

  logic alive;
  logic [CNT_W-1:0] edge_index;
  logic [CNT_W-1:0] edge_nxt;
  logic [SUBS-1:0] write;
  logic [SUBS-1:0][STORE_ADDR_W-1:0] write_addr;
  logic [SUBS-1:0] read;
  logic [SUBS-1:0][STORE_ADDR_W-1:0] read_addr;
  logic out_first;
  logic [SUB_W-1:0] out_sub;

  // Any counter state and any reset pattern, so the proof covers every slot phase
  mk_det_sched u_sched (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_alive     (alive),
      .o_edge      (edge_index),
      .o_edge_nxt  (edge_nxt),
      .o_write     (write),
      .o_write_addr(write_addr),
      .o_read      (read),
      .o_read_addr (read_addr),
      .o_out_first (out_first),
      .o_out_sub   (out_sub)
  );

endmodule
