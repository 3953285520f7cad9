// Soft detector types

package mk_det_pkg;

  import mk_pkg::*;

  // Trellis
  localparam int STATES = 16;
  localparam int STATE_W = 4;
  localparam int CONDS = 32;
  localparam int TAPS = 3;

  // Condition field widths
  localparam int TAP_W = 7;
  localparam int BIAS_W = 6;
  localparam int WEIGHT_W = 8;
  localparam int OFFSET_W = 5;
  localparam int TARGET_W = 8;

  // Datapath widths
  localparam int LEVEL_W = 11;
  localparam int PRODUCT_W = 17;
  localparam int PREDICT_W = 19;
  localparam int ERROR_W = 10;
  localparam int ERROR_MAX = 511;
  localparam int SQUARE_W = 18;
  localparam int WEIGHTED_W = 26;
  localparam int METRIC_SHIFT = 12;
  localparam int BM_W = 10;
  localparam int BM_MAX = 1023;
  localparam int GAMMA_W = 12;
  localparam int PM_W = 16;
  localparam int LLR_MAX = 31;

  // Penalty of a contradicted pad bit and of a state other than the head
  localparam int PENALTY = 1024;

  // Windows and schedule
  localparam int SUBS = 8;
  localparam int SUB_W = 3;
  localparam int SEG_SLOTS = 4;
  localparam int SEG_BITS = SEG_SLOTS * LANES;
  localparam int STEP_W = 5;
  localparam int STORE_SEGS = 4;
  localparam int STORE_DEPTH = STORE_SEGS * SEG_SLOTS;
  localparam int STORE_ADDR_W = 4;
  localparam int CNT_W = 7;
  localparam int LATENCY = 128;

  // Edges from a slot's input edge to the write of its branch metrics
  localparam int BMU_DEPTH = 9;

  // LLR pipeline depth after a backward step
  localparam int LLR_DEPTH = 4;

  // First step of each unit, in edges after the write of its segment's first slot. The backward
  // unit starts one edge after the forward unit ends, so the next forward window overwrites each
  // forward store word in the cycle the backward unit reads it. The four units that read one
  // branch metric store then do so on edges 0, 1, 4 and 5 modulo 8.
  localparam int OUT_DELAY_FROM_WARM = 3 * SEG_BITS + 1 + LLR_DEPTH;
  localparam int FWD_WARM_DELAY = LATENCY - BMU_DEPTH - OUT_DELAY_FROM_WARM;
  localparam int FWD_DELAY = FWD_WARM_DELAY + SEG_BITS;
  localparam int BWD_DELAY = FWD_DELAY + SEG_BITS + 1;
  localparam int BWD_WARM_DELAY = BWD_DELAY - SEG_BITS;

  // Edges from the write of a segment's first slot to its first output slot
  localparam int OUT_DELAY = BWD_DELAY + LLR_DEPTH + SEG_BITS;

  // Largest branch metric with its a priori term and penalty, and the largest spread of state
  // metrics, which every state reaches from every other in four steps
  localparam int GAMMA_MAX = BM_MAX + 4 * (1 << (LLR_W - 1)) + PENALTY;
  localparam int SPREAD_MAX = 4 * GAMMA_MAX;

  // One noise condition, zone layout
  typedef struct packed {
    logic [OFFSET_W-1:0] offset;
    logic [WEIGHT_W-1:0] weight;
    logic [BIAS_W-1:0]   bias;
    logic [TAP_W-1:0]    p3;
    logic [TAP_W-1:0]    p2;
    logic [TAP_W-1:0]    p1;
  } det_cond_t;

  // Detector parameters of one sector
  typedef struct packed {
    logic [TARGET_W-1:0]   g2;
    logic [TARGET_W-1:0]   g1;
    logic                  head_known;
    logic                  pad_known;
    logic [STATE_W-1:0]    head;
    logic [LANES-1:0]      pad;
    det_cond_t [CONDS-1:0] cond;
  } det_param_t;

  // Flags of one bit position
  typedef struct packed {
    logic [LLR_W-1:0] apriori;
    logic             erase;
    logic             first;
    logic             last;
    logic             known;
    logic             known_bit;
  } det_flags_t;

  // Flags of one slot
  typedef struct packed {
    logic                   valid;
    logic                   head_known;
    logic [STATE_W-1:0]     head;
    det_flags_t [LANES-1:0] lane;
  } det_slot_t;

  // One slot in the branch metric store
  typedef struct packed {
    det_slot_t                             slot;
    logic [LANES-1:0][CONDS-1:0][BM_W-1:0] metric;
  } det_word_t;

  // Gamma of one step as the recursion units use it
  typedef struct packed {
    logic [CONDS-1:0][GAMMA_W-1:0] gamma;
    logic [LLR_W-1:0]              apriori;
    logic                          mask;
    logic                          hole;
    logic                          first;
    logic                          last;
    logic                          head_known;
    logic [STATE_W-1:0]            head;
  } det_step_t;

  typedef logic [STATES-1:0][PM_W-1:0] det_metrics_t;

  // Modulo compare: a is smaller than b
  function automatic logic pm_less(logic [PM_W-1:0] a, logic [PM_W-1:0] b);
    logic [PM_W-1:0] diff;
    diff = a - b;
    return diff[PM_W-1];
  endfunction

  // Smaller of two metrics, modulo
  function automatic logic [PM_W-1:0] pm_min(logic [PM_W-1:0] a, logic [PM_W-1:0] b);
    return pm_less(b, a) ? b : a;
  endfunction

  // Step of a recursion unit at an edge, counted from its window's first step
  function automatic logic [STEP_W-1:0] unit_step(logic [CNT_W-1:0] edge_index, int delay, int sub);
    return STEP_W'(edge_index - CNT_W'(BMU_DEPTH + delay + SEG_SLOTS * sub));
  endfunction

  // First slot of the segment whose window a unit steps through
  function automatic logic [CNT_W-1:0] unit_slot(logic [CNT_W-1:0] edge_index,
                                                 logic [STEP_W-1:0] step, int delay);
    return edge_index - CNT_W'(step) - CNT_W'(BMU_DEPTH + delay);
  endfunction

  // Direction of a segment in the forward metric store, alternating every eight segments
  function automatic logic store_direction(logic [CNT_W-1:0] edge_index, logic [STEP_W-1:0] step,
                                           int delay);
    return 1'(unit_slot(edge_index, step, delay) >> 5);
  endfunction

  // Spread of a metric vector within the bound that modulo compares need
  function automatic logic pm_spread_ok(det_metrics_t metrics);
    for (int s = 0; s < STATES; s++) begin
      for (int t = 0; t < STATES; t++) begin
        if (signed'(metrics[s] - metrics[t]) > PM_W'(SPREAD_MAX)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

endpackage
