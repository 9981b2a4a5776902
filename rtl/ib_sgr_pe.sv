// Training array PE: input queues, visit scheduler, x stream and state ports.
module ib_sgr_pe
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    parameter int unsigned F_DEPTH = ELEM_MAX,
    parameter int unsigned B_DEPTH = 1,
    parameter int unsigned B_TRAIN_DEPTH = B_DEPTH,  // backward room shown to training visits
    parameter int unsigned F_EXTRA = 0  // forward entries beyond one visit, for solve rows only
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input ib_sgr_pe_cfg_t cfg,
    input logic           solve_mode,  // the solver holds the array
    input logic           back_phase,  // every row in the chain is a backward solve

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
    input  logic        [ ROWS-1:0][ WC_UAW-1:0] row_cbases,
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
    output logic [ROW_W-1:0] retire_tag,

    // BACKWARD SOLVE RESULT (final visit, PE 0)
    output logic      result_valid,
    output ib_sgr_x_t result_data
);

  localparam int unsigned ISSUE = READ_LEAD - 1;  // issue stages before the head pop

  // MODE COPIES
  // The PE works from registered copies of the solver's hold and phase, so no
  // path runs from the solver through a PE to its outputs. Both change only
  // while the array is empty, and the first visit after a change is chosen
  // at least a clock later.
  logic solve_q;
  logic back_q;
  logic final_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_q <= 1'b0;
      back_q  <= 1'b0;
      final_q <= 1'b0;
    end else begin
      solve_q <= solve_mode;
      back_q  <= back_phase;
      final_q <= cfg.final_b;
    end
  end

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
  logic [QCNT_W-1:0] f_room_full;
  logic [QCNT_W-1:0] b_room_full;
  ib_sgr_x_t pop_head;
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
      .room(f_room_full),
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

  // Training visits see both queues at their training depth, so their
  // schedule does not depend on the room added for the solver. The extra
  // forward room lets a producer start its next visit before this PE has
  // popped the last one, which removes a bubble of about six clocks a row.

  assign f_room = solve_q ? f_room_full : f_room_full - QCNT_W'(F_EXTRA);
  assign b_room = solve_q ? b_room_full : b_room_full - QCNT_W'(B_DEPTH - B_TRAIN_DEPTH);

  ib_sgr_queue #(
      .DEPTH(B_DEPTH)
  ) u_bwd (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .reserve_valid(b_reserve_valid),
      .reserve_count(b_reserve_count),
      .room(b_room_full),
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
  // issued all its reads. A backward solve visit pops one element fewer than
  // its length and puts out one more than it pops, so the queue lengths of
  // the two sides swap.
  logic [NCNT_W-1:0] wait_q;
  logic [NCNT_W-1:0] len_f_side;
  logic [NCNT_W-1:0] len_b_side;
  logic [NCNT_W-1:0] out_less;
  logic [QCNT_W-1:0] f_dest_room;
  logic [QCNT_W-1:0] need_f;
  logic [QCNT_W-1:0] need_b;
  logic b_ready;
  logic f_ready;
  logic pick;
  logic pick_b;
  logic [NCNT_W-1:0] pick_len;
  logic [ROW_W-1:0] pick_tag;
  ib_sgr_dest_e pick_dest;
  ib_sgr_dest_e reserve_dest_q;
  logic [QCNT_W-1:0] reserve_count_q;

  always_comb begin
    case (cfg.dest_f)
      DEST_NEXT: f_dest_room = next_room;
      DEST_PREV: f_dest_room = prev_room;
      DEST_SELF: f_dest_room = b_room;
      default:   f_dest_room = '0;
    endcase
  end

  assign len_f_side = back_q ? cfg.len_b : cfg.len_f;
  assign len_b_side = back_q ? cfg.len_f : cfg.len_b;
  assign out_less = back_q ? '0 : NCNT_W'(1);

  // The reservation leaves through a register and reaches the destination's
  // room a clock later. Each queue has one producer in a mode, which adds its
  // own pending reservation to the room it needs, so every choice is the one
  // an immediate reservation would give.
  assign need_f = QCNT_W'(len_f_side - out_less)
      + ((reserve_dest_q == cfg.dest_f) ? reserve_count_q : '0);
  assign need_b = QCNT_W'(len_b_side - out_less)
      + ((reserve_dest_q == DEST_PREV) ? reserve_count_q : '0);
  assign b_ready = cfg.active_b && b_visit_valid && (cfg.final_b || prev_room >= need_b);
  assign f_ready = cfg.active_f && f_visit_valid && f_dest_room >= need_f;
  assign pick = wait_q == '0 && (b_ready || f_ready);
  assign pick_b = b_ready;
  assign pick_len = pick_b ? len_b_side : len_f_side;
  assign pick_tag = pick_b ? b_visit_tag : f_visit_tag;
  assign pick_dest = pick_b ? (cfg.final_b ? DEST_NONE : DEST_PREV) : cfg.dest_f;

  assign f_take = pick && !pick_b;
  assign b_take = pick && pick_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_dest_q <= DEST_NONE;
    end else if (clear) begin
      reserve_dest_q <= DEST_NONE;
    end else begin
      reserve_dest_q <= pick ? pick_dest : DEST_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) reserve_count_q <= QCNT_W'(pick_len - out_less);
  end

  assign out_reserve_dest  = reserve_dest_q;
  assign out_reserve_count = reserve_count_q;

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
  // Both sides' row fields and first u addresses are formed ahead of the
  // choice, which then only selects, because the choice depends on the
  // neighbours' room late in the clock.
  /* verilator lint_off UNUSEDSIGNAL */
  ib_sgr_row_t f_row;  // the kind, the source and the beam are read here
  ib_sgr_row_t b_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic f_row_side;
  logic [UADDR_W-1:0] f_group;
  logic [UADDR_W-1:0] b_group;
  logic [UADDR_W-1:0] f_uaddr;
  logic [UADDR_W-1:0] b_uaddr;
  logic [WC_UAW-1:0] f_caddr;
  logic [WC_UAW-1:0] b_caddr;
  logic [UADDR_W-1:0] f_down;
  logic [UADDR_W-1:0] b_down;
  logic f_store;
  logic b_store;
  logic pick_store;
  logic pick_row_side;
  ib_dq_t dq_q;
  ib_u_t u_word_q;
  ib_sgr_x_t zv_q;
  logic wc_d_wr_en;
  logic [WC_DAW-1:0] wc_d_wr_addr;
  logic wc_u_wr_en;
  logic [WC_UAW-1:0] wc_u_wr_addr;
  logic z_wr_en;
  logic [WC_ZAW-1:0] z_wr_addr;

  assign f_row = rows[f_visit_tag];
  assign b_row = rows[b_visit_tag];
  assign f_store = f_row.kind == KIND_TRAIN || (f_row.kind == KIND_LOAD && f_row.stored);
  assign b_store = b_row.kind == KIND_TRAIN || (b_row.kind == KIND_LOAD && b_row.stored);

  // The middle PE of an odd N holds a single row, on side 0. A backward
  // solve visit walks its u words downwards from the last.
  assign f_row_side = back_q && cfg.active_b;
  assign f_group = f_row_side ? cfg.offset_b : '0;
  assign b_group = f_row_side ? '0 : cfg.offset_b;
  assign f_down = back_q ? UADDR_W'(len_f_side - NCNT_W'(2)) : '0;
  assign b_down = back_q ? UADDR_W'(len_b_side - NCNT_W'(2)) : '0;
  assign f_uaddr = row_ubases[f_visit_tag] + f_group + f_down;
  assign b_uaddr = row_ubases[b_visit_tag] + b_group + b_down;
  assign f_caddr = row_cbases[f_visit_tag] + WC_UAW'(f_group) + WC_UAW'(f_down);
  assign b_caddr = row_cbases[b_visit_tag] + WC_UAW'(b_group) + WC_UAW'(b_down);

  assign pick_store = pick_b ? b_store : f_store;
  assign pick_row_side = pick_b ^ f_row_side;

  ib_sgr_pe_read u_read (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .back_phase(back_q),
      .pick(pick),
      .pick_len(pick_len),
      .pick_store(pick_store),
      .pick_side(pick_row_side),
      .pick_bin(pick_b ? row_bins[b_visit_tag] : row_bins[f_visit_tag]),
      .pick_uaddr(pick_b ? b_uaddr : f_uaddr),
      .pick_caddr(pick_b ? b_caddr : f_caddr),
      .pick_beam(pick_b ? b_row.beam : f_row.beam),
      .d_rd_en(d_rd_en),
      .d_rd_addr(d_rd_addr),
      .d_rd_data(d_rd_data),
      .u_rd_en(u_rd_en),
      .u_rd_addr(u_rd_addr),
      .u_rd_bin(u_rd_bin),
      .u_rd_data(u_rd_data),
      .wc_d_wr_en(wc_d_wr_en),
      .wc_d_wr_addr(wc_d_wr_addr),
      .wc_d_wr_data(d_wr_data),
      .wc_u_wr_en(wc_u_wr_en),
      .wc_u_wr_addr(wc_u_wr_addr),
      .wc_u_wr_data(u_wr_data),
      .z_wr_en(z_wr_en),
      .z_wr_addr(z_wr_addr),
      .z_wr_data(pop_head),
      .dq(dq_q),
      .u_word(u_word_q),
      .zv(zv_q)
  );

  // ISSUE STAGES
  logic [ISSUE:1] issue_valid_q;
  logic issue_side_q[1:ISSUE];
  logic [ROW_W-1:0] issue_tag_q[1:ISSUE];
  logic [NCNT_W-1:0] issue_len_q[1:ISSUE];
  ib_sgr_dest_e issue_dest_q[1:ISSUE];
  logic issue_result_q[1:ISSUE];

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
      issue_tag_q[1] <= pick_tag;
      issue_len_q[1] <= pick_len;
      issue_dest_q[1] <= pick_dest;
      issue_result_q[1] <= back_q && pick_b && cfg.final_b;
    end
    for (int stage = 2; stage <= ISSUE; stage++) begin
      if (issue_valid_q[stage-1]) begin
        issue_side_q[stage] <= issue_side_q[stage-1];
        issue_tag_q[stage] <= issue_tag_q[stage-1];
        issue_len_q[stage] <= issue_len_q[stage-1];
        issue_dest_q[stage] <= issue_dest_q[stage-1];
        issue_result_q[stage] <= issue_result_q[stage-1];
      end
    end
  end

  // The consumer pops our first output HOP clocks after our head and decides
  // READ_LEAD clocks before that, so it must see the visit HOP clocks after
  // our decision. In the backward solve phase the whole output, announce
  // included, leaves BACK_DELAY clocks later, so that the last element can
  // wait for y.
  localparam int unsigned ANNOUNCE_AT = HOP - 1;

  ib_sgr_dest_e announce_dest;
  ib_sgr_dest_e announce_next;
  ib_sgr_dest_e [BACK_DELAY:1] announce_dest_q;
  logic [BACK_DELAY:1][ROW_W-1:0] announce_tag_q;
  logic [ROW_W-1:0] announce_tag_next;
  ib_sgr_dest_e out_announce_dest_q;
  logic [ROW_W-1:0] out_announce_tag_q;

  assign announce_dest = issue_valid_q[ANNOUNCE_AT] ? issue_dest_q[ANNOUNCE_AT] : DEST_NONE;

  // The announce leaves from a register of its own. Its next value is the
  // issue stage ahead of ANNOUNCE_AT, or the line ahead of BACK_DELAY.
  assign announce_next = issue_valid_q[ANNOUNCE_AT-1] ? issue_dest_q[ANNOUNCE_AT-1] : DEST_NONE;
  assign announce_tag_next = issue_valid_q[ANNOUNCE_AT-1] ? issue_tag_q[ANNOUNCE_AT-1]
      : issue_tag_q[ANNOUNCE_AT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      announce_dest_q <= {BACK_DELAY{DEST_NONE}};
      out_announce_dest_q <= DEST_NONE;
    end else if (clear) begin
      announce_dest_q <= {BACK_DELAY{DEST_NONE}};
      out_announce_dest_q <= DEST_NONE;
    end else begin
      announce_dest_q <= {announce_dest_q[BACK_DELAY-1:1], announce_dest};
      out_announce_dest_q <= back_q ? announce_dest_q[BACK_DELAY-1] : announce_next;
    end
  end

  always_ff @(posedge clk) begin
    announce_tag_q <= {announce_tag_q[BACK_DELAY-1:1], issue_tag_q[ANNOUNCE_AT]};
    out_announce_tag_q <= back_q ? announce_tag_q[BACK_DELAY-1] : announce_tag_next;
  end

  assign out_announce_dest = out_announce_dest_q;
  assign out_announce_tag  = out_announce_tag_q;

  // POPS
  // The last step of a backward solve visit pops nothing: it is the slot
  // of the element the visit appends.
  logic [NCNT_W-1:0] pop_left_q;
  logic [NCNT_W-1:0] pop_index_q;
  logic [NCNT_W-1:0] pop_len_q;
  logic pop_side_q;
  logic [ROW_W-1:0] pop_tag_q;
  ib_sgr_dest_e pop_dest_q;
  logic pop_result_q;
  ib_sgr_pf_t pop_linv_q;  // read ahead, so the y product starts from a register
  logic pop_active;
  logic pop_first;
  logic pop_last;
  logic pop_phantom;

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
      pop_index_q  <= '0;
      pop_len_q    <= issue_len_q[ISSUE];
      pop_side_q   <= issue_side_q[ISSUE];
      pop_tag_q    <= issue_tag_q[ISSUE];
      pop_dest_q   <= issue_dest_q[ISSUE];
      pop_result_q <= issue_result_q[ISSUE];
      pop_linv_q   <= rows[issue_tag_q[ISSUE]].linv;
    end else if (pop_active) begin
      pop_index_q <= pop_index_q + NCNT_W'(1);
    end
  end

  assign pop_active = pop_left_q != '0;
  assign pop_first = pop_active && pop_index_q == '0;
  assign pop_last = pop_active && pop_index_q == pop_len_q - NCNT_W'(1);
  assign pop_phantom = pop_last && back_q;
  assign f_pop = pop_active && !pop_side_q && !pop_phantom;
  assign b_pop = pop_active && pop_side_q && !pop_phantom;
  assign pop_head = pop_side_q ? b_head : f_head;

  // z OF A FORWARD SOLVE
  /* verilator lint_off UNUSEDSIGNAL */
  ib_sgr_row_t pop_row;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pop_row   = rows[pop_tag_q];
  assign z_wr_en   = pop_first && pop_row.kind == KIND_FORWARD;
  assign z_wr_addr = {row_bins[pop_tag_q][SLOT_WC_W-1:0], pop_row.beam, pop_side_q};

  // x STREAM AND BACKWARD SOLVE OUTPUT
  logic element_valid;
  ib_sgr_x_t element_x;
  ib_u_t element_u;
  logic y_mul_valid;
  ib_sgr_pf_t y_mul_a;
  ib_sgr_pf_t y_mul_b;
  ib_sgr_pf_t y_mul_product;
  logic y_part_valid;
  ib_sgr_x_t y_part_x;
  logic [PF_M_W-1:0] y_part_m;
  logic signed [SGR_X_W+PF_M_W:0] y_part_re;
  logic signed [SGR_X_W+PF_M_W:0] y_part_im;

  ib_sgr_pe_stream u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .back_phase(back_q),
      .pop_active(pop_active),
      .pop_first(pop_first),
      .pop_last(pop_last),
      .pop_phantom(pop_phantom),
      .pop_head(pop_head),
      .pop_dest(pop_dest_q),
      .pop_result(pop_result_q),
      .u_word(u_word_q),
      .q(dq_q.q),
      .linv(pop_linv_q),
      .zv(zv_q),
      .out_push_dest(out_push_dest),
      .out_push_data(out_push_data),
      .result_valid(result_valid),
      .result_data(result_data),
      .element_valid(element_valid),
      .element_x(element_x),
      .element_u(element_u),
      .y_mul_valid(y_mul_valid),
      .y_mul_a(y_mul_a),
      .y_mul_b(y_mul_b),
      .y_mul_product(y_mul_product),
      .y_part_valid(y_part_valid),
      .y_part_x(y_part_x),
      .y_part_m(y_part_m),
      .y_part_re(y_part_re),
      .y_part_im(y_part_im)
  );

  // SCALAR PATH
  logic d_write;
  logic [ROW_W-1:0] d_write_next_tag;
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
      .back_phase(back_q),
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
      .d_wr_next_tag(d_write_next_tag),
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
      .done_tag(retire_tag),
      .y_mul_valid(y_mul_valid),
      .y_mul_a(y_mul_a),
      .y_mul_b(y_mul_b),
      .y_mul_product(y_mul_product),
      .y_part_valid(y_part_valid),
      .y_part_x(y_part_x),
      .y_part_m(y_part_m),
      .y_part_re(y_part_re),
      .y_part_im(y_part_im)
  );

  // STATE WRITES
  // Training rows write the store and loading rows the working copy. The
  // solve rows write nothing.
  // The row of a d write is looked up a clock ahead, so the write port is
  // driven from registers. A row's kind and bin hold while it is in flight.
  ib_sgr_kind_e d_write_kind_q;
  logic [CBIN_W-1:0] d_write_bin_q;
  ib_sgr_kind_e update_kind;
  logic [1:0] update_target;
  logic [UADDR_W-1:0] update_group;
  logic [1:0] u_wr_target;
  logic [UADDR_W-1:0] u_wr_index;

  always_ff @(posedge clk) begin
    d_write_kind_q <= rows[d_write_next_tag].kind;
    d_write_bin_q  <= row_bins[d_write_next_tag];
  end

  assign d_wr_en = d_write && d_write_kind_q == KIND_TRAIN;
  assign d_wr_addr = {d_write_bin_q, d_write_side};
  assign wc_d_wr_en = d_write && d_write_kind_q == KIND_LOAD;
  assign wc_d_wr_addr = {d_write_bin_q[SLOT_WC_W-1:0], d_write_side};
  assign retire_valid = done_valid && done_side && final_q;

  assign update_kind = rows[update_tag].kind;
  assign update_target = {update_kind == KIND_LOAD, update_kind == KIND_TRAIN};
  assign update_group = update_side ? cfg.offset_b : '0;

  assign u_wr_en = u_wr_target[0];
  assign u_wr_addr = u_wr_index;
  assign wc_u_wr_en = u_wr_target[1];
  assign wc_u_wr_addr = WC_UAW'(u_wr_index);

  // u UPDATE
  ib_sgr_pe_update u_update (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .element_valid(element_valid),
      .element_x(element_x),
      .element_u(element_u),
      .start(update_start && !back_q),
      .start_len(update_side ? cfg.len_b : cfg.len_f),
      .start_addr(update_target[1] ? UADDR_W'(row_cbases[update_tag]) + update_group
          : row_ubases[update_tag] + update_group),
      .start_target(update_target),
      .kx_re(kx_re),
      .kx_im(kx_im),
      .kx_scale(kx_scale),
      .u_wr_target(u_wr_target),
      .u_wr_addr(u_wr_index),
      .u_wr_data(u_wr_data)
  );

endmodule
