// Detector predictor and bias adaptation

module mk_det_adapt
  import mk_pkg::*;
  import mk_det_pkg::*;
  import mk_det_adapt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Zone rows, and the gate's start marker leaving the equalizer
    input zrow_t i_zrow,
    input logic  i_zrow_work,
    input logic  i_gate_mark,
    input logic  i_adapt,

    // Rows 12 to 21 and 7 of the gate, switched at the same marker
    input logic [ZROW_DET_ROWS-1:0][ZROW_W-1:0] i_rows,
    input logic [       ZROW_W-1:0]             i_target,

    // Line detector input beat
    input logic                       i_line_valid,
    input logic                       i_line_start,
    input logic [LANES-1:0][EQ_W-1:0] i_line_y,
    input logic [LANES-1:0]           i_line_erase,

    // Line detector output beat and its record
    input logic                           i_det_valid,
    input logic                           i_det_start,
    input logic                           i_det_stop,
    input logic [   LANES-1:0][LLR_W-1:0] i_det_llr,
    input logic [RECORD_W-1:0]            i_record,

    // Adapted rows for the working copy
    output logic                  o_wb_valid,
    input  logic                  i_wb_ready,
    output logic [     SET_W-1:0] o_wb_set,
    output logic [ZROW_IDX_W-1:0] o_wb_row,
    output logic [    ZROW_W-1:0] o_wb_data,

    // Final values of each sector
    output logic                                 o_cap_valid,
    output logic [     RECORD_W-1:0]             o_cap_record,
    output logic [ZROW_DET_ROWS-1:0][ZROW_W-1:0] o_cap_rows
);

  localparam int SAMPLE_W_ALL = LANES * EQ_W + LANES + 2;
  localparam int PTR_W = $clog2(SAMPLE_DEPTH);
  localparam int WO_W = WEIGHT_W + OFFSET_W;
  localparam int LOAD_COUNT_W = 4;
  localparam int ROW_INDEX_W = $clog2(ZROW_DET_ROWS);

  // Sample delay
  logic [PTR_W-1:0] sample_ptr_r;
  logic [SAMPLE_W_ALL-1:0] sample_out;
  logic [SAMPLE_W_ALL-1:0] sample_out_r;
  logic [LANES-1:0][EQ_W-1:0] late_y;
  logic [LANES-1:0] late_erase;
  logic late_valid;
  logic late_start;

  // Copy flags and control row of the next and current gate
  logic [ZROW_DET_ROWS-1:0] next_work_r;
  logic [$bits(adapt_ctrl_t)-1:0] next_ctrl_r;
  logic [SET_W-1:0] next_set_r;
  logic [ZROW_DET_ROWS-1:0] cur_work_r;
  adapt_ctrl_t cur_ctrl_r;
  logic [SET_W-1:0] cur_set_r;
  logic [ZROW_IDX_W-1:0] det_offset;

  // Live values
  logic live_valid_r;
  logic [SET_W-1:0] live_set_r;
  logic [RECORD_W-1:0] live_record_r;
  adapt_ctrl_t ctrl_r;
  logic enable_r;
  logic open_r;
  logic [LOAD_COUNT_W-1:0] count_r;
  logic [TARGET_W-1:0] g1_r;
  logic [TARGET_W-1:0] g2_r;
  logic signed [PRED_ACC_W-1:0] pred_acc_r[CONDS][TAPS];
  logic signed [BIAS_ACC_W-1:0] bias_acc_r[CONDS];
  logic [CONDS-1:0][WO_W-1:0] weight_offset_r;
  logic reloaded_r;
  adapt_cond_t [CONDS-1:0] cond_use;
  det_cond_t [CONDS-1:0] load_cond;
  logic [ZROW_DET_ROWS-1:0][ZROW_W-1:0] final_rows;
  logic load;
  logic keep;
  logic close;
  logic update;
  logic [3:0] shift_pred;
  logic [3:0] shift_bias;
  logic [3:0] shift_weight;

  // Power estimates, and their weights and offsets at a stop beat
  logic [CONDS-1:0][POWER_W-1:0] power;
  logic [CONDS-1:0][WEIGHT_W-1:0] load_weight;
  logic mapped;
  logic [CONDS-1:0][WEIGHT_W-1:0] mapped_weight;
  logic [CONDS-1:0][OFFSET_W-1:0] mapped_offset;
  logic map_weights_r;
  logic [1:0] mapping_r;
  logic [RECORD_W-1:0] close_record_r;

  // Gradients
  logic grad_valid;
  logic signed [CONDS-1:0][TAPS-1:0][DSUM_W-1:0] grad_pred;
  logic signed [CONDS-1:0][ESUM_W-1:0] grad_bias;
  logic signed [CONDS-1:0][PSUM_W-1:0] grad_power;

  // Write-back and capture
  logic superseded_r;
  logic supersede;
  logic wb_push;
  logic wb_update;
  logic [ZROW_DET_ROWS-1:0][ZROW_W-1:0] wb_rows;
  logic [ZROW_DET_ROWS-1:0][ZROW_W-1:0] wb_mapped_rows;
  logic cap_valid_r;
  logic [RECORD_W-1:0] cap_record_r;

  // Replace the weight and offset fields of the packed condition rows
  function automatic logic [ZROW_DET_ROWS-1:0][ZROW_W-1:0] with_weights(
      input logic [ZROW_DET_ROWS-1:0][ZROW_W-1:0] rows,
      input logic [CONDS-1:0][WEIGHT_W-1:0] weight, input logic [CONDS-1:0][OFFSET_W-1:0] offset);
    det_cond_t [CONDS-1:0] conds;
    conds = rows;
    for (int c = 0; c < CONDS; c++) begin
      conds[c].weight = weight[c];
      conds[c].offset = offset[c];
    end
    return conds;
  endfunction

  // Delay the line samples by the detector latency
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_ptr_r <= '0;
    end else begin
      sample_ptr_r <= sample_ptr_r + 1'b1;
    end
  end

  mk_ram_1r1w #(
      .WIDTH(SAMPLE_W_ALL),
      .DEPTH(SAMPLE_DEPTH)
  ) u_samples (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_rst_n),
      .i_waddr(sample_ptr_r),
      .i_wdata({i_line_valid, i_line_valid && i_line_start, i_line_erase, i_line_y}),
      .i_re   (i_rst_n),
      .i_raddr(sample_ptr_r + 1'b1),
      .o_rdata(sample_out)
  );

  // Register the store output, because the detector's output register adds a cycle to 128
  always_ff @(posedge i_clk) begin
    sample_out_r <= sample_out;
  end

  assign {late_valid, late_start, late_erase, late_y} = sample_out_r;

  // Take the copy flags and row 23 of the next gate
  assign det_offset = i_zrow.index - ZROW_IDX_W'(ZROW_DET);

  always_ff @(posedge i_clk) begin
    if (i_zrow.valid && (int'(i_zrow.index) >= ZROW_DET)
        && (int'(i_zrow.index) < ZROW_DET + ZROW_DET_ROWS)) begin
      next_work_r[det_offset[ROW_INDEX_W-1:0]] <= i_zrow_work;
    end
    if (i_zrow.valid && (i_zrow.index == ZROW_IDX_W'(ZROW_DET_ADAPT))) begin
      next_ctrl_r <= i_zrow.data[$bits(adapt_ctrl_t)-1:0];
    end
    if (i_gate_mark) begin
      cur_work_r <= next_work_r;
      cur_ctrl_r <= next_ctrl_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_set_r <= '0;
      cur_set_r  <= '0;
    end else begin
      if (i_zrow.valid && (i_zrow.index == ZROW_IDX_W'(ZROW_DET))) begin
        next_set_r <= i_zrow.set;
      end
      if (i_gate_mark) begin
        cur_set_r <= next_set_r;
      end
    end
  end

  // Load at a start beat, keep live values of the same set, reload when a better sync restarts
  assign load = i_det_valid && i_det_start;
  assign keep = live_valid_r && !open_r && (live_set_r == cur_set_r) && (&cur_work_r);
  assign close = i_det_valid && i_det_stop && open_r;
  assign update = i_det_valid && open_r && !i_det_start && !i_det_stop && grad_valid
      && (count_r >= LOAD_COUNT_W'(UPDATE_LAG)) && enable_r;
  assign load_cond = i_rows;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_valid_r <= 1'b0;
      live_set_r <= '0;
      live_record_r <= '0;
      ctrl_r <= '0;
      enable_r <= 1'b0;
      open_r <= 1'b0;
      count_r <= '0;
    end else if (load) begin
      live_valid_r <= 1'b1;
      live_set_r <= cur_set_r;
      live_record_r <= i_record;
      ctrl_r <= cur_ctrl_r;
      enable_r <= i_adapt;
      open_r <= 1'b1;
      count_r <= LOAD_COUNT_W'(1);
    end else if (i_det_valid) begin
      if (i_det_stop) begin
        open_r <= 1'b0;
      end
      if (count_r != '1) begin
        count_r <= count_r + 1'b1;
      end
    end
  end

  // Take the target of the sector, which the line detector also uses
  always_ff @(posedge i_clk) begin
    if (load) begin
      g1_r <= i_target[TARGET_W-1:0];
      g2_r <= i_target[2*TARGET_W-1:TARGET_W];
    end
  end

  // Load or adapt the predictor taps and biases of all conditions
  assign shift_pred   = 4'd15 - ctrl_r.mu_pred;
  assign shift_bias   = 4'd15 - ctrl_r.mu_bias;
  assign shift_weight = 4'd15 - ctrl_r.mu_weight;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CONDS; c++) begin
      if (load && !keep) begin
        pred_acc_r[c][0] <= {$signed(load_cond[c].p1), ADAPT_FRAC'(0)};
        pred_acc_r[c][1] <= {$signed(load_cond[c].p2), ADAPT_FRAC'(0)};
        pred_acc_r[c][2] <= {$signed(load_cond[c].p3), ADAPT_FRAC'(0)};
        bias_acc_r[c] <= {$signed(load_cond[c].bias), ADAPT_FRAC'(0)};
      end else if (update) begin
        if (!ctrl_r.freeze_pred) begin
          for (int j = 0; j < TAPS; j++) begin
            pred_acc_r[c][j] <= pred_step(pred_acc_r[c][j], grad_pred[c][j], shift_pred);
          end
        end
        if (!ctrl_r.freeze_bias) begin
          bias_acc_r[c] <= bias_step(bias_acc_r[c], grad_bias[c], shift_bias);
        end
      end
    end
  end

  // Keep the live weights and offsets, which a weight-adapting sector replaces at its capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reloaded_r <= 1'b0;
    end else if (load && !keep) begin
      reloaded_r <= 1'b1;
    end else if (close) begin
      reloaded_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CONDS; c++) begin
      if (load && !keep) begin
        weight_offset_r[c] <= {load_cond[c].offset, load_cond[c].weight};
      end else if (mapped && map_weights_r && !reloaded_r) begin
        weight_offset_r[c] <= {mapped_offset[c], mapped_weight[c]};
      end
    end
  end

  // Adapt the power estimates and map them to weights and offsets
  always_comb begin
    for (int c = 0; c < CONDS; c++) begin
      load_weight[c] = load_cond[c].weight;
    end
  end

  mk_det_adapt_weight u_weight (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (load && !keep),
      .i_load_weight(load_weight),
      .i_update     (update && ctrl_r.weight_adapt),
      .i_grad       (grad_power),
      .i_shift      (shift_weight),
      .o_power      (power),
      .i_close      (close),
      .o_mapped     (mapped),
      .o_weight     (mapped_weight),
      .o_offset     (mapped_offset)
  );

  // Present the values in use and pack them as rows 12 to 21
  always_comb begin
    det_cond_t [CONDS-1:0] conds;
    for (int c = 0; c < CONDS; c++) begin
      for (int j = 0; j < TAPS; j++) begin
        cond_use[c].p[j] = pred_acc_r[c][j][PRED_ACC_W-1-:TAP_W];
      end
      cond_use[c].bias = bias_acc_r[c][BIAS_ACC_W-1-:BIAS_W];
      cond_use[c].power = power[c];
      conds[c].p1 = cond_use[c].p[0];
      conds[c].p2 = cond_use[c].p[1];
      conds[c].p3 = cond_use[c].p[2];
      conds[c].bias = cond_use[c].bias;
      {conds[c].offset, conds[c].weight} = weight_offset_r[c];
    end
    final_rows = conds;
  end

  mk_det_adapt_grad u_grad (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_event      (i_det_valid),
      .i_start      (i_det_start),
      .i_stop       (i_det_stop),
      .i_llr        (i_det_llr),
      .i_y          (late_y),
      .i_erase      (late_erase),
      .i_g1         (g1_r),
      .i_g2         (g2_r),
      .i_cond       (cond_use),
      .i_shift_pred (shift_pred),
      .i_shift_bias (shift_bias),
      .i_shift_power(shift_weight),
      .o_valid      (grad_valid),
      .o_pred       (grad_pred),
      .o_bias       (grad_bias),
      .o_power      (grad_power)
  );

  // A later broadcast of the same set supersedes the sector's values
  assign supersede = live_valid_r && i_zrow.valid && (i_zrow.index == ZROW_IDX_W'(ZROW_DET))
      && (i_zrow.set == live_set_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      superseded_r <= 1'b0;
    end else if (load) begin
      superseded_r <= 1'b0;
    end else if (supersede) begin
      superseded_r <= 1'b1;
    end
  end

  // Hold the rows back from the stop beat until the mapped weights and offsets are in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_weights_r <= 1'b0;
      mapping_r <= '0;
    end else begin
      mapping_r <= {mapping_r[0], close};
      if (close) begin
        map_weights_r <= enable_r && ctrl_r.weight_adapt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (close) begin
      close_record_r <= live_record_r;
    end
  end

  // Queue the rows at the stop beat, complete them with the mapped weights and send them in order
  assign wb_push = close && enable_r && !superseded_r;
  assign wb_update = mapped && map_weights_r;
  assign wb_mapped_rows = with_weights(wb_rows, mapped_weight, mapped_offset);

  mk_wb_queue #(
      .ROWS     (ZROW_DET_ROWS),
      .FIRST_ROW(ZROW_DET)
  ) u_wb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (close),
      .i_rows       (final_rows),
      .i_update     (wb_update),
      .i_update_rows(wb_mapped_rows),
      .i_push       (wb_push),
      .i_set        (live_set_r),
      .i_clear      (supersede),
      .i_hold       (|mapping_r),
      .o_wb_valid   (o_wb_valid),
      .i_wb_ready   (i_wb_ready),
      .o_wb_set     (o_wb_set),
      .o_wb_row     (o_wb_row),
      .o_wb_data    (o_wb_data),
      .o_rows       (wb_rows)
  );

  // Capture the final values of every sector
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r <= 1'b0;
    end else begin
      cap_valid_r <= mapped;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mapped) begin
      cap_record_r <= close_record_r;
    end
  end

  assign o_cap_valid  = cap_valid_r;
  assign o_cap_record = cap_record_r;
  assign o_cap_rows   = wb_rows;

  // The sample store keeps the input flags only for the alignment check
  logic unused_late;
  assign unused_late = ^{late_valid, late_start, i_target[ZROW_W-1:2*TARGET_W], det_offset};

`ifndef SYNTHESIS
  // Check that every detector output beat meets the samples of its own input beat
  a_sample_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_det_valid |-> late_valid && (late_start == i_det_start));

  // Check that a start beat inside an open sector restarts the same record
  a_restart_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load && open_r |-> i_record == live_record_r);
`endif

endmodule
