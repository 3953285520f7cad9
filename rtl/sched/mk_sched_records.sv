// Scheduler record ring

module mk_sched_records
  import mk_pkg::*;
  import mk_sched_pkg::*;
#(
    parameter  int ENGINES = 2,
    parameter  int RECORDS = 16,
    parameter  int BUFFERS = 10,
    localparam int REC_W   = $clog2(RECORDS),
    localparam int BUF_W   = $clog2(BUFFERS),
    localparam int ENG_W   = (ENGINES > 1) ? $clog2(ENGINES) : 1,
    localparam int FILL_W  = $clog2(RECORDS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Gate admitted at the tail
    input logic             i_admit,
    input logic [SET_W-1:0] i_gate_set,
    input logic [TAG_W-1:0] i_gate_tag,

    // Sync mark of a waiting record
    input logic             i_sync_new,
    input logic [REC_W-1:0] i_sync_record,
    input logic             i_self_forced,
    input logic [BUF_W-1:0] i_alloc_buffer,

    // Framing and line events that hit their record
    input logic             i_nosync,
    input logic [REC_W-1:0] i_nosync_record,
    input logic             i_trunc,
    input logic [REC_W-1:0] i_trunc_record,
    input logic             i_line_end,
    input logic [REC_W-1:0] i_line_end_record,
    input logic             i_line_end_drop,
    input logic             i_param,
    input logic [REC_W-1:0] i_param_record,

    // Dispatch and engine outcomes
    input logic                                i_dispatch,
    input logic    [RECORDS-1:0]               i_dispatch_onehot,
    input logic    [  ENG_W-1:0]               i_dispatch_engine,
    input logic    [ENGINES-1:0]               i_done_hit,
    input logic    [ENGINES-1:0]               i_engine_deadline,
    input status_e [ENGINES-1:0]               i_done_status,
    input logic    [ENGINES-1:0][  ITER_W-1:0] i_done_iterations,
    input logic    [ENGINES-1:0][CYCLES_W-1:0] i_done_cycles,
    input logic    [ENGINES-1:0][GLOBAL_W-1:0] i_engine_globals,
    input logic    [BUFFERS-1:0]               i_expired,

    // Force-end and commit
    input logic               i_force_end,
    input logic [RECORDS-1:0] i_victim_onehot,
    input logic               i_commit_start,
    input logic               i_commit_finish,

    // Registered records
    output rec_state_e [RECORDS-1:0]               o_state,
    output logic       [RECORDS-1:0][   TAG_W-1:0] o_tag,
    output logic       [RECORDS-1:0][   SET_W-1:0] o_set,
    output logic       [RECORDS-1:0]               o_has_slot,
    output logic       [RECORDS-1:0][   BUF_W-1:0] o_slot,
    output status_e    [RECORDS-1:0]               o_status,
    output logic       [RECORDS-1:0]               o_has_data,
    output logic       [RECORDS-1:0]               o_decoded,
    output logic       [RECORDS-1:0]               o_trunc,
    output logic       [RECORDS-1:0][   ENG_W-1:0] o_engine,
    output logic       [RECORDS-1:0][  ITER_W-1:0] o_iterations,
    output logic       [RECORDS-1:0][GLOBAL_W-1:0] o_globals,
    output logic       [RECORDS-1:0][CYCLES_W-1:0] o_cycles,

    // Ring pointers
    output logic [ REC_W-1:0] o_head,
    output logic [ REC_W-1:0] o_tail,
    output logic [FILL_W-1:0] o_count,
    output logic              o_commit_busy,
    output logic              o_open_nxt
);

  rec_state_e [RECORDS-1:0] state_r, state_nxt;
  logic [RECORDS-1:0][TAG_W-1:0] tag_r, tag_nxt;
  logic [RECORDS-1:0][SET_W-1:0] set_r, set_nxt;
  logic [RECORDS-1:0] has_slot_r, has_slot_nxt;
  logic [RECORDS-1:0][BUF_W-1:0] slot_r, slot_nxt;
  status_e [RECORDS-1:0] status_r, status_nxt;
  logic [RECORDS-1:0] has_data_r, has_data_nxt;
  logic [RECORDS-1:0] decoded_r, decoded_nxt;
  logic [RECORDS-1:0] trunc_r, trunc_nxt;
  logic [RECORDS-1:0][ENG_W-1:0] engine_r, engine_nxt;
  logic [RECORDS-1:0][ITER_W-1:0] iterations_r, iterations_nxt;
  logic [RECORDS-1:0][GLOBAL_W-1:0] globals_r, globals_nxt;
  logic [RECORDS-1:0][CYCLES_W-1:0] cycles_r, cycles_nxt;
  logic [REC_W-1:0] head_r, head_nxt;
  logic [REC_W-1:0] tail_r, tail_nxt;
  logic [FILL_W-1:0] count_r, count_nxt;
  logic commit_busy_r, commit_busy_nxt;

  function automatic logic [REC_W-1:0] ring_next(input logic [REC_W-1:0] index);
    if (index == REC_W'(RECORDS - 1)) return '0;
    return index + 1'b1;
  endfunction

  // Record next state
  always_comb begin
    state_nxt = state_r;
    tag_nxt = tag_r;
    set_nxt = set_r;
    has_slot_nxt = has_slot_r;
    slot_nxt = slot_r;
    status_nxt = status_r;
    has_data_nxt = has_data_r;
    decoded_nxt = decoded_r;
    trunc_nxt = trunc_r;
    engine_nxt = engine_r;
    iterations_nxt = iterations_r;
    globals_nxt = globals_r;
    cycles_nxt = cycles_r;

    for (int i = 0; i < RECORDS; i++) begin
      // Open a record at the tail
      if (i_admit && tail_r == REC_W'(i)) begin
        state_nxt[i] = REC_WAIT;
        tag_nxt[i] = i_gate_tag;
        set_nxt[i] = i_gate_set;
        has_slot_nxt[i] = 1'b0;
        status_nxt[i] = ST_OK;
        has_data_nxt[i] = 1'b0;
        decoded_nxt[i] = 1'b0;
        trunc_nxt[i] = 1'b0;
        iterations_nxt[i] = '0;
        globals_nxt[i] = '0;
        cycles_nxt[i] = '0;
      end

      // Start the line pass, with or without a buffer
      if (i_sync_new && i_sync_record == REC_W'(i)) begin
        state_nxt[i] = REC_LINE;
        if (i_self_forced) begin
          status_nxt[i]   = ST_FORCED;
          has_data_nxt[i] = 1'b0;
        end else begin
          has_slot_nxt[i] = 1'b1;
          slot_nxt[i] = i_alloc_buffer;
        end
      end

      // Close a gate without sync
      if (i_nosync && i_nosync_record == REC_W'(i)) begin
        state_nxt[i] = REC_DECIDED;
        status_nxt[i] = ST_NOSYNC;
        has_data_nxt[i] = 1'b0;
      end

      // Note a truncated gate
      if (i_trunc && i_trunc_record == REC_W'(i)) trunc_nxt[i] = 1'b1;

      // End the line pass
      if (i_line_end && i_line_end_record == REC_W'(i)) begin
        if (i_line_end_drop) begin
          state_nxt[i] = REC_DECIDED;
          if (has_slot_r[i]) status_nxt[i] = ST_TRUNC;
          has_slot_nxt[i] = 1'b0;
          has_data_nxt[i] = 1'b0;
        end else begin
          state_nxt[i] = REC_PARAM;
        end
      end

      // Mark the parameter area written
      if (i_param && i_param_record == REC_W'(i)) state_nxt[i] = REC_READY;

      // Dispatch
      if (i_dispatch && i_dispatch_onehot[i]) begin
        state_nxt[i]  = REC_DECODE;
        engine_nxt[i] = i_dispatch_engine;
      end

      // Take a completion or end at the deadline
      if (state_r[i] == REC_DECODE) begin
        if (i_done_hit[engine_r[i]]) begin
          state_nxt[i] = REC_DECIDED;
          status_nxt[i] = i_done_status[engine_r[i]];
          has_data_nxt[i] = 1'b1;
          decoded_nxt[i] = 1'b1;
          iterations_nxt[i] = i_done_iterations[engine_r[i]];
          globals_nxt[i] = i_engine_globals[engine_r[i]];
          cycles_nxt[i] = i_done_cycles[engine_r[i]];
        end else if (i_engine_deadline[engine_r[i]]) begin
          state_nxt[i] = REC_DECIDED;
          status_nxt[i] = ST_DEADLINE;
          has_data_nxt[i] = 1'b1;
          globals_nxt[i] = i_engine_globals[engine_r[i]];
        end
      end

      // Decide a waiting record at its deadline
      if (state_r[i] == REC_READY && i_expired[slot_r[i]]) begin
        state_nxt[i] = REC_DECIDED;
        status_nxt[i] = ST_DEADLINE;
        has_data_nxt[i] = 1'b1;
      end

      // Force-end the victim, which wins over every other event
      if (i_force_end && i_victim_onehot[i]) begin
        state_nxt[i] = REC_DECIDED;
        status_nxt[i] = ST_FORCED;
        has_data_nxt[i] = 1'b0;
        decoded_nxt[i] = 1'b0;
        has_slot_nxt[i] = 1'b0;
      end

      // Commit start and retire at the head
      if (i_commit_start && head_r == REC_W'(i)) state_nxt[i] = REC_COMMIT;
      if (i_commit_finish && head_r == REC_W'(i)) begin
        state_nxt[i] = REC_EMPTY;
        has_slot_nxt[i] = 1'b0;
      end
    end
  end

  // Ring pointers
  always_comb begin
    tail_nxt = i_admit ? ring_next(tail_r) : tail_r;
    head_nxt = i_commit_finish ? ring_next(head_r) : head_r;
    count_nxt = count_r + FILL_W'(i_admit) - FILL_W'(i_commit_finish);
    commit_busy_nxt = i_commit_start || (commit_busy_r && !i_commit_finish);
  end

  // Record states and ring pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {RECORDS{REC_EMPTY}};
      has_slot_r <= '0;
      trunc_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      commit_busy_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      has_slot_r <= has_slot_nxt;
      trunc_r <= trunc_nxt;
      head_r <= head_nxt;
      tail_r <= tail_nxt;
      count_r <= count_nxt;
      commit_busy_r <= commit_busy_nxt;
    end
  end

  // Record fields, meaningful only in the states that set them
  always_ff @(posedge i_clk) begin
    tag_r <= tag_nxt;
    set_r <= set_nxt;
    slot_r <= slot_nxt;
    status_r <= status_nxt;
    has_data_r <= has_data_nxt;
    decoded_r <= decoded_nxt;
    engine_r <= engine_nxt;
    iterations_r <= iterations_nxt;
    globals_r <= globals_nxt;
    cycles_r <= cycles_nxt;
  end

  assign o_state = state_r;
  assign o_tag = tag_r;
  assign o_set = set_r;
  assign o_has_slot = has_slot_r;
  assign o_slot = slot_r;
  assign o_status = status_r;
  assign o_has_data = has_data_r;
  assign o_decoded = decoded_r;
  assign o_trunc = trunc_r;
  assign o_engine = engine_r;
  assign o_iterations = iterations_r;
  assign o_globals = globals_r;
  assign o_cycles = cycles_r;
  assign o_head = head_r;
  assign o_tail = tail_r;
  assign o_count = count_r;
  assign o_commit_busy = commit_busy_r;
  assign o_open_nxt = count_nxt != '0;

`ifndef SYNTHESIS
  // Only an open record retires
  records_finish_open :
  assert property (@(posedge i_clk) !i_rst_n || !i_commit_finish || count_r != '0);
`endif

endmodule
