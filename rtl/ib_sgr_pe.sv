// Training array PE: input queues, visit scheduler, x stream and state ports.
module ib_sgr_pe
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    parameter int unsigned F_DEPTH = ELEM_MAX,
    parameter int unsigned B_DEPTH = 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input ib_sgr_pe_cfg_t cfg,

    // FORWARD QUEUE INPUT
    input  logic                   f_reserve_valid,
    input  logic      [QCNT_W-1:0] f_reserve_count,
    output logic      [QCNT_W-1:0] f_room,
    input  logic                   f_announce_valid,
    input  logic      [ ROW_W-1:0] f_announce_tag,
    input  logic                   f_push_valid,
    input  ib_sgr_x_t              f_push_data,

    // BACKWARD QUEUE INPUT
    input  logic                   b_reserve_valid,
    input  logic      [QCNT_W-1:0] b_reserve_count,
    output logic      [QCNT_W-1:0] b_room,
    input  logic                   b_announce_valid,
    input  logic      [ ROW_W-1:0] b_announce_tag,
    input  logic                   b_push_valid,
    input  ib_sgr_x_t              b_push_data,

    // DESTINATIONS
    input  logic         [QCNT_W-1:0] next_room,
    input  logic         [QCNT_W-1:0] prev_room,
    output ib_sgr_dest_e              out_reserve_dest,
    output logic         [QCNT_W-1:0] out_reserve_count,
    output ib_sgr_dest_e              out_announce_dest,
    output logic         [ ROW_W-1:0] out_announce_tag,
    output ib_sgr_dest_e              out_push_dest,
    output ib_sgr_x_t                 out_push_data,

    // ROW TABLE
    input  logic        [ ROWS-1:0][ CBIN_W-1:0] row_bins,
    input  logic        [ ROWS-1:0][UADDR_W-1:0] row_ubases,
    input  ib_sgr_row_t [ ROWS-1:0]              rows,
    input  ib_sgr_w_t   [ ROWS-1:0]              weights,
    output logic                                 w_wr_valid,
    output logic        [ROW_W-1:0]              w_wr_tag,
    output ib_sgr_w_t                            w_wr_value,

    // STATE BANKS
    output logic                 d_rd_en,
    output logic   [TST_DAW-1:0] d_rd_addr,
    input  ib_dq_t               d_rd_data,
    output logic                 d_wr_en,
    output logic   [TST_DAW-1:0] d_wr_addr,
    output ib_dq_t               d_wr_data,
    output logic                 u_rd_en,
    output logic   [UADDR_W-1:0] u_rd_addr,
    output logic   [ CBIN_W-1:0] u_rd_bin,
    input  ib_u_t                u_rd_data,
    output logic                 u_wr_en,
    output logic   [UADDR_W-1:0] u_wr_addr,
    output ib_u_t                u_wr_data,

    // RETIRE (final visit, PE 0)
    output logic             retire_valid,
    output logic [ROW_W-1:0] retire_tag
);

  localparam int unsigned HALF = SGR_X_W / 2;
  localparam int unsigned PART_W = SGR_X_W + HALF + 1;
  localparam int unsigned PROD_SUM_W = 2 * SGR_X_W + 2;
  localparam int unsigned PR_W = PROD_SUM_W - SGR_U_FRAC;
  localparam int unsigned ISSUE = READ_LEAD - 1;  // issue stages before the head pop
  localparam int signed X_TOP = 2 ** (SGR_X_W - 1) - 1;
  localparam int signed X_BOTTOM = -(2 ** (SGR_X_W - 1));

  // INPUT QUEUES
  logic f_visit_valid;
  logic [ROW_W-1:0] f_visit_tag;
  logic f_take;
  logic f_pop;
  ib_sgr_x_t f_head;
  logic b_visit_valid;
  logic [ROW_W-1:0] b_visit_tag;
  logic b_take;
  logic b_pop;
  ib_sgr_x_t b_head;
  // Occupancy is watched by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QCNT_W-1:0] f_count;
  logic [QCNT_W-1:0] b_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_sgr_queue #(
      .DEPTH(F_DEPTH)
  ) u_fwd (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .reserve_valid(f_reserve_valid),
      .reserve_count(f_reserve_count),
      .room(f_room),
      .announce_valid(f_announce_valid),
      .announce_tag(f_announce_tag),
      .push_valid(f_push_valid),
      .push_data(f_push_data),
      .visit_valid(f_visit_valid),
      .visit_tag(f_visit_tag),
      .visit_take(f_take),
      .pop(f_pop),
      .head(f_head),
      .count(f_count)
  );

  ib_sgr_queue #(
      .DEPTH(B_DEPTH)
  ) u_bwd (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .reserve_valid(b_reserve_valid),
      .reserve_count(b_reserve_count),
      .room(b_room),
      .announce_valid(b_announce_valid),
      .announce_tag(b_announce_tag),
      .push_valid(b_push_valid),
      .push_data(b_push_data),
      .visit_valid(b_visit_valid),
      .visit_tag(b_visit_tag),
      .visit_take(b_take),
      .pop(b_pop),
      .head(b_head),
      .count(b_count)
  );

  // SCHEDULER
  // Backward visits go first. A visit starts only when its destination can
  // take its whole output, and the next decision waits until this visit has
  // issued all its reads.
  logic [NCNT_W-1:0] wait_q;
  logic [QCNT_W-1:0] f_dest_room;
  logic b_ready;
  logic f_ready;
  logic pick;
  logic pick_b;
  logic [NCNT_W-1:0] pick_len;
  logic [ROW_W-1:0] pick_tag;
  ib_sgr_dest_e pick_dest;

  always_comb begin
    case (cfg.dest_f)
      DEST_NEXT: f_dest_room = next_room;
      DEST_PREV: f_dest_room = prev_room;
      DEST_SELF: f_dest_room = b_room;
      default:   f_dest_room = '0;
    endcase
  end

  assign b_ready = cfg.active_b && b_visit_valid
      && (cfg.final_b || NCNT_W'(prev_room) >= cfg.len_b - NCNT_W'(1));
  assign f_ready = cfg.active_f && f_visit_valid && NCNT_W'(f_dest_room) >= cfg.len_f - NCNT_W'(1);
  assign pick = wait_q == '0 && (b_ready || f_ready);
  assign pick_b = b_ready;
  assign pick_len = pick_b ? cfg.len_b : cfg.len_f;
  assign pick_tag = pick_b ? b_visit_tag : f_visit_tag;
  assign pick_dest = pick_b ? (cfg.final_b ? DEST_NONE : DEST_PREV) : cfg.dest_f;

  assign f_take = pick && !pick_b;
  assign b_take = pick && pick_b;
  assign out_reserve_dest = pick ? pick_dest : DEST_NONE;
  assign out_reserve_count = QCNT_W'(pick_len - NCNT_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (clear) begin
      wait_q <= '0;
    end else if (pick) begin
      wait_q <= pick_len - NCNT_W'(1);
    end else if (wait_q != '0) begin
      wait_q <= wait_q - NCNT_W'(1);
    end
  end

  // STATE READS
  // d at the decision, then one u word a clock for every element after the head.
  logic [NCNT_W-1:0] u_left_q;
  logic [TST_RD_LAT-1:0] d_return_q;
  logic [TST_RD_LAT-1:0] u_return_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_rd_en <= 1'b0;
      u_rd_en <= 1'b0;
      u_left_q <= '0;
      d_return_q <= '0;
      u_return_q <= '0;
    end else if (clear) begin
      d_rd_en <= 1'b0;
      u_rd_en <= 1'b0;
      u_left_q <= '0;
      d_return_q <= '0;
      u_return_q <= '0;
    end else begin
      d_rd_en <= pick;
      d_return_q <= {d_return_q[TST_RD_LAT-2:0], d_rd_en};
      u_return_q <= {u_return_q[TST_RD_LAT-2:0], u_rd_en};
      if (pick) begin
        u_rd_en  <= pick_len > NCNT_W'(1);
        u_left_q <= (pick_len > NCNT_W'(1)) ? pick_len - NCNT_W'(2) : '0;
      end else begin
        u_rd_en <= u_left_q != '0;
        if (u_left_q != '0) u_left_q <= u_left_q - NCNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      d_rd_addr <= {row_bins[pick_tag], pick_b};
      u_rd_addr <= row_ubases[pick_tag] + (pick_b ? cfg.offset_b : '0);
      u_rd_bin  <= row_bins[pick_tag];
    end else if (u_left_q != '0) begin
      u_rd_addr <= u_rd_addr + UADDR_W'(1);
    end
  end

  ib_dq_t dq_q;
  ib_u_t  u_word_q;

  always_ff @(posedge clk) begin
    if (d_return_q[TST_RD_LAT-1]) dq_q <= d_rd_data;
    if (u_return_q[TST_RD_LAT-1]) u_word_q <= u_rd_data;
  end

  // ISSUE STAGES
  logic [ISSUE:1] issue_valid_q;
  logic issue_side_q[1:ISSUE];
  logic [ROW_W-1:0] issue_tag_q[1:ISSUE];
  logic [NCNT_W-1:0] issue_len_q[1:ISSUE];
  ib_sgr_dest_e issue_dest_q[1:ISSUE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= '0;
    end else if (clear) begin
      issue_valid_q <= '0;
    end else begin
      issue_valid_q <= {issue_valid_q[ISSUE-1:1], pick};
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      issue_side_q[1] <= pick_b;
      issue_tag_q[1]  <= pick_tag;
      issue_len_q[1]  <= pick_len;
      issue_dest_q[1] <= pick_dest;
    end
    for (int stage = 2; stage <= ISSUE; stage++) begin
      if (issue_valid_q[stage-1]) begin
        issue_side_q[stage] <= issue_side_q[stage-1];
        issue_tag_q[stage]  <= issue_tag_q[stage-1];
        issue_len_q[stage]  <= issue_len_q[stage-1];
        issue_dest_q[stage] <= issue_dest_q[stage-1];
      end
    end
  end

  // The consumer pops our first output HOP clocks after our head and decides
  // READ_LEAD clocks before that, so it must see the visit HOP clocks after
  // our decision.
  localparam int unsigned ANNOUNCE_AT = HOP - 1;

  assign out_announce_dest = issue_valid_q[ANNOUNCE_AT] ? issue_dest_q[ANNOUNCE_AT] : DEST_NONE;
  assign out_announce_tag  = issue_tag_q[ANNOUNCE_AT];

  // POPS
  logic [NCNT_W-1:0] pop_left_q;
  logic [NCNT_W-1:0] pop_index_q;
  logic [NCNT_W-1:0] pop_len_q;
  logic pop_side_q;
  logic [ROW_W-1:0] pop_tag_q;
  ib_sgr_dest_e pop_dest_q;
  logic pop_active;
  logic pop_first;
  ib_sgr_x_t pop_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_left_q <= '0;
    end else if (clear) begin
      pop_left_q <= '0;
    end else if (issue_valid_q[ISSUE]) begin
      pop_left_q <= issue_len_q[ISSUE];
    end else if (pop_left_q != '0) begin
      pop_left_q <= pop_left_q - NCNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_q[ISSUE]) begin
      pop_index_q <= '0;
      pop_len_q   <= issue_len_q[ISSUE];
      pop_side_q  <= issue_side_q[ISSUE];
      pop_tag_q   <= issue_tag_q[ISSUE];
      pop_dest_q  <= issue_dest_q[ISSUE];
    end else if (pop_active) begin
      pop_index_q <= pop_index_q + NCNT_W'(1);
    end
  end

  assign pop_active = pop_left_q != '0;
  assign pop_first = pop_active && pop_index_q == '0;
  assign f_pop = pop_active && !pop_side_q;
  assign b_pop = pop_active && pop_side_q;
  assign pop_head = pop_side_q ? b_head : f_head;

  // STREAM x'_i = sat(x_i - rnd(x_j u_ji, SGR_U_FRAC))
  // Element i's product starts while element i - 1 is popped, using the
  // head straight from the queue for the first one.
  ib_sgr_x_t head_q;
  ib_sgr_x_t x_source;
  logic product_s1;
  logic product_s2_q;
  logic product_s3_q;
  ib_sgr_dest_e dest_s2_q;
  ib_sgr_dest_e dest_s3_q;
  ib_u_t u_s2_q;
  ib_u_t u_s3_q;
  logic signed [PART_W-1:0] rr_high_s2_q;
  logic signed [PART_W-1:0] rr_low_s2_q;
  logic signed [PART_W-1:0] ii_high_s2_q;
  logic signed [PART_W-1:0] ii_low_s2_q;
  logic signed [PART_W-1:0] ri_high_s2_q;
  logic signed [PART_W-1:0] ri_low_s2_q;
  logic signed [PART_W-1:0] ir_high_s2_q;
  logic signed [PART_W-1:0] ir_low_s2_q;

  assign product_s1 = pop_active && pop_index_q != pop_len_q - NCNT_W'(1);
  assign x_source   = pop_first ? pop_head : head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_s2_q <= 1'b0;
      product_s3_q <= 1'b0;
    end else if (clear) begin
      product_s2_q <= 1'b0;
      product_s3_q <= 1'b0;
    end else begin
      product_s2_q <= product_s1;
      product_s3_q <= product_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_first) begin
      head_q <= pop_head;
    end
    if (product_s1) begin
      rr_high_s2_q <= x_source.re * $signed(u_word_q.re[SGR_U_W-1:HALF]);
      rr_low_s2_q  <= x_source.re * $signed({1'b0, u_word_q.re[HALF-1:0]});
      ii_high_s2_q <= x_source.im * $signed(u_word_q.im[SGR_U_W-1:HALF]);
      ii_low_s2_q  <= x_source.im * $signed({1'b0, u_word_q.im[HALF-1:0]});
      ri_high_s2_q <= x_source.re * $signed(u_word_q.im[SGR_U_W-1:HALF]);
      ri_low_s2_q  <= x_source.re * $signed({1'b0, u_word_q.im[HALF-1:0]});
      ir_high_s2_q <= x_source.im * $signed(u_word_q.re[SGR_U_W-1:HALF]);
      ir_low_s2_q  <= x_source.im * $signed({1'b0, u_word_q.re[HALF-1:0]});
      u_s2_q       <= u_word_q;
      dest_s2_q    <= pop_dest_q;
    end
  end

  logic signed [PR_W-1:0] product_re_s3_q;
  logic signed [PR_W-1:0] product_im_s3_q;
  ib_sgr_x_t element_s3_q;
  logic signed [PROD_SUM_W-1:0] product_re;
  logic signed [PROD_SUM_W-1:0] product_im;

  assign product_re = (PROD_SUM_W'(rr_high_s2_q) <<< HALF) + PROD_SUM_W'(rr_low_s2_q)
      - (PROD_SUM_W'(ii_high_s2_q) <<< HALF) - PROD_SUM_W'(ii_low_s2_q)
      + (PROD_SUM_W'(1) <<< (SGR_U_FRAC - 1));
  assign product_im = (PROD_SUM_W'(ri_high_s2_q) <<< HALF) + PROD_SUM_W'(ri_low_s2_q)
      + (PROD_SUM_W'(ir_high_s2_q) <<< HALF) + PROD_SUM_W'(ir_low_s2_q)
      + (PROD_SUM_W'(1) <<< (SGR_U_FRAC - 1));

  always_ff @(posedge clk) begin
    if (product_s2_q) begin
      product_re_s3_q <= PR_W'(product_re >>> SGR_U_FRAC);
      product_im_s3_q <= PR_W'(product_im >>> SGR_U_FRAC);
      element_s3_q <= pop_head;
      u_s3_q <= u_s2_q;
      dest_s3_q <= dest_s2_q;
    end
  end

  function automatic logic signed [SGR_X_W-1:0] sat_x(input logic signed [PR_W:0] value);
    if (value > (PR_W + 1)'(X_TOP)) begin
      sat_x = SGR_X_W'(X_TOP);
    end else if (value < (PR_W + 1)'(X_BOTTOM)) begin
      sat_x = SGR_X_W'(X_BOTTOM);
    end else begin
      sat_x = SGR_X_W'(value);
    end
  endfunction

  ib_sgr_x_t x_next;

  assign x_next.re = sat_x((PR_W + 1)'(element_s3_q.re) - (PR_W + 1)'(product_re_s3_q));
  assign x_next.im = sat_x((PR_W + 1)'(element_s3_q.im) - (PR_W + 1)'(product_im_s3_q));
  assign out_push_dest = product_s3_q ? dest_s3_q : DEST_NONE;
  assign out_push_data = x_next;

  // SCALAR PATH
  logic d_write;
  logic [ROW_W-1:0] d_write_tag;
  logic d_write_side;
  logic update_start;
  logic update_side;
  logic [ROW_W-1:0] update_tag;
  logic signed [KX_W-1:0] kx_re;
  logic signed [KX_W-1:0] kx_im;
  logic signed [PFX_W-1:0] kx_scale;
  logic done_valid;
  logic done_side;

  ib_sgr_pe_scalar u_scalar (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .start(pop_first),
      .start_side(pop_side_q),
      .start_tag(pop_tag_q),
      .start_head(pop_head),
      .start_dq(dq_q),
      .rows(rows),
      .weights(weights),
      .w_wr_valid(w_wr_valid),
      .w_wr_tag(w_wr_tag),
      .w_wr_value(w_wr_value),
      .d_wr_valid(d_write),
      .d_wr_tag(d_write_tag),
      .d_wr_side(d_write_side),
      .d_wr_data(d_wr_data),
      .upd_start(update_start),
      .upd_side(update_side),
      .upd_tag(update_tag),
      .kx_re(kx_re),
      .kx_im(kx_im),
      .kx_scale(kx_scale),
      .done_valid(done_valid),
      .done_side(done_side),
      .done_tag(retire_tag)
  );

  assign d_wr_en = d_write;
  assign d_wr_addr = {row_bins[d_write_tag], d_write_side};
  assign retire_valid = done_valid && done_side && cfg.final_b;

  // u UPDATE
  ib_sgr_pe_update u_update (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .element_valid(product_s3_q),
      .element_x(x_next),
      .element_u(u_s3_q),
      .start(update_start),
      .start_len(update_side ? cfg.len_b : cfg.len_f),
      .start_addr(row_ubases[update_tag] + (update_side ? cfg.offset_b : '0)),
      .kx_re(kx_re),
      .kx_im(kx_im),
      .kx_scale(kx_scale),
      .u_wr_en(u_wr_en),
      .u_wr_addr(u_wr_addr),
      .u_wr_data(u_wr_data)
  );

endmodule
