// Decoding engine

// Checks run in simulation and in the formal build, which defines SYNTHESIS
`ifndef MK_LDPC_CHECKS
`ifndef SYNTHESIS
`define MK_LDPC_CHECKS
`elsif FORMAL
`define MK_LDPC_CHECKS
`endif
`endif

module mk_engine
  import mk_pkg::LLR_W, mk_pkg::COL_W, mk_pkg::LAYER_W, mk_pkg::NNZ_W, mk_pkg::PAYLOAD_BITS;
  import mk_pkg::LANES, mk_pkg::SAMPLE_W;
  import mk_pkg::status_e, mk_pkg::ST_OK, mk_pkg::ST_ITER;
  import mk_ldpc_pkg::ENTRY_W, mk_ldpc_pkg::ITER_W, mk_ldpc_pkg::APP_W;
  import mk_engine_pkg::*;
  import mk_slot_pkg::area_t, mk_slot_pkg::AREA_WORDS, mk_slot_pkg::AREA_WORD_W;
  import mk_slot_pkg::AREA_ADDR_W;
  import mk_det_pkg::det_param_t;
#(
    parameter int READERS = 1,
    parameter int Z = 256,
    parameter int NB_MAX = 152,
    parameter int MB_MAX = 24,
    parameter int NNZ_MAX = 768,
    parameter int DEG_MAX = 64,
    parameter int REC_W = 4,
    parameter int CYCLES_W = 16,
    localparam int INFO_WORDS = (PAYLOAD_BITS + Z - 1) / Z,
    localparam int LLR_WORDS = INFO_WORDS + MB_MAX - 1,
    localparam int LLR_ADDR_W = $clog2(LLR_WORDS),
    localparam int BITS_ADDR_W = $clog2(INFO_WORDS),
    localparam int SAMPLE_WORD_W = READERS * LANES * SAMPLE_W + LANES,
    localparam int SAMPLE_ADDR_W = $clog2(PASS_BEATS_MAX),
    localparam int GLOBAL_W = 3
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Code store
    input  logic                        i_code_we,
    input  logic    [        NNZ_W-1:0] i_code_addr,
    input  logic    [      ENTRY_W-1:0] i_code_entry,
    input  logic    [      LAYER_W-1:0] i_code_mb,
    input  logic    [        COL_W-1:0] i_code_nb,
    // Dispatch, abort and completion
    input  logic                        i_dispatch_valid,
    input  logic    [        REC_W-1:0] i_dispatch_record,
    input  logic                        i_dispatch_gen,
    input  logic                        i_dispatch_from_samples,
    input  logic                        i_abort,
    output logic                        o_abort_done,
    output logic                        o_busy,
    input  logic                        i_global_ok,
    output logic                        o_global_start,
    output logic                        o_done,
    output logic    [        REC_W-1:0] o_done_record,
    output logic                        o_done_gen,
    output status_e                     o_done_status,
    output logic    [       ITER_W-1:0] o_done_iterations,
    output logic    [     GLOBAL_W-1:0] o_done_globals,
    output logic    [     CYCLES_W-1:0] o_done_cycles,
    // Slot buffer
    output logic                        o_prd_valid,
    output logic    [  AREA_ADDR_W-1:0] o_prd_addr,
    input  logic    [  AREA_WORD_W-1:0] i_prd_data,
    output logic                        o_rd_valid,
    output logic    [   LLR_ADDR_W-1:0] o_rd_addr,
    input  logic    [      Z*LLR_W-1:0] i_rd_data,
    output logic                        o_srd_valid,
    output logic    [SAMPLE_ADDR_W-1:0] o_srd_addr,
    input  logic    [SAMPLE_WORD_W-1:0] i_srd_data,
    output logic                        o_wr_valid,
    output logic    [        REC_W-1:0] o_wr_record,
    output logic    [  BITS_ADDR_W-1:0] o_wr_addr,
    output logic    [            Z-1:0] o_wr_data
);

  localparam int RD_LATENCY = 2;
  localparam int TAPS = 16;
  localparam int TAP_W = 12;

  typedef enum logic [2:0] {
    ENG_IDLE,
    ENG_AREA,
    ENG_READ,
    ENG_FILL,
    ENG_DECODE,
    ENG_PASS,
    ENG_WRITE,
    ENG_ABORT
  } eng_state_e;

  eng_state_e state_r;
  eng_state_e state_nxt;

  // Dispatch fields
  logic [REC_W-1:0] record_r;
  logic gen_r;
  logic [CYCLES_W-1:0] cycles_r;
  logic dispatch;

  // Parameter area
  logic [AREA_ADDR_W:0] prd_count_r;
  logic [RD_LATENCY-1:0] prd_pipe_r;
  logic [AREA_ADDR_W-1:0] prd_word_r;
  logic [AREA_ADDR_W-1:0] prd_rsp_word_r;
  logic [AREA_ADDR_W-1:0] prd_return_word_r;
  logic [AREA_WORDS-1:0][AREA_WORD_W-1:0] area_words_r;
  area_t area;
  logic [READERS-1:0][TAPS-1:0][TAP_W-1:0] taps;
  det_param_t det_param;

  // Slot reads and column loads
  logic [LLR_ADDR_W-1:0] rd_addr_r;
  logic [LLR_ADDR_W-1:0] words_r;
  logic [RD_LATENCY-1:0] rd_pipe_r;
  logic [RD_LATENCY-1:0][LLR_ADDR_W-1:0] rd_word_r;
  logic [LLR_ADDR_W-1:0] rsp_word;
  logic [COL_W-1:0] parity_column_r;
  logic [COL_W-1:0] fill_column_r;
  logic rsp_load;
  logic load_valid;
  logic fill_done;
  logic [COL_W-1:0] load_column;
  logic [Z*LLR_W-1:0] load_llr;

  // Pass
  logic [BEAT_W-1:0] beats_r;
  logic [PASS_CNT_W-1:0] pass_count_r;
  logic pass_active;
  logic pass_end;
  logic pass_last_r;
  logic from_samples_r;
  logic pass_busy;
  logic pass_app_re;
  logic [COL_W-1:0] pass_app_column;
  logic pass_ch_re;
  logic [COL_W-1:0] pass_ch_column;
  logic ext_we;
  logic [EXT_ADDR_W-1:0] ext_waddr;
  logic [Z-1:0][EXT_W-1:0] ext_wdata;
  logic ext_re;
  logic [EXT_ADDR_W-1:0] ext_raddr;
  logic [Z-1:0][EXT_W-1:0] ext_rdata;
  logic pass_det_valid;
  logic [LANES-1:0][LLR_W-1:0] pass_det_llr;
  logic upd_app_we;
  logic [COL_W-1:0] upd_app_column;
  logic [Z-1:0][APP_W-1:0] upd_app_data;
  logic upd_load_valid;
  logic [COL_W-1:0] upd_load_column;
  logic [Z-1:0][LLR_W-1:0] upd_load_llr;
  logic upd_ch_we;
  logic [COL_W-1:0] upd_ch_column;
  logic [Z-1:0][LLR_W-1:0] upd_ch_data;
  logic [APP_LATENCY-1:0] app_pipe_r;

  // Channel memory
  logic ch_we;
  logic [COL_W-1:0] ch_wcolumn;
  logic [Z-1:0][LLR_W-1:0] ch_wdata;
  logic [Z-1:0][LLR_W-1:0] ch_rdata;

  // Decoder
  logic ldpc_start;
  logic ldpc_resume;
  logic ldpc_busy;
  logic ldpc_done;
  logic ldpc_converged;
  logic [ITER_W-1:0] ldpc_iterations;
  logic ldpc_abort_done;
  logic app_valid;
  logic [Z-1:0][APP_W-1:0] app_data;
  logic hd_re;
  logic [COL_W-1:0] hd_column_r;
  logic hd_valid;
  logic [Z-1:0] hd_data;
  logic [BITS_ADDR_W-1:0] wr_addr_r;
  logic [RD_LATENCY-1:0] hd_pipe_r;
  logic converged_r;
  logic [ITER_W:0] iteration_sum;
  logic [ITER_W-1:0] iterations_r;
  logic [GLOBAL_W-1:0] globals_r;
  logic go_global;
  logic global_start_r;

  // Abort tracking
  logic abort_seen_r;
  logic ldpc_aborted_r;
  logic done_nxt;
  logic abort_done_nxt;

  // Register the code sizes, which the loader changes only while every engine is idle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      words_r         <= '0;
      parity_column_r <= '0;
      beats_r         <= '0;
    end else begin
      words_r         <= LLR_ADDR_W'(INFO_WORDS) + LLR_ADDR_W'(i_code_mb);
      parity_column_r <= i_code_nb - COL_W'(i_code_mb);
      beats_r         <= BEAT_W'(PAYLOAD_BEATS + 1) + (BEAT_W'(i_code_mb) << 5);
    end
  end
  assign dispatch = state_r == ENG_IDLE && i_dispatch_valid && !i_abort;

  // Read the eight area words after the dispatch
  assign o_prd_valid = (prd_count_r != '0) && !i_abort && !abort_seen_r;
  assign o_prd_addr = prd_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prd_count_r <= '0;
      prd_word_r  <= '0;
      prd_pipe_r  <= '0;
    end else begin
      prd_pipe_r <= {prd_pipe_r[RD_LATENCY-2:0], o_prd_valid};
      if (dispatch) begin
        prd_count_r <= (AREA_ADDR_W + 1)'(AREA_WORDS);
        prd_word_r  <= '0;
      end else if (i_abort) begin
        prd_count_r <= '0;
      end else if (prd_count_r != '0) begin
        prd_count_r <= prd_count_r - 1'b1;
        prd_word_r  <= prd_word_r + 1'b1;
      end
    end
  end

  // Keep each returned area word
  always_ff @(posedge i_clk) begin
    prd_rsp_word_r <= prd_word_r;
  end

  always_ff @(posedge i_clk) begin
    prd_return_word_r <= prd_rsp_word_r;
    if (prd_pipe_r[RD_LATENCY-1]) begin
      area_words_r[prd_return_word_r] <= i_prd_data;
    end
  end

  assign area = area_t'(area_words_r);

  // Unpack the FIR taps and the detector parameters
  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      taps[r] = area.taps[r];
    end
    det_param.g1 = area.g1;
    det_param.g2 = area.g2;
    det_param.head_known = area.head_known;
    det_param.pad_known = area.pad_known;
    det_param.head = area.head;
    det_param.pad = area.pad;
    det_param.cond = area.cond;
  end

  // Read every LLR word of the buffer, one per cycle
  assign o_rd_valid = (state_r == ENG_READ) && !i_abort;
  assign o_rd_addr  = rd_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pipe_r <= '0;
    end else begin
      rd_pipe_r <= {rd_pipe_r[RD_LATENCY-2:0], o_rd_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    rd_word_r <= {rd_word_r[RD_LATENCY-2:0], rd_addr_r};
  end

  // Map slot words to columns, parity words follow the payload words
  assign rsp_word = rd_word_r[RD_LATENCY-1];
  assign rsp_load = rd_pipe_r[RD_LATENCY-1] && !i_abort;

  always_comb begin
    load_valid  = 1'b0;
    load_column = '0;
    load_llr    = i_rd_data;
    if (rsp_load) begin
      load_valid = 1'b1;
      if (rsp_word < LLR_ADDR_W'(INFO_WORDS)) begin
        load_column = COL_W'(rsp_word);
      end else begin
        load_column = parity_column_r + COL_W'(rsp_word - LLR_ADDR_W'(INFO_WORDS));
      end
    end else if (state_r == ENG_FILL && fill_column_r < parity_column_r && !i_abort) begin
      load_valid  = 1'b1;
      load_column = fill_column_r;
      load_llr    = '0;
    end else if (upd_load_valid) begin
      load_valid  = 1'b1;
      load_column = upd_load_column;
      load_llr    = upd_load_llr;
    end
  end

  // Keep the channel LLRs of the load and of every pass
  assign ch_we = rsp_load || upd_ch_we;
  assign ch_wcolumn = rsp_load ? load_column : upd_ch_column;
  assign ch_wdata = rsp_load ? i_rd_data : upd_ch_data;

  mk_ram_1r1w #(
      .WIDTH(Z * LLR_W),
      .DEPTH(NB_MAX)
  ) u_channel (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (ch_we),
      .i_waddr(ch_wcolumn),
      .i_wdata(ch_wdata),
      .i_re   (pass_ch_re),
      .i_raddr(pass_ch_column),
      .o_rdata(ch_rdata)
  );

  // Hold each column's extrinsic from its prefetch to its update
  mk_ram_1r1w #(
      .WIDTH(Z * EXT_W),
      .DEPTH(EXT_DEPTH)
  ) u_extrinsic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (ext_we),
      .i_waddr(ext_waddr),
      .i_wdata(ext_wdata),
      .i_re   (ext_re),
      .i_raddr(ext_raddr),
      .o_rdata(ext_rdata)
  );

  // Run the detector pass
  assign pass_active = (state_r == ENG_PASS) && !i_abort;
  assign pass_end = pass_active && pass_last_r;

  // Flag the pass's last cycle from the count a cycle early
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_last_r <= 1'b0;
    end else begin
      pass_last_r <= (state_r == ENG_PASS)
          && (pass_count_r == PASS_CNT_W'(beats_r) + PASS_CNT_W'(UPDATE_START - 2));
    end
  end

  mk_engine_pass #(
      .READERS(READERS),
      .Z      (Z),
      .TAPS   (TAPS),
      .TAP_W  (TAP_W)
  ) u_pass (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_active      (pass_active),
      .i_abort       (i_abort),
      .i_count       (pass_count_r),
      .i_beats       (beats_r),
      .i_info_columns(parity_column_r),
      .i_from_samples(from_samples_r),
      .i_erase_mode  (area.erase_mode),
      .i_erase_start (area.erase_start),
      .i_erase_length(area.erase_length),
      .i_taps        (taps),
      .i_det_param   (det_param),
      .o_srd_valid   (o_srd_valid),
      .o_srd_addr    (o_srd_addr),
      .i_srd_data    (i_srd_data),
      .o_app_re      (pass_app_re),
      .o_app_column  (pass_app_column),
      .i_app_data    (app_data),
      .o_ch_re       (pass_ch_re),
      .o_ch_column   (pass_ch_column),
      .i_ch_data     (ch_rdata),
      .o_ext_we      (ext_we),
      .o_ext_addr    (ext_waddr),
      .o_ext_data    (ext_wdata),
      .o_det_valid   (pass_det_valid),
      .o_det_llr     (pass_det_llr),
      .o_pipe_busy   (pass_busy)
  );

  mk_engine_update #(
      .Z(Z)
  ) u_update (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_active      (pass_active),
      .i_count       (pass_count_r),
      .i_beats       (beats_r),
      .i_info_columns(parity_column_r),
      .i_from_samples(from_samples_r),
      .i_det_valid   (pass_det_valid),
      .i_det_llr     (pass_det_llr),
      .o_ext_re      (ext_re),
      .o_ext_addr    (ext_raddr),
      .i_ext_data    (ext_rdata),
      .o_app_we      (upd_app_we),
      .o_app_column  (upd_app_column),
      .o_app_data    (upd_app_data),
      .o_load_valid  (upd_load_valid),
      .o_load_column (upd_load_column),
      .o_load_llr    (upd_load_llr),
      .o_ch_we       (upd_ch_we),
      .o_ch_column   (upd_ch_column),
      .o_ch_data     (upd_ch_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      app_pipe_r <= '0;
    end else begin
      app_pipe_r <= (APP_LATENCY)'({app_pipe_r, pass_app_re});
    end
  end

  // Write the information words from the hard decisions
  assign hd_re = (state_r == ENG_WRITE) && (hd_column_r < COL_W'(INFO_WORDS)) && !i_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hd_pipe_r <= '0;
    end else begin
      hd_pipe_r <= {hd_pipe_r[RD_LATENCY-2:0], hd_re};
    end
  end

  assign o_wr_valid  = hd_valid && !abort_seen_r && !i_abort;
  assign o_wr_record = record_r;
  assign o_wr_addr   = wr_addr_r;
  assign o_wr_data   = hd_data;

  mk_ldpc #(
      .Z      (Z),
      .NB_MAX (NB_MAX),
      .MB_MAX (MB_MAX),
      .NNZ_MAX(NNZ_MAX),
      .DEG_MAX(DEG_MAX)
  ) u_ldpc (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_code_we    (i_code_we),
      .i_code_addr  (i_code_addr),
      .i_code_entry (i_code_entry),
      .i_code_mb    (i_code_mb),
      .i_code_nb    (i_code_nb),
      .i_load_valid (load_valid),
      .i_load_column(load_column),
      .i_load_llr   (load_llr),
      .i_start      (ldpc_start),
      .i_resume     (ldpc_resume),
      .i_iter_limit (area.iteration_limit),
      .i_abort      (i_abort),
      .o_busy       (ldpc_busy),
      .o_done       (ldpc_done),
      .o_converged  (ldpc_converged),
      .o_iterations (ldpc_iterations),
      .o_abort_done (ldpc_abort_done),
      .i_app_re     (pass_app_re),
      .i_app_column (pass_app_column),
      .o_app_valid  (app_valid),
      .o_app_data   (app_data),
      .i_app_we     (upd_app_we),
      .i_app_wcolumn(upd_app_column),
      .i_app_wdata  (upd_app_data),
      .i_hd_re      (hd_re),
      .i_hd_column  (hd_column_r),
      .o_hd_valid   (hd_valid),
      .o_hd_data    (hd_data)
  );

  // Start after the last column load, resuming after a global pass
  assign fill_done = (rd_pipe_r == '0) && (fill_column_r >= parity_column_r);
  assign ldpc_start = ((state_r == ENG_FILL) && fill_done && !i_abort) || pass_end;
  assign ldpc_resume = pass_end && !from_samples_r;

  // Go on with a global iteration while the scheduler and the limit allow it
  assign go_global = ldpc_done && !ldpc_converged && i_global_ok && (globals_r < area.global_limit)
      && !i_abort;

  // Sequence one sector
  always_comb begin
    state_nxt = state_r;
    done_nxt  = 1'b0;
    case (state_r)
      ENG_IDLE: begin
        if (dispatch) state_nxt = i_dispatch_from_samples ? ENG_AREA : ENG_READ;
      end
      ENG_AREA: begin
        if (prd_count_r == (AREA_ADDR_W + 1)'(1)) state_nxt = ENG_PASS;
      end
      ENG_READ: begin
        if (rd_addr_r == words_r - LLR_ADDR_W'(1)) state_nxt = ENG_FILL;
      end
      ENG_FILL: begin
        if (fill_done) state_nxt = ENG_DECODE;
      end
      ENG_PASS: begin
        if (pass_end) state_nxt = ENG_DECODE;
      end
      ENG_DECODE: begin
        if (go_global) state_nxt = ENG_PASS;
        else if (ldpc_done) state_nxt = ENG_WRITE;
      end
      ENG_WRITE: begin
        if (hd_column_r == COL_W'(INFO_WORDS) && hd_pipe_r == '0) begin
          state_nxt = ENG_IDLE;
          done_nxt  = 1'b1;
        end
      end
      default: ;
    endcase
    if (i_abort) begin
      state_nxt = ENG_ABORT;
      done_nxt  = 1'b0;
    end else if (state_r == ENG_ABORT && abort_done_nxt) begin
      state_nxt = ENG_IDLE;
    end
  end

  // Abort ends when the decoder and every read and pass pipe are empty
  assign abort_done_nxt = (state_r == ENG_ABORT) && abort_seen_r && ldpc_aborted_r &&
      (rd_pipe_r == '0) && (hd_pipe_r == '0) && (prd_pipe_r == '0) && (app_pipe_r == '0) &&
      !pass_busy;

  // Add the iterations of each decoder run
  assign iteration_sum = (ITER_W + 1)'(iterations_r) + (ITER_W + 1)'(ldpc_iterations);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ENG_IDLE;
      record_r <= '0;
      gen_r <= 1'b0;
      cycles_r <= '0;
      rd_addr_r <= '0;
      fill_column_r <= '0;
      hd_column_r <= '0;
      wr_addr_r <= '0;
      converged_r <= 1'b0;
      iterations_r <= '0;
      globals_r <= '0;
      from_samples_r <= 1'b0;
      pass_count_r <= '0;
      abort_seen_r <= 1'b0;
      ldpc_aborted_r <= 1'b0;
      global_start_r <= 1'b0;
      o_done <= 1'b0;
      o_abort_done <= 1'b0;
    end else begin
      state_r <= state_nxt;
      o_done <= done_nxt;
      o_abort_done <= abort_done_nxt;
      global_start_r <= go_global;

      // Take the dispatch fields
      if (dispatch) begin
        record_r <= i_dispatch_record;
        gen_r <= i_dispatch_gen;
        cycles_r <= CYCLES_W'(1);
        rd_addr_r <= '0;
        fill_column_r <= COL_W'(INFO_WORDS);
        hd_column_r <= '0;
        wr_addr_r <= '0;
        iterations_r <= '0;
        globals_r <= '0;
        from_samples_r <= i_dispatch_from_samples;
      end else if (cycles_r != '1) begin
        cycles_r <= cycles_r + CYCLES_W'(1);
      end

      // Step the slot reads and the filler columns
      if (o_rd_valid && rd_addr_r != words_r - LLR_ADDR_W'(1)) begin
        rd_addr_r <= rd_addr_r + LLR_ADDR_W'(1);
      end
      if (state_r == ENG_FILL && !rd_pipe_r[RD_LATENCY-1] && fill_column_r < parity_column_r) begin
        fill_column_r <= fill_column_r + COL_W'(1);
      end

      // Count pass cycles from the pass start
      if (state_r != ENG_PASS) begin
        pass_count_r <= '0;
      end else begin
        pass_count_r <= pass_count_r + 1'b1;
      end

      // Keep the decoder's result and count global iterations
      if (ldpc_done) begin
        converged_r  <= ldpc_converged;
        iterations_r <= iteration_sum[ITER_W] ? '1 : iteration_sum[ITER_W-1:0];
      end
      if (go_global) begin
        globals_r <= globals_r + 1'b1;
        from_samples_r <= 1'b0;
      end

      // Step the hard-decision reads and the slot writes
      if (hd_re) begin
        hd_column_r <= hd_column_r + COL_W'(1);
      end
      if (hd_valid) begin
        wr_addr_r <= wr_addr_r + BITS_ADDR_W'(1);
      end

      // Track the abort until the decoder answers
      if (i_abort) begin
        abort_seen_r   <= 1'b1;
        ldpc_aborted_r <= 1'b0;
      end else if (ldpc_abort_done) begin
        ldpc_aborted_r <= 1'b1;
      end
      if (abort_done_nxt) begin
        abort_seen_r   <= 1'b0;
        ldpc_aborted_r <= 1'b0;
      end
    end
  end

  assign o_busy = (state_r != ENG_IDLE);
  assign o_global_start = global_start_r;
  assign o_done_record = record_r;
  assign o_done_gen = gen_r;
  assign o_done_status = converged_r ? ST_OK : ST_ITER;
  assign o_done_iterations = iterations_r;
  assign o_done_globals = globals_r;
  assign o_done_cycles = cycles_r;

  // Returned APP words are consumed by their fixed-latency prefetch
  logic unused_app;
  assign unused_app = app_valid ^ ^area.reserved_taps ^ ^area.reserved_high ^ ^area.reserved_head
      ^ ^area.reserved_erase ^ area.reserved_limit ^ ^area.seed ^ ^area.tag ^ ^area.set;

`ifdef MK_LDPC_CHECKS
  // Dispatch only an idle engine
  a_dispatch_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_dispatch_valid && o_busy));
  // No slot write after an abort
  a_write_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_wr_valid && (state_r == ENG_ABORT)));
  // Abort-done only with empty read pipes
  a_abort_done_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_abort_done && ((rd_pipe_r != '0) || ldpc_busy)));
  // The decoder answers each prefetch read at the stated latency
  a_app_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) app_pipe_r[APP_LATENCY-1] == app_valid);
  // No decoder load and no APP write while it decodes
  a_idle_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((load_valid || upd_app_we) && ldpc_busy));
  // A pass starts only from a decoder that stopped
  a_pass_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pass_active && ldpc_busy));
`endif

endmodule
