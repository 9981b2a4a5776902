// Offer, take, read and buffer ownership checks for ib_trn.
module ib_trn_chk
  import ib_pkg::*;
#(
    parameter int unsigned BUFFERS = 2,
    parameter int unsigned OWED_W  = 11
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_dp_clear,

    input ib_trn_offer_t [CHAINS-1:0]             offer,
    input logic          [CHAINS-1:0]             take,
    input logic          [CHAINS-1:0][CBIN_W-1:0] take_bin,
    input logic          [CHAINS-1:0]             rd_en,
    input logic          [CHAINS-1:0][CBIN_W-1:0] rd_bin,
    input logic                                   skip,
    input logic                                   hold,
    input logic                                   mark,
    input logic                                   boundary,
    input logic                                   boundary_take,
    input logic                                   frame,
    input logic                                   gen_valid,
    input logic                                   gen,

    input logic [BUFFERS-1:0][         1:0] state_q,
    input logic [BUFFERS-1:0][  OWED_W-1:0] owed_q,
    input logic                             older_q,
    input logic [ CHAINS-1:0][CBIN_MAX-1:0] older_avail,
    input logic [BUFFERS-1:0]               late_q,
    input logic [ NCNT_W-1:0]               older_n_elem,
    input logic [BUFFERS-1:0]               free_now,
    input logic                             pick_s1_q,
    input logic                             alloc_en,
    input logic                             alloc_buf,
    input logic                             copy_write,
    input logic                             copy_buf
);

  localparam logic [1:0] FILL = 2'd1;
  localparam logic [1:0] FULL = 2'd2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctrl_dp_clear);

  // A mark leaves late only the buffer allocated in its own clock.
  logic [BUFFERS-1:0] alloc_mask;

  assign alloc_mask = alloc_en ? BUFFERS'(1) << alloc_buf : '0;

  // ROWS TAKEN FROM THE BUFFER ON OFFER
  logic [CHAINS-1:0][CBIN_MAX-1:0]             taken_q;
  logic [CHAINS-1:0][CBIN_MAX-1:0][NCNT_W-1:0] reads_q;
  logic                                        head_full;
  logic                                        head_release;
  logic [       1:0]                           read_count;

  assign head_full = state_q[older_q] == FULL;
  assign head_release = head_full && owed_q[older_q] == '0 && older_avail == '0 && take == '0;
  assign read_count = 2'(rd_en[0]) + 2'(rd_en[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
      reads_q <= '0;
    end else if (ctrl_dp_clear || !head_full || head_release) begin
      taken_q <= '0;
      reads_q <= '0;
    end else begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        if (take[chain]) begin
          taken_q[chain][take_bin[chain]] <= 1'b1;
        end
        if (rd_en[chain]) begin
          reads_q[chain][rd_bin[chain]] <= reads_q[chain][rd_bin[chain]] + NCNT_W'(1);
        end
      end
    end
  end

  // The array registers its take, so a take names a bin offered in the
  // clock before. That offer can be gone by the time the take arrives.
  logic [CHAINS-1:0][CBIN_MAX-1:0] offer_avail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_avail_q <= '0;
    end else begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        offer_avail_q[chain] <= offer[chain].avail;
      end
    end
  end

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    a_take_offered :
    assert property (take[chain] |-> offer_avail_q[chain][take_bin[chain]]);
    a_take_once :
    assert property (take[chain] |-> !taken_q[chain][take_bin[chain]]);
    a_read_taken :
    assert property (rd_en[chain] |-> head_full && taken_q[chain][rd_bin[chain]]);
    a_read_row_length :
    assert property (rd_en[chain] |-> reads_q[chain][rd_bin[chain]] < older_n_elem);
    a_offer_full :
    assert property (offer[chain].avail != '0 |-> head_full);
  end

  // BUFFER OWNERSHIP
  a_reads_due :
  assert property (OWED_W'(read_count) <= owed_q[older_q]);
  a_write_owned :
  assert property (copy_write && !alloc_en |-> state_q[copy_buf] == FILL);
  a_alloc_free :
  assert property (alloc_en |-> free_now[alloc_buf]);
  a_skip_cause :
  assert property (skip |-> $past(pick_s1_q && free_now == '0));
  a_boundary_at_frame :
  assert property (boundary |-> $past(frame));
  a_hold_late :
  assert property (hold && late_q[older_q] |-> offer[0].avail == '0 && offer[1].avail == '0);
  a_mark_records :
  assert property (mark |=> (late_q & ~$past(alloc_mask)) == '0);
  a_take_after_boundary :
  assert property (boundary_take |-> $past(boundary));
  a_take_records :
  assert property (boundary_take |=> (late_q & ~$past(alloc_mask) & ~$past(alloc_mask, 2)) == '0);

  a_state_code :
  assert property (state_q[0] != 2'd3 && state_q[1] != 2'd3);

  // TRAINING GENERATION
  // The older buffer is the one that holds rows, and the generation named to
  // the array is that of every row on offer.
  a_older_held :
  assert property (state_q != '0 |-> state_q[older_q] != 2'd0);
  a_gen_on_offer :
  assert property (offer[0].avail != '0 || offer[1].avail != '0 |-> gen_valid
                   && gen == offer[0].gen);

endmodule

bind ib_trn ib_trn_chk #(
    .BUFFERS(BUFFERS),
    .OWED_W (OWED_W)
) u_ib_trn_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_dp_clear(ctrl_dp_clear),
    .offer(trn_sgr_offer),
    .take(sgr_trn_take),
    .take_bin(sgr_trn_take_bin),
    .rd_en(sgr_trn_rd_en),
    .rd_bin(sgr_trn_rd_bin),
    .skip(trn_ctrl_skip),
    .hold(hold_q),
    .mark(slv_trn_mark),
    .boundary(trn_ctrl_boundary),
    .boundary_take(ctrl_trn_take),
    .frame(in_frame),
    .gen_valid(trn_sgr_gen_valid),
    .gen(trn_sgr_gen),
    .state_q(state_q),
    .owed_q(owed_q),
    .older_q(older_q),
    .older_avail(avail_q[older_q]),
    .late_q(late_q),
    .older_n_elem(buf_mode_q[older_q].n_elem),
    .free_now(free_now),
    .pick_s1_q(pick_s1_q),
    .alloc_en(alloc_en),
    .alloc_buf(alloc_buf),
    .copy_write(copy_write),
    .copy_buf(copy_buf)
);
