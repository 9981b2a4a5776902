// Solver port ready and busy of the weight store.
module ib_wst_fv
  import ib_pkg::*;
#(
    parameter int unsigned READY_GAP = 2,  // clocks ready may stay low in the solver harness
    parameter int unsigned BUSY_MAX  = 5,  // clocks of busy after the solver's last write or done
    parameter int unsigned LOCK_MAX  = 2   // clocks from a commit seen to the locks low
) (
    input logic clk,

    // FREE CHOICES
    input logic                                   free_clear,
    input ib_tbl_req_t                            free_tbl_req,
    input logic                                   free_prepare,
    input logic                                   free_commit,
    input logic        [BEAM_MAX-1:0]             free_commit_mask,
    input ib_mode_t                               free_layout,
    input logic        [BEAM_MAX-1:0]             free_freeze,
    input logic        [BEAM_MAX-1:0]             free_override,
    input logic                                   free_abort,
    input logic                                   free_first_new,
    input logic                                   free_wr_valid,
    input logic        [  BEAM_W-1:0]             free_wr_beam,
    input logic        [   BIN_W-1:0]             free_wr_bin,
    input logic        [  ELEM_W-1:0]             free_wr_elem,
    input ib_wgt_t                                free_wr_data,
    input logic                                   free_done,
    input logic        [BEAM_MAX-1:0]             free_done_mask,
    input logic                                   free_rd_en,
    input logic        [ WORD_AW-1:0]             free_rd_addr,
    input logic        [    MACS-1:0][BEAM_W-1:0] free_rd_beam,
    input logic                                   free_frame,
    input logic                                   free_frame_commit,
    input logic                                   free_mode_change
);

  localparam int unsigned AGE_W = 8;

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

  // STORE
  logic wst_slv_wr_ready;
  logic wst_ctrl_slv_busy;
  // verilator lint_off UNUSEDSIGNAL
  ib_tbl_rsp_t wst_ctrl_tbl_rsp;
  logic [BEAM_MAX-1:0] wst_ctrl_ready;
  logic [BEAM_MAX-1:0] wst_ctrl_valid;
  logic [BEAM_MAX-1:0] wst_ctrl_gen;
  logic wst_ctrl_layout_ready;
  logic wst_ctrl_commit_seen;
  logic [BEAM_MAX-1:0] wst_ctrl_locked;
  ib_wgt_t [MACS-1:0] wst_bwe_rd_data;
  logic [BEAM_MAX-1:0] wst_bwe_gen;
  logic [BEAM_MAX-1:0] wst_bwe_valid;
  // verilator lint_on UNUSEDSIGNAL

  ib_wst u_wst (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_clear(free_clear),
      .ctrl_tbl_req(free_tbl_req),
      .wst_ctrl_tbl_rsp(wst_ctrl_tbl_rsp),
      .ctrl_wst_prepare(free_prepare),
      .ctrl_wst_commit(free_commit),
      .ctrl_wst_commit_mask(free_commit_mask),
      .ctrl_wst_layout(free_layout),
      .ctrl_wst_freeze(free_freeze),
      .ctrl_wst_override(free_override),
      .wst_ctrl_ready(wst_ctrl_ready),
      .wst_ctrl_valid(wst_ctrl_valid),
      .wst_ctrl_gen(wst_ctrl_gen),
      .wst_ctrl_layout_ready(wst_ctrl_layout_ready),
      .wst_ctrl_commit_seen(wst_ctrl_commit_seen),
      .ctrl_wst_abort(free_abort),
      .ctrl_wst_first_new(free_first_new),
      .wst_ctrl_locked(wst_ctrl_locked),
      .wst_ctrl_slv_busy(wst_ctrl_slv_busy),
      .slv_wst_wr_valid(free_wr_valid),
      .wst_slv_wr_ready(wst_slv_wr_ready),
      .slv_wst_wr_beam(free_wr_beam),
      .slv_wst_wr_bin(free_wr_bin),
      .slv_wst_wr_elem(free_wr_elem),
      .slv_wst_wr_data(free_wr_data),
      .slv_wst_done(free_done),
      .slv_wst_done_mask(free_done_mask),
      .bwe_wst_rd_en(free_rd_en),
      .bwe_wst_rd_addr(free_rd_addr),
      .bwe_wst_rd_beam(free_rd_beam),
      .wst_bwe_rd_data(wst_bwe_rd_data),
      .bwe_wst_frame(free_frame),
      .bwe_wst_commit(free_frame_commit),
      .bwe_wst_mode_change(free_mode_change),
      .wst_bwe_gen(wst_bwe_gen),
      .wst_bwe_valid(wst_bwe_valid)
  );

  // READY LOW
  logic [AGE_W-1:0] ready_low_q;

  always_ff @(posedge clk) begin
    if (!rst_n || wst_slv_wr_ready) begin
      ready_low_q <= '0;
    end else begin
      ready_low_q <= ready_low_q + AGE_W'(1);
    end
  end

  // SOLVER QUIET
  // Clocks since the solver last offered a write or gave its done. The done
  // comes with the last write landed, and no write follows it before the
  // next start.
  logic [AGE_W-1:0] quiet_q;

  always_ff @(posedge clk) begin
    if (!rst_n || free_wr_valid || free_done) begin
      quiet_q <= '0;
    end else if (quiet_q != '1) begin
      quiet_q <= quiet_q + AGE_W'(1);
    end
  end

  // LOCKS AFTER A COMMIT FRAME
  // Beams are watched from a frame that carries a commit while the store is
  // quiet and has no layout change prepared, as in every refresh job. A beam
  // that is frozen at that frame, or that a later done or host commit names,
  // is no longer watched, because its ready flag may be set again.
  logic [BEAM_MAX-1:0] renamed;
  logic [BEAM_MAX-1:0] watch_q;
  logic [AGE_W-1:0] lock_age_q;
  logic commit_frame;

  assign renamed = (free_done ? free_done_mask : '0) | (free_commit ? free_commit_mask : '0);
  assign commit_frame = free_frame && free_frame_commit && !free_prepare && !free_clear
      && !wst_ctrl_slv_busy && u_wst.prep_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q <= '0;
      lock_age_q <= '0;
    end else if (commit_frame) begin
      watch_q <= ~free_freeze & ~renamed;
      lock_age_q <= '0;
    end else begin
      watch_q <= watch_q & ~renamed;
      if (lock_age_q != '1) lock_age_q <= lock_age_q + AGE_W'(1);
    end
  end

  // BOUNDS
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_ready_gap : assert (wst_slv_wr_ready || ready_low_q < AGE_W'(READY_GAP - 1));
      a_busy_gap : assert (!wst_ctrl_slv_busy || quiet_q < AGE_W'(BUSY_MAX));
      a_lock_fall : assert (lock_age_q < AGE_W'(LOCK_MAX) || (wst_ctrl_locked & watch_q) == '0);
    end
  end

  // HELPER INVARIANTS
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_watch_ready : assert (((u_wst.ready_q | u_wst.slv_done_q) & watch_q) == '0);
      a_watch_flip0 : assert (lock_age_q == '0 || (u_wst.flip_hist_q[0] & watch_q) == '0);
      a_watch_flip1 : assert (lock_age_q < AGE_W'(2) || (u_wst.flip_hist_q[1] & watch_q) == '0);
    end
  end

endmodule
