// Read path from ADC words to the read stream

module mk_read_path
  import mk_pkg::*;
  import mk_sched_pkg::*;
  import mk_slot_pkg::*;
  import mk_det_pkg::det_param_t;
  import mk_engine_pkg::PASS_BEATS_MAX;
  import mk_commit_pkg::commit_job_t;
#(
    parameter  int READERS        = 1,
    parameter  int ENGINES        = 2,
    parameter  int SLOTS          = 8,
    parameter  int RECOVERY_SLOTS = 2,
    parameter  int Z              = 256,
    localparam int RECORDS        = 2 * SLOTS,
    localparam int BUFFERS        = SLOTS + RECOVERY_SLOTS,
    localparam int REC_W          = $clog2(RECORDS),
    localparam int BUF_W          = $clog2(BUFFERS),
    localparam int ENG_W          = (ENGINES > 1) ? $clog2(ENGINES) : 1,
    localparam int SAMPLE_WORD_W  = READERS * LANES * SAMPLE_W + LANES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [READERS-1:0][LANES-1:0][ADC_W-1:0] i_adc_data,

    // Read gate events, one cycle after the pins
    input logic             i_rd_start,
    input logic             i_rd_stop,
    input logic [SET_W-1:0] i_gate_set,
    input logic [TAG_W-1:0] i_gate_tag,

    input zrow_t i_zrow,

    // Adaptation enables, copy flag of the broadcast and write-back of adapted rows
    input  logic                  i_zrow_work,
    input  logic                  i_adapt_eq,
    input  logic                  i_adapt_det,
    output logic                  o_wb_valid,
    input  logic                  i_wb_ready,
    output logic [     SET_W-1:0] o_wb_set,
    output logic [ZROW_IDX_W-1:0] o_wb_row,
    output logic [    ZROW_W-1:0] o_wb_data,

    // Decoder list writes and code shape
    input logic                            i_dec_we,
    input logic [               NNZ_W-1:0] i_dec_addr,
    input logic [mk_ldpc_pkg::ENTRY_W-1:0] i_dec_entry,
    input logic [             LAYER_W-1:0] i_code_mb,
    input logic [               COL_W-1:0] i_code_nb,
    input logic                            i_code_valid,

    // Credit pool cap and read-back
    input  logic        [CREDIT_W-2:0] i_credit_cap,
    output logic signed [CREDIT_W-1:0] o_credit,

    // Recovery register region
    input  logic                  i_rec_valid,
    input  logic                  i_rec_write,
    input  logic [          11:0] i_rec_addr,
    input  logic [APB_DATA_W-1:0] i_rec_wdata,
    output logic [APB_DATA_W-1:0] o_rec_rdata,
    output logic                  o_rec_error,

    // Read stream
    output logic              o_rs_tvalid,
    input  logic              i_rs_tready,
    output logic [DATA_W-1:0] o_rs_tdata,
    output logic              o_rs_tuser,
    output logic              o_rs_tlast,

    // Events for the registers
    output logic                     o_stat_valid,
    output status_beat_t             o_stat,
    output logic                     o_overrun,
    output logic         [TAG_W-1:0] o_overrun_tag,
    output logic                     o_forced,
    output logic                     o_busy,

    // Servo gate events, one cycle after the pins, and the servo stream
    input  logic               i_sv_start,
    input  logic               i_sv_stop,
    output logic               o_ss_tvalid,
    input  logic               i_ss_tready,
    output logic [SERVO_W-1:0] o_ss_tdata,
    output logic               o_ss_tlast,
    output logic [       15:0] o_servo_drop,
    output logic [       15:0] o_servo_miss,
    output logic [       15:0] o_servo_trunc
);

  // The ADC words wait for the gate events and the first zone rows
  localparam int ADC_DELAY = 4;
  localparam int ADMIT_DELAY = 2;
  localparam int STOP_DELAY = 1;
  localparam int ID_DEPTH = 4;
  localparam int BACK_ROWS = 2;
  localparam int DET_ROWS = ZROW_DET_CTRL - ZROW_DET + 1;
  localparam int TAPS = 16;
  localparam int TAP_W = 12;
  localparam int CAPTURE_DEPTH = 4;
  localparam int SAMPLE_ADDR_ENG_W = $clog2(PASS_BEATS_MAX);

  // Input delay and markers
  logic [READERS-1:0][LANES-1:0][ADC_W-1:0] adc_r[ADC_DELAY];
  mark_t start_mark_r[ADC_DELAY-ADMIT_DELAY];
  logic stop_r[ADC_DELAY-STOP_DELAY];
  logic open_r;
  logic [TAG_W-1:0] pending_tag_r;
  logic [SET_W-1:0] pending_set_r;
  mark_t adc_mark;

  // Scheduler results for the gate
  logic gate_admit;
  logic gate_refuse;
  logic [REC_W-1:0] gate_record;
  logic [OVERRUN_W-1:0] overrun_count;
  logic [TAG_W-1:0] overrun_tag;

  // Front end
  logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] cond_x;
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
  logic energy_valid;
  logic [15:0] energy;
  logic [TAG_W-1:0] energy_tag;
  logic [RECORD_W-1:0] energy_record;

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
  logic eq_cap_valid;
  logic [RECORD_W-1:0] eq_cap_record;
  logic [SET_W-1:0] eq_cap_set;
  logic [READERS-1:0][mk_eq_pkg::TAPS-1:0][mk_eq_pkg::TAP_W-1:0] eq_cap_taps;
  logic [mk_eq_pkg::TARGET_W-1:0] eq_cap_g1;
  logic [mk_eq_pkg::TARGET_W-1:0] eq_cap_g2;
  logic da_cap_valid;
  logic [RECORD_W-1:0] da_cap_record;
  logic [ZROW_DET_ROWS-1:0][ZROW_W-1:0] da_cap_rows;

  // Framing
  logic cw_valid;
  logic cw_first;
  logic cw_last;
  logic [LANES-1:0][EQ_W-1:0] cw_y;
  logic [LANES-1:0] cw_erase;
  logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] cw_x;
  logic frame_sync;
  logic frame_nosync;
  logic frame_trunc;
  logic frame_done;
  logic [TAG_W-1:0] frame_tag;
  logic [RECORD_W-1:0] frame_record;

  // Line detector
  logic [DET_ROWS-1:0][ZROW_W-1:0] det_rows;
  logic [ZROW_W-1:0] target_row;
  logic [1:0][ZROW_W-1:0] frame_rows;
  det_param_t det_param_r;
  logic det_valid;
  logic det_start;
  logic det_stop;
  logic [LANES-1:0][LLR_W-1:0] det_llr;

  // Line writer
  logic line_valid;
  logic [REC_W-1:0] line_record;
  logic line_has_buffer;
  logic [BUF_W-1:0] line_buffer;
  logic [REC_W-1:0] line_record_r;
  logic line_has_buffer_r;
  logic [BUF_W-1:0] line_buffer_r;
  logic [REC_W-1:0] smp_record;
  logic [BUF_W-1:0] smp_buffer;
  logic smp_has_buffer;
  logic id_push;
  logic id_valid;
  logic [REC_W+BUF_W:0] id_head;
  logic [REC_W+BUF_W:0] llr_id_r;
  logic [REC_W+BUF_W:0] llr_id;
  logic llr_has_buffer;
  logic [REC_W-1:0] llr_record;
  logic [BUF_W-1:0] llr_buffer;
  logic line_end;
  logic dropped;
  logic id_room;
  logic [$clog2(ID_DEPTH+1)-1:0] id_level;
  logic [SET_W-1:0] det_set;
  logic [SET_W-1:0] target_set;
  logic [SET_W-1:0] format_set;
  logic [SET_W-1:0] back_set;

  // Back-end fields kept per record from the gate's broadcast
  logic [BACK_ROWS-1:0][ZROW_W-1:0] back_rows;
  logic bcast_armed_r;
  logic [REC_W-1:0] bcast_record_r;
  param_t [RECORDS-1:0] record_param_r;
  logic [RECORDS-1:0][15:0] record_energy_r;

  // Scheduler
  logic param_valid;
  logic [REC_W-1:0] param_record;
  logic [BUF_W-1:0] param_buffer;
  logic [SET_W-1:0] param_set;
  logic [BUFFERS-1:0][15:0] buffer_seed;
  logic [ENGINES-1:0] dispatch_valid;
  logic [REC_W-1:0] dispatch_record;
  logic [BUF_W-1:0] dispatch_buffer;
  logic [ENGINES-1:0] dispatch_gen;
  logic [ENGINES-1:0] abort;
  logic [ENGINES-1:0] abort_done;
  logic [ENGINES-1:0] done;
  logic [ENGINES-1:0][REC_W-1:0] done_record;
  logic [ENGINES-1:0] done_gen;
  status_e [ENGINES-1:0] done_status;
  logic [ENGINES-1:0][ITER_W-1:0] done_iterations;
  logic [ENGINES-1:0][CYCLES_W-1:0] done_cycles;
  logic [ENGINES-1:0][GLOBAL_W-1:0] done_globals;
  logic [ENGINES-1:0] global_start;
  logic [ENGINES-1:0] global_ok;
  logic commit_valid;
  logic [REC_W-1:0] commit_record;
  logic [BUF_W-1:0] commit_buffer;
  status_e commit_status;
  logic commit_has_data;
  logic commit_decoded;
  logic [TAG_W-1:0] commit_tag;
  logic [SET_W-1:0] commit_set;
  logic [ITER_W-1:0] commit_iterations;
  logic [GLOBAL_W-1:0] commit_globals;
  logic [CYCLES_W-1:0] commit_cycles;
  logic commit_done;
  status_e commit_done_status;
  logic recovery_valid;
  logic [BUF_W-1:0] recovery_buffer;
  logic [TAG_W-1:0] recovery_tag;
  status_e recovery_status;
  logic recovery_release;
  logic [BUF_W-1:0] recovery_release_buffer;

  // Recovery jobs and results
  logic dispatch_recovery;
  logic rjob_request;
  logic [BUF_W-1:0] rjob_request_buffer;
  logic [ENGINES-1:0] rjob_done;
  logic [ENGINES-1:0][BUF_W-1:0] rjob_buffer;
  status_e [ENGINES-1:0] rjob_status;
  logic [ENGINES-1:0][ITER_W-1:0] rjob_iterations;
  logic [ENGINES-1:0][GLOBAL_W-1:0] rjob_globals;
  logic [ENGINES-1:0][CYCLES_W-1:0] rjob_cycles;
  logic rec_area_rd_valid;
  logic [BUF_W-1:0] rec_area_rd_buffer;
  logic [AREA_ADDR_W-1:0] rec_area_rd_word;
  logic [AREA_WORD_W-1:0] rec_area_rd_data;
  logic rec_area_wr_valid;
  logic [BUF_W-1:0] rec_area_wr_buffer;
  logic [AREA_ADDR_W-1:0] rec_area_wr_word;
  logic [AREA_WORD_W-1:0] rec_area_wr_data;
  logic result_valid;
  logic [BUF_W-1:0] result_buffer;
  status_beat_t result_beat;
  logic result_has_data;
  logic result_taken;
  mk_recovery_pkg::rslot_e [RECOVERY_SLOTS-1:0] rslot_state;

  // Commit arbitration between records and recovery results
  logic held_valid_r;
  commit_job_t held_job_r;
  logic result_run_r;
  logic [BUF_W-1:0] result_run_buffer_r;
  logic normal_idle;
  logic result_start;
  logic commit_take;
  commit_job_t commit_job;
  commit_job_t result_job;

  owner_e [BUFFERS-1:0] owner;
  logic [BUFFERS-1:0][REC_W-1:0] owner_record;
  logic [BUFFERS-1:0][ENG_W-1:0] owner_engine;
  logic sched_busy;
  logic rec_reg_ready;
  logic signed [CREDIT_W-1:0] credit;

  // Equalizer and detector values of the sector in framing, and their captures
  logic [ZROW_FIR_ROWS*ZROW_W-1:0] fir_rows;
  logic [SET_W-1:0] fir_set;
  logic [READERS-1:0][TAPS-1:0][TAP_W-1:0] sector_taps_r;
  logic [15:0] sector_target_r;
  det_param_t sector_det_r;
  capture_t capture_in;
  capture_t capture;
  logic capture_push;
  logic capture_pop;
  logic capture_valid;
  logic capture_room;
  logic [$clog2(CAPTURE_DEPTH+1)-1:0] capture_level;

  // Parameter area writer
  logic line_end_r;
  logic area_busy_r;
  logic [AREA_ADDR_W-1:0] area_word_r;
  logic [REC_W-1:0] area_record_r;
  logic [BUF_W-1:0] area_buffer_r;
  area_t area_image;
  logic [AREA_WORDS-1:0][AREA_WORD_W-1:0] area_words;
  logic area_valid;
  logic area_done;
  logic [REC_W-1:0] area_record;
  logic [BUF_W-1:0] area_buffer;
  logic [AREA_ADDR_W-1:0] area_word;

  // Engine slot ports
  logic [ENGINES-1:0] eng_prd_valid;
  logic [ENGINES-1:0][AREA_ADDR_W-1:0] eng_prd_addr;
  logic [ENGINES-1:0][AREA_WORD_W-1:0] eng_prd_data;
  logic [ENGINES-1:0] eng_srd_valid;
  logic [ENGINES-1:0][SAMPLE_ADDR_ENG_W-1:0] eng_srd_addr;
  logic [ENGINES-1:0] eng_rd_valid;
  logic [ENGINES-1:0][LLR_ADDR_W-1:0] eng_rd_addr;
  logic [ENGINES-1:0][LLR_WORD_W-1:0] eng_rd_data;
  logic [ENGINES-1:0][SAMPLE_WORD_W-1:0] eng_srd_data;
  logic [ENGINES-1:0] eng_wr_valid;
  logic [ENGINES-1:0][REC_W-1:0] eng_wr_record;
  logic [ENGINES-1:0][BITS_ADDR_W-1:0] eng_wr_addr;
  logic [ENGINES-1:0][BITS_WORD_W-1:0] eng_wr_data;
  logic [ENGINES-1:0] eng_busy;

  // Commit
  commit_job_t job;
  logic job_ready;
  logic com_rd_valid;
  logic [BITS_ADDR_W-1:0] com_rd_addr;
  logic com_rsp_valid;
  logic [BITS_WORD_W-1:0] com_rsp_bits;
  logic [BITS_WORD_W-1:0] com_rsp_signs;

  // Delay the ADC words until the gate's record is known
  always_ff @(posedge i_clk) begin
    adc_r[0] <= i_adc_data;
    for (int k = 1; k < ADC_DELAY; k++) begin
      adc_r[k] <= adc_r[k-1];
    end
  end

  // Hold the gate fields until the scheduler admits or refuses the gate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_set_r <= '0;
      pending_tag_r <= '0;
      open_r <= 1'b0;
    end else begin
      if (i_rd_start) begin
        pending_set_r <= i_gate_set;
        pending_tag_r <= i_gate_tag;
      end
      if (gate_admit) begin
        open_r <= 1'b1;
      end else if (i_rd_stop) begin
        open_r <= 1'b0;
      end
    end
  end

  // Mark the first word of an admitted gate and the first word after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < ADC_DELAY - ADMIT_DELAY; k++) begin
        start_mark_r[k] <= '0;
      end
      for (int k = 0; k < ADC_DELAY - STOP_DELAY; k++) begin
        stop_r[k] <= 1'b0;
      end
    end else begin
      start_mark_r[0] <= '0;
      if (gate_admit) begin
        start_mark_r[0].start <= 1'b1;
        start_mark_r[0].set <= pending_set_r;
        start_mark_r[0].tag <= pending_tag_r;
        start_mark_r[0].record <= RECORD_W'(gate_record);
      end
      for (int k = 1; k < ADC_DELAY - ADMIT_DELAY; k++) begin
        start_mark_r[k] <= start_mark_r[k-1];
      end
      stop_r[0] <= i_rd_stop && (open_r || gate_admit);
      for (int k = 1; k < ADC_DELAY - STOP_DELAY; k++) begin
        stop_r[k] <= stop_r[k-1];
      end
    end
  end

  always_comb begin
    adc_mark = start_mark_r[ADC_DELAY-ADMIT_DELAY-1];
    adc_mark.stop = stop_r[ADC_DELAY-STOP_DELAY-1];
  end

  // Condition each reader
  for (genvar r = 0; r < READERS; r++) begin : g_reader
    mk_cond u_cond (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_adc  (adc_r[ADC_DELAY-1][r]),
        .i_mark (adc_mark),
        .i_zrow (i_zrow),
        .o_x    (cond_x[r]),
        .o_erase(cond_erase[r]),
        .o_mark (cond_mark[r])
    );
  end

  mk_itr #(
      .READERS(READERS)
  ) u_itr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_data      (cond_x),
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
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (itr_valid),
      .i_x            (itr_x),
      .i_erase        (itr_erase_any),
      .i_mark         (itr_mark),
      .i_zrow         (i_zrow),
      .i_zrow_work    (i_zrow_work),
      .i_adapt        (i_adapt_eq),
      .o_valid        (eq_valid),
      .o_y            (eq_y),
      .o_bits         (eq_bits),
      .o_erase        (eq_erase),
      .o_x            (eq_x),
      .o_mark         (eq_mark),
      .o_energy_valid (energy_valid),
      .o_energy       (energy),
      .o_energy_tag   (energy_tag),
      .o_energy_record(energy_record),
      .o_wb_valid     (eq_wb_valid),
      .i_wb_ready     (eq_wb_ready),
      .o_wb_set       (eq_wb_set),
      .o_wb_row       (eq_wb_row),
      .o_wb_data      (eq_wb_data),
      .o_cap_valid    (eq_cap_valid),
      .o_cap_record   (eq_cap_record),
      .o_cap_set      (eq_cap_set),
      .o_cap_taps     (eq_cap_taps),
      .o_cap_g1       (eq_cap_g1),
      .o_cap_g2       (eq_cap_g2)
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
      .o_valid  (cw_valid),
      .o_first  (cw_first),
      .o_last   (cw_last),
      .o_y      (cw_y),
      .o_erase  (cw_erase),
      .o_x      (cw_x),
      .o_sync   (frame_sync),
      .o_nosync (frame_nosync),
      .o_trunc  (frame_trunc),
      .o_done   (frame_done),
      .o_tag    (frame_tag),
      .o_record (frame_record)
  );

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
      .i_valid  (cw_valid),
      .i_start  (cw_first),
      .i_stop   (cw_last),
      .i_y      (cw_y),
      .i_erase  (cw_erase),
      .i_apriori('0),
      .i_param  (det_param_r),
      .o_valid  (det_valid),
      .o_start  (det_start),
      .o_stop   (det_stop),
      .o_llr    (det_llr)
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
      .i_line_valid(cw_valid),
      .i_line_start(cw_first),
      .i_line_y    (cw_y),
      .i_line_erase(cw_erase),
      .i_det_valid (det_valid),
      .i_det_start (det_start),
      .i_det_stop  (det_stop),
      .i_det_llr   (det_llr),
      .i_record    (RECORD_W'(llr_record)),
      .o_wb_valid  (da_wb_valid),
      .i_wb_ready  (da_wb_ready),
      .o_wb_set    (da_wb_set),
      .o_wb_row    (da_wb_row),
      .o_wb_data   (da_wb_data),
      .o_cap_valid (da_cap_valid),
      .o_cap_record(da_cap_record),
      .o_cap_rows  (da_cap_rows)
  );

  // Give the equalizer's write-back priority over the detector's
  assign o_wb_valid = eq_wb_valid || da_wb_valid;
  assign o_wb_set = eq_wb_valid ? eq_wb_set : da_wb_set;
  assign o_wb_row = eq_wb_valid ? eq_wb_row : da_wb_row;
  assign o_wb_data = eq_wb_valid ? eq_wb_data : da_wb_data;
  assign eq_wb_ready = i_wb_ready;
  assign da_wb_ready = i_wb_ready && !eq_wb_valid;

  // Take the equalizer's taps of the gate with the detector's rows
  mk_zone_hold #(
      .ROW_FIRST(ZROW_FIR),
      .ROWS     (ZROW_FIR_ROWS)
  ) u_fir_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_zrow (i_zrow),
      .i_mark (eq_valid && eq_mark.start),
      .o_rows (fir_rows),
      .o_set  (fir_set)
  );

  // Hold the values the line units use for the sector in framing. Adapted equalizer and detector
  // values replace these sources, so the capture below always takes what the units hold.
  always_ff @(posedge i_clk) begin
    if (cw_valid && cw_first) begin
      for (int r = 0; r < READERS; r++) begin
        for (int j = 0; j < TAPS; j++) begin
          sector_taps_r[r][j] <= fir_rows[TAP_W*(TAPS*r+j)+:TAP_W];
        end
      end
      sector_target_r <= target_row[15:0];
      sector_det_r <= det_param_r;
    end
  end

  // Capture equalizer and detector values as the sector's stop beat leaves framing
  always_comb begin
    capture_in = '0;
    for (int r = 0; r < READERS; r++) begin
      capture_in.taps[r] = sector_taps_r[r];
    end
    capture_in.det = sector_det_r;
    capture_in.det.g1 = sector_target_r[7:0];
    capture_in.det.g2 = sector_target_r[15:8];
  end

  assign capture_push = cw_valid && cw_last;

  mk_fifo #(
      .WIDTH($bits(capture_t)),
      .DEPTH(CAPTURE_DEPTH)
  ) u_captures (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(capture_push),
      .o_ready(capture_room),
      .i_data (capture_in),
      .o_valid(capture_valid),
      .i_ready(capture_pop),
      .o_data (capture),
      .o_level(capture_level)
  );

  // Follow the buffer the scheduler gives the sector at its sync mark
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_record_r <= '0;
      line_has_buffer_r <= 1'b0;
      line_buffer_r <= '0;
    end else if (line_valid) begin
      line_record_r <= line_record;
      line_has_buffer_r <= line_has_buffer;
      line_buffer_r <= line_buffer;
    end
  end

  assign smp_record = line_valid ? line_record : line_record_r;
  assign smp_buffer = line_valid ? line_buffer : line_buffer_r;
  assign smp_has_buffer = line_valid ? line_has_buffer : line_has_buffer_r;

  // Queue the sector's buffer for its LLR beats, which leave the detector later
  assign id_push = cw_valid && cw_first;

  mk_fifo #(
      .WIDTH(REC_W + BUF_W + 1),
      .DEPTH(ID_DEPTH)
  ) u_ids (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(id_push),
      .o_ready(id_room),
      .i_data ({smp_has_buffer, smp_record, smp_buffer}),
      .o_valid(id_valid),
      .i_ready(det_valid && det_start),
      .o_data (id_head),
      .o_level(id_level)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_id_r <= '0;
    end else if (det_valid && det_start) begin
      llr_id_r <= id_head;
    end
  end

  assign llr_id = (det_valid && det_start) ? id_head : llr_id_r;
  assign {llr_has_buffer, llr_record, llr_buffer} = llr_id;
  assign line_end = det_valid && det_stop;

  // Keep each record's back-end fields from its gate's broadcast
  mk_zone_hold #(
      .ROW_FIRST(ZROW_BACK),
      .ROWS     (BACK_ROWS)
  ) u_back_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_zrow (i_zrow),
      .i_mark (eq_valid && eq_mark.start),
      .o_rows (back_rows),
      .o_set  (back_set)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bcast_armed_r  <= 1'b0;
      bcast_record_r <= '0;
    end else if (gate_admit) begin
      bcast_armed_r  <= 1'b1;
      bcast_record_r <= gate_record;
    end else if (i_zrow.valid && i_zrow.index == ZROW_IDX_W'(ZROW_BACK + BACK_ROWS - 1)) begin
      bcast_armed_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_zrow.valid && bcast_armed_r) begin
      if (i_zrow.index == ZROW_IDX_W'(ZROW_BACK)) begin
        record_param_r[bcast_record_r].seed <= i_zrow.data[15:0];
      end
      if (i_zrow.index == ZROW_IDX_W'(ZROW_BACK + 1)) begin
        record_param_r[bcast_record_r].iteration_limit <= i_zrow.data[7:0];
        record_param_r[bcast_record_r].global_limit <= i_zrow.data[78:76];
      end
    end
    if (gate_admit) begin
      record_param_r[gate_record].set <= pending_set_r;
      record_param_r[gate_record].tag <= pending_tag_r;
    end
    if (energy_valid) begin
      record_energy_r[REC_W'(energy_record)] <= energy;
    end
  end

  // Write the area from the captures and the gate's back-end fields, one word per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_end_r <= 1'b0;
      area_busy_r <= 1'b0;
      area_word_r <= '0;
      area_record_r <= '0;
      area_buffer_r <= '0;
    end else begin
      line_end_r <= line_end;
      if (param_valid) begin
        area_busy_r   <= 1'b1;
        area_word_r   <= AREA_ADDR_W'(1);
        area_record_r <= param_record;
        area_buffer_r <= param_buffer;
      end else if (area_busy_r) begin
        area_word_r <= area_word_r + 1'b1;
        if (area_done) area_busy_r <= 1'b0;
      end
    end
  end

  always_comb begin
    area_image = '0;
    area_image.seed = record_param_r[area_record].seed;
    area_image.iteration_limit = record_param_r[area_record].iteration_limit;
    area_image.global_limit = record_param_r[area_record].global_limit;
    area_image.set = record_param_r[area_record].set;
    area_image.tag = record_param_r[area_record].tag;
    area_image.head_known = capture.det.head_known;
    area_image.pad_known = capture.det.pad_known;
    area_image.head = capture.det.head;
    area_image.pad = capture.det.pad;

    // Take the adapted values the equalizer and the detector adaptation captured for the sector
    for (int r = 0; r < READERS; r++) begin
      area_image.taps[r] = eq_cap_taps[r];
    end
    area_image.g1   = eq_cap_g1;
    area_image.g2   = eq_cap_g2;
    area_image.cond = da_cap_rows;
  end

  assign area_record = param_valid ? param_record : area_record_r;
  assign area_buffer = param_valid ? param_buffer : area_buffer_r;
  assign area_word   = param_valid ? '0 : area_word_r;
  assign area_words  = area_image;
  assign area_valid  = param_valid || area_busy_r;
  assign area_done   = area_busy_r && area_word_r == AREA_ADDR_W'(AREA_WORDS - 1);

  // Drop the capture after its area is written, or at once for a line end without a request
  assign capture_pop = area_done || (line_end_r && !param_valid);

  mk_sched #(
      .SLOTS         (SLOTS),
      .RECOVERY_SLOTS(RECOVERY_SLOTS),
      .ENGINES       (ENGINES)
  ) u_sched (
      .i_clk                    (i_clk),
      .i_rst_n                  (i_rst_n),
      .i_gate_start             (i_rd_start),
      .i_gate_set               (i_gate_set),
      .i_gate_tag               (i_gate_tag),
      .o_gate_admit             (gate_admit),
      .o_gate_refuse            (gate_refuse),
      .o_gate_record            (gate_record),
      .o_overrun_count          (overrun_count),
      .o_overrun_tag            (overrun_tag),
      .i_sync                   (frame_sync),
      .i_sync_record            (REC_W'(frame_record)),
      .i_nosync                 (frame_nosync),
      .i_nosync_record          (REC_W'(frame_record)),
      .i_trunc                  (frame_trunc),
      .i_trunc_record           (REC_W'(frame_record)),
      .i_line_end               (line_end),
      .i_line_end_record        (llr_record),
      .i_budget                 (back_rows[1][27:8]),
      .i_credit_cap             (i_credit_cap),
      .i_sector_time            (back_rows[1][43:28]),
      .i_commit_time            (back_rows[1][59:44]),
      .i_global_cost            (back_rows[1][75:60]),
      .i_global_limit           (back_rows[1][78:76]),
      .o_line_valid             (line_valid),
      .o_line_record            (line_record),
      .o_line_has_buffer        (line_has_buffer),
      .o_line_buffer            (line_buffer),
      .o_param_valid            (param_valid),
      .o_param_record           (param_record),
      .o_param_buffer           (param_buffer),
      .o_param_set              (param_set),
      .i_param_done             (area_done),
      .i_param_done_record      (area_record_r),
      .o_dispatch_valid         (dispatch_valid),
      .o_dispatch_record        (dispatch_record),
      .o_dispatch_buffer        (dispatch_buffer),
      .o_dispatch_gen           (dispatch_gen),
      .o_abort                  (abort),
      .i_abort_done             (abort_done),
      .i_done                   (done),
      .i_done_record            (done_record),
      .i_done_gen               (done_gen),
      .i_done_status            (done_status),
      .i_done_iterations        (done_iterations),
      .i_done_cycles            (done_cycles),
      .i_global_start           (global_start),
      .o_global_ok              (global_ok),
      .o_commit_valid           (commit_valid),
      .o_commit_record          (commit_record),
      .o_commit_buffer          (commit_buffer),
      .o_commit_status          (commit_status),
      .o_commit_has_data        (commit_has_data),
      .o_commit_decoded         (commit_decoded),
      .o_commit_tag             (commit_tag),
      .o_commit_set             (commit_set),
      .o_commit_iterations      (commit_iterations),
      .o_commit_globals         (commit_globals),
      .o_commit_cycles          (commit_cycles),
      .i_commit_done            (commit_done && !result_run_r),
      .i_commit_crc_fail        (commit_done_status == ST_CRC),
      .o_recovery_valid         (recovery_valid),
      .o_recovery_buffer        (recovery_buffer),
      .o_recovery_tag           (recovery_tag),
      .o_recovery_status        (recovery_status),
      .i_recovery_release       (recovery_release),
      .i_recovery_release_buffer(recovery_release_buffer),
      .o_owner                  (owner),
      .o_owner_record           (owner_record),
      .o_owner_engine           (owner_engine),
      .o_forced                 (o_forced),
      .o_busy                   (sched_busy),
      .o_credit                 (credit),
      .o_dispatch_recovery      (dispatch_recovery),
      .i_rjob_request           (rjob_request),
      .i_rjob_buffer            (rjob_request_buffer),
      .o_rjob_done              (rjob_done),
      .o_rjob_buffer            (rjob_buffer),
      .o_rjob_status            (rjob_status),
      .o_rjob_iterations        (rjob_iterations),
      .o_rjob_globals           (rjob_globals),
      .o_rjob_cycles            (rjob_cycles)
  );

  assign o_credit = credit;

  mk_recovery #(
      .RECOVERY_SLOTS(RECOVERY_SLOTS),
      .BUFFERS       (BUFFERS),
      .ENGINES       (ENGINES)
  ) u_recovery (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_reg_valid      (i_rec_valid),
      .i_reg_write      (i_rec_write),
      .i_reg_addr       (i_rec_addr),
      .i_reg_wdata      (i_rec_wdata),
      .o_reg_ready      (rec_reg_ready),
      .o_reg_rdata      (o_rec_rdata),
      .o_reg_error      (o_rec_error),
      .i_code_valid     (i_code_valid),
      .i_hand_valid     (recovery_valid),
      .i_hand_buffer    (recovery_buffer),
      .i_hand_tag       (recovery_tag),
      .i_hand_status    (recovery_status),
      .o_release        (recovery_release),
      .o_release_buffer (recovery_release_buffer),
      .o_area_rd_valid  (rec_area_rd_valid),
      .o_area_rd_buffer (rec_area_rd_buffer),
      .o_area_rd_word   (rec_area_rd_word),
      .i_area_rd_data   (rec_area_rd_data),
      .o_area_wr_valid  (rec_area_wr_valid),
      .o_area_wr_buffer (rec_area_wr_buffer),
      .o_area_wr_word   (rec_area_wr_word),
      .o_area_wr_data   (rec_area_wr_data),
      .o_rjob_request   (rjob_request),
      .o_rjob_buffer    (rjob_request_buffer),
      .i_rjob_done      (rjob_done),
      .i_rjob_buffer    (rjob_buffer),
      .i_rjob_status    (rjob_status),
      .i_rjob_iterations(rjob_iterations),
      .i_rjob_globals   (rjob_globals),
      .o_result_valid   (result_valid),
      .o_result_buffer  (result_buffer),
      .o_result_beat    (result_beat),
      .o_result_has_data(result_has_data),
      .i_result_taken   (result_taken),
      .o_slot_state     (rslot_state)
  );

  mk_slot_store #(
      .READERS(READERS),
      .ENGINES(ENGINES),
      .BUFFERS(BUFFERS),
      .REC_W  (REC_W)
  ) u_slots (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_owner         (owner),
      .i_owner_record  (owner_record),
      .i_owner_engine  (owner_engine),
      .i_smp_valid     (cw_valid && smp_has_buffer),
      .i_smp_first     (cw_first),
      .i_smp_record    (smp_record),
      .i_smp_buffer    (smp_buffer),
      .i_smp_x         (cw_x),
      .i_smp_erase     (cw_erase),
      .i_llr_valid     (det_valid && llr_has_buffer),
      .i_llr_first     (det_start),
      .i_llr_record    (llr_record),
      .i_llr_buffer    (llr_buffer),
      .i_llr           (det_llr),
      .i_param_valid   (area_valid),
      .i_param_record  (area_record),
      .i_param_buffer  (area_buffer),
      .i_param_addr    (area_word),
      .i_param_word    (area_words[area_word]),
      .o_seed          (buffer_seed),
      .i_rec_rd_valid  (rec_area_rd_valid),
      .i_rec_rd_buffer (rec_area_rd_buffer),
      .i_rec_rd_addr   (rec_area_rd_word),
      .o_rec_rd_data   (rec_area_rd_data),
      .i_rec_wr_valid  (rec_area_wr_valid),
      .i_rec_wr_buffer (rec_area_wr_buffer),
      .i_rec_wr_addr   (rec_area_wr_word),
      .i_rec_wr_word   (rec_area_wr_data),
      .i_com_rec       (result_run_r),
      .i_com_rec_buffer(result_run_buffer_r),
      .i_eng_prd_valid (eng_prd_valid),
      .i_eng_prd_addr  (eng_prd_addr),
      .o_eng_prd_data  (eng_prd_data),
      .i_eng_rd_valid  (eng_rd_valid),
      .i_eng_rd_addr   (eng_rd_addr),
      .o_eng_rd_data   (eng_rd_data),
      .i_eng_srd_valid (eng_srd_valid),
      .i_eng_srd_addr  (eng_srd_addr),
      .o_eng_srd_data  (eng_srd_data),
      .i_eng_wr_valid  (eng_wr_valid),
      .i_eng_wr_record (eng_wr_record),
      .i_eng_wr_addr   (eng_wr_addr),
      .i_eng_wr_data   (eng_wr_data),
      .i_com_rd_valid  (com_rd_valid),
      .i_com_rd_addr   (com_rd_addr),
      .o_com_rsp_valid (com_rsp_valid),
      .o_com_rsp_bits  (com_rsp_bits),
      .o_com_rsp_signs (com_rsp_signs),
      .o_dropped       (dropped)
  );

  // Decode one sector per engine
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    mk_engine #(
        .READERS(READERS),
        .Z      (Z),
        .REC_W  (REC_W)
    ) u_engine (
        .i_clk                  (i_clk),
        .i_rst_n                (i_rst_n),
        .i_code_we              (i_dec_we),
        .i_code_addr            (i_dec_addr),
        .i_code_entry           (i_dec_entry),
        .i_code_mb              (i_code_mb),
        .i_code_nb              (i_code_nb),
        .i_dispatch_valid       (dispatch_valid[e]),
        .i_dispatch_record      (dispatch_record),
        .i_dispatch_gen         (dispatch_gen[e]),
        .i_dispatch_from_samples(dispatch_recovery),
        .i_abort                (abort[e]),
        .o_abort_done           (abort_done[e]),
        .o_busy                 (eng_busy[e]),
        .i_global_ok            (global_ok[e]),
        .o_global_start         (global_start[e]),
        .o_done                 (done[e]),
        .o_done_record          (done_record[e]),
        .o_done_gen             (done_gen[e]),
        .o_done_status          (done_status[e]),
        .o_done_iterations      (done_iterations[e]),
        .o_done_globals         (done_globals[e]),
        .o_done_cycles          (done_cycles[e]),
        .o_prd_valid            (eng_prd_valid[e]),
        .o_prd_addr             (eng_prd_addr[e]),
        .i_prd_data             (eng_prd_data[e]),
        .o_rd_valid             (eng_rd_valid[e]),
        .o_rd_addr              (eng_rd_addr[e]),
        .i_rd_data              (eng_rd_data[e]),
        .o_srd_valid            (eng_srd_valid[e]),
        .o_srd_addr             (eng_srd_addr[e]),
        .i_srd_data             (eng_srd_data[e]),
        .o_wr_valid             (eng_wr_valid[e]),
        .o_wr_record            (eng_wr_record[e]),
        .o_wr_addr              (eng_wr_addr[e]),
        .o_wr_data              (eng_wr_data[e])
    );
  end

  // Start the head record's commit
  always_comb begin
    job = '0;
    job.tag = commit_tag;
    job.status = commit_status;
    job.has_data = commit_has_data;
    job.decoded = commit_decoded;
    job.global_iterations = commit_globals;
    job.iterations = commit_iterations;
    // Report energy only with data, because a status-only record can commit before its window ends
    job.energy = commit_has_data ? record_energy_r[commit_record] : '0;
    job.seed = buffer_seed[commit_buffer];
  end

  // Build a recovery result's job
  always_comb begin
    result_job = '0;
    result_job.tag = result_beat.tag;
    result_job.status = result_beat.status;
    result_job.has_data = result_has_data;
    result_job.decoded = result_has_data;
    result_job.recovery = 1'b1;
    result_job.global_iterations = result_beat.global_iterations;
    result_job.iterations = result_beat.iterations;
    result_job.seed = buffer_seed[result_buffer];
  end

  // Find whether the normal path holds any buffer or gate
  always_comb begin
    normal_idle = !open_r && !held_valid_r && !commit_valid;
    for (int b = 0; b < BUFFERS; b++) begin
      if (!(owner[b] inside {OWN_FREE, OWN_RECOVERY, OWN_RJOB})) begin
        normal_idle = 1'b0;
      end
    end
  end

  // Hold a record that arrives while a result is on the stream. Start a result only while the
  // normal path is empty, so a record waits at most for one result's beats.
  assign result_start = result_valid && !result_run_r && job_ready && normal_idle;
  assign commit_take  = job_ready && (held_valid_r || commit_valid || result_start);
  assign commit_job   = held_valid_r ? held_job_r : commit_valid ? job : result_job;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
      result_run_r <= 1'b0;
      result_run_buffer_r <= '0;
    end else begin
      if (commit_valid && !job_ready) begin
        held_valid_r <= 1'b1;
      end else if (held_valid_r && job_ready) begin
        held_valid_r <= 1'b0;
      end
      if (result_start) begin
        result_run_r <= 1'b1;
        result_run_buffer_r <= result_buffer;
      end else if (commit_done) begin
        result_run_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit_valid && !job_ready) begin
      held_job_r <= job;
    end
  end

  // Return the result's slot to recovery once its status beat is queued
  assign result_taken = commit_done && result_run_r;

  mk_commit u_commit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_valid  (commit_take),
      .o_job_ready  (job_ready),
      .i_job        (commit_job),
      .o_rd_valid   (com_rd_valid),
      .i_rd_ready   (1'b1),
      .o_rd_word    (com_rd_addr),
      .i_rsp_valid  (com_rsp_valid),
      .i_rsp_bits   (com_rsp_bits),
      .i_rsp_signs  (com_rsp_signs),
      .o_done       (commit_done),
      .o_done_status(commit_done_status),
      .o_stat_valid (o_stat_valid),
      .o_stat       (o_stat),
      .o_rs_tvalid  (o_rs_tvalid),
      .i_rs_tready  (i_rs_tready),
      .o_rs_tdata   (o_rs_tdata),
      .o_rs_tuser   (o_rs_tuser),
      .o_rs_tlast   (o_rs_tlast)
  );

  assign o_overrun = gate_refuse;
  assign o_overrun_tag = pending_tag_r;
  assign o_busy = sched_busy || |eng_busy;

  // Demodulate servo wedges from reader 0, whose words reach the servo 11 cycles after the pins
  mk_servo #(
      .GATE_LAG (ADC_DELAY + 6),
      .STAMP_LAG(ADC_DELAY + 7),
      .FRAMES   (2)
  ) u_servo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_x          (cond_x[0]),
      .i_start      (i_sv_start),
      .i_stop       (i_sv_stop),
      .i_set        (i_gate_set),
      .i_tag        (i_gate_tag),
      .i_zrow       (i_zrow),
      .o_ss_tvalid  (o_ss_tvalid),
      .i_ss_tready  (i_ss_tready),
      .o_ss_tdata   (o_ss_tdata),
      .o_ss_tlast   (o_ss_tlast),
      .o_drop_count (o_servo_drop),
      .o_miss_count (o_servo_miss),
      .o_trunc_count(o_servo_trunc)
  );

  // Keep status outputs that only the recovery unit and statistics will use
  logic unused_status;
  assign unused_status = ^{gate_refuse, overrun_count, overrun_tag, itr_start_lane, itr_stop_lane,
                           eq_bits, energy_tag, frame_tag, frame_done, line_end, dropped,
                           param_set, commit_set, commit_cycles, rec_reg_ready, rslot_state,
                           dispatch_recovery, rjob_cycles, result_beat.energy, result_beat.corrected,
                           result_beat.recovery,
                           commit_record, credit, id_valid, job_ready, done_globals, fir_set,
                           capture_level, dispatch_buffer,
                           id_level, det_set, target_set, format_set, back_set, energy_record,
                           frame_record, target_row[ZROW_W-1:16], back_rows[0], cond_mark,
                           eq_cap_valid, eq_cap_set, da_cap_valid, capture.taps,
                           capture.det.g1, capture.det.g2, capture.det.cond};

`ifndef SYNTHESIS
  // Check that both adapted captures belong to the sector whose parameter area is written. The
  // equalizer's capture comes at its gate's close, so the gate must close before the line end.
  a_eq_capture_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      param_valid |-> eq_cap_record == RECORD_W'(param_record));
  a_det_capture_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      param_valid |-> da_cap_record == RECORD_W'(param_record));

  // Check that the scheduler answers every read gate
  a_gate_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_start |=> gate_admit || gate_refuse);

  // Check that LLR beats always find their sector's buffer
  a_llr_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (det_valid && det_start) |-> id_valid);

  // Check that the buffer queue never overflows
  a_id_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) id_push |-> id_room);

  // Check that the capture queue never overflows and meets every line end
  a_capture_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture_push |-> capture_room);
  a_capture_line_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_end |-> capture_valid);

  // Check that an area write ends before the next line end
  a_area_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_end |-> !area_busy_r);

  // Check that a held record is never overwritten
  a_commit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_valid |-> !held_valid_r);

  // Check that a result starts only on an idle commit and an empty normal path
  a_result_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_start |-> !commit_valid && !held_valid_r);
`endif

endmodule
