// Engine detector pass feed

module mk_engine_pass
  import mk_pkg::*;
  import mk_engine_pkg::*;
  import mk_det_pkg::det_param_t;
  import mk_ldpc_pkg::APP_W;
#(
    parameter  int READERS       = 1,
    parameter  int Z             = 256,
    parameter  int TAPS          = 16,
    parameter  int TAP_W         = 12,
    localparam int SAMPLE_WORD_W = READERS * LANES * SAMPLE_W + LANES,
    localparam int SAMPLE_ADDR_W = $clog2(PASS_BEATS_MAX)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pass position and sector shape
    input logic                  i_active,
    input logic                  i_abort,
    input logic [PASS_CNT_W-1:0] i_count,
    input logic [    BEAT_W-1:0] i_beats,
    input logic [     COL_W-1:0] i_info_columns,
    input logic                  i_from_samples,

    // Sector parameters from the area
    input logic       [        1:0]                      i_erase_mode,
    input logic       [       15:0]                      i_erase_start,
    input logic       [       15:0]                      i_erase_length,
    input logic       [READERS-1:0][TAPS-1:0][TAP_W-1:0] i_taps,
    input det_param_t                                    i_det_param,

    // Slot samples
    output logic                     o_srd_valid,
    output logic [SAMPLE_ADDR_W-1:0] o_srd_addr,
    input  logic [SAMPLE_WORD_W-1:0] i_srd_data,

    // Column prefetch from the decoder and the channel memory
    output logic                             o_app_re,
    output logic [     COL_W-1:0]            o_app_column,
    input  logic [         Z-1:0][APP_W-1:0] i_app_data,
    output logic                             o_ch_re,
    output logic [     COL_W-1:0]            o_ch_column,
    input  logic [         Z-1:0][LLR_W-1:0] i_ch_data,
    output logic                             o_ext_we,
    output logic [EXT_ADDR_W-1:0]            o_ext_addr,
    output logic [         Z-1:0][EXT_W-1:0] o_ext_data,

    // Detector output
    output logic                        o_det_valid,
    output logic [LANES-1:0][LLR_W-1:0] o_det_llr,
    output logic                        o_pipe_busy
);

  localparam int FIR_DEPTH = DET_START - FIR_START;
  localparam int APP_LEAD = PREFETCH_DATA - APP_LATENCY;
  localparam int CH_LEAD = PREFETCH_DATA - 1;

  // Window of sample words
  logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] mid_x_r;
  logic [LANES-1:0] mid_erase_r;
  logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] old_x_r;
  logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] new_x;
  logic [LANES-1:0] new_erase;
  logic [READERS-1:0][3*LANES-1:0][SAMPLE_W-1:0] fir_x;
  logic fir_valid;
  logic fir_out_valid;
  logic [LANES-1:0][EQ_W-1:0] fir_y;

  // Erasures
  logic [PASS_CNT_W-1:0] fir_beat;
  logic [CW_POS_W-1:0] shortened;
  logic [CW_POS_W-1:0] position;
  logic [LANES-1:0] erase_fir;
  logic [FIR_DEPTH-1:0][LANES-1:0] erase_pipe_r;
  logic [FIR_DEPTH-1:0] fir_pipe_r;

  // A priori feeder
  logic [PASS_CNT_W-1:0] det_beat;
  logic [PASS_CNT_W-1:0] data_beat;
  logic [PASS_CNT_W-1:0] app_beat;
  logic [PASS_CNT_W-1:0] ch_beat;
  logic prefetch;
  logic [Z-1:0][EXT_W-1:0] extrinsic;
  logic [Z-1:0][LLR_W-1:0] apriori_r;
  logic [LANES-1:0][LLR_W-1:0] det_apriori;

  // Detector
  logic det_valid;
  logic det_start;
  logic det_stop;
  logic det_clear_r;
  logic det_rst_n;
  logic det_out_start;
  logic det_out_stop;
  logic srd_busy_r;
  logic [1:0] srd_pipe_r;

  // Request one sample word per cycle
  assign o_srd_valid = i_active && (i_count < PASS_CNT_W'(i_beats));
  assign o_srd_addr  = SAMPLE_ADDR_W'(i_count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      srd_pipe_r <= '0;
    end else begin
      srd_pipe_r <= {srd_pipe_r[0], o_srd_valid};
    end
  end

  // Split the returned word into samples and flags
  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        new_x[r][l] = i_srd_data[SAMPLE_W*(LANES*r+l)+:SAMPLE_W];
      end
    end
    new_erase = i_srd_data[READERS*LANES*SAMPLE_W+:LANES];
    if (!srd_pipe_r[1]) begin
      new_x = '0;
      new_erase = '0;
    end
  end

  // Shift the window, empty at the pass start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mid_x_r <= '0;
      mid_erase_r <= '0;
      old_x_r <= '0;
    end else if (i_active && i_count < PASS_CNT_W'(SRD_LATENCY)) begin
      mid_x_r <= '0;
      mid_erase_r <= '0;
      old_x_r <= '0;
    end else if (i_active) begin
      mid_x_r <= new_x;
      mid_erase_r <= new_erase;
      old_x_r <= mid_x_r;
    end
  end

  // Equalize beat count - 3 from words count - 4 to count - 2
  assign fir_beat = i_count - PASS_CNT_W'(FIR_START);
  assign fir_valid = i_active && (i_count >= PASS_CNT_W'(FIR_START))
      && (fir_beat < PASS_CNT_W'(i_beats));

  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        fir_x[r][l] = old_x_r[r][l];
        fir_x[r][LANES+l] = mid_x_r[r][l];
        fir_x[r][2*LANES+l] = new_x[r][l];
      end
    end
  end

  mk_fir #(
      .READERS(READERS),
      .TAPS   (TAPS),
      .TAP_W  (TAP_W)
  ) u_fir (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fir_valid),
      .i_x    (fir_x),
      .i_taps (i_taps),
      .o_valid(fir_out_valid),
      .o_y    (fir_y)
  );

  // Place each lane in the codeword, parity beats past the shortened bits
  assign shortened = (CW_POS_W'(i_info_columns) << 8) - CW_POS_W'(PAYLOAD_BITS);
  assign position = (CW_POS_W'(fir_beat) << 3)
      + ((fir_beat >= PASS_CNT_W'(PAYLOAD_BEATS)) ? shortened : '0);

  // Apply the erasure mode
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [CW_POS_W:0] offset;
      offset = {1'b0, position} + (CW_POS_W + 1)'(l) - (CW_POS_W + 1)'(i_erase_start);
      case (i_erase_mode)
        ERASE_IGNORE: erase_fir[l] = 1'b0;
        ERASE_WINDOW:
        erase_fir[l] = !offset[CW_POS_W] && (offset < (CW_POS_W + 1)'(i_erase_length));
        default: erase_fir[l] = mid_erase_r[l];
      endcase
    end
  end

  // Carry the flags alongside the FIR
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      erase_pipe_r <= '0;
      fir_pipe_r   <= '0;
    end else begin
      erase_pipe_r <= {erase_pipe_r[FIR_DEPTH-2:0], erase_fir};
      fir_pipe_r   <= {fir_pipe_r[FIR_DEPTH-2:0], fir_valid};
    end
  end

  // Prefetch each column ahead of its first beat at the detector
  assign data_beat = i_count - PASS_CNT_W'(PREFETCH_DATA);
  assign app_beat = i_count - PASS_CNT_W'(APP_LEAD);
  assign ch_beat = i_count - PASS_CNT_W'(CH_LEAD);
  assign prefetch = i_active && !i_from_samples && is_first_beat(data_beat, i_beats);

  assign o_app_re = i_active && !i_from_samples && is_first_beat(app_beat, i_beats);
  assign o_app_column = column_of(app_beat, i_info_columns);
  assign o_ch_re = i_active && !i_from_samples && is_first_beat(ch_beat, i_beats);
  assign o_ch_column = column_of(ch_beat, i_info_columns);

  // Take the extrinsic of every lane, APP minus channel
  always_comb begin
    for (int i = 0; i < Z; i++) begin
      extrinsic[i] = EXT_W'($signed(i_app_data[i])) - EXT_W'($signed(i_ch_data[i]));
    end
  end

  assign o_ext_we   = prefetch;
  assign o_ext_addr = EXT_ADDR_W'(column_ordinal(data_beat));
  assign o_ext_data = extrinsic;

  // Load the column's a priori, then shift one beat per detector input
  always_ff @(posedge i_clk) begin
    if (prefetch) begin
      for (int i = 0; i < Z; i++) begin
        if ($signed(extrinsic[i]) > EXT_W'(31)) begin
          apriori_r[i] <= LLR_W'(31);
        end else if ($signed(extrinsic[i]) < -EXT_W'(32)) begin
          apriori_r[i] <= LLR_W'(-32);
        end else begin
          apriori_r[i] <= LLR_W'(extrinsic[i]);
        end
      end
    end else if (det_valid) begin
      apriori_r <= {{LANES{LLR_W'(0)}}, apriori_r[Z-1:LANES]};
    end
  end

  // Present beat count - 6 to the detector
  assign det_beat = i_count - PASS_CNT_W'(DET_START);
  assign det_valid = i_active && (i_count >= PASS_CNT_W'(DET_START))
      && (det_beat < PASS_CNT_W'(i_beats));
  assign det_start = det_beat == '0;
  assign det_stop = det_beat == PASS_CNT_W'(i_beats) - 1'b1;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      det_apriori[l] = (i_from_samples || det_stop) ? '0 : apriori_r[l];
    end
  end

  // Reset the detector before beat 0 and after an abort
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      det_clear_r <= 1'b0;
    end else begin
      det_clear_r <= i_abort || (i_active && i_count == PASS_CNT_W'(DET_RESET - 1));
    end
  end

  assign det_rst_n = i_rst_n && !det_clear_r;

  mk_det u_det (
      .i_clk    (i_clk),
      .i_rst_n  (det_rst_n),
      .i_valid  (det_valid),
      .i_start  (det_start),
      .i_stop   (det_stop),
      .i_y      (fir_y),
      .i_erase  (erase_pipe_r[FIR_DEPTH-1]),
      .i_apriori(det_apriori),
      .i_param  (i_det_param),
      .o_valid  (o_det_valid),
      .o_start  (det_out_start),
      .o_stop   (det_out_stop),
      .o_llr    (o_det_llr)
  );

  // Report reads and FIR stages still in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      srd_busy_r <= 1'b0;
    end else begin
      srd_busy_r <= o_srd_valid;
    end
  end

  assign o_pipe_busy = srd_busy_r || (srd_pipe_r != '0) || (fir_pipe_r != '0) || fir_out_valid;

  // Markers are implied by the pass count
  logic unused_markers;
  assign unused_markers = det_out_start ^ det_out_stop;

`ifndef SYNTHESIS
  // FIR output lines up with the detector input
  a_fir_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (det_valid && !i_abort) |-> fir_out_valid);
  // Prefetch reads meet their data in the same cycle
  a_prefetch_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_app_re |-> ##(APP_LATENCY) (prefetch || !i_active));
`endif

endmodule
