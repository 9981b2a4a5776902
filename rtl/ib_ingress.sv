// Input lane alignment, frame lock and column release at the snapshot period.
module ib_ingress
  import ib_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [LANES-1:0]       rx_tvalid,
    output logic [LANES-1:0]       rx_tready,
    input  logic [LANES-1:0][31:0] rx_tdata,
    input  logic [LANES-1:0]       rx_tuser,

    input ib_mode_t [1:0] ctrl_mode,
    input logic           ctrl_dp_hold,
    input logic           ctrl_dp_clear,
    input logic           ctrl_ing_mode_req,
    input logic           ctrl_ing_commit_req,

    output logic ing_ctrl_mode_ack,
    output logic ing_ctrl_commit_ack,
    output logic ing_ctrl_gen,
    output logic ing_ctrl_locked,
    output logic ing_ctrl_sync_err,
    output logic ing_ctrl_frame,

    output logic                ing_afb_valid,
    output ib_col_t             ing_afb_col,
    output ib_in_t  [LANES-1:0] ing_afb_data
);

  localparam int unsigned ALIGN_DEPTH = 8;
  localparam int unsigned COUNT_W = $clog2(ALIGN_DEPTH + 1);
  localparam int unsigned ROOM_W = $clog2(ALIGN_DEPTH);  // lane limit while locked, 0..7
  localparam int unsigned WAIT_W = PERIOD_W - 1;  // P - 1, 0..4095
  localparam int unsigned FRAME_W = $clog2(HALF_MAX * SLOTS);  // beats of a lane a frame, less one

  // Beats of the next frame that a locked lane may take, the smallest W S_l
  // of any mode on that lane. A mode change can be requested after a lane
  // has run into the frame it applies to, so the lanes must enter every frame
  // within the W of any mode it may carry.
  localparam logic [LANES-1:0][ROOM_W-1:0] AHEAD_ROOM = {
    ROOM_W'(2), ROOM_W'(2), ROOM_W'(2), ROOM_W'(3)
  };

  typedef struct packed {
    logic   user;
    ib_in_t data;
  } lane_beat_t;

  // RUN FLAGS
  // Holds tready low in reset and for one clock after it, because the FIFO
  // shows room while its count is held in reset. tready follows hold and the
  // clear a clock late, because both come from control across the block and
  // arrive too late for the port.
  logic run_q;
  logic take_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q  <= 1'b0;
      take_q <= 1'b0;
    end else begin
      run_q  <= 1'b1;
      take_q <= run_q && !ctrl_dp_hold && !ctrl_dp_clear;
    end
  end

  // REQUEST PIPELINE
  // Requests are used two flops late. A request that rises three or more
  // clocks before a frame start column leaves ingress rides that frame, and
  // a later one waits for the next frame. A taken request is ignored until
  // it has been seen low, so a level held until the ack is taken once.
  logic                                       mode_req_q1;
  logic                                       mode_req_q2;
  logic                                       mode_armed_q;
  logic                                       commit_req_q1;
  logic                                       commit_req_q2;
  logic                                       commit_armed_q;

  // GRID STATE
  logic                                       gen_q;
  logic                                       locked_q;
  logic [  SLOT_W-1:0]                        slot_q;
  logic [  PAIR_W-1:0]                        snap_q;
  logic [  WAIT_W-1:0]                        wait_q;
  logic                                       frame_odd_q;  // next frame index of the mode is odd

  // MODE SELECTION
  logic                                       at_frame_start;
  logic                                       mode_switch;
  logic                                       commit_take;
  logic [PERIOD_W-1:0]                        sel_period;
  logic [   LANES-1:0]                        lane_need;
  logic [   LANES-1:0]                        lane_active;
  logic                                       col_last;
  logic                                       snap_last;

  // LANE FIGURES OF EACH MODE BANK
  // The mode arrives late in the clock, so each bank is decoded a clock
  // ahead. A bank changes only before a request, which is used two flops late.
  logic [         1:0][ SLOTS-1:0][LANES-1:0] bank_need_q;  // lanes of each column
  logic [         1:0][SLOT_W-1:0]            bank_last_slot_q;
  logic [         1:0][PAIR_W-1:0]            bank_last_snap_q;
  logic [         1:0][ LANES-1:0][ SLOT_W:0] bank_slots_q;  // beats a snapshot
  logic [         1:0][ LANES-1:0][      3:0] bank_limit_q;  // FIFO beats a held sync may keep
  logic [         1:0][ LANES-1:0][ROOM_W-1:0] bank_room_q;  // FIFO beats a locked lane may hold

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_need_q      <= '0;
      bank_last_slot_q <= '0;
      bank_last_snap_q <= '0;
      bank_slots_q     <= '0;
      bank_limit_q     <= '0;
      bank_room_q      <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        logic [ROOM_W-1:0] window;

        // W, the snapshots a locked lane may run ahead, is the smallest search depth of the mode.
        // Both follow N alone, so a K committed between a clear and the lock searches as deep
        // as the skew that the mode before the clear allowed.
        if (slots_of(ctrl_mode[bank].n_elem) > NCNT_W'(2)) begin
          window = ROOM_W'(1);
        end else begin
          window = ROOM_W'(3);
        end

        bank_last_slot_q[bank] <= SLOT_W'(slots_of(ctrl_mode[bank].n_elem) - NCNT_W'(1));
        bank_last_snap_q[bank] <= PAIR_W'((BIN_W'(1) << (ctrl_mode[bank].k_log2 - KLOG_W'(1)))
            - BIN_W'(1));
        for (int column = 0; column < SLOTS; column++) begin
          bank_need_q[bank][column] <= lanes_of(ctrl_mode[bank].n_elem, SLOT_W'(column));
        end
        for (int lane = 0; lane < LANES; lane++) begin
          logic [SLOT_W:0] slots;
          slots = '0;
          for (int column = 0; column < SLOTS; column++) begin
            slots = slots + (SLOT_W + 1)'(lanes_of(ctrl_mode[bank].n_elem, SLOT_W'(column)) [lane]);
          end
          bank_slots_q[bank][lane] <= slots;

          // whole snapshots within the FIFO and a quarter of the shortest frame
          if (slots == (SLOT_W + 1)'(1)) begin
            bank_limit_q[bank][lane] <= 4'd4;
          end else if (slots == (SLOT_W + 1)'(3)) begin
            bank_limit_q[bank][lane] <= 4'd6;
          end else begin
            bank_limit_q[bank][lane] <= 4'(ALIGN_DEPTH);
          end

          bank_room_q[bank][lane] <= window * ROOM_W'(slots);
        end
      end
    end
  end

  assign at_frame_start = snap_q == '0 && slot_q == '0;
  assign mode_switch    = at_frame_start && mode_req_q2 && mode_armed_q;
  assign commit_take    = at_frame_start && commit_req_q2 && commit_armed_q;
  assign sel_period     = ctrl_mode[gen_q^mode_switch].p_period;
  assign lane_need      = bank_need_q[gen_q^mode_switch][slot_q];
  assign lane_active    = bank_need_q[gen_q^mode_switch][0];
  assign col_last       = slot_q == bank_last_slot_q[gen_q^mode_switch];
  assign snap_last      = snap_q == bank_last_snap_q[gen_q^mode_switch];

  // ALIGNMENT FIFOS
  logic                                              lane_go;
  logic       [LANES-1:0]                            lane_take;
  logic       [LANES-1:0]                            fifo_in_ready;
  logic       [LANES-1:0]                            head_valid;
  lane_beat_t [LANES-1:0]                            head;
  logic       [LANES-1:0]                            head_user;
  logic       [LANES-1:0]                            lane_pop;
  logic       [LANES-1:0][              COUNT_W-1:0] fifo_count;

  logic       [LANES-1:0]                            step_open;
  logic       [LANES-1:0]                            lane_room;
  logic       [LANES-1:0]                            lane_drop;

  assign lane_go = run_q && !ctrl_dp_hold && !ctrl_dp_clear;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign lane_take[lane] = take_q && lane_active[lane];
    assign rx_tready[lane] = lane_take[lane] && fifo_in_ready[lane] && step_open[lane]
        && lane_room[lane];
    assign head_user[lane] = head[lane].user;

    ib_fifo #(
        .WIDTH($bits(lane_beat_t)),
        .DEPTH(ALIGN_DEPTH)
    ) u_align (
        .clk(clk),
        .rst_n(rst_n),
        .clear(ctrl_dp_clear || lane_drop[lane]),
        .in_valid(rx_tvalid[lane] && lane_take[lane] && step_open[lane] && lane_room[lane]),
        .in_ready(fifo_in_ready[lane]),
        .in_data({rx_tuser[lane], rx_tdata[lane]}),
        .out_valid(head_valid[lane]),
        .out_ready(lane_pop[lane]),
        .out_data(head[lane]),
        .count(fifo_count[lane])
    );
  end

  // LANE LIMIT WHILE LOCKED
  // A locked lane holds at most W snapshots of its own, so a source that runs
  // one lane ahead of its siblings leaves a clear with them at most W apart,
  // which the search absorbs.
  logic [LANES-1:0][ROOM_W-1:0] lock_room;

  assign lock_room = bank_room_q[gen_q^mode_switch];

  // A lane also stops once it holds AHEAD_ROOM beats past the end of the
  // frame being released.
  logic [LANES-1:0][FRAME_W-1:0] frame_left_q;  // beats of the grid's frame not yet released

  for (genvar lane = 0; lane < LANES; lane++) begin : g_room
    assign lane_room[lane] = !locked_q || (fifo_count[lane] < COUNT_W'(lock_room[lane])
        && (FRAME_W + 1)'(fifo_count[lane])
        < (FRAME_W + 1)'(frame_left_q[lane]) + (FRAME_W + 1)'(AHEAD_ROOM[lane]));
  end

  // RELEASE AND SEARCH
  // While unlocked the grid sits at a frame start, and lanes whose head is not
  // a frame sync discard it. Lanes outside the mode drain, so a narrower mode
  // leaves nothing behind for a later wider one.
  logic             lanes_ready;
  logic             sync_all;
  logic             pace_ok;
  logic             release_col;
  logic [LANES-1:0] lane_discard;
  logic [LANES-1:0] lane_drain;
  logic             sync_err;

  assign lanes_ready  = &(head_valid | ~lane_need);
  assign sync_all     = &(head_user | ~lane_need);
  assign pace_ok      = slot_q != '0 || wait_q == '0;
  assign release_col  = lane_go && lanes_ready && pace_ok && (locked_q || sync_all);
  assign lane_discard = {LANES{lane_go && !locked_q}} & lane_active & head_valid & ~head_user;

  // SEARCH STEPS
  // The search takes one snapshot of beats from every lane per step, so lanes
  // that carry fewer beats a snapshot cannot run ahead while their siblings
  // discard. At the end of a step a lane that holds a sync beat, while a
  // sibling holds none, empties its FIFO once the next step would take it
  // past its limit, and searches on.
  logic [LANES-1:0][SLOT_W:0] step_taken_q;  // beats of the step taken so far
  logic [LANES-1:0][SLOT_W:0] lane_slots;
  logic [LANES-1:0][     3:0] hold_limit;
  logic [LANES-1:0]           lane_hold;
  logic                       step_end;
  logic                       hold_all;

  assign lane_slots = bank_slots_q[gen_q^mode_switch];
  assign hold_limit = bank_limit_q[gen_q^mode_switch];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_step
    assign step_open[lane] = locked_q || step_taken_q[lane] < lane_slots[lane];
    assign lane_drop[lane] = lane_go && !locked_q && step_end && !hold_all && lane_active[lane]
        && lane_hold[lane]
        && ({1'b0, fifo_count[lane]} + 5'(lane_slots[lane]) > {1'b0, hold_limit[lane]});
  end

  assign lane_hold = head_valid & head_user;
  assign hold_all  = &(lane_hold | ~lane_need);
  assign step_end  = (step_open & lane_active) == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_taken_q <= '0;
    end else if (ctrl_dp_clear || locked_q || step_end) begin
      step_taken_q <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (rx_tvalid[lane] && rx_tready[lane]) begin
          step_taken_q[lane] <= step_taken_q[lane] + (SLOT_W + 1)'(1);
        end
      end
    end
  end

  assign lane_drain = {LANES{lane_go}} & ~lane_active & head_valid;
  assign lane_pop   = ({LANES{release_col}} & lane_need) | lane_discard | lane_drain;
  assign sync_err   = locked_q && |((head_user ^{LANES{at_frame_start}}) & lane_need);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_req_q1    <= 1'b0;
      mode_req_q2    <= 1'b0;
      mode_armed_q   <= 1'b0;
      commit_req_q1  <= 1'b0;
      commit_req_q2  <= 1'b0;
      commit_armed_q <= 1'b0;
    end else if (ctrl_dp_clear) begin
      mode_req_q1    <= 1'b0;
      mode_req_q2    <= 1'b0;
      mode_armed_q   <= 1'b0;
      commit_req_q1  <= 1'b0;
      commit_req_q2  <= 1'b0;
      commit_armed_q <= 1'b0;
    end else begin
      mode_req_q1   <= ctrl_ing_mode_req;
      mode_req_q2   <= mode_req_q1;
      commit_req_q1 <= ctrl_ing_commit_req;
      commit_req_q2 <= commit_req_q1;

      if (release_col && mode_switch) begin
        mode_armed_q <= 1'b0;
      end else if (!mode_req_q2) begin
        mode_armed_q <= 1'b1;
      end

      if (release_col && commit_take) begin
        commit_armed_q <= 1'b0;
      end else if (!commit_req_q2) begin
        commit_armed_q <= 1'b1;
      end
    end
  end

  // GRID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_left_q <= '0;
    end else if (release_col) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (at_frame_start) begin
          frame_left_q[lane] <= FRAME_W'((FRAME_W + 1)'(lane_slots[lane])
              * ((FRAME_W + 1)'(bank_last_snap_q[gen_q^mode_switch]) + (FRAME_W + 1)'(1))
              - (FRAME_W + 1)'(lane_need[lane]));
        end else if (lane_need[lane]) begin
          frame_left_q[lane] <= frame_left_q[lane] - FRAME_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_q <= 1'b0;
    end else if (release_col && mode_switch) begin
      gen_q <= !gen_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q    <= 1'b0;
      slot_q      <= '0;
      snap_q      <= '0;
      wait_q      <= '0;
      frame_odd_q <= 1'b0;
    end else if (ctrl_dp_clear) begin
      locked_q    <= 1'b0;
      slot_q      <= '0;
      snap_q      <= '0;
      wait_q      <= '0;
      frame_odd_q <= 1'b0;
    end else begin
      if (release_col && slot_q == '0) begin
        wait_q <= WAIT_W'(sel_period - PERIOD_W'(1));
      end else if (wait_q != '0) begin
        wait_q <= wait_q - WAIT_W'(1);
      end

      if (release_col) begin
        locked_q <= 1'b1;
        if (col_last) begin
          slot_q <= '0;
          snap_q <= snap_last ? '0 : snap_q + PAIR_W'(1);
        end else begin
          slot_q <= slot_q + SLOT_W'(1);
        end
        if (at_frame_start) begin
          frame_odd_q <= (!locked_q || mode_switch) ? 1'b1 : !frame_odd_q;
        end
      end
    end
  end

  // OUTPUT REGISTER
  logic                out_valid_q;
  ib_col_t             out_col_q;
  ib_in_t  [LANES-1:0] out_data_q;
  logic                mode_ack_q;
  logic                commit_ack_q;
  logic                frame_q;
  logic                sync_err_q;
  ib_col_t             col;

  always_comb begin
    col.tag.sof    = at_frame_start;
    col.tag.gen    = gen_q ^ mode_switch;
    col.tag.commit = commit_take;
    col.tag.rot    = (!locked_q || mode_switch) ? 1'b1 : !frame_odd_q;
    col.slot       = slot_q;
    col.last       = col_last;
    col.lane_en    = lane_need;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      mode_ack_q   <= 1'b0;
      commit_ack_q <= 1'b0;
      frame_q      <= 1'b0;
      sync_err_q   <= 1'b0;
    end else begin
      out_valid_q  <= release_col;
      mode_ack_q   <= release_col && mode_switch;
      commit_ack_q <= release_col && commit_take;
      frame_q      <= release_col && at_frame_start;
      sync_err_q   <= release_col && sync_err;
    end
  end

  always_ff @(posedge clk) begin
    if (release_col) begin
      out_col_q <= col;
      for (int lane = 0; lane < LANES; lane++) begin
        out_data_q[lane] <= lane_need[lane] ? head[lane].data : '0;
      end
    end
  end

  assign ing_afb_valid       = out_valid_q;
  assign ing_afb_col         = out_col_q;
  assign ing_afb_data        = out_data_q;
  assign ing_ctrl_mode_ack   = mode_ack_q;
  assign ing_ctrl_commit_ack = commit_ack_q;
  assign ing_ctrl_gen        = gen_q;
  assign ing_ctrl_locked     = locked_q;
  assign ing_ctrl_sync_err   = sync_err_q;
  assign ing_ctrl_frame      = frame_q;

endmodule
