// Spectrum scan unit: results to binary32, bin sums and the scan's writer jobs.
module ib_scn
  import ib_pkg::*;
  import ib_sgr_pkg::*;
  import ib_axw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONTROL
    input  logic        ctrl_scn_start,
    input  ib_scn_cfg_t ctrl_scn_cfg,
    input  logic        ctrl_job_clear,
    input  logic        ctrl_dp_clear,
    output logic        scn_ctrl_busy,
    output logic        scn_ctrl_done,
    output logic        scn_ctrl_error,

    // SOLVER
    input  logic        slv_scn_valid,
    input  ib_scn_res_t slv_scn_res,
    output logic        scn_slv_credit,

    // WRITER JOB PORT
    output logic                         scn_dmp_req_valid,
    input  logic                         dmp_scn_req_ready,
    output ib_axw_job_t                  scn_dmp_req,
    output logic                         scn_dmp_data_valid,
    input  logic                         dmp_scn_data_ready,
    output logic        [AXI_DATA_W-1:0] scn_dmp_data,
    input  logic                         dmp_scn_done,
    input  logic                         dmp_scn_error
);

  localparam int unsigned WORDS = AXI_DATA_W / F32_W;  // binary32 words a beat
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned GROUP_BIN_W = $clog2(SCN_GROUP_BINS);
  localparam int unsigned SIDES = SCN_CREDITS / SCN_GROUP_BINS;  // directions held at once
  localparam int unsigned SLOT_AW = $clog2(SCN_CREDITS);
  localparam int unsigned BUF_ROWS = SCN_CREDITS / WORDS;
  localparam int unsigned BUF_AW = SLOT_AW - WORD_W;
  localparam int unsigned GROUP_W = (BIN_W > GROUP_BIN_W) ? BIN_W - GROUP_BIN_W : 1;
  localparam int unsigned RX_W = DIR_W + GROUP_BIN_W;  // results of one group
  localparam int unsigned CREDIT_W = $clog2(SCN_CREDITS + 1);
  localparam int unsigned BEXP_W = PFX_W + 2;
  localparam int unsigned FRAC_W = 23;
  localparam int unsigned R_FRAC_W = PF_M_W - 1;  // bits of r below its leading one
  localparam int unsigned F32_BIAS = 127;
  localparam int unsigned ADD_GAP = 3;  // adder issue to its result at the adder input
  localparam int unsigned GAP_W = $clog2(ADD_GAP);
  localparam logic [F32_W-1:0] F32_INF = 32'h7F80_0000;

  if (SIDES != 2 || SCN_CREDITS % WORDS != 0) begin : g_bad_credits
    $error("ib_scn holds exactly two directions of a group");
  end
  if (R_FRAC_W > FRAC_W) begin : g_wide_r
    $error("r is wider than the binary32 significand");
  end

  typedef enum logic [1:0] {
    JOB_WAIT,  // no job open: waiting for a group's first beat, or for the sums
    JOB_REQ,
    JOB_DATA,  // job taken: beats go out, then the writer's done
    JOB_IDLE
  } job_state_e;

  // Result fields kept by the unit. The top bit of r is always set.
  typedef struct packed {
    logic                    dir_odd;
    logic [GROUP_BIN_W-1:0]  group_bin;  // bin within the group
    logic                    zero;
    logic signed [EXP_W-1:0] exp;
    logic signed [PFX_W-1:0] r_exp;
    logic [R_FRAC_W-1:0]     r_frac;
  } result_t;

  function automatic logic [F32_W-1:0] to_binary32(
      input logic zero, input logic signed [EXP_W-1:0] exp, input logic signed [PFX_W-1:0] r_exp,
      input logic [R_FRAC_W-1:0] r_frac);
    logic signed [BEXP_W-1:0] biased;
    biased = BEXP_W'(r_exp) + BEXP_W'(exp) + BEXP_W'(F32_BIAS + R_FRAC_W);
    if (zero || biased >= BEXP_W'(255)) begin
      to_binary32 = F32_INF;
    end else if (biased <= BEXP_W'(0)) begin
      to_binary32 = '0;
    end else begin
      to_binary32 = {1'b0, biased[7:0], FRAC_W'(r_frac) << (FRAC_W - R_FRAC_W)};
    end
  endfunction

  // CONFIGURATION AND STATE
  logic clear;
  logic active_q;
  job_state_e job_q;
  logic [DIR_W-1:0] last_dir_q;
  logic sum_q;
  logic [GROUP_W-1:0] group_last_q;
  logic [AXW_LEN_W-1:0] job_beats_q;
  logic [JOB_AW-1:0] job_addr_q;
  logic job_fed_q;  // every beat of the job has been read
  logic fetch_last;
  logic out_last;
  logic done_q;
  logic error_q;
  logic finish;
  logic finish_error;

  assign clear = ctrl_job_clear || ctrl_dp_clear;

  // RECEIVE
  logic in_valid_q;
  result_t in_res_q;
  logic store;
  logic drop;
  logic rx_side;
  logic rx_flip_q;  // odd D: the side of a direction swaps from group to group
  logic [RX_W-1:0] rx_count_q;
  logic [SLOT_AW-1:0] store_slot;
  logic [F32_W-1:0] store_word;

  // BUFFER
  logic [SCN_CREDITS-1:0] full_q;
  logic [SCN_CREDITS-1:0] full_set;
  logic [SCN_CREDITS-1:0] full_clear;
  logic [WORDS-1:0][F32_W-1:0] lane_rd_data;
  logic buf_read;
  logic [BUF_AW-1:0] buf_rd_row;

  // CONSUME POINTER
  logic tx_side_q;
  logic [GROUP_BIN_W-1:0] tx_bin_q;
  logic [DIR_W-1:0] tx_dir_q;
  logic [GROUP_W-1:0] tx_group_q;
  logic tx_end_q;  // every result of the scan has been taken from the buffer
  logic [SLOT_AW-1:0] tx_slot;
  logic row_full;
  logic tx_step;
  logic tx_dir_last;
  logic tx_bin_last;

  // BEATS
  logic fetch;
  logic fetch_q;
  logic [AXI_DATA_W-1:0] beat_q;
  logic beat_valid_q;
  logic data_pop;

  // SUMS
  logic add_issue;
  logic add_chained;
  logic [GAP_W-1:0] add_gap_q;
  logic s0_valid_q;
  logic s0_chained_q;
  logic s0_zero_q;
  logic s0_last_q;
  logic [WORD_W-1:0] s0_lane_q;
  logic [DIR_W-1:0] s0_dir_q;
  logic [F32_W-1:0] add_a;
  logic [F32_W-1:0] add_b;
  logic add_valid;
  logic [F32_W-1:0] add_sum;
  logic [DIR_W:0] add_tag;
  logic add_busy;
  logic sum_write;
  logic sum_read;
  logic [DIR_W-1:0] sum_rd_addr;
  logic [F32_W-1:0] sum_rd_data;
  logic sums_ready;

  // READOUT
  logic [DIR_W-1:0] out_dir_q;
  logic out_read;
  logic out_read_q;
  logic out_keep_q;
  logic [WORD_W-1:0] out_word_q;
  logic out_beat_open;

  // CREDITS
  logic [CREDIT_W-1:0] pending_q;
  logic [CREDIT_W-1:0] pending_add;
  logic credit_q;

  // RECEIVE
  // Results are registered before the conversion, because the port budget
  // leaves no time for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= slv_scn_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (slv_scn_valid) begin
      in_res_q <= '{
          dir_odd: slv_scn_res.dir[0],
          group_bin: slv_scn_res.bin[GROUP_BIN_W-1:0],
          zero: slv_scn_res.zero,
          exp: slv_scn_res.exp,
          r_exp: slv_scn_res.r.exp,
          r_frac: slv_scn_res.r.man[R_FRAC_W-1:0]
      };
    end
  end

  assign store = in_valid_q && active_q && !clear;
  assign drop = in_valid_q && !store;
  assign rx_side = in_res_q.dir_odd ^ rx_flip_q;
  assign store_slot = {rx_side, in_res_q.group_bin};
  assign store_word = to_binary32(in_res_q.zero, in_res_q.exp, in_res_q.r_exp, in_res_q.r_frac);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_count_q <= '0;
      rx_flip_q  <= 1'b0;
    end else if (ctrl_scn_start) begin
      rx_count_q <= '0;
      rx_flip_q  <= 1'b0;
    end else if (store) begin
      if (rx_count_q == {last_dir_q, GROUP_BIN_W'(SCN_GROUP_BINS - 1)}) begin
        rx_count_q <= '0;
        rx_flip_q  <= rx_flip_q ^ !last_dir_q[0];
      end else begin
        rx_count_q <= rx_count_q + RX_W'(1);
      end
    end
  end

  // BUFFER
  // Word j of a beat sits in lane j, so a beat is one read of every lane. A
  // slot is free again once its word is read, because the read data stay in
  // the lane's output register.
  for (genvar lane = 0; lane < WORDS; lane++) begin : g_lane
    ib_ram_1r1w #(
        .DEPTH(BUF_ROWS),
        .WIDTH(F32_W)
    ) u_lane (
        .clk(clk),
        .wr_en(store && store_slot[WORD_W-1:0] == WORD_W'(lane)),
        .wr_addr(store_slot[SLOT_AW-1:WORD_W]),
        .wr_data(store_word),
        .rd_en(buf_read),
        .rd_addr(buf_rd_row),
        .rd_data(lane_rd_data[lane])
    );
  end

  assign tx_slot = {tx_side_q, tx_bin_q};
  assign buf_rd_row = tx_slot[SLOT_AW-1:WORD_W];
  assign row_full = &full_q[{buf_rd_row, WORD_W'(0)}+:WORDS];
  assign buf_read = fetch || add_issue;

  always_comb begin
    full_set   = '0;
    full_clear = '0;
    if (store) begin
      full_set[store_slot] = 1'b1;
    end
    if (fetch) begin
      full_clear[{buf_rd_row, WORD_W'(0)}+:WORDS] = '1;
    end
    if (add_issue) begin
      full_clear[tx_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= '0;
    end else if (clear || ctrl_scn_start || finish) begin
      full_q <= '0;
    end else begin
      full_q <= (full_q & ~full_clear) | full_set;
    end
  end

  // CONSUME POINTER
  // The side of a direction is its place in scan order modulo 2, so it flips
  // with every direction and, at odd D, from one group to the next.
  assign tx_step = fetch || add_issue;
  assign tx_dir_last = tx_dir_q == last_dir_q;
  assign tx_bin_last = sum_q ? tx_bin_q == '1 : tx_bin_q[GROUP_BIN_W-1:WORD_W] == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_side_q  <= 1'b0;
      tx_bin_q   <= '0;
      tx_dir_q   <= '0;
      tx_group_q <= '0;
      tx_end_q   <= 1'b0;
    end else if (ctrl_scn_start) begin
      tx_side_q  <= 1'b0;
      tx_bin_q   <= '0;
      tx_dir_q   <= '0;
      tx_group_q <= '0;
      tx_end_q   <= 1'b0;
    end else if (tx_step) begin
      tx_bin_q <= tx_bin_q + (sum_q ? GROUP_BIN_W'(1) : GROUP_BIN_W'(WORDS));
      if (tx_bin_last) begin
        tx_side_q <= !tx_side_q;
        tx_dir_q  <= tx_dir_last ? '0 : tx_dir_q + DIR_W'(1);
        if (tx_dir_last) begin
          tx_group_q <= tx_group_q + GROUP_W'(1);
          tx_end_q   <= tx_group_q == group_last_q;
        end
      end
    end
  end

  // BEATS
  // One output register paces the beats at one every two clocks, twice what
  // the solver can fill at one result a clock.
  assign data_pop = beat_valid_q && dmp_scn_data_ready;
  assign fetch = active_q && !sum_q && job_q == JOB_DATA && !job_fed_q && row_full &&
      !fetch_q && (!beat_valid_q || data_pop) && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q <= 1'b0;
      beat_valid_q <= 1'b0;
    end else if (clear || finish) begin
      fetch_q <= 1'b0;
      beat_valid_q <= 1'b0;
    end else begin
      fetch_q <= fetch;
      if (fetch_q || (out_read_q && out_word_q == WORD_W'(WORDS - 1))) begin
        beat_valid_q <= 1'b1;
      end else if (data_pop) begin
        beat_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_q) begin
      beat_q <= lane_rd_data;
    end else if (out_read_q) begin
      beat_q[out_word_q*F32_W+:F32_W] <= out_keep_q ? sum_rd_data : '0;
    end
  end

  assign scn_dmp_data_valid = beat_valid_q;
  assign scn_dmp_data = beat_q;

  // SUMS
  // Each direction's bins are added in increasing k. Only the first bin of a
  // direction in a group after the first starts from the stored sum. At D = 1
  // the stored sum is still in the adder, so the chain simply goes on.
  assign add_chained = !(tx_bin_q == '0 && (tx_group_q == '0 || last_dir_q != '0));
  assign add_issue = active_q && sum_q && !tx_end_q && full_q[tx_slot] &&
      (!add_chained || add_gap_q == '0) && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_gap_q  <= '0;
      s0_valid_q <= 1'b0;
    end else if (clear || ctrl_scn_start) begin
      add_gap_q  <= '0;
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= add_issue;
      if (add_issue) begin
        add_gap_q <= GAP_W'(ADD_GAP - 1);
      end else if (add_gap_q != '0) begin
        add_gap_q <= add_gap_q - GAP_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (add_issue) begin
      s0_chained_q <= add_chained;
      s0_zero_q <= tx_group_q == '0;
      s0_last_q <= tx_bin_q == '1;
      s0_lane_q <= tx_bin_q[WORD_W-1:0];
      s0_dir_q <= tx_dir_q;
    end
  end

  // adder operands
  assign add_a = s0_chained_q ? add_sum : (s0_zero_q ? '0 : sum_rd_data);
  assign add_b = lane_rd_data[s0_lane_q];

  ib_scn_add #(
      .TAG_W(DIR_W + 1)
  ) u_add (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(s0_valid_q),
      .in_a(add_a),
      .in_b(add_b),
      .in_tag({s0_last_q, s0_dir_q}),
      .out_valid(add_valid),
      .out_sum(add_sum),
      .out_tag(add_tag),
      .busy(add_busy)
  );

  assign sum_write = add_valid && add_tag[DIR_W];
  assign sum_read = (add_issue && !add_chained) || out_read;
  assign sum_rd_addr = out_read ? out_dir_q : tx_dir_q;
  assign sums_ready = tx_end_q && !s0_valid_q && !add_busy;

  ib_ram_1r1w #(
      .DEPTH(SCAN_DIRS),
      .WIDTH(F32_W)
  ) u_sums (
      .clk(clk),
      .wr_en(sum_write),
      .wr_addr(add_tag[DIR_W-1:0]),
      .wr_data(add_sum),
      .rd_en(sum_read),
      .rd_addr(sum_rd_addr),
      .rd_data(sum_rd_data)
  );

  // READOUT
  // The sums go out four to a beat, one read a clock. A beat is begun only
  // when the output register is free by the time its first word arrives.
  assign out_beat_open = out_dir_q[WORD_W-1:0] != '0;
  assign out_read = active_q && sum_q && job_q == JOB_DATA && !job_fed_q && !clear &&
      (out_beat_open || data_pop ||
       (!beat_valid_q && !(out_read_q && out_word_q == WORD_W'(WORDS - 1))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_dir_q  <= '0;
      out_read_q <= 1'b0;
    end else if (clear || ctrl_scn_start) begin
      out_dir_q  <= '0;
      out_read_q <= 1'b0;
    end else begin
      out_read_q <= out_read;
      if (out_read) begin
        out_dir_q <= out_dir_q + DIR_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_read) begin
      out_word_q <= out_dir_q[WORD_W-1:0];
      out_keep_q <= out_dir_q <= last_dir_q;
    end
  end

  // JOBS
  // A group's job is opened once its first beat is complete, and the sums'
  // job once the last addition is stored, so the writer is not held while
  // the solver loads.
  assign fetch_last = fetch && tx_bin_last && tx_dir_last;
  assign out_last = out_read && out_dir_q == {last_dir_q[DIR_W-1:WORD_W], WORD_W'(WORDS - 1)};
  assign finish = job_q == JOB_DATA && dmp_scn_done &&
      (dmp_scn_error || sum_q || tx_end_q) && !clear;
  assign finish_error = dmp_scn_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      job_q <= JOB_IDLE;
      job_fed_q <= 1'b0;
      done_q <= 1'b0;
      error_q <= 1'b0;
    end else if (clear) begin
      active_q <= 1'b0;
      job_q <= JOB_IDLE;
      job_fed_q <= 1'b0;
      done_q <= 1'b0;
      error_q <= 1'b0;
    end else begin
      done_q  <= finish;
      error_q <= finish && finish_error;
      if (ctrl_scn_start) begin
        active_q <= 1'b1;
        job_q <= JOB_WAIT;
      end else if (finish) begin
        active_q <= 1'b0;
        job_q <= JOB_IDLE;
      end else begin
        unique case (job_q)
          JOB_WAIT: begin
            if (sum_q ? sums_ready : !tx_end_q && row_full) begin
              job_q <= JOB_REQ;
            end
          end
          JOB_REQ: begin
            if (dmp_scn_req_ready) begin
              job_q <= JOB_DATA;
              job_fed_q <= 1'b0;
            end
          end
          JOB_DATA: begin
            if (dmp_scn_done) begin
              job_q <= JOB_WAIT;
            end else if (fetch_last || out_last) begin
              job_fed_q <= 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_dir_q <= '0;
      sum_q <= 1'b0;
      group_last_q <= '0;
      job_addr_q <= '0;
      job_beats_q <= '0;
    end else if (ctrl_scn_start) begin
      last_dir_q <= ctrl_scn_cfg.last_dir;
      sum_q <= ctrl_scn_cfg.sum_bins;
      group_last_q <= GROUP_W'((1 << (ctrl_scn_cfg.k_log2 - KLOG_W'(GROUP_BIN_W))) - 1);
      job_addr_q <= ctrl_scn_cfg.base;
      if (ctrl_scn_cfg.sum_bins) begin
        job_beats_q <= AXW_LEN_W'(ctrl_scn_cfg.last_dir >> WORD_W) + AXW_LEN_W'(1);
      end else begin
        job_beats_q <= (AXW_LEN_W'(ctrl_scn_cfg.last_dir) + AXW_LEN_W'(1)) << WORD_W;
      end
    end else if (job_q == JOB_DATA && dmp_scn_done) begin
      job_addr_q <= job_addr_q + JOB_AW'(job_beats_q);
    end
  end

  assign scn_dmp_req_valid = job_q == JOB_REQ;
  assign scn_dmp_req.addr  = job_addr_q;
  assign scn_dmp_req.beats = job_beats_q;

  // CREDITS
  // A credit goes back for every result freed and for every result dropped
  // while idle. Busy stays high until the last one is out, so no credit of a
  // scan reaches the solver after the next start.
  always_comb begin
    pending_add = '0;
    if (fetch) begin
      pending_add = CREDIT_W'(WORDS);
    end else if (add_issue) begin
      pending_add = CREDIT_W'(1);
    end else if (drop) begin
      pending_add = CREDIT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      credit_q  <= 1'b0;
    end else begin
      pending_q <= pending_q + pending_add - CREDIT_W'(pending_q != '0);
      credit_q  <= pending_q != '0;
    end
  end

  assign scn_slv_credit = credit_q;
  assign scn_ctrl_busy  = active_q || in_valid_q || pending_q != '0 || credit_q;
  assign scn_ctrl_done  = done_q;
  assign scn_ctrl_error = error_q;

endmodule
