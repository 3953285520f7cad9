// Single-port RAM macro model

module mk_fakeram_model #(
    parameter int WORDS  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int NOISE_W = 64;
  localparam int NOISE_COPIES = (WIDTH + NOISE_W - 1) / NOISE_W;

  logic [WIDTH-1:0] mem_r[WORDS];
  logic [NOISE_W-1:0] noise_r;
  logic [WIDTH-1:0] noise;

  // Step a pattern that stands in for the undefined output. The macro has no reset, so the
  // pattern starts from the simulator's initial value.
  always_ff @(posedge i_clk) begin
    noise_r <= {noise_r[NOISE_W-2:0], ~(noise_r[63] ^ noise_r[62] ^ noise_r[60] ^ noise_r[59])};
  end

  assign noise = WIDTH'({NOISE_COPIES{noise_r}});

  // Drive the pattern on a cycle without a read, so that a user that samples the word late fails
  always_ff @(posedge i_clk) begin
    if (i_ce && i_we) begin
      mem_r[i_addr] <= i_wdata;
      o_rdata <= noise;
    end else if (i_ce) begin
      o_rdata <= mem_r[i_addr];
    end else begin
      o_rdata <= noise;
    end
  end

endmodule
