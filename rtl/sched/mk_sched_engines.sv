// Scheduler engine table

module mk_sched_engines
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

    // Dispatch decided this cycle
    input logic             i_dispatch,
    input logic             i_dispatch_recovery,
    input logic [REC_W-1:0] i_dispatch_record,
    input logic [BUF_W-1:0] i_dispatch_buffer,

    // Recovery job aborted for a normal sector
    input logic [ENGINES-1:0] i_preempt,

    // Victim ended this cycle
    input logic               i_force_end,
    input logic [RECORDS-1:0] i_victim_onehot,

    // Deadline flags per buffer
    input logic [BUFFERS-1:0] i_expired,

    // Engine events
    input logic [ENGINES-1:0]            i_done,
    input logic [ENGINES-1:0][REC_W-1:0] i_done_record,
    input logic [ENGINES-1:0]            i_done_gen,
    input logic [ENGINES-1:0]            i_abort_done,
    input logic [ENGINES-1:0]            i_global_start,

    // Lowest idle engine
    output logic             o_free_valid,
    output logic [ENG_W-1:0] o_free,

    // Outcomes of this cycle
    output logic [ENGINES-1:0] o_busy,
    output logic [ENGINES-1:0] o_rjob_busy,
    output logic [ENGINES-1:0] o_aborting,
    output logic [ENGINES-1:0] o_done_hit,
    output logic [ENGINES-1:0] o_rjob_done,
    output logic [ENGINES-1:0] o_deadline,
    output logic [ENGINES-1:0] o_forced,

    // Registered table
    output engine_state_e [ENGINES-1:0]               o_state,
    output logic          [ENGINES-1:0][   REC_W-1:0] o_record,
    output logic          [ENGINES-1:0][   BUF_W-1:0] o_buffer,
    output logic          [ENGINES-1:0]               o_gen,
    output logic          [ENGINES-1:0]               o_recovery,
    output logic          [ENGINES-1:0][GLOBAL_W-1:0] o_globals,
    output logic                                      o_idle_nxt
);

  engine_state_e [ENGINES-1:0] state_r, state_nxt;
  logic [ENGINES-1:0][REC_W-1:0] record_r, record_nxt;
  logic [ENGINES-1:0][BUF_W-1:0] buffer_r, buffer_nxt;
  logic [ENGINES-1:0] gen_r, gen_nxt;
  logic [ENGINES-1:0] recovery_r, recovery_nxt;
  logic [ENGINES-1:0][GLOBAL_W-1:0] globals_r, globals_nxt;

  // Find the lowest idle engine
  always_comb begin
    o_free_valid = 1'b0;
    o_free = '0;
    for (int e = ENGINES - 1; e >= 0; e--) begin
      if (state_r[e] == ENG_IDLE) begin
        o_free_valid = 1'b1;
        o_free = ENG_W'(e);
      end
    end
  end

  // Match completions, deadlines and force-ends to engines.
  // A recovery job has no record, so its completion matches on the generation bit alone.
  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      logic forced_here;
      o_busy[e] = state_r[e] == ENG_BUSY && !recovery_r[e];
      o_rjob_busy[e] = state_r[e] == ENG_BUSY && recovery_r[e];
      o_aborting[e] = state_r[e] == ENG_ABORT;
      forced_here = i_force_end && i_victim_onehot[record_r[e]];
      o_done_hit[e] = i_done[e] && o_busy[e] && i_done_record[e] == record_r[e]
          && i_done_gen[e] == gen_r[e] && !forced_here;
      o_rjob_done[e] = i_done[e] && o_rjob_busy[e] && i_done_gen[e] == gen_r[e] && !i_preempt[e];
      o_deadline[e] = o_busy[e] && i_expired[buffer_r[e]] && !o_done_hit[e] && !forced_here;
      o_forced[e] = o_busy[e] && forced_here;
    end
  end

  // Table next state
  always_comb begin
    state_nxt = state_r;
    record_nxt = record_r;
    buffer_nxt = buffer_r;
    gen_nxt = gen_r;
    recovery_nxt = recovery_r;
    globals_nxt = globals_r;

    for (int e = 0; e < ENGINES; e++) begin
      // Count global iterations of the running sector or job
      if (state_r[e] == ENG_BUSY && i_global_start[e] && globals_r[e] != '1)
        globals_nxt[e] = globals_r[e] + 1'b1;

      // Take a dispatch
      if (i_dispatch && o_free == ENG_W'(e)) begin
        state_nxt[e] = ENG_BUSY;
        record_nxt[e] = i_dispatch_record;
        buffer_nxt[e] = i_dispatch_buffer;
        gen_nxt[e] = !gen_r[e];
        recovery_nxt[e] = i_dispatch_recovery;
        globals_nxt[e] = '0;
      end

      // Finish, abort or drain
      if (o_done_hit[e] || o_rjob_done[e]) state_nxt[e] = ENG_IDLE;
      if (o_deadline[e] || o_forced[e] || i_preempt[e]) state_nxt[e] = ENG_ABORT;
      if (state_r[e] == ENG_ABORT && i_abort_done[e]) state_nxt[e] = ENG_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {ENGINES{ENG_IDLE}};
      gen_r   <= '0;
    end else begin
      state_r <= state_nxt;
      gen_r   <= gen_nxt;
    end
  end

  // Record, buffer and count, meaningful only while busy
  always_ff @(posedge i_clk) begin
    record_r   <= record_nxt;
    buffer_r   <= buffer_nxt;
    recovery_r <= recovery_nxt;
    globals_r  <= globals_nxt;
  end

  assign o_idle_nxt = state_nxt == {ENGINES{ENG_IDLE}};
  assign o_state    = state_r;
  assign o_record   = record_r;
  assign o_buffer   = buffer_r;
  assign o_gen      = gen_r;
  assign o_recovery = recovery_r;
  assign o_globals  = globals_r;

`ifndef SYNTHESIS
`ifndef FORMAL
  // Engines answer only in the states that expect it
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine_checks
    engine_done_while_busy :
    assert property (@(posedge i_clk) !i_rst_n || !i_done[e] || state_r[e] != ENG_IDLE);
    engine_abort_done_after_abort :
    assert property (@(posedge i_clk) !i_rst_n || !i_abort_done[e] || state_r[e] == ENG_ABORT);
  end
`endif
`endif

endmodule
