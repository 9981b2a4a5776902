// State table reads: entry decode, bank access and word format.
module ib_tst_tbl
  import ib_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input ib_mode_t [1:0] ctrl_mode,
    input logic           sgr_tst_gen,
    input logic           sgr_tst_idle,

    // The state table is read only, so neither write data nor bank is used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ib_tbl_req_t ctrl_tbl_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output ib_tbl_rsp_t tst_ctrl_tbl_rsp,

    input  logic   [    PES-1:0] array_d_rd,
    input  logic   [    PES-1:0] array_u_rd,
    output logic   [    PES-1:0] tbl_d_rd_en,
    output logic   [TST_DAW-1:0] tbl_d_rd_addr,
    output logic   [    PES-1:0] tbl_u_rd_en,
    output logic   [TST_UAW-1:0] tbl_u_rd_addr,
    input  ib_dq_t [    PES-1:0] bank_d_data,
    input  ib_u_t  [    PES-1:0] bank_u_data,

    output logic                      tbl_chain,
    output logic        [ CBIN_W-1:0] tbl_bin,
    input  logic                      tbl_swept,
    input  logic signed [  EXP_W-1:0] tbl_exp,
    input  logic        [SGR_D_W-1:0] tbl_trace
);

  localparam int unsigned WORD_W = 2;
  localparam int unsigned PEI_W = $clog2(PES);
  localparam int unsigned COL_LSB = WORD_W;
  localparam int unsigned ROW_LSB = WORD_W + ELEM_W;
  localparam int unsigned BIN_LSB = WORD_W + 2 * ELEM_W;

  typedef enum logic [1:0] {
    ENTRY_ZERO,
    ENTRY_U,
    ENTRY_D,
    ENTRY_TRACE
  } entry_e;

  // ACCEPT
  logic              tbl_hit;
  logic              tbl_take;
  logic              busy_q;
  logic              go_s1_q;
  logic              go_s2_q;
  logic              go_s3_q;
  logic              wr_s1_q;
  logic              idle_s1_q;
  logic [WORD_W-1:0] word_s1_q;
  logic [ELEM_W-1:0] col_s1_q;
  logic [ELEM_W-1:0] row_s1_q;
  logic [ BIN_W-1:0] bin_s1_q;
  logic [NCNT_W-1:0] n_s1_q;
  logic [KLOG_W-1:0] k_log2_s1_q;
  logic              train_s1_q;

  assign tbl_hit  = (ctrl_tbl_req.wr || ctrl_tbl_req.rd) && ctrl_tbl_req.id == TBL_STATE;
  assign tbl_take = tbl_hit && !busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      go_s1_q <= 1'b0;
      go_s2_q <= 1'b0;
      go_s3_q <= 1'b0;
    end else begin
      if (tbl_take) begin
        busy_q <= 1'b1;
      end else if (busy_q && !tbl_hit && !go_s1_q && !go_s2_q && !go_s3_q) begin
        busy_q <= 1'b0;
      end
      go_s1_q <= tbl_take;
      go_s2_q <= go_s1_q;
      go_s3_q <= go_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_take) begin
      wr_s1_q   <= ctrl_tbl_req.wr;
      idle_s1_q <= sgr_tst_idle;
      word_s1_q <= ctrl_tbl_req.addr[WORD_W-1:0];
      col_s1_q  <= ctrl_tbl_req.addr[COL_LSB+:ELEM_W];
      row_s1_q  <= ctrl_tbl_req.addr[ROW_LSB+:ELEM_W];
      bin_s1_q  <= ctrl_tbl_req.addr[BIN_LSB+:BIN_W];
      n_s1_q    <= ctrl_mode[sgr_tst_gen].n_elem;
      k_log2_s1_q <= ctrl_mode[sgr_tst_gen].k_log2;
      train_s1_q <= ctrl_mode[sgr_tst_gen].train_en;
    end
  end

  // DECODE
  // PE min(j, N-1-j) of the bin's chain serves row j. Its d word sits at
  // 2b + h and its u words at b (N - 1) + o, where the high row's offsets
  // continue after the low row's, so o = i - 1 there.
  // A mode without training may need more entries than the banks hold, so
  // every entry of it reads zero without a bank read, as a swept bin would.
  logic   [ NCNT_W-1:0] mode_n;
  logic   [ KLOG_W-1:0] mode_k_log2;
  logic   [ NCNT_W-1:0] row_mirror;
  logic                 row_high;
  logic   [   PE_W-1:0] row_pe;
  logic                 in_range;
  entry_e               entry;
  logic   [TST_UAW-1:0] u_offset;
  logic   [  TST_UAW:0] u_index;

  assign mode_n = n_s1_q;
  assign mode_k_log2 = k_log2_s1_q;
  assign row_mirror = mode_n - NCNT_W'(1) - NCNT_W'(row_s1_q);
  assign row_high = NCNT_W'(row_s1_q) > row_mirror;
  assign row_pe = row_high ? PE_W'(row_mirror) : PE_W'(row_s1_q);
  assign in_range = train_s1_q && NCNT_W'(col_s1_q) < mode_n && NCNT_W'(row_s1_q) < mode_n
      && (bin_s1_q >> mode_k_log2) == '0;
  assign u_offset = row_high ? TST_UAW'(col_s1_q) - TST_UAW'(1)
      : TST_UAW'(col_s1_q) - TST_UAW'(row_s1_q) - TST_UAW'(1);
  assign u_index = (TST_UAW + 1)'(bin_s1_q[BIN_W-1:1]) * (TST_UAW + 1)'(mode_n - NCNT_W'(1))
      + (TST_UAW + 1)'(u_offset);

  always_comb begin
    entry = ENTRY_ZERO;
    if (in_range) begin
      if (col_s1_q > row_s1_q) begin
        entry = (u_index < (TST_UAW + 1)'(TST_DEPTH_U)) ? ENTRY_U : ENTRY_ZERO;
      end else if (col_s1_q == row_s1_q) begin
        entry = ENTRY_D;
      end else if (row_s1_q == ELEM_W'(1) && col_s1_q == '0) begin
        entry = ENTRY_TRACE;
      end
    end
  end

  logic                 wr_s2_q;
  logic                 idle_s2_q;
  logic   [ WORD_W-1:0] word_s2_q;
  entry_e               entry_s2_q;
  logic   [  PEI_W-1:0] pe_s2_q;
  logic                 chain_s2_q;
  logic   [ CBIN_W-1:0] bin_s2_q;
  logic   [TST_DAW-1:0] d_addr_s2_q;
  logic   [TST_UAW-1:0] u_addr_s2_q;

  always_ff @(posedge clk) begin
    if (go_s1_q) begin
      wr_s2_q     <= wr_s1_q;
      idle_s2_q   <= idle_s1_q;
      word_s2_q   <= word_s1_q;
      entry_s2_q  <= entry;
      pe_s2_q     <= {bin_s1_q[0], row_pe};
      chain_s2_q  <= bin_s1_q[0];
      bin_s2_q    <= bin_s1_q[BIN_W-1:1];
      d_addr_s2_q <= {bin_s1_q[BIN_W-1:1], row_high};
      u_addr_s2_q <= u_index[TST_UAW-1:0];
    end
  end

  // BANK ACCESS
  // The array keeps its own read timing, so a table read that meets an
  // array read of the same bank is answered with err like any read while
  // the array is busy.
  logic conflict_s2;
  logic refuse_s2;

  assign conflict_s2 = (entry_s2_q == ENTRY_D && array_d_rd[pe_s2_q])
      || (entry_s2_q == ENTRY_U && array_u_rd[pe_s2_q]);
  assign refuse_s2 = wr_s2_q || !idle_s2_q || !sgr_tst_idle || conflict_s2;

  always_comb begin
    tbl_d_rd_en = '0;
    tbl_u_rd_en = '0;
    tbl_d_rd_en[pe_s2_q] = go_s2_q && !refuse_s2 && entry_s2_q == ENTRY_D;
    tbl_u_rd_en[pe_s2_q] = go_s2_q && !refuse_s2 && entry_s2_q == ENTRY_U;
  end

  assign tbl_d_rd_addr = d_addr_s2_q;
  assign tbl_u_rd_addr = u_addr_s2_q;
  assign tbl_chain     = chain_s2_q;
  assign tbl_bin       = bin_s2_q;

  logic                      err_s3_q;
  logic        [ WORD_W-1:0] word_s3_q;
  entry_e                    entry_s3_q;
  logic        [  PEI_W-1:0] pe_s3_q;
  logic                      swept_s3_q;
  logic signed [  EXP_W-1:0] exp_s3_q;
  logic        [SGR_D_W-1:0] trace_s3_q;

  always_ff @(posedge clk) begin
    if (go_s2_q) begin
      err_s3_q   <= refuse_s2;
      word_s3_q  <= word_s2_q;
      entry_s3_q <= entry_s2_q;
      pe_s3_q    <= pe_s2_q;
      swept_s3_q <= tbl_swept;
      exp_s3_q   <= tbl_exp;
      trace_s3_q <= tbl_trace;
    end
  end

  // WORD FORMAT
  // d and the trace are read as two words whatever their width.
  ib_dq_t                d_word;
  ib_u_t                 u_word;
  logic   [2*TBL_DW-1:0] d_wide;
  logic   [2*TBL_DW-1:0] trace_wide;
  logic   [  TBL_DW-1:0] rsp_data;

  assign d_word     = bank_d_data[pe_s3_q];
  assign u_word     = bank_u_data[pe_s3_q];
  assign d_wide     = (2 * TBL_DW)'(d_word.d);
  assign trace_wide = (2 * TBL_DW)'(trace_s3_q);

  always_comb begin
    rsp_data = '0;
    unique case (entry_s3_q)
      ENTRY_U: begin
        if (word_s3_q == 2'd0) begin
          rsp_data = TBL_DW'(u_word.re);
        end else if (word_s3_q == 2'd1) begin
          rsp_data = TBL_DW'(u_word.im);
        end
      end
      ENTRY_D: begin
        unique case (word_s3_q)
          2'd0: rsp_data = d_wide[TBL_DW-1:0];
          2'd1: rsp_data = d_wide[2*TBL_DW-1:TBL_DW];
          2'd2: rsp_data = TBL_DW'(d_word.q.man);
          default: rsp_data = TBL_DW'(d_word.q.exp);
        endcase
      end
      ENTRY_TRACE: begin
        unique case (word_s3_q)
          2'd0: rsp_data = TBL_DW'(exp_s3_q);
          2'd1: rsp_data = trace_wide[TBL_DW-1:0];
          2'd2: rsp_data = trace_wide[2*TBL_DW-1:TBL_DW];
          default: rsp_data = '0;
        endcase
      end
      default: rsp_data = '0;
    endcase
    if (err_s3_q || swept_s3_q) begin
      rsp_data = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tst_ctrl_tbl_rsp <= '0;
    end else begin
      tst_ctrl_tbl_rsp.ack  <= go_s3_q;
      tst_ctrl_tbl_rsp.err  <= go_s3_q && err_s3_q;
      tst_ctrl_tbl_rsp.data <= go_s3_q ? rsp_data : '0;
    end
  end

endmodule
