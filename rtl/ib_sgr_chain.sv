// One chain of the training array: admission and a line of PEs.
module ib_sgr_chain
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    parameter int unsigned PE_COUNT = CHAIN_PES,
    parameter int unsigned N_LIMIT  = ELEM_MAX    // largest N the chain serves
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // MODE AND ROW PARAMETERS
    input logic       [  NCNT_W-1:0] n_elem,
    input logic       [  KLOG_W-1:0] k_log2,
    input logic                      admit_enable,
    input logic       [LAMBDA_W-1:0] lambda,
    input ib_sgr_pf_t                linv,

    // SOLVE ROWS
    input  logic        solve_mode,
    input  logic        back_phase,
    input  ib_sgr_row_t solve_row,
    input  ib_sgr_w_t   solve_weight,
    input  ib_sgr_x_t   solve_x,
    output logic        result_valid,
    output ib_sgr_x_t   result_data,

    // TRAINING BUFFER
    input  logic         [CBIN_MAX-1:0] avail,
    output logic                        take,
    output logic         [  CBIN_W-1:0] take_bin,
    output logic                        rd_en,
    output logic         [  CBIN_W-1:0] rd_bin,
    output logic         [  ELEM_W-1:0] rd_elem,
    input  ib_trn_elem_t                rd_data,

    // STATE STORE
    output logic                                    adm_valid,
    output ib_adm_req_t                             adm_req,
    input  ib_adm_t                                 adm,
    output logic        [PE_COUNT-1:0]              d_rd_en,
    output logic        [PE_COUNT-1:0][TST_DAW-1:0] d_rd_addr,
    input  ib_dq_t      [PE_COUNT-1:0]              d_rd_data,
    output logic        [PE_COUNT-1:0]              d_wr_en,
    output logic        [PE_COUNT-1:0][TST_DAW-1:0] d_wr_addr,
    output ib_dq_t      [PE_COUNT-1:0]              d_wr_data,
    output logic        [PE_COUNT-1:0]              u_rd_en,
    output logic        [PE_COUNT-1:0][UADDR_W-1:0] u_rd_addr,
    output logic        [PE_COUNT-1:0][ CBIN_W-1:0] u_rd_bin,
    input  ib_u_t       [PE_COUNT-1:0]              u_rd_data,
    output logic        [PE_COUNT-1:0]              u_wr_en,
    output logic        [PE_COUNT-1:0][UADDR_W-1:0] u_wr_addr,
    output ib_u_t       [PE_COUNT-1:0]              u_wr_data,

    // RETIRE
    output logic                     retire,
    output logic        [CBIN_W-1:0] retire_bin,
    output ib_sgr_row_t              retire_row,
    output ib_sgr_w_t                retire_weight,
    output logic                     idle
);

  // PE CONFIGURATION
  // PE i runs visit i forward and visit N - 1 - i backward. The forward
  // output goes to PE i + 1, or turns at the middle: into its own backward
  // queue at even N, into PE i - 1 at odd N.
  ib_sgr_pe_cfg_t [PE_COUNT-1:0] cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else begin
      for (int pe = 0; pe < PE_COUNT; pe++) begin
        cfg_q[pe].active_f <= NCNT_W'(2 * pe + 1) <= n_elem;
        cfg_q[pe].active_b <= NCNT_W'(2 * pe + 2) <= n_elem;
        cfg_q[pe].len_f <= n_elem - NCNT_W'(pe);
        cfg_q[pe].len_b <= NCNT_W'(pe + 1);
        if (NCNT_W'(2 * pe + 3) <= n_elem) begin
          cfg_q[pe].dest_f <= DEST_NEXT;
        end else if (NCNT_W'(2 * pe + 2) == n_elem) begin
          cfg_q[pe].dest_f <= DEST_SELF;
        end else begin
          cfg_q[pe].dest_f <= DEST_PREV;
        end
        cfg_q[pe].final_b  <= pe == 0;
        cfg_q[pe].offset_b <= UADDR_W'(n_elem - NCNT_W'(pe + 1));
      end
    end
  end

  // QUEUE WIRING
  logic [PE_COUNT-1:0] f_reserve_valid;
  logic [PE_COUNT-1:0][QCNT_W-1:0] f_reserve_count;
  logic [PE_COUNT-1:0][QCNT_W-1:0] f_room;
  logic [PE_COUNT-1:0] f_announce_valid;
  logic [PE_COUNT-1:0][ROW_W-1:0] f_announce_tag;
  logic [PE_COUNT-1:0] f_push_valid;
  ib_sgr_x_t [PE_COUNT-1:0] f_push_data;
  logic [PE_COUNT-1:0] b_reserve_valid;
  logic [PE_COUNT-1:0][QCNT_W-1:0] b_reserve_count;
  logic [PE_COUNT-1:0][QCNT_W-1:0] b_room;
  logic [PE_COUNT-1:0] b_announce_valid;
  logic [PE_COUNT-1:0][ROW_W-1:0] b_announce_tag;
  logic [PE_COUNT-1:0] b_push_valid;
  ib_sgr_x_t [PE_COUNT-1:0] b_push_data;
  logic [PE_COUNT-1:0][QCNT_W-1:0] next_room;
  logic [PE_COUNT-1:0][QCNT_W-1:0] prev_room;
  ib_sgr_dest_e [PE_COUNT-1:0] reserve_dest;
  logic [PE_COUNT-1:0][QCNT_W-1:0] reserve_count;
  ib_sgr_dest_e [PE_COUNT-1:0] announce_dest;
  logic [PE_COUNT-1:0][ROW_W-1:0] announce_tag;
  ib_sgr_dest_e [PE_COUNT-1:0] push_dest;
  ib_sgr_x_t [PE_COUNT-1:0] push_data;

  logic first_reserve_valid;
  logic [QCNT_W-1:0] first_reserve_count;
  logic first_announce_valid;
  logic [ROW_W-1:0] first_announce_tag;
  logic first_push_valid;
  ib_sgr_x_t first_push_data;

  always_comb begin
    for (int pe = 0; pe < PE_COUNT; pe++) begin
      next_room[pe] = (pe + 1 < PE_COUNT) ? f_room[(pe+1)%PE_COUNT] : '0;
      prev_room[pe] = (pe > 0) ? b_room[(pe+PE_COUNT-1)%PE_COUNT] : '0;

      // forward queue: the admission or PE i - 1
      if (pe == 0) begin
        f_reserve_valid[pe] = first_reserve_valid;
        f_reserve_count[pe] = first_reserve_count;
        f_announce_valid[pe] = first_announce_valid;
        f_announce_tag[pe] = first_announce_tag;
        f_push_valid[pe] = first_push_valid;
        f_push_data[pe] = first_push_data;
      end else begin
        f_reserve_valid[pe] = reserve_dest[pe-1] == DEST_NEXT;
        f_reserve_count[pe] = reserve_count[pe-1];
        f_announce_valid[pe] = announce_dest[pe-1] == DEST_NEXT;
        f_announce_tag[pe] = announce_tag[pe-1];
        f_push_valid[pe] = push_dest[pe-1] == DEST_NEXT;
        f_push_data[pe] = push_data[pe-1];
      end

      // backward queue: PE i + 1, or PE i itself at the turn
      b_reserve_valid[pe] = reserve_dest[pe] == DEST_SELF;
      b_reserve_count[pe] = reserve_count[pe];
      b_announce_valid[pe] = announce_dest[pe] == DEST_SELF;
      b_announce_tag[pe] = announce_tag[pe];
      b_push_valid[pe] = push_dest[pe] == DEST_SELF;
      b_push_data[pe] = push_data[pe];
      if (pe + 1 < PE_COUNT) begin
        if (reserve_dest[(pe+1)%PE_COUNT] == DEST_PREV) begin
          b_reserve_valid[pe] = 1'b1;
          b_reserve_count[pe] = reserve_count[(pe+1)%PE_COUNT];
        end
        if (announce_dest[(pe+1)%PE_COUNT] == DEST_PREV) begin
          b_announce_valid[pe] = 1'b1;
          b_announce_tag[pe]   = announce_tag[(pe+1)%PE_COUNT];
        end
        if (push_dest[(pe+1)%PE_COUNT] == DEST_PREV) begin
          b_push_valid[pe] = 1'b1;
          b_push_data[pe]  = push_data[(pe+1)%PE_COUNT];
        end
      end
    end
  end

  // PE 0 takes a second row's elements while it works on the first, so
  // solve rows can be admitted at the PEs' own pace. Training sees one
  // row's room, as before, through the PE's own clamp.
  localparam int unsigned FIRST_EXTRA = N_LIMIT;
  localparam int unsigned F_EXTRA = ROW_GAP;

  logic [QCNT_W-1:0] first_room;

  assign first_room = f_room[0];

  // ADMISSION AND ROW TABLE
  logic [ROWS-1:0][CBIN_W-1:0] row_bins;
  logic [ROWS-1:0][UADDR_W-1:0] row_ubases;
  logic [ROWS-1:0][WC_UAW-1:0] row_cbases;
  ib_sgr_row_t [ROWS-1:0] rows;
  ib_sgr_w_t [ROWS-1:0] weights;
  logic [PE_COUNT-1:0] w_wr_valid;
  logic [PE_COUNT-1:0][ROW_W-1:0] w_wr_tag;
  ib_sgr_w_t [PE_COUNT-1:0] w_wr_value;
  // Only PE 0 ends a row, so the other PEs' retire outputs are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PE_COUNT-1:0] retire_valid;
  logic [PE_COUNT-1:0][ROW_W-1:0] retire_tag;
  logic [PE_COUNT-1:0] pe_result_valid;
  ib_sgr_x_t [PE_COUNT-1:0] pe_result_data;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_sgr_adm #(
      .PE_COUNT(PE_COUNT)
  ) u_adm (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .n_elem(n_elem),
      .k_log2(k_log2),
      .admit_enable(admit_enable),
      .lambda(lambda),
      .linv(linv),
      .solve_mode(solve_mode),
      .solve_row(solve_row),
      .solve_weight(solve_weight),
      .solve_x(solve_x),
      .avail(avail),
      .take(take),
      .take_bin(take_bin),
      .rd_en(rd_en),
      .rd_bin(rd_bin),
      .rd_elem(rd_elem),
      .rd_data(rd_data),
      .adm_valid(adm_valid),
      .adm_req(adm_req),
      .adm(adm),
      .first_room(first_room),
      .first_reserve_valid(first_reserve_valid),
      .first_reserve_count(first_reserve_count),
      .first_announce_valid(first_announce_valid),
      .first_announce_tag(first_announce_tag),
      .first_push_valid(first_push_valid),
      .first_push_data(first_push_data),
      .row_bins(row_bins),
      .row_ubases(row_ubases),
      .row_cbases(row_cbases),
      .rows(rows),
      .weights(weights),
      .w_wr_valid(w_wr_valid),
      .w_wr_tag(w_wr_tag),
      .w_wr_value(w_wr_value),
      .retire_valid(retire_valid[0]),
      .retire_tag(retire_tag[0]),
      .retire(retire),
      .retire_bin(retire_bin),
      .idle(idle)
  );

  assign retire_row = rows[retire_tag[0]];
  assign retire_weight = weights[retire_tag[0]];
  assign result_valid = pe_result_valid[0];
  assign result_data = pe_result_data[0];

  // PROCESSING ELEMENTS
  // Queue depths hold one whole visit of the longest mode: N - i forward
  // and i + 1 backward in training. A backward solve stream comes back to
  // PE i with N - 1 - i elements, so the backward queue holds that many.
  for (genvar pe = 0; pe < PE_COUNT; pe++) begin : g_pe
    localparam int unsigned B_TRAIN = pe + 1;
    localparam int unsigned B_SOLVE = N_LIMIT - 1 - pe;

    localparam int unsigned EXTRA = (pe == 0) ? FIRST_EXTRA : F_EXTRA;

    ib_sgr_pe #(
        .F_DEPTH(N_LIMIT - pe + EXTRA),
        .F_EXTRA(EXTRA),
        .B_DEPTH((B_SOLVE > B_TRAIN) ? B_SOLVE : B_TRAIN),
        .B_TRAIN_DEPTH(B_TRAIN)
    ) u_pe (
        .clk(clk),
        .rst_n(rst_n),
        .clear(clear),
        .cfg(cfg_q[pe]),
        .solve_mode(solve_mode),
        .back_phase(back_phase),
        .f_reserve_valid(f_reserve_valid[pe]),
        .f_reserve_count(f_reserve_count[pe]),
        .f_room(f_room[pe]),
        .f_announce_valid(f_announce_valid[pe]),
        .f_announce_tag(f_announce_tag[pe]),
        .f_push_valid(f_push_valid[pe]),
        .f_push_data(f_push_data[pe]),
        .b_reserve_valid(b_reserve_valid[pe]),
        .b_reserve_count(b_reserve_count[pe]),
        .b_room(b_room[pe]),
        .b_announce_valid(b_announce_valid[pe]),
        .b_announce_tag(b_announce_tag[pe]),
        .b_push_valid(b_push_valid[pe]),
        .b_push_data(b_push_data[pe]),
        .next_room(next_room[pe]),
        .prev_room(prev_room[pe]),
        .out_reserve_dest(reserve_dest[pe]),
        .out_reserve_count(reserve_count[pe]),
        .out_announce_dest(announce_dest[pe]),
        .out_announce_tag(announce_tag[pe]),
        .out_push_dest(push_dest[pe]),
        .out_push_data(push_data[pe]),
        .row_bins(row_bins),
        .row_ubases(row_ubases),
        .row_cbases(row_cbases),
        .rows(rows),
        .weights(weights),
        .w_wr_valid(w_wr_valid[pe]),
        .w_wr_tag(w_wr_tag[pe]),
        .w_wr_value(w_wr_value[pe]),
        .d_rd_en(d_rd_en[pe]),
        .d_rd_addr(d_rd_addr[pe]),
        .d_rd_data(d_rd_data[pe]),
        .d_wr_en(d_wr_en[pe]),
        .d_wr_addr(d_wr_addr[pe]),
        .d_wr_data(d_wr_data[pe]),
        .u_rd_en(u_rd_en[pe]),
        .u_rd_addr(u_rd_addr[pe]),
        .u_rd_bin(u_rd_bin[pe]),
        .u_rd_data(u_rd_data[pe]),
        .u_wr_en(u_wr_en[pe]),
        .u_wr_addr(u_wr_addr[pe]),
        .u_wr_data(u_wr_data[pe]),
        .retire_valid(retire_valid[pe]),
        .retire_tag(retire_tag[pe]),
        .result_valid(pe_result_valid[pe]),
        .result_data(pe_result_data[pe])
    );
  end

endmodule
