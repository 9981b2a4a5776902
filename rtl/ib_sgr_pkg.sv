// Training array constants, internal types and PE float helpers.
package ib_sgr_pkg;

  import ib_pkg::*;

  // ROWS IN FLIGHT
  localparam int unsigned ROWS = 8;  // per chain, about twice the worst latency over the row pacing
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned ROW_GAP = 6;  // clocks per chain row beyond N, the admission pacing
  localparam int unsigned SOLVE_GAP = 2;  // the same for solve rows, near the PEs' own limit of N + 1

  // PIPELINE OFFSETS
  // Clocks are counted from the pop of a visit's head (S). The scheduler
  // decides READ_LEAD clocks earlier so that the first u word is registered
  // by S, and the head of the next visit can be popped HOP clocks after S.
  localparam int unsigned READ_LEAD = TST_RD_LAT + 2;
  localparam int unsigned HOP = 3;
  localparam int unsigned RCP_LAT = 7;
  localparam int unsigned SHIFT_AT = 4;  // shift and exponent read from the row table
  localparam int unsigned W_AT = 6;  // row weight read, at most HOP + W_WRITE_AT - 5 for a new row weight
  localparam int unsigned W_WRITE_AT = 8;  // next row weight written back
  localparam int unsigned D_WRITE_AT = 24;  // d and q write at the port
  localparam int unsigned KX_AT = 26;  // first kx product stage
  localparam int unsigned DU_AT = KX_AT + 3;  // first du product stage, element 1
  localparam int unsigned RETIRE_AT = 30;  // final visit of a row, after every write of the row
  localparam int unsigned DELAY = DU_AT - 3;  // element write to its delayed read

  // SIZES
  localparam int unsigned QCNT_W = $clog2(2 * ELEM_MAX + 1);  // PE 0 holds two rows
  localparam int unsigned UADDR_W = TST_UAW;
  localparam int unsigned PFX_W = 12;  // internal PE float exponent, wide enough for every sum
  localparam int unsigned LZ_W = 6;
  localparam int unsigned PROD_W = 2 * PF_M_W;  // mantissa product
  localparam int unsigned PF_INT_W = 48;  // operands of pf()
  localparam int unsigned POWER_W = 2 * SGR_X_W;  // |x|^2 at most 2^53
  localparam int unsigned CVAL_W = SGR_D_W;
  localparam int unsigned KX_W = PF_M_W + 2;  // kx parts reach +-2^PF_M_W
  localparam int signed W_INF_EXP = PF_W_INF - PF_M_W + 1;  // a weight exponent at or above this is absorbed
  localparam int signed ONE_EXP = 1 - PF_M_W;  // exponent of 1.0

  typedef struct packed {
    logic signed [SGR_X_W-1:0] im;
    logic signed [SGR_X_W-1:0] re;
  } ib_sgr_x_t;

  typedef struct packed {
    logic signed [PFX_W-1:0] exp;
    logic [PF_M_W-1:0]       man;  // zero, or normalized with the top bit set
  } ib_sgr_pf_t;

  // Solver to scan unit: one result, P = r 2^exp with r = 1/s
  typedef struct packed {
    logic [BIN_W-1:0]        bin;  // global bin k
    logic [DIR_W-1:0]        dir;
    logic                    zero;  // s was zero, so P is +Inf
    logic signed [EXP_W-1:0] exp;  // block exponent e_k of the bin
    ib_sgr_pf_t              r;
  } ib_scn_res_t;

  // Row weight 1/g, or absorbed
  typedef struct packed {
    logic       absorbed;
    ib_sgr_pf_t value;
  } ib_sgr_w_t;

  // What a row does to the state it visits
  typedef enum logic [1:0] {
    KIND_TRAIN = 2'd0,  // training row on the stored state
    KIND_LOAD = 2'd1,  // loading row on the working copy
    KIND_FORWARD = 2'd2,  // frozen row, forward solve
    KIND_BACK = 2'd3  // growing stream, backward solve
  } ib_sgr_kind_e;

  // Per-row fields every PE reads by row tag
  typedef struct packed {
    ib_sgr_kind_e              kind;
    logic                      stored;  // a loading row that reads the stored state
    logic [BEAM_W-1:0]         beam;
    logic [LAMBDA_W:0]         lambda;  // 2^16 for no forgetting
    ib_sgr_pf_t                linv;    // 2^16 / L
    logic signed [SHIFT_W-1:0] shift;
    logic signed [EXP_W-1:0]   exp;
  } ib_sgr_row_t;

  // Destination of a visit's output stream
  typedef enum logic [1:0] {
    DEST_NONE = 2'd0,
    DEST_NEXT = 2'd1,  // forward queue of PE i + 1
    DEST_PREV = 2'd2,  // backward queue of PE i - 1
    DEST_SELF = 2'd3   // own backward queue, the turn at even N
  } ib_sgr_dest_e;

  // What PE i does in the current mode
  typedef struct packed {
    logic               active_f;  // forward visit j = i
    logic               active_b;  // backward visit j = N - 1 - i, when it differs
    logic [NCNT_W-1:0]  len_f;     // N - i
    logic [NCNT_W-1:0]  len_b;     // i + 1
    ib_sgr_dest_e       dest_f;
    logic               final_b;   // the backward visit is the row's last
    logic [UADDR_W-1:0] offset_b;  // first u word of the backward group, N - 1 - i
  } ib_sgr_pe_cfg_t;

  // WORKING COPY
  localparam int unsigned SLOTS_WC = ROWS;  // bins a chain solves at once
  localparam int unsigned SLOT_WC_W = $clog2(SLOTS_WC);
  localparam int unsigned WC_DEPTH_D = 2 * SLOTS_WC;
  localparam int unsigned WC_DEPTH_U = SLOTS_WC * (ELEM_MAX - 1);  // N = 16 trains up to K = 64
  localparam int unsigned WC_DEPTH_Z = 2 * SLOTS_WC * BEAM_MAX;
  localparam int unsigned WC_DAW = $clog2(WC_DEPTH_D);
  localparam int unsigned WC_UAW = $clog2(WC_DEPTH_U);
  localparam int unsigned WC_ZAW = $clog2(WC_DEPTH_Z);
  localparam int unsigned X_LOAD_LOG = 16;  // loading pivot 2^16, room for rows of U^-1 up to 1024
  localparam int unsigned SLV_V_W = 27;  // backward solve stream parts, LSB 2^-20
  localparam int unsigned SLV_V_FRAC = 20;
  localparam int unsigned Y_SHIFT = 38;  // two stream LSBs and the v LSB over the d LSB
  localparam int unsigned BACK_DELAY = 4;  // extra output delay of backward solve visits
  localparam int unsigned BACK_SLOTS = 3;  // visits whose y and sum may be alive at once

  localparam ib_sgr_pf_t PF_ZERO = '0;
  localparam ib_sgr_pf_t PF_ONE = '{exp: PFX_W'(ONE_EXP), man: PF_M_W'(1) << (PF_M_W - 1)};

  // HELPERS
  // Leading zeros of a 48-bit word, 48 for zero.
  function automatic logic [LZ_W-1:0] lead_zeros48(input logic [PF_INT_W-1:0] value);
    lead_zeros48 = LZ_W'(PF_INT_W);
    for (int bit_index = 0; bit_index < PF_INT_W; bit_index++) begin
      if (value[bit_index]) lead_zeros48 = LZ_W'(PF_INT_W - 1 - bit_index);
    end
  endfunction

  // pf() of an unsigned integer below 2^48: top PF_M_W bits, truncated.
  function automatic ib_sgr_pf_t pf_of48(input logic [PF_INT_W-1:0] value);
    logic [LZ_W-1:0] zeros;
    zeros = lead_zeros48(value);
    pf_of48.man = PF_M_W'((value << zeros) >> (PF_INT_W - PF_M_W));
    pf_of48.exp = (value == '0) ? '0 :
        PFX_W'($signed({1'b0, LZ_W'(PF_INT_W - PF_M_W)}) - $signed({1'b0, zeros}));
  endfunction

  // Mantissa product normalization of mul(): the exponent sum excludes the
  // PF_M_W - 1 or PF_M_W added here.
  function automatic ib_sgr_pf_t pf_norm_product(input logic [PROD_W-1:0] product,
                                                 input logic signed [PFX_W-1:0] exp_sum);
    if (product[PROD_W-1]) begin
      pf_norm_product.man = product[PROD_W-1-:PF_M_W];
      pf_norm_product.exp = exp_sum + PFX_W'(PF_M_W);
    end else begin
      pf_norm_product.man = product[PROD_W-2-:PF_M_W];
      pf_norm_product.exp = exp_sum + PFX_W'(PF_M_W - 1);
    end
  endfunction

  // Leading zeros of a power word, POWER_W for zero.
  function automatic logic [LZ_W-1:0] lead_zeros_power(input logic [POWER_W-1:0] value);
    lead_zeros_power = LZ_W'(POWER_W);
    for (int bit_index = 0; bit_index < POWER_W; bit_index++) begin
      if (value[bit_index]) lead_zeros_power = LZ_W'(POWER_W - 1 - bit_index);
    end
  endfunction

  // pf() of a power |x|^2, as pf_of48 but over POWER_W bits.
  function automatic ib_sgr_pf_t pf_of_power(input logic [POWER_W-1:0] value);
    logic [LZ_W-1:0] zeros;
    zeros = lead_zeros_power(value);
    pf_of_power.man = PF_M_W'((value << zeros) >> (POWER_W - PF_M_W));
    pf_of_power.exp = (value == '0) ? '0 :
        PFX_W'($signed({1'b0, LZ_W'(POWER_W - PF_M_W)}) - $signed({1'b0, zeros}));
  endfunction

  // Bit length of a stream part magnitude, at most 2^(SGR_X_W - 1).
  function automatic logic [4:0] bit_length(input logic [SGR_X_W-1:0] value);
    bit_length = '0;
    for (int bit_index = 0; bit_index < SGR_X_W; bit_index++) begin
      if (value[bit_index]) bit_length = 5'(bit_index + 1);
    end
  endfunction

endpackage
