// Register block definitions

package mk_regs_pkg;

  import mk_pkg::*;

  // Gate kinds
  localparam int GATES = 3;
  typedef enum logic [1:0] {
    GATE_RD = 2'd0,
    GATE_WR = 2'd1,
    GATE_SV = 2'd2
  } gate_e;

  // Close rule in cycles between accepted rising edges
  localparam int GATE_GAP = 64;

  // Sticky error bits
  localparam int ERRORS = 11;
  localparam int ERR_GATE_OVERLAP = 0;
  localparam int ERR_GATE_CLOSE = 1;
  localparam int ERR_GATE_REFUSED = 2;
  localparam int ERR_CODE_LOAD_REFUSED = 3;
  localparam int ERR_OVERRUN = 4;
  localparam int ERR_STATS_OVERFLOW = 5;
  localparam int ERR_WSTAT_OVERFLOW = 6;
  localparam int ERR_WGATE_DROPPED = 7;
  localparam int ERR_ERASE_OVERFLOW = 10;

  // Interrupt causes beyond the error bits
  localparam int IRQ_STATS_READY = 8;
  localparam int IRQ_WSTAT_READY = 9;
  localparam int IRQ_ERASE_READY = 11;
  localparam int IRQS = 12;

  // Control register offsets
  localparam logic [7:0] REG_ID = 8'h00;
  localparam logic [7:0] REG_CONFIG = 8'h04;
  localparam logic [7:0] REG_SCRATCH = 8'h08;
  localparam logic [7:0] REG_VERSION = 8'h0C;
  localparam logic [7:0] REG_CODE_CTRL = 8'h10;
  localparam logic [7:0] REG_CODE_SHAPE = 8'h14;
  localparam logic [7:0] REG_CODE_STATUS = 8'h18;
  localparam logic [7:0] REG_CODE_PARAM = 8'h1C;
  localparam logic [7:0] REG_ERRORS = 8'h20;
  localparam logic [7:0] REG_IRQ_ENABLE = 8'h24;
  localparam logic [7:0] REG_IRQ_STATUS = 8'h28;
  localparam logic [7:0] REG_OVERRUN = 8'h30;
  localparam logic [7:0] REG_FORCED = 8'h34;
  localparam logic [7:0] REG_CREDIT_CAP = 8'h38;
  localparam logic [7:0] REG_CREDIT = 8'h3C;

  // Credit pool and cap widths of the scheduler
  localparam int CREDIT_POOL_W = 24;
  localparam int CREDIT_CAP_W = CREDIT_POOL_W - 1;
  localparam logic [7:0] REG_RESTORE = 8'h40;
  localparam logic [7:0] REG_SW_WRITTEN = 8'h44;
  localparam logic [7:0] REG_ADAPT_CTRL = 8'h48;
  localparam logic [7:0] REG_WSTAT = 8'h50;
  localparam logic [7:0] REG_WSTAT_LEVEL = 8'h54;
  localparam logic [7:0] REG_STATS_LO = 8'h60;
  localparam logic [7:0] REG_STATS_HI = 8'h64;
  localparam logic [7:0] REG_STATS_LEVEL = 8'h68;
  localparam logic [7:0] REG_SERVO_DROP = 8'h70;
  localparam logic [7:0] REG_SERVO_MISS = 8'h74;
  localparam logic [7:0] REG_ERASE_STAT = 8'h80;
  localparam logic [7:0] REG_ERASE_LEVEL = 8'h84;

  localparam logic [31:0] ID_VALUE = 32'h4D4B_5244;

  // Release 1.0, major in the upper half
  localparam logic [15:0] VERSION_MAJOR = 16'd1;
  localparam logic [15:0] VERSION_MINOR = 16'd0;
  localparam logic [31:0] VERSION_VALUE = {VERSION_MAJOR, VERSION_MINOR};

  // FIFO depths
  localparam int WSTAT_DEPTH = 8;
  localparam int STATS_DEPTH = 16;
  localparam int ERASE_DEPTH = 16;

  // Loader check numbers reported in CODE_STATUS.ERROR
  localparam int CHECK_W = 4;
  localparam logic [CHECK_W-1:0] CHECK_SHAPE = 4'd1;
  localparam logic [CHECK_W-1:0] CHECK_DEC_LIST = 4'd2;
  localparam logic [CHECK_W-1:0] CHECK_DUPLICATE = 4'd3;
  localparam logic [CHECK_W-1:0] CHECK_PARITY = 4'd4;
  localparam logic [CHECK_W-1:0] CHECK_ENC_LIST = 4'd5;
  localparam logic [CHECK_W-1:0] CHECK_WEIGHT = 4'd6;
  localparam logic [CHECK_W-1:0] CHECK_COUNTS = 4'd7;
  localparam logic [CHECK_W-1:0] CHECK_CHECKSUM = 4'd8;
  localparam logic [CHECK_W-1:0] CHECK_LAYER_SIZE = 4'd9;
  localparam int CHECKS = 9;

  // Blocks per layer the decoder takes, its DEG_MAX
  localparam int LAYER_BLOCKS_MAX = 64;
  localparam int LAYER_BLOCKS_W = $clog2(LAYER_BLOCKS_MAX + 1);

  // Code list entry fields
  localparam int ENTRY_W = 17;
  localparam int ENTRY_END = 16;
  localparam int ENC_ZERO_LSB = 5;
  localparam int ENC_ZERO_MSB = 7;
  localparam logic [31:0] CHECKSUM_FACTOR = 32'd2654435761;

  // Smallest information column count that holds the payload
  localparam int K_MIN = (PAYLOAD_BITS + Z_MAX - 1) / Z_MAX;

  // Zone rows are stored as pairs, even row in bank 0
  localparam int ZPAIRS = ZROWS / 2;

  function automatic int adaptive_pairs();
    int count = 0;
    for (int p = 0; p < ZPAIRS; p++) begin
      if (ZROW_ADAPTIVE[2*p] || ZROW_ADAPTIVE[2*p+1]) count++;
    end
    return count;
  endfunction

  localparam int WORK_PAIRS = adaptive_pairs();

  // Working copy index of a row pair, a constant table
  function automatic logic [ZPAIRS-1:0][3:0] work_pair_table();
    logic [ZPAIRS-1:0][3:0] table_out = '0;
    int count = 0;
    for (int p = 0; p < ZPAIRS; p++) begin
      table_out[p] = 4'(count);
      if (ZROW_ADAPTIVE[2*p] || ZROW_ADAPTIVE[2*p+1]) count++;
    end
    return table_out;
  endfunction

  localparam logic [ZPAIRS-1:0][3:0] WORK_PAIR = work_pair_table();

endpackage
