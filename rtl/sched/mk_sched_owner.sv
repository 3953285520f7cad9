// Scheduler buffer owner map

module mk_sched_owner
  import mk_sched_pkg::*;
#(
    parameter  int ENGINES = 2,
    parameter  int RECORDS = 16,
    parameter  int BUFFERS = 10,
    localparam int REC_W   = $clog2(RECORDS),
    localparam int BUF_W   = $clog2(BUFFERS),
    localparam int ENG_W   = (ENGINES > 1) ? $clog2(ENGINES) : 1,
    localparam int HELD_W  = $clog2(BUFFERS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Line pass ended for a record with a buffer
    input logic             i_line_end,
    input logic [BUF_W-1:0] i_line_end_buffer,
    input logic             i_line_end_drop,

    // Parameter area written
    input logic             i_param,
    input logic [BUF_W-1:0] i_param_buffer,

    // Dispatch and engine returns
    input logic                          i_dispatch,
    input logic                          i_dispatch_recovery,
    input logic [  BUF_W-1:0]            i_dispatch_buffer,
    input logic [  ENG_W-1:0]            i_dispatch_engine,
    input logic [ENGINES-1:0]            i_engine_return,
    input logic [ENGINES-1:0][BUF_W-1:0] i_engine_buffer,
    input logic [ENGINES-1:0]            i_rjob_return,
    input logic [ENGINES-1:0]            i_rjob_finish,

    // Recovery job requested on a held buffer
    input logic i_rjob_request,
    input logic [BUF_W-1:0] i_rjob_buffer,

    // Commit start and end of a record with a buffer
    input logic             i_commit_start,
    input logic [BUF_W-1:0] i_commit_start_buffer,
    input logic             i_commit_finish,
    input logic [BUF_W-1:0] i_commit_finish_buffer,
    input logic             i_commit_to_recovery,

    // Recovery release and handover of a victim
    input logic             i_release,
    input logic [BUF_W-1:0] i_release_buffer,
    input logic             i_victim_to_recovery,
    input logic [BUF_W-1:0] i_victim_buffer,

    // New sector at its sync mark
    input logic             i_alloc,
    input logic [BUF_W-1:0] i_alloc_buffer,
    input logic [REC_W-1:0] i_alloc_record,

    // Buffers that return to the free list in this cycle
    input logic [BUFFERS-1:0] i_freeing,

    // Counts and the lowest free buffer, freed ones included
    output logic [HELD_W-1:0] o_normal_held,
    output logic [HELD_W-1:0] o_recovery_held,
    output logic o_free_valid,
    output logic [BUF_W-1:0] o_free_buffer,

    // Lowest buffer with a recovery job waiting for an engine
    output logic o_rjob_valid,
    output logic [BUF_W-1:0] o_rjob_buffer,

    // Registered map
    output owner_e [BUFFERS-1:0]            o_owner,
    output logic   [BUFFERS-1:0][REC_W-1:0] o_owner_record,
    output logic   [BUFFERS-1:0][ENG_W-1:0] o_owner_engine,
    output logic                            o_idle_nxt
);

  owner_e [BUFFERS-1:0] owner_r, owner_nxt;
  logic [BUFFERS-1:0][REC_W-1:0] record_r, record_nxt;
  logic [BUFFERS-1:0][ENG_W-1:0] engine_r, engine_nxt;
  logic [BUFFERS-1:0] free_vec;
  logic [BUFFERS-1:0] pending_r, pending_nxt;
  logic [BUFFERS-1:0] rjob_vec;
  logic release_hit;

  function automatic logic holds_record(input owner_e owner);
    return owner inside {OWN_LINE, OWN_PARAM, OWN_HELD, OWN_ENGINE, OWN_COMMIT};
  endfunction

  // Count owners and pick the lowest free buffer and the lowest waiting job
  always_comb begin
    o_normal_held = '0;
    o_recovery_held = '0;
    o_free_valid = 1'b0;
    o_free_buffer = '0;
    o_rjob_valid = 1'b0;
    o_rjob_buffer = '0;
    for (int b = 0; b < BUFFERS; b++) begin
      free_vec[b] = owner_r[b] == OWN_FREE || i_freeing[b];
      rjob_vec[b] = owner_r[b] == OWN_RECOVERY && pending_r[b];
      if (holds_record(owner_r[b])) o_normal_held = o_normal_held + 1'b1;
      if (owner_r[b] inside {OWN_RECOVERY, OWN_RJOB}) o_recovery_held = o_recovery_held + 1'b1;
    end
    for (int b = BUFFERS - 1; b >= 0; b--) begin
      if (free_vec[b]) begin
        o_free_valid  = 1'b1;
        o_free_buffer = BUF_W'(b);
      end
      if (rjob_vec[b]) begin
        o_rjob_valid  = 1'b1;
        o_rjob_buffer = BUF_W'(b);
      end
    end
  end

  // Ignore a release of a buffer whose job starts in this cycle, as if the job already ran
  assign release_hit = i_release && 32'(i_release_buffer) < BUFFERS
      && owner_r[i_release_buffer] == OWN_RECOVERY
      && !(i_dispatch && i_dispatch_recovery && i_dispatch_buffer == i_release_buffer);

  // Map next state, later steps win
  always_comb begin
    owner_nxt  = owner_r;
    record_nxt = record_r;
    engine_nxt = engine_r;

    for (int b = 0; b < BUFFERS; b++) begin
      // Line pass end
      if (i_line_end && i_line_end_buffer == BUF_W'(b))
        owner_nxt[b] = i_line_end_drop ? OWN_FREE : OWN_PARAM;

      // Parameter area written
      if (i_param && i_param_buffer == BUF_W'(b)) owner_nxt[b] = OWN_HELD;

      // Dispatch
      if (i_dispatch && i_dispatch_buffer == BUF_W'(b)) begin
        owner_nxt[b]  = i_dispatch_recovery ? OWN_RJOB : OWN_ENGINE;
        engine_nxt[b] = i_dispatch_engine;
      end

      // Engine finished, ended at the deadline or left a recovery job
      for (int e = 0; e < ENGINES; e++) begin
        if (i_engine_return[e] && i_engine_buffer[e] == BUF_W'(b)) owner_nxt[b] = OWN_HELD;
        if (i_rjob_return[e] && i_engine_buffer[e] == BUF_W'(b)) owner_nxt[b] = OWN_RECOVERY;
      end

      // Commit start and end
      if (i_commit_start && i_commit_start_buffer == BUF_W'(b)) owner_nxt[b] = OWN_COMMIT;
      if (i_commit_finish && i_commit_finish_buffer == BUF_W'(b))
        owner_nxt[b] = i_commit_to_recovery ? OWN_RECOVERY : OWN_FREE;

      // Recovery release
      if (release_hit && i_release_buffer == BUF_W'(b)) owner_nxt[b] = OWN_FREE;

      // Victim buffer to recovery
      if (i_victim_to_recovery && i_victim_buffer == BUF_W'(b)) owner_nxt[b] = OWN_RECOVERY;

      // New sector takes its buffer
      if (i_alloc && i_alloc_buffer == BUF_W'(b)) begin
        owner_nxt[b]  = OWN_LINE;
        record_nxt[b] = i_alloc_record;
      end
    end
  end

  // Keep a job request until the job finishes or the buffer is released.
  // A job aborted for a normal sector keeps its request, so it runs again later.
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      pending_nxt[b] = pending_r[b];
      if (i_rjob_request && i_rjob_buffer == BUF_W'(b) && owner_r[b] == OWN_RECOVERY)
        pending_nxt[b] = 1'b1;
      for (int e = 0; e < ENGINES; e++) begin
        if (i_rjob_finish[e] && i_engine_buffer[e] == BUF_W'(b)) pending_nxt[b] = 1'b0;
      end
      if (release_hit && i_release_buffer == BUF_W'(b)) pending_nxt[b] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_r   <= {BUFFERS{OWN_FREE}};
      pending_r <= '0;
    end else begin
      owner_r   <= owner_nxt;
      pending_r <= pending_nxt;
    end
  end

  // Record and engine, meaningful only for the owners that name them
  always_ff @(posedge i_clk) begin
    record_r <= record_nxt;
    engine_r <= engine_nxt;
  end

  assign o_idle_nxt = owner_nxt == {BUFFERS{OWN_FREE}};
  assign o_owner = owner_r;
  assign o_owner_record = record_r;
  assign o_owner_engine = engine_r;

`ifndef SYNTHESIS
  logic freeing_ok;

  always_comb begin
    freeing_ok = 1'b1;
    for (int b = 0; b < BUFFERS; b++) begin
      if (i_freeing[b]) freeing_ok = freeing_ok && holds_record(owner_r[b]);
    end
  end

  // Only a buffer that a record holds can be freed in the cycle
  owner_freeing_held :
  assert property (@(posedge i_clk) !i_rst_n || freeing_ok);

  // Recovery buffers carry job requests, and a running job has one
  logic pending_ok;

  always_comb begin
    pending_ok = 1'b1;
    for (int b = 0; b < BUFFERS; b++) begin
      if (pending_r[b]) pending_ok = pending_ok && owner_r[b] inside {OWN_RECOVERY, OWN_RJOB};
      if (owner_r[b] == OWN_RJOB) pending_ok = pending_ok && pending_r[b];
    end
  end

  owner_pending_recovery :
  assert property (@(posedge i_clk) !i_rst_n || pending_ok);
`endif

endmodule
