// Credits of the scan unit when it shows idle to control.
module ib_scn_idle_fv
  import ib_pkg::*;
  import ib_sgr_pkg::*;
  import ib_axw_pkg::*;
#(
    parameter bit ERROR_FV = 1'b0,  // the writer may end a job with an error
    parameter bit CLEAR_FV = 1'b0   // aborts may clear the unit
) (
    input logic clk,

    // FREE CHOICES
    input logic                     free_start,
    input logic                     free_two,
    input logic                     free_sum,
    input logic        [JOB_AW-1:0] free_base,
    input logic                     free_valid,
    input logic                     free_dir,
    input logic        [       3:0] free_bin,
    input ib_scn_res_t              free_res,
    input logic                     free_req_ready,
    input logic                     free_data_ready,
    input logic                     free_done,
    input logic                     free_error,
    input logic                     free_clear
);

  localparam int unsigned BINS = 16;
  localparam int unsigned OWED_W = $clog2(SCN_CREDITS + 2);

  // RESET
  // The proof starts from this initial value, as nothing above the harness
  // can reset it.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT

  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = !start_q;

  // CONTROL
  // Scans of K = 16 and one or two directions start while the unit is idle.
  logic ctrl_scn_start;
  ib_scn_cfg_t ctrl_scn_cfg;
  logic ctrl_job_clear;
  logic scn_ctrl_busy;
  logic two_q;

  assign ctrl_job_clear = CLEAR_FV && free_clear;
  assign ctrl_scn_start = rst_n && free_start && !scn_ctrl_busy && !ctrl_job_clear;
  assign ctrl_scn_cfg = '{
          k_log2: KLOG_W'(KLOG_MIN),
          last_dir: DIR_W'(free_two),
          sum_bins: free_sum,
          base: free_base
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      two_q <= 1'b0;
    end else if (ctrl_scn_start) begin
      two_q <= free_two;
    end
  end

  // SOLVER
  // Every bin of every direction is handed over at most once a scan, and
  // never beyond the credits. The solver of the last scan is idle in the
  // clock of a start.
  logic [1:0][BINS-1:0] sent_q;
  logic [OWED_W-1:0] owed_q;
  logic slv_scn_valid;
  logic scn_slv_credit;
  ib_scn_res_t slv_scn_res;

  assign slv_scn_valid = free_valid && !ctrl_scn_start && !sent_q[free_dir][free_bin]
      && (two_q || !free_dir) && 32'(owed_q) < SCN_CREDITS;

  always_comb begin
    slv_scn_res = free_res;
    slv_scn_res.dir = DIR_W'(free_dir);
    slv_scn_res.bin = BIN_W'(free_bin);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_scn_start) begin
      sent_q <= '0;
    end else if (slv_scn_valid) begin
      sent_q[free_dir][free_bin] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OWED_W'(slv_scn_valid) - OWED_W'(scn_slv_credit);
    end
  end

  // WRITER
  logic scn_dmp_req_valid;
  ib_axw_job_t scn_dmp_req;
  logic scn_dmp_data_valid;
  logic dmp_scn_req_ready;
  logic dmp_scn_data_ready;
  logic dmp_scn_done;
  logic job_q;
  logic [AXW_LEN_W-1:0] left_q;

  assign dmp_scn_req_ready = !job_q && free_req_ready;
  assign dmp_scn_data_ready = job_q && left_q != '0 && free_data_ready;
  assign dmp_scn_done = job_q && (left_q == '0 || ERROR_FV && free_error) && free_done;

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_job_clear) begin
      job_q  <= 1'b0;
      left_q <= '0;
    end else if (scn_dmp_req_valid && dmp_scn_req_ready) begin
      job_q  <= 1'b1;
      left_q <= scn_dmp_req.beats;
    end else if (dmp_scn_done) begin
      job_q <= 1'b0;
    end else if (scn_dmp_data_valid && dmp_scn_data_ready) begin
      left_q <= left_q - AXW_LEN_W'(1);
    end
  end

  // UNIT
  // verilator lint_off UNUSEDSIGNAL
  logic scn_ctrl_done;
  logic scn_ctrl_error;
  logic [AXI_DATA_W-1:0] scn_dmp_data;
  // verilator lint_on UNUSEDSIGNAL

  ib_scn u_scn (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_scn_start(ctrl_scn_start),
      .ctrl_scn_cfg(ctrl_scn_cfg),
      .ctrl_job_clear(ctrl_job_clear),
      .ctrl_dp_clear(1'b0),
      .scn_ctrl_busy(scn_ctrl_busy),
      .scn_ctrl_done(scn_ctrl_done),
      .scn_ctrl_error(scn_ctrl_error),
      .slv_scn_valid(slv_scn_valid),
      .slv_scn_res(slv_scn_res),
      .scn_slv_credit(scn_slv_credit),
      .scn_dmp_req_valid(scn_dmp_req_valid),
      .dmp_scn_req_ready(dmp_scn_req_ready),
      .scn_dmp_req(scn_dmp_req),
      .scn_dmp_data_valid(scn_dmp_data_valid),
      .dmp_scn_data_ready(dmp_scn_data_ready),
      .scn_dmp_data(scn_dmp_data),
      .dmp_scn_done(dmp_scn_done),
      .dmp_scn_error(ERROR_FV && free_error)
  );

  // IDLE WITH EVERY CREDIT BACK
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_idle_owed : assert (scn_ctrl_busy || owed_q == '0);
    end
  end

  // HELPER STATE
  // Every full slot holds a result that was sent, and the result at the
  // input of the unit was sent and has its slot free. The consume pointer
  // has passed only slots that were sent and are empty.
  logic [OWED_W-1:0] held;
  logic slots_sent;
  logic passed_sent;
  logic in_free;
  logic in_ahead;
  logic in_sent;
  logic [5:0] sent_count;
  logic [5:0] stored_count;

  function automatic logic passed(input logic side, input logic [3:0] bin);
    return u_scn.tx_end_q || side < u_scn.tx_side_q
        || (side == u_scn.tx_side_q && bin < u_scn.tx_bin_q);
  endfunction

  always_comb begin
    held = OWED_W'(u_scn.in_valid_q) + OWED_W'(u_scn.pending_q) + OWED_W'(u_scn.credit_q);
    for (int slot = 0; slot < SCN_CREDITS; slot++) held = held + OWED_W'(u_scn.full_q[slot]);
  end

  always_comb begin
    slots_sent  = 1'b1;
    passed_sent = 1'b1;
    for (int bin = 0; bin < BINS; bin++) begin
      for (int side = 0; side < 2; side++) begin
        if (u_scn.full_q[side*BINS+bin] && !sent_q[two_q?side : 0][bin]) slots_sent = 1'b0;
        if ((two_q || side == 0) && passed(
                1'(side), 4'(bin)
            ) && (!sent_q[side][bin] || u_scn.full_q[side*BINS+bin])) begin
          passed_sent = 1'b0;
        end
      end
    end
  end

  always_comb begin
    sent_count = '0;
    for (int bin = 0; bin < BINS; bin++) begin
      sent_count = sent_count + 6'(sent_q[0][bin]) + 6'(two_q && sent_q[1][bin]);
    end
  end

  assign stored_count = 6'(u_scn.rx_count_q) + 6'(u_scn.rx_flip_q) * 6'(BINS)
      + 6'(u_scn.in_valid_q);
  assign in_sent = sent_q[u_scn.in_res_q.dir_odd][u_scn.in_res_q.group_bin];
  assign in_free = !u_scn.in_valid_q || !u_scn.active_q
      || (in_sent && !u_scn.full_q[u_scn.store_slot]);
  assign in_ahead = !u_scn.in_valid_q || !u_scn.active_q || !passed(
      u_scn.store_slot[4], u_scn.store_slot[3:0]
  );

  // HELPER INVARIANTS
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_held : assert (owed_q == held);
      a_idle_empty : assert (u_scn.active_q || u_scn.full_q == '0);
      a_slots_sent : assert (slots_sent);
      a_in_free : assert (in_free);
      a_in_ahead : assert (in_ahead);
      a_passed_sent : assert (!u_scn.active_q || passed_sent);
      a_end_empty : assert (!u_scn.tx_end_q || u_scn.full_q == '0);
      a_sum_job :
      assert (!u_scn.sum_q || u_scn.job_q == 2'd0 || u_scn.job_q == 2'd3 || u_scn.tx_end_q);
      a_side : assert (two_q || !u_scn.tx_side_q || u_scn.tx_end_q);
      a_pointer :
      assert (u_scn.tx_end_q || (u_scn.tx_group_q == '0
          && u_scn.tx_dir_q == DIR_W'(u_scn.tx_side_q)
          && (u_scn.sum_q || u_scn.tx_bin_q[1:0] == '0)));
      a_counts :
      assert (!u_scn.active_q || (two_q ? stored_count[4:0] == sent_count[4:0]
          : stored_count == sent_count));
      a_rx_range : assert (32'(u_scn.rx_count_q) < (two_q ? 2 * BINS : BINS));
      a_one_side : assert (two_q || u_scn.full_q[2*BINS-1:BINS] == '0);
      a_group : assert (u_scn.group_last_q == '0);
      a_two_dirs : assert (u_scn.last_dir_q == DIR_W'(two_q) && (!two_q || !u_scn.rx_flip_q));
    end
  end

endmodule
