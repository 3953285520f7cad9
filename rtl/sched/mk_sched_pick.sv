// Oldest-first request picker

module mk_sched_pick #(
    parameter  int WIDTH   = 8,
    localparam int INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [  WIDTH-1:0] i_request,
    input  logic [INDEX_W-1:0] i_head,
    output logic               o_valid,
    output logic [  WIDTH-1:0] o_onehot,
    output logic [INDEX_W-1:0] o_index
);

  logic [WIDTH-1:0] older;
  logic [WIDTH-1:0] older_first;
  logic [WIDTH-1:0] any_first;

  always_comb begin
    // Requests at or after the head come first in ring order
    for (int k = 0; k < WIDTH; k++) older[k] = i_request[k] && INDEX_W'(k) >= i_head;

    // Keep the lowest set bit of each half
    older_first = older & (~older + 1'b1);
    any_first = i_request & (~i_request + 1'b1);
    o_onehot = (older != '0) ? older_first : any_first;
    o_valid = i_request != '0;

    // Encode the winner
    o_index = '0;
    for (int k = 0; k < WIDTH; k++) begin
      if (o_onehot[k]) o_index = o_index | INDEX_W'(k);
    end
  end

`ifndef SYNTHESIS
  // Ring distance of each request from the head, and whether one is nearer than the winner
  logic [WIDTH-1:0][INDEX_W:0] distance;
  logic nearer;

  always_comb begin
    nearer = 1'b0;
    for (int k = 0; k < WIDTH; k++) begin
      if (INDEX_W'(k) >= i_head) distance[k] = (INDEX_W + 1)'(k) - (INDEX_W + 1)'(i_head);
      else distance[k] = (INDEX_W + 1)'(k + WIDTH) - (INDEX_W + 1)'(i_head);
    end
    for (int k = 0; k < WIDTH; k++) begin
      if (i_request[k] && distance[k] < distance[o_index]) nearer = 1'b1;
    end
  end

  // Winner is one request, the one nearest the head
  pick_valid :
  assert property (@(posedge i_clk) !i_rst_n || o_valid == (i_request != '0));
  pick_onehot :
  assert property (@(posedge i_clk) !i_rst_n || (o_onehot & (o_onehot - 1'b1)) == '0);
  pick_requested :
  assert property (@(posedge i_clk) !i_rst_n || (o_onehot & ~i_request) == '0);
  pick_index :
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || o_onehot[o_index]);
  pick_oldest :
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || !nearer);
`endif

endmodule
