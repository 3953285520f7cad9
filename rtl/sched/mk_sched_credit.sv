// Credit pool and sector deadlines

module mk_sched_credit
  import mk_sched_pkg::*;
#(
    parameter  int SLOTS          = 8,
    parameter  int RECOVERY_SLOTS = 2,
    parameter  int ENGINES        = 2,
    localparam int BUFFERS        = SLOTS + RECOVERY_SLOTS,
    localparam int BUF_W          = $clog2(BUFFERS),
    localparam int BUSY_W         = $clog2(ENGINES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Zone and register fields of the sector at its sync mark
    input logic [     BUDGET_W-1:0] i_budget,
    input logic [     CREDIT_W-2:0] i_credit_cap,
    input logic [SECTOR_TIME_W-1:0] i_sector_time,
    input logic [SECTOR_TIME_W-1:0] i_commit_time,
    input logic [       COST_W-1:0] i_global_cost,
    input logic [     GLOBAL_W-1:0] i_global_limit,

    // Buffer taken or retaken at a sync mark
    input logic             i_arm,
    input logic [BUF_W-1:0] i_arm_buffer,
    input logic             i_credit_add,

    // Engines
    input logic [ENGINES-1:0] i_engine_busy,
    input logic [ENGINES-1:0] i_engine_rjob,
    input logic [ENGINES-1:0][   BUF_W-1:0] i_engine_buffer,
    input logic [ENGINES-1:0][GLOBAL_W-1:0] i_engine_globals,

    output logic        [ BUFFERS-1:0] o_expired,
    output logic        [ ENGINES-1:0] o_global_ok,
    output logic signed [CREDIT_W-1:0] o_pool
);

  localparam int DEFAULT_BUDGETS = (SLOTS > ENGINES + 2) ? SLOTS - ENGINES - 2 : 0;
  localparam int SCALED_W = SECTOR_TIME_W + 4;
  localparam int SUM_W = CREDIT_W + 2;

  logic [TIME_W-1:0] now_r;
  logic [SCALED_W-1:0] scaled_r;
  logic [SECTOR_TIME_W-1:0] commit_time_r;
  logic [TIME_W-1:0] offset_r;
  logic [CREDIT_W-2:0] cap_r;
  logic [CREDIT_W+3:0] default_cap;
  logic signed [CREDIT_W-1:0] pool_r;
  logic signed [CREDIT_W-1:0] pool_nxt;
  logic signed [SUM_W-1:0] pool_sum;
  logic [BUSY_W-1:0] busy_count;

  logic [BUFFERS-1:0][TIME_W-1:0] deadline_r;
  logic [BUFFERS-1:0][COST_W-1:0] cost_r;
  logic [BUFFERS-1:0][GLOBAL_W-1:0] limit_r;
  logic [BUFFERS-1:0][TIME_W-1:0] elapsed;
  logic [BUFFERS-1:0] expired_r;
  logic [BUFFERS-1:0] expired_nxt;
  logic [ENGINES-1:0] global_ok_r;
  logic [ENGINES-1:0] global_ok_nxt;

  // Free-running cycle count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) now_r <= '0;
    else now_r <= now_r + 1'b1;
  end

  // Deadline offset, two stages behind the zone fields
  always_ff @(posedge i_clk) begin
    scaled_r <= SCALED_W'(SLOTS - 1) * SCALED_W'(i_sector_time);
    commit_time_r <= i_commit_time;
    if (scaled_r > SCALED_W'(commit_time_r))
      offset_r <= TIME_W'(scaled_r - SCALED_W'(commit_time_r));
    else offset_r <= '0;
  end

  // Take the default cap when the register field is zero
  assign default_cap = (CREDIT_W + 4)'(DEFAULT_BUDGETS) * (CREDIT_W + 4)'(i_budget);

  always_ff @(posedge i_clk) begin
    if (i_credit_cap != '0) cap_r <= i_credit_cap;
    else if (default_cap[CREDIT_W+3:CREDIT_W-1] != '0) cap_r <= '1;
    else cap_r <= default_cap[CREDIT_W-2:0];
  end

  // Count busy engines
  always_comb begin
    busy_count = '0;
    for (int e = 0; e < ENGINES; e++) busy_count = busy_count + BUSY_W'(i_engine_busy[e]);
  end

  // Add the budget, spend busy cycles, saturate at the cap
  always_comb begin
    pool_sum = SUM_W'(pool_r) - SUM_W'(busy_count);
    if (i_credit_add) pool_sum = pool_sum + SUM_W'(i_budget);
    if (pool_sum > $signed(SUM_W'(cap_r))) pool_nxt = $signed({1'b0, cap_r});
    else if (pool_sum < -$signed(SUM_W'(1) <<< (CREDIT_W - 1)))
      pool_nxt = {1'b1, {(CREDIT_W - 1) {1'b0}}};
    else pool_nxt = pool_sum[CREDIT_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pool_r <= '0;
    else pool_r <= pool_nxt;
  end

  // Arm a buffer's deadline and global iteration fields
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (i_arm && i_arm_buffer == BUF_W'(b)) begin
        deadline_r[b] <= now_r + offset_r;
        cost_r[b] <= i_global_cost;
        limit_r[b] <= i_global_limit;
      end
    end
  end

  // Mark expiry, sticky until the buffer is armed again
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      elapsed[b] = now_r - deadline_r[b];
      if (i_arm && i_arm_buffer == BUF_W'(b)) expired_nxt[b] = 1'b0;
      else expired_nxt[b] = expired_r[b] | ~elapsed[b][TIME_W-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) expired_r <= '0;
    else expired_r <= expired_nxt;
  end

  // Decide per engine whether a global iteration may start
  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      logic [TIME_W-1:0] remaining;
      logic [COST_W-1:0] cost;
      remaining = deadline_r[i_engine_buffer[e]] - now_r;
      cost = cost_r[i_engine_buffer[e]];
      global_ok_nxt[e] = i_engine_rjob[e] || i_engine_busy[e] && !expired_r[i_engine_buffer[e]] &&
          pool_r >= $signed({{(CREDIT_W - COST_W) {1'b0}}, cost}) && !remaining[TIME_W-1] &&
          remaining >= TIME_W'(cost) && i_engine_globals[e] < limit_r[i_engine_buffer[e]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) global_ok_r <= '0;
    else global_ok_r <= global_ok_nxt;
  end

  assign o_expired = expired_r;
  assign o_global_ok = global_ok_r;
  assign o_pool = pool_r;

`ifndef SYNTHESIS
  logic [CREDIT_W-2:0] cap_prev_r;

  always_ff @(posedge i_clk) cap_prev_r <= cap_r;

  // Pool stays at or below the cap it was clamped to
  credit_cap_held :
  assert property (@(posedge i_clk) !i_rst_n || pool_r <= $signed({1'b0, cap_prev_r}));
`endif

endmodule
