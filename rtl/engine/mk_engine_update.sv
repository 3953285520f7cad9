// Engine channel and APP update

module mk_engine_update
  import mk_pkg::*;
  import mk_engine_pkg::*;
  import mk_ldpc_pkg::APP_W;
  import mk_ldpc_pkg::APP_MAX;
#(
    parameter int Z = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pass position and sector shape
    input logic                  i_active,
    input logic [PASS_CNT_W-1:0] i_count,
    input logic [    BEAT_W-1:0] i_beats,
    input logic [     COL_W-1:0] i_info_columns,
    input logic                  i_from_samples,

    // Detector output
    input logic                        i_det_valid,
    input logic [LANES-1:0][LLR_W-1:0] i_det_llr,

    // Extrinsic memory read
    output logic                             o_ext_re,
    output logic [EXT_ADDR_W-1:0]            o_ext_addr,
    input  logic [         Z-1:0][EXT_W-1:0] i_ext_data,

    // Decoder APP write, or column load from samples
    output logic                        o_app_we,
    output logic [COL_W-1:0]            o_app_column,
    output logic [    Z-1:0][APP_W-1:0] o_app_data,
    output logic                        o_load_valid,
    output logic [COL_W-1:0]            o_load_column,
    output logic [    Z-1:0][LLR_W-1:0] o_load_llr,

    // Channel memory write
    output logic                        o_ch_we,
    output logic [COL_W-1:0]            o_ch_column,
    output logic [    Z-1:0][LLR_W-1:0] o_ch_data
);

  localparam logic signed [LLR_W-1:0] KNOWN_ZERO = LLR_W'((1 << (LLR_W - 1)) - 1);
  localparam int INFO_WORDS = PAYLOAD_BEATS / COLUMN_BEATS + 1;

  logic [PASS_CNT_W-1:0] out_beat;
  logic [PASS_CNT_W-1:0] read_beat;
  logic [PASS_CNT_W-1:0] write_beat;
  logic ext_re_r;
  logic [EXT_ADDR_W-1:0] ext_addr_r;
  logic collect;
  logic [4:0] slot;
  logic [Z-1:0][LLR_W-1:0] column_r;
  logic update;
  logic fill;
  logic [COL_W-1:0] fill_column;
  logic [Z-1:0][APP_W-1:0] app_new;

  // Collect the detector's beats of one column, unused lanes known zeros
  assign out_beat = i_count - PASS_CNT_W'(COLLECT_START);
  assign collect  = i_active && i_det_valid && (out_beat < PASS_CNT_W'(i_beats) - 1'b1);
  assign slot     = column_beat(out_beat);

  always_ff @(posedge i_clk) begin
    if (collect) begin
      if (slot == '0) begin
        for (int i = 0; i < Z; i++) begin
          column_r[i] <= KNOWN_ZERO;
        end
      end
      for (int l = 0; l < LANES; l++) begin
        column_r[LANES*slot+l] <= i_det_llr[l];
      end
    end
  end

  // Read the column's extrinsic one cycle ahead of its update. The read enable
  // and address are decoded from the count a cycle early and driven from flops,
  // because they fan out to every tile of the extrinsic memory.
  assign read_beat = i_count - PASS_CNT_W'(UPDATE_START - 2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ext_re_r <= 1'b0;
    end else begin
      ext_re_r <= i_active && !i_from_samples && is_last_beat(read_beat, i_beats);
    end
  end

  always_ff @(posedge i_clk) begin
    ext_addr_r <= EXT_ADDR_W'(column_ordinal(read_beat));
  end

  assign o_ext_re = ext_re_r;
  assign o_ext_addr = ext_addr_r;

  // Update the column once its last beat is in
  assign write_beat = i_count - PASS_CNT_W'(UPDATE_START);
  assign update = i_active && is_last_beat(write_beat, i_beats);

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      logic signed [EXT_W:0] sum;
      sum = (EXT_W + 1)'($signed(i_ext_data[i])) + (EXT_W + 1)'($signed(column_r[i]));
      if (sum > (EXT_W + 1)'(APP_MAX)) begin
        app_new[i] = APP_W'(APP_MAX);
      end else if (sum < -(EXT_W + 1)'(APP_MAX)) begin
        app_new[i] = APP_W'(-APP_MAX);
      end else begin
        app_new[i] = APP_W'(sum);
      end
    end
  end

  assign o_app_we = update && !i_from_samples;
  assign o_app_column = column_of(write_beat, i_info_columns);
  assign o_app_data = app_new;

  assign o_ch_we = update;
  assign o_ch_column = column_of(write_beat, i_info_columns);
  assign o_ch_data = column_r;

  // Load shortened columns first, then each column as it completes
  assign fill_column = COL_W'(INFO_WORDS) + COL_W'(i_count);
  assign fill = i_active && i_from_samples
      && (i_count + PASS_CNT_W'(INFO_WORDS) < PASS_CNT_W'(i_info_columns));

  assign o_load_valid = (update && i_from_samples) || fill;
  assign o_load_column = fill ? fill_column : column_of(write_beat, i_info_columns);
  assign o_load_llr = fill ? '0 : column_r;

`ifndef SYNTHESIS
  // Every column is complete when it is written
  a_collect_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_active && out_beat < PASS_CNT_W'(i_beats) && i_count >= PASS_CNT_W'(COLLECT_START))
      |-> i_det_valid);
  // Fill and column loads never meet
  a_fill_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fill && update));
`endif

endmodule
