// Zone row write-back queue

module mk_wb_queue
  import mk_pkg::*;
#(
    parameter  int ROWS      = 4,
    parameter  int FIRST_ROW = 0,
    localparam int INDEX_W   = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Rows taken at a close, and a later replacement of them
    input logic                        i_load,
    input logic [ROWS-1:0][ZROW_W-1:0] i_rows,
    input logic                        i_update,
    input logic [ROWS-1:0][ZROW_W-1:0] i_update_rows,

    // Queue every row for one set, or drop the queue when the set is superseded
    input logic             i_push,
    input logic [SET_W-1:0] i_set,
    input logic             i_clear,

    // Offer nothing while the rows are still being completed
    input logic i_hold,

    // Rows in index order
    output logic                  o_wb_valid,
    input  logic                  i_wb_ready,
    output logic [     SET_W-1:0] o_wb_set,
    output logic [ZROW_IDX_W-1:0] o_wb_row,
    output logic [    ZROW_W-1:0] o_wb_data,

    // Rows as taken
    output logic [ROWS-1:0][ZROW_W-1:0] o_rows
);

  logic [ROWS-1:0] pending_r;
  logic [ROWS-1:0][ZROW_W-1:0] rows_r;
  logic [SET_W-1:0] set_r;
  logic [INDEX_W-1:0] index;

  // Track the rows still to send
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      set_r <= '0;
    end else if (i_clear) begin
      pending_r <= '0;
    end else if (i_push) begin
      pending_r <= '1;
      set_r <= i_set;
    end else if (o_wb_valid && i_wb_ready) begin
      pending_r[index] <= 1'b0;
    end
  end

  // Take the rows
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      rows_r <= i_rows;
    end else if (i_update) begin
      rows_r <= i_update_rows;
    end
  end

  // Send the lowest pending row
  always_comb begin
    index = '0;
    for (int k = ROWS - 1; k >= 0; k--) begin
      if (pending_r[k]) begin
        index = INDEX_W'(k);
      end
    end
  end

  assign o_wb_valid = |pending_r && !i_hold;
  assign o_wb_set = set_r;
  assign o_wb_row = ZROW_IDX_W'(FIRST_ROW) + ZROW_IDX_W'(index);
  assign o_wb_data = rows_r[index];
  assign o_rows = rows_r;

`ifndef SYNTHESIS
  // Check that the queue has drained before the next push
  a_push_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> pending_r == '0);

  // Check that the rows stay put while one of them is offered
  a_rows_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_valid |-> !(i_load || i_update));

  // Check that an offered row is held until it is taken or dropped
  a_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb_valid && !i_wb_ready && !i_clear |=> o_wb_valid && $stable(
      o_wb_row
  ) && $stable(
      o_wb_data
  ) && $stable(
      o_wb_set
  ));
`endif

endmodule
