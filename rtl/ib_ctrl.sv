// Control block: registers, mode changes, weight commits, jobs, table port and soft reset.
module ib_ctrl
  import ib_pkg::*;
#(
    parameter int unsigned CNT_W = 32
) (
    input logic clk,
    input logic rst_n,

    // APB4 SLAVE
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    // Byte lanes are picked by pstrb alone and protection attributes mean
    // nothing to this slave, so paddr[1:0] and pprot are not read.
    input  logic [15:0] apb_paddr,
    input  logic [ 2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    // MODE AND DATAPATH CONTROL
    output ib_mode_t [1:0] ctrl_mode,
    output logic           ctrl_dp_hold,
    output logic           ctrl_dp_clear,

    // INGRESS
    output logic ctrl_ing_mode_req,
    output logic ctrl_ing_commit_req,
    input  logic ing_ctrl_mode_ack,
    input  logic ing_ctrl_commit_ack,
    input  logic ing_ctrl_gen,
    input  logic ing_ctrl_locked,
    input  logic ing_ctrl_sync_err,
    input  logic ing_ctrl_frame,

    // TABLE PORT
    output ib_tbl_req_t ctrl_tbl_req,
    input  ib_tbl_rsp_t afb_ctrl_tbl_rsp,
    input  ib_tbl_rsp_t sfb_ctrl_tbl_rsp,
    input  ib_tbl_rsp_t cal_ctrl_tbl_rsp,
    input  ib_tbl_rsp_t wst_ctrl_tbl_rsp,
    input  ib_tbl_rsp_t tst_ctrl_tbl_rsp,
    input  ib_tbl_rsp_t stg_ctrl_tbl_rsp,

    // WEIGHT STORE
    output logic                    ctrl_wst_prepare,
    output logic                    ctrl_wst_commit,
    output logic     [BEAM_MAX-1:0] ctrl_wst_commit_mask,
    output ib_mode_t                ctrl_wst_layout,
    output logic     [BEAM_MAX-1:0] ctrl_wst_freeze,
    output logic     [BEAM_MAX-1:0] ctrl_wst_override,
    input  logic     [BEAM_MAX-1:0] wst_ctrl_ready,
    input  logic     [BEAM_MAX-1:0] wst_ctrl_valid,
    input  logic     [BEAM_MAX-1:0] wst_ctrl_gen,
    input  logic                    wst_ctrl_layout_ready,
    input  logic                    wst_ctrl_commit_seen,
    output logic                    ctrl_wst_abort,
    output logic                    ctrl_wst_first_new,
    input  logic     [BEAM_MAX-1:0] wst_ctrl_locked,
    input  logic                    wst_ctrl_slv_busy,

    // EGRESS
    input logic             egr_ctrl_quiet,
    input logic             egr_ctrl_sof,
    input logic             egr_ctrl_gen,
    input logic [LANES-1:0] egr_ctrl_drop,

    // TRAINING
    output logic                ctrl_trn_enable,
    output logic [LAMBDA_W-1:0] ctrl_sgr_lambda,
    input  logic                trn_ctrl_skip,
    input  logic                trn_ctrl_busy,
    input  logic                sgr_tst_idle,
    input  logic [  CHAINS-1:0] sgr_ctrl_row,

    // REFRESH JOBS
    output logic [   UPD_W-1:0] ctrl_trn_period,
    input  logic                trn_ctrl_boundary,
    output logic                ctrl_trn_take,
    output logic                ctrl_slv_start,
    output logic [BEAM_MAX-1:0] ctrl_slv_beams,
    output logic                ctrl_slv_abort,
    output logic [   EPS_W-1:0] ctrl_slv_eps,
    output logic [ FLOOR_W-1:0] ctrl_slv_floor,
    input  logic                slv_ctrl_busy,
    input  logic                slv_ctrl_done,
    output logic [  FCFS_W-1:0] ctrl_stg_fc_fs,
    output logic                ctrl_stg_take,

    // SCAN JOBS
    output logic                    ctrl_slv_scan_start,
    output logic        [DIR_W-1:0] ctrl_slv_scan_last_dir,
    output logic                    ctrl_slv_scan_stop,
    output logic                    ctrl_slv_hold,
    output logic                    ctrl_slv_gen,
    input  logic                    slv_ctrl_scan_busy,
    // The scan ends at the scan unit's done, so the solver's own done is
    // not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                    slv_ctrl_scan_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    slv_ctrl_held,
    output logic                    ctrl_scn_start,
    output ib_scn_cfg_t             ctrl_scn_cfg,
    input  logic                    scn_ctrl_busy,
    input  logic                    scn_ctrl_done,
    input  logic                    scn_ctrl_error,

    // DUMPS
    output logic                  ctrl_dmp_wdump_start,
    output logic     [JOB_AW-1:0] ctrl_dmp_wdump_base,
    output logic                  ctrl_dmp_sdump_start,
    output logic     [JOB_AW-1:0] ctrl_dmp_sdump_base,
    output ib_mode_t              ctrl_dmp_mode,
    input  logic                  dmp_ctrl_wdump_busy,
    input  logic                  dmp_ctrl_wdump_done,
    input  logic                  dmp_ctrl_sdump_busy,
    input  logic                  dmp_ctrl_sdump_done,
    input  logic                  dmp_ctrl_dump_error,

    // AXI4 WRITER
    output logic ctrl_job_clear,
    output logic ctrl_axw_error_clear,
    input  logic axw_ctrl_idle,
    input  logic axw_ctrl_error,
    input  logic axw_ctrl_error_irq,

    output logic irq
);

  localparam int unsigned STAMP_W = 8;  // stamped commits not yet seen by the weight store
  localparam int unsigned TBL_WAIT_W = 3;  // request clocks before the time-out
  localparam logic [3:0] REASON_BUSY = 4'd11;

  localparam ib_mode_t RESET_MODE = '{
      train_en: 1'b0,
      r_decim: PERIOD_W'(1),
      p_period: PERIOD_W'(1),
      m_beams: MCNT_W'(1),
      k_log2: KLOG_W'(KLOG_MIN),
      n_elem: NCNT_W'(4),
      tbl_sel: 1'b0
  };

  typedef enum logic [1:0] {
    MODE_IDLE,
    MODE_PREPARED,
    MODE_REQUEST,  // waiting for the ingress to take the new mode
    MODE_DRAIN     // waiting for the egress to show the new generation
  } mode_state_e;

  // REGISTER FILE
  ib_mode_t regs_shadow_mode;
  logic [MODE_N_FIELD_W-1:0] regs_shadow_n_field;
  logic [MODE_M_FIELD_W-1:0] regs_shadow_m_field;
  logic [BEAM_MAX-1:0] regs_freeze;
  logic [BEAM_MAX-1:0] regs_override;
  logic regs_enable;
  logic regs_srst_start;
  logic regs_train_enable;
  logic [LAMBDA_W-1:0] regs_lambda;
  logic regs_cmd_start;
  logic [2:0] regs_cmd;
  logic regs_wcommit;
  logic [BEAM_MAX-1:0] regs_wcommit_mask;
  logic regs_tbl_start;
  logic regs_tbl_wr;
  logic [2:0] regs_tbl_id;
  logic [TBL_AW-1:0] regs_tbl_addr;
  logic [TBL_DW-1:0] regs_tbl_wdata;
  logic [UPD_W-1:0] regs_update_period;
  logic [EPS_W-1:0] regs_eps;
  logic [FLOOR_W-1:0] regs_floor;
  logic [FCFS_W-1:0] regs_fc_fs;
  logic regs_scan_start;
  logic regs_scan_sum;
  logic [DIR_W-1:0] regs_scan_last_dir;
  logic [SCN_PERIOD_W-1:0] regs_scan_period;
  logic regs_scan_period_change;
  logic [JOB_AW-1:0] regs_scan_base;
  logic regs_wdump_enable;
  logic regs_sdump_request;
  logic [JOB_AW-1:0] regs_wdump_base;
  logic [JOB_AW-1:0] regs_sdump_base;
  logic regs_reject;
  logic [3:0] regs_reject_code;

  logic core_cmd_done;
  logic core_tbl_refuse;
  logic core_tbl_done;
  logic core_tbl_err;
  logic [TBL_DW-1:0] core_tbl_rdata;
  logic [8:0] core_status;
  logic [3:0] core_reason;
  ib_mode_t core_active_mode;
  logic core_cfg_reject;
  logic core_mode_done;
  logic core_srst_done;

  logic job_commit_req;
  logic job_mask_hold;
  logic job_refresh_busy;
  logic job_skip;
  logic job_done;
  logic [CNT_W-1:0] job_refresh_cycles;
  logic job_boundary;
  logic job_take;
  logic job_commit_effect;
  logic job_commit_wait;

  logic scan_param_hold;
  logic scan_busy;
  logic scan_table_busy;
  logic scan_refuse;
  logic sdump_busy;
  logic sdump_refuse;
  logic wdump_busy;
  logic scan_done;
  logic scan_error;
  logic dump_done;
  logic [CNT_W-1:0] scan_cycles;

  logic [3:0] check_reason_s2;

  ib_ctrl_regs #(
      .CNT_W(CNT_W)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr[15:2]),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .regs_shadow_mode(regs_shadow_mode),
      .regs_shadow_n_field(regs_shadow_n_field),
      .regs_shadow_m_field(regs_shadow_m_field),
      .regs_freeze(regs_freeze),
      .regs_override(regs_override),
      .regs_enable(regs_enable),
      .regs_srst_start(regs_srst_start),
      .regs_train_enable(regs_train_enable),
      .regs_lambda(regs_lambda),
      .regs_update_period(regs_update_period),
      .regs_eps(regs_eps),
      .regs_floor(regs_floor),
      .regs_fc_fs(regs_fc_fs),
      .regs_scan_start(regs_scan_start),
      .regs_scan_sum(regs_scan_sum),
      .regs_scan_last_dir(regs_scan_last_dir),
      .regs_scan_period(regs_scan_period),
      .regs_scan_period_change(regs_scan_period_change),
      .regs_scan_base(regs_scan_base),
      .regs_wdump_enable(regs_wdump_enable),
      .regs_sdump_request(regs_sdump_request),
      .regs_wdump_base(regs_wdump_base),
      .regs_sdump_base(regs_sdump_base),
      .regs_axw_error_clear(ctrl_axw_error_clear),
      .core_scan_refuse(scan_refuse),
      .core_sdump_refuse(sdump_refuse),
      .core_scan_cycles(scan_cycles),
      .regs_reject(regs_reject),
      .regs_reject_code(regs_reject_code),
      .regs_cmd_start(regs_cmd_start),
      .regs_cmd(regs_cmd),
      .core_cmd_done(core_cmd_done),
      .regs_wcommit(regs_wcommit),
      .regs_wcommit_mask(regs_wcommit_mask),
      .regs_tbl_start(regs_tbl_start),
      .regs_tbl_wr(regs_tbl_wr),
      .regs_tbl_id(regs_tbl_id),
      .regs_tbl_addr(regs_tbl_addr),
      .regs_tbl_wdata(regs_tbl_wdata),
      .core_tbl_refuse(core_tbl_refuse),
      .core_tbl_done(core_tbl_done),
      .core_tbl_err(core_tbl_err),
      .core_tbl_rdata(core_tbl_rdata),
      .core_status(core_status),
      .core_reason(core_reason),
      .core_active_mode(core_active_mode),
      .core_job_status({sdump_busy, wdump_busy, axw_ctrl_error, scan_busy, job_refresh_busy}),
      .core_refresh_cycles(job_refresh_cycles),
      .core_eff_freeze(ctrl_wst_freeze),
      .core_eff_override(ctrl_wst_override),
      .wst_ctrl_ready(wst_ctrl_ready),
      .wst_ctrl_valid(wst_ctrl_valid),
      .wst_ctrl_gen(wst_ctrl_gen),
      .core_cfg_reject(core_cfg_reject),
      .core_mode_done(core_mode_done),
      .core_srst_done(core_srst_done),
      .wst_ctrl_commit_seen(wst_ctrl_commit_seen),
      .ing_ctrl_sync_err(ing_ctrl_sync_err),
      .ing_ctrl_frame(ing_ctrl_frame),
      .egr_ctrl_sof(egr_ctrl_sof),
      .egr_ctrl_drop(egr_ctrl_drop),
      .trn_ctrl_skip(trn_ctrl_skip),
      .sgr_ctrl_row(sgr_ctrl_row),
      .job_skip(job_skip),
      .job_done(job_done),
      .core_scan_done(scan_done),
      .core_scan_error(scan_error),
      .core_dump_done(dump_done),
      .axw_ctrl_error_irq(axw_ctrl_error_irq),
      .irq(irq)
  );

  // LEGALITY CHECKER
  ib_ctrl_check u_check (
      .clk(clk),
      .rst_n(rst_n),
      .regs_check_n_elem(regs_shadow_n_field),
      .regs_check_k_log2(regs_shadow_mode.k_log2),
      .regs_check_m_beams(regs_shadow_m_field),
      .regs_check_p_period(regs_shadow_mode.p_period),
      .regs_check_r_decim(regs_shadow_mode.r_decim),
      .regs_check_train_en(regs_shadow_mode.train_en),
      .check_reason_s2(check_reason_s2)
  );

  // STATE
  mode_state_e mode_state_q;
  logic active_gen_q;
  ib_mode_t [1:0] mode_q;
  ib_mode_t layout_q;
  logic [3:0] reason_q;
  logic mode_req_q;
  logic commit_pend_q;
  logic commit_req_q;
  logic [1:0] commit_late_q;  // clocks in which ingress can still ack a withdrawn request
  logic [STAMP_W-1:0] stamp_cnt_q;
  logic wst_prepare_q;
  logic prepare_wait_q;  // store prepare held for stamped frames
  logic wst_commit_q;
  logic [BEAM_MAX-1:0] wst_commit_mask_q;
  logic layout_wait_q;
  logic [1:0] layout_blank_q;
  logic [BEAM_MAX-1:0] eff_freeze_q;
  logic [BEAM_MAX-1:0] eff_override_q;
  logic srst_busy_q;
  logic srst_armed_q;
  logic dp_clear_q;
  logic cmd_s1_q;
  logic cmd_s2_q;
  logic [2:0] cmd_bits_s1_q;
  logic [2:0] cmd_bits_s2_q;

  // NEWEST GENERATION
  logic newest_gen;
  ib_mode_t newest_mode;

  assign newest_gen  = (mode_state_q == MODE_REQUEST) ? !active_gen_q : active_gen_q;
  assign newest_mode = mode_q[newest_gen];

  // COMMAND PIPELINE
  // The shadow is stable from the clock before the command decode. The
  // checker result for it is therefore ready two clocks after the decode.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_s1_q <= 1'b0;
      cmd_s2_q <= 1'b0;
      cmd_bits_s1_q <= '0;
      cmd_bits_s2_q <= '0;
    end else begin
      cmd_s1_q <= regs_cmd_start;
      cmd_s2_q <= cmd_s1_q;
      if (regs_cmd_start) begin
        cmd_bits_s1_q <= regs_cmd;
      end
      if (cmd_s1_q) begin
        cmd_bits_s2_q <= cmd_bits_s1_q;
      end
    end
  end

  assign core_cmd_done = cmd_s2_q;

  // An empty mask commits nothing and raises no request. A commit written as
  // the previous one is taken raises the request one clock after the ack,
  // because the ingress only takes a new request after seeing it low.
  logic wcommit;

  assign wcommit = regs_wcommit && (regs_wcommit_mask != '0);

  // MODE CHANGE
  logic cmd_prepare;
  logic cmd_commit;
  logic cmd_busy;
  logic [3:0] cmd_code;
  logic cmd_accept;
  logic mode_ack;
  logic drain_done;
  logic commit_ack;  // every commit ack, counted
  logic commit_taken;  // ack of the request control still raises

  mode_state_e mode_state_d;
  logic active_gen_d;
  ib_mode_t [1:0] mode_d;
  ib_mode_t mode_entry;
  logic [3:0] reason_d;
  logic mode_req_d;
  logic commit_pend_d;
  logic [1:0] commit_late_d;
  logic [STAMP_W-1:0] stamp_cnt_d;
  logic wst_prepare_d;
  logic prepare_take;  // accepted command that prepares
  logic prepare_wait_d;
  logic layout_wait_d;
  logic wst_layout_ok;
  logic layout_ready;

  always_comb begin
    cmd_commit = cmd_s2_q && cmd_bits_s2_q[1];
    cmd_prepare = cmd_s2_q && cmd_bits_s2_q[0] && !cmd_bits_s2_q[1];
    cmd_busy = srst_busy_q || (mode_state_q == MODE_REQUEST) || (mode_state_q == MODE_DRAIN) ||
        (cmd_prepare && (mode_state_q == MODE_PREPARED));
    cmd_code = (check_reason_s2 != '0) ? check_reason_s2 : (cmd_busy ? REASON_BUSY : '0);
    cmd_accept = (cmd_prepare || cmd_commit) && (cmd_code == '0);
    core_cfg_reject = (cmd_prepare || cmd_commit) && (cmd_code != '0);

    mode_ack = mode_req_q && ing_ctrl_mode_ack;
    drain_done = (mode_state_q == MODE_DRAIN) && egr_ctrl_sof && (egr_ctrl_gen == active_gen_q);
    commit_ack = ing_ctrl_commit_ack;
    commit_taken = commit_req_q && ing_ctrl_commit_ack;
    core_mode_done = mode_ack;

    mode_entry = regs_shadow_mode;
    mode_entry.tbl_sel = mode_q[active_gen_q].tbl_sel ^ (cmd_commit && cmd_bits_s2_q[2]);

    mode_state_d = mode_state_q;
    active_gen_d = active_gen_q;
    mode_d = mode_q;
    reason_d = reason_q;
    mode_req_d = mode_req_q;
    commit_pend_d = commit_pend_q;
    wst_prepare_d = 1'b0;
    prepare_take = 1'b0;
    prepare_wait_d = prepare_wait_q;
    layout_wait_d = layout_wait_q;

    // Commands
    if (cmd_prepare || cmd_commit) begin
      reason_d = cmd_code;
    end
    if (regs_reject) begin
      reason_d = regs_reject_code;
    end
    if (cmd_accept) begin
      mode_d[!active_gen_q] = mode_entry;
      // A COMMIT written with PREPARE prepares afresh, as after no PREPARE.
      if ((mode_state_q == MODE_IDLE) || cmd_bits_s2_q[0]) begin
        prepare_take = 1'b1;
        prepare_wait_d = 1'b1;
        commit_pend_d = 1'b0;
        layout_wait_d = 1'b1;
      end
      if (cmd_commit) begin
        mode_state_d = MODE_REQUEST;
        mode_req_d   = 1'b1;
      end else begin
        mode_state_d = MODE_PREPARED;
      end
    end

    // Handshakes
    if (mode_ack) begin
      mode_req_d   = 1'b0;
      mode_state_d = MODE_DRAIN;
      active_gen_d = !active_gen_q;
    end
    if (drain_done) begin
      mode_state_d = MODE_IDLE;
    end
    if (commit_taken) begin
      commit_pend_d = 1'b0;
    end

    // Layout
    // The weight store may take up to two clocks to drop layout ready after a
    // prepare, and the flag is ignored for those clocks. The wait also ends
    // when the new mode reaches the egress, because the weight store then
    // follows that mode and stops reporting layout ready.
    if ((layout_wait_q && (layout_blank_q == '0) && wst_layout_ok) || drain_done) begin
      layout_wait_d = 1'b0;
    end

    // Soft reset drops every pending request
    if (dp_clear_q) begin
      mode_state_d = MODE_IDLE;
      mode_req_d = 1'b0;
      commit_pend_d = 1'b0;
      layout_wait_d = 1'b0;
      prepare_wait_d = 1'b0;
    end

    // A refresh commit raised in the clock of an abort goes with the aborted
    // refresh. Taking it would undo the clear of pending commits above.
    if (wcommit || (job_commit_req && !prepare_take && !regs_srst_start)) begin
      commit_pend_d = 1'b1;
    end

    stamp_cnt_d = stamp_cnt_q + STAMP_W'(commit_ack) - STAMP_W'(wst_ctrl_commit_seen);
    if (dp_clear_q) begin
      stamp_cnt_d = '0;
    end

    // Late acks
    // Ingress sees the request two flops late, so it can take a withdrawn
    // request in a frame released up to two clocks after the last high clock
    // and ack it one clock later. A clear empties those flops.
    if (dp_clear_q || commit_ack) begin
      commit_late_d = '0;
    end else if (commit_req_q) begin
      commit_late_d = 2'd3;
    end else if (commit_late_q != '0) begin
      commit_late_d = commit_late_q - 2'd1;
    end else begin
      commit_late_d = '0;
    end

    // Store prepare
    // A frame that already carries a commit flips its beams when it reaches
    // the store, so the store drops ready flags only after the last of them,
    // and only once no withdrawn request can still be stamped on a frame.
    if (prepare_wait_d && (stamp_cnt_d == '0) && (commit_late_d == '0)) begin
      wst_prepare_d  = 1'b1;
      prepare_wait_d = 1'b0;
    end
  end

  assign wst_layout_ok = wst_ctrl_layout_ready && (stamp_cnt_q == '0) && !prepare_wait_q;
  assign layout_ready  = !layout_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_state_q <= MODE_IDLE;
      active_gen_q <= 1'b0;
      mode_q <= {RESET_MODE, RESET_MODE};
      layout_q <= RESET_MODE;
      reason_q <= '0;
      mode_req_q <= 1'b0;
      commit_pend_q <= 1'b0;
      commit_req_q <= 1'b0;
      commit_late_q <= '0;
      stamp_cnt_q <= '0;
      wst_prepare_q <= 1'b0;
      prepare_wait_q <= 1'b0;
      layout_wait_q <= 1'b0;
      layout_blank_q <= '0;
    end else begin
      mode_state_q <= mode_state_d;
      active_gen_q <= active_gen_d;
      mode_q <= mode_d;
      layout_q <= mode_d[((mode_state_d == MODE_PREPARED) ||
                          (mode_state_d == MODE_REQUEST)) ? !active_gen_d : active_gen_d];
      reason_q <= reason_d;
      mode_req_q <= mode_req_d;
      commit_pend_q <= commit_pend_d;
      commit_req_q <= commit_pend_d && !commit_taken && (mode_state_d != MODE_PREPARED)
          && !prepare_wait_d;
      commit_late_q <= commit_late_d;
      stamp_cnt_q <= stamp_cnt_d;
      wst_prepare_q <= wst_prepare_d;
      prepare_wait_q <= prepare_wait_d;
      layout_wait_q <= layout_wait_d;
      layout_blank_q <= {layout_blank_q[0], wst_prepare_d};
    end
  end

  // ENGINE FIRST FRAME
  // Until the engine has started a frame the store cannot tell its first
  // frame's generation. That frame is the new mode's first only if ingress
  // released no frame since rst_n or the last clear before taking the change.
  logic released_q;  // a frame entered since rst_n or the last clear
  logic old_ahead_q;  // an older frame is ahead of the change's first frame

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q  <= 1'b0;
      old_ahead_q <= 1'b0;
    end else begin
      if (dp_clear_q) begin
        released_q <= 1'b0;
      end else if (ing_ctrl_frame) begin
        released_q <= 1'b1;
      end
      if (mode_ack) begin
        old_ahead_q <= released_q;
      end
    end
  end

  // WEIGHT COMMIT PULSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wst_commit_q <= 1'b0;
      wst_commit_mask_q <= '0;
    end else begin
      wst_commit_q <= wcommit;
      if (wcommit) begin
        wst_commit_mask_q <= regs_wcommit_mask;
      end
    end
  end

  // EFFECTIVE MASKS
  // A frozen ready beam never flips and does not hold the masks. Otherwise
  // its freeze could never be lifted.
  logic mask_hold;

  assign mask_hold = (|(wst_ctrl_ready & ~eff_freeze_q)) || (stamp_cnt_q != '0) || commit_pend_q ||
      job_mask_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eff_freeze_q   <= '0;
      eff_override_q <= '1;
    end else if (!mask_hold) begin
      eff_freeze_q   <= regs_freeze;
      eff_override_q <= regs_override;
    end
  end

  // REFRESH JOBS
  // Every accepted mode command that prepares, and every soft reset, aborts
  // the refresh, the scan and the dumps whatever their state.
  logic abort;
  logic abort_q;
  logic mode_idle;
  logic delay_busy;
  logic [MCNT_W-1:0] active_m_beams;

  assign abort = prepare_take || regs_srst_start;
  assign mode_idle = (mode_state_q == MODE_IDLE) && !srst_busy_q;
  assign active_m_beams = mode_q[active_gen_q].m_beams;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort;
    end
  end

  ib_ctrl_job #(
      .STAMP_W(STAMP_W),
      .CNT_W  (CNT_W)
  ) u_job (
      .clk(clk),
      .rst_n(rst_n),
      .regs_eps(regs_eps),
      .regs_floor(regs_floor),
      .regs_fc_fs(regs_fc_fs),
      .core_eff_freeze(eff_freeze_q),
      .core_eff_override(eff_override_q),
      .core_m_beams(active_m_beams),
      .core_mode_idle(mode_idle),
      .core_abort(abort),
      .core_delay_busy(delay_busy),
      .core_scan_hold(scan_param_hold),
      .core_wdump_busy(wdump_busy),
      .core_commit_ack(commit_ack),
      .core_stamp_cnt(stamp_cnt_q),
      .wst_ctrl_commit_seen(wst_ctrl_commit_seen),
      .wst_ctrl_locked(wst_ctrl_locked),
      .wst_ctrl_slv_busy(wst_ctrl_slv_busy),
      .trn_ctrl_boundary(trn_ctrl_boundary),
      .ctrl_slv_start(ctrl_slv_start),
      .ctrl_slv_beams(ctrl_slv_beams),
      .ctrl_slv_eps(ctrl_slv_eps),
      .ctrl_slv_floor(ctrl_slv_floor),
      .ctrl_stg_fc_fs(ctrl_stg_fc_fs),
      .slv_ctrl_busy(slv_ctrl_busy),
      .slv_ctrl_done(slv_ctrl_done),
      .job_commit_req(job_commit_req),
      .job_mask_hold(job_mask_hold),
      .job_refresh_busy(job_refresh_busy),
      .job_skip(job_skip),
      .job_done(job_done),
      .job_refresh_cycles(job_refresh_cycles),
      .job_boundary(job_boundary),
      .job_take(job_take),
      .job_commit_effect(job_commit_effect),
      .job_commit_wait(job_commit_wait)
  );

  // SCANS AND DUMPS
  ib_mode_t active_mode;

  assign active_mode = mode_q[active_gen_q];

  ib_ctrl_scan #(
      .CNT_W(CNT_W)
  ) u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .regs_scan_start(regs_scan_start),
      .regs_scan_sum(regs_scan_sum),
      .regs_scan_last_dir(regs_scan_last_dir),
      .regs_scan_period(regs_scan_period),
      .regs_scan_period_change(regs_scan_period_change),
      .regs_scan_base(regs_scan_base),
      .regs_wdump_enable(regs_wdump_enable),
      .regs_wdump_base(regs_wdump_base),
      .regs_sdump_request(regs_sdump_request),
      .regs_sdump_base(regs_sdump_base),
      .core_k_log2(active_mode.k_log2),
      .core_train_en(active_mode.train_en),
      .core_mode_idle(mode_idle),
      .core_abort(abort),
      .core_srst_start(regs_srst_start),
      .core_delay_busy(delay_busy),
      .job_boundary(job_boundary),
      .job_commit_effect(job_commit_effect),
      .job_commit_wait(job_commit_wait),
      .ctrl_slv_scan_start(ctrl_slv_scan_start),
      .ctrl_slv_scan_last_dir(ctrl_slv_scan_last_dir),
      .ctrl_slv_scan_stop(ctrl_slv_scan_stop),
      .ctrl_slv_hold(ctrl_slv_hold),
      .slv_ctrl_scan_busy(slv_ctrl_scan_busy),
      .slv_ctrl_held(slv_ctrl_held),
      .ctrl_scn_start(ctrl_scn_start),
      .ctrl_scn_cfg(ctrl_scn_cfg),
      .scn_ctrl_busy(scn_ctrl_busy),
      .scn_ctrl_done(scn_ctrl_done),
      .scn_ctrl_error(scn_ctrl_error),
      .ctrl_dmp_wdump_start(ctrl_dmp_wdump_start),
      .ctrl_dmp_wdump_base(ctrl_dmp_wdump_base),
      .ctrl_dmp_sdump_start(ctrl_dmp_sdump_start),
      .ctrl_dmp_sdump_base(ctrl_dmp_sdump_base),
      .dmp_ctrl_wdump_busy(dmp_ctrl_wdump_busy),
      .dmp_ctrl_wdump_done(dmp_ctrl_wdump_done),
      .dmp_ctrl_sdump_busy(dmp_ctrl_sdump_busy),
      .dmp_ctrl_sdump_done(dmp_ctrl_sdump_done),
      .dmp_ctrl_dump_error(dmp_ctrl_dump_error),
      .scan_param_hold(scan_param_hold),
      .scan_busy(scan_busy),
      .scan_table_busy(scan_table_busy),
      .scan_refuse(scan_refuse),
      .sdump_busy(sdump_busy),
      .sdump_refuse(sdump_refuse),
      .wdump_busy(wdump_busy),
      .scan_done(scan_done),
      .scan_error(scan_error),
      .dump_done(dump_done),
      .scan_cycles(scan_cycles)
  );

  // TABLE PORT
  ib_tbl_req_t tbl_req_q;
  logic tbl_busy_q;
  logic [TBL_WAIT_W-1:0] tbl_wait_q;
  ib_tbl_rsp_t tbl_rsp;
  logic tbl_timeout;
  logic change_in_flight;

  assign change_in_flight = (mode_state_q == MODE_REQUEST) || (mode_state_q == MODE_DRAIN);

  // Beam-set rows of the delay table go to a shadow and are never refused.
  logic delay_beam_row;

  assign delay_beam_row = regs_tbl_addr[ELEM_W+:DROW_W] < DROW_W'(BEAM_MAX);

  // The state store answers every state table access itself, an error
  // included, so control forwards them all unless a state dump owns the port.
  // A weight read is never refused, because the store answers it with 0.
  always_comb begin
    unique case (regs_tbl_id)
      3'(TBL_AFB_PROTO), 3'(TBL_SFB_PROTO), 3'(TBL_CAL): core_tbl_refuse = change_in_flight;
      3'(TBL_WEIGHT): core_tbl_refuse = layout_wait_q && regs_tbl_wr;
      3'(TBL_DELAY): core_tbl_refuse = (job_refresh_busy || scan_table_busy) && !delay_beam_row;
      3'(TBL_STATE): core_tbl_refuse = sdump_busy;
      default: core_tbl_refuse = 1'b1;
    endcase
  end

  always_comb begin
    unique case (tbl_req_q.id)
      TBL_AFB_PROTO: tbl_rsp = afb_ctrl_tbl_rsp;
      TBL_SFB_PROTO: tbl_rsp = sfb_ctrl_tbl_rsp;
      TBL_CAL: tbl_rsp = cal_ctrl_tbl_rsp;
      TBL_WEIGHT: tbl_rsp = wst_ctrl_tbl_rsp;
      TBL_DELAY: tbl_rsp = stg_ctrl_tbl_rsp;
      TBL_STATE: tbl_rsp = tst_ctrl_tbl_rsp;
      default: tbl_rsp = '0;
    endcase
  end

  assign tbl_timeout = tbl_wait_q == '1;
  assign delay_busy = tbl_busy_q && (tbl_req_q.id == TBL_DELAY);
  assign core_tbl_done = tbl_busy_q && (tbl_rsp.ack || tbl_timeout);
  assign core_tbl_err = !tbl_rsp.ack || tbl_rsp.err;
  assign core_tbl_rdata = tbl_rsp.data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_req_q  <= '0;
      tbl_busy_q <= 1'b0;
      tbl_wait_q <= '0;
    end else if (regs_tbl_start) begin
      tbl_req_q.wr <= regs_tbl_wr;
      tbl_req_q.rd <= !regs_tbl_wr;
      tbl_req_q.id <= ib_tbl_id_e'(regs_tbl_id);
      tbl_req_q.bank <= !newest_mode.tbl_sel;
      tbl_req_q.addr <= regs_tbl_addr;
      tbl_req_q.data <= regs_tbl_wr ? regs_tbl_wdata : '0;
      tbl_busy_q <= 1'b1;
      tbl_wait_q <= '0;
    end else if (core_tbl_done) begin
      tbl_req_q.wr <= 1'b0;
      tbl_req_q.rd <= 1'b0;
      tbl_busy_q   <= 1'b0;
    end else if (tbl_busy_q) begin
      tbl_wait_q <= tbl_wait_q + TBL_WAIT_W'(1);
    end
  end

  // SOFT RESET
  // Quiet is sampled from the second clock of hold on. A quiet flag computed
  // before the egress saw hold must not end the drain. The writer is cleared
  // from the first clock, and the datapath clear also waits for it to finish
  // every burst it has offered.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srst_busy_q  <= 1'b0;
      srst_armed_q <= 1'b0;
      dp_clear_q   <= 1'b0;
    end else if (regs_srst_start) begin
      srst_busy_q  <= 1'b1;
      srst_armed_q <= 1'b0;
      dp_clear_q   <= 1'b0;
    end else if (dp_clear_q) begin
      srst_busy_q  <= 1'b0;
      srst_armed_q <= 1'b0;
      dp_clear_q   <= 1'b0;
    end else begin
      srst_armed_q <= srst_busy_q;
      dp_clear_q   <= srst_busy_q && srst_armed_q && egr_ctrl_quiet && axw_ctrl_idle;
    end
  end

  assign core_srst_done = dp_clear_q && !regs_srst_start;

  // BLOCK-WIDE DRIVERS
  // The mode, the datapath hold and clear and the job clear leave from flops
  // of their own with no gate behind them. The hold and the job clear are
  // loaded from the next state of ENABLE, the drain and the abort, and the
  // mode and the clear copies from the next state of the flops they copy,
  // so each changes at the same edge as the terms it stands for.
  // These flops hold the inverse of their nets. The only library flop with an
  // asynchronous reset has an inverted output of single drive, so each net
  // leaves straight from that output rather than through an inverter.
  logic srst_busy_next;
  logic dp_hold_n_q;
  logic job_clear_n_q;
  ib_mode_t [1:0] mode_port_n_q;
  logic dp_clear_port_n_q;

  assign srst_busy_next = regs_srst_start || (srst_busy_q && !dp_clear_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_hold_n_q       <= 1'b0;
      job_clear_n_q     <= 1'b1;
      mode_port_n_q     <= ~{RESET_MODE, RESET_MODE};
      dp_clear_port_n_q <= 1'b1;
    end else begin
      dp_hold_n_q       <= regs_enable && !srst_busy_next;
      job_clear_n_q     <= !abort && !srst_busy_next;
      mode_port_n_q     <= ~mode_d;
      dp_clear_port_n_q <= regs_srst_start || dp_clear_q || !srst_busy_q || !srst_armed_q
          || !egr_ctrl_quiet || !axw_ctrl_idle;
    end
  end

  // TAKE TO THE DECIMATOR
  // The take is registered, so the decimator sees it in the clock after the
  // boundary pulse and marks its buffers then.
  logic trn_take_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trn_take_q <= 1'b0;
    end else begin
      trn_take_q <= job_take;
    end
  end

  // STATUS
  always_comb begin
    core_status = '0;
    core_status[0] = change_in_flight;
    core_status[1] = (mode_state_q == MODE_PREPARED) || (mode_state_q == MODE_REQUEST);
    core_status[2] = srst_busy_q;
    core_status[3] = ing_ctrl_locked;
    core_status[4] = layout_ready;
    core_status[5] = trn_ctrl_busy || !sgr_tst_idle;
    core_status[8] = ing_ctrl_gen;
  end

  assign core_reason = reason_q;
  assign core_active_mode = newest_mode;

  // OUTPUTS
  assign ctrl_mode = ~mode_port_n_q;
  assign ctrl_dp_hold = !dp_hold_n_q;
  assign ctrl_dp_clear = !dp_clear_port_n_q;
  assign ctrl_ing_mode_req = mode_req_q;
  assign ctrl_ing_commit_req = commit_req_q;
  assign ctrl_tbl_req = tbl_req_q;
  assign ctrl_wst_prepare = wst_prepare_q;
  assign ctrl_wst_commit = wst_commit_q;
  assign ctrl_wst_commit_mask = wst_commit_mask_q;
  assign ctrl_wst_layout = layout_q;
  assign ctrl_wst_freeze = eff_freeze_q;
  assign ctrl_wst_override = eff_override_q;
  assign ctrl_trn_enable = regs_train_enable;
  assign ctrl_sgr_lambda = regs_lambda;
  assign ctrl_trn_period = regs_update_period;
  assign ctrl_slv_abort = abort_q;
  assign ctrl_wst_abort = abort_q;
  assign ctrl_wst_first_new = (mode_state_q == MODE_DRAIN) && !old_ahead_q;
  assign ctrl_stg_take = ctrl_slv_start;
  assign ctrl_job_clear = !job_clear_n_q;
  assign ctrl_dmp_mode = active_mode;
  assign ctrl_slv_gen = active_gen_q;
  assign ctrl_trn_take = trn_take_q;

endmodule
