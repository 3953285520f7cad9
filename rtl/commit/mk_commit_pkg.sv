// Commit job layout

package mk_commit_pkg;

  import mk_pkg::*;

  localparam int WORD_W = 256;
  localparam int WORDS = PAYLOAD_BITS / WORD_W + 1;
  localparam int WORD_IDX_W = $clog2(WORDS);
  localparam int LAST_CHUNK_BITS = PAYLOAD_BITS - DATA_BEATS * DATA_W;
  localparam int SEED_W = 16;

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    status_e           status;
    logic              has_data;
    logic              decoded;
    logic              recovery;
    logic [2:0]        global_iterations;
    logic [7:0]        iterations;
    logic [15:0]       energy;
    logic [SEED_W-1:0] seed;
  } commit_job_t;

endpackage
