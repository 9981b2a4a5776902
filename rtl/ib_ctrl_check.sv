// Mode legality checker for rules 1 to 10 in two pipeline stages.
module ib_ctrl_check
  import ib_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [MODE_N_FIELD_W-1:0] regs_check_n_elem,
    input  logic [        KLOG_W-1:0] regs_check_k_log2,
    input  logic [MODE_M_FIELD_W-1:0] regs_check_m_beams,
    input  logic [      PERIOD_W-1:0] regs_check_p_period,
    input  logic [      PERIOD_W-1:0] regs_check_r_decim,
    input  logic                      regs_check_train_en,
    output logic [               3:0] check_reason_s2
);

  localparam int unsigned PROD_W = 9;  // N M up to 31 x 15
  localparam int unsigned TRI_W = 10;  // N (N + 1) / 2 up to 496
  localparam int unsigned WIDE_W = 17;  // shifted products and 16 P
  localparam int unsigned SMALL_W = 6;  // clamped R and P, row interval
  localparam logic [SMALL_W-1:0] SMALL_MAX = '1;

  // STAGE 1 INPUTS
  // N and M are judged from their whole register fields, so a value beyond
  // a narrow build's limit cannot wrap to a legal one.
  logic [MODE_N_FIELD_W-1:0] n_elem;
  logic [KLOG_W-1:0] k_log2;
  logic [MODE_M_FIELD_W-1:0] m_beams;
  logic [PERIOD_W-1:0] p_period;
  logic [PERIOD_W-1:0] r_decim;

  assign n_elem   = regs_check_n_elem;
  assign k_log2   = regs_check_k_log2;
  assign m_beams  = regs_check_m_beams;
  assign p_period = regs_check_p_period;
  assign r_decim  = regs_check_r_decim;

  // RANGES AND PRODUCTS
  // The K_LOG2 field holds values above the limit only in the reduced build.
  logic k_above;

  if (KLOG_MAX < 2 ** KLOG_W - 1) begin : g_k_above
    assign k_above = k_log2 > KLOG_W'(KLOG_MAX);
  end else begin : g_k_full
    assign k_above = 1'b0;
  end

  logic [5:1] range_fail;
  logic slots_fail;
  logic [SMALL_W-1:0] slots;
  logic [SMALL_W-1:0] p_small;
  logic [SMALL_W-1:0] r_small;
  logic [2*SMALL_W-1:0] rp_small;
  logic [SMALL_W-1:0] rows_even;
  logic [SMALL_W-1:0] n_plus_one;
  logic [TRI_W:0] tri_full;

  always_comb begin
    range_fail[1] = (n_elem < MODE_N_FIELD_W'(2)) || (n_elem > MODE_N_FIELD_W'(ELEM_MAX));
    range_fail[2] = (k_log2 < KLOG_W'(KLOG_MIN)) || k_above;
    range_fail[3] = (m_beams == '0) || (m_beams > MODE_M_FIELD_W'(BEAM_MAX));
    range_fail[4] = (p_period == '0) || (p_period > PERIOD_W'(PERIOD_MAX));
    range_fail[5] = (r_decim == '0) || (r_decim > PERIOD_W'(PERIOD_MAX));

    slots = (SMALL_W'(n_elem) + SMALL_W'(3)) >> 2;
    slots_fail = p_period < PERIOD_W'(slots);

    // Rule 10 only compares R P with at most 40. Both factors are clamped to
    // 63 and a 6 x 6 multiply replaces the 13 x 13 one.
    p_small = (p_period > PERIOD_W'(SMALL_MAX)) ? SMALL_MAX : SMALL_W'(p_period);
    r_small = (r_decim > PERIOD_W'(SMALL_MAX)) ? SMALL_MAX : SMALL_W'(r_decim);
    rp_small = p_small * r_small;

    rows_even = (SMALL_W'(n_elem) + SMALL_W'(9)) & ~SMALL_W'(1);
    n_plus_one = SMALL_W'(n_elem) + SMALL_W'(1);
    tri_full = (TRI_W + 1)'(n_elem) * (TRI_W + 1)'(n_plus_one);
  end

  logic [5:1] range_fail_s1;
  logic slots_fail_s1;
  logic [PROD_W-1:0] nm_s1;
  logic [TRI_W-1:0] tri_s1;
  logic [2*SMALL_W-1:0] rp_s1;
  logic [SMALL_W-1:0] rows_s1;
  logic [PERIOD_W-1:0] p_s1;
  logic [KLOG_W-1:0] k_log2_s1;
  logic train_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_fail_s1 <= '0;
      slots_fail_s1 <= 1'b0;
      nm_s1 <= '0;
      tri_s1 <= '0;
      rp_s1 <= '0;
      rows_s1 <= '0;
      p_s1 <= '0;
      k_log2_s1 <= '0;
      train_s1 <= 1'b0;
    end else begin
      range_fail_s1 <= range_fail;
      slots_fail_s1 <= slots_fail;
      nm_s1 <= PROD_W'(n_elem) * PROD_W'(m_beams);
      tri_s1 <= TRI_W'(tri_full >> 1);
      rp_s1 <= rp_small;
      rows_s1 <= rows_even;
      p_s1 <= p_period;
      k_log2_s1 <= k_log2;
      train_s1 <= regs_check_train_en;
    end
  end

  // BUDGET RULES
  logic [10:1] fail;
  logic [WIDE_W-1:0] rate_budget;
  logic [WIDE_W-1:0] weight_need;
  logic [WIDE_W-1:0] state_need;

  always_comb begin
    rate_budget = WIDE_W'(p_s1) << 4;
    weight_need = WIDE_W'(nm_s1) << k_log2_s1;
    state_need = WIDE_W'(tri_s1) << k_log2_s1;

    fail[5:1] = range_fail_s1;
    fail[6] = slots_fail_s1;
    fail[7] = WIDE_W'(nm_s1) > rate_budget;
    fail[8] = weight_need > WIDE_W'(WEIGHTS_PER_BANK);
    fail[9] = train_s1 && (state_need > WIDE_W'(STATE_ENTRIES_MAX));
    fail[10] = train_s1 && (rp_s1 < (2 * SMALL_W)'(rows_s1));
  end

  // LOWEST FAILING CODE
  logic [3:0] reason;

  always_comb begin
    reason = '0;
    for (int code = 10; code >= 1; code--) begin
      if (fail[code]) begin
        reason = 4'(code);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_reason_s2 <= '0;
    end else begin
      check_reason_s2 <= reason;
    end
  end

endmodule
