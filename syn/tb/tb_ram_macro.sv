// RAM wrapper shapes of the design under random traffic, and the macros they are built from.
module tb_ram_macro;
  import ib_ram_macro_tally_pkg::census;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned SHAPES = 18;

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
  ib_ram_1r1w_check #(32, 138) u_regfile_32 (
      .clk(clk),
      .mismatches(mismatches[8])
  );
  ib_ram_1rw_check #(4096, 40) u_sram_2048 (
      .clk(clk),
      .mismatches(mismatches[9])
  );
  ib_ram_1rw_check #(128, 64) u_sram_128 (
      .clk(clk),
      .mismatches(mismatches[15])
  );
  ib_ram_1rw_check #(256, 256) u_sram_256 (
      .clk(clk),
      .mismatches(mismatches[16])
  );

  // UNDER THE MACRO SIZE
  ib_ram_1rw_check #(64, 32) u_small_1rw (
      .clk(clk),
      .mismatches(mismatches[17])
  );

  // MACRO CENSUS
  bind fakeregfile_32x46 ib_ram_macro_tally #("fakeregfile_32x46") u_tally ();
  bind fakeregfile_64x64 ib_ram_macro_tally #("fakeregfile_64x64") u_tally ();
  bind fakeregfile_128x64 ib_ram_macro_tally #("fakeregfile_128x64") u_tally ();
  bind fakeram7_128x64 ib_ram_macro_tally #("fakeram7_128x64") u_tally ();
  bind fakeram7_256x32 ib_ram_macro_tally #("fakeram7_256x32") u_tally ();
  bind fakeram7_256x256 ib_ram_macro_tally #("fakeram7_256x256") u_tally ();
  bind fakeram7_2048x39 ib_ram_macro_tally #("fakeram7_2048x39") u_tally ();

  // The expected census is written by dv/unit/ram/ref_ram.py. Without
  // +census only the traffic is checked.
  function automatic int unsigned census_errors(string file);
    int unsigned expected[string];
    int unsigned errors = 0;
    string shape;
    string macro;
    int unsigned count;
    int fd = $fopen(file, "r");
    if (fd == 0) begin
      $display("census file %s not found", file);
      return 1;
    end
    while ($fscanf(fd, "%s %s %d", shape, macro, count) == 3) begin
      expected[{shape, " ", macro}] = count;
    end
    $fclose(fd);
    foreach (census[key]) begin
      if (!expected.exists(key)) expected[key] = 0;
    end
    foreach (expected[key]) begin
      count = census.exists(key) ? census[key] : 0;
      if (count != expected[key]) begin
        $display("census %s: seen %0d expected %0d", key, count, expected[key]);
        errors++;
      end
    end
    return errors;
  endfunction

  initial begin
    automatic int unsigned total = 0;
    automatic string census_file;
    repeat (CYCLES) @(posedge clk);
    foreach (mismatches[shape]) total += mismatches[shape];
    if ($value$plusargs("census=%s", census_file)) begin
      total += census_errors(census_file);
    end
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", total);
    end
    $finish;
  end

endmodule
