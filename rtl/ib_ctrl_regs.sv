// APB4 slave and register file of the control block.
module ib_ctrl_regs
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
    input  logic [15:2] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    // SHADOW AND CONTROL FIELDS
    output ib_mode_t                      regs_shadow_mode,
    output logic     [MODE_N_FIELD_W-1:0] regs_shadow_n_field,
    output logic     [MODE_M_FIELD_W-1:0] regs_shadow_m_field,
    output logic     [      BEAM_MAX-1:0] regs_freeze,
    output logic     [      BEAM_MAX-1:0] regs_override,
    output logic                          regs_enable,  // ENABLE after this clock's write
    output logic                          regs_srst_start,

    // TRAINING
    output logic                regs_train_enable,
    output logic [LAMBDA_W-1:0] regs_lambda,

    // REFRESH JOBS
    output logic [  UPD_W-1:0] regs_update_period,
    output logic [  EPS_W-1:0] regs_eps,
    output logic [FLOOR_W-1:0] regs_floor,
    output logic [ FCFS_W-1:0] regs_fc_fs,

    // MODE COMMAND
    output logic       regs_cmd_start,
    output logic [2:0] regs_cmd,
    input  logic       core_cmd_done,

    // WEIGHT COMMIT
    output logic                regs_wcommit,
    output logic [BEAM_MAX-1:0] regs_wcommit_mask,

    // TABLE ACCESS
    output logic              regs_tbl_start,
    output logic              regs_tbl_wr,
    output logic [       2:0] regs_tbl_id,
    output logic [TBL_AW-1:0] regs_tbl_addr,
    output logic [TBL_DW-1:0] regs_tbl_wdata,
    input  logic              core_tbl_refuse,
    input  logic              core_tbl_done,
    input  logic              core_tbl_err,
    input  logic [TBL_DW-1:0] core_tbl_rdata,

    // SCAN AND DUMPS
    output logic                    regs_scan_start,
    output logic                    regs_scan_sum,
    output logic [       DIR_W-1:0] regs_scan_last_dir,
    output logic [SCN_PERIOD_W-1:0] regs_scan_period,
    output logic                    regs_scan_period_change,  // a SCAN_CTRL write with a new PERIOD
    output logic [      JOB_AW-1:0] regs_scan_base,
    output logic                    regs_wdump_enable,
    output logic                    regs_sdump_request,
    output logic [      JOB_AW-1:0] regs_wdump_base,
    output logic [      JOB_AW-1:0] regs_sdump_base,
    output logic                    regs_axw_error_clear,
    input  logic                    core_scan_refuse,
    input  logic                    core_sdump_refuse,
    input  logic [       CNT_W-1:0] core_scan_cycles,

    // REFUSED REGISTER WRITES
    output logic       regs_reject,
    output logic [3:0] regs_reject_code,

    // STATUS FROM THE CORE
    input logic     [         8:0] core_status,
    input logic     [         3:0] core_reason,
    input ib_mode_t                core_active_mode,
    input logic     [         4:0] core_job_status,
    input logic     [   CNT_W-1:0] core_refresh_cycles,
    input logic     [BEAM_MAX-1:0] core_eff_freeze,
    input logic     [BEAM_MAX-1:0] core_eff_override,
    input logic     [BEAM_MAX-1:0] wst_ctrl_ready,
    input logic     [BEAM_MAX-1:0] wst_ctrl_valid,
    input logic     [BEAM_MAX-1:0] wst_ctrl_gen,

    // EVENTS
    input logic              core_cfg_reject,
    input logic              core_mode_done,
    input logic              core_srst_done,
    input logic              wst_ctrl_commit_seen,
    input logic              ing_ctrl_sync_err,
    input logic              ing_ctrl_frame,
    input logic              egr_ctrl_sof,
    input logic [ LANES-1:0] egr_ctrl_drop,
    input logic              trn_ctrl_skip,
    input logic [CHAINS-1:0] sgr_ctrl_row,
    input logic              job_skip,
    input logic              job_done,
    input logic              core_scan_done,
    input logic              core_scan_error,
    input logic              core_dump_done,
    input logic              axw_ctrl_error_irq,

    output logic irq
);

  // WORD ADDRESSES
  localparam int unsigned WORD_W = 6;
  localparam logic [WORD_W-1:0] ADDR_ID = 6'h00;
  localparam logic [WORD_W-1:0] ADDR_VERSION = 6'h01;
  localparam logic [WORD_W-1:0] ADDR_CTRL = 6'h02;
  localparam logic [WORD_W-1:0] ADDR_STATUS = 6'h03;
  localparam logic [WORD_W-1:0] ADDR_MODE0 = 6'h04;
  localparam logic [WORD_W-1:0] ADDR_MODE1 = 6'h05;
  localparam logic [WORD_W-1:0] ADDR_MODE_CMD = 6'h06;
  localparam logic [WORD_W-1:0] ADDR_MODE_STATUS = 6'h07;
  localparam logic [WORD_W-1:0] ADDR_ACTIVE0 = 6'h08;
  localparam logic [WORD_W-1:0] ADDR_ACTIVE1 = 6'h09;
  localparam logic [WORD_W-1:0] ADDR_WCOMMIT = 6'h0A;
  localparam logic [WORD_W-1:0] ADDR_WSTATUS = 6'h0B;
  localparam logic [WORD_W-1:0] ADDR_FREEZE = 6'h0C;
  localparam logic [WORD_W-1:0] ADDR_OVERRIDE = 6'h0D;
  localparam logic [WORD_W-1:0] ADDR_EFFECTIVE = 6'h0E;
  localparam logic [WORD_W-1:0] ADDR_TBL_SEL = 6'h10;
  localparam logic [WORD_W-1:0] ADDR_TBL_ADDR = 6'h11;
  localparam logic [WORD_W-1:0] ADDR_TBL_DATA = 6'h12;
  localparam logic [WORD_W-1:0] ADDR_IRQ_STATUS = 6'h14;
  localparam logic [WORD_W-1:0] ADDR_IRQ_ENABLE = 6'h15;
  localparam logic [WORD_W-1:0] ADDR_SYNC_ERR_CNT = 6'h18;
  localparam logic [WORD_W-1:0] ADDR_IN_FRAME_CNT = 6'h19;
  localparam logic [WORD_W-1:0] ADDR_OUT_FRAME_CNT = 6'h1A;
  localparam logic [WORD_W-1:0] ADDR_DROP_CNT = 6'h1C;  // four words, one per lane
  localparam logic [WORD_W-1:0] ADDR_UPDATE_PERIOD = 6'h20;
  localparam logic [WORD_W-1:0] ADDR_LAMBDA = 6'h21;
  localparam logic [WORD_W-1:0] ADDR_EPS = 6'h22;
  localparam logic [WORD_W-1:0] ADDR_S_FLOOR = 6'h23;
  localparam logic [WORD_W-1:0] ADDR_FC_FS = 6'h24;
  localparam logic [WORD_W-1:0] ADDR_SCAN_CTRL = 6'h25;
  localparam logic [WORD_W-1:0] ADDR_SCAN_BASE = 6'h26;
  localparam logic [WORD_W-1:0] ADDR_DUMP_CTRL = 6'h27;
  localparam logic [WORD_W-1:0] ADDR_WDUMP_BASE = 6'h28;
  localparam logic [WORD_W-1:0] ADDR_JOB_STATUS = 6'h29;
  localparam logic [WORD_W-1:0] ADDR_REFRESH_SKIP_CNT = 6'h2A;
  localparam logic [WORD_W-1:0] ADDR_TRAIN_SKIP_CNT = 6'h2B;
  localparam logic [WORD_W-1:0] ADDR_TRAIN_ROW_CNT = 6'h2C;
  localparam logic [WORD_W-1:0] ADDR_REFRESH_CNT = 6'h2D;
  localparam logic [WORD_W-1:0] ADDR_REFRESH_CYCLES = 6'h2E;
  localparam logic [WORD_W-1:0] ADDR_SDUMP_BASE = 6'h2F;
  localparam logic [WORD_W-1:0] ADDR_SCAN_CNT = 6'h30;
  localparam logic [WORD_W-1:0] ADDR_SCAN_CYCLES = 6'h31;

  localparam logic [31:0] ID_VALUE = 32'h4942_4D56;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [LAMBDA_W-1:0] LAMBDA_RESET = 16'hFF00;
  localparam logic [EPS_W-1:0] EPS_RESET = EPS_W'(16'h0010);
  localparam logic [EPS_W-1:0] EPS_MIN = EPS_W'(16'h0010);  // smallest that keeps w in +-64
  localparam logic [FLOOR_W-1:0] FLOOR_RESET = FLOOR_W'(1);
  localparam logic [3:0] REASON_BASE = 4'd12;  // job base not 16-byte aligned
  localparam logic [3:0] REASON_JOB = 4'd13;  // START or STATE refused
  localparam int unsigned BASE_LSB = 4;  // job bases hold byte address bits 31:4

  // IRQ BITS
  localparam int unsigned IRQ_W = 15;
  localparam int unsigned IRQ_CFG_REJECT = 0;
  localparam int unsigned IRQ_SYNC_ERR = 1;
  localparam int unsigned IRQ_EGRESS_DROP = 2;
  localparam int unsigned IRQ_MODE_DONE = 3;
  localparam int unsigned IRQ_COMMIT_DONE = 4;
  localparam int unsigned IRQ_SRST_DONE = 5;
  localparam int unsigned IRQ_REFRESH_DONE = 8;
  localparam int unsigned IRQ_REFRESH_SKIP = 9;
  localparam int unsigned IRQ_SCAN_DONE = 10;
  localparam int unsigned IRQ_AXI_ERROR = 11;
  localparam int unsigned IRQ_TRAIN_SKIP = 12;
  localparam int unsigned IRQ_SCAN_ERROR = 13;
  localparam int unsigned IRQ_DUMP_DONE = 14;
  localparam logic [IRQ_W-1:0] IRQ_BUILT = 15'h7F3F;  // bits 6 and 7 are not used

  // TABLE ADDRESS FIELDS
  // The older tables count only ELEMENT, BIN and BEAM, so BEAM wraps to zero.
  localparam int unsigned TBL_FIELD_W = ELEM_W + BIN_W + BEAM_W;
  localparam logic [TBL_AW-1:0] TBL_FIELD_MASK = TBL_AW'((1 << TBL_FIELD_W) - 1);

  // COUNTERS
  localparam int unsigned CNT_NUM = 8 + LANES;
  localparam int unsigned CNT_SYNC_ERR = 0;
  localparam int unsigned CNT_IN_FRAME = 1;
  localparam int unsigned CNT_OUT_FRAME = 2;
  localparam int unsigned CNT_DROP = 3;
  localparam int unsigned CNT_TRAIN_SKIP = CNT_DROP + LANES;
  localparam int unsigned CNT_TRAIN_ROW = CNT_TRAIN_SKIP + 1;
  localparam int unsigned CNT_REFRESH_SKIP = CNT_TRAIN_ROW + 1;
  localparam int unsigned CNT_REFRESH = CNT_REFRESH_SKIP + 1;
  localparam int unsigned CNT_SCAN = CNT_REFRESH + 1;
  localparam int unsigned STEP_W = $clog2(CHAINS + 1);  // both chains may retire a row at once

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_CMD,
    APB_TABLE,
    APB_RESP
  } apb_state_e;

  // REGISTER STATE
  apb_state_e apb_state_q;
  logic acc_table_q;  // the transfer in progress is a TBL_DATA access
  logic acc_write_q;
  logic [31:0] prdata_q;
  logic pready_q;
  logic pslverr_q;

  logic enable_q;
  logic train_enable_q;
  logic [LAMBDA_W-1:0] lambda_q;
  logic [UPD_W-1:0] update_period_q;
  logic [EPS_W-1:0] eps_q;
  logic [FLOOR_W-1:0] floor_q;
  logic [FCFS_W-1:0] fc_fs_q;
  logic scan_sum_q;
  logic [DIR_W-1:0] scan_last_dir_q;
  logic [SCN_PERIOD_W-1:0] scan_period_q;
  logic [JOB_AW-1:0] scan_base_q;
  logic wdump_enable_q;
  logic [JOB_AW-1:0] wdump_base_q;
  logic [JOB_AW-1:0] sdump_base_q;
  ib_mode_t shadow_q;
  logic [MODE_N_FIELD_W-1:0] shadow_n_field_q;  // whole fields, judged by the checker
  logic [MODE_M_FIELD_W-1:0] shadow_m_field_q;
  logic [BEAM_MAX-1:0] freeze_q;
  logic [BEAM_MAX-1:0] override_q;
  logic [2:0] tbl_sel_q;
  logic [TBL_AW-1:0] tbl_addr_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic irq_q;
  logic [CNT_NUM-1:0][CNT_W-1:0] cnt_q;

  // DECODE
  logic [WORD_W-1:0] word;
  logic in_range;
  logic mapped;
  logic full_strobe;
  logic decode;
  logic dec_err;
  logic dec_cmd;
  logic dec_table;
  logic is_tbl_data;
  logic is_shadow;
  logic is_base;
  logic prepared;
  logic layout_ready;
  logic scan_trigger;
  logic sdump_trigger;
  logic job_refused;
  logic [EPS_W-1:0] eps_written;  // EPS as this write would leave it

  assign word = apb_paddr[WORD_W+1:2];
  assign in_range = apb_paddr[15:WORD_W+2] == '0;
  assign full_strobe = apb_pstrb == 4'hF;
  assign is_tbl_data = word == ADDR_TBL_DATA;
  assign is_shadow = (word == ADDR_MODE0) || (word == ADDR_MODE1);
  assign is_base = (word == ADDR_SCAN_BASE) || (word == ADDR_WDUMP_BASE) ||
      (word == ADDR_SDUMP_BASE);
  assign prepared = core_status[1];
  assign layout_ready = core_status[4];

  always_comb begin
    for (int bit_index = 0; bit_index < EPS_W; bit_index++) begin
      eps_written[bit_index] = apb_pstrb[bit_index/8] ? apb_pwdata[bit_index] : eps_q[bit_index];
    end
  end

  always_comb begin
    unique case (word)
      ADDR_ID, ADDR_VERSION, ADDR_CTRL, ADDR_STATUS, ADDR_MODE0, ADDR_MODE1, ADDR_MODE_CMD,
      ADDR_MODE_STATUS, ADDR_ACTIVE0, ADDR_ACTIVE1, ADDR_WCOMMIT, ADDR_WSTATUS, ADDR_FREEZE,
      ADDR_OVERRIDE, ADDR_EFFECTIVE, ADDR_TBL_SEL, ADDR_TBL_ADDR, ADDR_TBL_DATA, ADDR_IRQ_STATUS,
      ADDR_IRQ_ENABLE, ADDR_SYNC_ERR_CNT, ADDR_IN_FRAME_CNT, ADDR_OUT_FRAME_CNT, ADDR_DROP_CNT,
      ADDR_DROP_CNT + 6'd1, ADDR_DROP_CNT + 6'd2, ADDR_DROP_CNT + 6'd3, ADDR_LAMBDA,
      ADDR_TRAIN_SKIP_CNT, ADDR_TRAIN_ROW_CNT, ADDR_UPDATE_PERIOD, ADDR_EPS, ADDR_S_FLOOR,
      ADDR_FC_FS, ADDR_JOB_STATUS, ADDR_REFRESH_SKIP_CNT, ADDR_REFRESH_CNT, ADDR_REFRESH_CYCLES,
      ADDR_SCAN_CTRL, ADDR_SCAN_BASE, ADDR_DUMP_CTRL, ADDR_WDUMP_BASE, ADDR_SDUMP_BASE,
      ADDR_SCAN_CNT, ADDR_SCAN_CYCLES:
      mapped = in_range;
      default: mapped = 1'b0;
    endcase
  end

  // A transfer is taken in the first clock psel is seen idle, whether or not
  // penable is already high. An access phase that started during reset is
  // therefore still answered.
  assign decode = (apb_state_q == APB_IDLE) && apb_psel;

  always_comb begin
    dec_err = !mapped;
    if (mapped && apb_pwrite && !full_strobe &&
        (word == ADDR_MODE_CMD || word == ADDR_WCOMMIT || is_tbl_data)) begin
      dec_err = 1'b1;
    end
    if (mapped && is_tbl_data && core_tbl_refuse) begin
      dec_err = 1'b1;
    end
    // The prepared layout was checked against this shadow, and a COMMIT
    // must not carry a different one into the weight store.
    if (mapped && apb_pwrite && is_shadow && prepared) begin
      dec_err = 1'b1;
    end
    // Until the layout is ready the store either has not taken the prepare,
    // which would drop the new ready flags, or is gathering and ignores them,
    // so the commit is refused rather than lost.
    if (mapped && apb_pwrite && (word == ADDR_WCOMMIT) && !layout_ready) begin
      dec_err = 1'b1;
    end
    if (mapped && apb_pwrite && is_base && apb_pstrb[0] && (apb_pwdata[BASE_LSB-1:0] != '0)) begin
      dec_err = 1'b1;
    end
    if (mapped && apb_pwrite && (word == ADDR_EPS) && (eps_written < EPS_MIN)) begin
      dec_err = 1'b1;
    end
    dec_cmd   = mapped && !dec_err && apb_pwrite && (word == ADDR_MODE_CMD);
    dec_table = mapped && !dec_err && is_tbl_data;
  end

  // A refused START or STATE still writes the other fields, so it answers
  // PSLVERR without blocking the write.
  assign scan_trigger = mapped && !dec_err && apb_pwrite && (word == ADDR_SCAN_CTRL) &&
      apb_pstrb[0] && apb_pwdata[0];
  assign sdump_trigger = mapped && !dec_err && apb_pwrite && (word == ADDR_DUMP_CTRL) &&
      apb_pstrb[0] && apb_pwdata[1];
  assign job_refused = (scan_trigger && core_scan_refuse) || (sdump_trigger && core_sdump_refuse);

  assign regs_scan_start = decode && scan_trigger && !core_scan_refuse;
  assign regs_sdump_request = decode && sdump_trigger && !core_sdump_refuse;
  assign regs_reject = decode && ((dec_err && mapped && apb_pwrite && is_base) || job_refused);
  assign regs_reject_code = job_refused ? REASON_JOB : REASON_BASE;

  assign regs_cmd_start = decode && dec_cmd;
  assign regs_cmd = apb_pwdata[2:0];
  assign regs_tbl_start = decode && dec_table;
  assign regs_tbl_wr = apb_pwrite;
  assign regs_tbl_id = tbl_sel_q;
  assign regs_tbl_addr = tbl_addr_q;
  assign regs_tbl_wdata = apb_pwdata;

  // READ MUX
  logic [31:0] read_data;

  always_comb begin
    read_data = '0;
    unique case (word)
      ADDR_ID: read_data = ID_VALUE;
      ADDR_VERSION: read_data = VERSION_VALUE;
      ADDR_CTRL: read_data[2:0] = {train_enable_q, core_status[2], enable_q};
      ADDR_STATUS: read_data[8:0] = core_status;
      ADDR_MODE0: begin
        read_data[4:0]   = shadow_n_field_q;
        read_data[10:8]  = shadow_q.k_log2;
        read_data[19:16] = shadow_m_field_q;
        read_data[24]    = shadow_q.train_en;
      end
      ADDR_MODE1: begin
        read_data[12:0]  = shadow_q.p_period;
        read_data[28:16] = shadow_q.r_decim;
      end
      ADDR_MODE_STATUS: read_data[3:0] = core_reason;
      ADDR_ACTIVE0: begin
        read_data[4:0]   = 5'(core_active_mode.n_elem);
        read_data[10:8]  = core_active_mode.k_log2;
        read_data[19:16] = 4'(core_active_mode.m_beams);
        read_data[24]    = core_active_mode.train_en;
        read_data[31]    = core_active_mode.tbl_sel;
      end
      ADDR_ACTIVE1: begin
        read_data[12:0]  = core_active_mode.p_period;
        read_data[28:16] = core_active_mode.r_decim;
      end
      ADDR_WSTATUS: read_data[23:0] = {8'(wst_ctrl_gen), 8'(wst_ctrl_valid), 8'(wst_ctrl_ready)};
      ADDR_FREEZE: read_data[7:0] = 8'(freeze_q);
      ADDR_OVERRIDE: read_data[7:0] = 8'(override_q);
      ADDR_EFFECTIVE: read_data[15:0] = {8'(core_eff_override), 8'(core_eff_freeze)};
      ADDR_TBL_SEL: read_data[2:0] = tbl_sel_q;
      ADDR_TBL_ADDR: read_data[TBL_AW-1:0] = tbl_addr_q;
      ADDR_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status_q;
      ADDR_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable_q;
      ADDR_SYNC_ERR_CNT: read_data = 32'(cnt_q[CNT_SYNC_ERR]);
      ADDR_IN_FRAME_CNT: read_data = 32'(cnt_q[CNT_IN_FRAME]);
      ADDR_OUT_FRAME_CNT: read_data = 32'(cnt_q[CNT_OUT_FRAME]);
      ADDR_DROP_CNT: read_data = 32'(cnt_q[CNT_DROP]);
      ADDR_DROP_CNT + 6'd1: read_data = 32'(cnt_q[CNT_DROP+1]);
      ADDR_DROP_CNT + 6'd2: read_data = 32'(cnt_q[CNT_DROP+2]);
      ADDR_DROP_CNT + 6'd3: read_data = 32'(cnt_q[CNT_DROP+3]);
      ADDR_UPDATE_PERIOD: read_data[UPD_W-1:0] = update_period_q;
      ADDR_LAMBDA: read_data[LAMBDA_W-1:0] = lambda_q;
      ADDR_EPS: read_data[EPS_W-1:0] = eps_q;
      ADDR_S_FLOOR: read_data[FLOOR_W-1:0] = floor_q;
      ADDR_FC_FS: read_data[FCFS_W-1:0] = fc_fs_q;
      ADDR_SCAN_CTRL: begin
        read_data[1] = scan_sum_q;
        read_data[15:8] = 8'(scan_last_dir_q);
        read_data[23:16] = 8'(scan_period_q);
      end
      ADDR_SCAN_BASE: read_data[31:BASE_LSB] = scan_base_q;
      ADDR_DUMP_CTRL: read_data[0] = wdump_enable_q;
      ADDR_WDUMP_BASE: read_data[31:BASE_LSB] = wdump_base_q;
      ADDR_SDUMP_BASE: read_data[31:BASE_LSB] = sdump_base_q;
      ADDR_JOB_STATUS: read_data[4:0] = core_job_status;
      ADDR_REFRESH_SKIP_CNT: read_data = 32'(cnt_q[CNT_REFRESH_SKIP]);
      ADDR_TRAIN_SKIP_CNT: read_data = 32'(cnt_q[CNT_TRAIN_SKIP]);
      ADDR_TRAIN_ROW_CNT: read_data = 32'(cnt_q[CNT_TRAIN_ROW]);
      ADDR_REFRESH_CNT: read_data = 32'(cnt_q[CNT_REFRESH]);
      ADDR_REFRESH_CYCLES: read_data = 32'(core_refresh_cycles);
      ADDR_SCAN_CNT: read_data = 32'(cnt_q[CNT_SCAN]);
      ADDR_SCAN_CYCLES: read_data = 32'(core_scan_cycles);
      default: read_data = '0;
    endcase
  end

  // TRANSFER SEQUENCE
  // Register writes take effect at the edge that ends the setup phase and
  // have acted by the clock in which the access completes.
  logic access_end;
  logic reg_write;

  assign access_end = (apb_state_q == APB_RESP) && apb_psel && apb_penable;
  assign reg_write  = decode && apb_pwrite && !dec_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state_q <= APB_IDLE;
      acc_table_q <= 1'b0;
      acc_write_q <= 1'b0;
      prdata_q <= '0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      unique case (apb_state_q)
        APB_IDLE: begin
          if (decode) begin
            acc_table_q <= mapped && is_tbl_data;
            acc_write_q <= apb_pwrite;
            prdata_q    <= (dec_err || apb_pwrite) ? '0 : read_data;
            if (dec_cmd) begin
              apb_state_q <= APB_CMD;
            end else if (dec_table) begin
              apb_state_q <= APB_TABLE;
            end else begin
              apb_state_q <= APB_RESP;
              pready_q    <= 1'b1;
              pslverr_q   <= dec_err || job_refused;
            end
          end
        end
        APB_CMD: begin
          if (core_cmd_done) begin
            apb_state_q <= APB_RESP;
            pready_q    <= 1'b1;
          end
        end
        APB_TABLE: begin
          if (core_tbl_done) begin
            apb_state_q <= APB_RESP;
            pready_q    <= 1'b1;
            pslverr_q   <= core_tbl_err;
            prdata_q    <= (acc_write_q || core_tbl_err) ? '0 : core_tbl_rdata;
          end
        end
        APB_RESP: begin
          apb_state_q <= APB_IDLE;
          pready_q    <= 1'b0;
          pslverr_q   <= 1'b0;
        end
        default: apb_state_q <= APB_IDLE;
      endcase
    end
  end

  assign apb_prdata  = prdata_q;
  assign apb_pready  = pready_q;
  assign apb_pslverr = pslverr_q;

  // WRITE STROBES
  logic write_ctrl;
  logic write_mode0;
  logic write_mode1;
  logic write_freeze;
  logic write_override;
  logic write_tbl_sel;
  logic write_tbl_addr;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_lambda;
  logic write_update_period;
  logic write_eps;
  logic write_floor;
  logic write_fc_fs;
  logic write_scan_ctrl;
  logic write_scan_base;
  logic write_dump_ctrl;
  logic write_wdump_base;
  logic write_sdump_base;
  logic write_job_status;
  logic [31:0] write_mask;  // pstrb spread over the data bits

  assign write_ctrl = reg_write && (word == ADDR_CTRL);
  assign write_mode0 = reg_write && (word == ADDR_MODE0);
  assign write_mode1 = reg_write && (word == ADDR_MODE1);
  assign write_freeze = reg_write && (word == ADDR_FREEZE);
  assign write_override = reg_write && (word == ADDR_OVERRIDE);
  assign write_tbl_sel = reg_write && (word == ADDR_TBL_SEL);
  assign write_tbl_addr = reg_write && (word == ADDR_TBL_ADDR);
  assign write_irq_status = reg_write && (word == ADDR_IRQ_STATUS);
  assign write_irq_enable = reg_write && (word == ADDR_IRQ_ENABLE);
  assign write_lambda = reg_write && (word == ADDR_LAMBDA);
  assign write_update_period = reg_write && (word == ADDR_UPDATE_PERIOD);
  assign write_eps = reg_write && (word == ADDR_EPS);
  assign write_floor = reg_write && (word == ADDR_S_FLOOR);
  assign write_fc_fs = reg_write && (word == ADDR_FC_FS);
  assign write_scan_ctrl = reg_write && (word == ADDR_SCAN_CTRL);
  assign write_scan_base = reg_write && (word == ADDR_SCAN_BASE);
  assign write_dump_ctrl = reg_write && (word == ADDR_DUMP_CTRL);
  assign write_wdump_base = reg_write && (word == ADDR_WDUMP_BASE);
  assign write_sdump_base = reg_write && (word == ADDR_SDUMP_BASE);
  assign write_job_status = reg_write && (word == ADDR_JOB_STATUS);

  always_comb begin
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      write_mask[bit_index] = apb_pstrb[bit_index/8];
    end
  end

  assign regs_wcommit = reg_write && (word == ADDR_WCOMMIT);
  assign regs_wcommit_mask = apb_pwdata[BEAM_MAX-1:0];

  // Clearing ENABLE runs the same drain and clear as SOFT_RESET.
  assign regs_srst_start = write_ctrl && apb_pstrb[0] &&
      (apb_pwdata[1] || (enable_q && !apb_pwdata[0]));

  // NEXT TABLE ADDRESS
  logic [TBL_AW-1:0] tbl_addr_inc;
  logic [TBL_AW-1:0] tbl_addr_next;

  assign tbl_addr_inc = tbl_addr_q + TBL_AW'(1);
  assign tbl_addr_next = (tbl_sel_q == 3'(TBL_STATE)) ? tbl_addr_inc :
      ((tbl_addr_q & ~TBL_FIELD_MASK) | (tbl_addr_inc & TBL_FIELD_MASK));

  // CONTROL AND SHADOW REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      train_enable_q <= 1'b0;
      lambda_q <= LAMBDA_RESET;
      update_period_q <= '0;
      eps_q <= EPS_RESET;
      floor_q <= FLOOR_RESET;
      fc_fs_q <= '0;
      scan_sum_q <= 1'b0;
      scan_last_dir_q <= '0;
      scan_period_q <= '0;
      scan_base_q <= '0;
      wdump_enable_q <= 1'b0;
      wdump_base_q <= '0;
      sdump_base_q <= '0;
      shadow_q <= '{
          train_en: 1'b0,
          r_decim: PERIOD_W'(1),
          p_period: PERIOD_W'(1),
          m_beams: MCNT_W'(1),
          k_log2: KLOG_W'(KLOG_MIN),
          n_elem: NCNT_W'(4),
          tbl_sel: 1'b0
      };
      shadow_n_field_q <= MODE_N_FIELD_W'(4);
      shadow_m_field_q <= MODE_M_FIELD_W'(1);
      freeze_q <= '0;
      override_q <= '1;
      tbl_sel_q <= '0;
      tbl_addr_q <= '0;
      irq_enable_q <= '0;
    end else begin
      if (write_ctrl && apb_pstrb[0]) begin
        enable_q <= apb_pwdata[0];
        train_enable_q <= apb_pwdata[2];
      end

      if (write_lambda) begin
        lambda_q <= (lambda_q & ~write_mask[LAMBDA_W-1:0]) |
            (apb_pwdata[LAMBDA_W-1:0] & write_mask[LAMBDA_W-1:0]);
      end

      if (write_update_period) begin
        update_period_q <= (update_period_q & ~write_mask[UPD_W-1:0]) |
            (apb_pwdata[UPD_W-1:0] & write_mask[UPD_W-1:0]);
      end

      if (write_eps) begin
        eps_q <= eps_written;
      end

      if (write_floor) begin
        floor_q <= (floor_q & ~write_mask[FLOOR_W-1:0]) |
            (apb_pwdata[FLOOR_W-1:0] & write_mask[FLOOR_W-1:0]);
      end

      if (write_fc_fs) begin
        fc_fs_q <= (fc_fs_q & ~write_mask[FCFS_W-1:0]) |
            (apb_pwdata[FCFS_W-1:0] & write_mask[FCFS_W-1:0]);
      end

      if (write_scan_ctrl) begin
        if (apb_pstrb[0]) scan_sum_q <= apb_pwdata[1];
        if (apb_pstrb[1]) scan_last_dir_q <= DIR_W'(apb_pwdata[15:8]);
        if (apb_pstrb[2]) scan_period_q <= SCN_PERIOD_W'(apb_pwdata[23:16]);
      end

      if (write_scan_base) begin
        scan_base_q <= (scan_base_q & ~write_mask[31:BASE_LSB]) |
            (apb_pwdata[31:BASE_LSB] & write_mask[31:BASE_LSB]);
      end

      if (write_dump_ctrl && apb_pstrb[0]) begin
        wdump_enable_q <= apb_pwdata[0];
      end

      if (write_wdump_base) begin
        wdump_base_q <= (wdump_base_q & ~write_mask[31:BASE_LSB]) |
            (apb_pwdata[31:BASE_LSB] & write_mask[31:BASE_LSB]);
      end

      if (write_sdump_base) begin
        sdump_base_q <= (sdump_base_q & ~write_mask[31:BASE_LSB]) |
            (apb_pwdata[31:BASE_LSB] & write_mask[31:BASE_LSB]);
      end

      if (write_mode0) begin
        if (apb_pstrb[0]) shadow_q.n_elem <= NCNT_W'(apb_pwdata[4:0]);
        if (apb_pstrb[0]) shadow_n_field_q <= apb_pwdata[4:0];
        if (apb_pstrb[1]) shadow_q.k_log2 <= apb_pwdata[10:8];
        if (apb_pstrb[2]) shadow_q.m_beams <= MCNT_W'(apb_pwdata[19:16]);
        if (apb_pstrb[2]) shadow_m_field_q <= apb_pwdata[19:16];
        if (apb_pstrb[3]) shadow_q.train_en <= apb_pwdata[24];
      end

      if (write_mode1) begin
        if (apb_pstrb[0]) shadow_q.p_period[7:0] <= apb_pwdata[7:0];
        if (apb_pstrb[1]) shadow_q.p_period[12:8] <= apb_pwdata[12:8];
        if (apb_pstrb[2]) shadow_q.r_decim[7:0] <= apb_pwdata[23:16];
        if (apb_pstrb[3]) shadow_q.r_decim[12:8] <= apb_pwdata[28:24];
      end

      if (write_freeze && apb_pstrb[0]) begin
        freeze_q <= BEAM_MAX'(apb_pwdata[7:0]);
      end

      if (write_override && apb_pstrb[0]) begin
        override_q <= BEAM_MAX'(apb_pwdata[7:0]);
      end

      if (write_tbl_sel && apb_pstrb[0]) begin
        tbl_sel_q <= apb_pwdata[2:0];
      end

      // Every TBL_DATA access advances the address, an erroring one too. A
      // host stream keeps its address sequence and the failed entry is the
      // one below TBL_ADDR.
      if (access_end && acc_table_q) begin
        tbl_addr_q <= tbl_addr_next;
      end else if (write_tbl_addr) begin
        tbl_addr_q <= (tbl_addr_q & ~write_mask[TBL_AW-1:0]) |
            (apb_pwdata[TBL_AW-1:0] & write_mask[TBL_AW-1:0]);
      end

      if (write_irq_enable) begin
        irq_enable_q <= ((irq_enable_q & ~write_mask[IRQ_W-1:0]) |
                         (apb_pwdata[IRQ_W-1:0] & write_mask[IRQ_W-1:0])) & IRQ_BUILT;
      end
    end
  end

  assign regs_shadow_mode = shadow_q;
  assign regs_shadow_n_field = shadow_n_field_q;
  assign regs_shadow_m_field = shadow_m_field_q;
  assign regs_freeze = freeze_q;
  assign regs_override = override_q;
  assign regs_enable = (write_ctrl && apb_pstrb[0]) ? apb_pwdata[0] : enable_q;
  assign regs_train_enable = train_enable_q;
  assign regs_lambda = lambda_q;
  assign regs_update_period = update_period_q;
  assign regs_eps = eps_q;
  assign regs_floor = floor_q;
  assign regs_fc_fs = fc_fs_q;
  assign regs_scan_sum = scan_sum_q;
  assign regs_scan_last_dir = scan_last_dir_q;
  assign regs_scan_period = scan_period_q;
  assign regs_scan_period_change = write_scan_ctrl && apb_pstrb[2] &&
      (SCN_PERIOD_W'(apb_pwdata[23:16]) != scan_period_q);
  assign regs_scan_base = scan_base_q;
  assign regs_wdump_enable = wdump_enable_q;
  assign regs_wdump_base = wdump_base_q;
  assign regs_sdump_base = sdump_base_q;

  // The writer keeps the sticky AXI_ERROR flag, and a 1 written to bit 2 clears it.
  logic axw_error_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axw_error_clear_q <= 1'b0;
    end else begin
      axw_error_clear_q <= write_job_status && apb_pstrb[0] && apb_pwdata[2];
    end
  end

  assign regs_axw_error_clear = axw_error_clear_q;

  // INTERRUPTS
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_CFG_REJECT] = core_cfg_reject || regs_reject;
    irq_set[IRQ_SYNC_ERR] = ing_ctrl_sync_err;
    irq_set[IRQ_EGRESS_DROP] = |egr_ctrl_drop;
    irq_set[IRQ_MODE_DONE] = core_mode_done;
    irq_set[IRQ_COMMIT_DONE] = wst_ctrl_commit_seen;
    irq_set[IRQ_SRST_DONE] = core_srst_done;
    irq_set[IRQ_REFRESH_DONE] = job_done;
    irq_set[IRQ_REFRESH_SKIP] = job_skip;
    irq_set[IRQ_TRAIN_SKIP] = trn_ctrl_skip;
    irq_set[IRQ_SCAN_DONE] = core_scan_done;
    irq_set[IRQ_AXI_ERROR] = axw_ctrl_error_irq;
    irq_set[IRQ_SCAN_ERROR] = core_scan_error;
    irq_set[IRQ_DUMP_DONE] = core_dump_done;
    irq_clear = write_irq_status ? (apb_pwdata[IRQ_W-1:0] & write_mask[IRQ_W-1:0]) : '0;
  end

  // A new event wins over a clear in the same clock and is not lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // EVENT COUNTERS
  logic [CNT_NUM-1:0][STEP_W-1:0] cnt_step;
  logic [CNT_NUM-1:0] cnt_clear;

  always_comb begin
    cnt_step = '0;
    cnt_step[CNT_SYNC_ERR] = STEP_W'(ing_ctrl_sync_err);
    cnt_step[CNT_IN_FRAME] = STEP_W'(ing_ctrl_frame);
    cnt_step[CNT_OUT_FRAME] = STEP_W'(egr_ctrl_sof);
    for (int lane = 0; lane < LANES; lane++) begin
      cnt_step[CNT_DROP+lane] = STEP_W'(egr_ctrl_drop[lane]);
    end
    cnt_step[CNT_TRAIN_SKIP] = STEP_W'(trn_ctrl_skip);
    for (int chain = 0; chain < CHAINS; chain++) begin
      cnt_step[CNT_TRAIN_ROW] += STEP_W'(sgr_ctrl_row[chain]);
    end
    cnt_step[CNT_REFRESH_SKIP] = STEP_W'(job_skip);
    cnt_step[CNT_REFRESH] = STEP_W'(job_done);
    cnt_step[CNT_SCAN] = STEP_W'(core_scan_done);

    cnt_clear[CNT_SYNC_ERR] = reg_write && (word == ADDR_SYNC_ERR_CNT);
    cnt_clear[CNT_IN_FRAME] = reg_write && (word == ADDR_IN_FRAME_CNT);
    cnt_clear[CNT_OUT_FRAME] = reg_write && (word == ADDR_OUT_FRAME_CNT);
    for (int lane = 0; lane < LANES; lane++) begin
      cnt_clear[CNT_DROP+lane] = reg_write && (word == ADDR_DROP_CNT + WORD_W'(lane));
    end
    cnt_clear[CNT_TRAIN_SKIP] = reg_write && (word == ADDR_TRAIN_SKIP_CNT);
    cnt_clear[CNT_TRAIN_ROW] = reg_write && (word == ADDR_TRAIN_ROW_CNT);
    cnt_clear[CNT_REFRESH_SKIP] = reg_write && (word == ADDR_REFRESH_SKIP_CNT);
    cnt_clear[CNT_REFRESH] = reg_write && (word == ADDR_REFRESH_CNT);
    cnt_clear[CNT_SCAN] = reg_write && (word == ADDR_SCAN_CNT);
  end

  // Events in the clearing clock count from zero. The carry out of the sum
  // saturates the counter.
  logic [CNT_NUM-1:0][CNT_W-1:0] cnt_next;
  logic [CNT_NUM-1:0] cnt_load;

  always_comb begin
    for (int idx = 0; idx < CNT_NUM; idx++) begin
      logic [CNT_W-1:0] base;
      logic [  CNT_W:0] sum;
      base = cnt_clear[idx] ? '0 : cnt_q[idx];
      sum = {1'b0, base} + (CNT_W + 1)'(cnt_step[idx]);
      cnt_next[idx] = sum[CNT_W] ? '1 : sum[CNT_W-1:0];
      cnt_load[idx] = cnt_clear[idx] || (cnt_step[idx] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q <= '0;
    end else begin
      for (int idx = 0; idx < CNT_NUM; idx++) begin
        if (cnt_load[idx]) begin
          cnt_q[idx] <= cnt_next[idx];
        end
      end
    end
  end

endmodule
