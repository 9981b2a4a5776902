// Progress of every row kind through one chain, with the solver's modes chosen freely.
module ib_solve_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    parameter int unsigned PE_COUNT = 2,  // PEs 0 and 1 serve every N up to 4
    parameter int unsigned N_MAX = 4,
    parameter int unsigned RETIRE_GAP = 64,  // clocks with rows in flight and no retire
    parameter bit BOUND_CHECK = 1'b1,
    parameter bit ORDER_CHECK = 1'b1,
    parameter bit PHASE_CHECK = 1'b0,
    parameter bit INVARIANTS = 1'b0,  // helper invariants for the induction proofs
    parameter bit FULL_OFFER = 1'b0  // every bin on offer, no drop
) (
    input logic clk,

    // FREE CHOICES
    input logic [       1:0] free_n,
    input logic [CBIN_W-1:0] free_offer_bin,
    input logic              free_offer,      // a bin is put on offer
    input logic              free_drop,       // the offer is withdrawn
    input logic              free_admit,      // admission allowed by the array top
    input logic              free_solve,      // the solver holds the array from the next idle clock
    input logic              free_back,       // backward phase from the next idle clock
    input logic              free_forward,    // a frozen row rather than a loading row
    input logic              free_stored,     // a loading row reads the stored state
    input logic              free_watch       // the row taken now is the one watched
);

  localparam int unsigned K_LOG2 = KLOG_MIN;
  localparam int unsigned BINS = (2 ** K_LOG2) / CHAINS;
  localparam int unsigned GAP_W = $clog2(RETIRE_GAP + 1);
  localparam int unsigned COUNT_W = ROW_W + 1;

  // RESET AND MODE
  // The proof starts from this initial value, as nothing above the harness
  // can reset it.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT

  // The units reset on rst_n asynchronously and the harness synchronously.
  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  logic [NCNT_W-1:0] n_q;
  logic [NCNT_W-1:0] n_elem;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  always_ff @(posedge clk) if (start_q) n_q <= n_elem;

  always_comb begin
    n_elem = n_q;
    if (start_q) begin
      n_elem = NCNT_W'(free_n) + NCNT_W'(2);
      if (n_elem > NCNT_W'(N_MAX)) n_elem = NCNT_W'(N_MAX);
    end
  end

  // SOLVER PHASES
  // The sequencer raises and lowers the hold and the backward phase only
  // while no row is in flight and none is being admitted, so the harness
  // changes them only in an idle clock with admission off.
  logic idle;
  logic solve_q;
  logic back_q;
  ib_sgr_row_t solve_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      solve_q <= 1'b0;
      back_q  <= 1'b0;
    end else if (idle && !free_admit) begin
      solve_q <= free_solve;
      back_q  <= free_solve && free_back;
    end
  end

  always_comb begin
    solve_row = '0;
    if (back_q) begin
      solve_row.kind = KIND_BACK;
    end else if (free_forward) begin
      solve_row.kind = KIND_FORWARD;
    end else begin
      solve_row.kind   = KIND_LOAD;
      solve_row.stored = free_stored;
    end
  end

  // OFFER
  logic [CBIN_MAX-1:0] avail_q;
  logic take;
  logic [CBIN_W-1:0] take_bin;

  always_ff @(posedge clk) begin
    if (FULL_OFFER) begin
      avail_q <= CBIN_MAX'((1 << BINS) - 1);
    end else if (!rst_n || free_drop) begin
      avail_q <= '0;
    end else begin
      if (take) avail_q[take_bin] <= 1'b0;
      if (free_offer && free_offer_bin < CBIN_W'(BINS)) avail_q[free_offer_bin] <= 1'b1;
    end
  end

  // CHAIN
  // Data inputs are tied off, as the schedule never depends on them.
  logic retire;
  logic [CBIN_W-1:0] retire_bin;
  logic result_valid;
  // Addresses and data are not checked here, and of the row only its kind.
  // verilator lint_off UNUSEDSIGNAL
  ib_sgr_row_t retire_row;
  logic rd_en;
  logic [CBIN_W-1:0] rd_bin;
  logic [ELEM_W-1:0] rd_elem;
  logic adm_valid;
  ib_adm_req_t adm_req;
  ib_sgr_x_t result_data;
  ib_sgr_w_t retire_weight;
  logic [PE_COUNT-1:0] d_rd_en;
  logic [PE_COUNT-1:0][TST_DAW-1:0] d_rd_addr;
  logic [PE_COUNT-1:0] d_wr_en;
  logic [PE_COUNT-1:0][TST_DAW-1:0] d_wr_addr;
  ib_dq_t [PE_COUNT-1:0] d_wr_data;
  logic [PE_COUNT-1:0] u_rd_en;
  logic [PE_COUNT-1:0][UADDR_W-1:0] u_rd_addr;
  logic [PE_COUNT-1:0][CBIN_W-1:0] u_rd_bin;
  logic [PE_COUNT-1:0] u_wr_en;
  logic [PE_COUNT-1:0][UADDR_W-1:0] u_wr_addr;
  ib_u_t [PE_COUNT-1:0] u_wr_data;
  // verilator lint_on UNUSEDSIGNAL

  ib_sgr_chain #(
      .PE_COUNT(PE_COUNT),
      .N_LIMIT (N_MAX)
  ) u_chain (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .n_elem(n_q),
      .k_log2(KLOG_W'(K_LOG2)),
      .admit_enable(free_admit),
      .lambda(LAMBDA_W'(16'hFF00)),
      .linv(PF_ZERO),
      .solve_mode(solve_q),
      .back_phase(back_q),
      .solve_row(solve_row),
      .solve_weight('0),
      .solve_x('0),
      .result_valid(result_valid),
      .result_data(result_data),
      .avail(avail_q),
      .take(take),
      .take_bin(take_bin),
      .rd_en(rd_en),
      .rd_bin(rd_bin),
      .rd_elem(rd_elem),
      .rd_data('0),
      .adm_valid(adm_valid),
      .adm_req(adm_req),
      .adm('0),
      .d_rd_en(d_rd_en),
      .d_rd_addr(d_rd_addr),
      .d_rd_data('0),
      .d_wr_en(d_wr_en),
      .d_wr_addr(d_wr_addr),
      .d_wr_data(d_wr_data),
      .u_rd_en(u_rd_en),
      .u_rd_addr(u_rd_addr),
      .u_rd_bin(u_rd_bin),
      .u_rd_data('0),
      .u_wr_en(u_wr_en),
      .u_wr_addr(u_wr_addr),
      .u_wr_data(u_wr_data),
      .retire(retire),
      .retire_bin(retire_bin),
      .retire_row(retire_row),
      .retire_weight(retire_weight),
      .idle(idle)
  );

  // ROWS IN FLIGHT
  // The row kind is sampled at admission, a clock before the take.
  ib_sgr_kind_e taken_kind_q;

  always_ff @(posedge clk) taken_kind_q <= solve_row.kind;

  // Every row follows the same queues, so rows retire in the order they
  // were taken. The watched row is the one taken with free_watch set, and
  // it retires with the retire that finds no older row ahead of it.
  logic [COUNT_W-1:0] flight_q;
  logic watching_q;
  logic [CBIN_W-1:0] watch_bin_q;
  ib_sgr_kind_e watch_kind_q;
  logic [COUNT_W-1:0] ahead_q;
  logic watch_retire;
  logic [GAP_W-1:0] gap_q;

  assign watch_retire = watching_q && retire && ahead_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_q <= '0;
      watching_q <= 1'b0;
      ahead_q <= '0;
    end else begin
      flight_q <= flight_q + COUNT_W'(take) - COUNT_W'(retire);
      if (!watching_q && take && free_watch) begin
        watching_q   <= 1'b1;
        watch_bin_q  <= take_bin;
        watch_kind_q <= solve_q ? taken_kind_q : KIND_TRAIN;
        ahead_q      <= flight_q - COUNT_W'(retire);
      end else if (watch_retire) begin
        watching_q <= 1'b0;
      end else if (watching_q && retire) begin
        ahead_q <= ahead_q - COUNT_W'(1);
      end
    end
  end

  // Clocks since the last retire while a row is admitted or in flight
  always_ff @(posedge clk) begin
    if (!rst_n || idle || retire) begin
      gap_q <= '0;
    end else if (gap_q != GAP_W'(RETIRE_GAP)) begin
      gap_q <= gap_q + GAP_W'(1);
    end
  end


  // PHASE RULE
  // A PE takes a new phase a clock after the harness, so at that clock it
  // must hold no visit in its scalar path, no pop and no u update read.
  if (PHASE_CHECK) begin : g_phase
    for (genvar pe = 0; pe < PE_COUNT; pe++) begin : g_pe
      logic pe_idle;

      assign pe_idle = u_chain.g_pe[pe].u_pe.u_scalar.valid_q == '0
          && !u_chain.g_pe[pe].u_pe.pop_active
          && u_chain.g_pe[pe].u_pe.u_update.read_left_q == '0
          && !u_chain.g_pe[pe].u_pe.u_update.valid_d1_q;

      always_ff @(posedge clk) begin
        a_phase_idle : assert (!rst_n || back_q == u_chain.g_pe[pe].u_pe.back_q || pe_idle);
      end
    end
  end

  // HELPER INVARIANTS
  // Every row in flight has exactly one owner: a visit in a queue, a picked
  // visit whose announce has not reached the next queue, or its final visit
  // up to the retire. Owners are ranked by how far along the row's path they
  // are, so the rows ahead of the watched one are those of higher rank, and
  // the retiring row has the highest rank there is.
  if (INVARIANTS) begin : g_inv
    localparam int unsigned QUEUE_LOCS = 12;
    localparam int unsigned PIPE_LOCS = 8 + RETIRE_AT;
    localparam int unsigned LOCS = QUEUE_LOCS + PIPE_LOCS;
    localparam int unsigned POS_W = 8;
    localparam int unsigned OWN_W = 7;  // wide enough for every location

    logic [ROWS-1:0] used;
    logic [ROW_W-1:0] watch_tag_q;
    logic [ROWS-1:0][OWN_W-1:0] owners;
    logic [ROWS-1:0][POS_W-1:0] rank;
    logic [COUNT_W-1:0] used_count;
    logic [COUNT_W-1:0] ahead_count;

    assign used = u_chain.u_adm.used_q;

    // The PE configuration follows N a clock after reset.
    logic settled_q;

    always_ff @(posedge clk) begin
      settled_q <= rst_n;
      if (!watching_q && take && free_watch) watch_tag_q <= u_chain.u_adm.take_tag_q;
    end

    // OWNERS PER PE
    for (genvar pe = 0; pe < PE_COUNT; pe++) begin : g_pe
      localparam int unsigned F_DEPTH = N_MAX - pe + ((pe == 0) ? N_MAX : ROW_GAP);
      localparam int unsigned B_SOLVE = N_MAX - 1 - pe;
      localparam int unsigned B_DEPTH = (B_SOLVE > pe + 1) ? B_SOLVE : pe + 1;

      logic [LOCS-1:0] valid;
      logic [LOCS-1:0][ROW_W-1:0] tag;
      logic [LOCS-1:0][POS_W-1:0] pos;
      logic [1:0] visit_f;
      logic [1:0] visit_b;
      logic pe_back;
      logic final_b;
      logic [ROWS-1:0][OWN_W-1:0] pe_owners;
      logic [ROWS-1:0][POS_W-1:0] pe_rank;
      logic [QCNT_W:0] f_index;
      logic [QCNT_W:0] b_index;

      assign visit_f = 2'(pe);
      assign visit_b = 2'(n_q - NCNT_W'(1 + pe));
      assign pe_back = u_chain.g_pe[pe].u_pe.back_q;
      assign final_b = u_chain.cfg_q[pe].final_b;

      // MODE CONFIGURATION
      ib_sgr_pe_cfg_t cfg;

      always_comb begin
        cfg = '0;
        cfg.active_f = NCNT_W'(2 * pe + 1) <= n_q;
        cfg.active_b = NCNT_W'(2 * pe + 2) <= n_q;
        cfg.len_f = n_q - NCNT_W'(pe);
        cfg.len_b = NCNT_W'(pe + 1);
        if (NCNT_W'(2 * pe + 3) <= n_q) begin
          cfg.dest_f = DEST_NEXT;
        end else if (NCNT_W'(2 * pe + 2) == n_q) begin
          cfg.dest_f = DEST_SELF;
        end else begin
          cfg.dest_f = DEST_PREV;
        end
        cfg.final_b  = pe == 0;
        cfg.offset_b = UADDR_W'(n_q - NCNT_W'(pe + 1));
      end

      always_ff @(posedge clk) begin
        a_inv_cfg : assert (!rst_n || !settled_q || u_chain.cfg_q[pe] == cfg);
      end

      function automatic logic [1:0] dest_visit(input ib_sgr_dest_e dest);
        case (dest)
          DEST_NEXT: dest_visit = 2'(pe + 1);
          DEST_SELF: dest_visit = visit_b;
          default:   dest_visit = 2'(n_q - NCNT_W'(pe));
        endcase
      endfunction

      ib_sgr_dest_e sent_dest[1:6];  // destination of the locations on the way

      always_comb begin
        sent_dest[1] = u_chain.g_pe[pe].u_pe.issue_dest_q[2];
        sent_dest[2] = u_chain.g_pe[pe].u_pe.issue_dest_q[3];
        for (int stage = 1; stage <= 3; stage++) begin
          sent_dest[2+stage] = u_chain.g_pe[pe].u_pe.announce_dest_q[stage];
        end
        sent_dest[6] = u_chain.g_pe[pe].u_pe.out_announce_dest_q;
      end

      always_comb begin
        valid = '0;
        tag = '0;
        pos = '0;

        // queue entries, head first
        for (int entry = 0; entry < F_DEPTH; entry++) begin
          f_index = (QCNT_W + 1)'(u_chain.g_pe[pe].u_pe.u_fwd.tag_rd_q) + (QCNT_W + 1)'(entry);
          if (f_index >= (QCNT_W + 1)'(F_DEPTH)) f_index = f_index - (QCNT_W + 1)'(F_DEPTH);
          valid[entry] = QCNT_W'(entry) < u_chain.g_pe[pe].u_pe.u_fwd.visits_q;
          tag[entry] = u_chain.g_pe[pe].u_pe.u_fwd.tag_q[f_index];
          pos[entry] = {visit_f, 6'(16 - entry)};
        end
        for (int entry = 0; entry < B_DEPTH; entry++) begin
          b_index = (QCNT_W + 1)'(u_chain.g_pe[pe].u_pe.u_bwd.tag_rd_q) + (QCNT_W + 1)'(entry);
          if (b_index >= (QCNT_W + 1)'(B_DEPTH)) b_index = b_index - (QCNT_W + 1)'(B_DEPTH);
          valid[F_DEPTH+entry] = QCNT_W'(entry) < u_chain.g_pe[pe].u_pe.u_bwd.visits_q;
          tag[F_DEPTH+entry] = u_chain.g_pe[pe].u_pe.u_bwd.tag_q[b_index];
          pos[F_DEPTH+entry] = {visit_b, 6'(16 - entry)};
        end

        // picked visits on their way to the next queue, ranked by their
        // destination and age
        for (int stage = 1; stage <= 3; stage++) begin
          valid[QUEUE_LOCS+stage-1] = u_chain.g_pe[pe].u_pe.issue_valid_q[stage]
              && (u_chain.g_pe[pe].u_pe.issue_dest_q[stage] == DEST_NONE
              || stage == 1 || (stage == 2 && pe_back));
          tag[QUEUE_LOCS+stage-1] = u_chain.g_pe[pe].u_pe.issue_tag_q[stage];
          if (u_chain.g_pe[pe].u_pe.issue_dest_q[stage] == DEST_NONE) begin
            pos[QUEUE_LOCS+stage-1] = {visit_b, 6'(20 + stage)};
          end else begin
            pos[QUEUE_LOCS+stage-1] = {dest_visit(u_chain.g_pe[pe].u_pe.issue_dest_q[stage]),
                                       6'(stage)};
          end
        end

        // announce line of the backward phase, clocks 3 to 5
        for (int stage = 1; stage <= 3; stage++) begin
          valid[QUEUE_LOCS+2+stage] = pe_back
              && u_chain.g_pe[pe].u_pe.announce_dest_q[stage] != DEST_NONE;
          tag[QUEUE_LOCS+2+stage] = u_chain.g_pe[pe].u_pe.announce_tag_q[stage];
          pos[QUEUE_LOCS+2+stage] = {
            dest_visit(u_chain.g_pe[pe].u_pe.announce_dest_q[stage]), 6'(2 + stage)
          };
        end

        // announce register, clock 2 or 6
        valid[QUEUE_LOCS+6] = u_chain.g_pe[pe].u_pe.out_announce_dest_q != DEST_NONE;
        tag[QUEUE_LOCS+6] = u_chain.g_pe[pe].u_pe.out_announce_tag_q;
        pos[QUEUE_LOCS+6] = {
          dest_visit(u_chain.g_pe[pe].u_pe.out_announce_dest_q), 6'(pe_back ? 6 : 2)
        };

        // final visit from its first pop at clock 4
        valid[QUEUE_LOCS+7] = u_chain.g_pe[pe].u_pe.pop_first
            && u_chain.g_pe[pe].u_pe.pop_dest_q == DEST_NONE;
        tag[QUEUE_LOCS+7] = u_chain.g_pe[pe].u_pe.pop_tag_q;
        pos[QUEUE_LOCS+7] = {visit_b, 6'(24)};
        for (int stage = 1; stage <= RETIRE_AT; stage++) begin
          valid[QUEUE_LOCS+7+stage] = final_b && u_chain.g_pe[pe].u_pe.u_scalar.valid_q[stage]
              && u_chain.g_pe[pe].u_pe.u_scalar.side_q[stage];
          tag[QUEUE_LOCS+7+stage] = u_chain.g_pe[pe].u_pe.u_scalar.tag_q[stage];
          pos[QUEUE_LOCS+7+stage] = {visit_b, 6'(24 + stage)};
        end
      end

      always_comb begin
        for (int row = 0; row < ROWS; row++) begin
          pe_owners[row] = '0;
          pe_rank[row] = '0;
          for (int loc = 0; loc < LOCS; loc++) begin
            if (valid[loc] && tag[loc] == ROW_W'(row)) begin
              pe_owners[row] = pe_owners[row] + OWN_W'(1);
              pe_rank[row] = pe_rank[row] | pos[loc];
            end
          end
        end
      end

      // queue pointers and the queues a mode leaves unused
      always_ff @(posedge clk) begin
        a_inv_f_count : assert (!rst_n
            || u_chain.g_pe[pe].u_pe.u_fwd.visits_q <= QCNT_W'(F_DEPTH));
        a_inv_f_pointer : assert (!rst_n || (QCNT_W + 1)'(u_chain.g_pe[pe].u_pe.u_fwd.tag_wr_q)
            == ((QCNT_W + 1)'(u_chain.g_pe[pe].u_pe.u_fwd.tag_rd_q)
            + (QCNT_W + 1)'(u_chain.g_pe[pe].u_pe.u_fwd.visits_q)) % (QCNT_W + 1)'(F_DEPTH));
        a_inv_f_read : assert (!rst_n || u_chain.g_pe[pe].u_pe.u_fwd.tag_rd_q < F_DEPTH);
        a_inv_b_count : assert (!rst_n
            || u_chain.g_pe[pe].u_pe.u_bwd.visits_q <= QCNT_W'(B_DEPTH));
        a_inv_b_pointer : assert (!rst_n || (QCNT_W + 1)'(u_chain.g_pe[pe].u_pe.u_bwd.tag_wr_q)
            == ((QCNT_W + 1)'(u_chain.g_pe[pe].u_pe.u_bwd.tag_rd_q)
            + (QCNT_W + 1)'(u_chain.g_pe[pe].u_pe.u_bwd.visits_q)) % (QCNT_W + 1)'(B_DEPTH));
        a_inv_b_read : assert (!rst_n || u_chain.g_pe[pe].u_pe.u_bwd.tag_rd_q < B_DEPTH);
        a_inv_f_unused : assert (!rst_n || NCNT_W'(2 * pe + 1) <= n_q
            || u_chain.g_pe[pe].u_pe.u_fwd.visits_q == '0);
        a_inv_b_unused : assert (!rst_n || NCNT_W'(2 * pe + 2) <= n_q
            || u_chain.g_pe[pe].u_pe.u_bwd.visits_q == '0);
        a_inv_wait : assert (!rst_n || u_chain.g_pe[pe].u_pe.wait_q < n_q);
        a_inv_pop : assert (!rst_n || !u_chain.g_pe[pe].u_pe.pop_active
            || ((NCNT_W + 1)'(u_chain.g_pe[pe].u_pe.pop_index_q)
            + (NCNT_W + 1)'(u_chain.g_pe[pe].u_pe.pop_left_q)
            == (NCNT_W + 1)'(u_chain.g_pe[pe].u_pe.pop_len_q)
            && u_chain.g_pe[pe].u_pe.pop_len_q <= n_q
            && (u_chain.g_pe[pe].u_pe.pop_dest_q == DEST_NONE)
            == (u_chain.g_pe[pe].u_pe.pop_side_q && final_b)));
      end

      // Highest rank of a row whose visit popped its head some clocks ago.
      // The next visit can be picked a clock before that pop, and each later
      // visit at least HOP clocks after the one before.
      function automatic logic [POS_W-1:0] rank_bound(input logic [1:0] visit, input int clocks);
        logic [POS_W-1:0] final_sub;
        logic [2:0] reach;
        final_sub = POS_W'(24 + clocks) - POS_W'(HOP) * POS_W'(2'(n_q - NCNT_W'(1)) - visit);
        reach = 3'(visit) + 3'(2 + clocks / HOP);
        if (reach > 3'(n_q - NCNT_W'(1))) reach = 3'(n_q - NCNT_W'(1));
        if (POS_W'(24 + clocks) >= POS_W'(21) + POS_W'(HOP) * POS_W'(2'(n_q - NCNT_W'(1)) - visit)) begin
          rank_bound = {2'(n_q - NCNT_W'(1)), 6'(final_sub)};
        end else begin
          rank_bound = {2'(reach), 6'(16)};
        end
      endfunction

      // The scalar stages of other visits belong to rows in flight whose
      // final visit runs at least HOP stages behind for every visit between
      // them, so the row stays in flight until those stages have done their
      // writes.
      for (genvar stage = 1; stage <= RETIRE_AT; stage++) begin : g_stage
        logic [ROW_W-1:0] stage_tag;
        logic [1:0] stage_visit;
        logic [POS_W-1:0] stage_bound;

        assign stage_tag = u_chain.g_pe[pe].u_pe.u_scalar.tag_q[stage];
        assign stage_visit = u_chain.g_pe[pe].u_pe.u_scalar.side_q[stage] ? visit_b : visit_f;
        assign stage_bound = rank_bound(stage_visit, stage);

        always_ff @(posedge clk) begin
          a_inv_stage : assert (!rst_n || !u_chain.g_pe[pe].u_pe.u_scalar.valid_q[stage]
              || (final_b && u_chain.g_pe[pe].u_pe.u_scalar.side_q[stage])
              || (used[stage_tag] && rank[stage_tag] <= stage_bound));
          a_inv_stage_active : assert (!rst_n || !u_chain.g_pe[pe].u_pe.u_scalar.valid_q[stage]
              || (u_chain.g_pe[pe].u_pe.u_scalar.side_q[stage] ? cfg.active_b : cfg.active_f));
        end
      end

      // The scalar path starts with the first pop, so a visit still popping
      // sits in the stage of its pop index.
      logic [NCNT_W-1:0] pop_index;

      assign pop_index = u_chain.g_pe[pe].u_pe.pop_index_q;

      logic [1:0] pop_visit;

      assign pop_visit = u_chain.g_pe[pe].u_pe.pop_side_q ? visit_b : visit_f;

      always_ff @(posedge clk) begin
        a_inv_pop_used : assert (!rst_n || !u_chain.g_pe[pe].u_pe.pop_active
            || (used[u_chain.g_pe[pe].u_pe.pop_tag_q]
            && (u_chain.g_pe[pe].u_pe.pop_side_q ? cfg.active_b : cfg.active_f)));
        a_inv_pop_stage : assert (!rst_n || !u_chain.g_pe[pe].u_pe.pop_active || pop_index == '0
            || (u_chain.g_pe[pe].u_pe.u_scalar.valid_q[pop_index]
            && u_chain.g_pe[pe].u_pe.u_scalar.tag_q[pop_index] == u_chain.g_pe[pe].u_pe.pop_tag_q
            && u_chain.g_pe[pe].u_pe.u_scalar.side_q[pop_index]
            == u_chain.g_pe[pe].u_pe.pop_side_q));
      end

      // The u update reads the rest of its visit while the visit is in its
      // last two scalar stages.
      function automatic logic [NCNT_W-1:0] visit_len(input logic side);
        visit_len = (side ^ pe_back) ? cfg.len_b : cfg.len_f;
      endfunction

      logic [NCNT_W-1:0] read_left;

      assign read_left = u_chain.g_pe[pe].u_pe.u_update.read_left_q;

      always_ff @(posedge clk) begin
        a_inv_update : assert (!rst_n || read_left == '0
            || (u_chain.g_pe[pe].u_pe.u_scalar.valid_q[RETIRE_AT-1]
            && (NCNT_W + 1)'(read_left) + (NCNT_W + 1)'(2)
            == (NCNT_W + 1)'(visit_len(u_chain.g_pe[pe].u_pe.u_scalar.side_q[RETIRE_AT-1])))
            || (u_chain.g_pe[pe].u_pe.u_scalar.valid_q[RETIRE_AT]
            && (NCNT_W + 1)'(read_left) + (NCNT_W + 1)'(3)
            == (NCNT_W + 1)'(visit_len(u_chain.g_pe[pe].u_pe.u_scalar.side_q[RETIRE_AT]))));
      end

      // Scalar stages are spaced by at least the length of the older visit.
      for (genvar stage = 2; stage <= RETIRE_AT; stage++) begin : g_scalar_gap
        for (genvar gap = 1; gap <= 3 && gap < stage; gap++) begin : g_gap
          always_ff @(posedge clk) begin
            a_inv_scalar_gap : assert (!rst_n
                || !u_chain.g_pe[pe].u_pe.u_scalar.valid_q[stage]
                || !u_chain.g_pe[pe].u_pe.u_scalar.valid_q[stage-gap]
                || NCNT_W'(gap) >= visit_len(u_chain.g_pe[pe].u_pe.u_scalar.side_q[stage]));
          end
        end
      end

      for (genvar stage = 1; stage <= 4; stage++) begin : g_pop_gap
        always_ff @(posedge clk) begin
          a_inv_pop_gap : assert (!rst_n || !u_chain.g_pe[pe].u_pe.pop_active
              || !u_chain.g_pe[pe].u_pe.u_scalar.valid_q[stage]
              || NCNT_W'(stage) == u_chain.g_pe[pe].u_pe.pop_index_q
              || NCNT_W'(stage) >= u_chain.g_pe[pe].u_pe.pop_index_q
              + visit_len(u_chain.g_pe[pe].u_pe.u_scalar.side_q[stage]));
        end
        for (genvar issue = 1; issue <= 3; issue++) begin : g_issue_gap
          always_ff @(posedge clk) begin
            a_inv_issue_gap_scalar : assert (!rst_n
                || !u_chain.g_pe[pe].u_pe.issue_valid_q[issue]
                || !u_chain.g_pe[pe].u_pe.u_scalar.valid_q[stage]
                || NCNT_W'(stage + 4 - issue)
                >= visit_len(u_chain.g_pe[pe].u_pe.u_scalar.side_q[stage]));
          end
        end
      end

      // Visits are picked at least their length apart, so pop windows never
      // overlap.
      localparam int unsigned GAP_CALC_W = NCNT_W + 2;

      logic [GAP_CALC_W-1:0] wait_count;
      logic [GAP_CALC_W-1:0] pop_age;
      logic [GAP_CALC_W-1:0] pop_len;

      assign wait_count = GAP_CALC_W'(u_chain.g_pe[pe].u_pe.wait_q);
      assign pop_age = GAP_CALC_W'(u_chain.g_pe[pe].u_pe.pop_index_q) + GAP_CALC_W'(4);
      assign pop_len = GAP_CALC_W'(u_chain.g_pe[pe].u_pe.pop_len_q);

      always_ff @(posedge clk) begin
        a_inv_wait_pop : assert (!rst_n || !u_chain.g_pe[pe].u_pe.pop_active
            || wait_count + pop_age >= pop_len);
      end

      for (genvar stage = 1; stage <= 3; stage++) begin : g_spacing
        logic [GAP_CALC_W-1:0] issue_len;

        assign issue_len = GAP_CALC_W'(u_chain.g_pe[pe].u_pe.issue_len_q[stage]);

        always_ff @(posedge clk) begin
          a_inv_wait_issue : assert (!rst_n || !u_chain.g_pe[pe].u_pe.issue_valid_q[stage]
              || wait_count + GAP_CALC_W'(stage) >= issue_len);
          a_inv_issue_pop : assert (!rst_n || !u_chain.g_pe[pe].u_pe.issue_valid_q[stage]
              || !u_chain.g_pe[pe].u_pe.pop_active || pop_age >= pop_len + GAP_CALC_W'(stage));
        end

        for (genvar later = stage + 1; later <= 3; later++) begin : g_later
          always_ff @(posedge clk) begin
            a_inv_issue_gap : assert (!rst_n || !u_chain.g_pe[pe].u_pe.issue_valid_q[stage]
                || !u_chain.g_pe[pe].u_pe.issue_valid_q[later]
                || GAP_CALC_W'(later - stage)
                >= GAP_CALC_W'(u_chain.g_pe[pe].u_pe.issue_len_q[later]));
          end
        end
      end

      for (genvar index = 0; index < N_MAX; index++) begin : g_pop_rank
        always_ff @(posedge clk) begin
          a_inv_pop_rank : assert (!rst_n || !u_chain.g_pe[pe].u_pe.pop_active
              || pop_index != NCNT_W'(index) || u_chain.g_pe[pe].u_pe.pop_dest_q == DEST_NONE
              || rank[u_chain.g_pe[pe].u_pe.pop_tag_q] <= rank_bound(pop_visit, index));
        end
      end

      for (genvar stage = 1; stage <= 3; stage++) begin : g_issue_used
        always_ff @(posedge clk) begin
          a_inv_issue_used : assert (!rst_n || !u_chain.g_pe[pe].u_pe.issue_valid_q[stage]
              || used[u_chain.g_pe[pe].u_pe.issue_tag_q[stage]]);
          a_inv_issue_rank : assert (!rst_n || !u_chain.g_pe[pe].u_pe.issue_valid_q[stage]
              || u_chain.g_pe[pe].u_pe.issue_dest_q[stage] == DEST_NONE
              || rank[u_chain.g_pe[pe].u_pe.issue_tag_q[stage]]
              <= {dest_visit(u_chain.g_pe[pe].u_pe.issue_dest_q[stage]), 6'(16)});
        end
      end

      for (genvar stage = 1; stage <= BACK_DELAY; stage++) begin : g_line_used
        always_ff @(posedge clk) begin
          a_inv_line_used : assert (!rst_n
              || u_chain.g_pe[pe].u_pe.announce_dest_q[stage] == DEST_NONE
              || used[u_chain.g_pe[pe].u_pe.announce_tag_q[stage]]);
        end
      end

      // ROOM
      // A queue's room is its depth less the pops still due: those of the
      // visits announced or on their way with their room reserved, of the
      // visits picked from it and of the pop in progress.
      localparam int unsigned ROOM_W = 8;

      logic [ROOM_W-1:0] f_pops;  // pops of one visit
      logic [ROOM_W-1:0] b_pops;
      logic [ROOM_W-1:0] sent_next;  // visits on their way with room reserved
      logic [ROOM_W-1:0] sent_prev;
      logic [ROOM_W-1:0] sent_self;
      logic [ROOM_W-1:0] f_due;
      logic [ROOM_W-1:0] b_due;
      logic [ROOM_W-1:0] f_arriving;
      logic [ROOM_W-1:0] b_arriving;

      if (pe > 0) begin : g_from_prev
        assign f_arriving = g_pe[pe-1].sent_next;
      end else begin : g_from_admission
        assign f_arriving = '0;
      end

      if (pe + 1 < PE_COUNT) begin : g_from_next
        assign b_arriving = g_pe[pe+1].sent_prev;
      end else begin : g_from_none
        assign b_arriving = '0;
      end

      assign f_pops = ROOM_W'(pe_back ? cfg.len_b : cfg.len_f) - ROOM_W'(pe_back);
      assign b_pops = ROOM_W'(pe_back ? cfg.len_f : cfg.len_b) - ROOM_W'(pe_back);

      always_comb begin
        sent_next = '0;
        sent_prev = '0;
        sent_self = '0;
        for (int loc = QUEUE_LOCS + 1; loc <= QUEUE_LOCS + 6; loc++) begin
          if (valid[loc] && loc != QUEUE_LOCS + 2) begin
            case (sent_dest[loc-QUEUE_LOCS])
              DEST_NEXT: sent_next = sent_next + ROOM_W'(1);
              DEST_PREV: sent_prev = sent_prev + ROOM_W'(1);
              DEST_SELF: sent_self = sent_self + ROOM_W'(1);
              default: ;
            endcase
          end
        end

        f_due = ROOM_W'(u_chain.g_pe[pe].u_pe.u_fwd.visits_q) + f_arriving;
        b_due = ROOM_W'(u_chain.g_pe[pe].u_pe.u_bwd.visits_q) + b_arriving + sent_self;
        for (int stage = 1; stage <= 3; stage++) begin
          if (u_chain.g_pe[pe].u_pe.issue_valid_q[stage]) begin
            if (u_chain.g_pe[pe].u_pe.issue_side_q[stage]) begin
              b_due = b_due + ROOM_W'(1);
            end else begin
              f_due = f_due + ROOM_W'(1);
            end
          end
        end
        f_due = f_due * f_pops;
        b_due = b_due * b_pops;
        if (u_chain.g_pe[pe].u_pe.pop_active) begin
          if (u_chain.g_pe[pe].u_pe.pop_side_q) begin
            b_due = b_due + ROOM_W'(u_chain.g_pe[pe].u_pe.pop_left_q) - ROOM_W'(pe_back);
          end else begin
            f_due = f_due + ROOM_W'(u_chain.g_pe[pe].u_pe.pop_left_q) - ROOM_W'(pe_back);
          end
        end
      end

      always_ff @(posedge clk) begin
        a_inv_f_room : assert (!rst_n
            || ROOM_W'(u_chain.g_pe[pe].u_pe.u_fwd.room_q) + f_due == ROOM_W'(F_DEPTH));
        a_inv_b_room : assert (!rst_n
            || ROOM_W'(u_chain.g_pe[pe].u_pe.u_bwd.room_q) + b_due == ROOM_W'(B_DEPTH));

        // Training rows see the queues less their solver room, so they never
        // reserve into it.
        a_inv_f_extra : assert (!rst_n || u_chain.g_pe[pe].u_pe.solve_q
            || u_chain.g_pe[pe].u_pe.u_fwd.room_q >= QCNT_W'(F_DEPTH - N_MAX + pe));
        a_inv_b_extra : assert (!rst_n || u_chain.g_pe[pe].u_pe.solve_q
            || u_chain.g_pe[pe].u_pe.u_bwd.room_q >= QCNT_W'(B_DEPTH - pe - 1));
      end

      for (genvar stage = 1; stage <= 3; stage++) begin : g_issue
        logic side;

        assign side = u_chain.g_pe[pe].u_pe.issue_side_q[stage];

        always_ff @(posedge clk) begin
          a_inv_issue : assert (!rst_n || !u_chain.g_pe[pe].u_pe.issue_valid_q[stage]
              || (u_chain.g_pe[pe].u_pe.issue_len_q[stage]
              == ((side ^ pe_back) ? cfg.len_b : cfg.len_f) && (side ? cfg.active_b : cfg.active_f)
              && u_chain.g_pe[pe].u_pe.issue_dest_q[stage]
              == (side ? (cfg.final_b ? DEST_NONE : DEST_PREV) : cfg.dest_f)));
        end
      end
    end

    // ROWS, OWNERS AND RANKS
    always_comb begin
      used_count  = '0;
      ahead_count = '0;
      for (int row = 0; row < ROWS; row++) begin
        owners[row] = g_pe[0].pe_owners[row] + g_pe[1].pe_owners[row];
        rank[row] = g_pe[0].pe_rank[row] | g_pe[1].pe_rank[row];
        used_count = used_count + COUNT_W'(used[row]);
      end
      for (int row = 0; row < ROWS; row++) begin
        ahead_count = ahead_count + COUNT_W'(used[row] && rank[row] > rank[watch_tag_q]);
      end
    end

    always_ff @(posedge clk) begin
      a_inv_mode : assert (!rst_n || (n_q >= NCNT_W'(2) && n_q <= NCNT_W'(N_MAX)
          && (solve_q || !back_q)));
      a_inv_flight : assert (!rst_n || flight_q + COUNT_W'(take) == used_count);
      a_inv_watch : assert (!rst_n || !watching_q || (used[watch_tag_q]
          && u_chain.u_adm.bins_q[watch_tag_q] == watch_bin_q
          && u_chain.u_adm.rows_q[watch_tag_q].kind == watch_kind_q
          && ahead_q == ahead_count));
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      ib_sgr_kind_e kind;

      assign kind = u_chain.u_adm.rows_q[row].kind;

      always_ff @(posedge clk) begin
        a_inv_owner : assert (!rst_n || owners[row] == OWN_W'(used[row]));
        a_inv_kind : assert (!rst_n || !used[row] || (!solve_q && kind == KIND_TRAIN)
            || (back_q && kind == KIND_BACK)
            || (solve_q && !back_q && (kind == KIND_LOAD || kind == KIND_FORWARD)));
      end

    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    a_take_in_mode : assert (!rst_n || !(take && take_bin >= CBIN_W'(BINS)));
  end

  // The order and flight checks need far more effort from the solvers than
  // the retire gap, so each proof can leave them out.
  if (ORDER_CHECK) begin : g_order
    always_ff @(posedge clk) begin
      a_retire_in_flight : assert (!rst_n || !(retire && flight_q == '0));
      a_flight_rows : assert (!rst_n || flight_q <= COUNT_W'(ROWS));
      a_idle_empty : assert (!rst_n || idle == (flight_q == '0 && !take));
      a_retire_order : assert (!rst_n || !watch_retire || retire_bin == watch_bin_q);
      a_retire_kind : assert (!rst_n || !watch_retire || retire_row.kind == watch_kind_q);
      a_result_back : assert (!rst_n || !result_valid || back_q);
      a_no_stale_write : assert (!rst_n || flight_q != '0 || (d_wr_en == '0 && u_wr_en == '0));
      // the stored state is only read while the solver holds the array
      a_solve_no_store_write : assert (!rst_n || !solve_q || (d_wr_en == '0 && u_wr_en == '0));
    end
  end

  // A retire comes at least every RETIRE_GAP clocks while rows are in
  // flight. With in-order retire and at most ROWS rows in flight, every
  // admitted row retires within ROWS * RETIRE_GAP clocks, and a row taken
  // into an idle chain within RETIRE_GAP, so no chain deadlocks.
  if (BOUND_CHECK) begin : g_bound
    always_ff @(posedge clk) begin
      a_retire_gap : assert (!rst_n || gap_q < GAP_W'(RETIRE_GAP));
    end
  end

  always_ff @(posedge clk) begin
    c_back_retire :
    cover (rst_n && retire && retire_row.kind == KIND_BACK && n_q == NCNT_W'(N_MAX));
    c_back_result : cover (rst_n && result_valid && n_q == NCNT_W'(N_MAX));
    c_forward_retire : cover (rst_n && retire && retire_row.kind == KIND_FORWARD);
    c_load_retire : cover (rst_n && retire && retire_row.kind == KIND_LOAD);
    c_back_two_in_flight : cover (rst_n && back_q && flight_q == COUNT_W'(2));
  end

endmodule
