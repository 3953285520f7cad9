// Detector store schedule

module mk_det_sched
  import mk_pkg::*;
  import mk_det_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Slot count from the second edge after reset
    output logic             o_alive,
    output logic [CNT_W-1:0] o_edge,
    output logic [CNT_W-1:0] o_edge_nxt,

    // Branch metric store ports, one store per sub-detector
    output logic [SUBS-1:0]                   o_write,
    output logic [SUBS-1:0][STORE_ADDR_W-1:0] o_write_addr,
    output logic [SUBS-1:0]                   o_read,
    output logic [SUBS-1:0][STORE_ADDR_W-1:0] o_read_addr,

    // Output slot position and the sub-detector that holds it
    output logic             o_out_first,
    output logic [SUB_W-1:0] o_out_sub
);

  logic alive_r;
  logic [CNT_W-1:0] edge_nxt;
  logic [CNT_W-1:0] edge_r;
  logic [CNT_W-1:0] write_slot;
  logic [4:0] out_slot;
  logic [SUBS-1:0] write_nxt;
  logic [STORE_ADDR_W-1:0] write_addr_nxt;
  logic [SUBS-1:0] read_nxt;
  logic [SUBS-1:0][STORE_ADDR_W-1:0] read_addr_nxt;
  logic [SUBS-1:0][3:0] read_hits_nxt;

  // Store ports, registered one copy per store
  logic [SUBS-1:0] write_r;
  logic [SUBS-1:0][STORE_ADDR_W-1:0] write_addr_r;
  logic [SUBS-1:0] read_r;
  logic [SUBS-1:0][STORE_ADDR_W-1:0] read_addr_r;
  logic [SUBS-1:0][3:0] read_hits_r;

  // Count slots
  always_comb begin
    edge_nxt = edge_r;
    if (!i_rst_n) begin
      edge_nxt = '0;
    end else if (alive_r) begin
      edge_nxt = edge_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_r <= 1'b0;
    end else begin
      alive_r <= 1'b1;
    end
    edge_r <= edge_nxt;
  end

  assign o_alive = alive_r;
  assign o_edge = edge_r;
  assign o_edge_nxt = edge_nxt;

  // Decode the store ports of the next edge, so that each store sees a register and the
  // counter's decode stays off its address pins.
  assign write_slot = edge_nxt - CNT_W'(BMU_DEPTH);

  always_comb begin
    for (int r = 0; r < SUBS; r++) begin
      write_nxt[r] = (write_slot[4:2] == SUB_W'(r));
    end
    write_addr_nxt = {write_slot[6:5], write_slot[1:0]};
  end

  // Read request of one unit, with its hit flag above the address
  function automatic logic [STORE_ADDR_W:0] read_request(int delay, int sub, int segment_offset,
                                                         logic reverse);
    logic [CNT_W-1:0] read_edge;
    logic [STEP_W-1:0] step;
    logic [1:0] segment;
    logic [1:0] word;
    read_edge = edge_nxt + CNT_W'(3);
    step = unit_step(read_edge, delay, sub);
    segment = 2'((unit_slot(read_edge, step, delay) + CNT_W'(SEG_SLOTS * segment_offset)) >> 5);
    word = reverse ? 2'd3 - step[4:3] : step[4:3];
    return {step[2:0] == 3'd0, segment, word};
  endfunction

  // Pick the reader of each store by its read phase
  always_comb begin
    for (int r = 0; r < SUBS; r++) begin
      logic [3:0][STORE_ADDR_W:0] request;
      request[0] = read_request(FWD_DELAY, r, 0, 1'b0);
      request[1] = read_request(BWD_DELAY, r, 0, 1'b1);
      request[2] = read_request(FWD_WARM_DELAY, (r + 1) % SUBS, -1, 1'b0);
      request[3] = read_request(BWD_WARM_DELAY, (r + SUBS - 1) % SUBS, 1, 1'b1);
      read_addr_nxt[r] = '0;
      for (int u = 0; u < 4; u++) begin
        read_hits_nxt[r][u] = request[u][STORE_ADDR_W];
        if (read_hits_nxt[r][u]) begin
          read_addr_nxt[r] = request[u][STORE_ADDR_W-1:0];
        end
      end
      read_nxt[r] = |read_hits_nxt[r];
    end
  end

  // Register the store ports, one copy per store. Every store is read in the same phases, so
  // several copies decode to the same value, and the keep attribute stops synthesis from merging
  // them onto one net that drives the macros of several stores. Each write address copy also
  // loads only with its own store's write.
  for (genvar r = 0; r < SUBS; r++) begin : g_port
    (* keep *)
    always_ff @(posedge i_clk) begin
      write_r[r] <= write_nxt[r];
      if (write_nxt[r]) begin
        write_addr_r[r] <= write_addr_nxt;
      end
      read_r[r] <= read_nxt[r];
      read_addr_r[r] <= read_addr_nxt[r];
    end
  end

  always_ff @(posedge i_clk) begin
    read_hits_r <= read_hits_nxt;
  end

  assign o_write = write_r;
  assign o_write_addr = write_addr_r;
  assign o_read = read_r;
  assign o_read_addr = read_addr_r;

  // Emit finished segments
  assign out_slot = 5'(edge_r - CNT_W'(BMU_DEPTH + OUT_DELAY));
  assign o_out_first = (out_slot[1:0] == 2'd0);
  assign o_out_sub = out_slot[4:2];

`ifdef FORMAL
  // Same properties as single expressions for the proof, on the decode that the port
  // registers take at the next edge
  for (genvar r = 0; r < SUBS; r++) begin : g_formal
    always_ff @(posedge i_clk) begin
      f_one_reader : assert ((read_hits_nxt[r] & (read_hits_nxt[r] - 4'd1)) == 4'd0);
      f_read_write_apart :
      assert (!(write_nxt[r] && read_nxt[r] && (write_addr_nxt == read_addr_nxt[r])));
    end
  end
`endif

`ifndef SYNTHESIS
  // The port registers hold a decode only from the first edge in reset
  for (genvar r = 0; r < SUBS; r++) begin : g_check
    // Each store serves at most one reader per cycle
    a_one_reader :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (read_hits_r[r] & (read_hits_r[r] - 4'd1)) == 4'd0);

    // No read meets the write of its own word
    a_read_write_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !(o_write[r] && o_read[r] && (o_write_addr[r] == o_read_addr[r])));
  end
`endif

endmodule
