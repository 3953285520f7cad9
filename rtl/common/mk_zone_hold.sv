// Zone row holder

module mk_zone_hold
  import mk_pkg::*;
#(
    parameter int ROW_FIRST = 0,
    parameter int ROWS = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Row broadcast from the registers
    input zrow_t i_zrow,

    // Gate start marker at the stage that uses the rows
    input logic i_mark,

    output logic [ ROWS-1:0][ZROW_W-1:0] o_rows,
    output logic [SET_W-1:0]             o_set
);

  logic [      ROWS-1:0][ZROW_W-1:0] next_r;
  logic [      ROWS-1:0][ZROW_W-1:0] current_r;
  logic [     SET_W-1:0]             next_set_r;
  logic [     SET_W-1:0]             current_set_r;
  logic                              hit;
  logic [ZROW_IDX_W-1:0]             offset;

  assign offset = i_zrow.index - ZROW_IDX_W'(ROW_FIRST);
  assign hit = i_zrow.valid && (int'(i_zrow.index) >= ROW_FIRST)
      && (int'(i_zrow.index) < ROW_FIRST + ROWS);

  // Capture own rows into the next copy
  always_ff @(posedge i_clk) begin
    if (hit) begin
      next_r[offset] <= i_zrow.data;
    end
  end

  // Switch to the next copy at the marker
  always_ff @(posedge i_clk) begin
    if (i_mark) begin
      current_r <= next_r;
    end
  end

  // Track the set of each copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_set_r <= '0;
      current_set_r <= '0;
    end else begin
      if (hit) begin
        next_set_r <= i_zrow.set;
      end
      if (i_mark) begin
        current_set_r <= next_set_r;
      end
    end
  end

  assign o_rows = current_r;
  assign o_set  = current_set_r;

`ifndef SYNTHESIS
  // The marker must trail the last own row by at least one cycle
  a_mark_after_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_mark && hit));
`endif

endmodule
