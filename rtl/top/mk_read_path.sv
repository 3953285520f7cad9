// Read path from ADC words to the read stream

module mk_read_path
  import mk_pkg::*;
  import mk_sched_pkg::*;
#(
    parameter  int READERS        = 1,
    parameter  int ENGINES        = 2,
    parameter  int SLOTS          = 8,
    parameter  int RECOVERY_SLOTS = 2,
    parameter  int Z              = 256,
    localparam int RECORDS        = 2 * SLOTS,
    localparam int BUFFERS        = SLOTS + RECOVERY_SLOTS,
    localparam int REC_W          = $clog2(RECORDS),
    localparam int BUF_W          = $clog2(BUFFERS)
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

    // Erased-bit count of each sector whose pad beat left framing
    output logic        o_erase_valid,
    output erase_stat_t o_erase,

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

  // The equalizer's capture of a sector is requested two cycles before its line end, so that
  // the capture store holds it when the line end reads the store
  localparam int LINE_LATENCY = 129;
  localparam int CAP_REQ_LEAD = 2;
  localparam int REQ_DEPTH = 4;
  localparam int REQ_TIME_W = 8;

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

  // Line chain
  logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] cond_x;
  logic gate_mark;
  logic energy_valid;
  logic [15:0] energy;
  logic [RECORD_W-1:0] energy_record;
  logic eq_cap_valid;
  logic [RECORD_W-1:0] eq_cap_record;
  logic [READERS-1:0][mk_eq_pkg::TAPS-1:0][mk_eq_pkg::TAP_W-1:0] eq_cap_taps;
  logic [mk_eq_pkg::TARGET_W-1:0] eq_cap_g1;
  logic [mk_eq_pkg::TARGET_W-1:0] eq_cap_g2;
  logic [RECORD_W-1:0] da_cap_record;
  logic [ZROW_DET_ROWS-1:0][ZROW_W-1:0] da_cap_rows;
  logic cw_valid;
  logic cw_first;
  logic cw_last;
  logic [LANES-1:0] cw_erase;
  logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] cw_x;
  logic frame_sync;
  logic frame_nosync;
  logic frame_trunc;
  logic [RECORD_W-1:0] frame_record;
  mk_det_pkg::det_param_t det_param;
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

  // Equalizer capture requests
  logic [REQ_TIME_W-1:0] time_r;
  logic req_push;
  logic req_room;
  logic req_valid;
  logic [REQ_TIME_W+REC_W-1:0] req_head;
  logic [REQ_TIME_W-1:0] req_due;
  logic [REC_W-1:0] req_record;
  logic eq_cap_req;
  logic [$clog2(REQ_DEPTH+1)-1:0] req_level;
  logic [$clog2(ID_DEPTH+1)-1:0] id_level;
  logic id_room;

  // Parameter area
  logic [ZROW_W-1:0] back_row;
  logic param_valid;
  logic [REC_W-1:0] param_record;
  logic [BUF_W-1:0] param_buffer;
  logic area_valid;
  logic [REC_W-1:0] area_record;
  logic [BUF_W-1:0] area_buffer;
  logic [mk_slot_pkg::AREA_ADDR_W-1:0] area_word;
  logic [mk_slot_pkg::AREA_WORD_W-1:0] area_data;
  logic area_done;
  logic [REC_W-1:0] area_done_record;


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
        // A one-cycle gate stops in its admit cycle
        open_r <= !i_rd_stop;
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

  // Line chain from conditioning to the line detector
  mk_read_line #(
      .READERS(READERS)
  ) u_line (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_adc(adc_r[ADC_DELAY-1]),
      .i_mark(adc_mark),
      .i_zrow(i_zrow),
      .i_zrow_work(i_zrow_work),
      .i_adapt_eq(i_adapt_eq),
      .i_adapt_det(i_adapt_det),
      .o_wb_valid(o_wb_valid),
      .i_wb_ready(i_wb_ready),
      .o_wb_set(o_wb_set),
      .o_wb_row(o_wb_row),
      .o_wb_data(o_wb_data),
      .i_code_mb(i_code_mb),
      .o_cond_x(cond_x),
      .o_gate_mark(gate_mark),
      .o_energy_valid(energy_valid),
      .o_energy(energy),
      .o_energy_record(energy_record),
      .i_eq_cap_req(eq_cap_req),
      .i_eq_cap_req_record(RECORD_W'(req_record)),
      .o_eq_cap_valid(eq_cap_valid),
      .o_eq_cap_record(eq_cap_record),
      .o_eq_cap_taps(eq_cap_taps),
      .o_eq_cap_g1(eq_cap_g1),
      .o_eq_cap_g2(eq_cap_g2),
      .i_det_record(RECORD_W'(llr_record)),
      .o_det_cap_record(da_cap_record),
      .o_det_cap_rows(da_cap_rows),
      .o_cw_valid(cw_valid),
      .o_cw_first(cw_first),
      .o_cw_last(cw_last),
      .o_cw_erase(cw_erase),
      .o_cw_x(cw_x),
      .o_sync(frame_sync),
      .o_nosync(frame_nosync),
      .o_trunc(frame_trunc),
      .o_frame_record(frame_record),
      .o_erase_valid(o_erase_valid),
      .o_erase(o_erase),
      .o_det_param(det_param),
      .o_det_valid(det_valid),
      .o_det_start(det_start),
      .o_det_stop(det_stop),
      .o_det_llr(det_llr)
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

  // Time each stop beat that leaves framing to its line end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= '0;
    end else begin
      time_r <= time_r + 1'b1;
    end
  end

  assign req_push = cw_valid && cw_last;

  mk_fifo #(
      .WIDTH(REQ_TIME_W + REC_W),
      .DEPTH(REQ_DEPTH)
  ) u_cap_requests (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(req_push),
      .o_ready(req_room),
      .i_data ({time_r + REQ_TIME_W'(LINE_LATENCY - CAP_REQ_LEAD), smp_record}),
      .o_valid(req_valid),
      .i_ready(eq_cap_req),
      .o_data (req_head),
      .o_level(req_level)
  );

  assign {req_due, req_record} = req_head;
  assign eq_cap_req = req_valid && (req_due == time_r);

  // Parameter area captures and writer
  mk_read_area #(
      .READERS(READERS),
      .RECORDS(RECORDS),
      .BUFFERS(BUFFERS)
  ) u_area (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_zrow(i_zrow),
      .i_gate_mark(gate_mark),
      .i_gate_admit(gate_admit),
      .i_gate_record(gate_record),
      .i_gate_set(pending_set_r),
      .i_gate_tag(pending_tag_r),
      .o_back_row(back_row),
      .i_cw_valid(cw_valid),
      .i_cw_first(cw_first),
      .i_cw_last(cw_last),
      .i_det_param(det_param),
      .i_eq_cap_valid(eq_cap_valid),
      .i_eq_cap_record(eq_cap_record),
      .i_eq_cap_taps(eq_cap_taps),
      .i_eq_cap_g1(eq_cap_g1),
      .i_eq_cap_g2(eq_cap_g2),
      .i_det_cap_record(da_cap_record),
      .i_det_cap_rows(da_cap_rows),
      .i_line_end(line_end),
      .i_line_end_record(llr_record),
      .i_param_valid(param_valid),
      .i_param_record(param_record),
      .i_param_buffer(param_buffer),
      .o_area_valid(area_valid),
      .o_area_record(area_record),
      .o_area_buffer(area_buffer),
      .o_area_word(area_word),
      .o_area_data(area_data),
      .o_area_done(area_done),
      .o_area_done_record(area_done_record)
  );


  // Scheduler, engines, slot store, recovery and commit
  mk_read_back #(
      .READERS(READERS),
      .ENGINES(ENGINES),
      .SLOTS(SLOTS),
      .RECOVERY_SLOTS(RECOVERY_SLOTS),
      .Z(Z)
  ) u_back (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_start(i_rd_start),
      .i_gate_set(i_gate_set),
      .i_gate_tag(i_gate_tag),
      .i_gate_open(open_r),
      .o_gate_admit(gate_admit),
      .o_gate_refuse(gate_refuse),
      .o_gate_record(gate_record),
      .i_sync(frame_sync),
      .i_nosync(frame_nosync),
      .i_trunc(frame_trunc),
      .i_frame_record(frame_record),
      .i_line_end(line_end),
      .i_back_row(back_row),
      .i_credit_cap(i_credit_cap),
      .o_credit(o_credit),
      .o_line_valid(line_valid),
      .o_line_record(line_record),
      .o_line_has_buffer(line_has_buffer),
      .o_line_buffer(line_buffer),
      .i_smp_valid(cw_valid && smp_has_buffer),
      .i_smp_first(cw_first),
      .i_smp_record(smp_record),
      .i_smp_buffer(smp_buffer),
      .i_smp_x(cw_x),
      .i_smp_erase(cw_erase),
      .i_llr_valid(det_valid && llr_has_buffer),
      .i_llr_first(det_start),
      .i_llr_record(llr_record),
      .i_llr_buffer(llr_buffer),
      .i_llr(det_llr),
      .o_param_valid(param_valid),
      .o_param_record(param_record),
      .o_param_buffer(param_buffer),
      .i_area_valid(area_valid),
      .i_area_record(area_record),
      .i_area_buffer(area_buffer),
      .i_area_word(area_word),
      .i_area_data(area_data),
      .i_area_done(area_done),
      .i_area_done_record(area_done_record),
      .i_energy_valid(energy_valid),
      .i_energy(energy),
      .i_energy_record(energy_record),
      .i_dec_we(i_dec_we),
      .i_dec_addr(i_dec_addr),
      .i_dec_entry(i_dec_entry),
      .i_code_mb(i_code_mb),
      .i_code_nb(i_code_nb),
      .i_code_valid(i_code_valid),
      .i_rec_valid(i_rec_valid),
      .i_rec_write(i_rec_write),
      .i_rec_addr(i_rec_addr),
      .i_rec_wdata(i_rec_wdata),
      .o_rec_rdata(o_rec_rdata),
      .o_rec_error(o_rec_error),
      .o_rs_tvalid(o_rs_tvalid),
      .i_rs_tready(i_rs_tready),
      .o_rs_tdata(o_rs_tdata),
      .o_rs_tuser(o_rs_tuser),
      .o_rs_tlast(o_rs_tlast),
      .o_stat_valid(o_stat_valid),
      .o_stat(o_stat),
      .o_forced(o_forced),
      .o_busy(o_busy)
  );

  assign o_overrun = gate_refuse;
  assign o_overrun_tag = pending_tag_r;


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

  // Leave the queue status and the samples of the other readers unused
  logic unused_status;
  assign unused_status = ^{id_valid, id_level, req_level, cond_x};

`ifndef SYNTHESIS

  // Check that LLR beats always find their sector's buffer
  a_llr_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (det_valid && det_start) |-> id_valid);

  // Check that the buffer queue never overflows
  a_id_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) id_push |-> id_room);

  // Check that the request queue never overflows and that each request comes two cycles
  // before the line end of its record
  logic [CAP_REQ_LEAD-1:0] req_sent_r;
  logic [CAP_REQ_LEAD-1:0][REC_W-1:0] req_sent_record_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_sent_r <= '0;
    end else begin
      req_sent_r <= {req_sent_r[CAP_REQ_LEAD-2:0], eq_cap_req};
    end
    req_sent_record_r <= {req_sent_record_r[CAP_REQ_LEAD-2:0], req_record};
  end

  a_req_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_push |-> req_room);
  a_req_line_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_sent_r[CAP_REQ_LEAD-1] == line_end
      && (!line_end || req_sent_record_r[CAP_REQ_LEAD-1] == llr_record));

  // Check that a read gate counts as closed after its stop
  a_closed_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_stop |=> !open_r);
`endif

endmodule
