// Local types and sizes of the beam-weighting engine.
package ib_bwe_pkg;
  import ib_pkg::*;

  // BUFFER SIZES
  localparam int unsigned IN_DEPTH = 64;  // corner-turn beats waiting for the sample ring
  localparam int unsigned IN_AW = $clog2(IN_DEPTH);
  localparam int unsigned RING = 64;  // samples in flat (bin, element) order
  localparam int unsigned RING_AW = $clog2(RING);
  localparam int unsigned PTR_W = RING_AW + 1;
  localparam int unsigned ZOUT = 16;  // beam outputs one word can finish
  localparam int unsigned ZRING = 64;
  localparam int unsigned ZRING_AW = $clog2(ZRING);
  localparam int unsigned ZPTR_W = ZRING_AW + 1;
  localparam int unsigned FRAMES = 8;  // frame records between issue and output

  // WIDTHS
  localparam int unsigned SLOT_AW = $clog2(MACS);
  localparam int unsigned PROD_W = WGT_W + DP_W + 1;  // one complex product
  localparam int unsigned ACC_W = PROD_W + ELEM_W + 1;  // sum of up to 16 products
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

  // ACCUMULATOR
  typedef struct packed {
    logic signed [ACC_W-1:0] im;
    logic signed [ACC_W-1:0] re;
  } ib_bwe_acc_t;

  // SMALL QUOTIENT
  // Counts multiples of den up to num. Used only on mode fields, so every term
  // is a comparison against a small product.
  function automatic logic [5:0] quot(input logic [7:0] num, input logic [7:0] den);
    logic [5:0] count;
    count = '0;
    for (int t = 1; t <= 32; t++) begin
      if (16'(den) * 16'(t) <= 16'(num)) begin
        count = count + 6'd1;
      end
    end
    return count;
  endfunction

endpackage
