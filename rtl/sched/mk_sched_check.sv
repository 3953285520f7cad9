// Scheduler ring, serial and ownership invariants

module mk_sched_check
  import mk_pkg::*;
  import mk_sched_pkg::*;
#(
    parameter  int SLOTS          = 8,
    parameter  int RECOVERY_SLOTS = 2,
    parameter  int ENGINES        = 2,
    localparam int RECORDS        = 2 * SLOTS,
    localparam int BUFFERS        = SLOTS + RECOVERY_SLOTS,
    localparam int REC_W          = $clog2(RECORDS),
    localparam int BUF_W          = $clog2(BUFFERS),
    localparam int ENG_W          = (ENGINES > 1) ? $clog2(ENGINES) : 1,
    localparam int FILL_W         = $clog2(RECORDS + 1),
    localparam int HELD_W         = $clog2(BUFFERS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Admissions and commits
    input logic i_admit,
    input logic i_commit_start,
    input logic i_commit_valid,

    // Record ring
    input rec_state_e [RECORDS-1:0] i_state,
    input logic [RECORDS-1:0] i_has_slot,
    input logic [RECORDS-1:0][BUF_W-1:0] i_slot,
    input status_e [RECORDS-1:0] i_status,
    input logic [RECORDS-1:0] i_has_data,
    input logic [RECORDS-1:0][ENG_W-1:0] i_engine,
    input logic [REC_W-1:0] i_head,
    input logic [REC_W-1:0] i_tail,
    input logic [FILL_W-1:0] i_count,
    input logic i_commit_busy,

    // Owner map
    input logic [HELD_W-1:0] i_normal_held,
    input logic [HELD_W-1:0] i_recovery_held,
    input owner_e [BUFFERS-1:0] i_owner,
    input logic [BUFFERS-1:0][REC_W-1:0] i_owner_record,
    input logic [BUFFERS-1:0][ENG_W-1:0] i_owner_engine,

    // Engine table
    input engine_state_e [ENGINES-1:0] i_engine_state,
    input logic [ENGINES-1:0] i_engine_recovery,
    input logic [ENGINES-1:0][REC_W-1:0] i_engine_record,
    input logic [ENGINES-1:0][BUF_W-1:0] i_engine_buffer
);

  function automatic logic holds_record(input owner_e kind);
    return kind inside {OWN_LINE, OWN_PARAM, OWN_HELD, OWN_ENGINE, OWN_COMMIT};
  endfunction

  function automatic logic [REC_W-1:0] ring_next(input logic [REC_W-1:0] index);
    if (index == REC_W'(RECORDS - 1)) return '0;
    return index + 1'b1;
  endfunction

  // Ghost admission serials, used only by the assertions below
  logic [SERIAL_W-1:0] admits_r;
  logic [SERIAL_W-1:0] commits_r;
  logic [RECORDS-1:0][SERIAL_W-1:0] serial_r;
  logic [SERIAL_W-1:0] commit_serial_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admits_r  <= '0;
      commits_r <= '0;
    end else begin
      if (i_admit) admits_r <= admits_r + 1'b1;
      if (i_commit_start) commits_r <= commits_r + 1'b1;
    end
    if (i_admit) serial_r[i_tail] <= admits_r;
    commit_serial_r <= serial_r[i_head];
  end

  // Ring and serial invariants
  logic ring_ok;
  logic order_ok;
  logic [SERIAL_W-1:0] first_serial;

  always_comb begin
    logic [REC_W-1:0] index;
    ring_ok = i_count <= FILL_W'(RECORDS) && 32'(i_head) < RECORDS && 32'(i_tail) < RECORDS;
    ring_ok = ring_ok && i_commit_busy == (i_count != '0 && i_state[i_head] == REC_COMMIT);
    first_serial = commits_r - SERIAL_W'(i_commit_busy);
    order_ok = admits_r == first_serial + SERIAL_W'(i_count);
    index = i_head;
    for (int k = 0; k < RECORDS; k++) begin
      if (k < 32'(i_count)) begin
        ring_ok  = ring_ok && i_state[index] != REC_EMPTY && (k == 0 || i_state[index] != REC_COMMIT);
        order_ok = order_ok && serial_r[index] == first_serial + SERIAL_W'(k);
      end else begin
        ring_ok = ring_ok && i_state[index] == REC_EMPTY;
      end
      if (k == 32'(i_count) % RECORDS) ring_ok = ring_ok && index == i_tail;
      index = ring_next(index);
    end
  end

  // Owner map and engine invariants
  logic slots_ok;
  logic engines_ok;
  logic [BUFFERS-1:0][HELD_W-1:0] claims;

  always_comb begin
    slots_ok = i_normal_held <= HELD_W'(SLOTS) && i_recovery_held <= HELD_W'(RECOVERY_SLOTS);
    engines_ok = 1'b1;
    claims = '0;

    // Each record's buffer names it back
    for (int i = 0; i < RECORDS; i++) begin
      case (i_state[i])
        REC_EMPTY, REC_WAIT: slots_ok = slots_ok && !i_has_slot[i];
        REC_LINE: slots_ok = slots_ok && (i_has_slot[i] || i_status[i] == ST_FORCED);
        REC_PARAM, REC_READY, REC_DECODE: slots_ok = slots_ok && i_has_slot[i];
        default: slots_ok = slots_ok && i_has_slot[i] == i_has_data[i];
      endcase
      if (i_has_slot[i]) begin
        slots_ok = slots_ok && 32'(i_slot[i]) < BUFFERS && holds_record(i_owner[i_slot[i]]) &&
            i_owner_record[i_slot[i]] == REC_W'(i);
        for (int b = 0; b < BUFFERS; b++) begin
          if (i_slot[i] == BUF_W'(b)) claims[b] = claims[b] + 1'b1;
        end
      end
      if (i_state[i] == REC_DECODE) begin
        engines_ok = engines_ok && 32'(i_engine[i]) < ENGINES
            && i_engine_state[i_engine[i]] == ENG_BUSY && !i_engine_recovery[i_engine[i]]
            && i_engine_record[i_engine[i]] == REC_W'(i);
      end
    end

    // Each buffer has one owner, and a record owner matches its state
    for (int b = 0; b < BUFFERS; b++) begin
      logic [REC_W-1:0] r;
      r = i_owner_record[b];
      slots_ok = slots_ok && claims[b] == HELD_W'(holds_record(i_owner[b])) && i_owner[b] inside {
          OWN_FREE, OWN_RECOVERY, OWN_RJOB, OWN_LINE, OWN_PARAM, OWN_HELD, OWN_ENGINE, OWN_COMMIT};
      if (i_owner[b] == OWN_RJOB) begin
        slots_ok = slots_ok && 32'(i_owner_engine[b]) < ENGINES
            && i_engine_state[i_owner_engine[b]] == ENG_BUSY && i_engine_recovery[i_owner_engine[b]]
            && i_engine_buffer[i_owner_engine[b]] == BUF_W'(b);
      end
      if (holds_record(i_owner[b])) begin
        slots_ok = slots_ok && 32'(r) < RECORDS && i_has_slot[r] && i_slot[r] == BUF_W'(b);
        case (i_owner[b])
          OWN_LINE: slots_ok = slots_ok && i_state[r] == REC_LINE;
          OWN_PARAM: slots_ok = slots_ok && i_state[r] == REC_PARAM;
          OWN_HELD: slots_ok = slots_ok && i_state[r] inside {REC_READY, REC_DECIDED};
          OWN_ENGINE:
          slots_ok = slots_ok && i_state[r] == REC_DECODE && i_engine[r] == i_owner_engine[b];
          default: slots_ok = slots_ok && i_state[r] == REC_COMMIT;
        endcase
      end
    end

    // A busy engine decodes exactly the record or recovery buffer that names it
    for (int e = 0; e < ENGINES; e++) begin
      if (i_engine_state[e] == ENG_BUSY && i_engine_recovery[e]) begin
        engines_ok = engines_ok && 32'(i_engine_buffer[e]) < BUFFERS
            && i_owner[i_engine_buffer[e]] == OWN_RJOB && i_owner_engine[i_engine_buffer[e]] == ENG_W'(e);
      end
      if (i_engine_state[e] == ENG_BUSY && !i_engine_recovery[e]) begin
        engines_ok = engines_ok && 32'(i_engine_record[e]) < RECORDS
            && i_state[i_engine_record[e]] == REC_DECODE && i_engine[i_engine_record[e]] == ENG_W'(e)
            && i_slot[i_engine_record[e]] == i_engine_buffer[e];
      end
      engines_ok = engines_ok && i_engine_state[e] != 2'd3;
    end
  end

  // Ordering: every commit is the next admission, once
  order_commit_next :
  assert property (@(posedge i_clk) !i_rst_n || !i_commit_valid
      || commit_serial_r + 1'b1 == commits_r);
  order_ring :
  assert property (@(posedge i_clk) !i_rst_n || ring_ok);
  order_serials :
  assert property (@(posedge i_clk) !i_rst_n || order_ok);

  // Ownership: one owner per buffer, and engines match their records
  slot_owners :
  assert property (@(posedge i_clk) !i_rst_n || slots_ok);
  slot_engines :
  assert property (@(posedge i_clk) !i_rst_n || engines_ok);

endmodule
