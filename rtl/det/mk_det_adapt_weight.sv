// Detector weight and offset adaptation

module mk_det_adapt_weight
  import mk_det_pkg::*;
  import mk_det_adapt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Load from the weights of the rows, and updates with the power gradients
    input logic                                  i_load,
    input logic        [CONDS-1:0][WEIGHT_W-1:0] i_load_weight,
    input logic                                  i_update,
    input logic signed [CONDS-1:0][  PSUM_W-1:0] i_grad,
    input logic        [      3:0]               i_shift,

    // Power estimates in use
    output logic [CONDS-1:0][POWER_W-1:0] o_power,

    // Mapping of the estimates held at a stop beat
    input  logic                           i_close,
    output logic                           o_mapped,
    output logic [CONDS-1:0][WEIGHT_W-1:0] o_weight,
    output logic [CONDS-1:0][OFFSET_W-1:0] o_offset
);

  // Working values
  logic [POWER_ACC_W-1:0] power_acc_r[CONDS];

  // Mapping stages
  logic map1_valid_r;
  logic [CONDS-1:0][EXP_W-1:0] map1_exp_r;
  logic [CONDS-1:0][RECIP_W-1:0] map1_recip_r;
  logic [CONDS-1:0][LOG_W-1:0] map1_log_r;
  logic [LOG_W-1:0] log_tree[2*CONDS-1];
  logic [LOG_W-1:0] log_min;
  logic map2_valid_r;
  logic [CONDS-1:0][WEIGHT_W-1:0] map2_weight_r;
  logic [CONDS-1:0][LOG_W-1:0] map2_log_r;
  logic [LOG_W-1:0] map2_min_r;


  // Load each estimate near 16384 / W, or step it with its gradient
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CONDS; c++) begin
      if (i_load) begin
        logic [EXP_W+MANT_W-1:0] parts;
        logic [RECIP_W-1:0] start;
        parts = split_value(POWER_W'(i_load_weight[c]));
        start = recip_shift(recip_table(parts[MANT_W-1:0]), parts[EXP_W+MANT_W-1:MANT_W]);
        power_acc_r[c] <= {POWER_W'(start), ADAPT_FRAC'(0)};
      end else if (i_update) begin
        power_acc_r[c] <= power_step(power_acc_r[c], i_grad[c], i_shift);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CONDS; c++) begin
      o_power[c] = power_acc_r[c][POWER_ACC_W-1-:POWER_W];
    end
  end

  // Split every estimate and look up its reciprocal and logarithm
  always_ff @(posedge i_clk) begin
    if (i_close) begin
      for (int c = 0; c < CONDS; c++) begin
        logic [EXP_W+MANT_W-1:0] parts;
        parts = split_value(o_power[c]);
        map1_exp_r[c]   <= parts[EXP_W+MANT_W-1:MANT_W];
        map1_recip_r[c] <= recip_table(parts[MANT_W-1:0]);
        map1_log_r[c]   <= log_table(parts[EXP_W+MANT_W-1:MANT_W], parts[MANT_W-1:0]);
      end
    end
  end

  // Shift the reciprocals into weights and find the smallest logarithm in a tree of pairs
  always_comb begin
    for (int c = 0; c < CONDS; c++) begin
      log_tree[CONDS-1+c] = map1_log_r[c];
    end
    for (int node = CONDS - 2; node >= 0; node--) begin
      log_tree[node] = (log_tree[2*node+2] < log_tree[2*node+1]) ? log_tree[2*node+2] :
          log_tree[2*node+1];
    end
  end

  assign log_min = log_tree[0];

  always_ff @(posedge i_clk) begin
    if (map1_valid_r) begin
      for (int c = 0; c < CONDS; c++) begin
        logic [RECIP_W-1:0] weight;
        weight = recip_shift(map1_recip_r[c], map1_exp_r[c]);
        if (weight > RECIP_W'((1 << WEIGHT_W) - 1)) begin
          map2_weight_r[c] <= '1;
        end else if (weight == '0) begin
          map2_weight_r[c] <= WEIGHT_W'(1);
        end else begin
          map2_weight_r[c] <= WEIGHT_W'(weight);
        end
      end
      map2_log_r <= map1_log_r;
      map2_min_r <= log_min;
    end
  end

  // Form the offsets against the smallest logarithm, rounded to metric LSBs
  always_comb begin
    for (int c = 0; c < CONDS; c++) begin
      logic [LOG_W:0] above;
      above = ((LOG_W + 1)'(map2_log_r[c] - map2_min_r) + (LOG_W + 1)'(2)) >> 2;
      o_offset[c] = (above > (LOG_W + 1)'((1 << OFFSET_W) - 1)) ? '1 : OFFSET_W'(above);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map1_valid_r <= 1'b0;
      map2_valid_r <= 1'b0;
    end else begin
      map1_valid_r <= i_close;
      map2_valid_r <= map1_valid_r;
    end
  end

  assign o_mapped = map2_valid_r;
  assign o_weight = map2_weight_r;

`ifndef SYNTHESIS
  // Check that a stop beat never meets a load or an update of the estimates
  a_close_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close |-> !i_load && !i_update);

  // Check that the mapping pipeline is never restarted while it runs
  a_map_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close |-> !map1_valid_r);
`endif

endmodule
