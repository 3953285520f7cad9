// Read line chain

module mk_read_line
  import mk_pkg::*;
  import mk_det_pkg::det_param_t;
#(
    parameter int READERS = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Delayed ADC words and their gate marks
    input logic  [READERS-1:0][LANES-1:0][ADC_W-1:0] i_adc,
    input mark_t                                     i_mark,

    // Zone broadcast, adaptation and code shape
    input  zrow_t                  i_zrow,
    input  logic                   i_zrow_work,
    input  logic                   i_adapt_eq,
    input  logic                   i_adapt_det,
    output logic                   o_wb_valid,
    input  logic                   i_wb_ready,
    output logic  [     SET_W-1:0] o_wb_set,
    output logic  [ZROW_IDX_W-1:0] o_wb_row,
    output logic  [    ZROW_W-1:0] o_wb_data,
    input  logic  [   LAYER_W-1:0] i_code_mb,

    // Conditioned samples and the gate's first beat out of the equalizer
    output logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] o_cond_x,
    output logic                                        o_gate_mark,

    // Gate energy
    output logic                o_energy_valid,
    output logic [        15:0] o_energy,
    output logic [RECORD_W-1:0] o_energy_record,

    // Adapted captures
    input logic i_eq_cap_req,
    input logic [RECORD_W-1:0] i_eq_cap_req_record,
    output logic o_eq_cap_valid,
    output logic [RECORD_W-1:0] o_eq_cap_record,
    output logic [READERS-1:0][mk_eq_pkg::TAPS-1:0][mk_eq_pkg::TAP_W-1:0] o_eq_cap_taps,
    output logic [mk_eq_pkg::TARGET_W-1:0] o_eq_cap_g1,
    output logic [mk_eq_pkg::TARGET_W-1:0] o_eq_cap_g2,
    input logic [RECORD_W-1:0] i_det_record,
    output logic [RECORD_W-1:0] o_det_cap_record,
    output logic [ZROW_DET_ROWS-1:0][ZROW_W-1:0] o_det_cap_rows,

    // Framed beats and framing events
    output logic                                         o_cw_valid,
    output logic                                         o_cw_first,
    output logic                                         o_cw_last,
    output logic [   LANES-1:0]                          o_cw_erase,
    output logic [ READERS-1:0][LANES-1:0][SAMPLE_W-1:0] o_cw_x,
    output logic                                         o_sync,
    output logic                                         o_nosync,
    output logic                                         o_trunc,
    output logic [RECORD_W-1:0]                          o_frame_record,

    // Erased-bit count of each sector whose pad beat left framing
    output logic        o_erase_valid,
    output erase_stat_t o_erase,

    // Zone values of the gate
    output det_param_t o_det_param,

    // Line detector
    output logic                        o_det_valid,
    output logic                        o_det_start,
    output logic                        o_det_stop,
    output logic [LANES-1:0][LLR_W-1:0] o_det_llr
);

  localparam int DET_ROWS = ZROW_DET_CTRL - ZROW_DET + 1;

  // Front end
  logic [READERS-1:0][LANES-1:0] cond_erase;
  mark_t [READERS-1:0] cond_mark;
  logic itr_valid;
  logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] itr_x;
  logic [READERS-1:0][LANES-1:0] itr_erase;
  logic [LANES-1:0] itr_erase_any;
  mark_t itr_mark;
  logic [$clog2(LANES)-1:0] itr_start_lane;
  logic [$clog2(LANES)-1:0] itr_stop_lane;
  logic eq_valid;
  logic [LANES-1:0][EQ_W-1:0] eq_y;
  logic [LANES-1:0] eq_bits;
  logic [LANES-1:0] eq_erase;
  logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] eq_x;
  mark_t eq_mark;
  logic [TAG_W-1:0] energy_tag;

  // Adaptation write-back and captures
  logic eq_wb_valid;
  logic eq_wb_ready;
  logic [SET_W-1:0] eq_wb_set;
  logic [ZROW_IDX_W-1:0] eq_wb_row;
  logic [ZROW_W-1:0] eq_wb_data;
  logic da_wb_valid;
  logic da_wb_ready;
  logic [SET_W-1:0] da_wb_set;
  logic [ZROW_IDX_W-1:0] da_wb_row;
  logic [ZROW_W-1:0] da_wb_data;
  logic [SET_W-1:0] eq_cap_set;
  logic da_cap_valid;

  // Framing
  logic [LANES-1:0][EQ_W-1:0] cw_y;
  logic frame_done;
  logic [TAG_W-1:0] frame_tag;

  // Zone holds and line detector
  logic [DET_ROWS-1:0][ZROW_W-1:0] det_rows;
  logic [1:0][ZROW_W-1:0] frame_rows;
  det_param_t det_param_r;
  logic [SET_W-1:0] det_set;
  logic [ZROW_W-1:0] target_row;
  logic [SET_W-1:0] target_set;
  logic [SET_W-1:0] format_set;


  // Condition each reader
  for (genvar r = 0; r < READERS; r++) begin : g_reader
    mk_cond u_cond (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_adc  (i_adc[r]),
        .i_mark (i_mark),
        .i_zrow (i_zrow),
        .o_x    (o_cond_x[r]),
        .o_erase(cond_erase[r]),
        .o_mark (cond_mark[r])
    );
  end

  mk_itr #(
      .READERS(READERS)
  ) u_itr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_data      (o_cond_x),
      .i_erase     (cond_erase),
      .i_mark      (cond_mark[0]),
      .i_zrow      (i_zrow),
      .o_valid     (itr_valid),
      .o_data      (itr_x),
      .o_erase     (itr_erase),
      .o_mark      (itr_mark),
      .o_start_lane(itr_start_lane),
      .o_stop_lane (itr_stop_lane)
  );

  // Erase a baud sample when any reader flags it
  always_comb begin
    itr_erase_any = '0;
    for (int r = 0; r < READERS; r++) begin
      itr_erase_any = itr_erase_any | itr_erase[r];
    end
  end

  mk_eq #(
      .READERS(READERS)
  ) u_eq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (itr_valid),
      .i_x             (itr_x),
      .i_erase         (itr_erase_any),
      .i_mark          (itr_mark),
      .i_zrow          (i_zrow),
      .i_zrow_work     (i_zrow_work),
      .i_adapt         (i_adapt_eq),
      .o_valid         (eq_valid),
      .o_y             (eq_y),
      .o_bits          (eq_bits),
      .o_erase         (eq_erase),
      .o_x             (eq_x),
      .o_mark          (eq_mark),
      .o_energy_valid  (o_energy_valid),
      .o_energy        (o_energy),
      .o_energy_tag    (energy_tag),
      .o_energy_record (o_energy_record),
      .o_wb_valid      (eq_wb_valid),
      .i_wb_ready      (eq_wb_ready),
      .o_wb_set        (eq_wb_set),
      .o_wb_row        (eq_wb_row),
      .o_wb_data       (eq_wb_data),
      .i_cap_req       (i_eq_cap_req),
      .i_cap_req_record(i_eq_cap_req_record),
      .o_cap_valid     (o_eq_cap_valid),
      .o_cap_record    (o_eq_cap_record),
      .o_cap_set       (eq_cap_set),
      .o_cap_taps      (o_eq_cap_taps),
      .o_cap_g1        (o_eq_cap_g1),
      .o_cap_g2        (o_eq_cap_g2)
  );

  mk_frame #(
      .READERS(READERS)
  ) u_frame (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (eq_valid),
      .i_y      (eq_y),
      .i_bits   (eq_bits),
      .i_erase  (eq_erase),
      .i_x      (eq_x),
      .i_mark   (eq_mark),
      .i_zrow   (i_zrow),
      .i_code_mb(i_code_mb),
      .o_valid  (o_cw_valid),
      .o_first  (o_cw_first),
      .o_last   (o_cw_last),
      .o_y      (cw_y),
      .o_erase  (o_cw_erase),
      .o_x      (o_cw_x),
      .o_sync   (o_sync),
      .o_nosync (o_nosync),
      .o_trunc  (o_trunc),
      .o_done   (frame_done),
      .o_tag    (frame_tag),
      .o_record (o_frame_record)
  );

  // Erasure statistics hook: count flagged codeword bits, pad beat excluded
  logic [ERASE_SUM_W-1:0] erase_sum_r;
  logic [ERASE_SUM_W-1:0] erase_beat;
  logic erase_valid_r;
  erase_stat_t erase_r;

  always_comb begin
    erase_beat = '0;
    for (int i = 0; i < LANES; i++) begin
      erase_beat = erase_beat + ERASE_SUM_W'(o_cw_erase[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      erase_sum_r <= '0;
    end else if (o_cw_valid && !o_cw_last) begin
      erase_sum_r <= (o_cw_first ? '0 : erase_sum_r) + erase_beat;
    end
  end

  // Hand the count on with the tag once framing reports the pad beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      erase_valid_r <= 1'b0;
      erase_r <= '0;
    end else begin
      erase_valid_r <= frame_done;
      if (frame_done) begin
        erase_r.tag <= frame_tag;
        erase_r.count <= (erase_sum_r > ERASE_SUM_W'({ERASE_COUNT_W{1'b1}})) ?
            {ERASE_COUNT_W{1'b1}} : ERASE_COUNT_W'(erase_sum_r);
      end
    end
  end

  assign o_erase_valid = erase_valid_r;
  assign o_erase = erase_r;

  // Take the detector rows of the gate when its first beat leaves the equalizer
  mk_zone_hold #(
      .ROW_FIRST(ZROW_DET),
      .ROWS     (DET_ROWS)
  ) u_det_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_zrow (i_zrow),
      .i_mark (eq_valid && eq_mark.start),
      .o_rows (det_rows),
      .o_set  (det_set)
  );

  mk_zone_hold #(
      .ROW_FIRST(ZROW_TARGET),
      .ROWS     (1)
  ) u_target_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_zrow (i_zrow),
      .i_mark (eq_valid && eq_mark.start),
      .o_rows (target_row),
      .o_set  (target_set)
  );

  mk_zone_hold #(
      .ROW_FIRST(ZROW_FRAME),
      .ROWS     (2)
  ) u_format_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_zrow (i_zrow),
      .i_mark (eq_valid && eq_mark.start),
      .o_rows (frame_rows),
      .o_set  (format_set)
  );

  // Assemble the detector parameters, with the last four mark bits as the start state
  always_ff @(posedge i_clk) begin
    logic sm2_en;
    logic [5:0] mark_len;
    logic [31:0] pattern;
    sm2_en   = frame_rows[1][7];
    mark_len = sm2_en ? frame_rows[1][5:0] : frame_rows[0][21:16];
    pattern  = sm2_en ? frame_rows[1][63:32] : frame_rows[0][63:32];
    det_param_r.g1 <= target_row[7:0];
    det_param_r.g2 <= target_row[15:8];
    det_param_r.head_known <= det_rows[DET_ROWS-1][0] && mark_len >= 6'd4;
    det_param_r.pad_known <= det_rows[DET_ROWS-1][1] && frame_rows[0][71:64] >= 8'd8;
    for (int j = 0; j < 4; j++) begin
      det_param_r.head[j] <= pattern[5'(mark_len-6'(j)-6'd1)];
    end
    det_param_r.pad  <= frame_rows[0][87:80];
    det_param_r.cond <= det_rows[DET_ROWS-2:0];
  end

  mk_det u_det (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (o_cw_valid),
      .i_start  (o_cw_first),
      .i_stop   (o_cw_last),
      .i_y      (cw_y),
      .i_erase  (o_cw_erase),
      .i_apriori('0),
      .i_param  (det_param_r),
      .o_valid  (o_det_valid),
      .o_start  (o_det_start),
      .o_stop   (o_det_stop),
      .o_llr    (o_det_llr)
  );

  // Adapt the detector's predictors and biases from the line decisions
  mk_det_adapt u_det_adapt (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_zrow      (i_zrow),
      .i_zrow_work (i_zrow_work),
      .i_gate_mark (eq_valid && eq_mark.start),
      .i_adapt     (i_adapt_det),
      .i_rows      (det_rows[DET_ROWS-2:0]),
      .i_target    (target_row),
      .i_line_valid(o_cw_valid),
      .i_line_start(o_cw_first),
      .i_line_y    (cw_y),
      .i_line_erase(o_cw_erase),
      .i_det_valid (o_det_valid),
      .i_det_start (o_det_start),
      .i_det_stop  (o_det_stop),
      .i_det_llr   (o_det_llr),
      .i_record    (i_det_record),
      .o_wb_valid  (da_wb_valid),
      .i_wb_ready  (da_wb_ready),
      .o_wb_set    (da_wb_set),
      .o_wb_row    (da_wb_row),
      .o_wb_data   (da_wb_data),
      .o_cap_valid (da_cap_valid),
      .o_cap_record(o_det_cap_record),
      .o_cap_rows  (o_det_cap_rows)
  );

  // Give the equalizer's write-back priority over the detector's
  assign o_wb_valid = eq_wb_valid || da_wb_valid;
  assign o_wb_set = eq_wb_valid ? eq_wb_set : da_wb_set;
  assign o_wb_row = eq_wb_valid ? eq_wb_row : da_wb_row;
  assign o_wb_data = eq_wb_valid ? eq_wb_data : da_wb_data;
  assign eq_wb_ready = i_wb_ready;
  assign da_wb_ready = i_wb_ready && !eq_wb_valid;

  assign o_det_param = det_param_r;
  assign o_gate_mark = eq_valid && eq_mark.start;

  // Keep status outputs that only statistics will use
  logic unused_status;
  assign unused_status = ^{itr_start_lane, itr_stop_lane, eq_bits, energy_tag,
                           cond_mark, eq_cap_set, da_cap_valid, det_set, target_set,
                           format_set};

endmodule
