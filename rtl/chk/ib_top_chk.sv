// Port protocol and stream conservation checks for ib_top.
// Properties sample rst_n on the clock while the helper flops reset on it
// asynchronously, as the units do.
// verilator lint_off SYNCASYNCNET
module ib_top_chk
  import ib_pkg::*;
#(
    parameter int unsigned APB_WAIT_MAX = 8,
    parameter int unsigned FRAMES_IN_FLIGHT = 64,  // corner-turn queue after a mode change, with margin
    parameter int unsigned SDUMP_CUT_MAX = 8  // wait bound of a dump read
) (
    input logic clk,
    input logic rst_n,

    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic [31:0] apb_prdata,
    input logic        apb_pready,
    input logic        apb_pslverr,

    input logic [LANES-1:0]       rx_tvalid,
    input logic [LANES-1:0]       rx_tready,
    input logic [LANES-1:0][31:0] rx_tdata,
    input logic [LANES-1:0]       rx_tuser,

    input logic [LANES-1:0]       tx_tvalid,
    input logic [LANES-1:0]       tx_tready,
    input logic [LANES-1:0][63:0] tx_tdata,
    input logic [LANES-1:0][ 7:0] tx_tkeep,
    input logic [LANES-1:0]       tx_tuser,

    input logic axi_awvalid,
    input logic axi_wvalid,
    input logic axi_bready,
    input logic irq,

    input logic ctrl_job_clear,
    input logic job_axw_req_valid,
    input logic axw_ctrl_idle,
    input logic ctrl_slv_hold,
    input logic ctrl_dmp_sdump_start,
    input logic dmp_ctrl_sdump_busy,

    input ib_mode_t [1:0] ctrl_mode,
    input logic ctrl_dp_clear,

    input logic    fft_cal_valid,
    input logic    fft_cal_first,
    input ib_blk_t fft_cal_blk,

    input logic                 cal_ctn_valid,
    input logic                 cal_ctn_first,
    input ib_blk_t              cal_ctn_blk,
    input ib_pair_t [LANES-1:0] cal_ctn_data,

    input logic                 ctn_bwe_valid,
    input ib_ctb_t              ctn_bwe_beat,
    input ib_pair_t [LANES-1:0] ctn_bwe_data
);

  localparam int unsigned FRAME_W = $clog2(FRAMES_IN_FLIGHT);

  default clocking cb @(posedge clk);
  endclocking

  // RESET WINDOW
  // The block is live from the first clock after the two synchronizer clocks.
  logic [1:0] reset_age_q;
  logic settled;
  logic live;

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) reset_age_q <= '0;
    else if (reset_age_q != 2'd2) reset_age_q <= reset_age_q + 2'd1;

  assign settled = reset_age_q == 2'd2;
  assign live = rst_n && settled;

  a_quiet_in_reset :
  assert property (!live |-> !apb_pready && rx_tready == '0 && tx_tvalid == '0);

  // APB4
  logic apb_access;
  logic [3:0] apb_wait_q;

  assign apb_access = apb_psel && apb_penable;

  always_ff @(posedge clk)
    if (!apb_access || apb_pready) apb_wait_q <= '0;
    else if (apb_wait_q != '1) apb_wait_q <= apb_wait_q + 4'd1;

  a_apb_enable_in_select :
  assert property (apb_penable |-> apb_psel);
  a_apb_setup_to_access :
  assert property (apb_psel && !apb_penable |=> apb_access);
  a_apb_request_stable :
  assert property (apb_psel && !(apb_access && apb_pready) |=> $stable(
      {apb_paddr, apb_pwrite, apb_pwdata, apb_pstrb}
  ));
  a_apb_access_ends :
  assert property (apb_access && apb_pready |=> !apb_penable);
  a_apb_read_strobes :
  assert property (apb_psel && !apb_pwrite |-> apb_pstrb == '0);
  a_apb_wait_bound :
  assert property (live && apb_access |-> apb_wait_q <= 4'(APB_WAIT_MAX));
  a_apb_known :
  assert property (live && apb_access |-> !$isunknown(
      apb_pready
  ) && (!apb_pready || !$isunknown(
      {apb_prdata, apb_pslverr}
  )));

  // AXI4-STREAM LANES
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_rx_hold :
    assert property (rx_tvalid[lane] && !rx_tready[lane] |=> rx_tvalid[lane] && $stable(
        rx_tdata[lane]
    ) && $stable(
        rx_tuser[lane]
    ));

    a_tx_hold :
    assert property (disable iff (!rst_n) tx_tvalid[lane] && !tx_tready[lane] |=>
        tx_tvalid[lane] && $stable(
        {tx_tdata[lane], tx_tkeep[lane], tx_tuser[lane]}
    ));

    a_tx_keep :
    assert property (tx_tvalid[lane] |-> tx_tkeep[lane] == 8'h0F || tx_tkeep[lane] == 8'hFF);

    a_tx_known :
    assert property (live |-> !$isunknown({tx_tvalid[lane], rx_tready[lane]}));
  end

  // AXI4 MASTER AND INTERRUPT
  // A source sees the job clear in the clock it rises, so no job is offered
  // from the next clock on. A soft reset ends only with the writer idle.
  a_job_clear_quiet :
  assert property (ctrl_job_clear && $past(ctrl_job_clear) |-> !job_axw_req_valid);
  a_clear_after_writer :
  assert property (ctrl_dp_clear |-> $past(axw_ctrl_idle));
  a_axi_known :
  assert property (live |-> !$isunknown({axi_awvalid, axi_wvalid, axi_bready}));
  a_irq_known :
  assert property (live |-> !$isunknown(irq));

  // STATE DUMP HOLD
  // A dump read cut by a job clear still runs to the store's ack, so the dump
  // can stay busy for a few clocks after the hold has fallen. The tail must
  // end within the wait bound of a dump read.
  logic [3:0] sdump_cut_q;  // clocks since a job clear cut the dump, zero when none

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) sdump_cut_q <= '0;
    else if (ctrl_job_clear && dmp_ctrl_sdump_busy) sdump_cut_q <= 4'd1;
    else if (!dmp_ctrl_sdump_busy) sdump_cut_q <= '0;
    else if (sdump_cut_q != '0 && sdump_cut_q != '1) sdump_cut_q <= sdump_cut_q + 4'd1;

  a_state_dump_start_held :
  assert property (ctrl_dmp_sdump_start |-> ctrl_slv_hold);
  a_state_dump_held :
  assert property (dmp_ctrl_sdump_busy |-> ctrl_slv_hold || ctrl_job_clear || sdump_cut_q != '0);
  a_state_dump_cut_ends :
  assert property (sdump_cut_q <= 4'(SDUMP_CUT_MAX));

  // BLOCK INTERFACES
  // Index 0 is the FFT output, index 1 the calibration output.
  logic    [1:0] blk_valid;
  logic    [1:0] blk_first;
  ib_blk_t [1:0] blk_side;
  logic    [1:0] blk_busy;
  logic    [1:0] blk_end;

  assign blk_valid = {cal_ctn_valid, fft_cal_valid};
  assign blk_first = {cal_ctn_first, fft_cal_first};
  assign blk_side  = {cal_ctn_blk, fft_cal_blk};

  for (genvar port = 0; port < 2; port++) begin : g_blk
    logic [  PAIR_W:0] beat_q;  // beats of the open block, zero when none is open
    logic [  PAIR_W:0] half_q;
    logic [SLOT_W-1:0] slot_q;
    logic [NCNT_W-1:0] slots_q;
    logic [SLOT_W-1:0] next_slot_q;
    logic [  PAIR_W:0] beat;
    logic [  PAIR_W:0] half;
    logic [SLOT_W-1:0] slot;
    logic [NCNT_W-1:0] slots;

    assign beat = blk_first[port] ? '0 : beat_q;
    assign half = blk_first[port] ?
        (PAIR_W + 1)'(1) << (ctrl_mode[blk_side[port].tag.gen].k_log2 - 3'd1) : half_q;
    assign slot = blk_first[port] ? blk_side[port].slot : slot_q;
    assign slots = blk_first[port] ? slots_of(ctrl_mode[blk_side[port].tag.gen].n_elem) : slots_q;
    assign blk_busy[port] = beat_q != '0;
    assign blk_end[port] = blk_valid[port] && beat + 1'b1 == half;

    always_ff @(posedge clk or negedge rst_n)
      if (!rst_n) begin
        beat_q <= '0;
        next_slot_q <= '0;
      end else if (!settled || ctrl_dp_clear) begin
        beat_q <= '0;
        next_slot_q <= '0;
      end else if (blk_valid[port]) begin
        beat_q <= blk_end[port] ? '0 : beat + 1'b1;
        if (blk_end[port]) next_slot_q <= NCNT_W'(slot) + 1'b1 == slots ? '0 : slot + 1'b1;
      end

    always_ff @(posedge clk)
      if (blk_valid[port] && blk_first[port]) begin
        half_q  <= half;
        slot_q  <= slot;
        slots_q <= slots;
      end

    a_blk_first_when_idle :
    assert property (disable iff (!live || ctrl_dp_clear)
        blk_valid[port] && !blk_busy[port] |-> blk_first[port]);
    a_blk_consecutive :
    assert property (disable iff (!live || ctrl_dp_clear)
        blk_busy[port] |-> blk_valid[port] && !blk_first[port]);
    a_blk_slot_order :
    assert property (disable iff (!live || ctrl_dp_clear)
        blk_valid[port] && blk_first[port] |->
        blk_side[port].slot == next_slot_q && blk_side[port].tag.sof == (next_slot_q == '0));
    a_blk_lanes :
    assert property (disable iff (!live || ctrl_dp_clear)
        blk_valid[port] && blk_first[port] |->
        blk_side[port].lane_en == lanes_of(
        ctrl_mode[blk_side[port].tag.gen].n_elem, slot
    ));
  end

  // FRAMES IN FLIGHT
  // Tags of frames entering calibration, matched in order at the engine input.
  logic frame_push;
  logic frame_pop;
  ib_tag_t frame_tag_q[FRAMES_IN_FLIGHT];
  logic [FRAME_W-1:0] frame_wr_q;
  logic [FRAME_W-1:0] frame_rd_q;
  logic [FRAME_W:0] frame_count_q;

  assign frame_push = fft_cal_valid && fft_cal_first && fft_cal_blk.tag.sof;
  assign frame_pop  = ctn_bwe_valid && ctn_bwe_beat.tag.sof;

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      frame_wr_q <= '0;
      frame_rd_q <= '0;
      frame_count_q <= '0;
    end else if (!settled || ctrl_dp_clear) begin
      frame_wr_q <= '0;
      frame_rd_q <= '0;
      frame_count_q <= '0;
    end else begin
      if (frame_push) frame_tag_q[frame_wr_q] <= fft_cal_blk.tag;
      frame_wr_q <= frame_wr_q + FRAME_W'(frame_push);
      frame_rd_q <= frame_rd_q + FRAME_W'(frame_pop);
      frame_count_q <= frame_count_q + (FRAME_W + 1)'(frame_push) - (FRAME_W + 1)'(frame_pop);
    end

  a_frame_room :
  assert property (disable iff (!live || ctrl_dp_clear)
      frame_push |-> frame_count_q < (FRAME_W + 1)'(FRAMES_IN_FLIGHT) || frame_pop);
  a_frame_known :
  assert property (disable iff (!live || ctrl_dp_clear) frame_pop |-> frame_count_q != '0);
  a_frame_tag :
  assert property (disable iff (!live || ctrl_dp_clear)
      frame_pop && frame_count_q != '0 |-> ctn_bwe_beat.tag == frame_tag_q[frame_rd_q]);

  // ENGINE INPUT ORDER
  // Every frame is walked pair by pair, columns in order inside a pair.
  logic [PAIR_W-1:0] order_pair_q;
  logic [SLOT_W-1:0] order_slot_q;
  logic order_gen_q;
  logic order_gen;
  logic [NCNT_W-1:0] order_slots;
  logic [PAIR_W:0] order_half;
  logic order_pair_end;

  assign order_gen = ctn_bwe_beat.tag.sof ? ctn_bwe_beat.tag.gen : order_gen_q;
  assign order_slots = slots_of(ctrl_mode[order_gen].n_elem);
  assign order_half = (PAIR_W + 1)'(1) << (ctrl_mode[order_gen].k_log2 - 3'd1);
  assign order_pair_end = NCNT_W'(order_slot_q) + 1'b1 == order_slots;

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      order_pair_q <= '0;
      order_slot_q <= '0;
      order_gen_q  <= 1'b0;
    end else if (!settled || ctrl_dp_clear) begin
      order_pair_q <= '0;
      order_slot_q <= '0;
    end else if (ctn_bwe_valid) begin
      order_gen_q <= order_gen;
      if (!order_pair_end) begin
        order_slot_q <= order_slot_q + 1'b1;
      end else begin
        order_slot_q <= '0;
        order_pair_q <= (PAIR_W + 1)'(order_pair_q) + 1'b1 == order_half ? '0 : order_pair_q + 1'b1;
      end
    end

  a_ctn_pair :
  assert property (disable iff (!live || ctrl_dp_clear)
      ctn_bwe_valid |-> ctn_bwe_beat.pair == order_pair_q);
  a_ctn_column :
  assert property (disable iff (!live || ctrl_dp_clear)
      ctn_bwe_valid |-> ctn_bwe_beat.slot == order_slot_q);
  a_ctn_sof :
  assert property (disable iff (!live || ctrl_dp_clear)
      ctn_bwe_valid |-> ctn_bwe_beat.tag.sof == (order_pair_q == '0 && order_slot_q == '0));
  a_ctn_last :
  assert property (disable iff (!live || ctrl_dp_clear)
      ctn_bwe_valid |-> ctn_bwe_beat.last == order_pair_end);
  a_ctn_gen :
  assert property (disable iff (!live || ctrl_dp_clear)
      ctn_bwe_valid |-> ctn_bwe_beat.tag.gen == order_gen);
  a_ctn_lanes :
  assert property (disable iff (!live || ctrl_dp_clear)
      ctn_bwe_valid |-> ctn_bwe_beat.lane_en == lanes_of(
      ctrl_mode[order_gen].n_elem, order_slot_q
  ));

  // CORNER TURN DATA
  // Calibrated pairs are kept per frame, column and pair and must reach the
  // engine unchanged. Simulation only, the array is far too large for a proof.
  ib_pair_t [LANES-1:0] turn_store[FRAMES_IN_FLIGHT][SLOTS][HALF_MAX];
  logic [FRAME_W-1:0] turn_wr_frame_q;
  logic [FRAME_W-1:0] turn_rd_frame_q;
  logic [SLOT_W-1:0] turn_wr_slot_q;
  logic [PAIR_W-1:0] turn_wr_pair_q;
  logic [FRAME_W-1:0] turn_wr_frame;
  logic [SLOT_W-1:0] turn_wr_slot;
  logic [PAIR_W-1:0] turn_wr_pair;
  logic [FRAME_W-1:0] turn_rd_frame;
  ib_pair_t [LANES-1:0] turn_expect;

  assign turn_wr_frame = cal_ctn_first && cal_ctn_blk.tag.sof ? turn_wr_frame_q + 1'b1 : turn_wr_frame_q;
  assign turn_wr_slot = cal_ctn_first ? cal_ctn_blk.slot : turn_wr_slot_q;
  assign turn_wr_pair = cal_ctn_first ? '0 : turn_wr_pair_q + 1'b1;
  assign turn_rd_frame = ctn_bwe_beat.tag.sof ? turn_rd_frame_q + 1'b1 : turn_rd_frame_q;

  // The assertion reads one entry, because Verilator copies every array that
  // an assertion names at every evaluation, and the store is large.
  assign turn_expect = turn_store[turn_rd_frame][ctn_bwe_beat.slot][ctn_bwe_beat.pair];

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      turn_wr_frame_q <= '1;
      turn_rd_frame_q <= '1;
      turn_wr_slot_q  <= '0;
      turn_wr_pair_q  <= '0;
    end else if (!settled || ctrl_dp_clear) begin
      turn_wr_frame_q <= '1;
      turn_rd_frame_q <= '1;
    end else begin
      if (cal_ctn_valid) begin
        turn_store[turn_wr_frame][turn_wr_slot][turn_wr_pair] <= cal_ctn_data;
        turn_wr_frame_q <= turn_wr_frame;
        turn_wr_slot_q <= turn_wr_slot;
        turn_wr_pair_q <= turn_wr_pair;
      end
      if (ctn_bwe_valid) turn_rd_frame_q <= turn_rd_frame;
    end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_turn
    a_ctn_data :
    assert property (disable iff (!live || ctrl_dp_clear)
        ctn_bwe_valid && ctn_bwe_beat.lane_en[lane] |->
        ctn_bwe_data[lane] == turn_expect[lane]);
  end

endmodule

bind ib_top ib_top_chk u_ib_top_chk (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_pwdata(apb_pwdata),
    .apb_pstrb(apb_pstrb),
    .apb_prdata(apb_prdata),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .rx_tvalid(rx_tvalid),
    .rx_tready(rx_tready),
    .rx_tdata(rx_tdata),
    .rx_tuser(rx_tuser),
    .tx_tvalid(tx_tvalid),
    .tx_tready(tx_tready),
    .tx_tdata(tx_tdata),
    .tx_tkeep(tx_tkeep),
    .tx_tuser(tx_tuser),
    .axi_awvalid(axi_awvalid),
    .axi_wvalid(axi_wvalid),
    .axi_bready(axi_bready),
    .irq(irq),
    .ctrl_job_clear(ctrl_job_clear),
    .job_axw_req_valid(job_axw_req_valid),
    .axw_ctrl_idle(axw_ctrl_idle),
    .ctrl_slv_hold(ctrl_slv_hold),
    .ctrl_dmp_sdump_start(ctrl_dmp_sdump_start),
    .dmp_ctrl_sdump_busy(dmp_ctrl_sdump_busy),
    .ctrl_mode(ctrl_mode),
    .ctrl_dp_clear(ctrl_dp_clear),
    .fft_cal_valid(fft_cal_valid[0]),
    .fft_cal_first(fft_cal_first[0]),
    .fft_cal_blk(fft_cal_blk[0]),
    .cal_ctn_valid(cal_ctn_valid),
    .cal_ctn_first(cal_ctn_first),
    .cal_ctn_blk(cal_ctn_blk),
    .cal_ctn_data(cal_ctn_data),
    .ctn_bwe_valid(ctn_bwe_valid),
    .ctn_bwe_beat(ctn_bwe_beat),
    .ctn_bwe_data(ctn_bwe_data)
);
