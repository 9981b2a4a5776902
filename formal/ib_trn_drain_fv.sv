// Training drain after a hold against the rule the solver harness assumes.
module ib_trn_drain_fv
  import ib_pkg::*;
#(
    parameter int unsigned DRAIN_MAX = 4  // clocks of drain the solver harness allows
) (
    input logic clk,

    // FREE CHOICES
    input ib_mode_t [       1:0]             free_mode,
    input logic                              free_enable,
    input logic     [ UPD_W-1:0]             free_period,
    input logic                              free_hold,
    input logic                              free_mark,
    input logic                              free_valid,
    input logic                              free_first,
    input ib_blk_t                           free_blk,
    input ib_pair_t [ LANES-1:0]             free_data,
    input logic     [CHAINS-1:0]             free_take,
    input logic     [CHAINS-1:0][CBIN_W-1:0] free_take_bin,
    input logic     [CHAINS-1:0]             free_rd_en,
    input logic     [CHAINS-1:0][CBIN_W-1:0] free_rd_bin,
    input logic     [CHAINS-1:0][ELEM_W-1:0] free_rd_elem,
    input logic                              free_ctrl_take
);

  localparam int unsigned DRAIN_W = 4;

  // RESET
  // The proof starts from this initial value, as nothing above the harness
  // can reset it.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT

  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  // SOLVER
  // A mark comes only with the rise of the hold, and control takes a
  // boundary only while the hold is low.
  logic hold_q;
  logic mark;
  logic ctrl_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= free_hold;
    end
  end

  assign mark = free_mark && free_hold && !hold_q;
  assign ctrl_take = free_ctrl_take && !free_hold;

  // DECIMATOR
  logic trn_slv_early;
  // verilator lint_off UNUSEDSIGNAL
  ib_trn_offer_t [CHAINS-1:0] trn_sgr_offer;
  ib_trn_elem_t [CHAINS-1:0] trn_sgr_rd_data;
  logic trn_sgr_gen_valid;
  logic trn_sgr_gen;
  logic trn_ctrl_skip;
  logic trn_ctrl_busy;
  logic trn_ctrl_boundary;
  // verilator lint_on UNUSEDSIGNAL

  ib_trn u_trn (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(1'b0),
      .ctrl_mode(free_mode),
      .ctrl_trn_enable(free_enable),
      .ctrl_trn_period(free_period),
      .slv_trn_hold(free_hold),
      .slv_trn_mark(mark),
      .cal_ctn_valid(free_valid),
      .cal_ctn_first(free_first),
      .cal_ctn_blk(free_blk),
      .cal_ctn_data(free_data),
      .trn_sgr_offer(trn_sgr_offer),
      .sgr_trn_take(free_take),
      .sgr_trn_take_bin(free_take_bin),
      .sgr_trn_rd_en(free_rd_en),
      .sgr_trn_rd_bin(free_rd_bin),
      .sgr_trn_rd_elem(free_rd_elem),
      .trn_sgr_rd_data(trn_sgr_rd_data),
      .trn_sgr_gen_valid(trn_sgr_gen_valid),
      .trn_sgr_gen(trn_sgr_gen),
      .trn_ctrl_skip(trn_ctrl_skip),
      .trn_ctrl_busy(trn_ctrl_busy),
      .trn_ctrl_boundary(trn_ctrl_boundary),
      .ctrl_trn_take(ctrl_take),
      .trn_slv_early(trn_slv_early)
  );

  // DRAIN AGE
  // Clocks the hold has been up, as the solver harness counts them.
  logic [DRAIN_W-1:0] drain_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !free_hold) begin
      drain_q <= '0;
    end else if (drain_q != '1) begin
      drain_q <= drain_q + DRAIN_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_drain : assert (drain_q < DRAIN_W'(DRAIN_MAX) || !trn_slv_early);
    end
  end

endmodule
