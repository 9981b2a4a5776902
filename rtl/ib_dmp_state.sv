// State dump source: reads the state table entry by entry.
module ib_dmp_state
  import ib_pkg::*;
  import ib_axw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_job_clear,

    input  logic                  ctrl_dmp_sdump_start,
    input  logic     [JOB_AW-1:0] ctrl_dmp_sdump_base,
    // Only N and K size the dump.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ib_mode_t              ctrl_dmp_mode,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  arb_state_done,
    output logic                  state_busy,

    // TABLE PORT
    input  logic        ctrl_state_hit,
    output logic        state_tbl_own,
    output ib_tbl_req_t state_tbl_req,
    // Reads never fail during a dump, and the checker watches err.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ib_tbl_rsp_t tst_dmp_tbl_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                         state_arb_req_valid,
    input  logic                         arb_state_req_ready,
    output ib_axw_job_t                  state_arb_req,
    output logic                         state_arb_data_valid,
    input  logic                         arb_state_data_ready,
    output logic        [AXI_DATA_W-1:0] state_arb_data
);

  localparam int unsigned WORD_W = 2;
  localparam int unsigned ENTRY_WORDS = 2 ** WORD_W;
  localparam int unsigned COL_LSB = WORD_W;
  localparam int unsigned ROW_LSB = WORD_W + ELEM_W;
  localparam int unsigned BIN_LSB = WORD_W + 2 * ELEM_W;
  localparam int unsigned TRI_W = 2 * NCNT_W;  // N (N + 1), up to 272
  localparam int unsigned ENT_W = TRI_W;  // entries of a bin, 1 + N (N + 1) / 2

  // JOB
  logic active_q;
  logic req_q;
  logic [JOB_AW-1:0] base_q;
  logic [ENT_W-1:0] entries_q;
  logic [KLOG_W-1:0] k_log2_q;
  logic [ELEM_W-1:0] n_last_q;
  logic [BIN_W-1:0] bin_last_q;
  logic [TRI_W-1:0] start_tri;

  assign start_tri = TRI_W'(ctrl_dmp_mode.n_elem) * (TRI_W'(ctrl_dmp_mode.n_elem) + TRI_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      req_q <= 1'b0;
    end else if (ctrl_job_clear) begin
      active_q <= 1'b0;
      req_q <= 1'b0;
    end else if (ctrl_dmp_sdump_start) begin
      active_q <= 1'b1;
      req_q <= 1'b1;
    end else begin
      if (req_q && arb_state_req_ready) begin
        req_q <= 1'b0;
      end
      if (arb_state_done) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_dmp_sdump_start) begin
      base_q <= ctrl_dmp_sdump_base;
      entries_q <= (start_tri >> 1) + ENT_W'(1);
      k_log2_q <= ctrl_dmp_mode.k_log2;
      n_last_q <= ELEM_W'(ctrl_dmp_mode.n_elem - NCNT_W'(1));
      bin_last_q <= BIN_W'((BIN_W + 1)'(1) << ctrl_dmp_mode.k_log2) - BIN_W'(1);
    end
  end

  assign state_arb_req_valid = req_q;
  assign state_arb_req.addr  = base_q;
  assign state_arb_req.beats = AXW_LEN_W'(entries_q) << k_log2_q;

  // TABLE READS
  // A read is held through its ack and the line then rests for a clock, as
  // the store expects. A read cut by a clear still runs to its ack, and the
  // port stays with the dump until then, so the stale ack never reaches
  // control. A control access already forwarded at the start keeps the port
  // until it is answered.
  logic own_q;
  logic ctrl_pend_q;  // a control access forwarded before the dump is unanswered
  logic ctrl_acked_q;  // answered, and control has not dropped it yet
  logic rd_q;
  logic rd_ack;
  logic [WORD_W-1:0] word_q;
  logic [ELEM_W-1:0] row_q;
  logic [ELEM_W-1:0] col_q;
  logic [BIN_W-1:0] bin_q;
  logic head_q;  // exponent and trace entry of the bin
  logic reads_done_q;
  logic entry_end;
  logic beat_valid_q;
  logic beat_take;
  logic raise;

  assign rd_ack = rd_q && tst_dmp_tbl_rsp.ack;
  assign entry_end = rd_ack && active_q && word_q == WORD_W'(ENTRY_WORDS - 1);
  assign beat_take = beat_valid_q && arb_state_data_ready;
  assign raise = active_q && !reads_done_q && !rd_q && !ctrl_pend_q && (!beat_valid_q || beat_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q <= 1'b0;
      ctrl_pend_q <= 1'b0;
      ctrl_acked_q <= 1'b0;
      rd_q <= 1'b0;
    end else begin
      own_q <= (ctrl_dmp_sdump_start && !ctrl_job_clear) || (own_q && (active_q || rd_q));
      if (ctrl_pend_q) begin
        ctrl_pend_q  <= !tst_dmp_tbl_rsp.ack;
        ctrl_acked_q <= tst_dmp_tbl_rsp.ack;
      end else if (ctrl_acked_q) begin
        ctrl_acked_q <= ctrl_state_hit;
      end else begin
        ctrl_pend_q <= ctrl_state_hit && !own_q;
      end
      if (rd_q) begin
        rd_q <= !tst_dmp_tbl_rsp.ack;
      end else begin
        rd_q <= raise && !ctrl_job_clear;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
      row_q <= '0;
      col_q <= '0;
      bin_q <= '0;
      head_q <= 1'b0;
      reads_done_q <= 1'b0;
    end else if (ctrl_dmp_sdump_start) begin
      word_q <= '0;
      row_q <= '0;
      col_q <= '0;
      bin_q <= '0;
      head_q <= 1'b1;
      reads_done_q <= 1'b0;
    end else if (rd_ack && active_q) begin
      word_q <= word_q + WORD_W'(1);
      if (entry_end) begin
        if (head_q) begin
          head_q <= 1'b0;
        end else if (col_q != n_last_q) begin
          col_q <= col_q + ELEM_W'(1);
        end else if (row_q != n_last_q) begin
          row_q <= row_q + ELEM_W'(1);
          col_q <= row_q + ELEM_W'(1);
        end else if (bin_q != bin_last_q) begin
          bin_q  <= bin_q + BIN_W'(1);
          row_q  <= '0;
          col_q  <= '0;
          head_q <= 1'b1;
        end else begin
          reads_done_q <= 1'b1;
        end
      end
    end
  end

  // Row 1, column 0 holds the bin's exponent and trace.
  always_comb begin
    state_tbl_req = '0;
    state_tbl_req.rd = rd_q;
    state_tbl_req.id = TBL_STATE;
    state_tbl_req.addr[WORD_W-1:0] = word_q;
    state_tbl_req.addr[COL_LSB+:ELEM_W] = head_q ? '0 : col_q;
    state_tbl_req.addr[ROW_LSB+:ELEM_W] = head_q ? ELEM_W'(1) : row_q;
    state_tbl_req.addr[BIN_LSB+:BIN_W] = bin_q;
  end

  assign state_tbl_own = own_q && !ctrl_pend_q;
  assign state_busy = active_q || rd_q;

  // BEAT
  logic [ENTRY_WORDS-1:0][TBL_DW-1:0] beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else if (ctrl_job_clear || ctrl_dmp_sdump_start) begin
      beat_valid_q <= 1'b0;
    end else if (entry_end) begin
      beat_valid_q <= 1'b1;
    end else if (beat_take) begin
      beat_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_ack) begin
      beat_q[word_q] <= tst_dmp_tbl_rsp.data;
    end
  end

  assign state_arb_data_valid = beat_valid_q;
  assign state_arb_data = beat_q;

endmodule
