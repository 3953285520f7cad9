// Read back end from the scheduler to the read stream

module mk_read_back
  import mk_pkg::*;
  import mk_sched_pkg::*;
  import mk_slot_pkg::*;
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

    // Read gate and the scheduler's answer
    input  logic             i_rd_start,
    input  logic [SET_W-1:0] i_gate_set,
    input  logic [TAG_W-1:0] i_gate_tag,
    input  logic             i_gate_open,
    output logic             o_gate_admit,
    output logic             o_gate_refuse,
    output logic [REC_W-1:0] o_gate_record,

    // Framing and line detector events
    input logic                i_sync,
    input logic                i_nosync,
    input logic                i_trunc,
    input logic [RECORD_W-1:0] i_frame_record,
    input logic                i_line_end,

    // Back-end zone row of the gate and the credit pool
    input  logic        [  ZROW_W-1:0] i_back_row,
    input  logic        [CREDIT_W-2:0] i_credit_cap,
    output logic signed [CREDIT_W-1:0] o_credit,

    // Line writer grant
    output logic             o_line_valid,
    output logic [REC_W-1:0] o_line_record,
    output logic             o_line_has_buffer,
    output logic [BUF_W-1:0] o_line_buffer,

    // Samples and LLRs of the sector in its buffer
    input logic                                        i_smp_valid,
    input logic                                        i_smp_first,
    input logic [  REC_W-1:0]                          i_smp_record,
    input logic [  BUF_W-1:0]                          i_smp_buffer,
    input logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] i_smp_x,
    input logic [  LANES-1:0]                          i_smp_erase,
    input logic                                        i_llr_valid,
    input logic                                        i_llr_first,
    input logic [  REC_W-1:0]                          i_llr_record,
    input logic [  BUF_W-1:0]                          i_llr_buffer,
    input logic [  LANES-1:0][LLR_W-1:0]               i_llr,

    // Parameter area request and write
    output logic                   o_param_valid,
    output logic [      REC_W-1:0] o_param_record,
    output logic [      BUF_W-1:0] o_param_buffer,
    input  logic                   i_area_valid,
    input  logic [      REC_W-1:0] i_area_record,
    input  logic [      BUF_W-1:0] i_area_buffer,
    input  logic [AREA_ADDR_W-1:0] i_area_word,
    input  logic [AREA_WORD_W-1:0] i_area_data,
    input  logic                   i_area_done,
    input  logic [      REC_W-1:0] i_area_done_record,

    // Gate energy
    input logic                i_energy_valid,
    input logic [        15:0] i_energy,
    input logic [RECORD_W-1:0] i_energy_record,

    // Decoder list writes and code shape
    input logic                            i_dec_we,
    input logic [               NNZ_W-1:0] i_dec_addr,
    input logic [mk_ldpc_pkg::ENTRY_W-1:0] i_dec_entry,
    input logic [             LAYER_W-1:0] i_code_mb,
    input logic [               COL_W-1:0] i_code_nb,
    input logic                            i_code_valid,

    // Recovery register region
    input  logic                  i_rec_valid,
    input  logic                  i_rec_write,
    input  logic [          11:0] i_rec_addr,
    input  logic [APB_DATA_W-1:0] i_rec_wdata,
    output logic [APB_DATA_W-1:0] o_rec_rdata,
    output logic                  o_rec_error,

    // Read stream and status events
    output logic                      o_rs_tvalid,
    input  logic                      i_rs_tready,
    output logic         [DATA_W-1:0] o_rs_tdata,
    output logic                      o_rs_tuser,
    output logic                      o_rs_tlast,
    output logic                      o_stat_valid,
    output status_beat_t              o_stat,
    output logic                      o_forced,
    output logic                      o_busy
);

  localparam int SAMPLE_ADDR_ENG_W = $clog2(PASS_BEATS_MAX);

  // Gate energy per record
  logic [RECORDS-1:0][15:0] record_energy_r;

  // Scheduler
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
  logic dropped;

  // Commit
  commit_job_t job;
  logic job_ready;
  logic com_rd_valid;
  logic [BITS_ADDR_W-1:0] com_rd_addr;
  logic com_rsp_valid;
  logic [BITS_WORD_W-1:0] com_rsp_bits;
  logic [BITS_WORD_W-1:0] com_rsp_signs;

  always_ff @(posedge i_clk) begin
    if (i_energy_valid) begin
      record_energy_r[REC_W'(i_energy_record)] <= i_energy;
    end
  end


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
      .o_gate_admit             (o_gate_admit),
      .o_gate_refuse            (o_gate_refuse),
      .o_gate_record            (o_gate_record),
      .i_sync                   (i_sync),
      .i_sync_record            (REC_W'(i_frame_record)),
      .i_nosync                 (i_nosync),
      .i_nosync_record          (REC_W'(i_frame_record)),
      .i_trunc                  (i_trunc),
      .i_trunc_record           (REC_W'(i_frame_record)),
      .i_line_end               (i_line_end),
      .i_line_end_record        (i_llr_record),
      .i_budget                 (i_back_row[27:8]),
      .i_credit_cap             (i_credit_cap),
      .i_sector_time            (i_back_row[43:28]),
      .i_commit_time            (i_back_row[59:44]),
      .i_global_cost            (i_back_row[75:60]),
      .i_global_limit           (i_back_row[78:76]),
      .o_line_valid             (o_line_valid),
      .o_line_record            (o_line_record),
      .o_line_has_buffer        (o_line_has_buffer),
      .o_line_buffer            (o_line_buffer),
      .o_param_valid            (o_param_valid),
      .o_param_record           (o_param_record),
      .o_param_buffer           (o_param_buffer),
      .o_param_set              (param_set),
      .i_param_done             (i_area_done),
      .i_param_done_record      (i_area_done_record),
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
      .i_smp_valid     (i_smp_valid),
      .i_smp_first     (i_smp_first),
      .i_smp_record    (i_smp_record),
      .i_smp_buffer    (i_smp_buffer),
      .i_smp_x         (i_smp_x),
      .i_smp_erase     (i_smp_erase),
      .i_llr_valid     (i_llr_valid),
      .i_llr_first     (i_llr_first),
      .i_llr_record    (i_llr_record),
      .i_llr_buffer    (i_llr_buffer),
      .i_llr           (i_llr),
      .i_param_valid   (i_area_valid),
      .i_param_record  (i_area_record),
      .i_param_buffer  (i_area_buffer),
      .i_param_addr    (i_area_word),
      .i_param_word    (i_area_data),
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
    normal_idle = !i_gate_open && !held_valid_r && !commit_valid;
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

  assign o_busy = sched_busy || |eng_busy;

  // Keep status outputs that only the recovery unit and statistics will use
  logic unused_status;
  assign unused_status = ^{dropped, param_set, commit_set, commit_cycles,
                           rec_reg_ready, rslot_state, dispatch_recovery, rjob_cycles,
                           result_beat.energy, result_beat.corrected, result_beat.recovery,
                           commit_record, credit, job_ready, done_globals, dispatch_buffer, i_frame_record, i_energy_record, i_back_row[ZROW_W-1:79], i_back_row[7:0]};

`ifndef SYNTHESIS
  // Check that the scheduler answers every read gate
  a_gate_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_start |=> o_gate_admit || o_gate_refuse);


  // Check that a held record is never overwritten
  a_commit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_valid |-> !held_valid_r);

  // Check that a result starts only on an idle commit and an empty normal path
  a_result_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_start |-> !commit_valid && !held_valid_r);

  // Check that a started result stays offered until its own taken pulse
  a_result_run_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_run_r |-> result_valid && result_buffer == result_run_buffer_r);
`endif

endmodule
