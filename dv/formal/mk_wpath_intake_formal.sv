// Write intake proof harness

module mk_wpath_intake_formal
  import mk_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_start,
    input logic             i_ignore,
    input logic             i_due,
    input logic             i_kill,
    input logic             i_end,
    input logic             i_ws_tvalid,
    input logic [TAG_W-1:0] i_ws_tuser,
    input logic             i_ws_tlast
);

  localparam int BEATS = 8;
  localparam int DEPTH = 4;
  localparam int GATES = 4;
  localparam int DROPS = 3;
  localparam int DUES_W = 5;

  logic                       ready;
  logic                       word_valid;
  logic          [DATA_W-1:0] word;
  logic                       missing;
  logic                       status_valid;
  write_status_t              status;
  logic                       busy;
  logic                       drop;
  logic                       dropped;
  logic                       started_r = 1'b0;
  logic                       active_r;
  logic          [DUES_W-1:0] dues_r;

  // Start from reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Follow the sector that the top would run
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      dues_r   <= '0;
    end else begin
      if (i_start && !drop) begin
        active_r <= 1'b1;
        dues_r   <= '0;
      end else if (i_kill || i_end) begin
        active_r <= 1'b0;
      end else if (i_due) begin
        dues_r <= dues_r + 1'b1;
      end
    end
  end

  // Keep to the events the top can produce
  always_comb begin
    if (i_rst_n) begin
      assume (!(i_start && i_ignore));
      assume (!i_start || !active_r);
      assume (!i_due || (active_r && dues_r < DUES_W'(BEATS) && !i_kill));
      assume (!i_kill || active_r);
      assume (!i_end || (active_r && dues_r == DUES_W'(BEATS) && !i_kill && !i_due));
    end
  end

  mk_wpath_intake #(
      .BEATS(BEATS),
      .DEPTH(DEPTH),
      .GATES(GATES),
      .DROPS(DROPS)
  ) u_intake (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_ignore      (i_ignore),
      .i_tag         ('0),
      .o_drop        (drop),
      .o_dropped     (dropped),
      .i_due         (i_due),
      .i_kill        (i_kill),
      .i_end         (i_end),
      .i_ws_tvalid   (i_ws_tvalid),
      .o_ws_tready   (ready),
      .i_ws_tdata    ('0),
      .i_ws_tuser    (i_ws_tuser),
      .i_ws_tlast    (i_ws_tlast),
      .o_word_valid  (word_valid),
      .o_word        (word),
      .o_missing     (missing),
      .o_status_valid(status_valid),
      .o_status      (status),
      .o_busy        (busy)
  );

endmodule
