// Local types and sizes of the beam-weighting engine.
package ib_bwe_pkg;
  import ib_pkg::*;

  // BUFFER SIZES
  // A chain of mode changes can leave up to 496 corner-turn beats waiting.
  localparam int unsigned IN_DEPTH = 512;
  localparam int unsigned IN_AW = $clog2(IN_DEPTH);
  localparam int unsigned RING = 2 * MACS;  // samples in flat (bin, element) order
  localparam int unsigned RING_AW = $clog2(RING);
  localparam int unsigned PTR_W = RING_AW + 1;
  localparam int unsigned RING_ROWS = RING / MACS;  // one bank per product slot
  localparam int unsigned ZOUT = MACS / 2;  // beam outputs one word can finish
  localparam int unsigned ZHALF = ZOUT / 2;  // beam outputs one half-word can finish
  localparam int unsigned ZRING = 64;
  localparam int unsigned ZRING_AW = $clog2(ZRING);
  localparam int unsigned ZPTR_W = ZRING_AW + 1;
  localparam int unsigned ZROWS = ZRING / ZOUT;
  localparam int unsigned FRAMES = 8;  // frame records between issue and output
  localparam int unsigned PACE_AHEAD = 1;  // pairs a word may start ahead of one a clock
  // A pair has 4 products or more, so a word finishes at most MACS / 4 pairs.
  localparam int unsigned PACE_W = $clog2(MACS / 4 + PACE_AHEAD + 1);

  // WIDTHS
  localparam int unsigned SLOT_AW = $clog2(MACS);
  localparam int unsigned HALF = MACS / 2;  // a segment never spans more than a half-word
  localparam int unsigned HALF_AW = SLOT_AW - 1;
  localparam int unsigned LEVELS = HALF_AW;  // scan levels inside a half-word
  localparam int unsigned WGT_SHIFT_MAX = 2 ** WGT_EXP_W - 1;  // largest 2^EXP shift
  localparam int unsigned MUL_W = WGT_M_W + DP_W + 1;  // one real product, one factor a sum
  localparam int unsigned PROD_W = MUL_W;  // one part of a complex product, at most 2^33
  localparam int unsigned SCALED_W = PROD_W + WGT_SHIFT_MAX;  // the same times 2^EXP
  localparam int unsigned ACC_W = SCALED_W + ELEM_W;  // sum of up to ELEM_MAX products
  localparam int unsigned TOTAL_W = WIDX_W + 1;  // products per frame, up to 4,096

  // STEP AND FRAME GEOMETRY OF ONE MODE
  typedef struct packed {
    logic [NCNT_W-1:0]  n_elem;
    logic [MCNT_W-1:0]  m_beams;
    logic [ELEM_W-1:0]  step_n;    // 32 mod N
    logic [BEAM_W-1:0]  step_b;    // (32 div N) mod M
    logic [PTR_W-1:0]   step_s0;   // (32 div MN) N, bin start advance without a beam carry
    logic [PTR_W-1:0]   step_s1;   // the same plus N
    logic               step_odd;  // (32 div MN) is odd
    logic [TOTAL_W-1:0] total;     // K M N products
    logic [PTR_W-1:0]   span;      // K N samples, modulo the pointer range
  } ib_bwe_geom_t;

  // POSITION OF ONE PRODUCT SLOT
  typedef struct packed {
    logic [ELEM_W-1:0] n;
    logic [BEAM_W-1:0] b;
    logic              odd;    // bin walk position q is odd
    logic [PTR_W-1:0]  start;  // q N, first sample of the bin in the frame
  } ib_bwe_slot_t;

  typedef ib_bwe_slot_t [MACS-1:0] ib_bwe_slots_t;

  // CORNER-TURN BEAT AS STORED
  typedef struct packed {
    ib_ctb_t              beat;
    ib_pair_t [LANES-1:0] data;
  } ib_bwe_beat_t;

  // FRAME RECORD
  typedef struct packed {
    ib_tag_t          tag;
    logic [PTR_W-1:0] base;  // ring position of sample 0
  } ib_bwe_frame_t;

  // WORD SHAPE FOR THE REDUCTION
  typedef struct packed {
    logic [NCNT_W-1:0]       n_elem;
    logic [SLOT_AW:0]        count;      // slots inside the frame
    logic [1:0][HALF_AW-1:0] first_end;  // first segment end in each half
    logic [1:0]              open;       // the first segment of a half began before it
  } ib_bwe_shape_t;

  // WINDOW REACH OF A SLOT
  // Offsets from the lowest sample a word needs: slot j reads at most j
  // places in, except that the first bin may start up to N - 1 places in.
  function automatic int unsigned reach(input int unsigned slot);
    return slot > ELEM_MAX - 1 ? slot : ELEM_MAX - 1;
  endfunction

endpackage
