// Scheduler proof harness

module mk_sched_formal
  import mk_pkg::*;
  import mk_sched_pkg::*;
#(
    parameter  int SLOTS          = 4,
    parameter  int RECOVERY_SLOTS = 2,
    parameter  int ENGINES        = 2,
    localparam int RECORDS        = 2 * SLOTS,
    localparam int BUFFERS        = SLOTS + RECOVERY_SLOTS,
    localparam int REC_W          = $clog2(RECORDS),
    localparam int BUF_W          = $clog2(BUFFERS),
    localparam int ENG_W          = (ENGINES > 1) ? $clog2(ENGINES) : 1
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic                                      i_gate_start,
    input logic    [        SET_W-1:0]               i_gate_set,
    input logic    [        TAG_W-1:0]               i_gate_tag,
    input logic                                      i_sync,
    input logic    [        REC_W-1:0]               i_sync_record,
    input logic                                      i_nosync,
    input logic    [        REC_W-1:0]               i_nosync_record,
    input logic                                      i_trunc,
    input logic    [        REC_W-1:0]               i_trunc_record,
    input logic                                      i_line_end,
    input logic    [        REC_W-1:0]               i_line_end_record,
    input logic    [     BUDGET_W-1:0]               i_budget,
    input logic    [     CREDIT_W-2:0]               i_credit_cap,
    input logic    [SECTOR_TIME_W-1:0]               i_sector_time,
    input logic    [SECTOR_TIME_W-1:0]               i_commit_time,
    input logic    [       COST_W-1:0]               i_global_cost,
    input logic    [     GLOBAL_W-1:0]               i_global_limit,
    input logic                                      i_param_done,
    input logic    [        REC_W-1:0]               i_param_done_record,
    input logic    [      ENGINES-1:0]               i_abort_done,
    input logic    [      ENGINES-1:0]               i_done,
    input logic    [      ENGINES-1:0][   REC_W-1:0] i_done_record,
    input logic    [      ENGINES-1:0]               i_done_gen,
    input status_e [      ENGINES-1:0]               i_done_status,
    input logic    [      ENGINES-1:0][  ITER_W-1:0] i_done_iterations,
    input logic    [      ENGINES-1:0][CYCLES_W-1:0] i_done_cycles,
    input logic    [      ENGINES-1:0]               i_global_start,
    input logic                                      i_commit_done,
    input logic                                      i_commit_crc_fail,
    input logic                                      i_recovery_release,
    input logic    [        BUF_W-1:0]               i_recovery_release_buffer
);

  // Start every trace in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Leave every other input free, so the proofs cover any order of events
  mk_sched #(
      .SLOTS         (SLOTS),
      .RECOVERY_SLOTS(RECOVERY_SLOTS),
      .ENGINES       (ENGINES)
  ) u_sched (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_gate_start(i_gate_start),
      .i_gate_set(i_gate_set),
      .i_gate_tag(i_gate_tag),
      .i_sync(i_sync),
      .i_sync_record(i_sync_record),
      .i_nosync(i_nosync),
      .i_nosync_record(i_nosync_record),
      .i_trunc(i_trunc),
      .i_trunc_record(i_trunc_record),
      .i_line_end(i_line_end),
      .i_line_end_record(i_line_end_record),
      .i_budget(i_budget),
      .i_credit_cap(i_credit_cap),
      .i_sector_time(i_sector_time),
      .i_commit_time(i_commit_time),
      .i_global_cost(i_global_cost),
      .i_global_limit(i_global_limit),
      .i_param_done(i_param_done),
      .i_param_done_record(i_param_done_record),
      .i_abort_done(i_abort_done),
      .i_done(i_done),
      .i_done_record(i_done_record),
      .i_done_gen(i_done_gen),
      .i_done_status(i_done_status),
      .i_done_iterations(i_done_iterations),
      .i_done_cycles(i_done_cycles),
      .i_global_start(i_global_start),
      .i_commit_done(i_commit_done),
      .i_commit_crc_fail(i_commit_crc_fail),
      .i_recovery_release(i_recovery_release),
      .i_recovery_release_buffer(i_recovery_release_buffer),
      .o_gate_admit(),
      .o_gate_refuse(),
      .o_gate_record(),
      .o_overrun_count(),
      .o_overrun_tag(),
      .o_line_valid(),
      .o_line_record(),
      .o_line_has_buffer(),
      .o_line_buffer(),
      .o_param_valid(),
      .o_param_record(),
      .o_param_buffer(),
      .o_param_set(),
      .o_dispatch_valid(),
      .o_dispatch_record(),
      .o_dispatch_buffer(),
      .o_dispatch_gen(),
      .o_abort(),
      .o_global_ok(),
      .o_commit_valid(),
      .o_commit_record(),
      .o_commit_buffer(),
      .o_commit_status(),
      .o_commit_has_data(),
      .o_commit_decoded(),
      .o_commit_tag(),
      .o_commit_set(),
      .o_commit_iterations(),
      .o_commit_globals(),
      .o_commit_cycles(),
      .o_recovery_valid(),
      .o_recovery_buffer(),
      .o_recovery_tag(),
      .o_recovery_status(),
      .o_owner(),
      .o_owner_record(),
      .o_owner_engine(),
      .o_forced(),
      .o_busy(),
      .o_credit()
  );

endmodule
