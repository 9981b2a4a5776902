// Handshake and invariant checks for ib_ctrl.
module ib_ctrl_chk
  import ib_pkg::*;
#(
    parameter int unsigned ARM_MAX = 10  // clocks a taken refresh waits for a delay table access
) (

    input logic clk,
    input logic rst_n,

    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pready,
    input logic apb_pslverr,

    input ib_mode_t [1:0] ctrl_mode,
    input ib_mode_t       regs_shadow_mode,
    input logic           ctrl_dp_hold,
    input logic           ctrl_dp_clear,
    input logic           ctrl_ing_mode_req,
    input logic           ctrl_ing_commit_req,
    input logic           ing_ctrl_mode_ack,
    input logic           ing_ctrl_commit_ack,
    input logic           ing_ctrl_gen,

    input ib_tbl_req_t ctrl_tbl_req,
    input logic        core_tbl_done,

    input logic                ctrl_wst_prepare,
    input logic                ctrl_wst_commit,
    input logic [BEAM_MAX-1:0] ctrl_wst_freeze,
    input logic [BEAM_MAX-1:0] ctrl_wst_override,
    input logic                wst_ctrl_commit_seen,
    input logic                mask_hold,

    input logic egr_ctrl_quiet,

    input logic [1:0] core_mode_status,  // prepared, change in flight
    input logic       active_gen_q,
    input logic [7:0] stamp_cnt_q,
    input logic       prepare_wait_q,
    input logic       regs_enable,
    input logic       srst_busy_q,

    input logic                trn_ctrl_boundary,
    input logic                job_take,
    input logic                ctrl_trn_take,
    input logic                ctrl_slv_start,
    input logic                ctrl_stg_take,
    input logic [BEAM_MAX-1:0] ctrl_slv_beams,
    input logic                ctrl_slv_abort,
    input logic [   EPS_W-1:0] ctrl_slv_eps,
    input logic [ FLOOR_W-1:0] ctrl_slv_floor,
    input logic [  FCFS_W-1:0] ctrl_stg_fc_fs,
    input logic                slv_ctrl_busy,
    input logic                slv_ctrl_done,
    input logic                scan_table_busy,
    input logic                job_running,
    input logic                job_refresh_busy,
    input logic                job_skip,
    input logic                job_done,

    input logic        ctrl_slv_scan_start,
    input logic        ctrl_slv_scan_stop,
    input logic        ctrl_slv_hold,
    input logic        slv_ctrl_scan_busy,
    input logic        slv_ctrl_held,
    input logic        ctrl_scn_start,
    input ib_scn_cfg_t ctrl_scn_cfg,
    input logic        scn_ctrl_busy,
    input logic        scn_ctrl_done,
    input logic        scn_ctrl_error,
    input logic        scan_param_hold,

    input logic [SCN_PERIOD_W-1:0] regs_scan_period,
    input logic                    regs_scan_period_change,
    input logic                    regs_srst_start,
    input logic [SCN_PERIOD_W-1:0] period_cnt_q,
    input logic                    job_boundary,

    input logic ctrl_dmp_wdump_start,
    input logic ctrl_dmp_sdump_start,
    input logic sdump_busy,
    input logic ctrl_job_clear,
    input logic axw_ctrl_idle,
    input logic [2:0] job_state
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic tbl_active;
  logic tbl_shadow;
  logic in_flight;
  logic prepared;
  logic prepared_only;
  logic [3:0] tbl_run_q;

  assign tbl_active = ctrl_tbl_req.wr || ctrl_tbl_req.rd;
  assign tbl_shadow = (ctrl_tbl_req.id == TBL_AFB_PROTO) || (ctrl_tbl_req.id == TBL_SFB_PROTO) ||
      (ctrl_tbl_req.id == TBL_CAL);
  assign in_flight = core_mode_status[0];
  assign prepared = core_mode_status[1];
  assign prepared_only = prepared && !in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_run_q <= '0;
    end else begin
      tbl_run_q <= tbl_active ? tbl_run_q + 4'd1 : '0;
    end
  end

  // APB
  a_ready_pulse :
  assert property (apb_pready |=> !apb_pready);
  a_err_with_ready :
  assert property (apb_pslverr |-> apb_pready);
  a_ready_in_access :
  assert property (apb_pready |-> apb_psel && apb_penable);

  // TABLE PORT
  a_tbl_one_kind :
  assert property (!(ctrl_tbl_req.wr && ctrl_tbl_req.rd));
  a_tbl_id_built :
  assert property (tbl_active |-> (ctrl_tbl_req.id <= TBL_DELAY) || (ctrl_tbl_req.id == TBL_STATE));
  a_tbl_stable :
  assert property (tbl_active && !core_tbl_done |=> $stable(ctrl_tbl_req));
  a_tbl_drop :
  assert property (core_tbl_done |=> !tbl_active);
  a_tbl_bound :
  assert property (tbl_run_q <= 4'd8);
  a_tbl_shadow_safe :
  assert property (tbl_active && tbl_shadow |-> !in_flight);

  // MODE HANDSHAKE
  a_mode_ack_req :
  assert property (ing_ctrl_mode_ack |-> ctrl_ing_mode_req);
  a_mode_req_held :
  assert property (ctrl_ing_mode_req && !ing_ctrl_mode_ack && !ctrl_dp_clear |=> ctrl_ing_mode_req);
  a_mode_req_drop :
  assert property (ctrl_ing_mode_req && ing_ctrl_mode_ack |=> !ctrl_ing_mode_req);
  a_gen_follows :
  assert property (!ctrl_ing_mode_req && !$past(
      ing_ctrl_mode_ack
  ) |-> active_gen_q == ing_ctrl_gen);
  for (genvar gen = 0; gen < 2; gen++) begin : g_entry
    a_entry_in_use :
    assert property (!$stable(
        ctrl_mode[gen]
    ) |-> $past(
        !in_flight
    ) && ($past(
        active_gen_q
    ) != gen));
  end

  a_shadow_held :
  assert property (prepared |=> $stable(regs_shadow_mode));

  // WEIGHT COMMIT HANDSHAKE
  // Ingress sees the request two flops late, so an ack may come up to three
  // clocks after the last clock in which the request was high.
  a_commit_ack_req :
  assert property (ing_ctrl_commit_ack |-> ctrl_ing_commit_req || $past(
      ctrl_ing_commit_req
  ) || $past(
      ctrl_ing_commit_req, 2
  ) || $past(
      ctrl_ing_commit_req, 3
  ));
  a_commit_req_held :
  assert property (ctrl_ing_commit_req && !ing_ctrl_commit_ack && !ctrl_dp_clear
      |=> ctrl_ing_commit_req || ctrl_wst_prepare || prepare_wait_q);
  a_commit_req_drop :
  assert property (ing_ctrl_commit_ack |=> !ctrl_ing_commit_req);
  a_commit_waits :
  assert property (prepared_only |-> !ctrl_ing_commit_req);
  a_stamp_over :
  assert property (!(stamp_cnt_q == '1 && ing_ctrl_commit_ack));
  a_stamp_under :
  assert property (!(stamp_cnt_q == '0 && wst_ctrl_commit_seen && !ctrl_dp_clear));
  a_prepare_pulse :
  assert property (ctrl_wst_prepare |=> !ctrl_wst_prepare);

  // No ack may follow a store prepare until the request rises again, or the
  // store would flip a frame after it has dropped the ready flags.
  logic prepare_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prepare_sent_q <= 1'b0;
    end else begin
      prepare_sent_q <= (prepare_sent_q || ctrl_wst_prepare) && !ctrl_ing_commit_req;
    end
  end

  a_ack_before_prepare :
  assert property (ing_ctrl_commit_ack |-> !ctrl_wst_prepare && !prepare_sent_q);
  a_commit_pulse :
  assert property (ctrl_wst_commit |=> !ctrl_wst_commit);
  a_masks_held :
  assert property ($past(mask_hold) |-> $stable(ctrl_wst_freeze) && $stable(ctrl_wst_override));

  // SOFT RESET
  a_clear_pulse :
  assert property (ctrl_dp_clear |=> !ctrl_dp_clear);
  a_clear_held :
  assert property (ctrl_dp_clear |-> ctrl_dp_hold && srst_busy_q);
  a_clear_quiet :
  assert property (ctrl_dp_clear |-> $past(egr_ctrl_quiet && ctrl_dp_hold));
  a_clear_writer_idle :
  assert property (ctrl_dp_clear |-> $past(axw_ctrl_idle && ctrl_job_clear));
  a_job_clear_in_drain :
  assert property (srst_busy_q |-> ctrl_job_clear);
  // The port carries ENABLE as the write of its clock leaves it.
  logic enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= regs_enable;
    end
  end

  a_hold_enable :
  assert property (!enable_q |-> ctrl_dp_hold);
  a_hold_cause :
  assert property (ctrl_dp_hold == (!enable_q || srst_busy_q));
  a_job_clear_cause :
  assert property (ctrl_job_clear == (ctrl_slv_abort || srst_busy_q));

  // REFRESH JOBS
  logic tbl_delay;
  logic tbl_delay_scan;  // a scan-direction row, refused while a job runs

  assign tbl_delay = tbl_active && (ctrl_tbl_req.id == TBL_DELAY);
  assign tbl_delay_scan = tbl_delay && ctrl_tbl_req.addr[ELEM_W+:DROW_W] >= DROW_W'(BEAM_MAX);

  a_take_registered :
  assert property (ctrl_trn_take == $past(job_take));
  a_take_after_boundary :
  assert property (ctrl_trn_take |-> $past(trn_ctrl_boundary));
  a_start_pulse :
  assert property (ctrl_slv_start |=> !ctrl_slv_start);
  a_start_solver_idle :
  assert property (ctrl_slv_start |-> !slv_ctrl_busy && !ctrl_slv_abort);
  a_start_set :
  assert property (ctrl_slv_start |-> ctrl_slv_beams != '0 &&
      (ctrl_slv_beams & (ctrl_wst_freeze | ctrl_wst_override)) == '0);
  a_start_no_delay_access :
  assert property (ctrl_slv_start |-> !$past(tbl_delay));
  a_take_at_start :
  assert property (ctrl_stg_take == ctrl_slv_start);
  a_delay_refused :
  assert property (tbl_delay_scan && !$past(
      tbl_active
  ) |-> !$past(
      job_refresh_busy || scan_table_busy
  ));
  a_abort_pulse :
  assert property (ctrl_slv_abort |=> !ctrl_slv_abort);
  a_skip_at_boundary :
  assert property (job_skip |-> trn_ctrl_boundary);
  a_done_in_refresh :
  assert property (job_done |-> slv_ctrl_done && job_running);
  a_refresh_inputs_held :
  assert property ($past(
      job_running
  ) && job_running |-> $stable(
      ctrl_slv_beams
  ) && $stable(
      ctrl_slv_eps
  ) && $stable(
      ctrl_slv_floor
  ) && $stable(
      ctrl_stg_fc_fs
  ));
  a_solve_masks_held :
  assert property (job_running |-> (ctrl_slv_beams & (ctrl_wst_freeze | ctrl_wst_override)) == '0);

  // SCANS
  a_scan_start_pulse :
  assert property (ctrl_scn_start |=> !ctrl_scn_start);
  a_scan_starts_together :
  assert property (ctrl_slv_scan_start == ctrl_scn_start);
  a_scan_start_idle :
  assert property (ctrl_scn_start |-> !slv_ctrl_scan_busy && !scn_ctrl_busy && !ctrl_job_clear);
  a_scan_start_no_delay_access :
  assert property (ctrl_scn_start |-> !$past(tbl_delay));
  a_scan_cfg_at_start :
  assert property (!$stable(ctrl_scn_cfg) |-> ctrl_scn_start);
  a_scan_stop_on_error :
  assert property (ctrl_slv_scan_stop |-> $past(scn_ctrl_done && scn_ctrl_error));
  a_scan_inputs_held :
  assert property ($past(
      scan_param_hold
  ) |-> $stable(
      ctrl_slv_eps
  ) && $stable(
      ctrl_slv_floor
  ) && $stable(
      ctrl_stg_fc_fs
  ));

  // SCHEDULED SCAN COUNT
  a_period_count_range :
  assert property ((regs_scan_period == '0) ? (period_cnt_q == '0) : (period_cnt_q < regs_scan_period));
  a_period_count_restart :
  assert property ($past(regs_scan_period_change || regs_srst_start) |-> period_cnt_q == '0);
  a_period_count_step :
  assert property (period_cnt_q != $past(
      period_cnt_q
  ) |-> period_cnt_q == '0 || $past(
      job_boundary
  ));

  // DUMPS
  logic tbl_state;

  assign tbl_state = tbl_active && (ctrl_tbl_req.id == TBL_STATE);

  a_sdump_start_held :
  assert property (ctrl_dmp_sdump_start |-> ctrl_slv_hold && $past(slv_ctrl_held && ctrl_slv_hold));
  a_state_refused :
  assert property (tbl_state && !$past(tbl_active) |-> !$past(sdump_busy));
  a_wdump_start_pulse :
  assert property (ctrl_dmp_wdump_start |=> !ctrl_dmp_wdump_start);
  a_sdump_start_pulse :
  assert property (ctrl_dmp_sdump_start |=> !ctrl_dmp_sdump_start);
  a_dump_start_no_clear :
  assert property (ctrl_dmp_wdump_start || ctrl_dmp_sdump_start |-> !ctrl_job_clear);

  // STEP BOUNDS
  // A taken refresh waits in JOB_ARM only for the delay table access in
  // flight, which is bounded above, so this bound holds in every mode.
  logic [4:0] arm_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_age_q <= '0;
    end else begin
      arm_age_q <= (job_state == 3'd1 && arm_age_q != '1) ? arm_age_q + 5'd1 : '0;
    end
  end

  a_arm_bound :
  assert property (job_state == 3'd1 |-> 32'(arm_age_q) < ARM_MAX);

endmodule

bind ib_ctrl ib_ctrl_chk u_ib_ctrl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .ctrl_mode(ctrl_mode),
    .regs_shadow_mode(regs_shadow_mode),
    .ctrl_dp_hold(ctrl_dp_hold),
    .ctrl_dp_clear(ctrl_dp_clear),
    .ctrl_ing_mode_req(ctrl_ing_mode_req),
    .ctrl_ing_commit_req(ctrl_ing_commit_req),
    .ing_ctrl_mode_ack(ing_ctrl_mode_ack),
    .ing_ctrl_commit_ack(ing_ctrl_commit_ack),
    .ing_ctrl_gen(ing_ctrl_gen),
    .ctrl_tbl_req(ctrl_tbl_req),
    .core_tbl_done(core_tbl_done),
    .ctrl_wst_prepare(ctrl_wst_prepare),
    .ctrl_wst_commit(ctrl_wst_commit),
    .ctrl_wst_freeze(ctrl_wst_freeze),
    .ctrl_wst_override(ctrl_wst_override),
    .wst_ctrl_commit_seen(wst_ctrl_commit_seen),
    .mask_hold(mask_hold),
    .egr_ctrl_quiet(egr_ctrl_quiet),
    .core_mode_status(core_status[1:0]),
    .active_gen_q(active_gen_q),
    .stamp_cnt_q(stamp_cnt_q),
    .prepare_wait_q(prepare_wait_q),
    .regs_enable(regs_enable),
    .srst_busy_q(srst_busy_q),
    .trn_ctrl_boundary(trn_ctrl_boundary),
    .job_take(job_take),
    .ctrl_trn_take(ctrl_trn_take),
    .ctrl_slv_start(ctrl_slv_start),
    .ctrl_stg_take(ctrl_stg_take),
    .ctrl_slv_beams(ctrl_slv_beams),
    .ctrl_slv_abort(ctrl_slv_abort),
    .ctrl_slv_eps(ctrl_slv_eps),
    .ctrl_slv_floor(ctrl_slv_floor),
    .ctrl_stg_fc_fs(ctrl_stg_fc_fs),
    .slv_ctrl_busy(slv_ctrl_busy),
    .slv_ctrl_done(slv_ctrl_done),
    .scan_table_busy(scan_table_busy),
    .job_running(u_job.running),
    .job_refresh_busy(job_refresh_busy),
    .job_skip(job_skip),
    .job_done(job_done),
    .ctrl_slv_scan_start(ctrl_slv_scan_start),
    .ctrl_slv_scan_stop(ctrl_slv_scan_stop),
    .ctrl_slv_hold(ctrl_slv_hold),
    .slv_ctrl_scan_busy(slv_ctrl_scan_busy),
    .slv_ctrl_held(slv_ctrl_held),
    .ctrl_scn_start(ctrl_scn_start),
    .ctrl_scn_cfg(ctrl_scn_cfg),
    .scn_ctrl_busy(scn_ctrl_busy),
    .scn_ctrl_done(scn_ctrl_done),
    .scn_ctrl_error(scn_ctrl_error),
    .scan_param_hold(scan_param_hold),
    .regs_scan_period(regs_scan_period),
    .regs_scan_period_change(regs_scan_period_change),
    .regs_srst_start(regs_srst_start),
    .period_cnt_q(u_scan.period_cnt_q),
    .job_boundary(job_boundary),
    .ctrl_dmp_wdump_start(ctrl_dmp_wdump_start),
    .ctrl_dmp_sdump_start(ctrl_dmp_sdump_start),
    .sdump_busy(sdump_busy),
    .ctrl_job_clear(ctrl_job_clear),
    .axw_ctrl_idle(axw_ctrl_idle),
    .job_state(u_job.job_q)
);
