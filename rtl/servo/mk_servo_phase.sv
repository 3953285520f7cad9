// Servo cell phase and boundary samples

module mk_servo_phase
  import mk_pkg::*;
  import mk_servo_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Current and previous word
    input logic signed [LANES-1:0][SAMPLE_W-1:0] i_x,
    input logic signed [LANES-1:0][SAMPLE_W-1:0] i_x_prev,

    // Acquisition window flags of the current word
    input logic i_acq,
    input logic i_acq_first,

    input logic [9:0] i_threshold,

    // Boundary sample and transition flag, three cycles after the word
    output logic signed [FILT_W-1:0] o_y,
    output logic                     o_flag
);

  localparam int LEVELS = 3;

  // Filter and acquisition registers
  logic signed [FILT_W-1:0] filt_r[PHASES];
  logic [FILT_W-1:0] mag_r[PHASES];
  logic [ENERGY_W-1:0] energy_r[PHASES];
  logic acq_r;
  logic acq_first_r;
  logic acq_d_r;
  logic acq_first_d_r;

  // Comparison tree
  logic [ENERGY_W-1:0] best_value_r[LEVELS][PHASES];
  logic [PHASE_W-1:0] best_index_r[LEVELS][PHASES];
  logic [PHASE_W-1:0] phase;

  // Boundary stream
  logic signed [FILT_W-1:0] y_r;
  logic signed [FILT_W-1:0] y_d_r;
  logic flag_r;

  // Filter every phase over the two words
  always_ff @(posedge i_clk) begin
    logic signed [SAMPLE_W-1:0] w[2*LANES];
    for (int i = 0; i < LANES; i++) begin
      w[i] = i_x_prev[i];
      w[LANES+i] = i_x[i];
    end
    for (int p = 0; p < PHASES; p++) begin
      filt_r[p] <= FILT_W'(w[p+3]) + (FILT_W'(w[p+4]) <<< 1) + FILT_W'(w[p+5]);
    end
  end

  // Take magnitudes
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PHASES; p++) begin
      mag_r[p] <= (filt_r[p] < 0) ? FILT_W'(-filt_r[p]) : FILT_W'(filt_r[p]);
    end
  end

  // Delay the window flags with the words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_r <= 1'b0;
      acq_first_r <= 1'b0;
      acq_d_r <= 1'b0;
      acq_first_d_r <= 1'b0;
    end else begin
      acq_r <= i_acq;
      acq_first_r <= i_acq_first;
      acq_d_r <= acq_r;
      acq_first_d_r <= acq_first_r;
    end
  end

  // Sum the magnitudes over the window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < PHASES; p++) begin
        energy_r[p] <= '0;
      end
    end else if (acq_d_r) begin
      for (int p = 0; p < PHASES; p++) begin
        energy_r[p] <= (acq_first_d_r ? '0 : energy_r[p]) + ENERGY_W'(mag_r[p]);
      end
    end
  end

  // Pick the largest sum, the lower phase on a tie
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < LEVELS; l++) begin
        for (int p = 0; p < PHASES; p++) begin
          best_value_r[l][p] <= '0;
          best_index_r[l][p] <= '0;
        end
      end
    end else begin
      for (int p = 0; p < PHASES / 2; p++) begin
        if (energy_r[2*p] >= energy_r[2*p+1]) begin
          best_value_r[0][p] <= energy_r[2*p];
          best_index_r[0][p] <= PHASE_W'(2 * p);
        end else begin
          best_value_r[0][p] <= energy_r[2*p+1];
          best_index_r[0][p] <= PHASE_W'(2 * p + 1);
        end
      end
      for (int l = 1; l < LEVELS; l++) begin
        for (int p = 0; p < (PHASES >> (l + 1)); p++) begin
          if (best_value_r[l-1][2*p] >= best_value_r[l-1][2*p+1]) begin
            best_value_r[l][p] <= best_value_r[l-1][2*p];
            best_index_r[l][p] <= best_index_r[l-1][2*p];
          end else begin
            best_value_r[l][p] <= best_value_r[l-1][2*p+1];
            best_index_r[l][p] <= best_index_r[l-1][2*p+1];
          end
        end
      end
    end
  end

  // Use the tree output directly, it settles one word before the first boundary
  assign phase = best_index_r[LEVELS-1][0];

  // Select the boundary sample and flag transitions
  always_ff @(posedge i_clk) begin
    logic [FILT_W-1:0] magnitude;
    y_r   <= filt_r[phase];
    y_d_r <= y_r;
    magnitude = (y_r < 0) ? FILT_W'(-y_r) : FILT_W'(y_r);
    flag_r <= ({1'b0, magnitude} >= {2'b00, i_threshold});
  end

  assign o_y = y_d_r;
  assign o_flag = flag_r;

`ifndef SYNTHESIS
  // The first window word restarts the sums
  a_first_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acq_first |-> i_acq);

  // The sums never wrap over one window
  a_energy_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acq_d_r && !acq_first_d_r |-> ({1'b0, energy_r[0]} + 17'(mag_r[0])) < 17'h10000);
`endif

endmodule
