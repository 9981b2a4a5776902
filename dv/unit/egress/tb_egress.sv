`timescale 1ns / 1ps

module tb_egress;
  import ib_pkg::*;

  localparam int unsigned DRAIN = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic ctrl_dp_hold = 1'b0;
  logic ctrl_dp_clear = 1'b0;
  ib_mode_t [1:0] ctrl_mode;
  logic sfb_egr_valid = 1'b0;
  ib_osm_t sfb_egr_beat;
  ib_out_t [BEAM_MAX-1:0] sfb_egr_data;
  logic [LANES-1:0] tx_tvalid;
  logic [LANES-1:0] tx_tready = '1;
  logic [LANES-1:0][63:0] tx_tdata;
  logic [LANES-1:0][7:0] tx_tkeep;
  logic [LANES-1:0] tx_tuser;
  logic egr_ctrl_quiet;
  logic egr_ctrl_sof;
  logic egr_ctrl_gen;
  logic [LANES-1:0] egr_ctrl_drop;

  always #1 clk = ~clk;

  // A reset that is low from time zero gives the lane flops no edge, and they
  // would hold their random values at the first rising edge.
  initial #0.2 rst_n = 1'b0;

  ib_egress dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_dp_hold(ctrl_dp_hold),
      .ctrl_dp_clear(ctrl_dp_clear),
      .ctrl_mode(ctrl_mode),
      .sfb_egr_valid(sfb_egr_valid),
      .sfb_egr_beat(sfb_egr_beat),
      .sfb_egr_data(sfb_egr_data),
      .tx_tvalid(tx_tvalid),
      .tx_tready(tx_tready),
      .tx_tdata(tx_tdata),
      .tx_tkeep(tx_tkeep),
      .tx_tuser(tx_tuser),
      .egr_ctrl_quiet(egr_ctrl_quiet),
      .egr_ctrl_sof(egr_ctrl_sof),
      .egr_ctrl_gen(egr_ctrl_gen),
      .egr_ctrl_drop(egr_ctrl_drop)
  );

  typedef struct {
    int index;
    logic [63:0] data;
    logic [7:0] keep;
    logic user;
  } word_t;

  typedef struct {
    string kind;
    int start;
    int length;
    int mask;
    int expect_drop;
    int drops;
  } phase_t;

  string build;
  int errors = 0;
  int now = 0;
  int end_cycle = 0;
  int sample_at[$];
  int sample_gen[$];
  int sample_sof[$];
  int sample_beams[$];
  int sample_values[$][2*BEAM_MAX];
  word_t lane_words[LANES][$];
  int lane_head[LANES];
  byte status[LANES][int];  // 1 dropped, 2 cleared
  int arrived[LANES];
  int delivered[LANES];
  int dropped[LANES];
  int cleared[LANES];
  int peak[LANES];
  phase_t phases[$];
  int next_sample = 0;
  int last_in_index = -1;
  bit last_in_sof = 0;
  bit last_in_gen = 0;
  bit last_in_valid = 0;
  int hold_start = -1;
  int clear_at = -1;
  int sof_seen = 0;

  task automatic fail(string text);
    errors++;
    if (errors <= 10) $display("MISMATCH at cycle %0d: %s", now, text);
  endtask

  // LOAD VECTORS
  initial begin
    int fd, code;
    if (!$value$plusargs("build=%s", build)) build = ".";
    fd = $fopen({build, "/samples.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: no samples.txt");
      $finish;
    end
    while (1) begin
      int at, gen, sof, beams;
      int values[2*BEAM_MAX];
      code = $fscanf(fd, "%d %d %d %d", at, gen, sof, beams);
      if (code != 4) break;
      for (int i = 0; i < 2 * BEAM_MAX; i++) void'($fscanf(fd, "%d", values[i]));
      sample_at.push_back(at);
      sample_gen.push_back(gen);
      sample_sof.push_back(sof);
      sample_beams.push_back(beams);
      sample_values.push_back(values);
    end
    $fclose(fd);
    for (int lane = 0; lane < LANES; lane++) begin
      fd = $fopen($sformatf("%s/lane%0d.txt", build, lane), "r");
      while (1) begin
        word_t word;
        int index, user;
        logic [31:0] high, low;
        logic [7:0] keep;
        code = $fscanf(fd, "%d %h %h %h %d", index, high, low, keep, user);
        if (code != 5) break;
        word.index = index;
        word.data  = {high, low};
        word.keep  = keep;
        word.user  = user[0];
        lane_words[lane].push_back(word);
      end
      $fclose(fd);
    end
    fd = $fopen({build, "/phases.txt"}, "r");
    while (1) begin
      phase_t phase;
      code = $fscanf(fd, "%s", phase.kind);
      if (code != 1) break;
      phase.length = 0;
      phase.mask = 0;
      phase.expect_drop = 0;
      phase.drops = 0;
      case (phase.kind)
        "S":
        void'($fscanf(fd, "%d %d %d %d", phase.start, phase.length, phase.mask, phase.expect_drop));
        "J": void'($fscanf(fd, "%d %d", phase.start, phase.length));
        "H", "C", "E": void'($fscanf(fd, "%d", phase.start));
        default: ;
      endcase
      if (phase.kind == "E") end_cycle = phase.start;
      else phases.push_back(phase);
    end
    $fclose(fd);
  end

  // SINK AND SOURCE
  function automatic bit stalled(int lane);
    foreach (phases[i]) begin
      if (phases[i].kind == "S" && (phases[i].mask >> lane) % 2 == 1
          && now >= phases[i].start && now < phases[i].start + phases[i].length)
        return 1'b1;
      if (phases[i].kind == "J" && now >= phases[i].start
          && now < phases[i].start + phases[i].length && $urandom % 4 == 0)
        return 1'b1;
      if (phases[i].kind == "H" && now >= phases[i].start && now < phases[i].start + 10)
        return 1'b1;
      if (phases[i].kind == "H" && lane == 0 && now >= phases[i].start && now < phases[i].start + 30)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < LANES; lane++) tx_tready[lane] = !stalled(lane);
      ctrl_dp_hold  = 1'b0;
      ctrl_dp_clear = 1'b0;
      foreach (phases[i]) begin
        if (phases[i].kind == "H" && now >= phases[i].start + 5 && now < phases[i].start + 60)
          ctrl_dp_hold = 1'b1;
        if (phases[i].kind == "C" && now >= phases[i].start - 20 && now < phases[i].start + 5)
          ctrl_dp_hold = 1'b1;
        if (phases[i].kind == "C" && now == phases[i].start) ctrl_dp_clear = 1'b1;
      end
      sfb_egr_valid = 1'b0;
      if (next_sample < sample_at.size() && sample_at[next_sample] == now) begin
        int gen;
        gen = sample_gen[next_sample];
        ctrl_mode[gen].m_beams = MCNT_W'(sample_beams[next_sample]);
        sfb_egr_valid = 1'b1;
        sfb_egr_beat.sof = sample_sof[next_sample][0];
        sfb_egr_beat.gen = gen[0];
        for (int beam = 0; beam < BEAM_MAX; beam++) begin
          sfb_egr_data[beam].re = OUT_W'(sample_values[next_sample][2*beam]);
          sfb_egr_data[beam].im = OUT_W'(sample_values[next_sample][2*beam+1]);
        end
        next_sample++;
      end
    end
  end

  // MONITOR
  int lane_count[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_peek
    assign lane_count[lane] = int'(dut.g_lane[lane].count);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_count[lane] > peak[lane]) peak[lane] = lane_count[lane];
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Drop reports refer to the sample of the previous clock.
      for (int lane = 0; lane < LANES; lane++) begin
        if (egr_ctrl_drop[lane]) begin
          if (!last_in_valid || lane >= sample_beams[last_in_index])
            fail($sformatf("lane %0d drop without an arrival", lane));
          else begin
            status[lane][last_in_index] = 1;
            dropped[lane]++;
            foreach (phases[i]) begin
              if (phases[i].kind inside {"S", "J"} && now >= phases[i].start
                  && now < phases[i].start + phases[i].length + DRAIN)
                phases[i].drops++;
            end
          end
        end
      end
      if (last_in_valid && last_in_sof && !(egr_ctrl_sof && egr_ctrl_gen == last_in_gen))
        fail("no sof report for a frame start");
      if (!(last_in_valid && last_in_sof) && egr_ctrl_sof) fail("stray sof report");
      if (egr_ctrl_sof) sof_seen++;

      if (ctrl_dp_clear) begin
        for (int lane = 0; lane < LANES; lane++) begin
          int first;
          first = lane_head[lane];
          while (first < lane_words[lane].size() && status[lane].exists(
              lane_words[lane][first].index
          ))
          first++;
          for (int i = first; i < lane_words[lane].size(); i++) begin
            int index;
            index = lane_words[lane][i].index;
            if (index > next_sample - 1) break;
            if (status[lane].exists(index)) continue;
            if (i == first && tx_tvalid[lane]) continue;
            status[lane][index] = 2;
            cleared[lane]++;
          end
        end
      end

      for (int lane = 0; lane < LANES; lane++) begin
        if (tx_tvalid[lane] && tx_tready[lane]) begin
          while (lane_head[lane] < lane_words[lane].size() && status[lane].exists(
              lane_words[lane][lane_head[lane]].index
          ))
          lane_head[lane]++;
          if (lane_head[lane] >= lane_words[lane].size())
            fail($sformatf("lane %0d extra beat", lane));
          else begin
            word_t want;
            want = lane_words[lane][lane_head[lane]];
            if (tx_tdata[lane] !== want.data || tx_tkeep[lane] !== want.keep || tx_tuser[lane] !== want.user)
              fail($sformatf(
                   "lane %0d sample %0d got %h/%h/%b expected %h/%h/%b",
                   lane,
                   want.index,
                   tx_tdata[lane],
                   tx_tkeep[lane],
                   tx_tuser[lane],
                   want.data,
                   want.keep,
                   want.user
                   ));
            lane_head[lane]++;
            delivered[lane]++;
          end
        end
      end

      foreach (phases[i]) begin
        if (phases[i].kind == "H" && now == phases[i].start + 45) begin
          if (!egr_ctrl_quiet || tx_tvalid != '0) fail("lanes not quiet under hold");
        end
        if (phases[i].kind == "H" && now >= phases[i].start + 7 && now < phases[i].start + 10) begin
          if (tx_tvalid[0] !== 1'b1) fail("offered beat lost under hold");
        end
      end

      last_in_valid = sfb_egr_valid;
      if (sfb_egr_valid) begin
        last_in_index = next_sample - 1;
        last_in_sof   = sfb_egr_beat.sof;
        last_in_gen   = sfb_egr_beat.gen;
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane < sample_beams[last_in_index]) arrived[lane]++;
        end
      end
      now++;
    end
  end

  // RUN
  initial begin
    ctrl_mode = '0;
    for (int gen = 0; gen < 2; gen++) begin
      ctrl_mode[gen].n_elem   = 5'd2;
      ctrl_mode[gen].k_log2   = 3'd7;
      ctrl_mode[gen].m_beams  = 4'd8;
      ctrl_mode[gen].p_period = 13'd1;
    end
    sfb_egr_beat = '0;
    sfb_egr_data = '0;
    repeat (4) @(negedge clk);
    if (tx_tvalid != '0) fail("tvalid high in reset");
    rst_n = 1'b1;
    wait (end_cycle != 0 && now >= end_cycle);
    repeat (10) @(posedge clk);

    for (int lane = 0; lane < LANES; lane++) begin
      for (int i = lane_head[lane]; i < lane_words[lane].size(); i++) begin
        if (!status[lane].exists(lane_words[lane][i].index)) begin
          fail($sformatf("lane %0d sample %0d never delivered", lane, lane_words[lane][i].index));
          break;
        end
      end
      $display("lane %0d: %0d arrived, %0d delivered, %0d dropped, %0d cleared, peak FIFO %0d",
               lane, arrived[lane], delivered[lane], dropped[lane], cleared[lane], peak[lane]);
      if (delivered[lane] + dropped[lane] + cleared[lane] != arrived[lane])
        fail($sformatf("lane %0d accounting", lane));
    end
    foreach (phases[i]) begin
      if (phases[i].kind == "S" || phases[i].kind == "J") begin
        $display("phase %s at %0d, %0d clocks, lanes %b: %0d drops", phases[i].kind,
                 phases[i].start, phases[i].length, phases[i].mask[3:0], phases[i].drops);
        if (phases[i].expect_drop == 0 && phases[i].drops != 0) fail("drops within the allowance");
        if (phases[i].expect_drop == 1 && phases[i].drops == 0) fail("no drops past the allowance");
      end
    end
    $display("frame starts reported %0d", sof_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
