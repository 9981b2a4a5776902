// Registered values that an equivalent mutant of the second campaign narrows.
module ib_mutant_seq_fv
  import ib_pkg::*;
  import ib_bwe_pkg::*;
(
    input logic clk,

    // MODE ENTRY (M111)
    input logic [NCNT_W-1:0] free_n_elem,
    input logic [KLOG_W-1:0] free_k_log2,
    input logic [MCNT_W-1:0] free_m_beams,

    // SOFT RESET SEQUENCE (M130)
    input logic free_srst_start,
    input logic free_quiet,
    input logic free_idle,

    // COMMIT REQUEST SYNCHRONIZER (M171)
    input logic free_clear,
    input logic free_commit_req,
    input logic free_frame_start,
    input logic free_release,

    // SCAN JOB STATE (M187)
    input logic free_scan_start,
    input logic free_finish,
    input logic free_go,
    input logic free_req_ready,
    input logic free_done,
    input logic free_fed_last,

    // FLUSH ADDRESS (M197)
    input logic free_arm,
    input logic [3:0] free_arm_total,
    input logic free_skid_room,
    input logic [PAIR_W-1:0] free_last_addr,

    // OUTPUT QUEUE GENERATION (M198)
    input logic free_stage_valid,
    input logic free_out_en,
    input logic free_stage_gen,
    input logic free_out_ready,

    // TRAINING FRAME PHASE (M281)
    input logic free_in_frame,
    input logic free_frame_gen,
    input logic [PERIOD_W-1:0] free_r_decim,
    input logic free_train,
    input logic [UPD_W-1:0] free_period,

    // WEIGHT TABLE PORT (M301)
    input logic free_tbl_req,

    // ROW READ COUNT (M209)
    input logic free_take,
    input logic [NCNT_W-1:0] free_row_n
);

  // STEPS
  // Every check below waits for the pipeline to fill from this initial value.
  // verilator lint_off PROCASSINIT
  logic [1:0] age_q = '0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk) begin
    if (age_q != 2'd3) age_q <= age_q + 2'd1;
  end

  // MODE ENTRY
  // The mode field holds 2 to 16 elements and 1 to 8 beams.
  logic [NCNT_W-1:0] n_elem;
  logic [MCNT_W-1:0] m_beams;
  ib_bwe_geom_t geom;
  ib_bwe_slots_t first;

  always_comb begin
    n_elem = free_n_elem;
    if (free_n_elem < NCNT_W'(2)) n_elem = NCNT_W'(2);
    if (free_n_elem > NCNT_W'(ELEM_MAX)) n_elem = NCNT_W'(ELEM_MAX);
    m_beams = free_m_beams;
    if (free_m_beams < MCNT_W'(1)) m_beams = MCNT_W'(1);
    if (free_m_beams > MCNT_W'(BEAM_MAX)) m_beams = MCNT_W'(BEAM_MAX);
  end

  ib_bwe_mode u_mode (
      .clk(clk),
      .n_elem(n_elem),
      .k_log2(free_k_log2),
      .m_beams(m_beams),
      .geom(geom),
      .first(first)
  );

  // The carry step (32 div MN + 1) N never exceeds 48, so the field's top bit
  // is always clear and a field one bit narrower holds the same value.
  always_comb begin
    if (age_q >= 2'd2) begin
      a_m111_step_s1 : assert (geom.step_s1[PTR_W-1] == 1'b0);
    end
  end

  // SOFT RESET SEQUENCE
  // Both copies of the ib_ctrl sequence start from reset and see the same
  // inputs. The mutant resets the armed flag high.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT
  logic rst_n;
  logic busy_gold_q;
  logic armed_gold_q;
  logic clear_gold_q;
  logic busy_mutant_q;
  logic armed_mutant_q;
  logic clear_mutant_q;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_gold_q  <= 1'b0;
      armed_gold_q <= 1'b0;
      clear_gold_q <= 1'b0;
    end else if (free_srst_start) begin
      busy_gold_q  <= 1'b1;
      armed_gold_q <= 1'b0;
      clear_gold_q <= 1'b0;
    end else if (clear_gold_q) begin
      busy_gold_q  <= 1'b0;
      armed_gold_q <= 1'b0;
      clear_gold_q <= 1'b0;
    end else begin
      armed_gold_q <= busy_gold_q;
      clear_gold_q <= busy_gold_q && armed_gold_q && free_quiet && free_idle;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_mutant_q  <= 1'b0;
      armed_mutant_q <= 1'b1;
      clear_mutant_q <= 1'b0;
    end else if (free_srst_start) begin
      busy_mutant_q  <= 1'b1;
      armed_mutant_q <= 1'b0;
      clear_mutant_q <= 1'b0;
    end else if (clear_mutant_q) begin
      busy_mutant_q  <= 1'b0;
      armed_mutant_q <= 1'b0;
      clear_mutant_q <= 1'b0;
    end else begin
      armed_mutant_q <= busy_mutant_q;
      clear_mutant_q <= busy_mutant_q && armed_mutant_q && free_quiet && free_idle;
    end
  end

  // The armed flag is read only together with busy, which resets low, and
  // it matches from the first clock after reset.
  always_comb begin
    if (!start_q) begin
      a_m130_busy : assert (busy_gold_q == busy_mutant_q);
      a_m130_clear : assert (clear_gold_q == clear_mutant_q);
    end
    if (age_q >= 2'd2) begin
      a_m130_armed : assert (armed_gold_q == armed_mutant_q);
    end
  end

  // COMMIT REQUEST SYNCHRONIZER
  // The ib_ingress commit flops in both forms. The mutant sets the second
  // stage on a datapath clear, while the arm flag clears with it.
  logic req_gold_q1;
  logic req_gold_q2;
  logic commit_armed_gold_q;
  logic req_mutant_q1;
  logic req_mutant_q2;
  logic commit_armed_mutant_q;
  logic take_gold;
  logic take_mutant;
  logic [1:0] since_clear_q;

  assign take_gold   = free_frame_start && req_gold_q2 && commit_armed_gold_q;
  assign take_mutant = free_frame_start && req_mutant_q2 && commit_armed_mutant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_gold_q1 <= 1'b0;
      req_gold_q2 <= 1'b0;
      commit_armed_gold_q <= 1'b0;
    end else if (free_clear) begin
      req_gold_q1 <= 1'b0;
      req_gold_q2 <= 1'b0;
      commit_armed_gold_q <= 1'b0;
    end else begin
      req_gold_q1 <= free_commit_req;
      req_gold_q2 <= req_gold_q1;
      if (free_release && take_gold) begin
        commit_armed_gold_q <= 1'b0;
      end else if (!req_gold_q2) begin
        commit_armed_gold_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_mutant_q1 <= 1'b0;
      req_mutant_q2 <= 1'b0;
      commit_armed_mutant_q <= 1'b0;
    end else if (free_clear) begin
      req_mutant_q1 <= 1'b0;
      req_mutant_q2 <= 1'b1;
      commit_armed_mutant_q <= 1'b0;
    end else begin
      req_mutant_q1 <= free_commit_req;
      req_mutant_q2 <= req_mutant_q1;
      if (free_release && take_mutant) begin
        commit_armed_mutant_q <= 1'b0;
      end else if (!req_mutant_q2) begin
        commit_armed_mutant_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_clear_q <= 2'd2;
    end else if (free_clear) begin
      since_clear_q <= 2'd0;
    end else if (since_clear_q != 2'd2) begin
      since_clear_q <= since_clear_q + 2'd1;
    end
  end

  // The two forms differ for two clocks after a clear, in which neither can
  // take a commit, and agree from then on.
  always_comb begin
    a_m171_take : assert (take_gold == take_mutant);
    a_m171_first : assert (req_gold_q1 == req_mutant_q1);
    if (since_clear_q == 2'd0) begin
      a_m171_cleared :
      assert (!req_gold_q2 && req_mutant_q2 && !commit_armed_gold_q && !commit_armed_mutant_q);
    end
    if (since_clear_q == 2'd1) begin
      a_m171_after : assert (!req_gold_q2 && !req_mutant_q2 && !commit_armed_mutant_q);
    end
    if (since_clear_q == 2'd2) begin
      a_m171_same :
      assert (req_gold_q2 == req_mutant_q2 && commit_armed_gold_q == commit_armed_mutant_q);
    end
  end

  // SCAN JOB STATE
  // The ib_scn job sequence with its branch conditions left free. The mutant
  // sets the fed flag on a clear. It is read only in the data state, which is
  // entered from the request state, and that entry clears it.
  typedef enum logic [1:0] {
    JOB_WAIT,
    JOB_REQ,
    JOB_DATA,
    JOB_IDLE
  } job_e;

  job_e job_q;
  logic fed_gold_q;
  logic fed_mutant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= JOB_IDLE;
      fed_gold_q <= 1'b0;
      fed_mutant_q <= 1'b0;
    end else if (free_clear) begin
      job_q <= JOB_IDLE;
      fed_gold_q <= 1'b0;
      fed_mutant_q <= 1'b1;
    end else if (free_scan_start) begin
      job_q <= JOB_WAIT;
    end else if (free_finish) begin
      job_q <= JOB_IDLE;
    end else begin
      unique case (job_q)
        JOB_WAIT: begin
          if (free_go) job_q <= JOB_REQ;
        end
        JOB_REQ: begin
          if (free_req_ready) begin
            job_q <= JOB_DATA;
            fed_gold_q <= 1'b0;
            fed_mutant_q <= 1'b0;
          end
        end
        JOB_DATA: begin
          if (free_done) begin
            job_q <= JOB_WAIT;
          end else if (free_fed_last) begin
            fed_gold_q   <= 1'b1;
            fed_mutant_q <= 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    if (job_q == JOB_DATA) begin
      a_m187_fed : assert (fed_gold_q == fed_mutant_q);
    end
  end

  // FLUSH ADDRESS
  // The ib_sfb flush counters in both forms. The address is read only while
  // a flush reads, which needs samples left, and only an arm that also
  // zeroes the address sets them.
  logic [3:0] flush_left_q;
  logic [PAIR_W-1:0] flush_addr_gold_q;
  logic [PAIR_W-1:0] flush_addr_mutant_q;
  logic flush_rd;

  assign flush_rd = flush_left_q != '0 && free_skid_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_left_q <= '0;
      flush_addr_gold_q <= '0;
      flush_addr_mutant_q <= '0;
    end else if (free_clear) begin
      flush_left_q <= '0;
      flush_addr_gold_q <= '0;
      flush_addr_mutant_q <= '1;
    end else if (free_arm) begin
      flush_left_q <= free_arm_total;
      flush_addr_gold_q <= '0;
      flush_addr_mutant_q <= '0;
    end else if (flush_rd) begin
      flush_left_q <= flush_left_q - 4'd1;
      flush_addr_gold_q <= (flush_addr_gold_q == free_last_addr) ? '0 : flush_addr_gold_q + PAIR_W'(1);
      flush_addr_mutant_q <= (flush_addr_mutant_q == free_last_addr) ? '0 :
          flush_addr_mutant_q + PAIR_W'(1);
    end
  end

  always_comb begin
    if (flush_left_q != '0) begin
      a_m197_addr : assert (flush_addr_gold_q == flush_addr_mutant_q);
    end
  end

  // OUTPUT QUEUE GENERATION
  // The ib_sfb head generation in both forms beside a small output queue.
  // The generation is read only when a sample leaves the queue, a clear
  // empties the queue, and every sample enters with a write of the
  // generation.
  logic outq_push;
  logic outq_valid;
  logic outq_data;
  logic [3:0] outq_count;
  logic queue_gen_gold_q;
  logic queue_gen_mutant_q;
  logic pushed_q;  // a sample entered since the last clear

  assign outq_push = free_stage_valid && free_out_en;

  ib_sfb_outq #(
      .WIDTH(1),
      .DEPTH(4)
  ) u_outq (
      .clk(clk),
      .rst_n(rst_n),
      .clear(free_clear),
      .in_valid(outq_push),
      .in_data(1'b0),
      .out_valid(outq_valid),
      .out_ready(free_out_ready),
      .out_data(outq_data),
      .count(outq_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_gen_gold_q <= 1'b0;
      queue_gen_mutant_q <= 1'b0;
      pushed_q <= 1'b0;
    end else if (free_clear) begin
      queue_gen_gold_q <= 1'b0;
      queue_gen_mutant_q <= 1'b1;
      pushed_q <= 1'b0;
    end else begin
      if (free_stage_valid) begin
        queue_gen_gold_q   <= free_stage_gen;
        queue_gen_mutant_q <= free_stage_gen;
      end
      if (outq_push) pushed_q <= 1'b1;
    end
  end

  always_comb begin
    if (!pushed_q) begin
      a_m198_empty : assert (outq_count == '0 && !outq_valid);
    end
    if (pushed_q) begin
      a_m198_same : assert (queue_gen_gold_q == queue_gen_mutant_q);
    end
  end

  // TRAINING FRAME PHASE
  // The ib_trn phase and period counters in both forms. The mutant resets
  // the started flag high. Both counters reset to zero and move only on a
  // frame, so the first frame sees zero either way.
  logic started_gold_q;
  logic started_mutant_q;
  logic frame_gen_gold_q;
  logic frame_gen_mutant_q;
  logic [PERIOD_W-1:0] phase_gold_q;
  logic [PERIOD_W-1:0] phase_mutant_q;
  logic [UPD_W-1:0] since_gold_q;
  logic [UPD_W-1:0] since_mutant_q;
  logic new_gold;
  logic new_mutant;
  logic [PERIOD_W-1:0] in_phase_gold;
  logic [PERIOD_W-1:0] in_phase_mutant;
  logic [UPD_W-1:0] in_since_gold;
  logic [UPD_W-1:0] in_since_mutant;
  logic boundary_gold;
  logic boundary_mutant;

  assign new_gold = !started_gold_q || free_frame_gen != frame_gen_gold_q;
  assign new_mutant = !started_mutant_q || free_frame_gen != frame_gen_mutant_q;
  assign in_phase_gold = new_gold ? '0 : phase_gold_q;
  assign in_phase_mutant = new_mutant ? '0 : phase_mutant_q;
  assign in_since_gold = new_gold ? '0 : since_gold_q;
  assign in_since_mutant = new_mutant ? '0 : since_mutant_q;
  assign boundary_gold = free_train && free_period != '0 && in_since_gold >= free_period;
  assign boundary_mutant = free_train && free_period != '0 && in_since_mutant >= free_period;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_gold_q <= 1'b0;
      started_mutant_q <= 1'b1;
      frame_gen_gold_q <= 1'b0;
      frame_gen_mutant_q <= 1'b0;
      phase_gold_q <= '0;
      phase_mutant_q <= '0;
      since_gold_q <= '0;
      since_mutant_q <= '0;
    end else if (free_clear) begin
      started_gold_q <= 1'b0;
      started_mutant_q <= 1'b0;
      frame_gen_gold_q <= 1'b0;
      frame_gen_mutant_q <= 1'b0;
      phase_gold_q <= '0;
      phase_mutant_q <= '0;
      since_gold_q <= '0;
      since_mutant_q <= '0;
    end else if (free_in_frame) begin
      started_gold_q <= 1'b1;
      started_mutant_q <= 1'b1;
      frame_gen_gold_q <= free_frame_gen;
      frame_gen_mutant_q <= free_frame_gen;
      phase_gold_q <= (in_phase_gold + PERIOD_W'(1) == free_r_decim) ? '0 :
          in_phase_gold + PERIOD_W'(1);
      phase_mutant_q <= (in_phase_mutant + PERIOD_W'(1) == free_r_decim) ? '0 :
          in_phase_mutant + PERIOD_W'(1);
      if (boundary_gold || !free_train) begin
        since_gold_q <= UPD_W'(1);
      end else if (in_since_gold != '1) begin
        since_gold_q <= in_since_gold + UPD_W'(1);
      end
      if (boundary_mutant || !free_train) begin
        since_mutant_q <= UPD_W'(1);
      end else if (in_since_mutant != '1) begin
        since_mutant_q <= in_since_mutant + UPD_W'(1);
      end
    end
  end

  always_comb begin
    a_m281_phase : assert (in_phase_gold == in_phase_mutant);
    a_m281_since : assert (in_since_gold == in_since_mutant);
    if (!started_gold_q) begin
      a_m281_idle :
      assert (phase_gold_q == '0 && phase_mutant_q == '0 && since_gold_q == '0 &&
                            since_mutant_q == '0 && !frame_gen_mutant_q);
    end else begin
      a_m281_same :
      assert (started_mutant_q && frame_gen_gold_q == frame_gen_mutant_q &&
                            phase_gold_q == phase_mutant_q && since_gold_q == since_mutant_q);
    end
  end

  // WEIGHT TABLE PORT
  // The ib_wst port flops in both forms. The mutant resets the busy flag
  // high. The request comes from a register of ib_ctrl that resets low, so
  // the port sees no request in the first clock and the flag clears at the
  // first edge.
  logic tbl_hit;
  logic tbl_busy_gold_q;
  logic tbl_busy_mutant_q;
  logic [3:1] tbl_gold_q;
  logic [3:1] tbl_mutant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_hit <= 1'b0;
    end else begin
      tbl_hit <= free_tbl_req;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_busy_gold_q <= 1'b0;
      tbl_busy_mutant_q <= 1'b1;
      tbl_gold_q <= '0;
      tbl_mutant_q <= '0;
    end else if (free_clear) begin
      tbl_busy_gold_q <= 1'b0;
      tbl_busy_mutant_q <= 1'b0;
      tbl_gold_q <= '0;
      tbl_mutant_q <= '0;
    end else begin
      if (tbl_hit && !tbl_busy_gold_q) begin
        tbl_busy_gold_q <= 1'b1;
      end else if (tbl_busy_gold_q && !tbl_hit && tbl_gold_q == '0) begin
        tbl_busy_gold_q <= 1'b0;
      end
      if (tbl_hit && !tbl_busy_mutant_q) begin
        tbl_busy_mutant_q <= 1'b1;
      end else if (tbl_busy_mutant_q && !tbl_hit && tbl_mutant_q == '0) begin
        tbl_busy_mutant_q <= 1'b0;
      end
      tbl_gold_q   <= {tbl_gold_q[2:1], tbl_hit && !tbl_busy_gold_q};
      tbl_mutant_q <= {tbl_mutant_q[2:1], tbl_hit && !tbl_busy_mutant_q};
    end
  end

  always_comb begin
    a_m301_stages : assert (tbl_gold_q == tbl_mutant_q);
    if (age_q >= 2'd2) begin
      a_m301_busy : assert (tbl_busy_gold_q == tbl_busy_mutant_q);
    end else begin
      a_m301_first : assert (!tbl_hit);
    end
  end

  // ROW READ COUNT
  // The ib_sgr_adm row read flops in both forms. The mutant sets the count
  // on a clear, but the read enable clears with it and only a take raises it
  // again, and a take reloads the count.
  logic rd_en_gold_q;
  logic rd_en_mutant_q;
  logic [NCNT_W-1:0] rd_left_gold_q;
  logic [NCNT_W-1:0] rd_left_mutant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_gold_q   <= 1'b0;
      rd_left_gold_q <= '0;
    end else if (free_clear) begin
      rd_en_gold_q   <= 1'b0;
      rd_left_gold_q <= '0;
    end else if (free_take) begin
      rd_en_gold_q   <= 1'b1;
      rd_left_gold_q <= free_row_n - NCNT_W'(1);
    end else if (rd_left_gold_q != '0) begin
      rd_left_gold_q <= rd_left_gold_q - NCNT_W'(1);
    end else begin
      rd_en_gold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_mutant_q   <= 1'b0;
      rd_left_mutant_q <= '0;
    end else if (free_clear) begin
      rd_en_mutant_q   <= 1'b0;
      rd_left_mutant_q <= '1;
    end else if (free_take) begin
      rd_en_mutant_q   <= 1'b1;
      rd_left_mutant_q <= free_row_n - NCNT_W'(1);
    end else if (rd_left_mutant_q != '0) begin
      rd_left_mutant_q <= rd_left_mutant_q - NCNT_W'(1);
    end else begin
      rd_en_mutant_q <= 1'b0;
    end
  end

  always_comb begin
    a_m209_enable : assert (rd_en_gold_q == rd_en_mutant_q);
    if (rd_en_gold_q) begin
      a_m209_left : assert (rd_left_gold_q == rd_left_mutant_q);
    end
  end

endmodule
