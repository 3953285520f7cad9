// Scheduler output registers

module mk_sched_out
  import mk_pkg::*;
  import mk_sched_pkg::*;
#(
    parameter  int ENGINES = 2,
    parameter  int RECORDS = 16,
    parameter  int BUFFERS = 10,
    localparam int REC_W   = $clog2(RECORDS),
    localparam int BUF_W   = $clog2(BUFFERS),
    localparam int ENG_W   = (ENGINES > 1) ? $clog2(ENGINES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decisions of this cycle
    input logic               i_admit,
    input logic               i_refuse,
    input logic               i_sync_new,
    input logic               i_alloc,
    input logic [  BUF_W-1:0] i_alloc_buffer,
    input logic               i_line_end_hit,
    input logic               i_line_end_drop,
    input logic               i_dispatch_any,
    input logic               i_rjob_dispatch,
    input logic [  REC_W-1:0] i_ready_record,
    input logic [  BUF_W-1:0] i_dispatch_buffer,
    input logic [  ENG_W-1:0] i_engine_free,
    input logic [ENGINES-1:0] i_preempt,
    input logic               i_commit_start,
    input logic               i_force_end,
    input logic               i_self_forced,
    input logic               i_handover_force,
    input logic               i_handover_commit,
    input logic [  REC_W-1:0] i_victim,
    input logic [  BUF_W-1:0] i_victim_slot,
    input logic               i_open_nxt,
    input logic               i_owner_idle_nxt,
    input logic               i_engines_idle_nxt,

    // Sync and line end fields
    input logic [REC_W-1:0] i_sync_record,
    input logic [REC_W-1:0] i_line_end_record,
    input logic             i_commit_crc_fail,

    // Record ring
    input logic    [RECORDS-1:0][   TAG_W-1:0] i_tag,
    input logic    [RECORDS-1:0][   SET_W-1:0] i_set,
    input logic    [RECORDS-1:0][   BUF_W-1:0] i_slot,
    input status_e [RECORDS-1:0]               i_status,
    input logic    [RECORDS-1:0]               i_has_data,
    input logic    [RECORDS-1:0]               i_decoded,
    input logic    [RECORDS-1:0][  ITER_W-1:0] i_iterations,
    input logic    [RECORDS-1:0][GLOBAL_W-1:0] i_globals,
    input logic    [RECORDS-1:0][CYCLES_W-1:0] i_cycles,
    input logic    [  REC_W-1:0]               i_head,
    input logic    [  REC_W-1:0]               i_tail,

    // Engine table and engine results
    input logic    [ENGINES-1:0]               i_engine_deadline,
    input logic    [ENGINES-1:0]               i_engine_forced,
    input logic    [ENGINES-1:0]               i_rjob_done,
    input logic    [ENGINES-1:0][   BUF_W-1:0] i_engine_buffer,
    input logic    [ENGINES-1:0][GLOBAL_W-1:0] i_engine_globals,
    input status_e [ENGINES-1:0]               i_done_status,
    input logic    [ENGINES-1:0][  ITER_W-1:0] i_done_iterations,
    input logic    [ENGINES-1:0][CYCLES_W-1:0] i_done_cycles,

    // Gate response
    output logic             o_gate_admit,
    output logic             o_gate_refuse,
    output logic [REC_W-1:0] o_gate_record,

    // Line writer grant
    output logic             o_line_valid,
    output logic [REC_W-1:0] o_line_record,
    output logic             o_line_has_buffer,
    output logic [BUF_W-1:0] o_line_buffer,

    // Parameter area write
    output logic             o_param_valid,
    output logic [REC_W-1:0] o_param_record,
    output logic [BUF_W-1:0] o_param_buffer,
    output logic [SET_W-1:0] o_param_set,

    // Engines
    output logic [ENGINES-1:0] o_dispatch_valid,
    output logic [  REC_W-1:0] o_dispatch_record,
    output logic [  BUF_W-1:0] o_dispatch_buffer,
    output logic               o_dispatch_recovery,
    output logic [ENGINES-1:0] o_abort,

    // Recovery job results
    output logic    [ENGINES-1:0]               o_rjob_done,
    output logic    [ENGINES-1:0][   BUF_W-1:0] o_rjob_buffer,
    output status_e [ENGINES-1:0]               o_rjob_status,
    output logic    [ENGINES-1:0][  ITER_W-1:0] o_rjob_iterations,
    output logic    [ENGINES-1:0][GLOBAL_W-1:0] o_rjob_globals,
    output logic    [ENGINES-1:0][CYCLES_W-1:0] o_rjob_cycles,

    // Commit
    output logic                   o_commit_valid,
    output logic    [   REC_W-1:0] o_commit_record,
    output logic    [   BUF_W-1:0] o_commit_buffer,
    output status_e                o_commit_status,
    output logic                   o_commit_has_data,
    output logic                   o_commit_decoded,
    output logic    [   TAG_W-1:0] o_commit_tag,
    output logic    [   SET_W-1:0] o_commit_set,
    output logic    [  ITER_W-1:0] o_commit_iterations,
    output logic    [GLOBAL_W-1:0] o_commit_globals,
    output logic    [CYCLES_W-1:0] o_commit_cycles,

    // Recovery slots
    output logic                o_recovery_valid,
    output logic    [BUF_W-1:0] o_recovery_buffer,
    output logic    [TAG_W-1:0] o_recovery_tag,
    output status_e             o_recovery_status,

    // Status
    output logic o_forced,
    output logic o_busy
);

  // Registered outputs
  logic gate_admit_r, gate_refuse_r;
  logic [REC_W-1:0] gate_record_r;
  logic line_valid_r, line_has_buffer_r;
  logic [REC_W-1:0] line_record_r;
  logic [BUF_W-1:0] line_buffer_r;
  logic param_valid_r;
  logic [REC_W-1:0] param_record_r;
  logic [BUF_W-1:0] param_buffer_r;
  logic [SET_W-1:0] param_set_r;
  logic [ENGINES-1:0] dispatch_valid_r;
  logic [REC_W-1:0] dispatch_record_r;
  logic [BUF_W-1:0] dispatch_buffer_r;
  logic [ENGINES-1:0] abort_r;
  logic commit_valid_r;
  logic [REC_W-1:0] commit_record_r;
  logic [BUF_W-1:0] commit_buffer_r;
  status_e commit_status_r;
  logic commit_has_data_r, commit_decoded_r;
  logic [TAG_W-1:0] commit_tag_r;
  logic [SET_W-1:0] commit_set_r;
  logic [ITER_W-1:0] commit_iterations_r;
  logic [GLOBAL_W-1:0] commit_globals_r;
  logic [CYCLES_W-1:0] commit_cycles_r;
  logic recovery_valid_r;
  logic [BUF_W-1:0] recovery_buffer_r;
  logic [TAG_W-1:0] recovery_tag_r;
  status_e recovery_status_r;
  logic forced_r;
  logic dispatch_recovery_r;
  logic [ENGINES-1:0] rjob_done_r;
  logic [ENGINES-1:0][BUF_W-1:0] rjob_buffer_r;
  status_e [ENGINES-1:0] rjob_status_r;
  logic [ENGINES-1:0][ITER_W-1:0] rjob_iterations_r;
  logic [ENGINES-1:0][GLOBAL_W-1:0] rjob_globals_r;
  logic [ENGINES-1:0][CYCLES_W-1:0] rjob_cycles_r;
  logic busy_r;

  // Gate response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_admit_r  <= 1'b0;
      gate_refuse_r <= 1'b0;
    end else begin
      gate_admit_r  <= i_admit;
      gate_refuse_r <= i_refuse;
    end
  end

  always_ff @(posedge i_clk) gate_record_r <= i_tail;

  // Pulses to the line writer, slot store, engines, commit and recovery
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= 1'b0;
      param_valid_r <= 1'b0;
      dispatch_valid_r <= '0;
      abort_r <= '0;
      commit_valid_r <= 1'b0;
      recovery_valid_r <= 1'b0;
      forced_r <= 1'b0;
      rjob_done_r <= '0;
      busy_r <= 1'b0;
    end else begin
      line_valid_r  <= i_sync_new;
      param_valid_r <= i_line_end_hit && !i_line_end_drop;
      for (int e = 0; e < ENGINES; e++)
      dispatch_valid_r[e] <= i_dispatch_any && i_engine_free == ENG_W'(e);
      abort_r <= i_engine_deadline | i_engine_forced | i_preempt;
      rjob_done_r <= i_rjob_done;
      commit_valid_r <= i_commit_start;
      recovery_valid_r <= i_handover_force || i_handover_commit;
      forced_r <= i_force_end || i_self_forced;
      busy_r <= i_open_nxt || !i_owner_idle_nxt || !i_engines_idle_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    line_record_r <= i_sync_record;
    line_has_buffer_r <= i_alloc;
    line_buffer_r <= i_alloc_buffer;
    param_record_r <= i_line_end_record;
    param_buffer_r <= i_slot[i_line_end_record];
    param_set_r <= i_set[i_line_end_record];
    dispatch_record_r <= i_rjob_dispatch ? '0 : i_ready_record;
    dispatch_buffer_r <= i_dispatch_buffer;
    dispatch_recovery_r <= i_rjob_dispatch;
    rjob_buffer_r <= i_engine_buffer;
    rjob_status_r <= i_done_status;
    rjob_iterations_r <= i_done_iterations;
    rjob_globals_r <= i_engine_globals;
    rjob_cycles_r <= i_done_cycles;
    commit_record_r <= i_head;
    commit_buffer_r <= i_slot[i_head];
    commit_status_r <= i_status[i_head];
    commit_has_data_r <= i_has_data[i_head];
    commit_decoded_r <= i_decoded[i_head];
    commit_tag_r <= i_tag[i_head];
    commit_set_r <= i_set[i_head];
    commit_iterations_r <= i_iterations[i_head];
    commit_globals_r <= i_globals[i_head];
    commit_cycles_r <= i_cycles[i_head];
    if (i_handover_force) begin
      recovery_buffer_r <= i_victim_slot;
      recovery_tag_r <= i_tag[i_victim];
      recovery_status_r <= ST_FORCED;
    end else begin
      recovery_buffer_r <= i_slot[i_head];
      recovery_tag_r <= i_tag[i_head];
      recovery_status_r <= i_commit_crc_fail ? ST_CRC : i_status[i_head];
    end
  end

  assign o_gate_admit = gate_admit_r;
  assign o_gate_refuse = gate_refuse_r;
  assign o_gate_record = gate_record_r;
  assign o_line_valid = line_valid_r;
  assign o_line_record = line_record_r;
  assign o_line_has_buffer = line_has_buffer_r;
  assign o_line_buffer = line_buffer_r;
  assign o_param_valid = param_valid_r;
  assign o_param_record = param_record_r;
  assign o_param_buffer = param_buffer_r;
  assign o_param_set = param_set_r;
  assign o_dispatch_valid = dispatch_valid_r;
  assign o_dispatch_record = dispatch_record_r;
  assign o_dispatch_buffer = dispatch_buffer_r;
  assign o_dispatch_recovery = dispatch_recovery_r;
  assign o_rjob_done = rjob_done_r;
  assign o_rjob_buffer = rjob_buffer_r;
  assign o_rjob_status = rjob_status_r;
  assign o_rjob_iterations = rjob_iterations_r;
  assign o_rjob_globals = rjob_globals_r;
  assign o_rjob_cycles = rjob_cycles_r;
  assign o_abort = abort_r;
  assign o_commit_valid = commit_valid_r;
  assign o_commit_record = commit_record_r;
  assign o_commit_buffer = commit_buffer_r;
  assign o_commit_status = commit_status_r;
  assign o_commit_has_data = commit_has_data_r;
  assign o_commit_decoded = commit_decoded_r;
  assign o_commit_tag = commit_tag_r;
  assign o_commit_set = commit_set_r;
  assign o_commit_iterations = commit_iterations_r;
  assign o_commit_globals = commit_globals_r;
  assign o_commit_cycles = commit_cycles_r;
  assign o_recovery_valid = recovery_valid_r;
  assign o_recovery_buffer = recovery_buffer_r;
  assign o_recovery_tag = recovery_tag_r;
  assign o_recovery_status = recovery_status_r;
  assign o_forced = forced_r;
  assign o_busy = busy_r;

