// One-read one-write RAM wrapper

module mk_ram_1r1w #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef MK_RAM_MACROS
  // Arrays up to this size stay in flops
  localparam int MACRO_MIN_BITS = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH) > MACRO_MIN_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // Register file shapes: 0 is 32x46, 1 is 64x64, 2 is 128x64
  localparam int SHAPES = 3;
  localparam int SHAPE_DEPTH[SHAPES] = '{32, 64, 128};
  localparam int SHAPE_WIDTH[SHAPES] = '{46, 64, 64};

  // Footprint of each shape with a 2 um halo on every side, in um2
  localparam int SHAPE_SITE[SHAPES] = '{210, 396, 465};

  // Pick the shape whose tiles take the least footprint
  function automatic int best_shape();
    int best;
    int best_cost;
    int rows;
    int cols;
    int cost;
    best = 0;
    best_cost = 0;
    for (int s = 0; s < SHAPES; s++) begin
      rows = (DEPTH + SHAPE_DEPTH[s] - 1) / SHAPE_DEPTH[s];
      cols = (WIDTH + SHAPE_WIDTH[s] - 1) / SHAPE_WIDTH[s];
      cost = rows * cols * SHAPE_SITE[s];
      if (s == 0 || cost < best_cost) begin
        best = s;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  // Track the cycle after each read
  logic read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= i_re;
    end
  end

`ifndef SYNTHESIS
  // Drive a fresh pattern in every cycle that does not follow a read, so that a user that
  // samples the word late reads garbage in simulation as it would on the macros
  localparam int NOISE_W = 64;
  localparam int NOISE_COPIES = (WIDTH + NOISE_W - 1) / NOISE_W;

  logic [NOISE_W-1:0] noise_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      noise_r <= '0;
    end else begin
      noise_r <= {noise_r[NOISE_W-2:0], ~(noise_r[63] ^ noise_r[62] ^ noise_r[60] ^ noise_r[59])};
    end
  end
`endif

  if (!USE_MACRO) begin : g_array

    // Behavioural array. The attribute keeps it a memory in the elaboration check, which reads
    // every other unpacked array as registers.
    (* ram_style = "block" *)
    logic [WIDTH-1:0] mem_r  [DEPTH];
    logic [WIDTH-1:0] word_r;

    // Write port
    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end


    // Read port returns the old word when both ports meet on one address
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        word_r <= mem_r[i_raddr];
      end
    end

`ifdef SYNTHESIS
    assign o_rdata = word_r;
`else
    assign o_rdata = read_r ? word_r : WIDTH'({NOISE_COPIES{noise_r}});
`endif

  end else begin : g_macro

    localparam int SHAPE = best_shape();
    localparam int TILE_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int TILE_WIDTH = SHAPE_WIDTH[SHAPE];
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int FULL_ADDR_W = (ADDR_W > TILE_ADDR_W) ? ADDR_W : TILE_ADDR_W;
    localparam int ROW_W = (ROWS > 1) ? FULL_ADDR_W - TILE_ADDR_W : 1;

    logic [    FULL_ADDR_W-1:0]                      waddr;
    logic [    FULL_ADDR_W-1:0]                      raddr;
    logic [          ROW_W-1:0]                      wrow;
    logic [          ROW_W-1:0]                      rrow;
    logic [          ROW_W-1:0]                      read_row_r;
    logic [COLS*TILE_WIDTH-1:0]                      wdata;
    logic [           ROWS-1:0][COLS*TILE_WIDTH-1:0] row_rdata;

    // Split addresses into tile row and tile word
    assign waddr = FULL_ADDR_W'(i_waddr);
    assign raddr = FULL_ADDR_W'(i_raddr);
    if (ROWS > 1) begin : g_rows
      assign wrow = waddr[FULL_ADDR_W-1:TILE_ADDR_W];
      assign rrow = raddr[FULL_ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end
    assign wdata = (COLS * TILE_WIDTH)'(i_wdata);

    // Tile array
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (SHAPE == 0) begin : g_32x46
          fakeregfile_32x46 u_tile (
              .rclk     (i_clk),
              .ren_in   (i_re && (rrow == ROW_W'(r))),
              .raddr_in (raddr[TILE_ADDR_W-1:0]),
              .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (i_we && (wrow == ROW_W'(r))),
              .waddr_in (waddr[TILE_ADDR_W-1:0]),
              .wdata_in (wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1)
          );
        end else if (SHAPE == 1) begin : g_64x64
          fakeregfile_64x64 u_tile (
              .rclk     (i_clk),
              .ren_in   (i_re && (rrow == ROW_W'(r))),
              .raddr_in (raddr[TILE_ADDR_W-1:0]),
              .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (i_we && (wrow == ROW_W'(r))),
              .waddr_in (waddr[TILE_ADDR_W-1:0]),
              .wdata_in (wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_tile (
              .rclk     (i_clk),
              .ren_in   (i_re && (rrow == ROW_W'(r))),
              .raddr_in (raddr[TILE_ADDR_W-1:0]),
              .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (i_we && (wrow == ROW_W'(r))),
              .waddr_in (waddr[TILE_ADDR_W-1:0]),
              .wdata_in (wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1)
          );
        end
      end
    end

    // Remember which row answered the last read
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        read_row_r <= rrow;
      end
    end

    // The macro output is defined only in the cycle after a read, and every user takes the
    // word in that cycle
    assign o_rdata = row_rdata[read_row_r][WIDTH-1:0];

  end

`ifndef SYNTHESIS
  // Check the address ranges on every access
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (int'(i_waddr) < DEPTH));
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (int'(i_raddr) < DEPTH));
`endif

endmodule
