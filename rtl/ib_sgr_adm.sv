// Row admission of one chain: bin choice, busy flags, row table and row reads.
module ib_sgr_adm
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    parameter int unsigned PE_COUNT = CHAIN_PES
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // MODE AND ROW PARAMETERS
    input logic       [  NCNT_W-1:0] n_elem,
    input logic       [  KLOG_W-1:0] k_log2,
    input logic                      admit_enable,
    input logic       [LAMBDA_W-1:0] lambda,
    input ib_sgr_pf_t                linv,

    // SOLVE ROWS, offered in place of the training buffer while held
    input logic        solve_mode,
    input ib_sgr_row_t solve_row,
    input ib_sgr_w_t   solve_weight,
    input ib_sgr_x_t   solve_x,       // element read, in place of the buffer's

    // TRAINING BUFFER
    input  logic         [CBIN_MAX-1:0] avail,
    output logic                        take,
    output logic         [  CBIN_W-1:0] take_bin,
    output logic                        rd_en,
    output logic         [  CBIN_W-1:0] rd_bin,
    output logic         [  ELEM_W-1:0] rd_elem,
    input  ib_trn_elem_t                rd_data,

    // ADMISSION TO THE STATE STORE
    output logic        adm_valid,
    output ib_adm_req_t adm_req,
    input  ib_adm_t     adm,

    // FORWARD QUEUE OF PE 0
    input  logic      [QCNT_W-1:0] first_room,
    output logic                   first_reserve_valid,
    output logic      [QCNT_W-1:0] first_reserve_count,
    output logic                   first_announce_valid,
    output logic      [ ROW_W-1:0] first_announce_tag,
    output logic                   first_push_valid,
    output ib_sgr_x_t              first_push_data,

    // ROW TABLE
    output logic        [    ROWS-1:0][ CBIN_W-1:0] row_bins,
    output logic        [    ROWS-1:0][UADDR_W-1:0] row_ubases,
    output logic        [    ROWS-1:0][ WC_UAW-1:0] row_cbases,
    output ib_sgr_row_t [    ROWS-1:0]              rows,
    output ib_sgr_w_t   [    ROWS-1:0]              weights,
    input  logic        [PE_COUNT-1:0]              w_wr_valid,
    input  logic        [PE_COUNT-1:0][  ROW_W-1:0] w_wr_tag,
    input  ib_sgr_w_t   [PE_COUNT-1:0]              w_wr_value,

    // RETIRE
    input  logic              retire_valid,
    input  logic [ ROW_W-1:0] retire_tag,
    output logic              retire,
    output logic [CBIN_W-1:0] retire_bin,
    output logic              idle
);

  localparam int unsigned PACE_W = NCNT_W + 1;

  // The first forward visit is announced so that PE 0, deciding READ_LEAD
  // clocks ahead, pops the head the clock it arrives.
  if (READ_LEAD > TRN_RD_LAT + 2) begin : g_lead_check
    $error("row reads return too late for the first visit's schedule");
  end
  if (SHIFT_AT < TST_ADM_LAT + 1) begin : g_shift_check
    $error("admission answer arrives after the first visit reads its shift");
  end

  function automatic logic [CBIN_W-1:0] lowest_bin(input logic [CBIN_MAX-1:0] bits);
    lowest_bin = '0;
    for (int index = CBIN_MAX - 1; index >= 0; index--) begin
      if (bits[index]) lowest_bin = CBIN_W'(index);
    end
  endfunction

  function automatic logic [ROW_W-1:0] lowest_row(input logic [ROWS-1:0] bits);
    lowest_row = '0;
    for (int index = ROWS - 1; index >= 0; index--) begin
      if (bits[index]) lowest_row = ROW_W'(index);
    end
  endfunction

  // BIN CHOICE
  // Round robin over the bins on offer that are idle: the first eligible bin
  // at or after the pointer, checked again at the take. The offer arrives
  // late in the clock, so the eligible bins are registered first and
  // searched in the next clock. The row pacing covers the extra clock
  // before a take shows in the busy flags and the pointer.
  logic [CBIN_MAX-1:0] busy_q;
  logic [CBIN_MAX-1:0] range_mask;
  logic [CBIN_MAX-1:0] eligible;
  logic [CBIN_MAX-1:0] eligible_q;
  logic [CBIN_MAX-1:0] upper;
  logic [CBIN_W-1:0] pointer_q;
  logic [CBIN_W-1:0] candidate_q;
  logic candidate_valid_q;

  always_comb begin
    for (int bin = 0; bin < CBIN_MAX; bin++) begin
      range_mask[bin] = (bin >> (k_log2 - KLOG_W'(1))) == 0;
    end
  end

  // At N = 2 the next take comes 2 + GAP clocks after a take, and the
  // choice needs three to see it.
  if (2 + ROW_GAP < 3 || 2 + SOLVE_GAP < 3) begin : g_pace_check
    $error("row pacing is shorter than the bin choice");
  end

  assign eligible = avail & ~busy_q & range_mask;
  assign upper = eligible_q & ({CBIN_MAX{1'b1}} << pointer_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_q <= '0;
      candidate_valid_q <= 1'b0;
    end else if (clear) begin
      eligible_q <= '0;
      candidate_valid_q <= 1'b0;
    end else begin
      eligible_q <= eligible;
      candidate_valid_q <= eligible_q != '0;
    end
  end

  always_ff @(posedge clk) begin
    candidate_q <= lowest_bin((upper != '0) ? upper : eligible_q);
  end

  // TAKE
  logic [ROWS-1:0] used_q;
  logic [PACE_W-1:0] pace_q;
  logic [ROW_W-1:0] free_tag;
  logic admit;
  logic [UADDR_W-1:0] ubase;
  logic [WC_UAW-1:0] cbase;
  logic solve_back;

  assign free_tag = lowest_row(~used_q);
  assign admit = candidate_valid_q && avail[candidate_q] && !busy_q[candidate_q]
      && pace_q == '0 && admit_enable && ~used_q != '0
      && first_room >= QCNT_W'(n_elem);
  assign ubase = UADDR_W'(candidate_q) * UADDR_W'(n_elem - NCNT_W'(1));
  assign cbase = WC_UAW'(candidate_q[SLOT_WC_W-1:0]) * WC_UAW'(n_elem - NCNT_W'(1));
  assign solve_back = solve_mode && solve_row.kind == KIND_BACK;

  // Solve rows of several beams of a bin read the same working copy and
  // write none, so they wait for an idle bin but do not make it busy. Only
  // training and loading rows hold the busy flag.
  logic shared;
  logic retire_shared;

  assign shared = solve_mode && (solve_row.kind == KIND_FORWARD || solve_row.kind == KIND_BACK);
  assign retire_shared = rows[retire_tag].kind == KIND_FORWARD
      || rows[retire_tag].kind == KIND_BACK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      used_q <= '0;
      pace_q <= '0;
      pointer_q <= '0;
      take <= 1'b0;
    end else if (clear) begin
      busy_q <= '0;
      used_q <= '0;
      pace_q <= '0;
      pointer_q <= '0;
      take <= 1'b0;
    end else begin
      take <= admit;
      if (admit) begin
        busy_q[candidate_q] <= !shared;
        used_q[free_tag] <= 1'b1;
        pace_q <= PACE_W'(n_elem) + PACE_W'((solve_mode ? SOLVE_GAP : ROW_GAP) - 1);
        pointer_q <= candidate_q + CBIN_W'(1);
      end else if (pace_q != '0) begin
        pace_q <= pace_q - PACE_W'(1);
      end
      if (retire) begin
        if (!retire_shared) busy_q[retire_bin] <= 1'b0;
        used_q[retire_tag] <= 1'b0;
      end
    end
  end

  logic [ROW_W-1:0] take_tag_q;
  logic take_solve_q;
  logic take_back_q;

  always_ff @(posedge clk) begin
    if (admit) begin
      take_bin <= candidate_q;
      take_tag_q <= free_tag;
      take_solve_q <= solve_mode;
      take_back_q <= solve_back;
    end
  end

  // A backward solve row enters with no elements: its first visit only
  // appends.
  assign first_reserve_valid  = admit;
  assign first_reserve_count  = solve_back ? '0 : QCNT_W'(n_elem);
  assign first_announce_valid = admit;
  assign first_announce_tag   = free_tag;

  // ROW READS
  logic [NCNT_W-1:0] rd_left_q;
  logic [ ROW_W-1:0] rd_tag_q;
  logic              rd_solve_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en <= 1'b0;
      rd_left_q <= '0;
    end else if (clear) begin
      rd_en <= 1'b0;
      rd_left_q <= '0;
    end else if (take && !take_back_q) begin
      rd_en <= 1'b1;
      rd_left_q <= n_elem - NCNT_W'(1);
    end else if (rd_left_q != '0) begin
      rd_left_q <= rd_left_q - NCNT_W'(1);
    end else begin
      rd_en <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      rd_bin <= take_bin;
      rd_elem <= '0;
      rd_tag_q <= take_tag_q;
      rd_solve_q <= take_solve_q;
    end else if (rd_en) begin
      rd_elem <= rd_elem + ELEM_W'(1);
    end
  end

  // ROW DATA TO PE 0 AND ADMISSION REQUEST
  logic [TRN_RD_LAT-1:0] return_q;
  logic [TRN_RD_LAT-1:0] return_first_q;
  logic [ROW_W-1:0] return_tag_q[TRN_RD_LAT];
  logic [TST_ADM_LAT-1:0] answer_q;
  logic [ROW_W-1:0] answer_tag_q[TST_ADM_LAT];
  logic [ROW_W-1:0] adm_tag_q;
  logic [TRN_RD_LAT-1:0] return_solve_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_q  <= '0;
      answer_q  <= '0;
      adm_valid <= 1'b0;
    end else if (clear) begin
      return_q  <= '0;
      answer_q  <= '0;
      adm_valid <= 1'b0;
    end else begin
      return_q <= {return_q[TRN_RD_LAT-2:0], rd_en};
      adm_valid <= return_q[TRN_RD_LAT-1] && return_first_q[TRN_RD_LAT-1]
          && !return_solve_q[TRN_RD_LAT-1];
      answer_q <= {answer_q[TST_ADM_LAT-2:0], adm_valid};
    end
  end

  always_ff @(posedge clk) begin
    return_first_q[0] <= rd_elem == '0;
    return_tag_q[0]   <= rd_tag_q;
    return_solve_q[0] <= rd_solve_q;
    for (int stage = 1; stage < TRN_RD_LAT; stage++) begin
      return_first_q[stage] <= return_first_q[stage-1];
      return_tag_q[stage]   <= return_tag_q[stage-1];
      return_solve_q[stage] <= return_solve_q[stage-1];
    end
    if (return_q[TRN_RD_LAT-1] && return_first_q[TRN_RD_LAT-1]) begin
      adm_req.lambda <= LAMBDA_W'(rows[return_tag_q[TRN_RD_LAT-1]].lambda);
      adm_req.energy <= rd_data.energy;
      adm_req.bin <= row_bins[return_tag_q[TRN_RD_LAT-1]];
      adm_tag_q <= return_tag_q[TRN_RD_LAT-1];
    end
    answer_tag_q[0] <= adm_tag_q;
    for (int stage = 1; stage < TST_ADM_LAT; stage++) begin
      answer_tag_q[stage] <= answer_tag_q[stage-1];
    end
  end

  assign first_push_valid = return_q[TRN_RD_LAT-1];

  always_comb begin
    if (return_solve_q[TRN_RD_LAT-1]) begin
      first_push_data = solve_x;
    end else begin
      first_push_data.re = SGR_X_W'(rd_data.x.re);
      first_push_data.im = SGR_X_W'(rd_data.x.im);
    end
  end

  // ROW TABLE
  logic [ROWS-1:0][CBIN_W-1:0] bins_q;
  logic [ROWS-1:0][UADDR_W-1:0] ubases_q;
  logic [ROWS-1:0][WC_UAW-1:0] cbases_q;
  ib_sgr_row_t [ROWS-1:0] rows_q;
  ib_sgr_w_t [ROWS-1:0] weights_q;

  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS; row++) begin
      if (admit && free_tag == ROW_W'(row)) begin
        bins_q[row]   <= candidate_q;
        ubases_q[row] <= ubase;
        cbases_q[row] <= cbase;
        if (solve_mode) begin
          rows_q[row] <= solve_row;
          weights_q[row] <= solve_weight;
        end else begin
          rows_q[row].kind <= KIND_TRAIN;
          rows_q[row].stored <= 1'b0;
          rows_q[row].beam <= '0;
          rows_q[row].lambda <= (LAMBDA_W + 1)'(lambda);
          rows_q[row].linv <= linv;
          weights_q[row] <= '{absorbed: 1'b0, value: PF_ONE};
        end
      end
      if (answer_q[TST_ADM_LAT-1] && answer_tag_q[TST_ADM_LAT-1] == ROW_W'(row)) begin
        rows_q[row].shift <= adm.shift;
        rows_q[row].exp   <= adm.exp;
      end
      for (int pe = 0; pe < PE_COUNT; pe++) begin
        if (w_wr_valid[pe] && w_wr_tag[pe] == ROW_W'(row)) begin
          weights_q[row] <= w_wr_value[pe];
        end
      end
    end
  end

  assign row_bins = bins_q;
  assign row_ubases = ubases_q;
  assign row_cbases = cbases_q;
  assign rows = rows_q;
  assign weights = weights_q;

  // RETIRE
  assign retire = retire_valid;
  assign retire_bin = bins_q[retire_tag];
  assign idle = used_q == '0;

endmodule
