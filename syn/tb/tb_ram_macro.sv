// RAM wrapper shapes of the design under random traffic.
module tb_ram_macro;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned SHAPES = 15;

  logic clk;
  int unsigned mismatches[SHAPES];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // SHAPES IN USE
  ib_ram_1r1w_check #(128, 80) u_fft_rob (
      .clk(clk),
      .mismatches(mismatches[0])
  );
  ib_ram_1r1w_check #(512, 40) u_ctn_ring (
      .clk(clk),
      .mismatches(mismatches[1])
  );
  ib_ram_1r1w_check #(256, 64) u_afb_history (
      .clk(clk),
      .mismatches(mismatches[2])
  );
  ib_ram_1r1w_check #(856, 256) u_sfb_outq (
      .clk(clk),
      .mismatches(mismatches[3])
  );
  ib_ram_1r1w_check #(64, 570) u_sfb_bank (
      .clk(clk),
      .mismatches(mismatches[4])
  );
  ib_ram_1r1w_check #(64, 66) u_egress_buffer (
      .clk(clk),
      .mismatches(mismatches[5])
  );
  ib_ram_1r1w_check #(256, 337) u_bwe_input (
      .clk(clk),
      .mismatches(mismatches[6])
  );
  ib_ram_1rw_check #(256, 32) u_cal_coef (
      .clk(clk),
      .mismatches(mismatches[7])
  );

  ib_ram_1r1w_check #(192, 320) u_trn_samples (
      .clk(clk),
      .mismatches(mismatches[10])
  );
  ib_ram_1r1w_check #(64, 88) u_trn_energy (
      .clk(clk),
      .mismatches(mismatches[11])
  );
  ib_ram_1r1w_check #(128, 74) u_tst_d (
      .clk(clk),
      .mismatches(mismatches[12])
  );
  ib_ram_1r1w_check #(640, 48) u_tst_u (
      .clk(clk),
      .mismatches(mismatches[13])
  );
  ib_ram_1r1w_check #(128, 64, 32) u_wst_pair (
      .clk(clk),
      .mismatches(mismatches[14])
  );

  // OTHER MACRO KINDS
  ib_ram_1r1w_check #(96, 40) u_regfile_32 (
      .clk(clk),
      .mismatches(mismatches[8])
  );
  ib_ram_1rw_check #(4096, 40) u_sram_2048 (
      .clk(clk),
      .mismatches(mismatches[9])
  );

  initial begin
    automatic int unsigned total = 0;
    repeat (CYCLES) @(posedge clk);
    foreach (mismatches[shape]) total += mismatches[shape];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", total);
    end
    $finish;
  end

endmodule
