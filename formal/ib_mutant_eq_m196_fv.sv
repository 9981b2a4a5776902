// Prototype table reads of ib_sfb against mutant M196, which reads in more clocks.
module ib_mutant_eq_m196_fv
  import ib_pkg::*;
(
    input logic clk,
    input logic free_rst_n,
    input logic ctrl_dp_clear,
    input ib_mode_t [1:0] ctrl_mode,
    input ib_tbl_req_t ctrl_tbl_req,
    input logic bwe_sfb_valid,
    input ib_bpr_t bwe_sfb_beat,
    input ib_pair_t [BEAM_MAX-1:0] bwe_sfb_data
);

  // RESET
  // The first clock is in reset, and a reset may come again at any clock.
  // verilator lint_off PROCASSINIT
  logic start_q = 1'b1;
  // verilator lint_on PROCASSINIT
  logic rst_n;

  always_ff @(posedge clk) start_q <= 1'b0;
  assign rst_n = free_rst_n && !start_q;

  // DESIGN
  /* verilator lint_off UNUSEDSIGNAL */
  ib_tbl_rsp_t sfb_ctrl_tbl_rsp;
  logic sfb_egr_valid;
  ib_osm_t sfb_egr_beat;
  ib_out_t [BEAM_MAX-1:0] sfb_egr_data;
  /* verilator lint_on UNUSEDSIGNAL */

  ib_sfb u_sfb (.*);

  // READS OF THE CLOCK BEFORE
  // The mutant changes only the enable of each table RAM, and it is high in
  // every clock the design's is. The address, the write port and the RAM are
  // those of the design, so after a clock in which the design reads, both
  // forms hold the same word. The words differ only after a clock in which
  // the mutant alone reads, and no reader samples the RAM then.
  logic [1:0][SYN_FRAMES-1:0] read_q;

  for (genvar tbl = 0; tbl < 2; tbl++) begin : g_tbl
    for (genvar bank = 0; bank < SYN_FRAMES; bank++) begin : g_bank
      always_ff @(posedge clk) begin
        read_q[tbl][bank] <= u_sfb.g_tbl[tbl].g_bank[bank].u_proto.rd_en;
      end

      always_comb begin
        if (u_sfb.g_tbl[tbl].g_bank[bank].u_proto.rd_en) begin
          a_m196_superset :
          assert (u_sfb.g_tbl[tbl].g_bank[bank].engine_rd
                  || u_sfb.g_tbl[tbl].g_bank[bank].host_hit || !u_sfb.host_wr_q);
        end
      end
    end
  end

  // READERS
  // The engine samples the words of its table in the second stage, and the
  // host port samples its slot in the clock after the host read.
  logic [SYN_FRAMES-1:0] tap_read;

  always_comb begin
    for (int tap = 0; tap < SYN_FRAMES; tap++) begin
      tap_read[tap] = read_q[u_sfb.tbl_sel_s2][u_sfb.tap_bank_s2[tap]];
    end
  end

  always_comb begin
    if (!start_q && u_sfb.valid_s[2]) begin
      a_m196_engine : assert (&tap_read);
    end
    if (!start_q && u_sfb.host_rd_valid_q && !u_sfb.host_wr_q) begin
      a_m196_host : assert (read_q[u_sfb.host_rd_bank_q][u_sfb.host_rd_slot_q]);
    end
  end

endmodule
