// Request, answer and table port checks for ib_stg.
module ib_stg_chk
  import ib_pkg::*;
#(
    parameter int unsigned PACK = 8,
    localparam int unsigned ENTRY_AW = DROW_W + ELEM_W,
    localparam int unsigned DELAY_WORD_AW = DIR_W + ELEM_W - $clog2(PACK),
    localparam int unsigned BEAM_WORDS = BEAM_MAX * ELEM_MAX / PACK,
    localparam int unsigned BEAM_AW = $clog2(BEAM_WORDS)
) (
    input logic clk,
    input logic rst_n,

    input logic                     req_valid,
    input ib_stg_req_t              req,
    input logic                     out_valid,
    input ib_stg_t     [CHAINS-1:0] out_value,

    input logic                                         take,
    input logic [BEAM_WORDS-1:0][PACK-1:0][DELAY_W-1:0] shadow,
    input logic [BEAM_WORDS-1:0][PACK-1:0][DELAY_W-1:0] copy,

    input logic                                  tbl_wait,
    input logic                                  tbl_grant,
    input logic                                  tbl_refuse,
    input logic                                  tbl_wr,
    input logic [      DELAY_W-1:0]              tbl_data,
    input logic                                  tbl_in_range,
    input logic [     ENTRY_AW-1:0]              tbl_entry,
    input logic                                  ram_rd_en,
    input logic [DELAY_WORD_AW-1:0]              ram_rd_addr,
    input logic [         PACK-1:0][DELAY_W-1:0] ram_rd_data,
    input logic                                  ram_wr_en,
    input logic [DELAY_WORD_AW-1:0]              ram_wr_addr,
    input logic [         PACK-1:0][DELAY_W-1:0] ram_wr_data,

    // Only the select and strobes of a table request are decoded here.
    /* verilator lint_off UNUSEDSIGNAL */
    input ib_tbl_req_t tbl_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input ib_tbl_rsp_t tbl_rsp
);

  localparam int unsigned PACK_W = $clog2(PACK);
  localparam int unsigned TBL_LAT_MIN = 4;  // request first seen to ack, free read port
  localparam int unsigned TBL_LAT_MAX = 6;  // after two clocks held by the generator
  localparam int unsigned ANSWER_LAT = 3;  // read port decision to ack
  localparam logic signed [STG_W-1:0] PART_MAX = STG_W'(1) << STG_FRAC;
  localparam int unsigned KLOG_CODES = 2 ** KLOG_W;
  localparam logic [KLOG_CODES-1:0] KLOG_LEGAL = KLOG_CODES'(
      (64'(1) << (KLOG_MAX + 1)) - (64'(1) << KLOG_MIN));  // bit k set for every legal k_log2

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // REQUESTS
  // Scan-direction rows sit in the RAM from word 0, and beam-set rows read
  // the refresh's copy.
  logic req_beam;
  logic req_ram;
  logic [DELAY_WORD_AW-1:0] req_word;

  assign req_beam = req.row < DROW_W'(BEAM_MAX);
  assign req_ram  = req_valid && !req_beam;
  assign req_word = DELAY_WORD_AW'({DIR_W'(req.row - DROW_W'(BEAM_MAX)), req.elem} >> PACK_W);

  a_request_row :
  assert property (req_valid |-> req.row < DROW_W'(DELAY_ROWS));
  a_request_mode :
  assert property (req_valid |-> KLOG_LEGAL[req.k_log2]);
  a_request_bin :
  assert property (req_valid |-> (BIN_W'({req.bin, 1'b0}) >> req.k_log2) == '0);
  a_request_reads :
  assert property (req_ram |-> ram_rd_en && ram_rd_addr == req_word);
  a_beam_reads_no_ram :
  assert property (req_valid && req_beam && !tbl_grant |-> !ram_rd_en);

  // ANSWERS
  a_answer_time :
  assert property (req_valid |-> ##(STG_LAT) out_valid);
  a_answer_cause :
  assert property (out_valid |-> $past(req_valid, STG_LAT));

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    a_answer_range :
    assert property (out_valid |-> out_value[chain].re <= PART_MAX
        && out_value[chain].re >= -PART_MAX && out_value[chain].im <= PART_MAX
        && out_value[chain].im >= -PART_MAX);
  end

  // TABLE PORT
  logic                                    tbl_beam;
  logic                                    tbl_hit;
  logic                                    tbl_hit_q;
  logic                                    tbl_new;
  logic [TBL_LAT_MAX:1]                    tbl_new_q;  // new request 1..TBL_LAT_MAX clocks ago
  logic [          2:1]                    tbl_held_q;  // waited against a steering request
  logic [          2:1]                    tbl_grant_q;
  logic [          2:1][DELAY_WORD_AW-1:0] rd_addr_q;
  logic [     PACK-1:0][      DELAY_W-1:0] rd_data_q;

  assign tbl_beam = tbl_entry[ELEM_W+:DROW_W] < DROW_W'(BEAM_MAX);
  assign tbl_hit  = (tbl_req.rd || tbl_req.wr) && tbl_req.id == TBL_DELAY;
  assign tbl_new  = tbl_hit && !tbl_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_hit_q   <= 1'b0;
      tbl_new_q   <= '0;
      tbl_held_q  <= '0;
      tbl_grant_q <= '0;
    end else begin
      tbl_hit_q   <= tbl_hit;
      tbl_new_q   <= {tbl_new_q[TBL_LAT_MAX-1:1], tbl_new};
      tbl_held_q  <= {tbl_held_q[1], tbl_wait && req_ram};
      tbl_grant_q <= {tbl_grant_q[1], tbl_grant};
    end
  end

  always_ff @(posedge clk) begin
    rd_addr_q <= {rd_addr_q[1], ram_rd_addr};
    rd_data_q <= ram_rd_data;
  end

  a_tbl_ack_time :
  assert property (tbl_new |-> ##[TBL_LAT_MIN:TBL_LAT_MAX] tbl_rsp.ack);
  a_tbl_ack_cause :
  assert property (tbl_rsp.ack |-> |tbl_new_q[TBL_LAT_MAX:TBL_LAT_MIN]);
  a_tbl_ack_pulse :
  assert property (tbl_rsp.ack |=> !tbl_rsp.ack);
  a_tbl_err_with_ack :
  assert property (tbl_rsp.err |-> tbl_rsp.ack);
  a_tbl_err_zero :
  assert property (tbl_rsp.err |-> tbl_rsp.data == '0);
  a_tbl_grant_taken :
  assert property (tbl_grant |-> ##(ANSWER_LAT) tbl_rsp.ack && !tbl_rsp.err);
  a_tbl_refuse_taken :
  assert property (tbl_refuse |-> ##(ANSWER_LAT) tbl_rsp.ack && tbl_rsp.err);
  a_tbl_outside_refused :
  assert property (tbl_wait && !tbl_in_range |-> tbl_refuse);

  // READ PORT SHARING
  // A table access refused inside the table met a steering request in every
  // clock it waited.
  a_tbl_yields :
  assert property (tbl_grant && !tbl_beam |-> !req_ram);
  a_tbl_refused_when_held :
  assert property (tbl_refuse && tbl_in_range |-> !tbl_beam && req_ram && &tbl_held_q);
  a_tbl_beam_never_waits :
  assert property (tbl_wait && tbl_in_range && tbl_beam |-> tbl_grant);

  // READ-MODIFY-WRITE
  logic [DELAY_WORD_AW-1:0] tbl_ram_word;
  logic [BEAM_AW-1:0] tbl_beam_word;

  assign tbl_ram_word = DELAY_WORD_AW'({DIR_W'(tbl_entry[ELEM_W+:DROW_W] - DROW_W'(BEAM_MAX)),
                                        tbl_entry[ELEM_W-1:0]} >> PACK_W);
  assign tbl_beam_word = BEAM_AW'(tbl_entry >> PACK_W);

  a_write_after_read :
  assert property (ram_wr_en |-> tbl_wr && tbl_grant_q[2] && ram_wr_addr == rd_addr_q[2]);
  a_write_own_entry :
  assert property (ram_wr_en |-> !tbl_beam && ram_wr_addr == tbl_ram_word);

  for (genvar slot = 0; slot < PACK; slot++) begin : g_slot
    logic keep;

    assign keep = ram_wr_en && tbl_entry[PACK_W-1:0] != PACK_W'(slot);

    a_write_keeps_others :
    assert property (keep |-> ram_wr_data[slot] == rd_data_q[slot]);
  end

  // BEAM-SET SHADOW
  // A host write changes its own entry of the shadow and nothing else, and
  // the refresh copy changes only when a refresh takes the whole shadow.
  logic shadow_write;

  assign shadow_write = tbl_rsp.ack && !tbl_rsp.err && tbl_wr && tbl_beam;

  for (genvar word = 0; word < BEAM_WORDS; word++) begin : g_word
    for (genvar slot = 0; slot < PACK; slot++) begin : g_slot
      logic own;

      assign own = tbl_beam_word == BEAM_AW'(word) && tbl_entry[PACK_W-1:0] == PACK_W'(slot);

      a_shadow_own_entry :
      assert property (!$stable(shadow[word][slot]) |-> shadow_write && own);
    end
  end

  a_shadow_written :
  assert property (shadow_write |-> shadow[tbl_beam_word][tbl_entry[PACK_W-1:0]] == tbl_data);
  a_take_copies :
  assert property (take |=> copy == $past(shadow));
  a_copy_held :
  assert property (!$past(take) |-> $stable(copy));
  a_take_before_reads :
  assert property (take |-> !(req_valid && req_beam));

endmodule

bind ib_stg ib_stg_chk #(
    .PACK(PACK)
) u_ib_stg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(slv_stg_req_valid),
    .req(slv_stg_req),
    .out_valid(stg_slv_valid),
    .out_value(stg_slv_a),
    .take(ctrl_stg_take),
    .shadow(shadow_q),
    .copy(copy_q),
    .tbl_wait(tbl_wait_q),
    .tbl_grant(tbl_grant),
    .tbl_refuse(tbl_refuse),
    .tbl_wr(tbl_wr_q),
    .tbl_data(tbl_data_q),
    .tbl_in_range(tbl_in_range),
    .tbl_entry(tbl_entry_q),
    .ram_rd_en(req_ram || (tbl_grant && !tbl_beam)),
    .ram_rd_addr(req_ram ? scan_word(req_entry) : scan_word(tbl_entry_q)),
    .ram_rd_data(delay_rd_word),
    .ram_wr_en(ram_write),
    .ram_wr_addr(scan_word(tbl_entry_q)),
    .ram_wr_data(tbl_merged),
    .tbl_req(ctrl_tbl_req),
    .tbl_rsp(stg_ctrl_tbl_rsp)
);
