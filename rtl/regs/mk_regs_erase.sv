// Erasure statistics FIFO

module mk_regs_erase
  import mk_pkg::*;
  import mk_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Entries from the read line chain
    input logic        i_valid,
    input erase_stat_t i_stat,

    // Control block read in the first access cycle
    input  logic                  i_read,
    input  logic [           7:0] i_offset,
    output logic                  o_hit,
    output logic [APB_DATA_W-1:0] o_rdata,

    output logic o_overflow,
    output logic o_ready
);

  localparam int LEVEL_W = $clog2(ERASE_DEPTH + 1);
  localparam int STAT_W = $bits(erase_stat_t);

  logic in_ready;
  logic out_valid;
  logic pop;
  erase_stat_t head;
  logic [LEVEL_W-1:0] level;

  mk_fifo #(
      .WIDTH(STAT_W),
      .DEPTH(ERASE_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(in_ready),
      .i_data (i_stat),
      .o_valid(out_valid),
      .i_ready(pop),
      .o_data (head),
      .o_level(level)
  );

  // Decode the two registers, both read only
  always_comb begin
    o_hit   = 1'b0;
    o_rdata = '0;
    case (i_offset)
      REG_ERASE_STAT: begin
        o_hit   = 1'b1;
        o_rdata = out_valid ? {1'b1, head} : '0;
      end
      REG_ERASE_LEVEL: begin
        o_hit   = 1'b1;
        o_rdata = APB_DATA_W'(level);
      end
      default: ;
    endcase
  end

  // Remove the head entry on a read of ERASE_STAT
  assign pop = i_read && (i_offset == REG_ERASE_STAT) && out_valid;

  assign o_overflow = i_valid && !in_ready;
  assign o_ready = out_valid;

`ifndef SYNTHESIS
  // An access reads for one cycle only, so it removes at most one entry
  a_one_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |=> !i_read);
`endif

endmodule
