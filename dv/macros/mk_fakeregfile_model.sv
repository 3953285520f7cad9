// Register file macro model

module mk_fakeregfile_model #(
    parameter int WORDS  = 64,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = $clog2(WORDS)
) (
    input  logic              i_rclk,
    input  logic              i_ren,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_wclk,
    input  logic              i_wen,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask
);

  localparam int NOISE_W = 64;
  localparam int NOISE_COPIES = (WIDTH + NOISE_W - 1) / NOISE_W;

  logic [WIDTH-1:0] mem_r[WORDS];
  logic [NOISE_W-1:0] noise_r;
  logic [WIDTH-1:0] noise;

  // Step a pattern that stands in for the undefined output. The macro has no reset, so the
  // pattern starts from the simulator's initial value.
  always_ff @(posedge i_rclk) begin
    noise_r <= {noise_r[NOISE_W-2:0], ~(noise_r[63] ^ noise_r[62] ^ noise_r[60] ^ noise_r[59])};
  end

  assign noise = WIDTH'({NOISE_COPIES{noise_r}});

  // Write the masked bits
  always_ff @(posedge i_wclk) begin
    if (i_wen) begin
      mem_r[i_waddr] <= (i_wdata & i_wmask) | (mem_r[i_waddr] & ~i_wmask);
    end
  end

  // Read the old word, and drive the pattern on a cycle without a read
  always_ff @(posedge i_rclk) begin
    if (i_ren) begin
      o_rdata <= mem_r[i_raddr];
    end else begin
      o_rdata <= noise;
    end
  end

endmodule
