// Row data of the solver: loading rows and steering vectors fetched ahead of the forward rows.
module ib_slv_fetch
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    localparam int unsigned GROUPS_MAX = CBIN_MAX / SLOTS_WC,
    localparam int unsigned GROUP_W = (GROUPS_MAX > 1) ? $clog2(GROUPS_MAX) : 1
) (
    input  logic clk,
    input  logic rst_n,
    input  logic restart,  // a new refresh or scan group, before the first forward row
    input  logic active,   // requests may go out
    output logic quiet,    // no steering request unanswered

    // REFRESH
    input logic [BEAM_MAX-1:0] beams,
    input logic [NCNT_W-1:0] n_elem,
    input logic [KLOG_W-1:0] k_log2,
    input logic [GROUP_W-1:0] group_last,
    input logic [SLOT_WC_W-1:0] slot_last,

    // SCAN GROUP
    input logic scan,
    input logic [GROUP_W-1:0] scan_group,
    input logic [DIR_W-1:0] scan_first_dir,  // first step not yet offered
    input logic [SLOT_WC_W-1:0] scan_first_slot,
    input logic [DIR_W-1:0] scan_last_dir,

    // OFFERS AND TAKES
    output logic              forward_ready_next,  // the next forward row is in, unless restarted
    input  logic              forward_step,        // both chains took a forward row
    input  logic [CHAINS-1:0] take,
    input  logic              take_load,           // the rows taken are loading rows
    input  logic [NCNT_W-1:0] take_pivot,

    // ROW READS OF THE ARRAY
    input  logic      [CHAINS-1:0]             rd_en,
    input  logic      [CHAINS-1:0][ELEM_W-1:0] rd_elem,
    output ib_sgr_x_t [CHAINS-1:0]             rd_data,

    // STEERING
    output logic                     slv_stg_req_valid,
    output ib_stg_req_t              slv_stg_req,
    input  logic                     stg_slv_valid,
    input  ib_stg_t     [CHAINS-1:0] stg_slv_a
);

  localparam int unsigned FETCH_W = GROUP_W + SLOT_WC_W + DIR_W + 1;
  localparam int unsigned PENDING_W = $clog2(STG_LAT + 2);

  function automatic logic [BEAM_W-1:0] first_beam(input logic [BEAM_MAX-1:0] set);
    first_beam = '0;
    for (int beam = BEAM_MAX - 1; beam >= 0; beam--) begin
      if (set[beam]) first_beam = BEAM_W'(beam);
    end
  endfunction

  // STEERING PREFETCH
  // Forward rows are fetched in offer order into two buffers per chain. A
  // buffer is fetched again once both chains have read the row before.
  logic [FETCH_W-1:0] fetched_q;  // rows whose requests are out
  logic [FETCH_W-1:0] arrived_q;  // rows whose values are all in
  logic [FETCH_W-1:0] offered_q;  // forward rows taken by both chains
  logic [CHAINS-1:0][FETCH_W-1:0] read_q;  // forward rows a chain has read
  logic [FETCH_W-1:0] forward_total_q;  // forward rows of the refresh
  logic fetch_active;
  logic [ELEM_W-1:0] fetch_elem_q;
  logic [SLOT_WC_W-1:0] fetch_slot_q;
  logic [DIR_W-1:0] fetch_index_q;  // beam, or direction of a scan
  logic [GROUP_W-1:0] fetch_group_q;
  logic [ELEM_W-1:0] arrive_elem_q;
  logic arrive_step;
  logic [FETCH_W-1:0] arrived_step;
  logic [FETCH_W-1:0] offered_step;
  logic [CHAINS-1:0] read_inc;
  logic [CHAINS-1:0][FETCH_W-1:0] read_next;
  logic [CHAINS-1:0] rd_load_q;
  logic [FETCH_W-1:0] read_least;
  logic read_least_inc;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FETCH_W-1:0] fetch_limit_q;  // least rows read plus two, for the step proof
  /* verilator lint_on UNUSEDSIGNAL */
  logic fetch_room;
  logic below_total_q;  // fetched_q < forward_total_q
  logic below_limit_q;  // fetched_q < fetch_limit_q
  logic fetch_last_elem;
  logic arrive_last_elem;
  logic [BEAM_MAX-1:0] fetch_beams_after;
  logic [BEAM_W:0] beam_count;
  logic [FETCH_W-1:0] scan_total;
  logic [DIR_W:0] scan_dirs;
  logic [BEAM_W-1:0] fetch_beam;
  ib_stg_t [CHAINS-1:0][1:0][ELEM_MAX-1:0] steer_q;

  always_comb begin
    beam_count = '0;
    for (int beam = 0; beam < BEAM_MAX; beam++) begin
      beam_count = beam_count + (BEAM_W + 1)'(beams[beam]);
    end
  end

  // The limit is registered from the next read counts. Each count moves by at most one a clock,
  // so the least next count is the least count of the registers plus a step
  // that the late reads only pick. A restart only selects the limit at the
  // register, because the datapath clear arrives late too.
  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_read_next
    assign read_inc[chain] = rd_en[chain] && !rd_load_q[chain]
        && rd_elem[chain] == ELEM_W'(n_elem - NCNT_W'(1));
    assign read_next[chain] = restart ? '0 : read_q[chain] + FETCH_W'(read_inc[chain]);
  end

  assign read_least = (read_q[0] < read_q[1]) ? read_q[0] : read_q[1];
  assign read_least_inc = (read_q[0] < read_q[1]) ? read_inc[0]
      : (read_q[1] < read_q[0]) ? read_inc[1] : read_inc == '1;
  assign fetch_room = below_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_limit_q <= FETCH_W'(2);
    end else if (restart) begin
      fetch_limit_q <= FETCH_W'(2);
    end else begin
      fetch_limit_q <= read_least_inc ? read_least + FETCH_W'(3) : read_least + FETCH_W'(2);
    end
  end
  assign fetch_active = active && below_total_q && fetch_room;
  assign fetch_last_elem = fetch_elem_q == ELEM_W'(n_elem - NCNT_W'(1));
  assign arrive_last_elem = arrive_elem_q == ELEM_W'(n_elem - NCNT_W'(1));
  assign fetch_beam = fetch_index_q[BEAM_W-1:0];
  assign fetch_beams_after = beams & ~((BEAM_MAX'(2) << fetch_beam) - BEAM_MAX'(1));
  assign scan_dirs = (DIR_W + 1)'(scan_last_dir) - (DIR_W + 1)'(scan_first_dir) + (DIR_W + 1)'(1);
  assign scan_total = FETCH_W'(scan_dirs) * FETCH_W'({1'b0, slot_last} + 1'b1)
      - FETCH_W'(scan_first_slot);
  // The sequencer registers its offer from the next counts. Each count moves
  // by at most one a clock, so the late steps only pick one of three
  // compares of the registers. A restart is left out, because the offer
  // never follows one in the next clock.
  assign arrive_step = stg_slv_valid && arrive_last_elem;
  assign arrived_step = arrived_q + FETCH_W'(arrive_step);
  assign offered_step = offered_q + FETCH_W'(forward_step);
  assign forward_ready_next = (arrive_step == forward_step) ? arrived_q > offered_q
      : arrive_step ? arrived_q >= offered_q : arrived_q > offered_q + FETCH_W'(1);

  assign slv_stg_req_valid = fetch_active;
  assign slv_stg_req.k_log2 = k_log2;
  assign slv_stg_req.row = scan ? DROW_W'(BEAM_MAX) + DROW_W'(fetch_index_q) : DROW_W'(fetch_beam);
  assign slv_stg_req.elem = fetch_elem_q;
  assign slv_stg_req.bin = CBIN_W'({fetch_group_q, fetch_slot_q});

  always_ff @(posedge clk) begin
    if (stg_slv_valid) begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        steer_q[chain][arrived_q[0]][arrive_elem_q] <= stg_slv_a[chain];
      end
    end
  end

  // ROW READS
  // The array reads the row a chain took, element by element, TRN_RD_LAT
  // clocks before the data is due.
  logic [CHAINS-1:0][NCNT_W-1:0] rd_pivot_q;
  logic [CHAINS-1:0] rd_buffer_q;

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_read
    ib_sgr_x_t data_s1_q;
    ib_sgr_x_t data_s2_q;
    ib_stg_t   steer;

    assign steer = steer_q[chain][rd_buffer_q[chain]][rd_elem[chain]];

    always_ff @(posedge clk) begin
      if (take[chain]) begin
        rd_pivot_q[chain]  <= take_pivot;
        rd_buffer_q[chain] <= offered_q[0];
      end
      if (rd_en[chain]) begin
        if (rd_load_q[chain]) begin
          data_s1_q.re <= (NCNT_W'(rd_elem[chain]) == rd_pivot_q[chain])
              ? SGR_X_W'(1) << X_LOAD_LOG : '0;
          data_s1_q.im <= '0;
        end else begin
          data_s1_q.re <= SGR_X_W'(steer.re) <<< 2;
          data_s1_q.im <= SGR_X_W'(steer.im) <<< 2;
        end
      end
      data_s2_q <= data_s1_q;
    end

    assign rd_data[chain] = data_s2_q;
  end

  // COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_load_q <= '0;
    end else begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        if (take[chain]) rd_load_q[chain] <= take_load;
      end
    end
  end

  // The request leaves from two flags that hold the compares of the fetch
  // count with the total and the limit, formed from the next values. The
  // count moves by at most one a clock, so the late steps only pick among
  // compares of the registers, and the clear, which reaches the solver late,
  // meets the count in one gate in front of the register.
  logic [FETCH_W-1:0] fetched_kept;
  logic [FETCH_W-1:0] fetched_plus;
  logic [FETCH_W-1:0] limit_low;
  logic [FETCH_W-1:0] limit_high;
  logic [FETCH_W-1:0] restart_total;
  logic               fetch_step;
  logic               below_total_kept;
  logic               below_limit_kept;

  assign fetch_step = fetch_active && fetch_last_elem;
  assign fetched_plus = fetched_q + FETCH_W'(1);
  assign fetched_kept = fetch_step ? fetched_plus : fetched_q;
  assign limit_low = read_least + FETCH_W'(2);
  assign limit_high = read_least + FETCH_W'(3);
  assign restart_total = scan ? scan_total
      : FETCH_W'(beam_count) * FETCH_W'({group_last, slot_last} + 1'b1);

  always_comb begin
    case ({
      fetch_step, read_least_inc
    })
      2'b11:   below_limit_kept = fetched_plus < limit_high;
      2'b10:   below_limit_kept = fetched_plus < limit_low;
      2'b01:   below_limit_kept = fetched_q < limit_high;
      default: below_limit_kept = fetched_q < limit_low;
    endcase
    below_total_kept = fetch_step ? fetched_plus < forward_total_q : fetched_q < forward_total_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetched_q     <= '0;
      below_total_q <= 1'b0;
      below_limit_q <= 1'b1;
    end else begin
      fetched_q     <= fetched_kept & {FETCH_W{!restart}};
      below_total_q <= restart ? restart_total != '0 : below_total_kept;
      below_limit_q <= restart || below_limit_kept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived_q <= '0;
      offered_q <= '0;
      read_q <= '0;
      fetch_elem_q <= '0;
      arrive_elem_q <= '0;
      fetch_slot_q <= '0;
      fetch_index_q <= '0;
      fetch_group_q <= '0;
      forward_total_q <= '0;
    end else if (restart && scan) begin
      arrived_q <= '0;
      offered_q <= '0;
      read_q <= '0;
      fetch_elem_q <= '0;
      arrive_elem_q <= '0;
      fetch_slot_q <= scan_first_slot;
      fetch_index_q <= scan_first_dir;
      fetch_group_q <= scan_group;
      forward_total_q <= restart_total;
    end else if (restart) begin
      arrived_q <= '0;
      offered_q <= '0;
      read_q <= '0;
      fetch_elem_q <= '0;
      arrive_elem_q <= '0;
      fetch_slot_q <= '0;
      fetch_index_q <= DIR_W'(first_beam(beams));
      fetch_group_q <= '0;
      forward_total_q <= restart_total;
    end else begin
      if (fetch_active) begin
        fetch_elem_q <= fetch_last_elem ? '0 : fetch_elem_q + ELEM_W'(1);
        if (fetch_last_elem) begin
          if (fetch_slot_q == slot_last) begin
            fetch_slot_q <= '0;
            if (scan) begin
              fetch_index_q <= fetch_index_q + DIR_W'(1);
            end else if (fetch_beams_after == '0) begin
              fetch_index_q <= DIR_W'(first_beam(beams));
              fetch_group_q <= fetch_group_q + GROUP_W'(1);
            end else begin
              fetch_index_q <= DIR_W'(first_beam(fetch_beams_after));
            end
          end else begin
            fetch_slot_q <= fetch_slot_q + SLOT_WC_W'(1);
          end
        end
      end
      if (stg_slv_valid) begin
        arrive_elem_q <= arrive_last_elem ? '0 : arrive_elem_q + ELEM_W'(1);
      end
      arrived_q <= arrived_step;
      offered_q <= offered_step;
      read_q <= read_next;
    end
  end

  // Requests still travel through the generator after a restart, so the
  // sequencer waits for quiet before it starts another job.
  logic [PENDING_W-1:0] pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PENDING_W'(slv_stg_req_valid) - PENDING_W'(stg_slv_valid);
    end
  end

  assign quiet = pending_q == '0 && !slv_stg_req_valid;

endmodule
