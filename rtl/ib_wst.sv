// Double-banked weight store with per-beam generation, commit and lock.
module ib_wst
  import ib_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_dp_clear,

    // Weights have one bank per beam, so the request's bank bit and the mode
    // fields beyond N, K and M are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ib_tbl_req_t ctrl_tbl_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output ib_tbl_rsp_t wst_ctrl_tbl_rsp,

    input  logic                    ctrl_wst_prepare,
    input  logic                    ctrl_wst_commit,
    input  logic     [BEAM_MAX-1:0] ctrl_wst_commit_mask,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ib_mode_t                ctrl_wst_layout,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [BEAM_MAX-1:0] ctrl_wst_freeze,
    input  logic     [BEAM_MAX-1:0] ctrl_wst_override,
    output logic     [BEAM_MAX-1:0] wst_ctrl_ready,
    output logic     [BEAM_MAX-1:0] wst_ctrl_valid,
    output logic     [BEAM_MAX-1:0] wst_ctrl_gen,
    output logic                    wst_ctrl_layout_ready,
    output logic                    wst_ctrl_commit_seen,
    input  logic                    ctrl_wst_abort,
    input  logic                    ctrl_wst_first_new,
    output logic     [BEAM_MAX-1:0] wst_ctrl_locked,
    output logic                    wst_ctrl_slv_busy,

    input  logic                   slv_wst_wr_valid,
    output logic                   wst_slv_wr_ready,
    input  logic    [  BEAM_W-1:0] slv_wst_wr_beam,
    input  logic    [   BIN_W-1:0] slv_wst_wr_bin,
    input  logic    [  ELEM_W-1:0] slv_wst_wr_elem,
    input  ib_wgt_t                slv_wst_wr_data,
    input  logic                   slv_wst_done,
    input  logic    [BEAM_MAX-1:0] slv_wst_done_mask,

    input  logic                               bwe_wst_rd_en,
    input  logic    [ WORD_AW-1:0]             bwe_wst_rd_addr,
    input  logic    [    MACS-1:0][BEAM_W-1:0] bwe_wst_rd_beam,
    output ib_wgt_t [    MACS-1:0]             wst_bwe_rd_data,
    input  logic                               bwe_wst_frame,
    input  logic                               bwe_wst_commit,
    input  logic                               bwe_wst_mode_change,
    output logic    [BEAM_MAX-1:0]             wst_bwe_gen,
    output logic    [BEAM_MAX-1:0]             wst_bwe_valid
);

  localparam int unsigned SLOT_AW = $clog2(MACS);
  localparam int unsigned QM_W = BIN_W + BEAM_W;  // q M + b, below 1,024
  localparam int unsigned SLV_DEPTH = 4;  // solver writes from acceptance to the RAM
  localparam int unsigned SLV_OCC_W = $clog2(SLV_DEPTH + 1);

  typedef enum logic [2:0] {
    PREP_IDLE,
    PREP_WAIT,    // gather starts at the next frame
    PREP_GATHER,  // engine words are copied into the target bank
    PREP_MOVE,    // copy done, beams move at the next frame
    PREP_READY    // new-layout writes go to the other bank
  } prep_e;

  // BEAM STATE
  logic [BEAM_MAX-1:0] gen_q;
  logic [BEAM_MAX-1:0] valid_q;
  logic [BEAM_MAX-1:0] ready_q;
  logic [BEAM_MAX-1:0] owned_q;  // ready flags set by the solver
  logic [BEAM_MAX-1:0] flip_hist_q[WST_RD_LAT];
  logic [BEAM_MAX-1:0] locked;
  prep_e prep_q;
  logic target_q;  // bank that holds every valid beam once prepared
  logic commit_seen_q;

  logic [BEAM_MAX-1:0] gen_d;
  logic [BEAM_MAX-1:0] valid_d;
  logic [BEAM_MAX-1:0] ready_d;
  logic [BEAM_MAX-1:0] owned_d;
  logic [BEAM_MAX-1:0] slv_ready;
  logic [BEAM_MAX-1:0] flip;
  prep_e prep_d;
  logic target_d;
  logic gathering;
  logic gather_tail;
  logic slv_idle;
  logic [BEAM_MAX-1:0] slv_done_q;  // solver beams done, waiting for their writes
  logic seen_q;  // the engine has started a frame since rst_n
  logic layout_end;  // this frame ends the layout in use
  logic in_bank0;
  logic in_bank1;

  always_comb begin
    locked = ready_q;
    for (int stage = 0; stage < WST_RD_LAT; stage++) begin
      locked = locked | flip_hist_q[stage];
    end
  end

  // The engine flags its first frame after rst_n as a change whatever its
  // generation. While prepared, that flag counts only when control knows the
  // frame is the new mode's first, so an earlier PREPARE is not undone.
  assign layout_end = bwe_wst_mode_change && (seen_q || prep_q == PREP_IDLE || ctrl_wst_first_new);

  assign gathering = prep_q == PREP_WAIT || prep_q == PREP_GATHER || prep_q == PREP_MOVE;
  assign in_bank0 = |(valid_q & ~gen_q);
  assign in_bank1 = |(valid_q & gen_q);

  // A one-word frame reads word 0 in the clock after its pulse, before the
  // copy of the last gathered word lands, so the move then waits a frame.
  assign gather_tail = prep_q == PREP_GATHER && bwe_wst_rd_en && bwe_wst_rd_addr == '0;

  always_comb begin
    gen_d = gen_q;
    valid_d = valid_q;
    ready_d = ready_q;
    prep_d = prep_q;
    target_d = target_q;
    flip = '0;

    // COMMIT REQUEST
    // A solver done mask takes effect once every write before it has landed.
    if (ctrl_wst_commit && !gathering) begin
      ready_d = ready_d | (ctrl_wst_commit_mask & ctrl_wst_override);
    end
    slv_ready = slv_idle ? slv_done_q & ~ctrl_wst_override : '0;
    ready_d   = ready_d | slv_ready;
    owned_d   = owned_q | slv_ready;

    // FRAME EDGE
    if (bwe_wst_frame) begin
      // A commit that meets a prepared change waits for the new mode's first
      // frame, because new-layout writes already go to the free bank.
      if (bwe_wst_commit && !ctrl_wst_prepare && (prep_q == PREP_IDLE || layout_end)) begin
        flip = ready_q & ~ctrl_wst_freeze;
      end
      case (prep_q)
        PREP_WAIT: prep_d = PREP_GATHER;
        PREP_GATHER: begin
          if (gather_tail) begin
            prep_d = PREP_MOVE;
          end else begin
            gen_d  = {BEAM_MAX{target_q}};
            prep_d = PREP_READY;
          end
        end
        PREP_MOVE: begin
          gen_d  = {BEAM_MAX{target_q}};
          prep_d = PREP_READY;
        end
        default:   ;
      endcase
      gen_d   = gen_d ^ flip;
      valid_d = layout_end ? flip : valid_q | flip;
      ready_d = ready_d & ~flip;
      owned_d = owned_d & ~flip;
      if (layout_end) begin
        prep_d = PREP_IDLE;
      end
    end

    // PREPARE
    // Pending commits are dropped. Beams that are not valid follow the target
    // at once, because nothing they read is used.
    if (ctrl_wst_prepare) begin
      ready_d = '0;
      owned_d = '0;
      if (in_bank0 && in_bank1) begin
        target_d = 1'b0;
        prep_d   = PREP_WAIT;
      end else begin
        target_d = in_bank1;
        gen_d = (gen_d & valid_d) | ({BEAM_MAX{in_bank1}} & ~valid_d);
        prep_d = PREP_READY;
      end
    end

    // ABORT
    // Solver beams that have not flipped lose their ready flag, and beams the
    // host committed keep theirs.
    if (ctrl_wst_abort) begin
      ready_d = ready_d & ~owned_d;
      owned_d = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_q <= '0;
      valid_q <= '0;
      ready_q <= '0;
      owned_q <= '0;
      prep_q <= PREP_IDLE;
      target_q <= 1'b0;
      commit_seen_q <= 1'b0;
      for (int stage = 0; stage < WST_RD_LAT; stage++) begin
        flip_hist_q[stage] <= '0;
      end
    end else if (ctrl_dp_clear) begin
      // The engine has moved to the new generation when a mode change meets
      // the clear, so the old layout ends here too and no beam stays valid.
      if (bwe_wst_frame && bwe_wst_mode_change) begin
        valid_q <= '0;
      end
      ready_q <= '0;
      owned_q <= '0;
      prep_q <= PREP_IDLE;
      commit_seen_q <= 1'b0;
      for (int stage = 0; stage < WST_RD_LAT; stage++) begin
        flip_hist_q[stage] <= '0;
      end
    end else begin
      gen_q <= gen_d;
      valid_q <= valid_d;
      ready_q <= ready_d;
      owned_q <= owned_d;
      prep_q <= prep_d;
      target_q <= target_d;
      commit_seen_q <= bwe_wst_frame && bwe_wst_commit;
      flip_hist_q[0] <= flip;
      for (int stage = 1; stage < WST_RD_LAT; stage++) begin
        flip_hist_q[stage] <= flip_hist_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
    end else if (bwe_wst_frame) begin
      seen_q <= 1'b1;
    end
  end

  assign wst_ctrl_ready = ready_q;
  assign wst_ctrl_valid = valid_q;
  assign wst_ctrl_gen = gen_q;
  assign wst_ctrl_layout_ready = prep_q == PREP_READY;
  assign wst_ctrl_commit_seen = commit_seen_q;
  assign wst_ctrl_locked = locked;
  assign wst_bwe_gen = gen_q;
  assign wst_bwe_valid = valid_q;

  // TABLE PORT
  // A request is taken once and the port stays busy until it has been
  // answered and the request has dropped.
  logic tbl_hit;
  logic tbl_busy_q;
  logic tbl_s1_q;
  logic tbl_s2_q;
  logic tbl_s3_q;
  logic tbl_wr_s1_q;
  logic tbl_wr_s2_q;
  logic [ELEM_W-1:0] tbl_elem_s1_q;
  logic [ELEM_W-1:0] tbl_elem_s2_q;
  logic [BIN_W-1:0] tbl_bin_s1_q;
  logic [BEAM_W-1:0] tbl_beam_s1_q;
  logic [BEAM_W-1:0] tbl_beam_s2_q;
  ib_wgt_t tbl_data_s1_q;
  ib_wgt_t tbl_data_s2_q;
  ib_wgt_t tbl_data_s3_q;
  logic [QM_W-1:0] tbl_qm_s2_q;
  logic tbl_range_err_s2_q;
  logic tbl_write_s3_q;
  logic tbl_err_s3_q;
  logic tbl_bank_s3_q;
  logic [WIDX_W-1:0] tbl_index_s3_q;

  assign tbl_hit = (ctrl_tbl_req.wr || ctrl_tbl_req.rd) && ctrl_tbl_req.id == TBL_WEIGHT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_busy_q <= 1'b0;
      tbl_s1_q   <= 1'b0;
      tbl_s2_q   <= 1'b0;
      tbl_s3_q   <= 1'b0;
    end else if (ctrl_dp_clear) begin
      tbl_busy_q <= 1'b0;
      tbl_s1_q   <= 1'b0;
      tbl_s2_q   <= 1'b0;
      tbl_s3_q   <= 1'b0;
    end else begin
      if (tbl_hit && !tbl_busy_q) begin
        tbl_busy_q <= 1'b1;
      end else if (tbl_busy_q && !tbl_hit && !tbl_s1_q && !tbl_s2_q && !tbl_s3_q) begin
        tbl_busy_q <= 1'b0;
      end
      tbl_s1_q <= tbl_hit && !tbl_busy_q;
      tbl_s2_q <= tbl_s1_q;
      tbl_s3_q <= tbl_s2_q;
    end
  end

  // ADDRESS CONVERSION
  // Bin k walks at q = 2 (k mod D) + k div D, and the weight sits at
  // (q M + b) N + n.
  logic [KLOG_W-1:0] lay_k_log2;
  logic [NCNT_W-1:0] lay_n;
  logic [MCNT_W-1:0] lay_m;
  logic [BIN_W-1:0] tbl_q;
  logic tbl_bin_err;

  function automatic logic [BIN_W-1:0] walk_pos(input logic [BIN_W-1:0] bin,
                                                input logic [KLOG_W-1:0] k_log2);
    logic [BIN_W-1:0] half_mask;
    half_mask = BIN_W'((8'd1 << (k_log2 - 1'b1)) - 1'b1);
    return {bin[BIN_W-2:0] & half_mask[BIN_W-2:0], (bin & ~half_mask) != '0};
  endfunction

  assign lay_k_log2 = ctrl_wst_layout.k_log2;
  assign lay_n = ctrl_wst_layout.n_elem;
  assign lay_m = ctrl_wst_layout.m_beams;
  assign tbl_q = walk_pos(tbl_bin_s1_q, lay_k_log2);
  assign tbl_bin_err = (8'(tbl_bin_s1_q) >> lay_k_log2) != '0;

  always_ff @(posedge clk) begin
    if (tbl_hit && !tbl_busy_q) begin
      tbl_wr_s1_q   <= ctrl_tbl_req.wr;
      tbl_elem_s1_q <= ctrl_tbl_req.addr[ELEM_W-1:0];
      tbl_bin_s1_q  <= ctrl_tbl_req.addr[ELEM_W+:BIN_W];
      tbl_beam_s1_q <= ctrl_tbl_req.addr[ELEM_W+BIN_W+:BEAM_W];
      tbl_data_s1_q <= ctrl_tbl_req.data;
    end
    if (tbl_s1_q) begin
      tbl_wr_s2_q <= tbl_wr_s1_q;
      tbl_elem_s2_q <= tbl_elem_s1_q;
      tbl_beam_s2_q <= tbl_beam_s1_q;
      tbl_data_s2_q <= tbl_data_s1_q;
      tbl_qm_s2_q <= QM_W'(tbl_q) * QM_W'(lay_m) + QM_W'(tbl_beam_s1_q);
      tbl_range_err_s2_q <= NCNT_W'(tbl_elem_s1_q) >= lay_n || tbl_bin_err
          || MCNT_W'(tbl_beam_s1_q) >= lay_m;
    end
    if (tbl_s2_q) begin
      tbl_write_s3_q <= tbl_wr_s2_q;
      tbl_data_s3_q <= tbl_data_s2_q;
      tbl_index_s3_q <= WIDX_W'(tbl_qm_s2_q * QM_W'(lay_n) + QM_W'(tbl_elem_s2_q));
      tbl_err_s3_q <= tbl_range_err_s2_q || !ctrl_wst_override[tbl_beam_s2_q]
          || locked[tbl_beam_s2_q] || gathering;
      tbl_bank_s3_q <= prep_q == PREP_READY ? !target_q : !gen_q[tbl_beam_s2_q];
    end
  end

  // RESPONSE
  logic host_we;
  logic [WORD_AW-1:0] host_word;
  logic [SLOT_AW-1:0] host_slot;

  assign host_we   = tbl_s3_q && tbl_write_s3_q && !tbl_err_s3_q;
  assign host_word = tbl_index_s3_q[WIDX_W-1:SLOT_AW];
  assign host_slot = tbl_index_s3_q[SLOT_AW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wst_ctrl_tbl_rsp <= '0;
    end else if (ctrl_dp_clear) begin
      wst_ctrl_tbl_rsp <= '0;
    end else begin
      wst_ctrl_tbl_rsp.ack  <= tbl_s3_q;
      wst_ctrl_tbl_rsp.err  <= tbl_s3_q && tbl_write_s3_q && tbl_err_s3_q;
      wst_ctrl_tbl_rsp.data <= '0;
    end
  end

  // SOLVER PORT
  // A write is taken when valid and ready, and ready is granted only while
  // the queue has room for every write still in the pipeline. Writes are
  // dropped from an abort until a prepare or the clear, during a mode change,
  // and for beams the host overrides or whose free bank is still locked.
  typedef struct packed {
    logic [BEAM_W-1:0] beam;
    logic [WIDX_W-1:0] index;
    ib_wgt_t           data;
  } slv_write_t;

  logic slv_ready_q;
  logic slv_block_q;  // aborted, no prepare or clear since
  logic slv_s1_q;
  logic slv_s2_q;
  logic [BEAM_W-1:0] slv_beam_s1_q;
  logic [BEAM_W-1:0] slv_beam_s2_q;
  logic [BIN_W-1:0] slv_bin_s1_q;
  logic [ELEM_W-1:0] slv_elem_s1_q;
  logic [ELEM_W-1:0] slv_elem_s2_q;
  ib_wgt_t slv_data_s1_q;
  ib_wgt_t slv_data_s2_q;
  logic [QM_W-1:0] slv_qm_s2_q;
  logic slv_range_err_s2_q;
  logic slv_take;
  logic slv_flush;
  logic slv_open;
  logic slv_push;
  logic slv_head_valid;
  logic slv_head_go;
  logic slv_head_we;
  logic slv_head_bank;
  logic [SLOT_AW-1:0] slv_head_slot;
  logic [SLV_OCC_W-1:0] slv_count;
  logic [SLV_OCC_W:0] slv_occupancy_next;
  slv_write_t slv_entry;
  slv_write_t slv_head;

  assign slv_take = slv_wst_wr_valid && slv_ready_q;
  assign slv_flush = ctrl_dp_clear || ctrl_wst_prepare || ctrl_wst_abort;
  assign slv_open = prep_q == PREP_IDLE && !slv_block_q;
  assign slv_push = slv_s2_q && !slv_range_err_s2_q && slv_open;
  assign slv_entry.beam = slv_beam_s2_q;
  assign slv_entry.index = WIDX_W'(slv_qm_s2_q * QM_W'(lay_n) + QM_W'(slv_elem_s2_q));
  assign slv_entry.data = slv_data_s2_q;

  // The bank and the lock are looked up as the write leaves the queue.
  assign slv_head_bank = !gen_q[slv_head.beam];
  assign slv_head_slot = slv_head.index[SLOT_AW-1:0];
  assign slv_head_go = slv_head_valid
      && !(host_we && tbl_bank_s3_q == slv_head_bank
      && host_slot[SLOT_AW-1:1] == slv_head_slot[SLOT_AW-1:1]);
  assign slv_head_we = slv_head_go && !ctrl_wst_override[slv_head.beam] && !locked[slv_head.beam];
  assign slv_idle = !slv_s1_q && !slv_s2_q && !slv_head_valid;
  assign slv_occupancy_next = (SLV_OCC_W + 1)'(slv_count) + (SLV_OCC_W + 1)'(slv_push)
      - (SLV_OCC_W + 1)'(slv_head_go) + (SLV_OCC_W + 1)'(slv_take) + (SLV_OCC_W + 1)'(slv_s1_q);

  // Control holds a prepare back while frames carrying a commit are on their
  // way, so it can come many clocks after its abort. The prepare therefore
  // ends the block and the mode change blocks through prep_q from then on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_block_q <= 1'b0;
    end else if (ctrl_dp_clear || ctrl_wst_prepare) begin
      slv_block_q <= 1'b0;
    end else if (ctrl_wst_abort) begin
      slv_block_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_ready_q <= 1'b0;
      slv_s1_q <= 1'b0;
      slv_s2_q <= 1'b0;
      slv_done_q <= '0;
    end else if (slv_flush) begin
      slv_ready_q <= 1'b1;
      slv_s1_q <= 1'b0;
      slv_s2_q <= 1'b0;
      slv_done_q <= '0;
    end else begin
      slv_ready_q <= slv_occupancy_next < (SLV_OCC_W + 1)'(SLV_DEPTH);
      slv_s1_q <= slv_take;
      slv_s2_q <= slv_s1_q;
      if (slv_idle) begin
        slv_done_q <= slv_wst_done && slv_open ? slv_wst_done_mask : '0;
      end else if (slv_wst_done && slv_open) begin
        slv_done_q <= slv_done_q | slv_wst_done_mask;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slv_take) begin
      slv_beam_s1_q <= slv_wst_wr_beam;
      slv_bin_s1_q  <= slv_wst_wr_bin;
      slv_elem_s1_q <= slv_wst_wr_elem;
      slv_data_s1_q <= slv_wst_wr_data;
    end
    if (slv_s1_q) begin
      slv_beam_s2_q <= slv_beam_s1_q;
      slv_elem_s2_q <= slv_elem_s1_q;
      slv_data_s2_q <= slv_data_s1_q;
      slv_qm_s2_q <= QM_W'(walk_pos(
          slv_bin_s1_q, lay_k_log2
      )) * QM_W'(lay_m) + QM_W'(slv_beam_s1_q);
      slv_range_err_s2_q <= NCNT_W'(slv_elem_s1_q) >= lay_n
          || (8'(slv_bin_s1_q) >> lay_k_log2) != '0 || MCNT_W'(slv_beam_s1_q) >= lay_m;
    end
  end

  // The checker asserts that the credit keeps the queue from overflowing.
  /* verilator lint_off PINCONNECTEMPTY */
  ib_fifo #(
      .WIDTH($bits(slv_write_t)),
      .DEPTH(SLV_DEPTH)
  ) u_slv_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(slv_flush),
      .in_valid(slv_push),
      .in_ready(),
      .in_data(slv_entry),
      .out_valid(slv_head_valid),
      .out_ready(slv_head_go),
      .out_data(slv_head),
      .count(slv_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign wst_slv_wr_ready  = slv_ready_q;
  assign wst_ctrl_slv_busy = !slv_idle || slv_done_q != '0;

  // READ PIPE
  // The merged word is copied into the target bank in the clock it leaves
  // the RAMs, while a gather runs.
  logic rd_s1_q;
  logic gather_s1_q;
  logic [WORD_AW-1:0] rd_addr_s1_q;
  logic [MACS-1:0] rd_sel;  // bank of each slot's beam in the clock of the read
  logic [MACS-1:0] rd_sel_s1_q;
  ib_wgt_t ram_rd_data[2][MACS];
  ib_wgt_t merged[MACS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_s1_q <= 1'b0;
      gather_s1_q <= 1'b0;
    end else if (ctrl_dp_clear) begin
      rd_s1_q <= 1'b0;
      gather_s1_q <= 1'b0;
    end else begin
      rd_s1_q <= bwe_wst_rd_en;
      gather_s1_q <= bwe_wst_rd_en && prep_q == PREP_GATHER;
    end
  end

  always_ff @(posedge clk) begin
    if (bwe_wst_rd_en) begin
      rd_addr_s1_q <= bwe_wst_rd_addr;
      rd_sel_s1_q  <= rd_sel;
    end
  end

  always_comb begin
    for (int j = 0; j < MACS; j++) begin
      rd_sel[j] = gen_q[bwe_wst_rd_beam[j]];
      merged[j] = rd_sel_s1_q[j] ? ram_rd_data[1][j] : ram_rd_data[0][j];
    end
  end

  always_ff @(posedge clk) begin
    if (rd_s1_q) begin
      for (int j = 0; j < MACS; j++) begin
        wst_bwe_rd_data[j] <= merged[j];
      end
    end
  end

  // WEIGHT RAMS
  // Slots 2i and 2i + 1 share one RAM of 64-bit words with a write enable per
  // half, so a host or solver write touches one weight and a gather writes a
  // whole word. A gather never meets another writer.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar pair = 0; pair < MACS / 2; pair++) begin : g_pair
      logic gather_we;
      logic host_pair_we;
      logic slv_pair_we;
      logic [1:0] wr_mask;

      assign gather_we = gather_s1_q && target_q == 1'(bank);
      assign host_pair_we = host_we && tbl_bank_s3_q == 1'(bank)
          && host_slot[SLOT_AW-1:1] == (SLOT_AW - 1)'(pair);
      assign slv_pair_we = slv_head_we && slv_head_bank == 1'(bank)
          && slv_head_slot[SLOT_AW-1:1] == (SLOT_AW - 1)'(pair);
      assign wr_mask = gather_we ? 2'b11 : host_pair_we ? 2'b01 << host_slot[0] :
          2'b01 << slv_head_slot[0];

      ib_ram_1r1w #(
          .DEPTH (WORDS_PER_BANK),
          .WIDTH (2 * $bits(ib_wgt_t)),
          .MASK_W($bits(ib_wgt_t))
      ) u_ram (
          .clk(clk),
          .wr_en(gather_we || host_pair_we || slv_pair_we),
          .wr_addr(gather_we ? rd_addr_s1_q : host_pair_we ? host_word :
              slv_head.index[WIDX_W-1:SLOT_AW]),
          .wr_data(gather_we ? {merged[2*pair+1], merged[2*pair]} :
              host_pair_we ? {2{tbl_data_s3_q}} : {2{slv_head.data}}),
          .wr_mask(wr_mask),
          .rd_en(bwe_wst_rd_en && (rd_sel[2*pair] == 1'(bank) || rd_sel[2*pair+1] == 1'(bank))),
          .rd_addr(bwe_wst_rd_addr),
          .rd_data({ram_rd_data[bank][2*pair+1], ram_rd_data[bank][2*pair]})
      );
    end
  end

endmodule
