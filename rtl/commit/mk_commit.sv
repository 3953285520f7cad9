// Sector commit and read stream

module mk_commit
  import mk_pkg::*;
  import mk_commit_pkg::*;
  import mk_wpath_pkg::LFSR_W;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job of the head record
    input  logic        i_job_valid,
    output logic        o_job_ready,
    input  commit_job_t i_job,

    // Word reads from the slot, answered in order
    output logic                  o_rd_valid,
    input  logic                  i_rd_ready,
    output logic [WORD_IDX_W-1:0] o_rd_word,
    input  logic                  i_rsp_valid,
    input  logic [    WORD_W-1:0] i_rsp_bits,
    input  logic [    WORD_W-1:0] i_rsp_signs,

    // Outcome of the job
    output logic    o_done,
    output status_e o_done_status,

    // Statistics entry
    output logic         o_stat_valid,
    output status_beat_t o_stat,

    // Read stream
    output logic              o_rs_tvalid,
    input  logic              i_rs_tready,
    output logic [DATA_W-1:0] o_rs_tdata,
    output logic              o_rs_tuser,
    output logic              o_rs_tlast
);

  localparam int RSP_DEPTH = 4;
  localparam int OUT_DEPTH = 4;
  localparam int LEVEL_W = $clog2(RSP_DEPTH + 1);
  localparam int OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int CHUNK_IDX_W = $clog2(DATA_BEATS + 1);
  localparam int OUT_W = DATA_W + 2;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_DATA,
    ST_CHECK,
    ST_STATUS
  } state_e;

  state_e state_r;
  commit_job_t job_r;

  // Word requests and responses
  logic [WORD_IDX_W-1:0] req_word_r;
  logic req_done_r;
  logic [LEVEL_W-1:0] pending_r;
  logic rsp_valid;
  logic rsp_pop;
  logic [2*WORD_W-1:0] rsp_data;
  logic [LEVEL_W-1:0] rsp_level;
  logic rd_fire;
  logic rsp_room;

  // Chunk feed
  logic [CHUNK_IDX_W-1:0] chunk_r;
  logic [1:0] part_r;
  logic feed;
  logic [DATA_W-1:0] chunk_bits;
  logic [DATA_W-1:0] chunk_signs;
  logic [DATA_W-1:0] chunk_mask;
  logic last_chunk;
  logic [15:0] corrected_r;
  logic [15:0] corrected_nxt;

  // Descrambled data and check
  logic plain_valid;
  logic [DATA_W-1:0] plain;
  logic [CHUNK_IDX_W-1:0] plain_idx_r;
  logic [CRC_W-1:0] crc;
  logic crc_good_r;

  // Output queue
  logic out_push;
  logic [OUT_W-1:0] out_data;
  logic out_ready;
  logic out_valid;
  logic [OUT_W-1:0] out_q;
  logic [OUT_LEVEL_W-1:0] out_level;
  logic space;
  status_e final_status;
  status_beat_t beat;

  assign o_job_ready = state_r == ST_IDLE;

  // Request every word of the sector while response space lasts
  assign o_rd_valid = state_r == ST_DATA && !req_done_r && pending_r + rsp_level < LEVEL_W'(RSP_DEPTH);
  assign o_rd_word = req_word_r;
  assign rd_fire = o_rd_valid && i_rd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_word_r <= '0;
      req_done_r <= 1'b0;
      pending_r  <= '0;
    end else begin
      if (i_job_valid && o_job_ready) begin
        req_word_r <= '0;
        req_done_r <= !i_job.has_data;
      end else if (rd_fire) begin
        req_word_r <= req_word_r + 1'b1;
        req_done_r <= req_word_r == WORD_IDX_W'(WORDS - 1);
      end
      pending_r <= pending_r + LEVEL_W'(rd_fire) - LEVEL_W'(i_rsp_valid);
    end
  end

  mk_fifo #(
      .WIDTH(2 * WORD_W),
      .DEPTH(RSP_DEPTH)
  ) u_rsp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rsp_valid),
      .o_ready(rsp_room),
      .i_data ({i_rsp_signs, i_rsp_bits}),
      .o_valid(rsp_valid),
      .i_ready(rsp_pop),
      .o_data (rsp_data),
      .o_level(rsp_level)
  );

  // Feed one chunk per cycle while the output queue has room for it
  assign space = out_level <= OUT_LEVEL_W'(OUT_DEPTH - 2);
  assign feed = state_r == ST_DATA && rsp_valid && space && chunk_r <= CHUNK_IDX_W'(DATA_BEATS);
  assign last_chunk = chunk_r == CHUNK_IDX_W'(DATA_BEATS);
  assign rsp_pop = feed && (part_r == 2'd3 || last_chunk);
  // Send the first-pass signs of a sector that no engine decoded
  assign chunk_bits = job_r.decoded ? rsp_data[DATA_W*part_r+:DATA_W]
      : rsp_data[WORD_W+DATA_W*part_r+:DATA_W];
  assign chunk_signs = rsp_data[WORD_W+DATA_W*part_r+:DATA_W];
  assign chunk_mask = last_chunk ? DATA_W'({LAST_CHUNK_BITS{1'b1}}) : '1;

  // Count the payload bits that decoding changed
  always_comb begin
    logic [16:0] sum;
    sum = 17'(corrected_r) + 17'($countones((chunk_bits ^ chunk_signs) & chunk_mask));
    corrected_nxt = sum[16] ? 16'hffff : sum[15:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunk_r <= '0;
      part_r <= '0;
      corrected_r <= '0;
    end else if (i_job_valid && o_job_ready) begin
      chunk_r <= '0;
      part_r <= '0;
      corrected_r <= '0;
    end else if (feed) begin
      chunk_r <= chunk_r + 1'b1;
      part_r <= part_r + 1'b1;
      corrected_r <= corrected_nxt;
    end
  end

  // Remove the scrambler
  mk_wpath_scrambler u_descramble (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (i_job_valid && o_job_ready),
      .i_seed (LFSR_W'(i_job.seed)),
      .i_valid(feed),
      .i_data (chunk_bits),
      .o_valid(plain_valid),
      .o_data (plain)
  );

  always_ff @(posedge i_clk) begin
    if (feed) begin
      plain_idx_r <= chunk_r;
    end
  end

  // Check the CRC over the 512 data beats
  mk_wpath_crc u_crc (
      .i_clk  (i_clk),
      .i_init (i_job_valid && o_job_ready),
      .i_valid(plain_valid && plain_idx_r != CHUNK_IDX_W'(DATA_BEATS)),
      .i_data (plain),
      .o_crc  (crc)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_good_r <= 1'b0;
    end else if (plain_valid && plain_idx_r == CHUNK_IDX_W'(DATA_BEATS)) begin
      crc_good_r <= plain[CRC_W-1:0] == crc;
    end
  end

  // Sequence the job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      job_r   <= '0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (i_job_valid) begin
            job_r   <= i_job;
            state_r <= i_job.has_data ? ST_DATA : ST_STATUS;
          end
        end
        ST_DATA: begin
          if (feed && last_chunk) begin
            state_r <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          state_r <= ST_STATUS;
        end
        ST_STATUS: begin
          if (out_ready) begin
            state_r <= ST_IDLE;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // Fail a converged sector whose CRC does not check
  assign final_status = (job_r.has_data && job_r.status == ST_OK && !crc_good_r) ? ST_CRC
      : job_r.status;

  always_comb begin
    beat = '0;
    beat.tag = job_r.tag;
    beat.status = final_status;
    beat.recovery = job_r.recovery;
    beat.global_iterations = job_r.global_iterations;
    beat.iterations = job_r.iterations;
    beat.corrected = job_r.decoded ? corrected_r : '0;
    beat.energy = job_r.energy;
  end

  // Queue data beats and the status beat for the stream
  assign out_push = (plain_valid && plain_idx_r != CHUNK_IDX_W'(DATA_BEATS))
      || (state_r == ST_STATUS && out_ready);
  assign out_data = (state_r == ST_STATUS && !plain_valid) ? {2'b11, beat} : {2'b00, plain};

  mk_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_push),
      .o_ready(out_ready),
      .i_data (out_data),
      .o_valid(out_valid),
      .i_ready(i_rs_tready),
      .o_data (out_q),
      .o_level(out_level)
  );

  assign o_rs_tvalid = out_valid;
  assign o_rs_tdata = out_q[DATA_W-1:0];

  // Hold the sideband low between beats, because the queue's storage is not
  // reset and would otherwise leave it unknown out of reset
  assign o_rs_tuser = out_valid && out_q[DATA_W];
  assign o_rs_tlast = out_valid && out_q[DATA_W+1];

  // Report the outcome with the status beat
  assign o_done = state_r == ST_STATUS && out_ready;
  assign o_done_status = final_status;
  assign o_stat_valid = o_done;
  assign o_stat = beat;

  // Keep the seed, which only the scrambler load uses
  logic unused_seed;
  assign unused_seed = ^job_r.seed;

`ifndef SYNTHESIS
  // Check that every response finds room
  a_rsp_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |-> rsp_room);

  // Check that every descrambled beat finds room in the output queue
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_ready);

  // Check that the status beat never meets a data beat
  a_status_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(state_r == ST_STATUS && plain_valid));

  // Check that responses never exceed the requests
  a_no_extra_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |-> pending_r != '0);

  // Check the stream holds its beat under backpressure
  a_stream_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rs_tvalid && !i_rs_tready |=> o_rs_tvalid
      && $stable(
      o_rs_tdata
  ) && $stable(
      o_rs_tuser
  ));
`endif

endmodule
