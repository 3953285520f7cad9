// Single-port RAM wrapper

module mk_ram_1p #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef MK_RAM_MACROS
  // Arrays up to this size stay in flops
  localparam int MACRO_MIN_BITS = 4096;
  localparam bit USE_MACRO = (WIDTH * DEPTH) > MACRO_MIN_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // RAM shapes: 2048x39, 256x256, 64x256, 256x32 and 512x8
  localparam int SHAPES = 5;
  localparam int SHAPE_DEPTH[SHAPES] = '{2048, 256, 64, 256, 512};
  localparam int SHAPE_WIDTH[SHAPES] = '{39, 256, 256, 32, 8};

  // Footprint of each shape with a 2 um halo on every side, in um2
  localparam int SHAPE_SITE[SHAPES] = '{4151, 3278, 1892, 569, 376};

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
      read_r <= i_en && !i_we;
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

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          word_r <= mem_r[i_addr];
        end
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

    logic [    FULL_ADDR_W-1:0]                      addr;
    logic [          ROW_W-1:0]                      row;
    logic [          ROW_W-1:0]                      read_row_r;
    logic [COLS*TILE_WIDTH-1:0]                      wdata;
    logic [           ROWS-1:0][COLS*TILE_WIDTH-1:0] row_rdata;

    // Split the address into tile row and tile word
    assign addr = FULL_ADDR_W'(i_addr);
    if (ROWS > 1) begin : g_rows
      assign row = addr[FULL_ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign row = '0;
    end
    assign wdata = (COLS * TILE_WIDTH)'(i_wdata);

    // Tile array
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (SHAPE == 0) begin : g_2048x39
          fakeram7_2048x39 u_tile (
              .clk    (i_clk),
              .ce_in  (i_en && (row == ROW_W'(r))),
              .we_in  (i_we),
              .addr_in(addr[TILE_ADDR_W-1:0]),
              .wd_in  (wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == 1) begin : g_256x256
          fakeram7_256x256 u_tile (
              .clk    (i_clk),
              .ce_in  (i_en && (row == ROW_W'(r))),
              .we_in  (i_we),
              .addr_in(addr[TILE_ADDR_W-1:0]),
              .wd_in  (wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == 2) begin : g_64x256
          fakeram7_64x256 u_tile (
              .clk    (i_clk),
              .ce_in  (i_en && (row == ROW_W'(r))),
              .we_in  (i_we),
              .addr_in(addr[TILE_ADDR_W-1:0]),
              .wd_in  (wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == 3) begin : g_256x32
          fakeram7_256x32 u_tile (
              .clk    (i_clk),
              .ce_in  (i_en && (row == ROW_W'(r))),
              .we_in  (i_we),
              .addr_in(addr[TILE_ADDR_W-1:0]),
              .wd_in  (wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_512x8
          fakeram_512x8 u_tile (
              .clk    (i_clk),
              .ce_in  (i_en && (row == ROW_W'(r))),
              .we_in  (i_we),
              .addr_in(addr[TILE_ADDR_W-1:0]),
              .wd_in  (wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // Remember which row answered the last read
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        read_row_r <= row;
      end
    end

    // The macro output is defined only in the cycle after a read, and every user takes the
    // word in that cycle
    assign o_rdata = row_rdata[read_row_r][WIDTH-1:0];

  end

`ifndef SYNTHESIS
  // Check the address range on every access
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH));
`endif

endmodule
