// Eight-phase equalizer FIR

module mk_fir
  import mk_pkg::*;
#(
    parameter  int READERS = 1,
    parameter  int TAPS    = 16,
    parameter  int TAP_W   = 12,
    localparam int WINDOW  = 3 * LANES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Three beats of baud samples, index 0 oldest
    input logic                                         i_valid,
    input logic [READERS-1:0][WINDOW-1:0][SAMPLE_W-1:0] i_x,
    input logic [READERS-1:0][  TAPS-1:0][   TAP_W-1:0] i_taps,

    output logic                       o_valid,
    output logic [LANES-1:0][EQ_W-1:0] o_y
);

  localparam int PROD_W = SAMPLE_W + TAP_W;
  localparam int GROUP = 4;
  localparam int GROUPS = TAPS / GROUP;
  localparam int PART_W = PROD_W + $clog2(GROUP);
  localparam int SUM_W = PART_W + $clog2(GROUPS * READERS) + 1;
  localparam int FRAC = 8;
  localparam int CENTRE = TAPS / 2;

  logic signed [PROD_W-1:0] prod_r[READERS][LANES][TAPS];
  logic signed [PART_W-1:0] part_r[READERS][LANES][GROUPS];
  logic signed [EQ_W-1:0] y_r[LANES];
  logic [2:0] valid_r;

  // Multiply each tap with its sample, y(n) = sum h(j) x(n + CENTRE - j)
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < READERS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        for (int j = 0; j < TAPS; j++) begin
          prod_r[r][l][j] <= PROD_W'($signed(i_x[r][LANES+l+CENTRE-j])) *
              PROD_W'($signed(i_taps[r][j]));
        end
      end
    end
  end

  // Add the products in groups of four
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < READERS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        for (int g = 0; g < GROUPS; g++) begin
          logic signed [PART_W-1:0] part;
          part = '0;
          for (int k = 0; k < GROUP; k++) begin
            part = part + PART_W'(prod_r[r][l][GROUP*g+k]);
          end
          part_r[r][l][g] <= part;
        end
      end
    end
  end

  // Add the groups, round and saturate
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      logic signed [SUM_W-1:0] sum;
      logic signed [SUM_W-1:0] scaled;
      sum = SUM_W'(1 << (FRAC - 1));
      for (int r = 0; r < READERS; r++) begin
        for (int g = 0; g < GROUPS; g++) begin
          sum = sum + SUM_W'(part_r[r][l][g]);
        end
      end
      scaled = sum >>> FRAC;
      if (scaled > SUM_W'((1 << (EQ_W - 1)) - 1)) begin
        y_r[l] <= EQ_W'((1 << (EQ_W - 1)) - 1);
      end else if (scaled < -SUM_W'(1 << (EQ_W - 1))) begin
        y_r[l] <= EQ_W'(-(1 << (EQ_W - 1)));
      end else begin
        y_r[l] <= EQ_W'(scaled);
      end
    end
  end

  // Carry the valid flag through the three stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[1:0], i_valid};
    end
  end

  assign o_valid = valid_r[2];
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      o_y[l] = y_r[l];
    end
  end

  // Samples outside the taps' reach are never used
  logic unused_window;
  always_comb begin
    unused_window = 1'b0;
    for (int r = 0; r < READERS; r++) begin
      for (int n = 0; n < WINDOW; n++) begin
        if (n < LANES - CENTRE + 1 || n > 2 * LANES - 1 + CENTRE) begin
          unused_window = unused_window ^ (^i_x[r][n]);
        end
      end
    end
  end

endmodule
