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

  localparam int unsigned HALF = SGR_X_W / 2;
  localparam int unsigned PART_W = SGR_X_W + HALF + 1;
  localparam int unsigned PROD_SUM_W = 2 * SGR_X_W + 2;
  localparam int unsigned PR_W = PROD_SUM_W - SGR_U_FRAC;
  localparam int unsigned ISSUE = READ_LEAD - 1;  // issue stages before the head pop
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

  assign f_room = solve_mode ? f_room_full : f_room_full - QCNT_W'(F_EXTRA);
  assign b_room = solve_mode ? b_room_full : b_room_full - QCNT_W'(B_DEPTH - B_TRAIN_DEPTH);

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

  assign len_f_side = back_phase ? cfg.len_b : cfg.len_f;
  assign len_b_side = back_phase ? cfg.len_f : cfg.len_b;
  assign out_less = back_phase ? '0 : NCNT_W'(1);
  assign b_ready = cfg.active_b && b_visit_valid
      && (cfg.final_b || prev_room >= QCNT_W'(len_b_side - out_less));
  assign f_ready = cfg.active_f && f_visit_valid && f_dest_room >= QCNT_W'(len_f_side - out_less);
  assign pick = wait_q == '0 && (b_ready || f_ready);
  assign pick_b = b_ready;
  assign pick_len = pick_b ? len_b_side : len_f_side;
  assign pick_tag = pick_b ? b_visit_tag : f_visit_tag;
  assign pick_dest = pick_b ? (cfg.final_b ? DEST_NONE : DEST_PREV) : cfg.dest_f;

  assign f_take = pick && !pick_b;
  assign b_take = pick && pick_b;
  assign out_reserve_dest = pick ? pick_dest : DEST_NONE;
  assign out_reserve_count = QCNT_W'(pick_len - out_less);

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
  // d at the decision, then one u word a clock for every element after the
  // head. Training rows and the first loading row of a bin read the store,
  // every other row the working copy. A backward solve visit serves the
  // other row of the side and walks its u words downwards, in stream order.
  // Only the kind, the source and the beam of a row are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  ib_sgr_row_t pick_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pick_store;
  logic pick_row_side;
  logic [UADDR_W-1:0] pick_group;
  logic read_q;
  logic u_read_q;
  logic read_store_q;
  logic [NCNT_W-1:0] u_left_q;
  logic [TST_RD_LAT-1:0] d_return_q;
  logic [TST_RD_LAT-1:0] u_return_q;
  logic [TST_RD_LAT-1:0] store_q;
  logic u_down_q;

  assign pick_row = rows[pick_tag];
  assign pick_store = pick_row.kind == KIND_TRAIN || (pick_row.kind == KIND_LOAD && pick_row.stored);
  // The middle PE of an odd N holds a single row, on side 0.
  assign pick_row_side = pick_b ^ (back_phase && cfg.active_b);
  assign pick_group = pick_row_side ? cfg.offset_b : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      u_read_q <= 1'b0;
      u_left_q <= '0;
      d_return_q <= '0;
      u_return_q <= '0;
    end else if (clear) begin
      read_q <= 1'b0;
      u_read_q <= 1'b0;
      u_left_q <= '0;
      d_return_q <= '0;
      u_return_q <= '0;
    end else begin
      read_q <= pick;
      d_return_q <= {d_return_q[TST_RD_LAT-2:0], read_q};
      u_return_q <= {u_return_q[TST_RD_LAT-2:0], u_read_q};
      if (pick) begin
        u_read_q <= pick_len > NCNT_W'(1);
        u_left_q <= (pick_len > NCNT_W'(1)) ? pick_len - NCNT_W'(2) : '0;
      end else begin
        u_read_q <= u_left_q != '0;
        if (u_left_q != '0) u_left_q <= u_left_q - NCNT_W'(1);
      end
    end
  end

  // The source flag of a read travels beside it to the data.
  logic [WC_UAW-1:0] wc_u_rd_addr_q;
  logic [WC_DAW-1:0] wc_d_rd_addr_q;
  logic [WC_ZAW-1:0] wc_z_rd_addr_q;

  always_ff @(posedge clk) begin
    if (pick) begin
      read_store_q <= pick_store;
      d_rd_addr <= {row_bins[pick_tag], pick_row_side};
      u_rd_bin <= row_bins[pick_tag];
      wc_d_rd_addr_q <= {row_bins[pick_tag][SLOT_WC_W-1:0], pick_row_side};
      wc_z_rd_addr_q <= {row_bins[pick_tag][SLOT_WC_W-1:0], pick_row.beam, pick_row_side};
      u_down_q <= back_phase;
      if (back_phase) begin
        u_rd_addr <= row_ubases[pick_tag] + pick_group + UADDR_W'(pick_len - NCNT_W'(2));
        wc_u_rd_addr_q <= row_cbases[pick_tag] + WC_UAW'(pick_group)
            + WC_UAW'(pick_len - NCNT_W'(2));
      end else begin
        u_rd_addr <= row_ubases[pick_tag] + pick_group;
        wc_u_rd_addr_q <= row_cbases[pick_tag] + WC_UAW'(pick_group);
      end
    end else if (u_left_q != '0) begin
      u_rd_addr <= u_down_q ? u_rd_addr - UADDR_W'(1) : u_rd_addr + UADDR_W'(1);
      wc_u_rd_addr_q <= u_down_q ? wc_u_rd_addr_q - WC_UAW'(1) : wc_u_rd_addr_q + WC_UAW'(1);
    end
  end

  always_ff @(posedge clk) begin
    store_q <= {store_q[TST_RD_LAT-2:0], read_store_q};
  end

  assign d_rd_en = read_q && read_store_q;
  assign u_rd_en = u_read_q && read_store_q;

  // WORKING COPY
  // The copy answers in one clock and is registered once, so its data lines
  // up with the store's two-clock reads.
  ib_dq_t wc_d_rd_data;
  ib_u_t wc_u_rd_data;
  ib_sgr_x_t wc_z_rd_data;
  ib_dq_t wc_d_q;
  ib_u_t wc_u_q;
  ib_sgr_x_t z_q;
  logic wc_d_wr_en;
  logic [WC_DAW-1:0] wc_d_wr_addr;
  logic wc_u_wr_en;
  logic [WC_UAW-1:0] wc_u_wr_addr;
  logic z_wr_en;
  logic [WC_ZAW-1:0] z_wr_addr;

  ib_ram_1r1w #(
      .DEPTH(WC_DEPTH_D),
      .WIDTH($bits(ib_dq_t))
  ) u_wc_d (
      .clk(clk),
      .wr_en(wc_d_wr_en),
      .wr_addr(wc_d_wr_addr),
      .wr_data(d_wr_data),
      .rd_en(read_q && !read_store_q),
      .rd_addr(wc_d_rd_addr_q),
      .rd_data(wc_d_rd_data)
  );

  ib_ram_1r1w #(
      .DEPTH(WC_DEPTH_U),
      .WIDTH($bits(ib_u_t))
  ) u_wc_u (
      .clk(clk),
      .wr_en(wc_u_wr_en),
      .wr_addr(wc_u_wr_addr),
      .wr_data(u_wr_data),
      .rd_en(u_read_q && !read_store_q),
      .rd_addr(wc_u_rd_addr_q),
      .rd_data(wc_u_rd_data)
  );

  ib_ram_1r1w #(
      .DEPTH(WC_DEPTH_Z),
      .WIDTH($bits(ib_sgr_x_t))
  ) u_wc_z (
      .clk(clk),
      .wr_en(z_wr_en),
      .wr_addr(z_wr_addr),
      .wr_data(pop_head),
      .rd_en(read_q && back_phase),
      .rd_addr(wc_z_rd_addr_q),
      .rd_data(wc_z_rd_data)
  );

  always_ff @(posedge clk) begin
    if (d_return_q[0]) begin
      wc_d_q <= wc_d_rd_data;
      z_q <= wc_z_rd_data;
    end
    if (u_return_q[0]) wc_u_q <= wc_u_rd_data;
  end

  ib_dq_t dq_q;
  ib_u_t u_word_q;
  ib_sgr_x_t zv_q;

  always_ff @(posedge clk) begin
    if (d_return_q[TST_RD_LAT-1]) begin
      dq_q <= store_q[TST_RD_LAT-1] ? d_rd_data : wc_d_q;
      zv_q <= z_q;
    end
    if (u_return_q[TST_RD_LAT-1]) u_word_q <= store_q[TST_RD_LAT-1] ? u_rd_data : wc_u_q;
  end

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
      issue_result_q[1] <= back_phase && pick_b && cfg.final_b;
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
  ib_sgr_dest_e [BACK_DELAY:1] announce_dest_q;
  logic [BACK_DELAY:1][ROW_W-1:0] announce_tag_q;

  assign announce_dest = issue_valid_q[ANNOUNCE_AT] ? issue_dest_q[ANNOUNCE_AT] : DEST_NONE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      announce_dest_q <= {BACK_DELAY{DEST_NONE}};
    end else if (clear) begin
      announce_dest_q <= {BACK_DELAY{DEST_NONE}};
    end else begin
      announce_dest_q <= {announce_dest_q[BACK_DELAY-1:1], announce_dest};
    end
  end

  always_ff @(posedge clk) begin
    announce_tag_q <= {announce_tag_q[BACK_DELAY-1:1], issue_tag_q[ANNOUNCE_AT]};
  end

  assign out_announce_dest = back_phase ? announce_dest_q[BACK_DELAY] : announce_dest;
  assign out_announce_tag  = back_phase ? announce_tag_q[BACK_DELAY] : issue_tag_q[ANNOUNCE_AT];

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
    end else if (pop_active) begin
      pop_index_q <= pop_index_q + NCNT_W'(1);
    end
  end

  assign pop_active = pop_left_q != '0;
  assign pop_first = pop_active && pop_index_q == '0;
  assign pop_last = pop_active && pop_index_q == pop_len_q - NCNT_W'(1);
  assign pop_phantom = pop_last && back_phase;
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
  logic signed [PART_W-1:0] rr_high_s2_q;
  logic signed [PART_W-1:0] rr_low_s2_q;
  logic signed [PART_W-1:0] ii_high_s2_q;
  logic signed [PART_W-1:0] ii_low_s2_q;
  logic signed [PART_W-1:0] ri_high_s2_q;
  logic signed [PART_W-1:0] ri_low_s2_q;
  logic signed [PART_W-1:0] ir_high_s2_q;
  logic signed [PART_W-1:0] ir_low_s2_q;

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
      rr_high_s2_q <= x_source.re * $signed(u_word_q.re[SGR_U_W-1:HALF]);
      rr_low_s2_q  <= x_source.re * $signed({1'b0, u_word_q.re[HALF-1:0]});
      ii_high_s2_q <= x_source.im * $signed(u_word_q.im[SGR_U_W-1:HALF]);
      ii_low_s2_q  <= x_source.im * $signed({1'b0, u_word_q.im[HALF-1:0]});
      ri_high_s2_q <= x_source.re * $signed(u_word_q.im[SGR_U_W-1:HALF]);
      ri_low_s2_q  <= x_source.re * $signed({1'b0, u_word_q.im[HALF-1:0]});
      ir_high_s2_q <= x_source.im * $signed(u_word_q.re[SGR_U_W-1:HALF]);
      ir_low_s2_q  <= x_source.im * $signed({1'b0, u_word_q.re[HALF-1:0]});
      u_s2_q       <= u_word_q;
      element_s2_q <= pop_head;
    end
    if (product_s1 || pop_phantom) begin
      dest_s2_q   <= pop_dest_q;
      result_s2_q <= pop_result_q;
      slot_s2_q   <= slot_q;
    end
  end

  logic signed [PR_W-1:0] product_re_s3_q;
  logic signed [PR_W-1:0] product_im_s3_q;
  ib_sgr_x_t element_s3_q;
  logic signed [PROD_SUM_W-1:0] product_re;
  logic signed [PROD_SUM_W-1:0] product_im;
  logic signed [PROD_SUM_W-1:0] ii_sum;
  logic signed [PROD_SUM_W-1:0] ri_sum;

  // conj(u) for the backward solve only flips the sign of two partial sums.
  assign ii_sum = (PROD_SUM_W'(ii_high_s2_q) <<< HALF) + PROD_SUM_W'(ii_low_s2_q);
  assign ri_sum = (PROD_SUM_W'(ri_high_s2_q) <<< HALF) + PROD_SUM_W'(ri_low_s2_q);
  assign product_re = (PROD_SUM_W'(rr_high_s2_q) <<< HALF) + PROD_SUM_W'(rr_low_s2_q)
      + (back_phase ? ii_sum : -ii_sum) + (PROD_SUM_W'(1) <<< (SGR_U_FRAC - 1));
  assign product_im = (back_phase ? -ri_sum : ri_sum)
      + (PROD_SUM_W'(ir_high_s2_q) <<< HALF) + PROD_SUM_W'(ir_low_s2_q)
      + (PROD_SUM_W'(1) <<< (SGR_U_FRAC - 1));

  always_ff @(posedge clk) begin
    if (product_s2_q) begin
      product_re_s3_q <= PR_W'(product_re >>> SGR_U_FRAC);
      product_im_s3_q <= PR_W'(product_im >>> SGR_U_FRAC);
      element_s3_q <= back_phase ? element_s2_q : pop_head;
      u_s3_q <= u_s2_q;
    end
    if (product_s2_q || phantom_s2_q) begin
      dest_s3_q   <= dest_s2_q;
      result_s3_q <= result_s2_q;
      slot_s3_q   <= slot_s2_q;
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
      acc_re_q <= acc_re_q + ACC_W'(product_re_s3_q);
      acc_im_q <= acc_im_q + ACC_W'(product_im_s3_q);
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
      .start_q(dq_q.q),
      .start_r(pop_row.linv),
      .start_z(zv_q),
      .y_value(y_value)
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

  always_comb begin
    if (back_phase) begin
      out_push_dest = line_valid_q[BACK_DELAY] ? line_dest_q[BACK_DELAY] : DEST_NONE;
      out_push_data = line_data_q[BACK_DELAY];
    end else begin
      out_push_dest = product_s3_q ? dest_s3_q : DEST_NONE;
      out_push_data = x_next;
    end
  end

  assign result_valid = back_phase && line_valid_q[BACK_DELAY] && line_result_q[BACK_DELAY];
  assign result_data  = line_data_q[BACK_DELAY];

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

  // STATE WRITES
  // Training rows write the store and loading rows the working copy. The
  // solve rows write nothing.
  ib_sgr_kind_e d_write_kind;
  ib_sgr_kind_e update_kind;
  logic [1:0] update_target;
  logic [UADDR_W-1:0] update_group;
  logic [1:0] u_wr_target;
  logic [UADDR_W-1:0] u_wr_index;

  assign d_write_kind = rows[d_write_tag].kind;
  assign d_wr_en = d_write && d_write_kind == KIND_TRAIN;
  assign d_wr_addr = {row_bins[d_write_tag], d_write_side};
  assign wc_d_wr_en = d_write && d_write_kind == KIND_LOAD;
  assign wc_d_wr_addr = {row_bins[d_write_tag][SLOT_WC_W-1:0], d_write_side};
  assign retire_valid = done_valid && done_side && cfg.final_b;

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
      .element_valid(product_s3_q),
      .element_x(x_next),
      .element_u(u_s3_q),
      .start(update_start && !back_phase),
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
