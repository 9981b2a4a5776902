// Functional coverage of the top level, bound into ib_top and two array units.
module ib_top_cov
  import ib_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 PORT
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic        apb_pready,
    input logic        apb_pslverr,

    // STREAM PORTS
    input logic [LANES-1:0] rx_tvalid,
    input logic [LANES-1:0] rx_tready,
    input logic [LANES-1:0] tx_tvalid,
    input logic [LANES-1:0] tx_tready,

    // AXI4 PORT
    input logic       axi_awvalid,
    input logic       axi_awready,
    input logic [7:0] axi_awlen,
    input logic       axi_wvalid,
    input logic       axi_wready,
    input logic       axi_wlast,
    input logic       axi_bvalid,
    input logic       axi_bready,
    input logic [1:0] axi_bresp,
    input logic       irq,

    // REGISTERS AND EVENTS INSIDE ib_top
    input ib_mode_t [         1:0] mode,             // ACTIVE0/1 of both generations
    input logic                    active_gen,
    input logic                    frame_gen,        // generation of the frame entering
    input logic                    frame_enter,
    input logic                    cmd_reject,
    input logic     [         3:0] cmd_code,
    input logic                    regs_reject,
    input logic     [         3:0] regs_code,
    input logic     [         8:0] status,           // STATUS
    input logic     [         4:0] job_status,       // JOB_STATUS
    input logic     [        14:0] irq_set,          // IRQ_STATUS events
    input logic                    srst_start,
    input logic     [BEAM_MAX-1:0] eff_freeze,       // EFFECTIVE
    input logic     [BEAM_MAX-1:0] eff_override,
    input logic     [BEAM_MAX-1:0] shadow_freeze,    // FREEZE
    input logic     [BEAM_MAX-1:0] shadow_override,  // OVERRIDE
    input logic                    refresh_start,
    input logic                    boundary,
    input logic                    refresh_skip,
    input logic                    scan_start,
    input logic                    scan_host_start,
    input logic                    scan_sum,
    input logic     [   DIR_W-1:0] scan_last_dir,
    input logic                    sdump_start,
    input logic                    wdump_start,
    input logic                    train_skip,
    input logic                    tbl_start,
    input logic     [         2:0] tbl_id,
    input logic                    tbl_write,
    input logic                    tbl_refuse,
    input logic                    weight_check,     // a host weight write is checked
    input logic                    weight_range,
    input logic                    weight_owned,     // beam not overridden
    input logic                    weight_locked,
    input logic                    weight_gather,
    input logic     [   LANES-1:0] egress_drop
);

  // APB DECODE
  typedef enum int {
    ERR_ADDR_HIGH,
    ERR_UNLISTED,
    ERR_STROBE,
    ERR_MODE_PREPARED,
    ERR_TBL_AFB,
    ERR_TBL_SFB,
    ERR_TBL_CAL,
    ERR_TBL_WEIGHT,
    ERR_TBL_DELAY,
    ERR_TBL_STATE,
    ERR_TBL_NONE,
    ERR_SCAN_START,
    ERR_DUMP_STATE,
    ERR_BASE,
    ERR_OTHER
  } apb_err_e;

  logic [7:0] word_addr;
  logic apb_done;
  logic listed;
  logic [2:0] host_tbl_sel;  // TBL_SEL as written at the port
  apb_err_e apb_err;

  assign word_addr = apb_paddr[7:0] & 8'hFC;
  assign apb_done  = apb_psel && apb_penable && apb_pready;

  always_comb begin
    unique case (word_addr)
      8'h00, 8'h04, 8'h08, 8'h0C, 8'h10, 8'h14, 8'h18, 8'h1C, 8'h20, 8'h24, 8'h28, 8'h2C,
      8'h30, 8'h34, 8'h38, 8'h40, 8'h44, 8'h48, 8'h50, 8'h54, 8'h60, 8'h64, 8'h68,
      8'h70, 8'h74, 8'h78, 8'h7C, 8'h80, 8'h84, 8'h88, 8'h8C, 8'h90, 8'h94, 8'h98,
      8'h9C, 8'hA0, 8'hA4, 8'hA8, 8'hAC, 8'hB0, 8'hB4, 8'hB8, 8'hBC, 8'hC0, 8'hC4:
      listed = 1'b1;
      default: listed = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_tbl_sel <= '0;
    end else if (apb_done && apb_pwrite && !apb_pslverr && apb_paddr == 16'h0040 &&
                 apb_pstrb[0]) begin
      host_tbl_sel <= apb_pwdata[2:0];
    end
  end

  always_comb begin
    apb_err = ERR_OTHER;
    if (apb_paddr[15:8] != '0) begin
      apb_err = ERR_ADDR_HIGH;
    end else if (!listed) begin
      apb_err = ERR_UNLISTED;
    end else if (apb_pwrite && apb_pstrb != 4'hF &&
                 (word_addr == 8'h18 || word_addr == 8'h28 || word_addr == 8'h48)) begin
      apb_err = ERR_STROBE;
    end else if (apb_pwrite && (word_addr == 8'h10 || word_addr == 8'h14)) begin
      apb_err = ERR_MODE_PREPARED;
    end else if (word_addr == 8'h48) begin
      unique case (host_tbl_sel)
        3'd0: apb_err = ERR_TBL_AFB;
        3'd1: apb_err = ERR_TBL_SFB;
        3'd2: apb_err = ERR_TBL_CAL;
        3'd3: apb_err = ERR_TBL_WEIGHT;
        3'd4: apb_err = ERR_TBL_DELAY;
        3'd5: apb_err = ERR_TBL_STATE;
        default: apb_err = ERR_TBL_NONE;
      endcase
    end else if (apb_pwrite && word_addr == 8'h94) begin
      apb_err = ERR_SCAN_START;
    end else if (apb_pwrite && word_addr == 8'h9C) begin
      apb_err = ERR_DUMP_STATE;
    end else if (apb_pwrite && (word_addr == 8'h98 || word_addr == 8'hA0 || word_addr == 8'hBC))
    begin
      apb_err = ERR_BASE;
    end
  end

  // PSLVERR CAUSES AT THE PORT
  covergroup cg_apb_error @(posedge clk iff (apb_done && apb_pslverr));
    cp_cause: coverpoint apb_err {
      bins addr_high = {ERR_ADDR_HIGH};
      bins unlisted = {ERR_UNLISTED};
      bins strobe = {ERR_STROBE};
      bins mode_prepared = {ERR_MODE_PREPARED};
      bins tbl_afb = {ERR_TBL_AFB};
      bins tbl_sfb = {ERR_TBL_SFB};
      bins tbl_cal = {ERR_TBL_CAL};
      bins tbl_weight = {ERR_TBL_WEIGHT};
      bins tbl_delay = {ERR_TBL_DELAY};
      bins tbl_state = {ERR_TBL_STATE};
      bins tbl_none = {ERR_TBL_NONE};
      bins scan_start = {ERR_SCAN_START};
      bins dump_state = {ERR_DUMP_STATE};
      bins base = {ERR_BASE};
    }
    cp_dir: coverpoint apb_pwrite {bins read = {0}; bins write = {1};}
    x_cause_dir: cross cp_cause, cp_dir;
  endgroup

  // TABLE ACCESSES REFUSED BY CONTROL
  // Sampled in the setup phase of every TBL_DATA access with full strobes,
  // because control raises tbl_start only for the accesses it forwards.
  logic tbl_access;

  assign tbl_access = apb_psel && !apb_penable && apb_paddr[15:8] == '0 && word_addr == 8'h48 &&
      !(apb_pwrite && apb_pstrb != 4'hF);

  covergroup cg_table @(posedge clk iff tbl_access);
    cp_table: coverpoint tbl_id {
      bins afb = {0};
      bins sfb = {1};
      bins cal = {2};
      bins weight = {3};
      bins delay = {4};
      bins state = {5};
      bins none = {[6 : 7]};
    }
    cp_refused: coverpoint tbl_refuse {bins taken = {0}; bins refused = {1};}
    cp_dir: coverpoint apb_pwrite {bins read = {0}; bins write = {1};}
    x_table_refused: cross cp_table, cp_refused;
    x_table_dir: cross cp_table, cp_dir;
  endgroup

  // HOST WEIGHT WRITE CHECKS IN THE WEIGHT STORE
  covergroup cg_weight_write @(posedge clk iff weight_check);
    cp_range: coverpoint weight_range {bins outside = {1};}
    cp_owned: coverpoint weight_owned {bins not_overridden = {1};}
    cp_locked: coverpoint weight_locked {bins locked = {1};}
    cp_gather: coverpoint weight_gather {bins layout_copy = {1};}
    cp_taken: coverpoint (!weight_range && !weight_owned && !weight_locked && !weight_gather) {
      bins taken = {1};
    }
  endgroup

  // CONFIGURATION CHECKER REASONS
  covergroup cg_reject_cmd @(posedge clk iff cmd_reject);
    cp_code: coverpoint cmd_code {
      bins n_range = {1};
      bins k_range = {2};
      bins m_range = {3};
      bins p_range = {4};
      bins r_range = {5};
      bins lane_rate = {6};
      bins mac_rule = {7};
      bins weights = {8};
      bins state_entries = {9};
      bins row_rate = {10};
      bins in_flight = {11};
    }
  endgroup

  covergroup cg_reject_reg @(posedge clk iff regs_reject);
    cp_code: coverpoint regs_code {bins base = {12}; bins job = {13};}
  endgroup

  // MODES THAT CARRY FRAMES
  ib_mode_t frame_mode;

  assign frame_mode = mode[frame_gen];

  covergroup cg_mode @(posedge clk iff frame_enter);
    cp_n: coverpoint frame_mode.n_elem {
      bins n2 = {2};
      bins n3 = {3};
      bins n4 = {4};
      bins n5 = {5};
      bins n6 = {6};
      bins n7 = {7};
      bins n8 = {8};
      bins n9 = {9};
      bins n10 = {10};
      bins n11 = {11};
      bins n12 = {12};
      bins n13 = {13};
      bins n14 = {14};
      bins n15 = {15};
      bins n16 = {16};
    }
    cp_k: coverpoint frame_mode.k_log2 {
      bins k16 = {4}; bins k32 = {5}; bins k64 = {6}; bins k128 = {7};
    }
    cp_m: coverpoint frame_mode.m_beams {
      bins m1 = {1};
      bins m2 = {2};
      bins m3 = {3};
      bins m4 = {4};
      bins m5 = {5};
      bins m6 = {6};
      bins m7 = {7};
      bins m8 = {8};
    }
    cp_p: coverpoint frame_mode.p_period {
      bins p1 = {1};
      bins p2 = {2};
      bins p3 = {3};
      bins p4 = {4};
      bins p5_16 = {[5 : 16]};
      bins p17_4095 = {[17 : 4095]};
      bins p4096 = {4096};
    }
    cp_r: coverpoint frame_mode.r_decim {
      bins r1 = {1}; bins r2_4095 = {[2 : 4095]}; bins r4096 = {4096};
    }
    cp_train: coverpoint frame_mode.train_en {bins off = {0}; bins on = {1};}
    x_n_k: cross cp_n, cp_k;
    x_n_m: cross cp_n, cp_m;
    x_n_p: cross cp_n, cp_p;
    x_k_m: cross cp_k, cp_m;
    x_m_p: cross cp_m, cp_p;
    x_n_train: cross cp_n, cp_train;
    x_k_train: cross cp_k, cp_train;
    x_r_train: cross cp_r, cp_train;
  endgroup

  // MODE COMMANDS AT THE APB PORT
  // The command, the shadow and the active mode are followed at the APB
  // port, and acceptance is judged from STATUS in the clock after the
  // MODE_CMD write completes.
  typedef struct packed {
    logic        train;
    logic [12:0] r;
    logic [12:0] p;
    logic [3:0]  m;
    logic [2:0]  k_log2;
    logic [4:0]  n;
    logic        tbl_sel;
  } port_mode_t;

  localparam int unsigned TRAFFIC_CLOCKS = 256;  // input gap that still counts as traffic

  ib_mode_t old_mode;

  assign old_mode = mode[active_gen];

  logic apb_write_done;
  logic cmd_write_setup;
  logic cmd_write_done;
  logic cmd_done_q;
  logic cmd_taken;
  logic [2:0] cmd_bits_q;
  logic [8:0] status_at_cmd_q;
  logic [4:0] jobs_at_cmd_q;
  logic traffic_at_cmd_q;
  logic [31:0] shadow0_q;
  logic [31:0] shadow1_q;
  port_mode_t shadow_mode;
  port_mode_t active_q;
  port_mode_t change_old_q;
  port_mode_t change_new_q;
  logic [4:0] change_jobs_q;
  logic change_traffic_q;
  logic rx_active_q;
  int unsigned rx_idle_q;  // clocks since the last input beat
  logic rx_traffic;

  assign apb_write_done = apb_done && apb_pwrite && !apb_pslverr;
  assign cmd_write_setup = apb_psel && !apb_penable && apb_pwrite && apb_paddr[15:8] == '0 &&
      word_addr == 8'h18;
  assign cmd_write_done = apb_write_done && apb_paddr[15:8] == '0 && word_addr == 8'h18;

  assign shadow_mode = '{
          train: shadow0_q[24],
          r: shadow1_q[28:16],
          p: shadow1_q[12:0],
          m: shadow0_q[19:16],
          k_log2: shadow0_q[10:8],
          n: shadow0_q[4:0],
          tbl_sel: active_q.tbl_sel ^ cmd_bits_q[2]
      };

  assign rx_traffic = rx_idle_q < TRAFFIC_CLOCKS + 2 * int'(active_q.p);

  // A PREPARE alone is refused while prepared, and every command while a
  // change is in flight or a soft reset drains.
  assign cmd_taken = cmd_done_q && (cmd_bits_q[1:0] != 2'b00) && status[1] &&
      !status_at_cmd_q[0] && !status_at_cmd_q[2] &&
      !(cmd_bits_q[1:0] == 2'b01 && status_at_cmd_q[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_done_q <= 1'b0;
      cmd_bits_q <= '0;
      status_at_cmd_q <= '0;
      jobs_at_cmd_q <= '0;
      traffic_at_cmd_q <= 1'b0;
      shadow0_q <= 32'h0001_0404;
      shadow1_q <= 32'h0001_0001;
      active_q <= '{
          train: 1'b0,
          r: 13'd1,
          p: 13'd1,
          m: 4'd1,
          k_log2: 3'd4,
          n: 5'd4,
          tbl_sel: 1'b0
      };
      change_old_q <= '0;
      change_new_q <= '0;
      change_jobs_q <= '0;
      change_traffic_q <= 1'b0;
      rx_active_q <= 1'b0;
      rx_idle_q <= '1;
    end else begin
      rx_active_q <= |(rx_tvalid & rx_tready);
      if (|(rx_tvalid & rx_tready)) begin
        rx_idle_q <= 0;
      end else if (rx_idle_q != '1) begin
        rx_idle_q <= rx_idle_q + 1;
      end

      // Shadow mode, per byte
      if (apb_write_done && apb_paddr[15:8] == '0 && word_addr == 8'h10) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (apb_pstrb[lane]) shadow0_q[8*lane+:8] <= apb_pwdata[8*lane+:8];
        end
      end
      if (apb_write_done && apb_paddr[15:8] == '0 && word_addr == 8'h14) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (apb_pstrb[lane]) shadow1_q[8*lane+:8] <= apb_pwdata[8*lane+:8];
        end
      end

      // State before the command
      if (cmd_write_setup) begin
        status_at_cmd_q <= status;
        jobs_at_cmd_q <= job_status;
        traffic_at_cmd_q <= rx_traffic;
      end
      cmd_done_q <= cmd_write_done;
      if (cmd_write_done) begin
        cmd_bits_q <= apb_pwdata[2:0];
      end

      // Change requested
      if (cmd_taken && !status_at_cmd_q[1]) begin
        change_jobs_q <= jobs_at_cmd_q;
      end else if (cmd_taken) begin
        change_jobs_q <= change_jobs_q | jobs_at_cmd_q;
      end
      if (cmd_taken && cmd_bits_q[1]) begin
        change_old_q <= active_q;
        change_new_q <= shadow_mode;
        change_traffic_q <= traffic_at_cmd_q;
        active_q <= shadow_mode;
      end
    end
  end

  covergroup cg_mode_cmd @(posedge clk iff cmd_taken);
    cp_cmd: coverpoint cmd_bits_q {
      bins prepare = {3'b001};
      bins commit = {3'b010};
      bins prepare_commit = {3'b011};
      bins commit_swap = {3'b110};
      bins prepare_commit_swap = {3'b111};
    }
    cp_prepared: coverpoint status_at_cmd_q[1] {bins idle = {0}; bins prepared = {1};}
    cp_refresh: coverpoint jobs_at_cmd_q[0] {bins during_refresh = {1};}
    cp_scan: coverpoint jobs_at_cmd_q[1] {bins during_scan = {1};}
    cp_wdump: coverpoint jobs_at_cmd_q[3] {bins during_wdump = {1};}
    cp_sdump: coverpoint jobs_at_cmd_q[4] {bins during_sdump = {1};}
    cp_train: coverpoint status_at_cmd_q[5] {bins during_training = {1};}
    cp_traffic: coverpoint traffic_at_cmd_q {bins paused = {0}; bins traffic = {1};}
    x_cmd_prepared: cross cp_cmd, cp_prepared;
  endgroup

  // The kind of change is taken at the COMMIT and counted at MODE_DONE, when
  // the new mode's first frame enters.
  covergroup cg_mode_change @(posedge clk iff irq_set[3]);
    cp_k: coverpoint int'(change_new_q.k_log2) - int'(change_old_q.k_log2) {
      bins k_down = {[-3 : -1]}; bins k_same = {0}; bins k_up = {[1 : 3]};
    }
    cp_n: coverpoint int'(change_new_q.n) - int'(change_old_q.n) {
      bins n_down = {[-14 : -1]}; bins n_same = {0}; bins n_up = {[1 : 14]};
    }
    cp_m: coverpoint int'(change_new_q.m) - int'(change_old_q.m) {
      bins m_down = {[-7 : -1]}; bins m_same = {0}; bins m_up = {[1 : 7]};
    }
    cp_p: coverpoint int'(change_new_q.p) - int'(change_old_q.p) {
      bins p_down = {[-4095 : -1]}; bins p_same = {0}; bins p_up = {[1 : 4095]};
    }
    cp_r: coverpoint change_new_q.r != change_old_q.r {bins r_change = {1};}
    cp_train: coverpoint {
      change_old_q.train, change_new_q.train
    } {
      bins train_on = {2'b01}; bins train_off = {2'b10}; bins train_kept = {2'b11};
    }
    cp_swap: coverpoint change_new_q.tbl_sel != change_old_q.tbl_sel {bins table_swap = {1};}
    cp_refresh: coverpoint change_jobs_q[0] {bins during_refresh = {1};}
    cp_scan: coverpoint change_jobs_q[1] {bins during_scan = {1};}
    cp_wdump: coverpoint change_jobs_q[3] {bins during_wdump = {1};}
    cp_sdump: coverpoint change_jobs_q[4] {bins during_sdump = {1};}
    cp_traffic: coverpoint change_traffic_q {bins paused = {0}; bins traffic = {1};}
    x_k_traffic: cross cp_k, cp_traffic;
  endgroup

  // FREEZE AND OVERRIDE DURING A REFRESH
  // One beam is looked at a clock, so a refresh of thousands of clocks
  // visits every beam many times.
  logic [BEAM_W-1:0] beam_q;
  logic [1:0] beam_owner;
  logic beam_shadow_differs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beam_q <= '0;
    end else begin
      beam_q <= beam_q + 1'b1;
    end
  end

  assign beam_owner = {eff_override[beam_q], eff_freeze[beam_q]};
  assign beam_shadow_differs = (shadow_freeze[beam_q] != eff_freeze[beam_q]) ||
      (shadow_override[beam_q] != eff_override[beam_q]);

  logic beam_in_mode;

  assign beam_in_mode = MCNT_W'(beam_q) < old_mode.m_beams;

  covergroup cg_refresh_beam @(posedge clk iff (job_status[0] && beam_in_mode));
    cp_beam: coverpoint beam_q {
      bins b0 = {0};
      bins b1 = {1};
      bins b2 = {2};
      bins b3 = {3};
      bins b4 = {4};
      bins b5 = {5};
      bins b6 = {6};
      bins b7 = {7};
    }
    cp_owner: coverpoint beam_owner {
      bins solved = {2'b00};
      bins frozen = {2'b01};
      bins overridden = {2'b10};
      bins frozen_overridden = {2'b11};
    }
    cp_shadow: coverpoint beam_shadow_differs {bins shadow_written = {1};}
    x_beam_owner: cross cp_beam, cp_owner;
  endgroup

  // JOB OVERLAPS
  logic train_busy;

  assign train_busy = status[5];

  // A host START reaches the solver two clocks after its register pulse, so
  // the pulse is held until the scan starts to tell it from a scheduled one.
  logic scan_host_pending_q;
  logic scan_from_host;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_host_pending_q <= 1'b0;
    end else if (scan_start || srst_start) begin
      scan_host_pending_q <= 1'b0;
    end else if (scan_host_start) begin
      scan_host_pending_q <= 1'b1;
    end
  end

  assign scan_from_host = scan_host_start || scan_host_pending_q;

  covergroup cg_jobs @(posedge clk);
    cp_refresh_scan: coverpoint job_status[0] && job_status[1] {bins hit = {1};}
    cp_refresh_wdump: coverpoint job_status[0] && job_status[3] {bins hit = {1};}
    cp_refresh_sdump: coverpoint job_status[0] && job_status[4] {bins hit = {1};}
    cp_scan_wdump: coverpoint job_status[1] && job_status[3] {bins hit = {1};}
    cp_scan_sdump: coverpoint job_status[1] && job_status[4] {bins hit = {1};}
    cp_wdump_sdump: coverpoint job_status[3] && job_status[4] {bins hit = {1};}
    cp_train_refresh: coverpoint train_busy && job_status[0] {bins hit = {1};}
    cp_train_scan: coverpoint train_busy && job_status[1] {bins hit = {1};}
    cp_train_sdump: coverpoint train_busy && job_status[4] {bins hit = {1};}
    cp_train_wdump: coverpoint train_busy && job_status[3] {bins hit = {1};}
    cp_refresh_start_scan: coverpoint refresh_start && job_status[1] {bins hit = {1};}
    cp_refresh_start_sdump: coverpoint refresh_start && job_status[4] {bins hit = {1};}
    cp_sdump_start_scan: coverpoint sdump_start && job_status[1] {bins hit = {1};}
    cp_skip_refresh: coverpoint refresh_skip && job_status[0] {bins hit = {1};}
    cp_skip_wdump: coverpoint refresh_skip && job_status[3] {bins hit = {1};}
    cp_skip_commit: coverpoint refresh_skip && !job_status[0] && !job_status[3] {bins hit = {1};}
    cp_scan_start: coverpoint {
      scan_start, scan_from_host
    } {
      bins scheduled = {2'b10}; bins host = {2'b11};
    }
    cp_wdump_start: coverpoint wdump_start {bins hit = {1};}
    cp_train_skip: coverpoint train_skip {bins hit = {1};}
    cp_boundary: coverpoint boundary {bins hit = {1};}
  endgroup

  covergroup cg_scan @(posedge clk iff scan_start);
    cp_sum: coverpoint scan_sum {bins per_bin = {0}; bins summed = {1};}
    cp_dirs: coverpoint scan_last_dir {bins one = {0}; bins some = {[1 : 254]}; bins all = {255};}
    cp_k: coverpoint old_mode.k_log2 {
      bins k16 = {4}; bins k32 = {5}; bins k64 = {6}; bins k128 = {7};
    }
    x_sum_k: cross cp_sum, cp_k;
  endgroup

  // SOFT RESET IN EVERY JOB STATE
  logic srst_axi_open;

  covergroup cg_soft_reset @(posedge clk iff srst_start);
    cp_refresh: coverpoint job_status[0] {bins idle = {0}; bins busy = {1};}
    cp_scan: coverpoint job_status[1] {bins idle = {0}; bins busy = {1};}
    cp_wdump: coverpoint job_status[3] {bins idle = {0}; bins busy = {1};}
    cp_sdump: coverpoint job_status[4] {bins idle = {0}; bins busy = {1};}
    cp_train: coverpoint train_busy {bins idle = {0}; bins busy = {1};}
    cp_mode: coverpoint status[1:0] {
      bins idle = {2'b00};
      bins change_in_flight = {2'b01};
      bins prepared = {2'b10};
      bins requested = {2'b11};
    }
    cp_axi: coverpoint srst_axi_open {bins burst_open = {1};}
    cp_traffic: coverpoint rx_active_q {bins traffic = {1};}
  endgroup

  // AXI4 PORT
  int   outstanding;
  logic burst_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding  <= 0;
      burst_open_q <= 1'b0;
    end else begin
      outstanding <= outstanding + int'(axi_awvalid && axi_awready) -
          int'(axi_bvalid && axi_bready);
      if (axi_wvalid && axi_wready) begin
        burst_open_q <= !axi_wlast;
      end
    end
  end

  assign srst_axi_open = burst_open_q || (outstanding != 0);

  covergroup cg_axi @(posedge clk);
    cp_aw_stall: coverpoint axi_awvalid && !axi_awready {bins hit = {1};}
    cp_w_stall: coverpoint axi_wvalid && !axi_wready {bins hit = {1};}
    cp_b_stall: coverpoint axi_bvalid && !axi_bready {bins hit = {1};}
    cp_w_early: coverpoint axi_wvalid && !burst_open_q && axi_awvalid && !axi_awready {
      bins data_before_address = {1};
    }
    cp_outstanding: coverpoint outstanding {
      bins none = {0}; bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};
    }
  endgroup

  covergroup cg_axi_burst @(posedge clk iff (axi_awvalid && axi_awready));
    cp_len: coverpoint axi_awlen {bins single = {0}; bins short = {[1 : 14]}; bins full = {15};}
  endgroup

  covergroup cg_axi_resp @(posedge clk iff (axi_bvalid && axi_bready));
    cp_resp: coverpoint axi_bresp {bins okay = {0}; bins slverr = {2}; bins decerr = {3};}
    cp_outstanding: coverpoint outstanding {bins one = {1}; bins more = {[2 : 4]};}
    x_resp_outstanding: cross cp_resp, cp_outstanding;
  endgroup

  // STREAM PORTS
  covergroup cg_streams @(posedge clk);
    cp_rx_stall: coverpoint rx_tvalid & ~rx_tready {
      bins lane0 = {4'b0001};
      bins lanes01 = {4'b0011};
      bins all = {4'b1111};
      bins other = {[1 : 15]};
    }
    cp_tx_stall0: coverpoint tx_tvalid[0] && !tx_tready[0] {bins hit = {1};}
    cp_tx_stall1: coverpoint tx_tvalid[1] && !tx_tready[1] {bins hit = {1};}
    cp_tx_stall2: coverpoint tx_tvalid[2] && !tx_tready[2] {bins hit = {1};}
    cp_tx_stall3: coverpoint tx_tvalid[3] && !tx_tready[3] {bins hit = {1};}
    cp_drop0: coverpoint egress_drop[0] {bins hit = {1};}
    cp_drop1: coverpoint egress_drop[1] {bins hit = {1};}
    cp_drop2: coverpoint egress_drop[2] {bins hit = {1};}
    cp_drop3: coverpoint egress_drop[3] {bins hit = {1};}
  endgroup

  // INTERRUPTS
  covergroup cg_irq @(posedge clk iff (irq_set != '0));
    cp_cfg_reject: coverpoint irq_set[0] {bins set = {1};}
    cp_sync_err: coverpoint irq_set[1] {bins set = {1};}
    cp_egress_drop: coverpoint irq_set[2] {bins set = {1};}
    cp_mode_done: coverpoint irq_set[3] {bins set = {1};}
    cp_commit_done: coverpoint irq_set[4] {bins set = {1};}
    cp_srst_done: coverpoint irq_set[5] {bins set = {1};}
    cp_refresh_done: coverpoint irq_set[8] {bins set = {1};}
    cp_refresh_skip: coverpoint irq_set[9] {bins set = {1};}
    cp_scan_done: coverpoint irq_set[10] {bins set = {1};}
    cp_axi_error: coverpoint irq_set[11] {bins set = {1};}
    cp_train_skip: coverpoint irq_set[12] {bins set = {1};}
    cp_scan_error: coverpoint irq_set[13] {bins set = {1};}
    cp_dump_done: coverpoint irq_set[14] {bins set = {1};}
    cp_pin: coverpoint irq {bins high = {1};}
  endgroup

  cg_apb_error cov_apb_error = new;
  cg_table cov_table = new;
  cg_weight_write cov_weight_write = new;
  cg_reject_cmd cov_reject_cmd = new;
  cg_reject_reg cov_reject_reg = new;
  cg_mode cov_mode = new;
  cg_mode_cmd cov_mode_cmd = new;
  cg_mode_change cov_mode_change = new;
  cg_refresh_beam cov_refresh_beam = new;
  cg_jobs cov_jobs = new;
  cg_scan cov_scan = new;
  cg_soft_reset cov_soft_reset = new;
  cg_axi cov_axi = new;
  cg_axi_burst cov_axi_burst = new;
  cg_axi_resp cov_axi_resp = new;
  cg_streams cov_streams = new;
  cg_irq cov_irq = new;

endmodule

// Coverage of the d = 0 cases of one PE's scalar pipeline.
module ib_sgr_pe_cov (
    input logic clk,
    input logic live,    // row reaches the weight write with g nonzero
    input logic d_zero,
    input logic x_zero
);

  covergroup cg_pe_d_zero @(posedge clk iff live);
    cp_case: coverpoint {
      d_zero, x_zero
    } {
      bins d_nonzero = {2'b00, 2'b01}; bins d_zero_absorbs = {2'b10}; bins d_zero_passes = {2'b11};
    }
  endgroup

  cg_pe_d_zero cov_pe_d_zero = new;

endmodule

// Coverage of the block exponent updates at row admission.
module ib_tst_adm_cov (
    input logic clk,
    input logic valid,
    input logic shift_down,
    input logic shift_up,
    input logic exp_max,
    input logic exp_min,
    input logic trace_sat
);

  covergroup cg_renorm @(posedge clk iff valid);
    cp_shift: coverpoint {
      shift_down, shift_up
    } {
      bins none = {2'b00}; bins up = {2'b01}; bins down = {2'b10};
    }
    cp_exp_max: coverpoint exp_max {bins saturated = {1};}
    cp_exp_min: coverpoint exp_min {bins saturated = {1};}
    cp_trace_sat: coverpoint trace_sat {bins saturated = {1};}
  endgroup

  cg_renorm cov_renorm = new;

endmodule

// BINDINGS
// Registers and events that no port shows at the clock they change are taken
// from inside ib_top.
bind ib_top ib_top_cov u_cov (
    .clk(clk),
    .rst_n(rst_sync_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_pwdata(apb_pwdata),
    .apb_pstrb(apb_pstrb),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .rx_tvalid(rx_tvalid),
    .rx_tready(rx_tready),
    .tx_tvalid(tx_tvalid),
    .tx_tready(tx_tready),
    .axi_awvalid(axi_awvalid),
    .axi_awready(axi_awready),
    .axi_awlen(axi_awlen),
    .axi_wvalid(axi_wvalid),
    .axi_wready(axi_wready),
    .axi_wlast(axi_wlast),
    .axi_bvalid(axi_bvalid),
    .axi_bready(axi_bready),
    .axi_bresp(axi_bresp),
    .irq(irq),
    .mode(ctrl_mode),
    .active_gen(u_ctrl.active_gen_q),
    .frame_gen(ing_ctrl_gen),
    .frame_enter(ing_ctrl_frame),
    .cmd_reject(u_ctrl.core_cfg_reject),
    .cmd_code(u_ctrl.cmd_code),
    .regs_reject(u_ctrl.regs_reject),
    .regs_code(u_ctrl.regs_reject_code),
    .status(u_ctrl.core_status),
    .job_status({
      u_ctrl.sdump_busy,
      u_ctrl.wdump_busy,
      u_ctrl.axw_ctrl_error,
      u_ctrl.scan_busy,
      u_ctrl.job_refresh_busy
    }),
    .irq_set(u_ctrl.u_regs.irq_set),
    .srst_start(u_ctrl.regs_srst_start),
    .eff_freeze(u_ctrl.eff_freeze_q),
    .eff_override(u_ctrl.eff_override_q),
    .shadow_freeze(u_ctrl.regs_freeze),
    .shadow_override(u_ctrl.regs_override),
    .refresh_start(ctrl_slv_start),
    .boundary(trn_ctrl_boundary),
    .refresh_skip(u_ctrl.job_skip),
    .scan_start(ctrl_slv_scan_start),
    .scan_host_start(u_ctrl.regs_scan_start),
    .scan_sum(u_ctrl.regs_scan_sum),
    .scan_last_dir(u_ctrl.regs_scan_last_dir),
    .sdump_start(ctrl_dmp_sdump_start),
    .wdump_start(ctrl_dmp_wdump_start),
    .train_skip(trn_ctrl_skip),
    .tbl_start(u_ctrl.regs_tbl_start),
    .tbl_id(u_ctrl.regs_tbl_id),
    .tbl_write(u_ctrl.regs_tbl_wr),
    .tbl_refuse(u_ctrl.core_tbl_refuse),
    .weight_check(u_wst.tbl_s2_q && u_wst.tbl_wr_s2_q),
    .weight_range(u_wst.tbl_range_err_s2_q),
    .weight_owned(!ctrl_wst_override[u_wst.tbl_beam_s2_q]),
    .weight_locked(u_wst.locked[u_wst.tbl_beam_s2_q]),
    .weight_gather(u_wst.gathering),
    .egress_drop(egr_ctrl_drop)
);

bind ib_sgr_pe_scalar ib_sgr_pe_cov u_cov (
    .clk(clk),
    .live(valid_q[ib_sgr_pkg::W_WRITE_AT] && !absorbed_q[ib_sgr_pkg::W_WRITE_AT] &&
          !frozen_q[ib_sgr_pkg::W_WRITE_AT]),
    .d_zero(shifted_zero_q[ib_sgr_pkg::W_WRITE_AT]),
    .x_zero(power_zero_q[ib_sgr_pkg::W_WRITE_AT])
);

bind ib_tst_adm ib_tst_adm_cov u_cov (
    .clk(clk),
    .valid(valid_s1_q),
    .shift_down(down_s1),
    .shift_up(up_s1),
    .exp_max(down_s1 && (grow_s1 > GROW_MAX)),
    .exp_min(up_s1 && (grow_s1 < GROW_MIN)),
    .trace_sat(up_s1 && trace_sat_s1)
);