`ifndef SYNTHESIS
  // Gate answered once
  out_gate_one :
  assert property (@(posedge i_clk) !i_rst_n || !(gate_admit_r && gate_refuse_r));

  // One engine started per cycle, and never one that is being aborted
  out_dispatch_one :
  assert property (@(posedge i_clk) !i_rst_n
      || (dispatch_valid_r & (dispatch_valid_r - 1'b1)) == '0);
  out_dispatch_not_aborted :
  assert property (@(posedge i_clk) !i_rst_n || (dispatch_valid_r & abort_r) == '0);

  // Recovery job carries record 0
  out_dispatch_job_record :
  assert property (@(posedge i_clk) !i_rst_n || !dispatch_recovery_r || dispatch_valid_r == '0
      || dispatch_record_r == '0);

  // Commit starts at least two cycles apart
  logic commit_valid_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) commit_valid_prev_r <= 1'b0;
    else commit_valid_prev_r <= commit_valid_r;
  end

  out_commit_spaced :
  assert property (@(posedge i_clk) !i_rst_n || !(commit_valid_r && commit_valid_prev_r));

  // Recovery receives failed sectors only
  out_recovery_failed :
  assert property (@(posedge i_clk) !i_rst_n || !recovery_valid_r || recovery_status_r != ST_OK);

  // A line grant without a buffer is a force-end
  out_self_forced :
  assert property (@(posedge i_clk) !i_rst_n || !line_valid_r || line_has_buffer_r || forced_r);

  // Busy while an engine starts or a commit runs
  out_busy :
  assert property (@(posedge i_clk) !i_rst_n || busy_r
      || (dispatch_valid_r == '0 && !commit_valid_r && !line_valid_r));
`endif

endmodule
