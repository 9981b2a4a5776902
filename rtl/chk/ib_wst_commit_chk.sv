// Every frame of a beam reads one bank, and that bank holds one commit.
module ib_wst_commit_chk
  import ib_pkg::*;
#(
    localparam int unsigned SLOT_AW = $clog2(MACS)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               ctrl_dp_clear,
    input logic                               bwe_wst_rd_en,
    input logic    [ WORD_AW-1:0]             bwe_wst_rd_addr,
    input logic    [    MACS-1:0][BEAM_W-1:0] bwe_wst_rd_beam,
    input ib_wgt_t [    MACS-1:0]             wst_bwe_rd_data,
    input logic                               bwe_wst_frame,
    input logic                               bwe_wst_commit,
    input logic                               bwe_wst_mode_change,
    input logic    [BEAM_MAX-1:0]             gen_q,
    input logic    [BEAM_MAX-1:0]             valid_q,
    input logic    [BEAM_MAX-1:0]             ready_q,
    input logic    [  NCNT_W-1:0]             lay_n,
    input logic    [  MCNT_W-1:0]             lay_m,
    input logic    [  KLOG_W-1:0]             lay_k,
    input logic                               prepared,
    input logic    [    MACS-1:0]             rd_sel,
    input ib_wgt_t                            ram_rd_data        [2][MACS],
    input logic                               host_we,
    input logic                               host_bank,
    input logic    [ WORD_AW-1:0]             host_word,
    input logic    [ SLOT_AW-1:0]             host_slot,
    input logic                               slv_we,
    input logic                               slv_bank,
    input logic    [  WIDX_W-1:0]             slv_index
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || ctrl_dp_clear);

  // CLOCK COUNT
  int unsigned cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 1;
    end else begin
      cycle_q <= cycle_q + 1;
    end
  end

  // BANK OF EACH BEAM IN THE FRAME
  // A read in the clock of the frame pulse still belongs to the frame before.
  logic [BEAM_MAX-1:0] seen_q;
  logic [BEAM_MAX-1:0] bank_q;
  int unsigned first_read_q[BEAM_MAX];
  logic [BEAM_MAX-1:0] seen_d;
  logic [BEAM_MAX-1:0] bank_d;
  logic [MACS-1:0] read_mine;  // slot read for a valid beam
  logic [MACS-1:0] wrong_bank;

  always_comb begin
    seen_d = seen_q;
    bank_d = bank_q;
    for (int j = 0; j < MACS; j++) begin
      read_mine[j]  = bwe_wst_rd_en && valid_q[bwe_wst_rd_beam[j]];
      wrong_bank[j] = 1'b0;
      if (read_mine[j]) begin
        if (seen_d[bwe_wst_rd_beam[j]]) begin
          wrong_bank[j] = rd_sel[j] != bank_d[bwe_wst_rd_beam[j]];
        end else begin
          seen_d[bwe_wst_rd_beam[j]] = 1'b1;
          bank_d[bwe_wst_rd_beam[j]] = rd_sel[j];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
      bank_q <= '0;
    end else if (ctrl_dp_clear || bwe_wst_frame) begin
      seen_q <= '0;
    end else begin
      seen_q <= seen_d;
      bank_q <= bank_d;
      for (int b = 0; b < BEAM_MAX; b++) begin
        if (seen_d[b] && !seen_q[b]) first_read_q[b] <= cycle_q;
      end
    end
  end

  // LAST WRITE OF EVERY WEIGHT
  // Gather copies are left out, because they rewrite a word with the value
  // just read from it or fill the target bank before the beams move there.
  int unsigned written_q[2][WORDS_PER_BANK][MACS];
  logic [WORD_AW-1:0] slv_word;
  logic [SLOT_AW-1:0] slv_slot;

  assign slv_word = slv_index[WIDX_W-1:SLOT_AW];
  assign slv_slot = slv_index[SLOT_AW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int word = 0; word < WORDS_PER_BANK; word++) begin
          for (int j = 0; j < MACS; j++) begin
            written_q[bank][word][j] <= 0;
          end
        end
      end
    end else begin
      if (host_we) written_q[host_bank][host_word][host_slot] <= cycle_q;
      if (slv_we) written_q[slv_bank][slv_word][slv_slot] <= cycle_q;
    end
  end

  // WRITES INSIDE A FRAME
  // A write that lands after a beam's first read of the frame, in a word the
  // frame reads later, gives the beam old and new weights in one frame.
  logic [MACS-1:0] torn;

  always_comb begin
    for (int j = 0; j < MACS; j++) begin
      logic [BEAM_W-1:0] beam;
      beam = bwe_wst_rd_beam[j];
      torn[j] = read_mine[j] && seen_q[beam]
          && written_q[bank_q[beam]][bwe_wst_rd_addr][j] >= first_read_q[beam];
    end
  end

  // OWNED BANKS
  // No host or solver write lands in the bank a valid beam reads, and a ready
  // beam's free bank holds exactly what was committed until it flips. The
  // owner of a written weight comes from the layout of the clock before,
  // because a write landing with a prepare was placed in the old layout.
  logic [NCNT_W-1:0] lay_n_q;
  logic [MCNT_W-1:0] lay_m_q;
  logic [KLOG_W-1:0] lay_k_q;
  logic host_owned;
  logic slv_owned;

  always_ff @(posedge clk) begin
    lay_n_q <= lay_n;
    lay_m_q <= lay_m;
    lay_k_q <= lay_k;
  end

  function automatic logic owned(input logic bank, input int unsigned index);
    logic [BEAM_W-1:0] owner;
    if (lay_n_q == '0 || lay_m_q == '0 || index >= (int'(lay_n_q) * int'(lay_m_q) << lay_k_q)) begin
      return 1'b0;
    end
    owner = BEAM_W'((index / int'(lay_n_q)) % int'(lay_m_q));
    return (valid_q[owner] && bank == gen_q[owner]) || (ready_q[owner] && bank == !gen_q[owner]);
  endfunction

  assign host_owned = host_we && owned(host_bank, int'(host_word) * MACS + int'(host_slot));
  assign slv_owned  = slv_we && owned(slv_bank, int'(slv_index));

  // READ DATA
  logic [MACS-1:0] sel_s1_q;
  ib_wgt_t [MACS-1:0] expect_s2_q;
  logic [MACS-1:0] data_wrong;

  always_ff @(posedge clk) begin
    if (bwe_wst_rd_en) sel_s1_q <= rd_sel;
    for (int j = 0; j < MACS; j++) begin
      expect_s2_q[j] <= ram_rd_data[sel_s1_q[j]][j];
    end
  end

  always_comb begin
    for (int j = 0; j < MACS; j++) begin
      data_wrong[j] = wst_bwe_rd_data[j] != expect_s2_q[j];
    end
  end

  // FLIPS
  logic [BEAM_MAX-1:0] gen_past_q;
  logic [BEAM_MAX-1:0] valid_past_q;
  logic [BEAM_MAX-1:0] flipped;

  always_ff @(posedge clk) begin
    gen_past_q   <= gen_q;
    valid_past_q <= valid_q;
  end

  assign flipped = valid_q & valid_past_q & (gen_q ^ gen_past_q);

  // PROPERTIES
  a_frame_bank :
  assert property (wrong_bank == '0);
  a_no_torn_read :
  assert property (torn == '0);
  a_bank_owned :
  assert property (!host_owned && !slv_owned);
  a_read_data :
  assert property (bwe_wst_rd_en ##2 1 |-> data_wrong == '0);
  a_flip_at_commit :
  assert property (flipped != '0 |-> $past(
      bwe_wst_frame && (bwe_wst_commit || bwe_wst_mode_change || prepared)
  ));

endmodule

bind ib_wst ib_wst_commit_chk u_ib_wst_commit_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_dp_clear(ctrl_dp_clear),
    .bwe_wst_rd_en(bwe_wst_rd_en),
    .bwe_wst_rd_addr(bwe_wst_rd_addr),
    .bwe_wst_rd_beam(bwe_wst_rd_beam),
    .wst_bwe_rd_data(wst_bwe_rd_data),
    .bwe_wst_frame(bwe_wst_frame),
    .bwe_wst_commit(bwe_wst_commit),
    .bwe_wst_mode_change(bwe_wst_mode_change),
    .gen_q(gen_q),
    .valid_q(valid_q),
    .ready_q(ready_q),
    .lay_n(ctrl_wst_layout.n_elem),
    .lay_m(ctrl_wst_layout.m_beams),
    .lay_k(ctrl_wst_layout.k_log2),
    .prepared(prep_q != PREP_IDLE),
    .rd_sel(rd_sel),
    .ram_rd_data(ram_rd_data),
    .host_we(host_we),
    .host_bank(tbl_bank_s3_q),
    .host_word(host_word),
    .host_slot(host_slot),
    .slv_we(slv_head_we),
    .slv_bank(slv_head_bank),
    .slv_index(slv_head.index)
);
