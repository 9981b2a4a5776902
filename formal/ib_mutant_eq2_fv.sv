// Changed lines of the second campaign's equivalent mutants against their originals.
module ib_mutant_eq2_fv
  import ib_pkg::*;
  import ib_axw_pkg::*;
#(
    // Widths as ib_afb_ctrl, ib_afb_lane and ib_afb_wr declare them
    localparam int unsigned BANKS   = 2 * TAPS,
    localparam int unsigned BANK_W  = $clog2(BANKS),
    localparam int unsigned HIST_AW = $clog2(512),
    localparam int unsigned PROD_W  = IN_W + COEF_W,
    localparam int unsigned SUM_W   = PROD_W + $clog2(TAPS)
) (
    input logic clk,

    // HOST READ FLAG (M088)
    input logic table_rd,
    input logic table_wr,

    // BANK LOOP (M089)
    input logic [BANK_W-1:0] desc_bank,
    input logic [BANK_W-1:0] desc_age,
    input logic [HIST_AW-1:1] rbase[BANKS],
    input logic [HIST_AW-1:1] row_offset,
    input logic [BANK_W-1:0] pbank,
    input logic [1:0] rotate,

    // LANE LOOPS (M090, M091)
    input logic active,
    input logic [LANES-1:0] lane_en,
    input logic [1:0] beat_low,
    input logic [BANKS-1:0] gate_in,
    input logic [LANES-1:0][1:0] take_in,

    // ROUNDING BIAS (M093)
    input logic signed [SUM_W-1:0] value,

    // BANK STROBE (M096)
    input logic [BANK_W-1:0] bank_q,

    // CHUNK OFFSET STEP (M099)
    input logic [AXW_CHUNK_W-1:0] read_lo_q,

    // BIT REVERSAL (M162)
    input logic [PAIR_W-1:0] pair,

    // REORDER BASE STEP (M164)
    input logic [KLOG_W-1:0] wr_k_log2,

    // PROTOTYPE READ ENABLE (M196)
    input logic engine_rd,
    input logic host_hit,
    input logic host_wr_q,

    // TAKEN BIN LOOP (M283)
    input logic [CHAINS-1:0][CBIN_MAX-1:0] avail_in,
    input logic [CHAINS-1:0] take,
    input logic [CHAINS-1:0][CBIN_W-1:0] take_bin,

    // ENERGY SQUARE (M288)
    input logic signed [2*DP_W-DP_W/2-1:0] square_high,
    input logic signed [DP_W/2+DP_W:0] square_low,

    // TRACE SATURATION (M292)
    input logic [$clog2(SGR_D_W+1)-1:0] trace_len,
    input logic [SHIFT_W-2:0] up_amount,

    // FIRST RESERVE COUNT (M213)
    input logic solve_back,
    input logic [NCNT_W-1:0] reserve_n
);

  // HOST READ FLAG
  // The register path never raises rd and wr together (ib_ctrl_chk), and a
  // request is taken only with one of them.
  always_comb begin
    if ((table_rd || table_wr) && !(table_rd && table_wr)) begin
      a_m088_equal : assert ((table_rd && !table_wr) == (table_rd || !table_wr));
    end
  end

  // BANK LOOP
  function automatic logic [BANK_W-1:0] rotl(input logic [BANK_W-1:0] value,
                                             input logic [1:0] amount);
    rotl = (value << amount) | (value >> (BANK_W'(BANK_W) - BANK_W'(amount)));
  endfunction

  logic [BANKS-1:0][HIST_AW-1:1] hist_gold;
  logic [BANKS-1:0] gate_gold;
  logic [BANKS-1:0][BANK_W-1:0] sel_gold;
  logic [BANKS-1:0][HIST_AW-1:1] hist_mutant;
  logic [BANKS-1:0] gate_mutant;
  logic [BANKS-1:0][BANK_W-1:0] sel_mutant;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [BANK_W-1:0] distance;
      logic [BANK_W-1:0] branch;
      distance = desc_bank - BANK_W'(bank);
      branch = ~distance;
      hist_gold[bank] = rbase[bank] + row_offset;
      gate_gold[bank] = distance > desc_age;
      sel_gold[bank] = pbank ^ rotl(branch, rotate);
    end
  end

  always_comb begin
    for (int bank = 0; bank <= BANKS; bank++) begin
      logic [BANK_W-1:0] distance;
      logic [BANK_W-1:0] branch;
      distance = desc_bank - BANK_W'(bank);
      branch = ~distance;
      hist_mutant[bank] = rbase[bank] + row_offset;
      gate_mutant[bank] = distance > desc_age;
      sel_mutant[bank] = pbank ^ rotl(branch, rotate);
    end
  end

  always_comb begin
    a_m089_hist : assert (hist_gold == hist_mutant);
    a_m089_gate : assert (gate_gold == gate_mutant);
    a_m089_sel : assert (sel_gold == sel_mutant);
  end

  // LANE LOOPS
  logic [LANES-1:0][1:0] take_gold;
  logic [LANES-1:0][1:0] take_mutant;
  logic [LANES-1:0][BANKS-1:0][1:0] lane_take_gold;
  logic [LANES-1:0][BANKS-1:0][1:0] lane_take_mutant;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      take_gold[lane] = (active && lane_en[lane]) ? {beat_low[0], !beat_low[0]} : 2'b00;
    end
  end

  always_comb begin
    for (int lane = 0; lane <= LANES; lane++) begin
      take_mutant[lane] = (active && lane_en[lane]) ? {beat_low[0], !beat_low[0]} : 2'b00;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        lane_take_gold[lane][bank] = gate_in[bank] ? 2'b00 : take_in[lane];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane <= LANES; lane++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        lane_take_mutant[lane][bank] = gate_in[bank] ? 2'b00 : take_in[lane];
      end
    end
  end

  always_comb begin
    a_m090_equal : assert (take_gold == take_mutant);
    a_m091_equal : assert (lane_take_gold == lane_take_mutant);
  end

  // ROUNDING BIAS
  logic signed [SUM_W-1:0] biased_gold;
  logic signed [SUM_W-1:0] biased_mutant;

  assign biased_gold   = value + SUM_W'(1 << (AFB_SHIFT - 1));
  assign biased_mutant = value + (SUM_W - 1)'(1 << (AFB_SHIFT - 1));

  always_comb begin
    a_m093_equal : assert (biased_gold == biased_mutant);
  end

  // BANK STROBE
  logic [BANKS-1:0] strobe_gold;
  logic [BANKS-1:0] strobe_mutant;

  assign strobe_gold   = BANKS'(1) << bank_q;
  assign strobe_mutant = (BANKS - 1)'(1) << bank_q;

  always_comb begin
    a_m096_equal : assert (strobe_gold == strobe_mutant);
  end

  // CHUNK OFFSET STEP
  logic [AXW_CHUNK_W-1:0] read_lo_gold;
  logic [AXW_CHUNK_W-1:0] read_lo_mutant;

  assign read_lo_gold   = read_lo_q + AXW_CHUNK_W'(1);
  assign read_lo_mutant = read_lo_q + (AXW_CHUNK_W - 1)'(1);

  always_comb begin
    a_m099_equal : assert (read_lo_gold == read_lo_mutant);
  end

  // BIT REVERSAL
  logic [PAIR_W-1:0] reverse_gold;
  logic [PAIR_W-1:0] reverse_mutant;

  always_comb begin
    for (int bit_index = 0; bit_index < PAIR_W; bit_index++) begin
      reverse_gold[bit_index] = pair[PAIR_W-1-bit_index];
    end
  end

  always_comb begin
    for (int bit_index = 0; bit_index <= PAIR_W; bit_index++) begin
      reverse_mutant[bit_index] = pair[PAIR_W-1-bit_index];
    end
  end

  always_comb begin
    a_m162_equal : assert (reverse_gold == reverse_mutant);
  end

  // REORDER BASE STEP
  localparam int unsigned ROB_AW = $clog2(2 * HALF_MAX);

  function automatic logic [PAIR_W-1:0] last_pair(input logic [KLOG_W-1:0] k_log2);
    last_pair = PAIR_W'((HALF_MAX >> (KLOG_W'(KLOG_MAX) - k_log2)) - 1);
  endfunction

  logic [ROB_AW-1:0] step_gold;
  logic [ROB_AW-1:0] step_mutant;

  assign step_gold   = ROB_AW'(last_pair(wr_k_log2)) + ROB_AW'(1);
  assign step_mutant = (ROB_AW - 1)'(last_pair(wr_k_log2)) + ROB_AW'(1);

  always_comb begin
    a_m164_equal : assert (step_gold == step_mutant);
  end

  // PROTOTYPE READ ENABLE
  // The mutant reads in every clock the original reads, at the same address,
  // and each reader samples the word only in the clock after its own read.
  always_comb begin
    if (engine_rd || (host_hit && !host_wr_q)) begin
      a_m196_superset : assert (engine_rd || (host_hit || !host_wr_q));
    end
  end

  // TAKEN BIN LOOP
  logic [CHAINS-1:0][CBIN_MAX-1:0] avail_gold;
  logic [CHAINS-1:0][CBIN_MAX-1:0] avail_mutant;

  always_comb begin
    avail_gold = avail_in;
    for (int chain = 0; chain < CHAINS; chain++) begin
      if (take[chain]) begin
        avail_gold[chain][take_bin[chain]] = 1'b0;
      end
    end
  end

  always_comb begin
    avail_mutant = avail_in;
    for (int chain = 0; chain <= CHAINS; chain++) begin
      if (take[chain]) begin
        avail_mutant[chain][take_bin[chain]] = 1'b0;
      end
    end
  end

  always_comb begin
    a_m283_equal : assert (avail_gold == avail_mutant);
  end

  // ENERGY SQUARE
  localparam int unsigned SPLIT = DP_W / 2;
  localparam int unsigned SQ_W = 2 * DP_W - 1;

  logic [SQ_W-1:0] square_gold;
  logic [SQ_W-1:0] square_mutant;

  assign square_gold   = SQ_W'(((SQ_W + 1)'(square_high) <<< SPLIT) + (SQ_W + 1)'(square_low));
  assign square_mutant = SQ_W'(((SQ_W - 1)'(square_high) <<< SPLIT) + (SQ_W + 1)'(square_low));

  always_comb begin
    a_m288_equal : assert (square_gold == square_mutant);
  end

  // TRACE SATURATION
  localparam int unsigned TOP_W = 7;

  logic sat_gold;
  logic sat_mutant;

  assign sat_gold   = (TOP_W'(trace_len) + TOP_W'(up_amount)) > TOP_W'(SGR_D_W);
  assign sat_mutant = ((TOP_W - 1)'(trace_len) + TOP_W'(up_amount)) > TOP_W'(SGR_D_W);

  always_comb begin
    a_m292_equal : assert (sat_gold == sat_mutant);
  end

  // FIRST RESERVE COUNT
  // The count is zero or the mode's element count of at most 16, which the
  // 5-bit wire of the mutant still holds.
  localparam int unsigned QCNT_W = $clog2(2 * ELEM_MAX + 1);

  logic [QCNT_W-1:0] reserve_gold;
  logic [QCNT_W-2:0] reserve_mutant;

  assign reserve_gold   = solve_back ? '0 : QCNT_W'(reserve_n);
  assign reserve_mutant = solve_back ? '0 : QCNT_W'(reserve_n);

  always_comb begin
    if (reserve_n <= NCNT_W'(ELEM_MAX)) begin
      a_m213_equal : assert (reserve_gold == QCNT_W'(reserve_mutant));
    end
  end

endmodule
