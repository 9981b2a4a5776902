// Loading values and reciprocals of the weight solver.
module ib_slv_values
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    parameter int unsigned GROUP_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_dp_clear,

    // SEQUENCER
    input  logic                                  idle,
    input  logic                                  stopping,
    input  logic                                  hold,
    input  logic       [    EPS_W-1:0]            eps,
    input  logic       [  FLOOR_W-1:0]            floor,
    input  logic       [   NCNT_W-1:0]            n_elem,
    input  logic       [SLOT_WC_W-1:0]            slot_last,
    input  logic                                  setup_issue,
    input  logic                                  values_start,
    input  logic       [  GROUP_W-1:0]            values_group,
    input  logic       [SLOT_WC_W-1:0]            offer_slot,
    input  logic       [   BEAM_W-1:0]            offer_beam,
    input  logic                                  scan,          // forward rows are scan steps
    input  logic       [  GROUP_W-1:0]            group,
    input  logic       [   CHAINS-1:0][DIR_W-1:0] retire_index,  // beam, or direction of a scan
    output logic                                  rn_done,
    output logic                                  values_done,
    output logic                                  values_quiet,
    output logic                                  recip_idle,
    output ib_sgr_w_t  [   CHAINS-1:0]            offer_w0,
    output ib_sgr_pf_t [   CHAINS-1:0]            offer_r,

    // TRAINING ARRAY
    output ib_sgr_pf_t                           slv_sgr_rcp_value,
    input  ib_sgr_pf_t                           sgr_slv_rcp_value,
    input  logic        [CHAINS-1:0]             sgr_slv_retire,
    input  logic        [CHAINS-1:0][CBIN_W-1:0] sgr_slv_retire_bin,
    input  ib_sgr_row_t [CHAINS-1:0]             sgr_slv_retire_row,
    input  ib_sgr_w_t   [CHAINS-1:0]             sgr_slv_retire_weight,

    // STATE STORE
    output logic [CBIN_W-1:0]              slv_tst_bin,
    input  logic [CHAINS-1:0][  EXP_W-1:0] tst_slv_exp,
    input  logic [CHAINS-1:0][SGR_D_W-1:0] tst_slv_trace,

    // SCAN RESULTS
    output logic        slv_scn_valid,
    output ib_scn_res_t slv_scn_res
);

  localparam int unsigned ITEM_W = SLOT_WC_W + 1;  // slot and chain of a loading value
  localparam int unsigned VALUE_LAT = 5;  // store answer to s_k
  localparam int unsigned W_SHIFT = 2 * X_LOAD_LOG;  // w0 = X_LOAD^2 / s_k
  localparam int unsigned EPS_FRAC = 16;
  localparam int unsigned R_DEPTH = 4;

  typedef enum logic [1:0] {
    RCP_N,
    RCP_W0,
    RCP_R,
    RCP_SCAN
  } rcp_kind_e;

  function automatic logic pf_less(input ib_sgr_pf_t a, input ib_sgr_pf_t b);
    if (a.man == '0) return b.man != '0;
    if (b.man == '0) return 1'b0;
    if (a.exp != b.exp) return a.exp < b.exp;
    return a.man < b.man;
  endfunction

  // LOADING VALUES
  // Item i of a group is chain i[0] of slot i div 2. The state store
  // answers a clock after the bin, and s_k goes to the array's reciprocal
  // unit VALUE_LAT clocks after that. The trace and eps are normalized in
  // a stage of their own, because the normalization and the first product
  // together do not fit behind the input budget.
  logic [ITEM_W:0] item_q;
  logic [ITEM_W:0] item_count;
  logic item_valid;
  logic values_run_q;
  logic values_done_q;
  logic [GROUP_W-1:0] values_group_q;
  logic [VALUE_LAT:0] value_valid_q;
  logic [ITEM_W-1:0] value_item_q[VALUE_LAT+1];
  ib_sgr_pf_t rn_q;  // 1/N
  ib_sgr_pf_t trace_pf;
  ib_sgr_pf_t eps_pf;
  ib_sgr_pf_t floor_pf;
  ib_sgr_pf_t product_one;
  ib_sgr_pf_t product_two;
  ib_sgr_pf_t floor_s2_q;
  ib_sgr_pf_t floor_s3_q;
  ib_sgr_pf_t floor_s4_q;
  ib_sgr_pf_t floor_s5_q;
  ib_sgr_pf_t floor_s6_q;
  ib_sgr_pf_t trace_pf_s1_q;
  ib_sgr_pf_t eps_pf_q;
  ib_sgr_pf_t load_value;
  logic signed [EXP_W-1:0] value_exp;
  logic [SGR_D_W-1:0] value_trace;

  assign item_count = (ITEM_W + 1)'({slot_last, 1'b1}) + 1'b1;
  assign item_valid = values_run_q && item_q < item_count;
  assign slv_tst_bin = CBIN_W'({values_group_q, item_q[ITEM_W-1:1]});
  assign value_exp = tst_slv_exp[value_item_q[0][0]];
  assign value_trace = tst_slv_trace[value_item_q[0][0]];
  assign trace_pf = pf_of48(PF_INT_W'(value_trace));
  assign eps_pf = pf_of48(PF_INT_W'(eps));
  assign floor_pf = pf_of48(PF_INT_W'(floor));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_valid_q <= '0;
    end else if (ctrl_dp_clear) begin
      value_valid_q <= '0;
    end else begin
      value_valid_q <= {value_valid_q[VALUE_LAT-1:0], item_valid};
    end
  end

  always_ff @(posedge clk) begin
    value_item_q[0] <= item_q[ITEM_W-1:0];
    for (int stage = 1; stage <= VALUE_LAT; stage++) begin
      value_item_q[stage] <= value_item_q[stage-1];
    end
    floor_s2_q <= (floor_pf.man == '0) ? PF_ZERO : '{
        exp: floor_pf.exp - PFX_W'(value_exp),
        man: floor_pf.man
    };
    floor_s3_q <= floor_s2_q;
    floor_s4_q <= floor_s3_q;
    floor_s5_q <= floor_s4_q;
    floor_s6_q <= floor_s5_q;
    eps_pf_q <= eps_pf;
    if (value_valid_q[0]) begin
      trace_pf_s1_q <= trace_pf;
    end
  end

  // e_k as read for the loading, reported with every scan result of the bin
  logic signed [CHAINS-1:0][SLOTS_WC-1:0][EXP_W-1:0] exp_q;

  always_ff @(posedge clk) begin
    if (value_valid_q[0]) begin
      exp_q[value_item_q[0][0]][value_item_q[0][ITEM_W-1:1]] <= value_exp;
    end
  end

  ib_sgr_pfmul u_trace_eps (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(value_valid_q[1]),
      .in_a(trace_pf_s1_q),
      .in_b(eps_pf_q),
      .adjust_s1('0),
      .out_value(product_one)
  );

  ib_sgr_pfmul u_over_n (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(value_valid_q[3]),
      .in_a(product_one),
      .in_b(rn_q),
      .adjust_s1(-PFX_W'(EPS_FRAC)),
      .out_value(product_two)
  );

  assign load_value = pf_less(product_two, floor_s6_q) ? floor_s6_q : product_two;

  // r QUEUES
  // s is the row weight a forward row retires with. Rows of a chain may
  // retire in consecutive clocks, so each chain queues its own.
  typedef struct packed {
    logic [SLOT_WC_W-1:0] slot;
    logic [DIR_W-1:0]     index;
    ib_sgr_pf_t           s;
  } r_entry_t;

  logic [CHAINS-1:0] r_wait;
  r_entry_t [CHAINS-1:0] r_head;
  logic [CHAINS-1:0] r_push;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CHAINS-1:0] r_room;  // watched by the checker
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHAINS-1:0] r_pop;
  logic r_issue;
  logic r_chain;

  assign r_issue = r_wait != '0 && !setup_issue && !value_valid_q[VALUE_LAT];
  assign r_chain = !r_wait[0];

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_r
    r_entry_t entry;

    assign entry.slot = sgr_slv_retire_bin[chain][SLOT_WC_W-1:0];
    assign entry.index = retire_index[chain];
    assign entry.s = sgr_slv_retire_weight[chain].value;
    assign r_pop[chain] = r_issue && r_chain == 1'(chain);
    assign r_push[chain] = sgr_slv_retire[chain] && hold
        && sgr_slv_retire_row[chain].kind == KIND_FORWARD;

    /* verilator lint_off PINCONNECTEMPTY */
    ib_fifo #(
        .WIDTH($bits(r_entry_t)),
        .DEPTH(R_DEPTH)
    ) u_r (
        .clk(clk),
        .rst_n(rst_n),
        .clear(ctrl_dp_clear || idle),
        .in_valid(r_push[chain]),
        .in_ready(r_room[chain]),
        .in_data(entry),
        .out_valid(r_wait[chain]),
        .out_ready(r_pop[chain]),
        .out_data(r_head[chain]),
        .count()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // RECIPROCAL ISSUE
  // One operand a clock goes to the array's unit: 1/N, then s_k of every
  // item, then s of every (chain, bin, beam) of the group.
  logic [RCP_LAT:0] rcp_valid_q;
  rcp_kind_e rcp_kind_q[RCP_LAT+1];
  logic [ITEM_W+DIR_W-1:0] rcp_tag_q[RCP_LAT+1];
  logic rcp_zero_q[RCP_LAT+1];
  logic rcp_issue;
  rcp_kind_e rcp_kind;
  logic [ITEM_W+DIR_W-1:0] rcp_tag;
  ib_sgr_pf_t rcp_operand;

  always_comb begin
    rcp_issue = 1'b0;
    rcp_kind = RCP_N;
    rcp_tag = '0;
    rcp_operand = PF_ZERO;
    if (setup_issue) begin
      rcp_issue   = 1'b1;
      rcp_operand = pf_of48(PF_INT_W'(n_elem));
    end else if (value_valid_q[VALUE_LAT]) begin
      rcp_issue = 1'b1;
      rcp_kind = RCP_W0;
      rcp_tag = (ITEM_W + DIR_W)'(value_item_q[VALUE_LAT]);
      rcp_operand = load_value;
    end else if (r_issue) begin
      rcp_issue = 1'b1;
      rcp_kind = scan ? RCP_SCAN : RCP_R;
      rcp_tag = {r_head[r_chain].slot, r_chain, r_head[r_chain].index};
      rcp_operand = r_head[r_chain].s;
    end
  end

  // The operand leaves through a register, so its answer comes a clock
  // later than the unit's own latency.
  ib_sgr_pf_t rcp_operand_q;

  always_ff @(posedge clk) begin
    rcp_operand_q <= rcp_operand;
  end

  assign slv_sgr_rcp_value = rcp_operand_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcp_valid_q <= '0;
    end else if (ctrl_dp_clear) begin
      rcp_valid_q <= '0;
    end else begin
      rcp_valid_q <= {rcp_valid_q[RCP_LAT-1:0], rcp_issue};
    end
  end

  always_ff @(posedge clk) begin
    rcp_kind_q[0] <= rcp_kind;
    rcp_tag_q[0]  <= rcp_tag;
    rcp_zero_q[0] <= rcp_operand.man == '0;
    for (int stage = 1; stage <= RCP_LAT; stage++) begin
      rcp_kind_q[stage] <= rcp_kind_q[stage-1];
      rcp_tag_q[stage]  <= rcp_tag_q[stage-1];
      rcp_zero_q[stage] <= rcp_zero_q[stage-1];
    end
  end

  assign recip_idle   = r_wait == '0 && rcp_valid_q == '0;
  assign values_quiet = !values_run_q && value_valid_q == '0;

  // RECIPROCAL RESULTS
  // The unit's answer is read RCP_LAT clocks after the operand register. A
  // zero operand gives a zero result: no 1/N, an absorbed loading row, or
  // r = 0.
  logic rcp_done;
  ib_sgr_pf_t rcp_result;
  logic [SLOT_WC_W-1:0] done_slot;
  logic done_chain;
  logic [DIR_W-1:0] done_index;
  ib_sgr_pf_t [CHAINS-1:0][SLOTS_WC-1:0][BEAM_MAX-1:0] r_q;
  ib_sgr_w_t [CHAINS-1:0][SLOTS_WC-1:0] w0_q;

  assign rcp_done = rcp_valid_q[RCP_LAT];
  assign rcp_result = rcp_zero_q[RCP_LAT] ? PF_ZERO : sgr_slv_rcp_value;
  assign {done_slot, done_chain, done_index} = rcp_tag_q[RCP_LAT];
  assign rn_done = rcp_done && rcp_kind_q[RCP_LAT] == RCP_N;

  always_ff @(posedge clk) begin
    if (rcp_done && rcp_kind_q[RCP_LAT] == RCP_N) begin
      rn_q <= rcp_result;
    end
    if (rcp_done && rcp_kind_q[RCP_LAT] == RCP_W0) begin
      w0_q[rcp_tag_q[RCP_LAT][0]][rcp_tag_q[RCP_LAT][ITEM_W-1:1]] <= '{
          absorbed: rcp_zero_q[RCP_LAT],
          value: '{exp: rcp_result.exp + PFX_W'(W_SHIFT), man: rcp_result.man}
      };
    end
    if (rcp_done && rcp_kind_q[RCP_LAT] == RCP_R) begin
      r_q[done_chain][done_slot][done_index[BEAM_W-1:0]] <= rcp_result;
    end
  end

  // SCAN RESULTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_scn_valid <= 1'b0;
    end else if (ctrl_dp_clear) begin
      slv_scn_valid <= 1'b0;
    end else begin
      slv_scn_valid <= rcp_done && rcp_kind_q[RCP_LAT] == RCP_SCAN;
    end
  end

  always_ff @(posedge clk) begin
    if (rcp_done && rcp_kind_q[RCP_LAT] == RCP_SCAN) begin
      slv_scn_res <= '{
          bin: BIN_W'({group, done_slot, done_chain}),
          dir: done_index,
          zero: rcp_zero_q[RCP_LAT],
          exp: exp_q[done_chain][done_slot],
          r: rcp_result
      };
    end
  end

  // VALUES WALK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_q <= '0;
      values_run_q <= 1'b0;
      values_done_q <= 1'b0;
      values_group_q <= '0;
    end else if (ctrl_dp_clear || idle || stopping) begin
      item_q <= '0;
      values_run_q <= 1'b0;
      values_done_q <= 1'b0;
      values_group_q <= '0;
    end else if (values_start) begin
      item_q <= '0;
      values_run_q <= 1'b1;
      values_done_q <= 1'b0;
      values_group_q <= values_group;
    end else begin
      if (item_valid) begin
        item_q <= item_q + 1'b1;
      end else begin
        values_run_q <= 1'b0;
      end
      if (rcp_done && rcp_kind_q[RCP_LAT] == RCP_W0
          && rcp_tag_q[RCP_LAT][ITEM_W-1:0] == ITEM_W'(item_count - 1'b1)) begin
        values_done_q <= 1'b1;
      end
    end
  end

  assign values_done = values_done_q;

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_offer
    assign offer_w0[chain] = w0_q[chain][offer_slot];
    assign offer_r[chain]  = r_q[chain][offer_slot][offer_beam];
  end

endmodule
