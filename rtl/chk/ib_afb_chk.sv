// Block framing, ordering, input-first and table port checks for ib_afb.
module ib_afb_chk
  import ib_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ctrl_dp_clear,
    input ib_mode_t [      1:0] ctrl_mode,
    input logic                 table_wr,
    input logic                 table_rd,
    input logic                 table_ack,
    input logic                 ing_afb_valid,
    input ib_col_t              ing_afb_col,
    input ib_in_t   [LANES-1:0] ing_afb_data,
    input logic                 afb_fft_valid,
    input logic                 afb_fft_first,
    input ib_blk_t              afb_fft_blk,
    input ib_pair_t [LANES-1:0] afb_fft_data,

    // INTERNAL
    input logic queue_push,
    input logic queue_in_ready,
    input logic host_busy,
    input logic host_collision,
    input logic frame_start,
    input logic frame_gen,
    input logic frame_rot,
    input logic frame_even,
    input logic column_accept,
    input logic column_odd,
    input logic [SLOT_W-1:0] column_slot,
    input logic [LANES-1:0] hist_wr_en,
    input logic [2*TAPS-1:0] hist_wr_bank
);

  localparam int unsigned MIN_LATENCY = 13;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctrl_dp_clear);

  function automatic logic [PAIR_W:0] half_of(input logic [KLOG_W-1:0] k_log2);
    half_of = (PAIR_W + 1)'(HALF_MAX) >> (KLOG_W'(KLOG_MAX) - k_log2);
  endfunction

  // INPUT MODEL
  // Count the blocks whose last sample has arrived, independent of the design.
  logic in_started_q;
  logic [PAIR_W:0] in_snap_q;
  logic [PAIR_W:0] in_half_q;
  logic [PAIR_W:0] in_snap;
  logic [PAIR_W:0] in_half;
  logic in_block_done;
  logic [31:0] in_blocks_q;
  logic [MIN_LATENCY-2:0] done_pipe_q;
  logic [31:0] out_blocks_q;

  assign in_snap = ing_afb_col.tag.sof ? '0 : in_snap_q;
  assign in_half = ing_afb_col.tag.sof ? half_of(ctrl_mode[ing_afb_col.tag.gen].k_log2) : in_half_q;
  assign in_block_done = ing_afb_valid && (in_started_q || ing_afb_col.tag.sof) &&
      (in_snap == in_half - 1'b1) && (ing_afb_col.lane_en != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_started_q <= 1'b0;
      in_snap_q    <= '0;
      in_half_q    <= '0;
      in_blocks_q  <= '0;
      out_blocks_q <= '0;
      done_pipe_q  <= '0;
    end else if (ctrl_dp_clear) begin
      in_started_q <= 1'b0;
      in_snap_q    <= '0;
      in_half_q    <= '0;
      in_blocks_q  <= '0;
      out_blocks_q <= '0;
      done_pipe_q  <= '0;
    end else begin
      done_pipe_q <= {done_pipe_q[MIN_LATENCY-3:0], in_block_done};
      if (ing_afb_valid && ing_afb_col.tag.sof) begin
        in_started_q <= 1'b1;
        in_half_q    <= in_half;
      end
      if (ing_afb_valid && ing_afb_col.last) begin
        in_snap_q <= in_snap + 1'b1;
      end else if (ing_afb_valid && ing_afb_col.tag.sof) begin
        in_snap_q <= '0;
      end
      in_blocks_q  <= in_blocks_q + 32'(done_pipe_q[MIN_LATENCY-2]);
      out_blocks_q <= out_blocks_q + 32'(afb_fft_valid && afb_fft_first);
    end
  end

  // BLOCK FRAMING
  logic [PAIR_W:0] beat_q;
  logic [PAIR_W:0] out_half_q;
  ib_blk_t blk_q;
  logic in_block;
  logic out_started_q;
  logic [SLOT_W-1:0] slot_next_q;

  assign in_block = (beat_q != '0) && (beat_q != out_half_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q        <= '0;
      out_half_q    <= '0;
      blk_q         <= '0;
      out_started_q <= 1'b0;
      slot_next_q   <= '0;
    end else if (ctrl_dp_clear) begin
      beat_q        <= '0;
      out_half_q    <= '0;
      blk_q         <= '0;
      out_started_q <= 1'b0;
      slot_next_q   <= '0;
    end else if (afb_fft_valid && afb_fft_first) begin
      beat_q <= (PAIR_W + 1)'(1);
      out_half_q <= half_of(ctrl_mode[afb_fft_blk.tag.gen].k_log2);
      blk_q <= afb_fft_blk;
      out_started_q <= 1'b1;
      slot_next_q <= (32'(afb_fft_blk.slot) + 1 == 32'(slots_of(
          ctrl_mode[afb_fft_blk.tag.gen].n_elem
      ))) ? '0 : afb_fft_blk.slot + 1'b1;
    end else if (afb_fft_valid) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  a_first_opens :
  assert property (afb_fft_valid && !in_block |-> afb_fft_first);
  a_block_unbroken :
  assert property (in_block |-> afb_fft_valid && !afb_fft_first);
  a_block_sideband :
  assert property (in_block |-> afb_fft_blk == blk_q);
  a_slot_order :
  assert property (afb_fft_valid && afb_fft_first && out_started_q |->
      afb_fft_blk.slot == slot_next_q);
  a_sof_on_slot0 :
  assert property (afb_fft_valid && afb_fft_first |->
      afb_fft_blk.tag.sof == (afb_fft_blk.slot == '0));
  a_frame_tag :
  assert property (afb_fft_valid && afb_fft_first && afb_fft_blk.slot != '0 |->
      afb_fft_blk.tag.gen == blk_q.tag.gen && afb_fft_blk.tag.commit == blk_q.tag.commit &&
      afb_fft_blk.tag.rot == blk_q.tag.rot);
  a_first_block_slot0 :
  assert property (afb_fft_valid && afb_fft_first && !out_started_q |-> afb_fft_blk.slot == '0);

  // OUTPUT NEVER AHEAD OF INPUT
  // A block may leave no sooner than MIN_LATENCY clocks after the column with
  // its last sample, which is the pipeline depth with an idle scheduler.
  a_input_first :
  assert property (afb_fft_valid && afb_fft_first |-> out_blocks_q < in_blocks_q);

  // QUEUE AND FRAME GRID
  a_queue_room :
  assert property (queue_push |-> queue_in_ready);
  a_frame_parity :
  assert property (frame_start |-> frame_rot == frame_even);

  // HISTORY PAIRS
  // A history word is written on the odd snapshot of a slot, so the even one
  // must be waiting for it.
  logic [SLOTS-1:0] even_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      even_held_q <= '0;
    end else if (ctrl_dp_clear) begin
      even_held_q <= '0;
    end else if (column_accept) begin
      even_held_q[column_slot] <= !column_odd;
    end
  end

  a_pair_partner :
  assert property (column_accept && column_odd |-> even_held_q[column_slot]);
  a_pair_one_bank :
  assert property (hist_wr_en != '0 |-> $onehot(hist_wr_bank));

  // INPUT CONTRACT
  logic [SLOT_W-1:0] in_slot_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_slot_next_q <= '0;
    end else if (ctrl_dp_clear) begin
      in_slot_next_q <= '0;
    end else if (ing_afb_valid) begin
      in_slot_next_q <= ing_afb_col.last ? '0 : ing_afb_col.slot + 1'b1;
    end
  end

  a_column_order :
  assert property (ing_afb_valid && in_started_q |-> ing_afb_col.slot == in_slot_next_q);
  a_sof_column0 :
  assert property (ing_afb_valid && ing_afb_col.tag.sof |-> ing_afb_col.slot == '0);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_idle_lane_zero :
    assert property (ing_afb_valid && !ing_afb_col.lane_en[lane] |-> ing_afb_data[lane] == '0);
    a_idle_lane_out_zero :
    assert property (afb_fft_valid && !afb_fft_blk.lane_en[lane] |-> afb_fft_data[lane] == '0);
  end

  // MODE COPIES
  // The writer reads a generation's geometry from a copy one clock old.
  ib_mode_t [1:0] mode_last_q;

  always_ff @(posedge clk) begin
    mode_last_q <= ctrl_mode;
  end

  a_frame_mode_steady :
  assert property (frame_start |-> ctrl_mode[frame_gen] == mode_last_q[frame_gen]);

  // TABLE PORT
  logic [2:0] host_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_age_q <= '0;
    end else if (table_ack) begin
      host_age_q <= '0;
    end else if (host_busy && host_age_q != '1) begin
      host_age_q <= host_age_q + 1'b1;
    end
  end

  a_table_ack :
  assert property (host_age_q <= 3'd4);
  a_table_ack_owned :
  assert property (table_ack |-> host_busy);
  a_table_shadow :
  assert property (!host_collision);
  a_table_one_op :
  assert property (table_wr |-> !table_rd);

endmodule

bind ib_afb ib_afb_chk u_ib_afb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_dp_clear(ctrl_dp_clear),
    .ctrl_mode(ctrl_mode),
    .table_wr(ctrl_tbl_req.wr),
    .table_rd(ctrl_tbl_req.rd),
    .table_ack(afb_ctrl_tbl_rsp.ack),
    .ing_afb_valid(ing_afb_valid),
    .ing_afb_col(ing_afb_col),
    .ing_afb_data(ing_afb_data),
    .afb_fft_valid(afb_fft_valid),
    .afb_fft_first(afb_fft_first),
    .afb_fft_blk(afb_fft_blk),
    .afb_fft_data(afb_fft_data),
    .queue_push(u_ctrl.wr_ctl_push_s2),
    .queue_in_ready(u_ctrl.queue_in_ready),
    .host_busy(u_coef.host_busy_q),
    .host_collision(u_coef.host_valid_h1 && u_coef.host_rd_h1 && u_coef.dp_rd[u_coef.host_tbl_h1]),
    .frame_start(u_wr.frame_start),
    .frame_gen(u_wr.col_s1.tag.gen),
    .frame_rot(u_wr.col_s1.tag.rot),
    .frame_even(u_wr.even_next),
    .column_accept(u_wr.accept),
    .column_odd(u_wr.snap_cur[0]),
    .column_slot(u_wr.col_s1.slot),
    .hist_wr_en(u_wr.wr_lane_en_s2),
    .hist_wr_bank(u_wr.wr_lane_bank_s2)
);
