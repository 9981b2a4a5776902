// Analysis history writer: frame tracking, bank append pointers and block release.
module ib_afb_wr
  import ib_pkg::*;
#(
    parameter int unsigned HIST_DEPTH = 512,
    localparam int unsigned BANKS = 2 * TAPS,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned HIST_AW = $clog2(HIST_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_dp_clear,
    input ib_mode_t [1:0] ctrl_mode,

    // INGRESS COLUMNS
    input logic                ing_afb_valid,
    input ib_col_t             ing_afb_col,
    input ib_in_t  [LANES-1:0] ing_afb_data,

    // HISTORY WRITE
    output logic   [  LANES-1:0]      wr_lane_en_s2,
    output logic   [  BANKS-1:0]      wr_lane_bank_s2,
    output logic   [HIST_AW-1:1]      wr_lane_addr_s2,
    output ib_in_t [  LANES-1:0][1:0] wr_lane_data_s2,

    // BLOCK RELEASE
    output logic                  wr_ctl_push_s2,
    output ib_tag_t               wr_ctl_tag_s2,
    output logic    [ SLOT_W-1:0] wr_ctl_slot_s2,
    output logic    [  LANES-1:0] wr_ctl_lane_en_s2,
    output logic    [ KLOG_W-1:0] wr_ctl_k_log2_s2,
    output logic                  wr_ctl_tbl_sel_s2,
    output logic    [ BANK_W-1:0] wr_ctl_bank_s2,
    output logic    [ BANK_W-1:0] wr_ctl_age_s2,
    output logic    [HIST_AW-1:1] wr_ctl_base_s2
);

  // INPUT REGISTERS
  logic valid_s1;
  ib_col_t col_s1;
  ib_in_t [LANES-1:0] data_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (ctrl_dp_clear) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= ing_afb_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ing_afb_valid) begin
      col_s1  <= ing_afb_col;
      data_s1 <= ing_afb_data;
    end
  end

  // FRAME STATE
  logic started_q;
  logic gen_q;
  logic even_q;
  logic [BANK_W-1:0] age_q;
  logic [BANK_W-1:0] bank_q;
  logic [HIST_AW-1:1] base_q;
  logic [PAIR_W-1:0] snap_q;
  logic [KLOG_W-1:0] k_log2_q;
  logic tbl_sel_q;
  ib_tag_t tag_q;
  logic [HIST_AW-1:1] wptr_q[BANKS];

  // NEW FRAME
  // Even frames of a mode land on even banks and odd frames on odd banks, so
  // even banks always feed the first member of the output pair. A mode start
  // may skip one bank for this.
  logic frame_start;
  logic new_mode;
  logic even_next;
  logic [BANK_W-1:0] bank_step;
  logic [BANK_W-1:0] bank_next;
  logic [KLOG_W-1:0] k_log2_next;
  logic tbl_sel_next;
  logic [HIST_AW-1:1] frame_words;
  logic [BANK_W-1:0] age_next;

  // ctrl_mode arrives late in the clock, so the frame geometry of each
  // generation is taken from a registered copy. The mode entry of a
  // generation is written several clocks before ingress tags a frame with it,
  // so these registers need no reset or enable.
  logic [1:0][KLOG_W-1:0] gen_k_log2_q;
  logic [1:0] gen_tbl_sel_q;
  logic [1:0][HIST_AW-1:1] gen_words_q;

  always_ff @(posedge clk) begin
    for (int gen = 0; gen < 2; gen++) begin
      gen_k_log2_q[gen]  <= ctrl_mode[gen].k_log2;
      gen_tbl_sel_q[gen] <= ctrl_mode[gen].tbl_sel;
      gen_words_q[gen]   <= (HIST_AW - 1)'(slots_of(ctrl_mode[gen].n_elem))
          << (ctrl_mode[gen].k_log2 - KLOG_W'(2));
    end
  end

  assign frame_start = valid_s1 && col_s1.tag.sof;
  assign new_mode = !started_q || (col_s1.tag.gen != gen_q);
  assign even_next = new_mode || !even_q;
  assign bank_step = bank_q + BANK_W'(1);
  assign bank_next = (bank_step[0] == even_next) ? bank_step + BANK_W'(1) : bank_step;
  assign k_log2_next = gen_k_log2_q[col_s1.tag.gen];
  assign tbl_sel_next = gen_tbl_sel_q[col_s1.tag.gen];
  assign frame_words = gen_words_q[col_s1.tag.gen];
  assign age_next = new_mode ? '0 : ((age_q == '1) ? age_q : age_q + BANK_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      gen_q     <= 1'b0;
      even_q    <= 1'b0;
      age_q     <= '0;
      bank_q    <= '1;
      base_q    <= '0;
      k_log2_q  <= KLOG_W'(KLOG_MIN);
      tbl_sel_q <= 1'b0;
      tag_q     <= '0;
    end else if (ctrl_dp_clear) begin
      started_q <= 1'b0;
      gen_q     <= 1'b0;
      even_q    <= 1'b0;
      age_q     <= '0;
      bank_q    <= '1;
      base_q    <= '0;
      k_log2_q  <= KLOG_W'(KLOG_MIN);
      tbl_sel_q <= 1'b0;
      tag_q     <= '0;
    end else if (frame_start) begin
      started_q <= 1'b1;
      gen_q     <= col_s1.tag.gen;
      even_q    <= even_next;
      age_q     <= age_next;
      bank_q    <= bank_next;
      base_q    <= wptr_q[bank_next];
      k_log2_q  <= k_log2_next;
      tbl_sel_q <= tbl_sel_next;
      tag_q     <= col_s1.tag;
    end
  end

  // BANK APPEND POINTERS
  // Every bank is a ring to which each of its frames appends S rows of K/4
  // words. A new mode appends behind the old one, so the last old frames stay
  // readable while their blocks drain.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        wptr_q[bank] <= '0;
      end
    end else if (ctrl_dp_clear) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        wptr_q[bank] <= '0;
      end
    end else if (frame_start) begin
      wptr_q[bank_next] <= wptr_q[bank_next] + frame_words;
    end
  end

  // SNAPSHOT INDEX
  logic [PAIR_W-1:0] snap_cur;
  logic [KLOG_W-1:0] k_log2_cur;
  logic [PAIR_W-1:0] snap_last;

  assign snap_cur   = frame_start ? '0 : snap_q;
  assign k_log2_cur = frame_start ? k_log2_next : k_log2_q;
  assign snap_last  = PAIR_W'((HALF_MAX - 1) >> (KLOG_W'(KLOG_MAX) - k_log2_cur));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_q <= '0;
    end else if (ctrl_dp_clear) begin
      snap_q <= '0;
    end else if (valid_s1 && col_s1.last) begin
      snap_q <= snap_cur + PAIR_W'(1);
    end else if (frame_start) begin
      snap_q <= '0;
    end
  end

  // WRITE ADDRESS
  // Row of slot c starts c rows of K/4 words above the frame base.
  logic [HIST_AW-1:1] base_cur;
  logic [HIST_AW-1:1] row_offset;
  logic accept;
  logic pair_done;
  ib_tag_t tag_cur;

  assign base_cur = frame_start ? wptr_q[bank_next] : base_q;
  assign row_offset = ((HIST_AW - 1)'(col_s1.slot) << (k_log2_cur - KLOG_W'(2))) |
      (HIST_AW - 1)'(snap_cur[PAIR_W-1:1]);
  assign accept = valid_s1 && (started_q || col_s1.tag.sof);
  assign pair_done = accept && snap_cur[0];

  always_comb begin
    tag_cur = frame_start ? col_s1.tag : tag_q;
    tag_cur.sof = col_s1.slot == '0;
  end

  // SAMPLE PAIRS
  // A history word holds snapshots 2i and 2i + 1 of one slot. The even sample
  // waits here for its partner and the pair is written at once, because the
  // macro write mask is tied high.
  ib_in_t [SLOTS-1:0][LANES-1:0] held_q;

  always_ff @(posedge clk) begin
    if (accept && !snap_cur[0]) begin
      held_q[col_s1.slot] <= data_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_lane_en_s2  <= '0;
      wr_ctl_push_s2 <= 1'b0;
    end else if (ctrl_dp_clear) begin
      wr_lane_en_s2  <= '0;
      wr_ctl_push_s2 <= 1'b0;
    end else begin
      wr_lane_en_s2  <= pair_done ? col_s1.lane_en : '0;
      wr_ctl_push_s2 <= accept && (snap_cur == snap_last) && (col_s1.lane_en != '0);
    end
  end

  // A pair never completes on a frame start, so the write takes the current bank.
  always_ff @(posedge clk) begin
    if (pair_done) begin
      wr_lane_bank_s2 <= BANKS'(1) << bank_q;
      wr_lane_addr_s2 <= base_cur + row_offset;
      for (int lane = 0; lane < LANES; lane++) begin
        wr_lane_data_s2[lane] <= {data_s1[lane], held_q[col_s1.slot][lane]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      wr_ctl_tag_s2     <= tag_cur;
      wr_ctl_slot_s2    <= col_s1.slot;
      wr_ctl_lane_en_s2 <= col_s1.lane_en;
      wr_ctl_k_log2_s2  <= k_log2_cur;
      wr_ctl_tbl_sel_s2 <= frame_start ? tbl_sel_next : tbl_sel_q;
      wr_ctl_bank_s2    <= frame_start ? bank_next : bank_q;
      wr_ctl_age_s2     <= frame_start ? age_next : age_q;
      wr_ctl_base_s2    <= base_cur;
    end
  end

endmodule
