// x stream of a PE visit: element products, the new x and the backward solve output.
module ib_sgr_pe_stream
  import ib_pkg::*;
  import ib_sgr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic back_phase,

    // POPS
    input logic         pop_active,
    input logic         pop_first,
    input logic         pop_last,
    input logic         pop_phantom,
    input ib_sgr_x_t    pop_head,
    input ib_sgr_dest_e pop_dest,
    input logic         pop_result,
    input ib_u_t        u_word,
    input ib_pf_t       q,
    input ib_sgr_pf_t   linv,
    input ib_sgr_x_t    zv,

    // OUTPUT STREAM
    output ib_sgr_dest_e out_push_dest,
    output ib_sgr_x_t    out_push_data,
    output logic         result_valid,
    output ib_sgr_x_t    result_data,

    // ELEMENTS TO THE u UPDATE
    output logic      element_valid,
    output ib_sgr_x_t element_x,
    output ib_u_t     element_u,

    // PRODUCTS OF y, formed in the scalar path
    output logic                           y_mul_valid,
    output ib_sgr_pf_t                     y_mul_a,
    output ib_sgr_pf_t                     y_mul_b,
    input  ib_sgr_pf_t                     y_mul_product,
    output logic                           y_part_valid,
    output ib_sgr_x_t                      y_part_x,
    output logic        [      PF_M_W-1:0] y_part_m,
    input  logic signed [SGR_X_W+PF_M_W:0] y_part_re,
    input  logic signed [SGR_X_W+PF_M_W:0] y_part_im
);

  localparam int unsigned X_LOW = SGR_X_W / 2;
  localparam int unsigned X_HIGH = SGR_X_W - X_LOW;
  localparam int unsigned U_LOW = SGR_U_W / 2;
  localparam int unsigned U_HIGH = SGR_U_W - U_LOW;
  localparam int unsigned EDGE_W = SGR_X_W + SGR_U_W;
  localparam int unsigned CROSS_W = (X_HIGH + U_LOW > X_LOW + U_HIGH) ? X_HIGH + U_LOW
      : X_LOW + U_HIGH;
  localparam int unsigned PROD_SUM_W = SGR_X_W + SGR_U_W + 2;
  localparam int unsigned PR_W = PROD_SUM_W - SGR_U_FRAC;
  localparam int signed X_TOP = 2 ** (SGR_X_W - 1) - 1;
  localparam int signed X_BOTTOM = -(2 ** (SGR_X_W - 1));
  localparam int unsigned ACC_W = PR_W + $clog2(ELEM_MAX);  // sum of a row's rounded products
  localparam int signed V_TOP = 2 ** (SLV_V_W - 1) - 1;
  localparam int signed V_BOTTOM = -(2 ** (SLV_V_W - 1));

  function automatic logic signed [SLV_V_W-1:0] sat_v(input logic signed [ACC_W-1:0] value);
    if (value > ACC_W'(V_TOP)) begin
      sat_v = SLV_V_W'(V_TOP);
    end else if (value < ACC_W'(V_BOTTOM)) begin
      sat_v = SLV_V_W'(V_BOTTOM);
    end else begin
      sat_v = SLV_V_W'(value);
    end
  endfunction

  function automatic logic signed [SGR_X_W-1:0] sat_x(input logic signed [PR_W:0] value);
    if (value > (PR_W + 1)'(X_TOP)) begin
      sat_x = SGR_X_W'(X_TOP);
    end else if (value < (PR_W + 1)'(X_BOTTOM)) begin
      sat_x = SGR_X_W'(X_BOTTOM);
    end else begin
      sat_x = SGR_X_W'(value);
    end
  endfunction

  // QUARTER PRODUCTS
  // A part product x u is split at the middle of both operands. The high and
  // low quarters do not overlap, so they sit side by side in one word, and
  // the two cross quarters are added at their own weights.
  typedef struct packed {
    logic signed [EDGE_W-1:0]  edges;   // x high u high above x low u low
    logic signed [CROSS_W-1:0] x_high;  // x high times u low
    logic signed [CROSS_W-1:0] u_high;  // x low times u high
  } quarters_t;

  function automatic quarters_t quarters(input logic signed [SGR_X_W-1:0] x,
                                         input logic signed [SGR_U_W-1:0] u);
    logic signed [X_HIGH+U_HIGH-1:0] high;
    logic [X_LOW+U_LOW-1:0] low;
    high = $signed(x[SGR_X_W-1:X_LOW]) * $signed(u[SGR_U_W-1:U_LOW]);
    low = x[X_LOW-1:0] * u[U_LOW-1:0];
    quarters.edges = {high, low};
    quarters.x_high = $signed(x[SGR_X_W-1:X_LOW]) * $signed({1'b0, u[U_LOW-1:0]});
    quarters.u_high = $signed({1'b0, x[X_LOW-1:0]}) * $signed(u[SGR_U_W-1:U_LOW]);
  endfunction

  // The three words of a product, each inverted when negate is set, which
  // gives -p - 3.
  function automatic logic signed [PROD_SUM_W-1:0] quarter_sum(input quarters_t product,
                                                              input logic negate);
    logic signed [PROD_SUM_W-1:0] mask;
    mask = {PROD_SUM_W{negate}};
    quarter_sum = (PROD_SUM_W'(product.edges) ^ mask)
        + ((PROD_SUM_W'(product.x_high) <<< X_LOW) ^ mask)
        + ((PROD_SUM_W'(product.u_high) <<< U_LOW) ^ mask);
  endfunction

  // STREAM x'_i = sat(x_i - rnd(x_j u_ji, SGR_U_FRAC))
  // Element i's product starts while element i - 1 is popped, using the
  // head straight from the queue for the first one. A backward solve visit
  // multiplies every element by conj(u) as it is popped, passes it on and
  // sums the rounded products.
  ib_sgr_x_t head_q;
  ib_sgr_x_t x_source;
  logic product_s1;
  logic product_s2_q;
  logic product_s3_q;
  logic phantom_s2_q;
  logic phantom_s3_q;
  logic [1:0] slot_q;  // turns over backward solve visits
  logic [1:0] slot_s2_q;
  logic [1:0] slot_s3_q;
  logic result_s2_q;
  logic result_s3_q;
  ib_sgr_dest_e dest_s2_q;
  ib_sgr_dest_e dest_s3_q;
  ib_u_t u_s2_q;
  ib_u_t u_s3_q;
  ib_sgr_x_t element_s2_q;
  quarters_t rr_s2_q;
  quarters_t ii_s2_q;
  quarters_t ri_s2_q;
  quarters_t ir_s2_q;

  assign product_s1 = pop_active && !pop_last;
  assign x_source   = (pop_first || back_phase) ? pop_head : head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_s2_q <= 1'b0;
      product_s3_q <= 1'b0;
      phantom_s2_q <= 1'b0;
      phantom_s3_q <= 1'b0;
      slot_q <= '0;
    end else if (clear) begin
      product_s2_q <= 1'b0;
      product_s3_q <= 1'b0;
      phantom_s2_q <= 1'b0;
      phantom_s3_q <= 1'b0;
      slot_q <= '0;
    end else begin
      product_s2_q <= product_s1;
      product_s3_q <= product_s2_q;
      phantom_s2_q <= pop_phantom;
      phantom_s3_q <= phantom_s2_q;
      if (pop_phantom) slot_q <= (slot_q == 2'(BACK_SLOTS - 1)) ? '0 : slot_q + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_first) begin
      head_q <= pop_head;
    end
    if (product_s1) begin
      rr_s2_q      <= quarters(x_source.re, u_word.re);
      ii_s2_q      <= quarters(x_source.im, u_word.im);
      ri_s2_q      <= quarters(x_source.re, u_word.im);
      ir_s2_q      <= quarters(x_source.im, u_word.re);
      u_s2_q       <= u_word;
      element_s2_q <= pop_head;
    end
    if (product_s1 || pop_phantom) begin
      dest_s2_q   <= pop_dest;
      result_s2_q <= pop_result;
      slot_s2_q   <= slot_q;
    end
  end

  // The forward x' is formed in the product sum, so the stream leaves from
  // a register. With E = x_i 2^b, -p = ~p + 1 and a floor taken for a ceiling,
  // x_i - rnd(s, b) = (E - s + 2^b - 1) >> b, and the backward solve keeps
  // its plain product by dropping E and the inversions. The constants make
  // up for the inverted quarter words.
  logic signed [PR_W-1:0] sum_re_s3_q;  // x' before saturation, or the solve product
  logic signed [PR_W-1:0] sum_im_s3_q;
  logic forward_s3_q;
  ib_sgr_x_t element_s3_q;
  logic invert;
  logic signed [PROD_SUM_W-1:0] element_re;
  logic signed [PROD_SUM_W-1:0] element_im;
  logic signed [PROD_SUM_W-1:0] sum_re;
  logic signed [PROD_SUM_W-1:0] sum_im;

  assign invert = !back_phase;
  assign element_re = invert ? (PROD_SUM_W'(pop_head.re) <<< SGR_U_FRAC) : '0;
  assign element_im = invert ? (PROD_SUM_W'(pop_head.im) <<< SGR_U_FRAC) : '0;
  assign sum_re = element_re + quarter_sum(rr_s2_q, invert) + quarter_sum(ii_s2_q, 1'b0)
      + (PROD_SUM_W'(1) <<< (SGR_U_FRAC - 1)) + (invert ? PROD_SUM_W'(2) : '0);
  assign sum_im = element_im + quarter_sum(ri_s2_q, 1'b1) + quarter_sum(ir_s2_q, invert)
      + (PROD_SUM_W'(1) <<< (SGR_U_FRAC - 1)) + (invert ? PROD_SUM_W'(5) : PROD_SUM_W'(3));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_s3_q <= 1'b0;
    end else if (clear) begin
      forward_s3_q <= 1'b0;
    end else begin
      forward_s3_q <= product_s2_q && !back_phase;
    end
  end

  always_ff @(posedge clk) begin
    if (product_s2_q) begin
      sum_re_s3_q <= PR_W'(sum_re >>> SGR_U_FRAC);
      sum_im_s3_q <= PR_W'(sum_im >>> SGR_U_FRAC);
      element_s3_q <= element_s2_q;
      u_s3_q <= u_s2_q;
    end
    if (product_s2_q || phantom_s2_q) begin
      dest_s3_q   <= dest_s2_q;
      result_s3_q <= result_s2_q;
      slot_s3_q   <= slot_s2_q;
    end
  end

  ib_sgr_x_t x_next;

  assign x_next.re = sat_x((PR_W + 1)'(sum_re_s3_q));
  assign x_next.im = sat_x((PR_W + 1)'(sum_im_s3_q));

  assign element_valid = product_s3_q;
  assign element_x = x_next;
  assign element_u = u_s3_q;

  // BACKWARD SOLVE SUM AND y
  logic signed [ACC_W-1:0] acc_re_q;
  logic signed [ACC_W-1:0] acc_im_q;
  logic signed [ACC_W-1:0] acc_re_final_q[BACK_SLOTS];
  logic signed [ACC_W-1:0] acc_im_final_q[BACK_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_re_q <= '0;
      acc_im_q <= '0;
    end else if (clear || phantom_s3_q) begin
      acc_re_q <= '0;
      acc_im_q <= '0;
    end else if (product_s3_q && back_phase) begin
      acc_re_q <= acc_re_q + ACC_W'(sum_re_s3_q);
      acc_im_q <= acc_im_q + ACC_W'(sum_im_s3_q);
    end
  end

  always_ff @(posedge clk) begin
    if (phantom_s3_q) begin
      acc_re_final_q[slot_s3_q] <= acc_re_q;
      acc_im_final_q[slot_s3_q] <= acc_im_q;
    end
  end

  ib_sgr_x_t y_value[BACK_SLOTS];

  ib_sgr_pe_y u_y (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .start(pop_first && back_phase),
      .start_slot(slot_q),
      .start_q(q),
      .start_r(linv),
      .start_z(zv),
      .y_value(y_value),
      .mul_valid(y_mul_valid),
      .mul_a(y_mul_a),
      .mul_b(y_mul_b),
      .mul_product(y_mul_product),
      .part_valid(y_part_valid),
      .part_x(y_part_x),
      .part_m(y_part_m),
      .part_re(y_part_re),
      .part_im(y_part_im)
  );

  // BACKWARD SOLVE OUTPUT LINE
  logic [BACK_DELAY:1] line_valid_q;
  logic [BACK_DELAY:1] line_result_q;
  logic [BACK_DELAY:1] line_append_q;
  logic [BACK_DELAY:1][1:0] line_slot_q;
  ib_sgr_dest_e [BACK_DELAY:1] line_dest_q;
  ib_sgr_x_t [BACK_DELAY:1] line_data_q;
  ib_sgr_x_t appended;

  assign appended.re = sat_v(
      ACC_W'(y_value[line_slot_q[BACK_DELAY-1]].re) - acc_re_final_q[line_slot_q[BACK_DELAY-1]]
  );
  assign appended.im = sat_v(
      ACC_W'(y_value[line_slot_q[BACK_DELAY-1]].im) - acc_im_final_q[line_slot_q[BACK_DELAY-1]]
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= '0;
    end else if (clear) begin
      line_valid_q <= '0;
    end else begin
      line_valid_q <= {line_valid_q[BACK_DELAY-1:1], back_phase && (product_s3_q || phantom_s3_q)};
    end
  end

  always_ff @(posedge clk) begin
    line_result_q[1] <= result_s3_q;
    line_append_q[1] <= phantom_s3_q;
    line_slot_q[1]   <= slot_s3_q;
    line_dest_q[1]   <= dest_s3_q;
    line_data_q[1]   <= element_s3_q;
    for (int stage = 2; stage <= BACK_DELAY; stage++) begin
      line_result_q[stage] <= line_result_q[stage-1];
      line_append_q[stage] <= line_append_q[stage-1];
      line_slot_q[stage]   <= line_slot_q[stage-1];
      line_dest_q[stage]   <= line_dest_q[stage-1];
      line_data_q[stage]   <= line_data_q[stage-1];
    end
    if (line_append_q[BACK_DELAY-1]) begin
      line_data_q[BACK_DELAY] <= appended;
    end
  end

  // The output select comes from the line's own valid, so the phase
  // register, which fans out widely, is kept off the output path.
  always_comb begin
    if (line_valid_q[BACK_DELAY]) begin
      out_push_dest = line_dest_q[BACK_DELAY];
      out_push_data = line_data_q[BACK_DELAY];
    end else begin
      out_push_dest = forward_s3_q ? dest_s3_q : DEST_NONE;
      out_push_data = x_next;
    end
  end

  assign result_valid = line_valid_q[BACK_DELAY] && line_result_q[BACK_DELAY];
  assign result_data  = line_data_q[BACK_DELAY];

endmodule
