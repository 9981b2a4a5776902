// Shared widths, mode and tag types, and inter-unit beat formats.
package ib_pkg;

  // ARRAY AND MODE LIMITS
  localparam int unsigned LANES = 4;
  localparam int unsigned TAPS = 8;  // prototype taps per branch
  localparam int unsigned KLOG_MIN = 4;
  localparam int unsigned PERIOD_MAX = 4096;
  localparam int unsigned MACS = 32;  // beam-weighting products per clock
  localparam int unsigned MODE_N_FIELD_W = 5;  // MODE0.N in every build
  localparam int unsigned MODE_M_FIELD_W = 4;  // MODE0.M in every build
`ifdef IB_REDUCED
  // The reduced build is for layout trials. Its weight and state caps hold every
  // mode within its own limits, so rules 8 and 9 never bind there.
  localparam int unsigned ELEM_MAX = 8;
  localparam int unsigned BEAM_MAX = 4;
  localparam int unsigned KLOG_MAX = 5;
  localparam int unsigned K_MAX = 32;
  localparam int unsigned WEIGHTS_PER_BANK = K_MAX * ELEM_MAX * BEAM_MAX;
  localparam int unsigned STATE_ENTRIES_MAX = K_MAX * ELEM_MAX * (ELEM_MAX + 1) / 2;
`else
  localparam int unsigned ELEM_MAX = 16;
  localparam int unsigned BEAM_MAX = 8;
  localparam int unsigned KLOG_MAX = 7;
  localparam int unsigned K_MAX = 128;
  localparam int unsigned WEIGHTS_PER_BANK = 4096;
  localparam int unsigned STATE_ENTRIES_MAX = 8704;
