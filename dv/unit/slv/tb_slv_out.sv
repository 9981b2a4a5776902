// Weight word testbench: backward solve results through ib_slv_out against words from their formula.
module tb_slv_out;
  import ib_pkg::*;
  import ib_sgr_pkg::*;

  localparam int unsigned GROUP_W = (CBIN_MAX / SLOTS_WC > 1) ? $clog2(CBIN_MAX / SLOTS_WC) : 1;
  localparam int unsigned WATCHDOG = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT NETS
  logic      [   CHAINS-1:0] take = '0;
  logic      [SLOT_WC_W-1:0] take_slot = '0;
  logic      [   BEAM_W-1:0] take_beam = '0;
  logic      [   CHAINS-1:0] result_valid = '0;
  ib_sgr_x_t [   CHAINS-1:0] result_data = '0;
  logic      [   CHAINS-1:0] room;
  logic                      idle;
  logic                      wr_valid;
  logic      [   BEAM_W-1:0] wr_beam;
  logic      [    BIN_W-1:0] wr_bin;
  logic      [   ELEM_W-1:0] wr_elem;
  ib_wgt_t                   wr_data;
  logic                      wr_ready = 1'b0;

  ib_slv_out u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .restart(1'b0),
      .drop(1'b0),
      .n_elem(NCNT_W'(ELEM_MAX)),
      .group(GROUP_W'(0)),
      .take(take),
      .take_slot(take_slot),
      .take_beam(take_beam),
      .result_valid(result_valid),
      .result_data(result_data),
      .room(room),
      .idle(idle),
      .slv_wst_wr_valid(wr_valid),
      .slv_wst_wr_beam(wr_beam),
      .slv_wst_wr_bin(wr_bin),
      .slv_wst_wr_elem(wr_elem),
      .slv_wst_wr_data(wr_data),
      .wst_slv_wr_ready(wr_ready)
  );

  // EXPECTED WORDS
  // Row r goes to chain r mod 2 with its own slot and beam, so every write
  // names the value it came from.
  ib_wgt_t expect_w[bit [BEAM_W+BIN_W+ELEM_W-1:0]];
  int failures = 0;
  int checked = 0;

  task automatic fail(input string message);
    failures++;
    if (failures <= 20) $display("%0t: %s", $time, message);
  endtask

  always @(posedge clk) begin
    wr_ready <= $urandom_range(3) != 0;
    if (rst_n && wr_valid && wr_ready) begin
      if (!expect_w.exists({wr_beam, wr_bin, wr_elem})) begin
        fail($sformatf("write of beam %0d bin %0d element %0d not expected", wr_beam, wr_bin,
                       wr_elem));
      end else begin
        if (wr_data != expect_w[{wr_beam, wr_bin, wr_elem}]) begin
          fail($sformatf("beam %0d bin %0d element %0d: %h, expected %h", wr_beam, wr_bin,
                         wr_elem, wr_data, expect_w[{wr_beam, wr_bin, wr_elem}]));
        end
        expect_w.delete({wr_beam, wr_bin, wr_elem});
        checked++;
      end
    end
  end

  initial begin
    string build;
    int fd;
    int row = 0;
    int re;
    int im;
    int word;
    if (!$value$plusargs("build=%s", build)) build = ".";
    fd = $fopen({build, "/stim.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: no stim.txt");
      $finish;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    while (!$feof(fd)) begin
      int chain;
      chain = row % CHAINS;
      while (!room[chain]) @(posedge clk);
      take <= CHAINS'(1) << chain;
      take_slot <= SLOT_WC_W'(row / CHAINS);
      take_beam <= BEAM_W'(row / (CHAINS * SLOTS_WC));
      @(posedge clk);
      take <= '0;
      for (int n = 0; n < ELEM_MAX; n++) begin
        if ($fscanf(fd, " %h %h %h", re, im, word) != 3) begin
          fail("stimulus ends inside a row");
          break;
        end
        // The first result of a row is its last element.
        expect_w[{BEAM_W'(row / (CHAINS * SLOTS_WC)), BIN_W'({SLOT_WC_W'(row / CHAINS), 1'(chain)}),
                  ELEM_W'(ELEM_MAX - 1 - n)}] = ib_wgt_t'(word);
        result_valid <= CHAINS'(1) << chain;
        result_data[chain] <= '{re: SGR_X_W'(re), im: SGR_X_W'(im)};
        @(posedge clk);
      end
      result_valid <= '0;
      row++;
      void'($fscanf(fd, " "));
      // rows of one slot and beam are written before the slot comes round again
      if (row % (CHAINS * SLOTS_WC * BEAM_MAX) == 0) while (!idle) @(posedge clk);
    end

    for (int clock = 0; clock < WATCHDOG && !(idle && expect_w.size() == 0); clock++) begin
      @(posedge clk);
    end
    if (expect_w.size() != 0) fail($sformatf("%0d weights never written", expect_w.size()));
    $display("%0d weights of %0d rows checked", checked, row);
    if (failures == 0 && checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", failures);
    $finish;
  end

endmodule
