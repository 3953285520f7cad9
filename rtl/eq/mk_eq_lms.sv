// Equalizer LMS of taps and target

module mk_eq_lms
  import mk_pkg::*;
  import mk_eq_pkg::*;
#(
    parameter  int READERS = 1,
    localparam int WINDOW  = 3 * LANES
) (
    input logic i_clk,
    input logic i_rst_n,

    // FIR event, the cycle after the first beat, and the window of the beat six events back
    input logic                                         i_event,
    input logic                                         i_first,
    input logic [READERS-1:0][WINDOW-1:0][SAMPLE_W-1:0] i_x_old,

    // Slicer errors and decisions of each output beat, a(k-2) at bit 0
    input logic                        i_err_valid,
    input logic [LANES-1:0][ERR_W-1:0] i_err,
    input logic [LANES+1:0]            i_symbols,

    // Markers of the beat after the event's beat
    input logic i_next_start,
    input logic i_next_stop,

    // Values and controls of the gate, taken at the load
    input logic     [ READERS-1:0][TAPS-1:0][TAP_W-1:0] i_taps,
    input logic     [TARGET_W-1:0]                      i_g1,
    input logic     [TARGET_W-1:0]                      i_g2,
    input logic                                         i_keep_taps,
    input logic                                         i_keep_target,
    input eq_ctrl_t                                     i_ctrl,
    input logic                                         i_enable,

    // Values in use
    output logic [ READERS-1:0][TAPS-1:0][TAP_W-1:0] o_taps,
    output logic [TARGET_W-1:0]                      o_g1,
    output logic [TARGET_W-1:0]                      o_g2,

    // The gate closes at this event
    output logic o_close
);

  localparam int ENTRY_W = LANES * ERR_W + LANES + 2;
  localparam int PROD_W = ERR_W + SAMPLE_W;
  localparam int PART_W = PROD_W + 2;
  localparam int GRAD_W = PROD_W + 4;
  localparam int TPART_W = ERR_W + 2;
  localparam int TGRAD_W = ERR_W + 5;
  localparam int LOAD_WAIT = 9;
  localparam int POP_WAIT = 6;
  localparam int LOAD_COUNT_W = 4;

  // Error FIFO
  logic fifo_ready;
  logic fifo_valid;
  logic pop;
  logic [ENTRY_W-1:0] fifo_head;
  logic [$clog2(EQ_FIFO_DEPTH+1)-1:0] fifo_level;
  logic [2:0] armed_r;
  logic [LANES-1:0][ERR_W-1:0] head_err;
  logic [LANES+1:0] head_symbols;

  // Gradient pipeline
  logic v1_r;
  logic v2_r;
  logic v3_r;
  logic signed [PROD_W-1:0] prod_r[READERS][TAPS][LANES];
  logic signed [ERR_W-1:0] tprod_r[2][LANES];
  logic signed [PART_W-1:0] part_r[READERS][TAPS][2];
  logic signed [TPART_W-1:0] tpart_r[2][2];
  logic signed [GRAD_W-1:0] grad_r[READERS][TAPS];
  logic signed [TGRAD_W-1:0] tgrad_r[2];

  // Working values and gate state
  logic signed [TAP_ACC_W-1:0] tap_acc_r[READERS][TAPS];
  logic signed [TARGET_ACC_W-1:0] target_acc_r[2];
  logic open_r;
  logic closing_r;
  logic [LOAD_COUNT_W-1:0] count_r;
  eq_ctrl_t ctrl_r;
  logic enable_r;
  logic load;
  logic update;
  logic [3:0] shift_fir;
  logic [3:0] shift_target;

  // Queue the errors of every output beat
  mk_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(EQ_FIFO_DEPTH)
  ) u_errors (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_err_valid),
      .o_ready(fifo_ready),
      .i_data ({i_symbols, i_err}),
      .o_valid(fifo_valid),
      .i_ready(pop),
      .o_data (fifo_head),
      .o_level(fifo_level)
  );

  assign {head_symbols, head_err} = fifo_head;

  // Take the beat six events back once six events have passed since reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= '0;
    end else if (i_event && (armed_r != 3'(POP_WAIT))) begin
      armed_r <= armed_r + 1'b1;
    end
  end

  assign pop = i_event && (armed_r == 3'(POP_WAIT));

  // Multiply errors with samples and decisions
  always_ff @(posedge i_clk) begin
    if (pop) begin
      for (int r = 0; r < READERS; r++) begin
        for (int j = 0; j < TAPS; j++) begin
          for (int l = 0; l < LANES; l++) begin
            prod_r[r][j][l] <= PROD_W'($signed(head_err[l])) *
                PROD_W'($signed(i_x_old[r][LANES+l+TAPS/2-j]));
          end
        end
      end
      for (int l = 0; l < LANES; l++) begin
        tprod_r[0][l] <= head_symbols[l+1] ? $signed(head_err[l]) : -$signed(head_err[l]);
        tprod_r[1][l] <= head_symbols[l] ? $signed(head_err[l]) : -$signed(head_err[l]);
      end
    end
  end

  // Add lanes 0 to 3 and 4 to 7
  always_ff @(posedge i_clk) begin
    if (i_event) begin
      for (int r = 0; r < READERS; r++) begin
        for (int j = 0; j < TAPS; j++) begin
          for (int h = 0; h < 2; h++) begin
            logic signed [PART_W-1:0] part;
            part = '0;
            for (int l = 0; l < LANES / 2; l++) begin
              part = part + PART_W'(prod_r[r][j][LANES/2*h+l]);
            end
            part_r[r][j][h] <= part;
          end
        end
      end
      for (int i = 0; i < 2; i++) begin
        for (int h = 0; h < 2; h++) begin
          logic signed [TPART_W-1:0] tpart;
          tpart = '0;
          for (int l = 0; l < LANES / 2; l++) begin
            tpart = tpart + TPART_W'(tprod_r[i][LANES/2*h+l]);
          end
          tpart_r[i][h] <= tpart;
        end
      end
    end
  end

  // Add the halves and the rounding constant of the step
  assign shift_fir = 4'd15 - ctrl_r.mu_fir;
  assign shift_target = 4'd15 - ctrl_r.mu_target;

  always_ff @(posedge i_clk) begin
    if (i_event) begin
      for (int r = 0; r < READERS; r++) begin
        for (int j = 0; j < TAPS; j++) begin
          grad_r[r][j] <= GRAD_W'(part_r[r][j][0]) + GRAD_W'(part_r[r][j][1]) +
              GRAD_W'(round_half(shift_fir));
        end
      end
      for (int i = 0; i < 2; i++) begin
        tgrad_r[i] <= TGRAD_W'(tpart_r[i][0]) + TGRAD_W'(tpart_r[i][1]) +
            TGRAD_W'(round_half(shift_target));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v1_r <= 1'b0;
      v2_r <= 1'b0;
      v3_r <= 1'b0;
    end else if (i_event) begin
      v1_r <= pop;
      v2_r <= v1_r;
      v3_r <= v2_r;
    end
  end

  // Track the gate, loaded at the event before its start beat
  // A start on the first beat after reset has no event before it, so it loads in the cycle
  // after that beat, which keeps the beat count of the update instants.
  // A stop on the start beat closes the gate at the next event, as if it came one beat later,
  // because the load event may be closing the previous gate already.
  assign load = (i_event || i_first) && i_next_start;
  assign o_close = i_event && open_r && (i_next_start || i_next_stop || closing_r);
  assign update = i_event && open_r && !i_next_start && !i_next_stop && !closing_r && v3_r
      && (count_r >= LOAD_COUNT_W'(LOAD_WAIT)) && enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r    <= 1'b0;
      closing_r <= 1'b0;
      count_r   <= '0;
      ctrl_r    <= '0;
      enable_r  <= 1'b0;
    end else if (load) begin
      open_r    <= 1'b1;
      closing_r <= i_next_stop;
      count_r   <= '0;
      ctrl_r    <= i_ctrl;
      enable_r  <= i_enable;
    end else if (i_event) begin
      if (i_next_stop || closing_r) begin
        open_r <= 1'b0;
      end
      closing_r <= 1'b0;
      if (count_r != '1) begin
        count_r <= count_r + 1'b1;
      end
    end
  end

  // Load or adapt the taps
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < READERS; r++) begin
      for (int j = 0; j < TAPS; j++) begin
        if (load && !i_keep_taps) begin
          tap_acc_r[r][j] <= {$signed(i_taps[r][j]), TAP_FRAC'(0)};
        end else if (update && !ctrl_r.freeze_fir) begin
          tap_acc_r[r][j] <= tap_step(tap_acc_r[r][j], grad_r[r][j], shift_fir);
        end
      end
    end
  end

  // Load or adapt the target inside its limits
  always_ff @(posedge i_clk) begin
    if (load && !i_keep_target) begin
      target_acc_r[0] <= {$signed(i_g1), TARGET_FRAC'(0)};
      target_acc_r[1] <= {$signed(i_g2), TARGET_FRAC'(0)};
    end else if (update && !ctrl_r.freeze_target) begin
      target_acc_r[0] <= target_step(target_acc_r[0], tgrad_r[0], shift_target, ctrl_r.g1_limit);
      target_acc_r[1] <= target_step(target_acc_r[1], tgrad_r[1], shift_target, ctrl_r.g2_limit);
    end
  end

  // Drive the values in use
  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      for (int j = 0; j < TAPS; j++) begin
        o_taps[r][j] = tap_acc_r[r][j][TAP_ACC_W-1-:TAP_W];
      end
    end
  end

  assign o_g1 = target_acc_r[0][TARGET_ACC_W-1-:TARGET_W];
  assign o_g2 = target_acc_r[1][TARGET_ACC_W-1-:TARGET_W];

  // The FIFO level is not needed
  logic unused_level;
  assign unused_level = ^fifo_level;

`ifndef SYNTHESIS
  // Check that the error FIFO never overflows
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_err_valid |-> fifo_ready);

  // Check that the beat six events back is always queued
  a_fifo_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> fifo_valid);

  // Check that no update follows a stop marker until the next start marker
  logic stopped_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stopped_r <= 1'b1;
    end else if ((i_event || i_first) && (i_next_start || i_next_stop)) begin
      stopped_r <= i_next_stop;
    end
  end

  a_no_update_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stopped_r |-> !update);
`endif

endmodule
