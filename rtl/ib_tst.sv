// Triangular state store: per-PE d and u banks, sweep flags, exponent and trace.
module ib_tst
  import ib_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic              ctrl_dp_clear,
    input  ib_mode_t    [1:0] ctrl_mode,
    input  ib_tbl_req_t       ctrl_tbl_req,
    output ib_tbl_rsp_t       tst_ctrl_tbl_rsp,

    input  logic        [CHAINS-1:0] sgr_tst_adm_valid,
    input  ib_adm_req_t [CHAINS-1:0] sgr_tst_adm_req,
    output ib_adm_t     [CHAINS-1:0] tst_sgr_adm,

    input  logic   [PES-1:0]              sgr_tst_d_rd_en,
    input  logic   [PES-1:0][TST_DAW-1:0] sgr_tst_d_rd_addr,
    output ib_dq_t [PES-1:0]              tst_sgr_d_rd_data,
    input  logic   [PES-1:0]              sgr_tst_d_wr_en,
    input  logic   [PES-1:0][TST_DAW-1:0] sgr_tst_d_wr_addr,
    input  ib_dq_t [PES-1:0]              sgr_tst_d_wr_data,

    input  logic  [PES-1:0]              sgr_tst_u_rd_en,
    input  logic  [PES-1:0][TST_UAW-1:0] sgr_tst_u_rd_addr,
    input  logic  [PES-1:0][ CBIN_W-1:0] sgr_tst_u_rd_bin,
    output ib_u_t [PES-1:0]              tst_sgr_u_rd_data,
    input  logic  [PES-1:0]              sgr_tst_u_wr_en,
    input  logic  [PES-1:0][TST_UAW-1:0] sgr_tst_u_wr_addr,
    input  ib_u_t [PES-1:0]              sgr_tst_u_wr_data,

    input logic [CHAINS-1:0]             sgr_tst_retire,
    input logic [CHAINS-1:0][CBIN_W-1:0] sgr_tst_retire_bin,
    input logic                          sgr_tst_sweep,
    input logic                          sgr_tst_gen,
    input logic                          sgr_tst_idle,

    input  logic [CBIN_W-1:0]              slv_tst_bin,
    output logic [CHAINS-1:0][  EXP_W-1:0] tst_slv_exp,
    output logic [CHAINS-1:0][SGR_D_W-1:0] tst_slv_trace
);

  // SWEEP FLAGS
  // A set flag makes its bin read as swept. After a soft reset the store
  // stays fenced until the array reports idle, so state writes and retires
  // of rows that were in flight at the clear never reach a swept bin.
  logic [CHAINS-1:0][CBIN_MAX-1:0] swept_q;
  logic                            fence_q;
  logic                            write_open;

  assign write_open = !fence_q && !ctrl_dp_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swept_q <= '1;
      fence_q <= 1'b0;
    end else if (ctrl_dp_clear) begin
      swept_q <= '1;
      fence_q <= 1'b1;
    end else begin
      if (sgr_tst_sweep) begin
        swept_q <= '1;
      end else begin
        for (int chain = 0; chain < CHAINS; chain++) begin
          if (sgr_tst_retire[chain] && !fence_q) begin
            swept_q[chain][sgr_tst_retire_bin[chain]] <= 1'b0;
          end
        end
      end
      if (sgr_tst_idle) begin
        fence_q <= 1'b0;
      end
    end
  end

  // EXPONENT AND TRACE, ONE HALF PER CHAIN
  // The array takes the answer at its fixed latency, so only the checker
  // reads the done flags.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CHAINS-1:0]              adm_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           tbl_chain;
  logic [CBIN_W-1:0]              tbl_bin;
  logic [CHAINS-1:0][  EXP_W-1:0] tbl_exp;
  logic [CHAINS-1:0][SGR_D_W-1:0] tbl_trace;

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    ib_tst_adm u_adm (
        .clk(clk),
        .rst_n(rst_n),
        .swept(swept_q[chain]),
        .adm_valid(sgr_tst_adm_valid[chain]),
        .adm_req(sgr_tst_adm_req[chain]),
        .adm_rsp(tst_sgr_adm[chain]),
        .adm_done(adm_done[chain]),
        .tbl_bin(tbl_bin),
        .tbl_exp(tbl_exp[chain]),
        .tbl_trace(tbl_trace[chain]),
        .slv_bin(slv_tst_bin),
        .slv_exp(tst_slv_exp[chain]),
        .slv_trace(tst_slv_trace[chain])
    );
  end

  // STATE TABLE PORT
  logic   [    PES-1:0] tbl_d_rd_en;
  logic   [TST_DAW-1:0] tbl_d_rd_addr;
  logic   [    PES-1:0] tbl_u_rd_en;
  logic   [TST_UAW-1:0] tbl_u_rd_addr;
  ib_dq_t [    PES-1:0] bank_d_data;
  ib_u_t  [    PES-1:0] bank_u_data;

  ib_tst_tbl u_tbl (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_mode(ctrl_mode),
      .sgr_tst_gen(sgr_tst_gen),
      .sgr_tst_idle(sgr_tst_idle),
      .ctrl_tbl_req(ctrl_tbl_req),
      .tst_ctrl_tbl_rsp(tst_ctrl_tbl_rsp),
      .array_d_rd(sgr_tst_d_rd_en),
      .array_u_rd(sgr_tst_u_rd_en),
      .tbl_d_rd_en(tbl_d_rd_en),
      .tbl_d_rd_addr(tbl_d_rd_addr),
      .tbl_u_rd_en(tbl_u_rd_en),
      .tbl_u_rd_addr(tbl_u_rd_addr),
      .bank_d_data(bank_d_data),
      .bank_u_data(bank_u_data),
      .tbl_chain(tbl_chain),
      .tbl_bin(tbl_bin),
      .tbl_swept(swept_q[tbl_chain][tbl_bin]),
      .tbl_exp(tbl_exp[tbl_chain]),
      .tbl_trace(tbl_trace[tbl_chain])
  );

  // PE BANKS
  for (genvar pe = 0; pe < PES; pe++) begin : g_pe
    localparam int unsigned CHAIN = pe / CHAIN_PES;

    logic                 d_rd_en;
    logic   [TST_DAW-1:0] d_rd_addr;
    logic                 u_rd_en;
    logic   [TST_UAW-1:0] u_rd_addr;
    logic                 d_rd_s1_q;
    logic                 u_rd_s1_q;
    logic                 d_swept_s1_q;
    logic                 u_swept_s1_q;
    ib_dq_t               d_out_q;
    ib_u_t                u_out_q;

    assign d_rd_en   = sgr_tst_d_rd_en[pe] || tbl_d_rd_en[pe];
    assign d_rd_addr = sgr_tst_d_rd_en[pe] ? sgr_tst_d_rd_addr[pe] : tbl_d_rd_addr;
    assign u_rd_en   = sgr_tst_u_rd_en[pe] || tbl_u_rd_en[pe];
    assign u_rd_addr = sgr_tst_u_rd_en[pe] ? sgr_tst_u_rd_addr[pe] : tbl_u_rd_addr;

    ib_ram_1r1w #(
        .DEPTH(TST_DEPTH_D),
        .WIDTH($bits(ib_dq_t))
    ) u_d_bank (
        .clk(clk),
        .wr_en(sgr_tst_d_wr_en[pe] && write_open),
        .wr_addr(sgr_tst_d_wr_addr[pe]),
        .wr_data(sgr_tst_d_wr_data[pe]),
        .rd_en(d_rd_en),
        .rd_addr(d_rd_addr),
        .rd_data(bank_d_data[pe])
    );

    ib_ram_1r1w #(
        .DEPTH(TST_DEPTH_U),
        .WIDTH($bits(ib_u_t))
    ) u_u_bank (
        .clk(clk),
        .wr_en(sgr_tst_u_wr_en[pe] && write_open),
        .wr_addr(sgr_tst_u_wr_addr[pe]),
        .wr_data(sgr_tst_u_wr_data[pe]),
        .rd_en(u_rd_en),
        .rd_addr(u_rd_addr),
        .rd_data(bank_u_data[pe])
    );

    // READ RETURN THROUGH THE SWEEP FLAG
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        d_rd_s1_q <= 1'b0;
        u_rd_s1_q <= 1'b0;
      end else begin
        d_rd_s1_q <= sgr_tst_d_rd_en[pe];
        u_rd_s1_q <= sgr_tst_u_rd_en[pe];
      end
    end

    always_ff @(posedge clk) begin
      if (sgr_tst_d_rd_en[pe]) begin
        d_swept_s1_q <= swept_q[CHAIN][sgr_tst_d_rd_addr[pe][TST_DAW-1:1]];
      end
      if (sgr_tst_u_rd_en[pe]) begin
        u_swept_s1_q <= swept_q[CHAIN][sgr_tst_u_rd_bin[pe]];
      end
      if (d_rd_s1_q) begin
        d_out_q <= d_swept_s1_q ? '0 : bank_d_data[pe];
      end
      if (u_rd_s1_q) begin
        u_out_q <= u_swept_s1_q ? '0 : bank_u_data[pe];
      end
    end

    assign tst_sgr_d_rd_data[pe] = d_out_q;
    assign tst_sgr_u_rd_data[pe] = u_out_q;
  end

endmodule
