// Engine against a mutant copy

module mk_engine_miter
  import mk_pkg::LLR_W, mk_pkg::COL_W, mk_pkg::LAYER_W, mk_pkg::NNZ_W, mk_pkg::PAYLOAD_BITS;
  import mk_pkg::LANES, mk_pkg::SAMPLE_W;
  import mk_pkg::status_e;
  import mk_ldpc_pkg::ENTRY_W, mk_ldpc_pkg::ITER_W;
  import mk_engine_pkg::*;
  import mk_slot_pkg::AREA_WORD_W, mk_slot_pkg::AREA_ADDR_W;
#(
    parameter  int READERS       = 1,
    parameter  int Z             = 256,
    parameter  int NB_MAX        = 152,
    parameter  int MB_MAX        = 24,
    parameter  int REC_W         = 4,
    parameter  int CYCLES_W      = 16,
    localparam int INFO_WORDS    = (PAYLOAD_BITS + Z - 1) / Z,
    localparam int LLR_WORDS     = INFO_WORDS + MB_MAX - 1,
    localparam int LLR_ADDR_W    = $clog2(LLR_WORDS),
    localparam int BITS_ADDR_W   = $clog2(INFO_WORDS),
    localparam int SAMPLE_WORD_W = READERS * LANES * SAMPLE_W + LANES,
    localparam int SAMPLE_ADDR_W = $clog2(PASS_BEATS_MAX),
    localparam int GLOBAL_W      = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_code_we,
    input logic    [        NNZ_W-1:0] i_code_addr,
    input logic    [      ENTRY_W-1:0] i_code_entry,
    input logic    [      LAYER_W-1:0] i_code_mb,
    input logic    [        COL_W-1:0] i_code_nb,
    input logic i_dispatch_valid,
    input logic    [        REC_W-1:0] i_dispatch_record,
    input logic i_dispatch_gen,
    input logic i_dispatch_from_samples,
    input logic i_abort,
    input logic i_global_ok,
    input logic    [  AREA_WORD_W-1:0] i_prd_data,
    input logic    [      Z*LLR_W-1:0] i_rd_data,
    input logic    [SAMPLE_WORD_W-1:0] i_srd_data
);

  // Outputs of each copy
  struct packed {
    logic abort_done;
    logic busy;
    logic global_start;
    logic done;
    logic    [        REC_W-1:0] done_record;
    logic done_gen;
    status_e done_status;
    logic    [       ITER_W-1:0] done_iterations;
    logic    [     GLOBAL_W-1:0] done_globals;
    logic    [     CYCLES_W-1:0] done_cycles;
    logic prd_valid;
    logic    [  AREA_ADDR_W-1:0] prd_addr;
    logic rd_valid;
    logic    [   LLR_ADDR_W-1:0] rd_addr;
    logic srd_valid;
    logic    [SAMPLE_ADDR_W-1:0] srd_addr;
    logic wr_valid;
    logic    [        REC_W-1:0] wr_record;
    logic    [  BITS_ADDR_W-1:0] wr_addr;
    logic    [            Z-1:0] wr_data;
  } gold;
  struct packed {
    logic abort_done;
    logic busy;
    logic global_start;
    logic done;
    logic    [        REC_W-1:0] done_record;
    logic done_gen;
    status_e done_status;
    logic    [       ITER_W-1:0] done_iterations;
    logic    [     GLOBAL_W-1:0] done_globals;
    logic    [     CYCLES_W-1:0] done_cycles;
    logic prd_valid;
    logic    [  AREA_ADDR_W-1:0] prd_addr;
    logic rd_valid;
    logic    [   LLR_ADDR_W-1:0] rd_addr;
    logic srd_valid;
    logic    [SAMPLE_ADDR_W-1:0] srd_addr;
    logic wr_valid;
    logic    [        REC_W-1:0] wr_record;
    logic    [  BITS_ADDR_W-1:0] wr_addr;
    logic    [            Z-1:0] wr_data;
  } mutant;
  logic first_cycle_r = 1'b1;

  mk_engine #(
      .READERS (READERS),
      .Z       (Z),
      .NB_MAX  (NB_MAX),
      .MB_MAX  (MB_MAX),
      .REC_W   (REC_W),
      .CYCLES_W(CYCLES_W)
  ) u_gold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_code_we(i_code_we),
      .i_code_addr(i_code_addr),
      .i_code_entry(i_code_entry),
      .i_code_mb(i_code_mb),
      .i_code_nb(i_code_nb),
      .i_dispatch_valid(i_dispatch_valid),
      .i_dispatch_record(i_dispatch_record),
      .i_dispatch_gen(i_dispatch_gen),
      .i_dispatch_from_samples(i_dispatch_from_samples),
      .i_abort(i_abort),
      .i_global_ok(i_global_ok),
      .i_prd_data(i_prd_data),
      .i_rd_data(i_rd_data),
      .i_srd_data(i_srd_data),
      .o_abort_done(gold.abort_done),
      .o_busy(gold.busy),
      .o_global_start(gold.global_start),
      .o_done(gold.done),
      .o_done_record(gold.done_record),
      .o_done_gen(gold.done_gen),
      .o_done_status(gold.done_status),
      .o_done_iterations(gold.done_iterations),
      .o_done_globals(gold.done_globals),
      .o_done_cycles(gold.done_cycles),
      .o_prd_valid(gold.prd_valid),
      .o_prd_addr(gold.prd_addr),
      .o_rd_valid(gold.rd_valid),
      .o_rd_addr(gold.rd_addr),
      .o_srd_valid(gold.srd_valid),
      .o_srd_addr(gold.srd_addr),
      .o_wr_valid(gold.wr_valid),
      .o_wr_record(gold.wr_record),
      .o_wr_addr(gold.wr_addr),
      .o_wr_data(gold.wr_data)
  );

  mk_engine_mutant #(
      .READERS (READERS),
      .Z       (Z),
      .NB_MAX  (NB_MAX),
      .MB_MAX  (MB_MAX),
      .REC_W   (REC_W),
      .CYCLES_W(CYCLES_W)
  ) u_mutant (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_code_we(i_code_we),
      .i_code_addr(i_code_addr),
      .i_code_entry(i_code_entry),
      .i_code_mb(i_code_mb),
      .i_code_nb(i_code_nb),
      .i_dispatch_valid(i_dispatch_valid),
      .i_dispatch_record(i_dispatch_record),
      .i_dispatch_gen(i_dispatch_gen),
      .i_dispatch_from_samples(i_dispatch_from_samples),
      .i_abort(i_abort),
      .i_global_ok(i_global_ok),
      .i_prd_data(i_prd_data),
      .i_rd_data(i_rd_data),
      .i_srd_data(i_srd_data),
      .o_abort_done(mutant.abort_done),
      .o_busy(mutant.busy),
      .o_global_start(mutant.global_start),
      .o_done(mutant.done),
      .o_done_record(mutant.done_record),
      .o_done_gen(mutant.done_gen),
      .o_done_status(mutant.done_status),
      .o_done_iterations(mutant.done_iterations),
      .o_done_globals(mutant.done_globals),
      .o_done_cycles(mutant.done_cycles),
      .o_prd_valid(mutant.prd_valid),
      .o_prd_addr(mutant.prd_addr),
      .o_rd_valid(mutant.rd_valid),
      .o_rd_addr(mutant.rd_addr),
      .o_srd_valid(mutant.srd_valid),
      .o_srd_addr(mutant.srd_addr),
      .o_wr_valid(mutant.wr_valid),
      .o_wr_record(mutant.wr_record),
      .o_wr_addr(mutant.wr_addr),
      .o_wr_data(mutant.wr_data)
  );

  // Start both copies in reset
  always_ff @(posedge i_clk) first_cycle_r <= 1'b0;

  always_comb begin
    if (first_cycle_r) begin
      assume (!i_rst_n);
    end
  end

  // Compare every output
  always_comb begin
    if (!first_cycle_r) begin
      assert (gold == mutant);
    end
  end

  // Feed the stand-ins of both copies equal inputs in every cycle, and give them equal outputs
  always_comb begin
    assume (u_gold.u_channel.o_rdata == u_mutant.u_channel.o_rdata);
    assume (u_gold.u_extrinsic.o_rdata == u_mutant.u_extrinsic.o_rdata);
    assume (u_gold.u_pass.out_r == u_mutant.u_pass.out_r);
    assume (u_gold.u_update.out_r == u_mutant.u_update.out_r);
    assume (u_gold.u_ldpc.out_r == u_mutant.u_ldpc.out_r);
    assert ((u_gold.u_channel.fed == u_mutant.u_channel.fed)
        && (u_gold.u_extrinsic.fed == u_mutant.u_extrinsic.fed)
        && (u_gold.u_pass.fed == u_mutant.u_pass.fed)
        && (u_gold.u_update.fed == u_mutant.u_update.fed)
        && (u_gold.u_ldpc.fed == u_mutant.u_ldpc.fed));
  end

  // Compare the registers of the two copies, the abort flag of the decoder apart
  logic state_match;

  always_comb begin
    state_match = (u_gold.abort_seen_r == u_mutant.abort_seen_r)
        && (u_gold.app_pipe_r == u_mutant.app_pipe_r)
        && (u_gold.area_words_r == u_mutant.area_words_r)
        && (u_gold.beats_r == u_mutant.beats_r)
        && (u_gold.converged_r == u_mutant.converged_r)
        && (u_gold.cycles_r == u_mutant.cycles_r)
        && (u_gold.fill_column_r == u_mutant.fill_column_r)
        && (u_gold.from_samples_r == u_mutant.from_samples_r)
        && (u_gold.gen_r == u_mutant.gen_r)
        && (u_gold.global_start_r == u_mutant.global_start_r)
        && (u_gold.globals_r == u_mutant.globals_r)
        && (u_gold.hd_column_r == u_mutant.hd_column_r)
        && (u_gold.hd_pipe_r == u_mutant.hd_pipe_r)
        && (u_gold.iterations_r == u_mutant.iterations_r)
        && (u_gold.o_abort_done == u_mutant.o_abort_done)
        && (u_gold.o_done == u_mutant.o_done)
        && (u_gold.parity_column_r == u_mutant.parity_column_r)
        && (u_gold.pass_count_r == u_mutant.pass_count_r)
        && (u_gold.pass_last_r == u_mutant.pass_last_r)
        && (u_gold.prd_count_r == u_mutant.prd_count_r)
        && (u_gold.prd_pipe_r == u_mutant.prd_pipe_r)
        && (u_gold.prd_return_word_r == u_mutant.prd_return_word_r)
        && (u_gold.prd_rsp_word_r == u_mutant.prd_rsp_word_r)
        && (u_gold.prd_word_r == u_mutant.prd_word_r)
        && (u_gold.rd_addr_r == u_mutant.rd_addr_r)
        && (u_gold.rd_pipe_r == u_mutant.rd_pipe_r)
        && (u_gold.rd_word_r == u_mutant.rd_word_r)
        && (u_gold.record_r == u_mutant.record_r)
        && (u_gold.state_r == u_mutant.state_r)
        && (u_gold.words_r == u_mutant.words_r)
        && (u_gold.wr_addr_r == u_mutant.wr_addr_r);
  end

  // Both copies power up in the same state, whatever it is
  always_comb begin
    if (first_cycle_r) begin
      assume (state_match && (u_gold.ldpc_aborted_r == u_mutant.ldpc_aborted_r));
    end
  end

  // Helper invariant for M47: the decoder's abort flags differ only outside the abort state,
  // where nothing reads them
  always_comb begin
    assert (state_match
        && ((u_gold.state_r != 3'd7) || (u_gold.ldpc_aborted_r == u_mutant.ldpc_aborted_r)));
  end

endmodule
