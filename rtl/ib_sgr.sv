// SGR training array: two chains of PEs that update the per-bin factor row by row.
module ib_sgr
  import ib_pkg::*;
  import ib_sgr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    ctrl_dp_clear,
    input ib_mode_t [         1:0] ctrl_mode,
    input logic     [LAMBDA_W-1:0] ctrl_sgr_lambda,

    // TRAINING BUFFER
    input  ib_trn_offer_t [CHAINS-1:0]             trn_sgr_offer,
    input  logic                                   trn_sgr_gen_valid,
    input  logic                                   trn_sgr_gen,
    output logic          [CHAINS-1:0]             sgr_trn_take,
    output logic          [CHAINS-1:0][CBIN_W-1:0] sgr_trn_take_bin,
    output logic          [CHAINS-1:0]             sgr_trn_rd_en,
    output logic          [CHAINS-1:0][CBIN_W-1:0] sgr_trn_rd_bin,
    output logic          [CHAINS-1:0][ELEM_W-1:0] sgr_trn_rd_elem,
    input  ib_trn_elem_t  [CHAINS-1:0]             trn_sgr_rd_data,

    // ADMISSION
    output logic        [CHAINS-1:0] sgr_tst_adm_valid,
    output ib_adm_req_t [CHAINS-1:0] sgr_tst_adm_req,
    input  ib_adm_t     [CHAINS-1:0] tst_sgr_adm,

    // STATE BANKS, ONE PAIR PER PE
    output logic   [PES-1:0]              sgr_tst_d_rd_en,
    output logic   [PES-1:0][TST_DAW-1:0] sgr_tst_d_rd_addr,
    input  ib_dq_t [PES-1:0]              tst_sgr_d_rd_data,
    output logic   [PES-1:0]              sgr_tst_d_wr_en,
    output logic   [PES-1:0][TST_DAW-1:0] sgr_tst_d_wr_addr,
    output ib_dq_t [PES-1:0]              sgr_tst_d_wr_data,
    output logic   [PES-1:0]              sgr_tst_u_rd_en,
    output logic   [PES-1:0][TST_UAW-1:0] sgr_tst_u_rd_addr,
    output logic   [PES-1:0][ CBIN_W-1:0] sgr_tst_u_rd_bin,
    input  ib_u_t  [PES-1:0]              tst_sgr_u_rd_data,
    output logic   [PES-1:0]              sgr_tst_u_wr_en,
    output logic   [PES-1:0][TST_UAW-1:0] sgr_tst_u_wr_addr,
    output ib_u_t  [PES-1:0]              sgr_tst_u_wr_data,

    // SOLVER
    input  logic                                   slv_sgr_hold,
    input  logic                                   slv_sgr_back,
    input  logic        [CHAINS-1:0][CBIN_MAX-1:0] slv_sgr_avail,
    input  ib_sgr_row_t [CHAINS-1:0]               slv_sgr_row,
    input  ib_sgr_w_t   [CHAINS-1:0]               slv_sgr_weight,
    input  ib_sgr_x_t   [CHAINS-1:0]               slv_sgr_rd_data,
    input  ib_sgr_pf_t                             slv_sgr_rcp_value,
    output ib_sgr_pf_t                             sgr_slv_rcp_value,
    output logic        [CHAINS-1:0]               sgr_slv_take,
    output logic        [CHAINS-1:0]               sgr_slv_rd_en,
    output logic        [CHAINS-1:0]               sgr_slv_retire,
    output logic        [CHAINS-1:0][  CBIN_W-1:0] sgr_slv_retire_bin,
    output ib_sgr_row_t [CHAINS-1:0]               sgr_slv_retire_row,
    output ib_sgr_w_t   [CHAINS-1:0]               sgr_slv_retire_weight,
    output logic        [CHAINS-1:0]               sgr_slv_result_valid,
    output ib_sgr_x_t   [CHAINS-1:0]               sgr_slv_result_data,
    output logic        [NCNT_W-1:0]               sgr_slv_n_elem,
    output logic        [KLOG_W-1:0]               sgr_slv_k_log2,

    // RETIRE, SWEEP AND STATUS
    output logic [CHAINS-1:0]             sgr_tst_retire,
    output logic [CHAINS-1:0][CBIN_W-1:0] sgr_tst_retire_bin,
    output logic                          sgr_tst_sweep,
    output logic                          sgr_tst_gen,
    output logic                          sgr_tst_idle,
    output logic                          sgr_slv_settled,     // no change registered or settling
    output logic [CHAINS-1:0]             sgr_ctrl_row
);

  localparam int unsigned SETTLE = 3;  // mode registers and PE configuration after a flip
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);
  localparam int unsigned LAM_WAIT = RCP_LAT + 1;
  localparam int unsigned LAM_WAIT_W = $clog2(LAM_WAIT + 1);
  localparam int unsigned LAM_LZ_W = $clog2(LAMBDA_W + 1);

  // MODE IN USE
  logic gen_q;
  logic [NCNT_W-1:0] n_elem_q;
  logic [KLOG_W-1:0] k_log2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_elem_q <= NCNT_W'(2);
      k_log2_q <= KLOG_W'(KLOG_MIN);
    end else begin
      n_elem_q <= ctrl_mode[gen_q].n_elem;
      k_log2_q <= ctrl_mode[gen_q].k_log2;
    end
  end

  // GENERATION CHANGE
  // The decimator names the generation to train in, which moves on only
  // once the old mode's buffers are released. A change stops admission, and
  // once every row in flight has retired the store sweeps, the generation
  // flips, and admission goes on in the new mode after the mode registers
  // have settled. This runs whether or not the new mode offers a row.
  logic [CHAINS-1:0] chain_idle;
  logic change_wanted;
  logic change_q;
  logic idle_q;
  logic sweep_q;
  logic [SETTLE_W-1:0] settle_q;
  logic flip;

  assign change_wanted = !slv_sgr_hold && trn_sgr_gen_valid && trn_sgr_gen != gen_q;

  assign flip = change_q && idle_q && !sweep_q && settle_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_q <= 1'b0;
      change_q <= 1'b0;
      idle_q <= 1'b1;
      sweep_q <= 1'b0;
      settle_q <= SETTLE_W'(SETTLE);
    end else if (ctrl_dp_clear) begin
      change_q <= 1'b0;
      idle_q   <= 1'b1;
      sweep_q  <= 1'b0;
      settle_q <= SETTLE_W'(SETTLE);
    end else begin
      change_q <= change_wanted;
      idle_q   <= &chain_idle;
      sweep_q  <= flip;
      if (flip) begin
        gen_q <= !gen_q;
        settle_q <= SETTLE_W'(SETTLE);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - SETTLE_W'(1);
      end
    end
  end

  assign sgr_tst_sweep = sweep_q;
  assign sgr_tst_gen = gen_q;
  assign sgr_tst_idle = idle_q;
  assign sgr_slv_settled = !change_q && !sweep_q && settle_q == '0;

  // LAMBDA RECIPROCAL
  // linv = sh(rcp(pf(L)), 16) is formed continuously from the register, and
  // admission waits until it matches the value a row samples. While the
  // solver holds the array the unit serves its reciprocals instead.
  logic [LAMBDA_W-1:0] lambda_q;
  logic [LAM_WAIT_W-1:0] lambda_wait_q;
  ib_sgr_pf_t lambda_pf;
  ib_sgr_pf_t lambda_rcp;
  logic lambda_ready;
  ib_sgr_pf_t linv;
  logic [LAM_LZ_W-1:0] lambda_bits;

  always_comb begin
    lambda_bits = '0;
    for (int bit_index = 0; bit_index < LAMBDA_W; bit_index++) begin
      if (lambda_q[bit_index]) lambda_bits = LAM_LZ_W'(bit_index + 1);
    end
    lambda_pf.man = PF_M_W'(lambda_q) << (LAM_LZ_W'(PF_M_W) - lambda_bits);
    lambda_pf.exp = PFX_W'(lambda_bits) - PFX_W'(PF_M_W);
    if (lambda_q == '0) lambda_pf = PF_ZERO;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lambda_q <= '0;
      lambda_wait_q <= LAM_WAIT_W'(LAM_WAIT);
    end else begin
      lambda_q <= ctrl_sgr_lambda;
      if (ctrl_sgr_lambda != lambda_q || slv_sgr_hold) begin
        lambda_wait_q <= LAM_WAIT_W'(LAM_WAIT);
      end else if (lambda_wait_q != '0) begin
        lambda_wait_q <= lambda_wait_q - LAM_WAIT_W'(1);
      end
    end
  end

  ib_sgr_rcp u_lambda_rcp (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b1),
      .in_value(slv_sgr_hold ? slv_sgr_rcp_value : lambda_pf),
      .out_valid(lambda_ready),
      .out_value(lambda_rcp)
  );

  assign sgr_slv_rcp_value = lambda_rcp;
  assign linv.man = lambda_rcp.man;
  assign linv.exp = (lambda_rcp.man == '0) ? '0 : lambda_rcp.exp + PFX_W'(LAMBDA_W);

  // CHAINS
  logic admit_base;

  assign admit_base = !change_q && !change_wanted && settle_q == '0 && lambda_wait_q == '0
      && lambda_ready;

  assign sgr_slv_n_elem = n_elem_q;
  assign sgr_slv_k_log2 = k_log2_q;

  // A take leaves the clock after its admission, so it is routed by the hold
  // of that clock. The registered copy also keeps the solver's hold off the
  // path to the take and read outputs, and it selects the offer that the
  // bin choice searches, so the hold does not run into that search either.
  // The solver changes the hold only while the array is idle and offers
  // nothing in the clock of a change, so admission stops for that one clock
  // and a row's reads follow the same copy.
  logic hold_q;
  logic admit_held;
  logic hold_steady;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= slv_sgr_hold;
    end
  end

  assign hold_steady = slv_sgr_hold == hold_q;
  assign admit_held  = hold_steady && hold_q;

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    localparam int unsigned FIRST = chain * CHAIN_PES;
    logic take;
    logic rd_en;

    // Solve rows are taken and read from the solver, never from the buffer.
    assign sgr_trn_take[chain]  = take && !hold_q;
    assign sgr_slv_take[chain]  = take && hold_q;
    assign sgr_trn_rd_en[chain] = rd_en && !hold_q;
    assign sgr_slv_rd_en[chain] = rd_en && hold_q;

    ib_sgr_chain #(
        .PE_COUNT(CHAIN_PES)
    ) u_chain (
        .clk(clk),
        .rst_n(rst_n),
        .clear(ctrl_dp_clear),
        .n_elem(n_elem_q),
        .k_log2(k_log2_q),
        .admit_enable(admit_held
            || (hold_steady && !hold_q && admit_base && trn_sgr_offer[chain].gen == gen_q)),
        .lambda(lambda_q),
        .linv(linv),
        .solve_mode(slv_sgr_hold),
        .back_phase(slv_sgr_back),
        .solve_row(slv_sgr_row[chain]),
        .solve_weight(slv_sgr_weight[chain]),
        .solve_x(slv_sgr_rd_data[chain]),
        .result_valid(sgr_slv_result_valid[chain]),
        .result_data(sgr_slv_result_data[chain]),
        .avail(hold_q ? slv_sgr_avail[chain] : trn_sgr_offer[chain].avail),
        .take(take),
        .take_bin(sgr_trn_take_bin[chain]),
        .rd_en(rd_en),
        .rd_bin(sgr_trn_rd_bin[chain]),
        .rd_elem(sgr_trn_rd_elem[chain]),
        .rd_data(trn_sgr_rd_data[chain]),
        .adm_valid(sgr_tst_adm_valid[chain]),
        .adm_req(sgr_tst_adm_req[chain]),
        .adm(tst_sgr_adm[chain]),
        .d_rd_en(sgr_tst_d_rd_en[FIRST+:CHAIN_PES]),
        .d_rd_addr(sgr_tst_d_rd_addr[FIRST+:CHAIN_PES]),
        .d_rd_data(tst_sgr_d_rd_data[FIRST+:CHAIN_PES]),
        .d_wr_en(sgr_tst_d_wr_en[FIRST+:CHAIN_PES]),
        .d_wr_addr(sgr_tst_d_wr_addr[FIRST+:CHAIN_PES]),
        .d_wr_data(sgr_tst_d_wr_data[FIRST+:CHAIN_PES]),
        .u_rd_en(sgr_tst_u_rd_en[FIRST+:CHAIN_PES]),
        .u_rd_addr(sgr_tst_u_rd_addr[FIRST+:CHAIN_PES]),
        .u_rd_bin(sgr_tst_u_rd_bin[FIRST+:CHAIN_PES]),
        .u_rd_data(tst_sgr_u_rd_data[FIRST+:CHAIN_PES]),
        .u_wr_en(sgr_tst_u_wr_en[FIRST+:CHAIN_PES]),
        .u_wr_addr(sgr_tst_u_wr_addr[FIRST+:CHAIN_PES]),
        .u_wr_data(sgr_tst_u_wr_data[FIRST+:CHAIN_PES]),
        .retire(sgr_slv_retire[chain]),
        .retire_bin(sgr_slv_retire_bin[chain]),
        .retire_row(sgr_slv_retire_row[chain]),
        .retire_weight(sgr_slv_retire_weight[chain]),
        .idle(chain_idle[chain])
    );
  end

  // Only training rows clear a sweep flag or count as a trained row.
  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_retire
    assign sgr_tst_retire[chain] = sgr_slv_retire[chain]
        && sgr_slv_retire_row[chain].kind == KIND_TRAIN;
    assign sgr_tst_retire_bin[chain] = sgr_slv_retire_bin[chain];
  end

  assign sgr_ctrl_row = sgr_tst_retire;

endmodule
