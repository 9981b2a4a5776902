// Weight output of the solver: backward solve results, weight queues and the store port.
module ib_slv_out
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 256,  // weights a chain may hold for the port
    localparam int unsigned OUT_CW = $clog2(OUT_DEPTH + 3),
    localparam int unsigned GROUPS_MAX = CBIN_MAX / SLOTS_WC,
    localparam int unsigned GROUP_W = (GROUPS_MAX > 1) ? $clog2(GROUPS_MAX) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic restart,  // a new refresh: forget the rows in flight
    input logic drop,  // an abort or a clear: empty the queues and the port

    input logic [ NCNT_W-1:0] n_elem,
    input logic [GROUP_W-1:0] group,

    // BACKWARD SOLVES TAKEN AND RETURNED
    input logic      [   CHAINS-1:0] take,
    input logic      [SLOT_WC_W-1:0] take_slot,
    input logic      [   BEAM_W-1:0] take_beam,
    input logic      [   CHAINS-1:0] result_valid,
    input ib_sgr_x_t [   CHAINS-1:0] result_data,

    output logic [CHAINS-1:0] room,  // a chain can take a backward solve's N weights
    output logic              idle,  // no weight held or due

    // WEIGHT STORE
    output logic                 slv_wst_wr_valid,
    output logic    [BEAM_W-1:0] slv_wst_wr_beam,
    output logic    [ BIN_W-1:0] slv_wst_wr_bin,
    output logic    [ELEM_W-1:0] slv_wst_wr_elem,
    output ib_wgt_t              slv_wst_wr_data,
    input  logic                 wst_slv_wr_ready
);

  localparam int unsigned W_ROUND = SLV_V_FRAC - WGT_BIAS;  // v LSB 2^-20 to the LSB at EXP 0
  localparam int unsigned EXP_TOP = SLV_V_W + 1 - WGT_M_W - W_ROUND;  // fits every v
  localparam int unsigned WIDE_W = SLV_V_W + 2;  // v sign-extended past the top rounding

  if (EXP_TOP >= 2 ** WGT_EXP_W) begin : g_exp_check
    $error("the weight exponent field cannot hold every v");
  end

  typedef struct packed {
    logic [CBIN_W-1:0] bin;
    logic [BEAM_W-1:0] beam;
    logic [ELEM_W-1:0] elem;
    ib_wgt_t           data;
  } out_t;

  // A part rounded by s bits fits the mantissa when v + 2^(s-1) has no
  // significant bit from WGT_M_W - 1 + s up. The flag is formed from the bits
  // of v alone, so the carry of the rounding stays out of the exponent choice.
  // The bits above the mantissa must be a sign run, and the half LSB added
  // carries into them only when the bits from s - 1 to WGT_M_W - 2 + s are
  // all ones.
  function automatic logic part_fits(input logic signed [SLV_V_W-1:0] value,
                                     input int unsigned shift);
    logic signed [WIDE_W-1:0] high;
    logic carry;
    high  = WIDE_W'(value) >>> (WGT_M_W - 1 + shift);
    carry = &WGT_M_W'(WIDE_W'(value) >> (shift - 1));
    part_fits = (high == '0 && !carry) || high == '1 || (high == -WIDE_W'(2) && carry);
  endfunction

  // The rounding keeps WGT_M_W + 1 bits, and its sum wraps only for a part
  // that does not fit, whose mantissa is never picked.
  function automatic logic signed [WGT_M_W-1:0] round_part(input logic signed [SLV_V_W-1:0] value,
                                                          input int unsigned shift);
    logic signed [WGT_M_W:0] kept;
    kept = (WGT_M_W + 1)'(WIDE_W'(value) >>> (shift - 1));
    round_part = WGT_M_W'((kept + (WGT_M_W + 1)'(1)) >>> 1);
  endfunction

  // WEIGHT WORD
  // EXP is the least e at which both parts of v, rounded by W_ROUND + e
  // bits, fit the mantissa. A part that fits at e fits at every larger e, so
  // the fit flags form a thermometer and its lowest set flag picks the word.
  function automatic ib_wgt_t weight_word(input ib_sgr_x_t v);
    logic [EXP_TOP:0] fits;
    logic [EXP_TOP:0] first;
    for (int e = 0; e <= EXP_TOP; e++) begin
      fits[e] = part_fits(v.re, W_ROUND + e) && part_fits(v.im, W_ROUND + e);
    end
    fits[EXP_TOP] = 1'b1;
    first = fits & ~(fits << 1);
    weight_word = '0;
    for (int e = 0; e <= EXP_TOP; e++) begin
      if (first[e]) begin
        weight_word = weight_word | ib_wgt_t'{
            exp: WGT_EXP_W'(e),
            im: round_part(v.im, W_ROUND + e),
            re: round_part(v.re, W_ROUND + e)
        };
      end
    end
  endfunction

  // RESULTS
  // A chain returns its backward solves in the order it took them, N
  // elements each, last element first. Room for a row's N weights is set
  // aside when it is taken, so the array never waits for the port.
  logic [CHAINS-1:0][OUT_CW-1:0] out_reserved_q;
  logic [CHAINS-1:0][OUT_CW-1:0] out_count;
  logic [CHAINS-1:0][OUT_CW-1:0] count_kept;
  logic [CHAINS-1:0][OUT_CW-1:0] reserved_kept;
  logic [CHAINS-1:0] room_kept_both;
  logic [CHAINS-1:0] room_kept_count;
  logic [CHAINS-1:0] room_kept_reserved;
  logic [CHAINS-1:0][OUT_CW-1:0] reserved_next;
  logic [CHAINS-1:0] room_q;
  logic [CHAINS-1:0] out_push;
  logic [CHAINS-1:0] out_pop;
  logic [CHAINS-1:0] out_valid;
  out_t [CHAINS-1:0] out_entry;
  out_t [CHAINS-1:0] out_head;
  logic [CHAINS-1:0][ELEM_W-1:0] result_elem_q;
  logic [CHAINS-1:0][SLOT_WC_W+BEAM_W-1:0] result_tag;
  logic [CHAINS-1:0] tag_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CHAINS-1:0] tag_valid;  // a result always finds its tag
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_result
    // row tags of the backward solves in flight, one at most per row tag
    /* verilator lint_off PINCONNECTEMPTY */
    ib_fifo #(
        .WIDTH(SLOT_WC_W + BEAM_W),
        .DEPTH(ROWS)
    ) u_tags (
        .clk(clk),
        .rst_n(rst_n),
        .clear(restart),
        .in_valid(take[chain]),
        .in_ready(),
        .in_data({take_slot, take_beam}),
        .out_valid(tag_valid[chain]),
        .out_ready(tag_pop[chain]),
        .out_data(result_tag[chain]),
        .count()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign reserved_next[chain] = restart ? '0
        : out_reserved_q[chain] + (take[chain] ? OUT_CW'(n_elem) : '0)
        - OUT_CW'(result_valid[chain]);
    assign room[chain] = room_q[chain];

    // The clears reach the solver late, so the room is formed for each case
    // of drop and restart and the clears only select it at the register.
    assign count_kept[chain] = out_count[chain] + OUT_CW'(result_valid[chain])
        - OUT_CW'(out_pop[chain]);
    assign reserved_kept[chain] = out_reserved_q[chain] + (take[chain] ? OUT_CW'(n_elem) : '0)
        - OUT_CW'(result_valid[chain]);
    assign room_kept_both[chain] = OUT_CW'(OUT_DEPTH) - count_kept[chain] - reserved_kept[chain]
        >= OUT_CW'(n_elem);
    assign room_kept_count[chain] = OUT_CW'(OUT_DEPTH) - count_kept[chain] >= OUT_CW'(n_elem);
    assign room_kept_reserved[chain] = OUT_CW'(OUT_DEPTH) - reserved_kept[chain] >= OUT_CW'(n_elem);
    assign tag_pop[chain] = result_valid[chain]
        && result_elem_q[chain] == ELEM_W'(n_elem - NCNT_W'(1));
    assign out_push[chain] = result_valid[chain] && !drop;
    assign out_entry[chain].bin = CBIN_W'({group, result_tag[chain][SLOT_WC_W+BEAM_W-1:BEAM_W]});
    assign out_entry[chain].beam = result_tag[chain][BEAM_W-1:0];
    assign out_entry[chain].elem = ELEM_W'(n_elem - NCNT_W'(1)) - result_elem_q[chain];
    assign out_entry[chain].data = weight_word(result_data[chain]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        result_elem_q[chain]  <= '0;
        out_reserved_q[chain] <= '0;
      end else if (restart) begin
        result_elem_q[chain]  <= '0;
        out_reserved_q[chain] <= '0;
      end else begin
        if (result_valid[chain]) begin
          result_elem_q[chain] <= tag_pop[chain] ? '0 : result_elem_q[chain] + ELEM_W'(1);
        end
        out_reserved_q[chain] <= reserved_next[chain];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        room_q[chain] <= 1'b1;
      end else begin
        case ({
          drop, restart
        })
          2'b11:   room_q[chain] <= OUT_CW'(OUT_DEPTH) >= OUT_CW'(n_elem);
          2'b10:   room_q[chain] <= room_kept_reserved[chain];
          2'b01:   room_q[chain] <= room_kept_count[chain];
          default: room_q[chain] <= room_kept_both[chain];
        endcase
      end
    end

    ib_slv_outq #(
        .WIDTH($bits(out_t)),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .clk(clk),
        .rst_n(rst_n),
        .clear(drop),
        .in_valid(out_push[chain]),
        .in_data(out_entry[chain]),
        .out_valid(out_valid[chain]),
        .out_ready(out_pop[chain]),
        .out_data(out_head[chain]),
        .count(out_count[chain])
    );
  end

  // WEIGHT PORT
  // The two chains take turns, and a write holds until the store takes it.
  logic turn_q;
  logic port_free;
  logic pick_chain;

  assign port_free  = !slv_wst_wr_valid || wst_slv_wr_ready;
  assign pick_chain = (out_valid[turn_q]) ? turn_q : !turn_q;
  assign out_pop[0] = port_free && out_valid[0] && pick_chain == 1'b0;
  assign out_pop[1] = port_free && out_valid[1] && pick_chain == 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_wst_wr_valid <= 1'b0;
      turn_q <= 1'b0;
    end else if (drop) begin
      slv_wst_wr_valid <= 1'b0;
      turn_q <= 1'b0;
    end else if (port_free) begin
      slv_wst_wr_valid <= out_pop != '0;
      if (out_pop != '0) turn_q <= !pick_chain;
    end
  end

  always_ff @(posedge clk) begin
    if (port_free && out_pop != '0) begin
      slv_wst_wr_beam <= out_head[pick_chain].beam;
      slv_wst_wr_bin  <= BIN_W'({out_head[pick_chain].bin, pick_chain});
      slv_wst_wr_elem <= out_head[pick_chain].elem;
      slv_wst_wr_data <= out_head[pick_chain].data;
    end
  end

  assign idle = out_count[0] == '0 && out_count[1] == '0 && !slv_wst_wr_valid
      && out_reserved_q[0] == '0 && out_reserved_q[1] == '0;

endmodule
