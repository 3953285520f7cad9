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
  import mk_pkg::status_e, mk_pkg::ST_OK, mk_pkg::ST_ITER;
  import mk_ldpc_pkg::ENTRY_W, mk_ldpc_pkg::ITER_W;
#(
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
    localparam int BITS_ADDR_W = $clog2(INFO_WORDS)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Code store
    input  logic                      i_code_we,
    input  logic    [      NNZ_W-1:0] i_code_addr,
    input  logic    [    ENTRY_W-1:0] i_code_entry,
    input  logic    [    LAYER_W-1:0] i_code_mb,
    input  logic    [      COL_W-1:0] i_code_nb,
    // Dispatch, abort and completion
    input  logic                      i_dispatch_valid,
    input  logic    [      REC_W-1:0] i_dispatch_record,
    input  logic                      i_dispatch_gen,
    input  logic    [     ITER_W-1:0] i_dispatch_limit,
    input  logic                      i_abort,
    output logic                      o_abort_done,
    output logic                      o_busy,
    output logic                      o_done,
    output logic    [      REC_W-1:0] o_done_record,
    output logic                      o_done_gen,
    output status_e                   o_done_status,
    output logic    [     ITER_W-1:0] o_done_iterations,
    output logic    [   CYCLES_W-1:0] o_done_cycles,
    // Slot buffer
    output logic                      o_rd_valid,
    output logic    [ LLR_ADDR_W-1:0] o_rd_addr,
    input  logic    [    Z*LLR_W-1:0] i_rd_data,
    output logic                      o_wr_valid,
    output logic    [      REC_W-1:0] o_wr_record,
    output logic    [BITS_ADDR_W-1:0] o_wr_addr,
    output logic    [          Z-1:0] o_wr_data
);

  localparam int RD_LATENCY = 2;

  typedef enum logic [2:0] {
    ENG_IDLE,
    ENG_READ,
    ENG_FILL,
    ENG_DECODE,
    ENG_WRITE,
    ENG_ABORT
  } eng_state_e;

  eng_state_e state_r;
  eng_state_e state_nxt;

  // Dispatch fields
  logic [REC_W-1:0] record_r;
  logic gen_r;
  logic [ITER_W-1:0] limit_r;
  logic [CYCLES_W-1:0] cycles_r;

  // Slot reads and column loads
  logic [LLR_ADDR_W-1:0] rd_addr_r;
  logic [LLR_ADDR_W-1:0] words;
  logic [RD_LATENCY-1:0] rd_pipe_r;
  logic [RD_LATENCY-1:0][LLR_ADDR_W-1:0] rd_word_r;
  logic [LLR_ADDR_W-1:0] rsp_word;
  logic [COL_W-1:0] info_columns;
  logic [COL_W-1:0] fill_column_r;
  logic load_valid;
  logic fill_done;
  logic [COL_W-1:0] load_column;
  logic [Z*LLR_W-1:0] load_llr;

  // Decoder
  logic ldpc_start;
  logic ldpc_busy;
  logic ldpc_done;
  logic ldpc_converged;
  logic [ITER_W-1:0] ldpc_iterations;
  logic ldpc_abort_done;
  logic hd_re;
  logic [COL_W-1:0] hd_column_r;
  logic hd_valid;
  logic [Z-1:0] hd_data;
  logic [BITS_ADDR_W-1:0] wr_addr_r;
  logic [RD_LATENCY-1:0] hd_pipe_r;
  logic converged_r;
  logic [ITER_W-1:0] iterations_r;

  // Abort tracking
  logic abort_seen_r;
  logic ldpc_aborted_r;
  logic done_nxt;
  logic abort_done_nxt;

  assign words = LLR_ADDR_W'(INFO_WORDS) + LLR_ADDR_W'(i_code_mb);
  assign info_columns = i_code_nb - COL_W'(i_code_mb);

  // Read every LLR word of the buffer, one per cycle
  assign o_rd_valid = (state_r == ENG_READ) && !i_abort;
  assign o_rd_addr = rd_addr_r;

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

  always_comb begin
    load_valid = 1'b0;
    load_column = '0;
    load_llr = i_rd_data;
    if (rd_pipe_r[RD_LATENCY-1]) begin
      load_valid = 1'b1;
      if (rsp_word < LLR_ADDR_W'(INFO_WORDS)) begin
        load_column = COL_W'(rsp_word);
      end else begin
        load_column = info_columns + COL_W'(rsp_word - LLR_ADDR_W'(INFO_WORDS));
      end
    end else if (state_r == ENG_FILL && fill_column_r < info_columns) begin
      load_valid = 1'b1;
      load_column = fill_column_r;
      load_llr = '0;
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
      .i_iter_limit (limit_r),
      .i_abort      (i_abort),
      .o_busy       (ldpc_busy),
      .o_done       (ldpc_done),
      .o_converged  (ldpc_converged),
      .o_iterations (ldpc_iterations),
      .o_abort_done (ldpc_abort_done),
      .i_hd_re      (hd_re),
      .i_hd_column  (hd_column_r),
      .o_hd_valid   (hd_valid),
      .o_hd_data    (hd_data),
      // Global iterations not yet run
      /* verilator lint_off PINCONNECTEMPTY */
      .i_resume     (1'b0),
      .i_app_re     (1'b0),
      .i_app_column ('0),
      .o_app_valid  (),
      .o_app_data   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_app_we     (1'b0),
      .i_app_wcolumn('0),
      .i_app_wdata  ('0)
  );

  // Start in the cycle after the last column load
  assign fill_done  = (rd_pipe_r == '0) && (fill_column_r >= info_columns);
  assign ldpc_start = (state_r == ENG_FILL) && fill_done && !i_abort;

  // Sequence one sector
  always_comb begin
    state_nxt = state_r;
    done_nxt  = 1'b0;
    case (state_r)
      ENG_IDLE: begin
        if (i_dispatch_valid && !i_abort) state_nxt = ENG_READ;
      end
      ENG_READ: begin
        if (rd_addr_r == words - LLR_ADDR_W'(1)) state_nxt = ENG_FILL;
      end
      ENG_FILL: begin
        if (fill_done) state_nxt = ENG_DECODE;
      end
      ENG_DECODE: begin
        if (ldpc_done) state_nxt = ENG_WRITE;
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

  // Abort ends when the decoder and both read pipes are empty
  assign abort_done_nxt = (state_r == ENG_ABORT) && abort_seen_r && ldpc_aborted_r &&
      (rd_pipe_r == '0) && (hd_pipe_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ENG_IDLE;
      record_r <= '0;
      gen_r <= 1'b0;
      limit_r <= '0;
      cycles_r <= '0;
      rd_addr_r <= '0;
      fill_column_r <= '0;
      hd_column_r <= '0;
      wr_addr_r <= '0;
      converged_r <= 1'b0;
      iterations_r <= '0;
      abort_seen_r <= 1'b0;
      ldpc_aborted_r <= 1'b0;
      o_done <= 1'b0;
      o_abort_done <= 1'b0;
    end else begin
      state_r <= state_nxt;
      o_done <= done_nxt;
      o_abort_done <= abort_done_nxt;

      // Take the dispatch fields
      if (state_r == ENG_IDLE && i_dispatch_valid && !i_abort) begin
        record_r <= i_dispatch_record;
        gen_r <= i_dispatch_gen;
        limit_r <= i_dispatch_limit;
        cycles_r <= CYCLES_W'(1);
        rd_addr_r <= '0;
        fill_column_r <= COL_W'(INFO_WORDS);
        hd_column_r <= '0;
        wr_addr_r <= '0;
      end else if (cycles_r != '1) begin
        cycles_r <= cycles_r + CYCLES_W'(1);
      end

      // Step the slot reads and the filler columns
      if (o_rd_valid && rd_addr_r != words - LLR_ADDR_W'(1)) begin
        rd_addr_r <= rd_addr_r + LLR_ADDR_W'(1);
      end
      if (state_r == ENG_FILL && !rd_pipe_r[RD_LATENCY-1] && fill_column_r < info_columns) begin
        fill_column_r <= fill_column_r + COL_W'(1);
      end

      // Keep the decoder's result
      if (ldpc_done) begin
        converged_r  <= ldpc_converged;
        iterations_r <= ldpc_iterations;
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
  assign o_done_record = record_r;
  assign o_done_gen = gen_r;
  assign o_done_status = converged_r ? ST_OK : ST_ITER;
  assign o_done_iterations = iterations_r;
  assign o_done_cycles = cycles_r;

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
`endif

endmodule