`endif
  localparam int unsigned SLOTS = ELEM_MAX / LANES;  // columns per snapshot at N = ELEM_MAX
  localparam int unsigned HALF_MAX = K_MAX / 2;  // pairs per block at K = K_MAX
  localparam int unsigned PROTO_MAX = TAPS * K_MAX;
  localparam int unsigned SYN_FRAMES = 2 * TAPS;  // frames overlapping one output sample
  localparam int unsigned WORDS_PER_BANK = WEIGHTS_PER_BANK / MACS;

  // The twiddle ROM is generated for 2^TW_LOG2 points, and a smaller K_MAX steps
  // through it.
  localparam int unsigned TW_LOG2 = 7;

  // INDEX WIDTHS
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned ELEM_W = $clog2(ELEM_MAX);
  localparam int unsigned NCNT_W = ELEM_W + 1;  // element count 2..ELEM_MAX
  localparam int unsigned BEAM_W = $clog2(BEAM_MAX);
  localparam int unsigned MCNT_W = BEAM_W + 1;  // beam count 1..BEAM_MAX
  localparam int unsigned KLOG_W = $clog2(KLOG_MAX + 1);
  localparam int unsigned BIN_W = $clog2(K_MAX);
  localparam int unsigned PAIR_W = $clog2(HALF_MAX);
  localparam int unsigned PROTO_AW = $clog2(PROTO_MAX);
  localparam int unsigned PERIOD_W = $clog2(PERIOD_MAX) + 1;  // 1..4096
  localparam int unsigned WORD_AW = $clog2(WORDS_PER_BANK);
  localparam int unsigned WIDX_W = $clog2(WEIGHTS_PER_BANK);

  // PROTOTYPE BANK FIELDS
  // Coefficient j sits in bank j[MID] ^ j[HIGH] at word {j[HIGH], j[LOW]}. The
  // fields are anchored at K = 2^KLOG_MIN, so the 16 branches of a beat hit 16
  // distinct banks at every K.
  localparam int unsigned PBANK_W = $clog2(2 * TAPS);
  localparam int unsigned PLOW_W = KLOG_MIN - 1;
  localparam int unsigned PHIGH_LSB = PLOW_W + PBANK_W;
  localparam int unsigned PHIGH_W = PROTO_AW - PHIGH_LSB;

  // DATAPATH FORMATS
  localparam int unsigned IN_W = 16;  // ingress I/Q, Q1.15
  localparam int unsigned COEF_W = 16;  // prototypes, Q1.15
  localparam int unsigned DP_W = 20;  // polyphase, FFT, calibration and beam outputs, LSB 2^-18
  localparam int unsigned TW_W = 16;  // twiddles, Q2.14
  localparam int unsigned CAL_W = 16;  // calibration coefficients, Q2.14
  localparam int unsigned WGT_M_W = 14;  // weight mantissa parts
  localparam int unsigned WGT_EXP_W = 4;  // weight exponent
  localparam int unsigned WGT_BIAS = 17;  // a weight is m 2^(EXP - WGT_BIAS)
  localparam int unsigned OUT_W = 16;  // egress I/Q, Q1.15
  localparam int unsigned PSUM_W = 19;  // synthesis partial sums, +-2 range

  // ROUNDING SHIFTS
  localparam int unsigned AFB_SHIFT = 12;  // 2^-30 products to 2^-18
  localparam int unsigned FFT_FWD_SHIFT = 15;  // twiddle product, with the stage halving
  localparam int unsigned FFT_INV_SHIFT = 14;  // twiddle product, no halving
  localparam int unsigned CAL_SHIFT = 14;
  localparam int unsigned BWE_SHIFT = WGT_BIAS;  // products scaled by 2^EXP to 2^-18
  localparam int unsigned SFB_SHIFT = 18;  // 2^-33 products to 2^-15

  // TABLE PORT
  localparam int unsigned TBL_AW = 17;  // state table needs bin, row, column and word
  localparam int unsigned TBL_DW = 32;
  typedef enum logic [2:0] {
    TBL_AFB_PROTO = 3'd0,
    TBL_SFB_PROTO = 3'd1,
    TBL_CAL = 3'd2,
    TBL_WEIGHT = 3'd3,
    TBL_DELAY = 3'd4,
    TBL_STATE = 3'd5
  } ib_tbl_id_e;

  // WEIGHT READ LATENCY
  localparam int unsigned WST_RD_LAT = 2;  // read request to merged word

  // SAMPLE TYPES
  typedef struct packed {
    logic signed [IN_W-1:0] im;
    logic signed [IN_W-1:0] re;
  } ib_in_t;

  typedef struct packed {
    logic signed [DP_W-1:0] im;
    logic signed [DP_W-1:0] re;
  } ib_dp_t;

  typedef struct packed {
    logic signed [CAL_W-1:0] im;
    logic signed [CAL_W-1:0] re;
  } ib_cal_t;

  typedef struct packed {
    logic [WGT_EXP_W-1:0]      exp;
    logic signed [WGT_M_W-1:0] im;
    logic signed [WGT_M_W-1:0] re;
  } ib_wgt_t;

  typedef struct packed {
    logic signed [OUT_W-1:0] im;
    logic signed [OUT_W-1:0] re;
  } ib_out_t;

  typedef ib_dp_t [1:0] ib_pair_t;  // [0] index p, [1] index p + K/2

  // TRAINING ARRAY AND STATE STORE
  function automatic int unsigned trn_elem_limit();
    trn_elem_limit = 2;
    for (int unsigned n = 2; n <= ELEM_MAX; n++) begin
      if (K_MAX * n * (n + 1) / 2 <= STATE_ENTRIES_MAX) trn_elem_limit = n;
    end
  endfunction

  localparam int unsigned CHAINS = 2;  // chain c trains the bins of parity c
  localparam int unsigned CHAIN_PES = ELEM_MAX / 2;  // PE i holds rows i and N-1-i
  localparam int unsigned PES = CHAINS * CHAIN_PES;
  localparam int unsigned CBIN_MAX = K_MAX / CHAINS;  // bins of one chain
  localparam int unsigned CBIN_W = $clog2(CBIN_MAX);
  localparam int unsigned PE_W = $clog2(CHAIN_PES);
  localparam int unsigned TRN_ELEM_MAX = trn_elem_limit();  // largest N that trains at K_MAX
  localparam int unsigned TRN_ROWS_MAX = K_MAX * TRN_ELEM_MAX;
  localparam int unsigned TRN_RD_LAT = 2;  // training buffer read to data
  localparam int unsigned TST_RD_LAT = 2;  // state bank read to data
  localparam int unsigned TST_ADM_LAT = 3;  // admission request to shift and exponent

  localparam int unsigned SGR_X_W = 27;  // stream parts, LSB 2^-18
  localparam int unsigned SGR_U_W = 29;  // u parts
  localparam int unsigned SGR_U_FRAC = 20;  // u LSB 2^-20
  localparam int unsigned SGR_D_W = 38;  // d and trace, LSB 2^-36 in the bin's scale
  localparam int unsigned SGR_HEAD = SGR_D_W - 2;  // renormalization target bit length
  localparam int unsigned SGR_UP_GAP = 8;  // low watermark below the target
  localparam int unsigned PF_M_W = 18;  // PE float mantissa
  localparam int unsigned PF_E_W = 8;  // stored q exponent, signed
  localparam int unsigned PF_W_INF = 40;  // a row weight 1/g at or above 2^40 reads as absorbed
  localparam int unsigned NRG_W = 44;  // row energy, LSB 2^-36
  localparam int unsigned EXP_W = 6;  // block exponent, signed
  localparam int signed EXP_MIN = -32;
  localparam int signed EXP_MAX = 31;
  localparam int unsigned SHIFT_W = 7;  // renormalization shift, signed
  localparam int unsigned LAMBDA_W = 16;
  localparam int unsigned TST_DEPTH_D = 2 * CBIN_MAX;  // d entries of one PE
  localparam int unsigned TST_DEPTH_U = CBIN_MAX * (TRN_ELEM_MAX - 1);  // u entries of one PE
  localparam int unsigned TST_DAW = $clog2(TST_DEPTH_D);
  localparam int unsigned TST_UAW = $clog2(TST_DEPTH_U);

  typedef struct packed {
    logic signed [PF_E_W-1:0] exp;
    logic [PF_M_W-1:0]        man;  // zero, or normalized with the top bit set
  } ib_pf_t;

  typedef struct packed {
    logic signed [SGR_U_W-1:0] im;
    logic signed [SGR_U_W-1:0] re;
  } ib_u_t;

  typedef struct packed {
    ib_pf_t              q;  // 1/d, zero when d is zero
    logic [SGR_D_W-1:0]  d;
  } ib_dq_t;

  // Row offer from the training buffer, one per chain
  typedef struct packed {
    logic                 gen;  // mode generation of the buffered frame
    logic [CBIN_MAX-1:0]  avail;  // local bins with a row not yet taken
  } ib_trn_offer_t;

  // Row read return, one element a beat
  typedef struct packed {
    logic [NRG_W-1:0] energy;  // row energy of the bin read
    ib_dp_t           x;
  } ib_trn_elem_t;

  // Admission request to the state store, one per chain
  typedef struct packed {
    logic [LAMBDA_W-1:0] lambda;  // LAMBDA sampled for this row
    logic [NRG_W-1:0]    energy;
    logic [CBIN_W-1:0]   bin;  // local bin of the chain
  } ib_adm_req_t;

  // Admission answer of the state store
  typedef struct packed {
    logic signed [SHIFT_W-1:0] shift;  // positive shifts the bin down
    logic signed [EXP_W-1:0]   exp;  // block exponent after the shift
  } ib_adm_t;


  // STEERING, LOADING AND SCHEDULER
  localparam int unsigned SCAN_DIRS = 256;
  localparam int unsigned DELAY_ROWS = BEAM_MAX + SCAN_DIRS;  // beam sets, then scan directions
  localparam int unsigned DROW_W = $clog2(DELAY_ROWS);
  localparam int unsigned DELAY_W = 24;  // tau in input sample periods, signed, LSB 2^-16
  localparam int unsigned DELAY_FRAC = 16;
  localparam int unsigned FCFS_W = 32;  // f_c / Fs, signed, LSB 2^-24
  localparam int unsigned FCFS_FRAC = 24;
  localparam int unsigned STG_W = 18;  // steering parts, LSB 2^-16
  localparam int unsigned STG_FRAC = 16;
  localparam int unsigned STG_LAT = 8;  // steering request to value
  localparam int unsigned EPS_W = 16;  // loading over the trace per element, LSB 2^-16
  localparam int unsigned FLOOR_W = 16;  // loading floor, LSB 2^-36
  localparam int unsigned UPD_W = 16;  // update period in frames

  // SPECTRUM SCAN AND DUMPS
  localparam int unsigned DIR_W = $clog2(SCAN_DIRS);
  localparam int unsigned SCN_GROUP_BINS = 16;  // bins of one scan group, both chains
  localparam int unsigned SCN_CREDITS = 32;  // scan results in flight or held, two directions
  localparam int unsigned SCN_PERIOD_W = 8;  // update boundaries between scheduled scans
  localparam int unsigned JOB_AW = 28;  // beat address, byte address bits 31:4
  localparam int unsigned F32_W = 32;

  // Control to scan unit, sampled at the start
  typedef struct packed {
    logic [KLOG_W-1:0] k_log2;
    logic [DIR_W-1:0]  last_dir;  // D - 1
    logic              sum_bins;  // sum the bins of each direction
    logic [JOB_AW-1:0] base;
  } ib_scn_cfg_t;

  typedef struct packed {
    logic signed [STG_W-1:0] im;
    logic signed [STG_W-1:0] re;
  } ib_stg_t;

  // Steering request: one element of one delay row, for local bin b of both
  // chains (bins 2b and 2b + 1)
  typedef struct packed {
    logic [KLOG_W-1:0] k_log2;  // bin count of the mode solved
    logic [DROW_W-1:0] row;
    logic [ELEM_W-1:0] elem;
    logic [CBIN_W-1:0] bin;
  } ib_stg_req_t;

  // MODE
  typedef struct packed {
    logic                train_en;
    logic [PERIOD_W-1:0] r_decim;   // 1..PERIOD_MAX
    logic [PERIOD_W-1:0] p_period;  // 1..PERIOD_MAX
    logic [MCNT_W-1:0]   m_beams;   // 1..BEAM_MAX
    logic [KLOG_W-1:0]   k_log2;    // KLOG_MIN..KLOG_MAX
    logic [NCNT_W-1:0]   n_elem;    // 2..ELEM_MAX
    logic                tbl_sel;   // table bank read by frames of this mode
  } ib_mode_t;

  // IN-BAND FRAME TAG
  typedef struct packed {
    logic sof;     // first beat of an analysis frame
    logic gen;     // mode generation
    logic commit;  // weight commit rides this frame
    logic rot;     // frame index even since mode start, so the halves swap
  } ib_tag_t;

  // INGRESS TO ANALYSIS: one column a beat
  typedef struct packed {
    ib_tag_t              tag;      // tag.sof on column 0 of the frame's first snapshot
    logic [SLOT_W-1:0]    slot;     // column index in the snapshot
    logic                 last;     // last column of the snapshot
    logic [LANES-1:0]     lane_en;  // lanes that carry an element in this column
  } ib_col_t;

  // ANALYSIS, FFT AND CALIBRATION: one pair a beat, one element block of K/2 beats
  typedef struct packed {
    ib_tag_t              tag;      // tag.sof on the first block of a frame
    logic [SLOT_W-1:0]    slot;
    logic [LANES-1:0]     lane_en;
  } ib_blk_t;

  // CORNER TURN TO BEAM WEIGHTING: one column of a bin pair a beat
  typedef struct packed {
    ib_tag_t              tag;      // tag.sof on the first beat of a frame
    logic [PAIR_W-1:0]    pair;
    logic [SLOT_W-1:0]    slot;
    logic                 last;     // last column of this pair
    logic [LANES-1:0]     lane_en;
  } ib_ctb_t;

  // BEAM WEIGHTING TO SYNTHESIS: one bin pair of every beam a beat
  typedef struct packed {
    ib_tag_t              tag;      // tag.sof on pair 0
    logic [PAIR_W-1:0]    pair;
    logic                 last;     // last pair of the frame
  } ib_bpr_t;

  // SYNTHESIS TO EGRESS: one output sample of every beam a beat
  typedef struct packed {
    logic                 sof;      // first sample of an output frame
    logic                 gen;      // mode generation of the sample
  } ib_osm_t;

  // TABLE PORT
  typedef struct packed {
    logic                 wr;
    logic                 rd;
    ib_tbl_id_e           id;
    logic                 bank;     // shadow bank for prototypes and calibration
    logic [TBL_AW-1:0]    addr;
    logic [TBL_DW-1:0]    data;
  } ib_tbl_req_t;

  typedef struct packed {
    logic                 ack;
    logic                 err;
    logic [TBL_DW-1:0]    data;
  } ib_tbl_rsp_t;

  // HELPERS
  function automatic logic [NCNT_W-1:0] slots_of(input logic [NCNT_W-1:0] n_elem);
    slots_of = NCNT_W'((n_elem + NCNT_W'(3)) >> 2);
  endfunction

  function automatic logic [LANES-1:0] lanes_of(input logic [NCNT_W-1:0] n_elem,
                                                input logic [SLOT_W-1:0] slot);
    logic [NCNT_W+1:0] base;
    for (int lane = 0; lane < LANES; lane++) begin
      base = (NCNT_W + 2)'(slot) * (NCNT_W + 2)'(4) + (NCNT_W + 2)'(lane);
      lanes_of[lane] = base < (NCNT_W + 2)'(n_elem);
    end
  endfunction

endpackage
