// Generation change sequence of ib_sgr against the change flag that mutant M205 sets on a clear.
module ib_mutant_m205_fv
  import ib_pkg::*;
#(
    // As ib_sgr declares them
    localparam int unsigned SETTLE = 3,
    localparam int unsigned SETTLE_W = $clog2(SETTLE + 1)
) (
    input logic clk,

    input logic free_clear,
    input logic free_hold,
    input logic free_gen_valid,
    input logic free_gen,
    input logic free_idle,
    input logic free_lambda_steady  // lambda wait done and reciprocal ready
);

  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT
  logic rst_n;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  // FORMS
  // Form 0 is the design, form 1 the mutant as the runner applies it (the
  // clear branch) and form 2 the same change in the reset branch.
  localparam int unsigned FORMS = 3;

  logic [FORMS-1:0] gen_q;
  logic [FORMS-1:0] change_q;
  logic [FORMS-1:0] idle_q;
  logic [FORMS-1:0] sweep_q;
  logic [FORMS-1:0][SETTLE_W-1:0] settle_q;
  logic [FORMS-1:0] change_wanted;
  logic [FORMS-1:0] flip;
  logic [FORMS-1:0] admit_base;
  logic [FORMS-1:0] settled;

  for (genvar form = 0; form < FORMS; form++) begin : g_form
    assign change_wanted[form] = !free_hold && free_gen_valid && free_gen != gen_q[form];
    assign flip[form] = change_q[form] && idle_q[form] && !sweep_q[form] && settle_q[form] == '0;
    assign admit_base[form] = !change_q[form] && !change_wanted[form] && settle_q[form] == '0
        && free_lambda_steady;
    assign settled[form] = !change_wanted[form] && !change_q[form] && !sweep_q[form]
        && settle_q[form] == '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gen_q[form] <= 1'b0;
        change_q[form] <= form == 2;
        idle_q[form] <= 1'b1;
        sweep_q[form] <= 1'b0;
        settle_q[form] <= SETTLE_W'(SETTLE);
      end else if (free_clear) begin
        change_q[form] <= form == 1;
        idle_q[form]   <= 1'b1;
        sweep_q[form]  <= 1'b0;
        settle_q[form] <= SETTLE_W'(SETTLE);
      end else begin
        change_q[form] <= change_wanted[form];
        idle_q[form]   <= free_idle;
        sweep_q[form]  <= flip[form];
        if (flip[form]) begin
          gen_q[form] <= !gen_q[form];
          settle_q[form] <= SETTLE_W'(SETTLE);
        end else if (settle_q[form] != '0) begin
          settle_q[form] <= settle_q[form] - SETTLE_W'(1);
        end
      end
    end
  end

  // The flag is read only together with a zero settle count, and every
  // clock in which the forms hold different flags follows a clear or reset
  // edge that loaded the count with SETTLE.
  for (genvar form = 1; form < FORMS; form++) begin : g_check
    always_comb begin
      if (!start_q) begin
        a_m205_state : assert (gen_q[form] == gen_q[0] && idle_q[form] == idle_q[0]
            && sweep_q[form] == sweep_q[0] && settle_q[form] == settle_q[0]);
        a_m205_flag : assert (change_q[form] == change_q[0] || settle_q[0] == SETTLE_W'(SETTLE));
        a_m205_flip : assert (flip[form] == flip[0]);
        a_m205_admit : assert (admit_base[form] == admit_base[0]);
        a_m205_settled : assert (settled[form] == settled[0]);
      end
    end
  end

endmodule
