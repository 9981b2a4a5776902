// Scheduler of spectrum scans and dumps.
module ib_ctrl_scan
  import ib_pkg::*;
#(
    parameter int unsigned CNT_W = 32
) (
    input logic clk,
    input logic rst_n,

    // REGISTERS
    input logic                    regs_scan_start,          // accepted host START
    input logic                    regs_scan_sum,
    input logic [       DIR_W-1:0] regs_scan_last_dir,
    input logic [SCN_PERIOD_W-1:0] regs_scan_period,
    input logic                    regs_scan_period_change,  // this write gives PERIOD a new value
    input logic [      JOB_AW-1:0] regs_scan_base,
    input logic                    regs_wdump_enable,
    input logic [      JOB_AW-1:0] regs_wdump_base,
    input logic                    regs_sdump_request,       // accepted STATE request
    input logic [      JOB_AW-1:0] regs_sdump_base,

    // CONTROL STATE
    input logic [KLOG_W-1:0] core_k_log2,        // mode in use
    input logic              core_train_en,
    input logic              core_mode_idle,
    input logic              core_abort,
    input logic              core_srst_start,
    input logic              core_delay_busy,
    input logic              job_boundary,       // decided update boundary
    input logic              job_commit_effect,  // a refresh's commit has taken effect
    input logic              job_commit_wait,    // a refresh's commit is requested

    // SOLVER
    output logic             ctrl_slv_scan_start,
    output logic [DIR_W-1:0] ctrl_slv_scan_last_dir,
    output logic             ctrl_slv_scan_stop,
    output logic             ctrl_slv_hold,
    input  logic             slv_ctrl_scan_busy,
    input  logic             slv_ctrl_held,

    // SCAN UNIT
    output logic        ctrl_scn_start,
    output ib_scn_cfg_t ctrl_scn_cfg,
    input  logic        scn_ctrl_busy,
    input  logic        scn_ctrl_done,
    input  logic        scn_ctrl_error,

    // DUMPS
    output logic              ctrl_dmp_wdump_start,
    output logic [JOB_AW-1:0] ctrl_dmp_wdump_base,
    output logic              ctrl_dmp_sdump_start,
    output logic [JOB_AW-1:0] ctrl_dmp_sdump_base,
    input  logic              dmp_ctrl_wdump_busy,
    input  logic              dmp_ctrl_wdump_done,
    input  logic              dmp_ctrl_sdump_busy,
    input  logic              dmp_ctrl_sdump_done,
    input  logic              dmp_ctrl_dump_error,

    // TO THE CONTROL CORE AND REGISTERS
    output logic             scan_param_hold,  // EPS, S_FLOOR and FC_FS held for the scan
    output logic             scan_busy,
    output logic             scan_table_busy,  // the delay table belongs to the scan
    output logic             scan_refuse,
    output logic             sdump_busy,
    output logic             sdump_refuse,
    output logic             wdump_busy,
    output logic             scan_done,
    output logic             scan_error,
    output logic             dump_done,
    output logic [CNT_W-1:0] scan_cycles
);

  typedef enum logic [1:0] {
    SCAN_IDLE,
    SCAN_ARM,   // taken, waiting for a delay table access or the last scan's rows
    SCAN_RUN
  } scan_e;

  typedef enum logic [1:0] {
    SDUMP_IDLE,
    SDUMP_ASK,   // hold raised, waiting for the array
    SDUMP_RUN,
    SDUMP_FREE   // hold dropped, waiting for the solver to let go
  } sdump_e;

  // SCHEDULED SCANS
  // A write that changes PERIOD restarts the count at the edge that loads
  // the new value. A boundary in the clock of that write is dropped rather
  // than judged against the old PERIOD.
  logic [SCN_PERIOD_W-1:0] period_cnt_q;
  logic [SCN_PERIOD_W:0] period_next;
  logic period_clear;
  logic period_count;
  logic period_hit;

  assign period_next  = {1'b0, period_cnt_q} + (SCN_PERIOD_W + 1)'(1);
  assign period_clear = regs_scan_period_change || core_srst_start;
  assign period_count = job_boundary && !period_clear && (regs_scan_period != '0);
  assign period_hit   = period_count && (period_next >= {1'b0, regs_scan_period});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_cnt_q <= '0;
    end else if (period_clear || period_hit) begin
      period_cnt_q <= '0;
    end else if (period_count) begin
      period_cnt_q <= period_next[SCN_PERIOD_W-1:0];
    end
  end

  // SCAN STATE
  scan_e scan_q;
  scan_e scan_d;
  logic scan_take;
  logic scan_fire;
  logic scan_end;
  logic scan_start_q;
  logic scan_stop_q;
  ib_scn_cfg_t scan_cfg_q;

  // A scan that ended with an error or an abort is over for the host, while
  // the solver may still retire its rows. A new scan waits in ARM until the
  // solver and the scan unit are idle, and the delay table and the loading
  // values stay with the old scan until then.
  assign scan_busy = scan_q != SCAN_IDLE;
  assign scan_table_busy = scan_busy || slv_ctrl_scan_busy;
  assign scan_refuse = scan_busy || !core_mode_idle || !core_train_en;
  assign scan_take = (regs_scan_start || period_hit) && !scan_busy && !core_abort;
  assign scan_fire = (scan_q == SCAN_ARM) && !core_delay_busy && !slv_ctrl_scan_busy &&
      !scn_ctrl_busy && !core_abort;
  assign scan_end = (scan_q == SCAN_RUN) && scn_ctrl_done;

  // A done in the clock of an abort still ends the scan normally, because
  // the scan unit reported it before it saw the clear.
  always_comb begin
    scan_d = scan_q;
    unique case (scan_q)
      SCAN_IDLE: if (scan_take) scan_d = SCAN_ARM;
      SCAN_ARM:  if (scan_fire) scan_d = SCAN_RUN;
      SCAN_RUN:  if (scan_end) scan_d = SCAN_IDLE;
      default:   scan_d = SCAN_IDLE;
    endcase
    if (core_abort) begin
      scan_d = SCAN_IDLE;
    end
  end

  assign scan_done = scan_end && !scn_ctrl_error;
  assign scan_error = (scan_end && scn_ctrl_error) ||
      (core_abort && !scan_end && (scan_q != SCAN_IDLE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q <= SCAN_IDLE;
      scan_start_q <= 1'b0;
      scan_stop_q <= 1'b0;
      scan_cfg_q <= '0;
    end else begin
      scan_q <= scan_d;
      scan_start_q <= scan_fire;
      scan_stop_q <= scan_end && scn_ctrl_error && !core_abort;
      // Verible reads a member named sum as the array method, so the fields
      // are packed in declaration order instead.
      if (scan_fire) begin
        scan_cfg_q <= '{
            k_log2: core_k_log2,
            last_dir: regs_scan_last_dir,
            sum_bins: regs_scan_sum,
            base: regs_scan_base
        };
      end
    end
  end

  assign scan_param_hold = scan_take || scan_table_busy;

  // SCAN CYCLES
  // Counts the clock of the START write or boundary as 0 and the clock of
  // the scan unit's done as the result.
  logic [CNT_W-1:0] run_cycles_q;
  logic [CNT_W-1:0] scan_cycles_q;
  logic [  CNT_W:0] run_sum;

  assign run_sum = {1'b0, run_cycles_q} + (CNT_W + 1)'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_cycles_q <= '0;
    end else if (scan_take) begin
      run_cycles_q <= CNT_W'(1);
    end else if ((scan_q != SCAN_IDLE) && !scan_end && !run_sum[CNT_W]) begin
      run_cycles_q <= run_sum[CNT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_cycles_q <= '0;
    end else if (scan_done) begin
      scan_cycles_q <= run_cycles_q;
    end
  end

  assign scan_cycles = scan_cycles_q;

  // STATE DUMP
  // A request made while the solver still shows the previous hold waits
  // until it has let go, so the new dump never starts on a stale held.
  sdump_e sdump_q;
  sdump_e sdump_d;
  logic sdump_again_q;
  logic sdump_again_d;
  logic sdump_fire;
  logic sdump_end;
  logic sdump_start_q;
  logic [JOB_AW-1:0] sdump_base_q;

  assign sdump_fire = (sdump_q == SDUMP_ASK) && slv_ctrl_held && !core_abort;
  assign sdump_end  = (sdump_q == SDUMP_RUN) && dmp_ctrl_sdump_done;

  always_comb begin
    sdump_d = sdump_q;
    sdump_again_d = sdump_again_q;
    unique case (sdump_q)
      SDUMP_IDLE: if (regs_sdump_request) sdump_d = SDUMP_ASK;
      SDUMP_ASK: if (sdump_fire) sdump_d = SDUMP_RUN;
      SDUMP_RUN: if (sdump_end) sdump_d = SDUMP_FREE;
      SDUMP_FREE: begin
        if (regs_sdump_request) begin
          sdump_again_d = 1'b1;
        end
        if (!slv_ctrl_held) begin
          sdump_d = (sdump_again_q || regs_sdump_request) ? SDUMP_ASK : SDUMP_IDLE;
          sdump_again_d = 1'b0;
        end
      end
      default: sdump_d = SDUMP_IDLE;
    endcase
    if (core_abort && !sdump_end) begin
      sdump_d = (sdump_q == SDUMP_IDLE) ? SDUMP_IDLE : SDUMP_FREE;
      sdump_again_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sdump_q <= SDUMP_IDLE;
      sdump_again_q <= 1'b0;
      sdump_start_q <= 1'b0;
      sdump_base_q <= '0;
    end else begin
      sdump_q <= sdump_d;
      sdump_again_q <= sdump_again_d;
      sdump_start_q <= sdump_fire;
      if (sdump_fire) begin
        sdump_base_q <= regs_sdump_base;
      end
    end
  end

  assign sdump_busy = (sdump_q == SDUMP_ASK) || (sdump_q == SDUMP_RUN) || sdump_again_q ||
      dmp_ctrl_sdump_busy;
  assign sdump_refuse = sdump_busy || !core_mode_idle || !core_train_en;

  // WEIGHT DUMP
  logic wdump_q;
  logic wdump_take;
  logic wdump_end;
  logic wdump_start_q;
  logic [JOB_AW-1:0] wdump_base_q;

  assign wdump_take = job_commit_effect && regs_wdump_enable;
  assign wdump_end  = wdump_q && dmp_ctrl_wdump_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdump_q <= 1'b0;
      wdump_start_q <= 1'b0;
      wdump_base_q <= '0;
    end else begin
      wdump_start_q <= wdump_take;
      if (wdump_take) begin
        wdump_q <= 1'b1;
        wdump_base_q <= regs_wdump_base;
      end else if (wdump_end || core_abort) begin
        wdump_q <= 1'b0;
      end
    end
  end

  assign wdump_busy = (job_commit_wait && regs_wdump_enable) || wdump_q || dmp_ctrl_wdump_busy;
  assign dump_done = (wdump_end || sdump_end) && !dmp_ctrl_dump_error;

  // OUTPUTS
  assign ctrl_slv_scan_start = scan_start_q;
  assign ctrl_slv_scan_last_dir = scan_cfg_q.last_dir;
  assign ctrl_slv_scan_stop = scan_stop_q;
  assign ctrl_slv_hold = (sdump_q == SDUMP_ASK) || (sdump_q == SDUMP_RUN);
  assign ctrl_scn_start = scan_start_q;
  assign ctrl_scn_cfg = scan_cfg_q;
  assign ctrl_dmp_wdump_start = wdump_start_q;
  assign ctrl_dmp_wdump_base = wdump_base_q;
  assign ctrl_dmp_sdump_start = sdump_start_q;
  assign ctrl_dmp_sdump_base = sdump_base_q;

endmodule
