// Commit request pipeline of ib_ingress against mutant M171, which sets its second stage on a clear.
module ib_mutant_eq_m171_fv
  import ib_pkg::*;
(
    input logic clk,
    input logic free_rst_n,
    input logic [LANES-1:0] rx_tvalid,
    input logic [LANES-1:0][31:0] rx_tdata,
    input logic [LANES-1:0] rx_tuser,
    input ib_mode_t [1:0] ctrl_mode,
    input logic ctrl_dp_hold,
    input logic ctrl_dp_clear,
    input logic ctrl_ing_mode_req,
    input logic ctrl_ing_commit_req
);

  // RESET
  // The first clock is in reset, and a reset may come again at any clock.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT
  logic rst_n;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = free_rst_n && !start_q;

  // DESIGN
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] rx_tready;
  logic ing_ctrl_mode_ack;
  logic ing_ctrl_commit_ack;
  logic ing_ctrl_gen;
  logic ing_ctrl_locked;
  logic ing_ctrl_sync_err;
  logic ing_ctrl_frame;
  logic ing_afb_valid;
  ib_col_t ing_afb_col;
  ib_in_t [LANES-1:0] ing_afb_data;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_ingress u_ingress (.*);

  // CLOCKS AFTER A CLEAR
  // The mutant's second stage differs from the design's in the first clock
  // after a clear, and its arm flag may differ in the second.
  logic first_q;
  logic second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q  <= 1'b0;
      second_q <= 1'b0;
    end else begin
      first_q  <= ctrl_dp_clear;
      second_q <= first_q && !ctrl_dp_clear;
    end
  end

  // PREMISES
  // In the first clock the arm flag is low, so neither form takes a commit
  // and the mutant keeps the flag low. In the second the second stage is low
  // in both forms, so again neither takes and both raise the flag.
  always_comb begin
    if (rst_n && first_q) begin
      a_m171_armed : assert (!u_ingress.commit_armed_q);
      a_m171_first : assert (!u_ingress.commit_req_q1 && !u_ingress.commit_req_q2);
    end
    if (rst_n && second_q) begin
      a_m171_second : assert (!u_ingress.commit_req_q2);
    end
  end

  // MUTANT PIPELINE
  // The mutant's two registers, stepped by the design's own terms, must take
  // the same commits and match the design again from the third clock.
  logic req_mutant_q2;
  logic armed_mutant_q;
  logic take_mutant;

  assign take_mutant = u_ingress.at_frame_start && req_mutant_q2 && armed_mutant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_mutant_q2  <= 1'b0;
      armed_mutant_q <= 1'b0;
    end else if (ctrl_dp_clear) begin
      req_mutant_q2  <= 1'b1;
      armed_mutant_q <= 1'b0;
    end else begin
      req_mutant_q2 <= u_ingress.commit_req_q1;
      if (u_ingress.release_col && take_mutant) begin
        armed_mutant_q <= 1'b0;
      end else if (!req_mutant_q2) begin
        armed_mutant_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_m171_take : assert (take_mutant == u_ingress.commit_take);
    end
    if (rst_n && !first_q && !second_q) begin
      a_m171_same :
      assert (req_mutant_q2 == u_ingress.commit_req_q2 &&
              armed_mutant_q == u_ingress.commit_armed_q);
    end
  end

endmodule
