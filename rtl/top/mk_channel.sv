// Menkent-RDC read/write channel

module mk_channel
  import mk_pkg::*;
#(
    parameter int READERS = 1,
    parameter int ENGINES = 2,
    parameter int SLOTS = 8,
    parameter int RECOVERY_SLOTS = 2,
    parameter int Z = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    // ADC samples, lane 0 first in time
    input logic [READERS-1:0][LANES-1:0][ADC_W-1:0] i_adc_data,

    // Gates
    input logic             i_rd_gate,
    input logic             i_wr_gate,
    input logic             i_sv_gate,
    input logic [SET_W-1:0] i_gate_set,
    input logic [TAG_W-1:0] i_gate_tag,

    // Read stream
    output logic              o_rs_tvalid,
    input  logic              i_rs_tready,
    output logic [DATA_W-1:0] o_rs_tdata,
    output logic              o_rs_tuser,
    output logic              o_rs_tlast,

    // Write stream
    input  logic              i_ws_tvalid,
    output logic              o_ws_tready,
    input  logic [DATA_W-1:0] i_ws_tdata,
    input  logic [ TAG_W-1:0] i_ws_tuser,
    input  logic              i_ws_tlast,

    // Servo stream
    output logic               o_ss_tvalid,
    input  logic               i_ss_tready,
    output logic [SERVO_W-1:0] o_ss_tdata,
    output logic               o_ss_tlast,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // Writer driver, bit 0 first in time
    output logic                              o_wr_enable,
    output logic [  LANES-1:0]                o_wr_bits,
    output logic [COUNT_W-1:0]                o_wr_count,
    output logic [  LANES-1:0][PRECOMP_W-1:0] o_wr_precomp,

    // Interrupt
    output logic o_irq
);

  // Gate events
  logic                                           rd_start;
  logic                                           rd_stop;
  logic                                           wr_start;
  logic                                           wr_stop;
  logic                                           wr_ignore;
  logic                                           sv_start;
  logic                                           sv_stop;
  logic          [                     SET_W-1:0] gate_set;
  logic          [                     TAG_W-1:0] gate_tag;
  logic                                           gate_edge;
  logic                                           gate_open;
  logic                                           gate_overlap;
  logic                                           gate_close;
  logic                                           gate_refused;

  // Zone rows and code
  zrow_t                                          zrow;
  logic                                           code_valid;
  logic          [                   LAYER_W-1:0] code_mb;
  logic          [                     COL_W-1:0] code_nb;
  logic          [                     COL_W-1:0] code_k;
  logic          [                   SHIFT_W-1:0] code_x;
  logic          [                   LAYER_W-1:0] code_m;
  logic                                           dec_we;
  logic          [                     NNZ_W-1:0] dec_addr;
  logic          [      mk_regs_pkg::ENTRY_W-1:0] dec_entry;
  logic                                           enc_we;
  logic          [                     NNZ_W-1:0] enc_addr;
  logic          [      mk_regs_pkg::ENTRY_W-1:0] enc_entry;
  logic                                           wb_ready;
  logic                                           wb_valid;
  logic          [                     SET_W-1:0] wb_set;
  logic          [                ZROW_IDX_W-1:0] wb_row;
  logic          [                    ZROW_W-1:0] wb_data;
  logic                                           zrow_work;
  logic                                           adapt_eq;
  logic                                           adapt_det;
  logic                                           loader_busy;

  // Read path results
  logic                                           stat_valid;
  status_beat_t                                   stat;
  logic                                           erase_valid;
  erase_stat_t                                    erase;
  logic                                           overrun;
  logic          [                     TAG_W-1:0] overrun_tag;
  logic                                           forced;

  // Credit pool and recovery region
  logic          [ mk_regs_pkg::CREDIT_CAP_W-1:0] credit_cap;
  logic          [mk_regs_pkg::CREDIT_POOL_W-1:0] credit;
  logic                                           rec_valid;
  logic                                           rec_write;
  logic          [                          11:0] rec_addr;
  logic          [                APB_DATA_W-1:0] rec_wdata;
  logic          [                APB_DATA_W-1:0] rec_rdata;
  logic                                           rec_error;
  logic                                           read_busy;

  // Servo counters
  logic          [                          15:0] servo_drop;
  logic          [                          15:0] servo_miss;
  logic          [                          15:0] servo_trunc;

  // Write path results
  logic                                           wpath_busy;
  logic                                           wstat_valid;
  write_status_t                                  wstat;
  logic                                           wgate_drop;

  mk_gates u_gates (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_gate   (i_rd_gate),
      .i_wr_gate   (i_wr_gate),
      .i_sv_gate   (i_sv_gate),
      .i_gate_set  (i_gate_set),
      .i_gate_tag  (i_gate_tag),
      .i_code_valid(code_valid),
      .o_rd_start  (rd_start),
      .o_rd_stop   (rd_stop),
      .o_wr_start  (wr_start),
      .o_wr_stop   (wr_stop),
      .o_wr_ignore (wr_ignore),
      .o_sv_start  (sv_start),
      .o_sv_stop   (sv_stop),
      .o_set       (gate_set),
      .o_tag       (gate_tag),
      .o_edge      (gate_edge),
      .o_open      (gate_open),
      .o_overlap   (gate_overlap),
      .o_close     (gate_close),
      .o_refused   (gate_refused)
  );

  // Refuse a code load while a gate, the write path or the read path may use the code
  assign loader_busy = gate_edge || gate_open || wpath_busy || read_busy;

  mk_regs #(
      .READERS       (READERS),
      .ENGINES       (ENGINES),
      .SLOTS         (SLOTS),
      .RECOVERY_SLOTS(RECOVERY_SLOTS),
      .Z             (Z)
  ) u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .o_prdata      (o_prdata),
      .o_pready      (o_pready),
      .o_pslverr     (o_pslverr),
      .i_bcast_start (rd_start || wr_start || sv_start),
      .i_bcast_set   (gate_set),
      .i_gate_overlap(gate_overlap),
      .i_gate_close  (gate_close),
      .i_gate_refused(gate_refused),
      .o_zrow        (zrow),
      .o_zrow_work   (zrow_work),
      .o_adapt_eq    (adapt_eq),
      .o_adapt_det   (adapt_det),
      .i_wb_valid    (wb_valid),
      .o_wb_ready    (wb_ready),
      .i_wb_set      (wb_set),
      .i_wb_row      (wb_row),
      .i_wb_data     (wb_data),
      .i_busy        (loader_busy),
      .o_code_valid  (code_valid),
      .o_code_mb     (code_mb),
      .o_code_nb     (code_nb),
      .o_code_k      (code_k),
      .o_code_x      (code_x),
      .o_code_m      (code_m),
      .o_dec_we      (dec_we),
      .o_dec_addr    (dec_addr),
      .o_dec_entry   (dec_entry),
      .o_enc_we      (enc_we),
      .o_enc_addr    (enc_addr),
      .o_enc_entry   (enc_entry),
      .i_overrun     (overrun),
      .i_overrun_tag (overrun_tag),
      .i_forced      (forced),
      .o_credit_cap  (credit_cap),
      .i_credit      (credit),
      .o_rec_valid   (rec_valid),
      .o_rec_write   (rec_write),
      .o_rec_addr    (rec_addr),
      .o_rec_wdata   (rec_wdata),
      .i_rec_rdata   (rec_rdata),
      .i_rec_error   (rec_error),
      .i_stat_valid  (stat_valid),
      .i_stat        (stat),
      .i_wstat_valid (wstat_valid),
      .i_wstat       (wstat),
      .i_servo_drop  (servo_drop),
      .i_servo_miss  (servo_miss),
      .i_servo_trunc (servo_trunc),
      .i_erase_valid (erase_valid),
      .i_erase       (erase),
      .i_wgate_drop  (wgate_drop),
      .o_irq         (o_irq)
  );

  mk_wpath #(
      .Z(Z)
  ) u_wpath (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (wr_start),
      .i_stop        (wr_stop),
      .i_ignore      (wr_ignore),
      .i_set         (gate_set),
      .i_tag         (gate_tag),
      .i_zrow        (zrow),
      .i_enc_we      (enc_we),
      .i_enc_addr    (enc_addr),
      .i_enc_entry   (enc_entry),
      .i_code_mb     (code_mb),
      .i_code_nb     (code_nb),
      .i_code_x      (code_x),
      .i_code_m      (code_m),
      .i_ws_tvalid   (i_ws_tvalid),
      .o_ws_tready   (o_ws_tready),
      .i_ws_tdata    (i_ws_tdata),
      .i_ws_tuser    (i_ws_tuser),
      .i_ws_tlast    (i_ws_tlast),
      .o_wr_enable   (o_wr_enable),
      .o_wr_bits     (o_wr_bits),
      .o_wr_count    (o_wr_count),
      .o_wr_precomp  (o_wr_precomp),
      .o_status_valid(wstat_valid),
      .o_status      (wstat),
      .o_busy        (wpath_busy),
      .o_dropped     (wgate_drop)
  );

  mk_read_path #(
      .READERS       (READERS),
      .ENGINES       (ENGINES),
      .SLOTS         (SLOTS),
      .RECOVERY_SLOTS(RECOVERY_SLOTS),
      .Z             (Z)
  ) u_read (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_adc_data   (i_adc_data),
      .i_rd_start   (rd_start),
      .i_rd_stop    (rd_stop),
      .i_gate_set   (gate_set),
      .i_gate_tag   (gate_tag),
      .i_zrow       (zrow),
      .i_zrow_work  (zrow_work),
      .i_adapt_eq   (adapt_eq),
      .i_adapt_det  (adapt_det),
      .o_wb_valid   (wb_valid),
      .i_wb_ready   (wb_ready),
      .o_wb_set     (wb_set),
      .o_wb_row     (wb_row),
      .o_wb_data    (wb_data),
      .i_dec_we     (dec_we),
      .i_dec_addr   (dec_addr),
      .i_dec_entry  (dec_entry),
      .i_code_mb    (code_mb),
      .i_code_nb    (code_nb),
      .i_code_valid (code_valid),
      .i_credit_cap (credit_cap),
      .o_credit     (credit),
      .i_rec_valid  (rec_valid),
      .i_rec_write  (rec_write),
      .i_rec_addr   (rec_addr),
      .i_rec_wdata  (rec_wdata),
      .o_rec_rdata  (rec_rdata),
      .o_rec_error  (rec_error),
      .o_rs_tvalid  (o_rs_tvalid),
      .i_rs_tready  (i_rs_tready),
      .o_rs_tdata   (o_rs_tdata),
      .o_rs_tuser   (o_rs_tuser),
      .o_rs_tlast   (o_rs_tlast),
      .o_stat_valid (stat_valid),
      .o_stat       (stat),
      .o_overrun    (overrun),
      .o_overrun_tag(overrun_tag),
      .o_forced     (forced),
      .o_busy       (read_busy),
      .i_sv_start   (sv_start),
      .i_sv_stop    (sv_stop),
      .o_ss_tvalid  (o_ss_tvalid),
      .i_ss_tready  (i_ss_tready),
      .o_ss_tdata   (o_ss_tdata),
      .o_ss_tlast   (o_ss_tlast),
      .o_servo_drop (servo_drop),
      .o_servo_miss (servo_miss),
      .o_servo_trunc(servo_trunc),
      .o_erase_valid(erase_valid),
      .o_erase      (erase)
  );

  // Refuse builds outside the specified sizes
  if (READERS < 1 || READERS > 2 || ENGINES < 1 || ENGINES > 4 || SLOTS < 4 || SLOTS > 16
      || RECOVERY_SLOTS < 1 || RECOVERY_SLOTS > 2) begin : g_range
    $fatal(
        1,
        "mk_channel: READERS %0d, ENGINES %0d, SLOTS %0d or RECOVERY_SLOTS %0d out of range",
        READERS,
        ENGINES,
        SLOTS,
        RECOVERY_SLOTS
    );
  end

endmodule
