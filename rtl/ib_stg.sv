// Steering generator with its delay table and the beam-set shadow.
module ib_stg
  import ib_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic signed [FCFS_W-1:0] ctrl_stg_fc_fs,
    input logic                     ctrl_stg_take,   // a refresh takes the beam-set rows

    // The delay table ignores the bank bit, and address bits above the row
    // and data bits above tau are not part of an entry.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ib_tbl_req_t ctrl_tbl_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output ib_tbl_rsp_t stg_ctrl_tbl_rsp,

    input  logic                     slv_stg_req_valid,
    input  ib_stg_req_t              slv_stg_req,
    output logic                     stg_slv_valid,
    output ib_stg_t     [CHAINS-1:0] stg_slv_a
);

  localparam int unsigned PACK = 8;  // entries per RAM word
  localparam int unsigned PACK_W = $clog2(PACK);
  localparam int unsigned ENTRY_AW = DROW_W + ELEM_W;
  localparam int unsigned BEAM_WORDS = BEAM_MAX * ELEM_MAX / PACK;
  localparam int unsigned BEAM_AW = $clog2(BEAM_WORDS);
  localparam int unsigned SCAN_DEPTH = SCAN_DIRS * ELEM_MAX / PACK;
  localparam int unsigned SCAN_AW = $clog2(SCAN_DEPTH);
  localparam int unsigned TBL_TRIES = 3;  // read port attempts before a refusal
  localparam int unsigned TRY_W = $clog2(TBL_TRIES);
  localparam int unsigned FREQ_W = FCFS_W + 1;  // f_c/Fs plus the bin term
  localparam int unsigned TURN_W = FCFS_FRAC + DELAY_FRAC;  // product bits below one turn
  localparam int unsigned SPLIT = 16;  // partial product split of both operands
  localparam int unsigned FREQ_HIGH_W = FREQ_W - SPLIT;
  localparam int unsigned DELAY_HIGH_W = DELAY_W - SPLIT;
  localparam int unsigned MID_W = TURN_W - SPLIT;
  localparam int unsigned TOP_W = TURN_W - 2 * SPLIT;
  localparam int unsigned THETA_W = 24;  // phase in turns after rounding
  localparam int unsigned INDEX_W = 9;
  localparam int unsigned FRACTION_W = THETA_W - 2 - INDEX_W;
  localparam int unsigned SINE_W = 18;
  localparam int unsigned STEP_W = 10;
  localparam int unsigned INTERP_W = SINE_W + FRACTION_W + 1;  // reaches 2^31 at cos 0
  localparam int unsigned MAG_SHIFT = SINE_W + FRACTION_W - STG_FRAC;
  localparam int unsigned MAG_W = STG_FRAC + 1;  // 0 to 2^16
  localparam int unsigned PARTS = 2;  // real, imaginary

  typedef logic [PACK-1:0][DELAY_W-1:0] delay_word_t;

  function automatic logic beam_row(input logic [DROW_W-1:0] row);
    return row < DROW_W'(BEAM_MAX);
  endfunction

  // Beam-set rows come first, so an entry's word in the shadow is its index
  // over PACK, and a scan-direction row sits at its direction in the RAM.
  function automatic logic [BEAM_AW-1:0] beam_word(input logic [ENTRY_AW-1:0] entry);
    return BEAM_AW'(entry >> PACK_W);
  endfunction

  function automatic logic [SCAN_AW-1:0] scan_word(input logic [ENTRY_AW-1:0] entry);
    logic [DIR_W-1:0] dir;
    dir = DIR_W'(entry[ELEM_W+:DROW_W] - DROW_W'(BEAM_MAX));
    return SCAN_AW'({dir, entry[ELEM_W-1:0]} >> PACK_W);
  endfunction

  // TABLE PORT ACCEPT
  logic                tbl_hit;
  logic                tbl_take;
  logic                tbl_busy_q;
  logic                tbl_wait_q;
  logic [   TRY_W-1:0] tbl_tries_q;
  logic                tbl_wr_q;
  logic [ENTRY_AW-1:0] tbl_entry_q;
  logic [ DELAY_W-1:0] tbl_data_q;

  assign tbl_hit  = (ctrl_tbl_req.wr || ctrl_tbl_req.rd) && ctrl_tbl_req.id == TBL_DELAY;
  assign tbl_take = tbl_hit && !tbl_busy_q;

  always_ff @(posedge clk) begin
    if (tbl_take) begin
      tbl_wr_q    <= ctrl_tbl_req.wr;
      tbl_entry_q <= ctrl_tbl_req.addr[ENTRY_AW-1:0];
      tbl_data_q  <= ctrl_tbl_req.data[DELAY_W-1:0];
    end
  end

  // TABLE READ PORT
  // The generator owns the RAM read port whenever it asks for a scan row. A
  // table access to a scan row, including the read half of a write, waits for
  // a free clock and is refused after TBL_TRIES clocks so that control sees
  // its answer within 6 clocks. The shadow is never busy.
  logic tbl_in_range;
  logic tbl_beam;
  logic req_ram;
  logic tbl_grant;
  logic tbl_refuse;
  logic tbl_end;
  logic tbl_end_s1_q;
  logic tbl_grant_s1_q;
  logic tbl_end_s2_q;
  logic tbl_err_s2_q;

  assign tbl_in_range = tbl_entry_q[ELEM_W+:DROW_W] < DROW_W'(DELAY_ROWS);
  assign tbl_beam = beam_row(tbl_entry_q[ELEM_W+:DROW_W]);
  assign req_ram = slv_stg_req_valid && !beam_row(slv_stg_req.row);
  assign tbl_grant = tbl_wait_q && tbl_in_range && (tbl_beam || !req_ram);
  assign tbl_refuse = tbl_wait_q
      && (!tbl_in_range || (!tbl_beam && req_ram && tbl_tries_q == TRY_W'(TBL_TRIES - 1)));
  assign tbl_end = tbl_grant || tbl_refuse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_busy_q     <= 1'b0;
      tbl_wait_q     <= 1'b0;
      tbl_tries_q    <= '0;
      tbl_end_s1_q   <= 1'b0;
      tbl_grant_s1_q <= 1'b0;
      tbl_end_s2_q   <= 1'b0;
      tbl_err_s2_q   <= 1'b0;
    end else begin
      if (tbl_take) begin
        tbl_busy_q <= 1'b1;
      end else if (!tbl_hit && !tbl_wait_q && !tbl_end_s1_q && !tbl_end_s2_q) begin
        tbl_busy_q <= 1'b0;
      end

      if (tbl_take) begin
        tbl_wait_q  <= 1'b1;
        tbl_tries_q <= '0;
      end else if (tbl_end) begin
        tbl_wait_q <= 1'b0;
      end else if (tbl_wait_q) begin
        tbl_tries_q <= tbl_tries_q + TRY_W'(1);
      end

      tbl_end_s1_q   <= tbl_end;
      tbl_grant_s1_q <= tbl_grant;
      tbl_end_s2_q   <= tbl_end_s1_q;
      tbl_err_s2_q   <= tbl_end_s1_q && !tbl_grant_s1_q;
    end
  end

  // TABLE WORD
  // A write replaces its own entry in the word it has just read. The ack
  // follows the write, so a refresh that control starts after the ack takes
  // the new entry.
  delay_word_t delay_rd_word;
  delay_word_t [BEAM_WORDS-1:0] shadow_q;
  delay_word_t tbl_word_s2_q;
  delay_word_t tbl_merged;
  logic tbl_write;
  logic shadow_write;
  logic ram_write;
  logic [PACK_W-1:0] tbl_slot;
  logic tbl_answer;
  logic signed [DELAY_W-1:0] tbl_entry;

  assign tbl_slot = tbl_entry_q[PACK_W-1:0];

  always_ff @(posedge clk) begin
    if (tbl_grant_s1_q) begin
      tbl_word_s2_q <= tbl_beam ? shadow_q[beam_word(tbl_entry_q)] : delay_rd_word;
    end
  end

  always_comb begin
    tbl_merged = tbl_word_s2_q;
    tbl_merged[tbl_slot] = tbl_data_q;
  end

  assign tbl_write = tbl_end_s2_q && !tbl_err_s2_q && tbl_wr_q;
  assign shadow_write = tbl_write && tbl_beam;
  assign ram_write = tbl_write && !tbl_beam;
  assign tbl_answer = tbl_end_s2_q && !tbl_err_s2_q && !tbl_wr_q;
  assign tbl_entry = tbl_word_s2_q[tbl_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stg_ctrl_tbl_rsp <= '0;
    end else begin
      stg_ctrl_tbl_rsp.ack  <= tbl_end_s2_q;
      stg_ctrl_tbl_rsp.err  <= tbl_end_s2_q && tbl_err_s2_q;
      stg_ctrl_tbl_rsp.data <= tbl_answer ? TBL_DW'(tbl_entry) : '0;
    end
  end

  // BEAM-SET SHADOW
  // The host owns the shadow. A refresh steers from its own copy, taken in one
  // clock at the start, so host writes never wait for the solver.
  delay_word_t [BEAM_WORDS-1:0] copy_q;

  always_ff @(posedge clk) begin
    if (shadow_write) begin
      shadow_q[beam_word(tbl_entry_q)] <= tbl_merged;
    end
    if (ctrl_stg_take) begin
      copy_q <= shadow_q;
    end
  end

  // DELAY TABLE
  logic                req_beam;
  logic [ENTRY_AW-1:0] req_entry;
  logic                req_beam_s1_q;
  logic [ BEAM_AW-1:0] req_word_s1_q;
  logic [  PACK_W-1:0] req_slot_s1_q;
  logic [ DELAY_W-1:0] req_delay;

  assign req_beam  = beam_row(slv_stg_req.row);
  assign req_entry = {slv_stg_req.row, slv_stg_req.elem};

  always_ff @(posedge clk) begin
    if (slv_stg_req_valid) begin
      req_beam_s1_q <= req_beam;
      req_word_s1_q <= beam_word(req_entry);
      req_slot_s1_q <= req_entry[PACK_W-1:0];
    end
  end

  assign req_delay = req_beam_s1_q ? copy_q[req_word_s1_q][req_slot_s1_q] :
      delay_rd_word[req_slot_s1_q];

  // Eight 24-bit entries fill three 64-bit macro columns exactly.
  ib_ram_1r1w #(
      .DEPTH(SCAN_DEPTH),
      .WIDTH(PACK * DELAY_W)
  ) u_delay (
      .clk(clk),
      .wr_en(ram_write),
      .wr_addr(scan_word(tbl_entry_q)),
      .wr_data(tbl_merged),
      .rd_en(req_ram || (tbl_grant && !tbl_beam)),
      .rd_addr(req_ram ? scan_word(req_entry) : scan_word(tbl_entry_q)),
      .rd_data(delay_rd_word)
  );

  // VALID PIPELINE
  logic [STG_LAT:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STG_LAT-1:1], slv_stg_req_valid};
    end
  end

  assign stg_slv_valid = valid_q[STG_LAT];

  // FREQUENCY OF THE EVEN BIN
  // Placing bit k_log2 - 1 of 2b at the sign bit of a FCFS_FRAC-bit field
  // reads k mod K as the signed k_s and scales it by 2^-k_log2 in one step.
  logic signed [FCFS_FRAC-1:0] bin_term;
  logic signed [   FREQ_W-1:0] freq_s1_q;
  logic        [   KLOG_W-1:0] k_log2_s1_q;

  assign bin_term = FCFS_FRAC'({slv_stg_req.bin, 1'b0}) << (FCFS_FRAC - 32'(slv_stg_req.k_log2));

  always_ff @(posedge clk) begin
    if (slv_stg_req_valid) begin
      freq_s1_q   <= FREQ_W'(ctrl_stg_fc_fs) + FREQ_W'(bin_term);
      k_log2_s1_q <= slv_stg_req.k_log2;
    end
  end

  // DELAY WORD
  logic signed [DELAY_W-1:0] delay_s2_q;
  logic signed [ FREQ_W-1:0] freq_s2_q;
  logic        [ KLOG_W-1:0] k_log2_s2_q;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      delay_s2_q  <= req_delay;
      freq_s2_q   <= freq_s1_q;
      k_log2_s2_q <= k_log2_s1_q;
    end
  end

  // PARTIAL PRODUCTS
  // Only bits below one turn are kept, so each product is cut to the width
  // that still lands under 2^TURN_W.
  logic        [       SPLIT-1:0] freq_low;
  logic signed [ FREQ_HIGH_W-1:0] freq_high;
  logic        [       SPLIT-1:0] delay_low;
  logic signed [DELAY_HIGH_W-1:0] delay_high;
  logic        [     2*SPLIT-1:0] prod_ll_s3_q;
  logic        [       MID_W-1:0] prod_lh_s3_q;
  logic        [       MID_W-1:0] prod_hl_s3_q;
  logic        [       TOP_W-1:0] prod_hh_s3_q;
  logic        [      TURN_W-1:0] odd_step_s3_q;

  assign freq_low   = freq_s2_q[SPLIT-1:0];
  assign freq_high  = freq_s2_q[FREQ_W-1:SPLIT];
  assign delay_low  = delay_s2_q[SPLIT-1:0];
  assign delay_high = delay_s2_q[DELAY_W-1:SPLIT];

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      prod_ll_s3_q  <= freq_low * delay_low;
      prod_lh_s3_q  <= MID_W'($signed({1'b0, freq_low}) * delay_high);
      prod_hl_s3_q  <= MID_W'(freq_high * $signed({1'b0, delay_low}));
      prod_hh_s3_q  <= TOP_W'(freq_high[TOP_W-1:0] * delay_high[TOP_W-1:0]);
      odd_step_s3_q <= TURN_W'(TURN_W'(delay_s2_q) << (FCFS_FRAC - 32'(k_log2_s2_q)));
    end
  end

  // PHASE
  // Chain 1 is one bin up, so its phase adds tau / K to that of chain 0. Both
  // sums are written out in full so that each maps to its own carry-save
  // tree rather than one adder behind the other.
  localparam logic [TURN_W-1:0] PHASE_HALF = TURN_W'(1) << (TURN_W - THETA_W - 1);

  logic [TURN_W-1:0] phase_base;
  logic [CHAINS-1:0][TURN_W-1:0] phase;
  logic [CHAINS-1:0][THETA_W-1:0] theta_s4_q;

  assign phase_base = TURN_W'(prod_ll_s3_q) + {prod_lh_s3_q, SPLIT'(0)} + {prod_hl_s3_q, SPLIT'(0)};
  assign phase[0] = phase_base + {prod_hh_s3_q, (2 * SPLIT)'(0)} + PHASE_HALF;
  assign phase[1] = phase_base + {prod_hh_s3_q, (2 * SPLIT)'(0)} + PHASE_HALF + odd_step_s3_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        theta_s4_q[chain] <= THETA_W'(phase[chain] >> (TURN_W - THETA_W));
      end
    end
  end

  // QUARTER-WAVE LOOKUP
  // The cosine walks the table down from the far end with the fraction's
  // complement, so cos 0 reaches 2^SINE_W through the last step.
  logic [CHAINS-1:0][PARTS-1:0][SINE_W-1:0] sine_s5_q;
  logic [CHAINS-1:0][PARTS-1:0][STEP_W-1:0] step_s5_q;
  logic [CHAINS-1:0][PARTS-1:0][FRACTION_W:0] fraction_s5_q;
  logic [CHAINS-1:0][PARTS-1:0] negate_s5_q;

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    logic [           1:0]               quadrant;
    logic [   INDEX_W-1:0]               index;
    logic [FRACTION_W-1:0]               fraction;
    logic [     PARTS-1:0][ INDEX_W-1:0] part_index;
    logic [     PARTS-1:0][FRACTION_W:0] part_fraction;
    logic [     PARTS-1:0][  SINE_W-1:0] part_sine;
    logic [     PARTS-1:0][  STEP_W-1:0] part_step;
    logic [     PARTS-1:0]               part_cosine;
    logic [     PARTS-1:0]               part_negate;

    assign quadrant = theta_s4_q[chain][THETA_W-1-:2];
    assign index = theta_s4_q[chain][FRACTION_W+:INDEX_W];
    assign fraction = theta_s4_q[chain][FRACTION_W-1:0];

    // exp(-j x) is (cos x, -sin x); each quadrant swaps or negates the two
    assign part_cosine[0] = !quadrant[0];
    assign part_cosine[1] = quadrant[0];
    assign part_negate[0] = quadrant[1] ^ quadrant[0];
    assign part_negate[1] = !quadrant[1];

    for (genvar part = 0; part < PARTS; part++) begin : g_part
      assign part_index[part] = part_cosine[part] ? ~index : index;
      assign part_fraction[part] = part_cosine[part]
          ? ((FRACTION_W + 1)'(1) << FRACTION_W) - (FRACTION_W + 1)'(fraction)
          : (FRACTION_W + 1)'(fraction);

      ib_stg_table u_table (
          .index(part_index[part]),
          .sine (part_sine[part]),
          .step (part_step[part])
      );
    end

    always_ff @(posedge clk) begin
      if (valid_q[4]) begin
        sine_s5_q[chain]     <= part_sine;
        step_s5_q[chain]     <= part_step;
        fraction_s5_q[chain] <= part_fraction;
        negate_s5_q[chain]   <= part_negate;
      end
    end
  end

  // INTERPOLATION
  localparam int unsigned SLOPE_W = STEP_W + FRACTION_W + 1;
  localparam logic [INTERP_W-1:0] MAG_HALF = INTERP_W'(1) << (MAG_SHIFT - 1);

  logic [CHAINS-1:0][PARTS-1:0][SLOPE_W-1:0] slope_s6_q;
  logic [CHAINS-1:0][PARTS-1:0][SINE_W-1:0] sine_s6_q;
  logic [CHAINS-1:0][PARTS-1:0] negate_s6_q;
  logic [CHAINS-1:0][PARTS-1:0][MAG_W-1:0] mag_s7_q;
  logic [CHAINS-1:0][PARTS-1:0] negate_s7_q;
  logic [CHAINS-1:0][PARTS-1:0][INTERP_W-1:0] interp;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        for (int part = 0; part < PARTS; part++) begin
          slope_s6_q[chain][part] <= step_s5_q[chain][part] * fraction_s5_q[chain][part];
        end
      end
      sine_s6_q   <= sine_s5_q;
      negate_s6_q <= negate_s5_q;
    end
  end

  always_comb begin
    for (int chain = 0; chain < CHAINS; chain++) begin
      for (int part = 0; part < PARTS; part++) begin
        interp[chain][part] = {1'b0, sine_s6_q[chain][part], FRACTION_W'(0)}
            + INTERP_W'(slope_s6_q[chain][part]) + MAG_HALF;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        for (int part = 0; part < PARTS; part++) begin
          mag_s7_q[chain][part] <= interp[chain][part][MAG_SHIFT+:MAG_W];
        end
      end
      negate_s7_q <= negate_s6_q;
    end
  end

  // SIGN
  logic [CHAINS-1:0][PARTS-1:0][STG_W-1:0] part_value;

  always_comb begin
    for (int chain = 0; chain < CHAINS; chain++) begin
      for (int part = 0; part < PARTS; part++) begin
        part_value[chain][part] = negate_s7_q[chain][part]
            ? STG_W'(0) - STG_W'(mag_s7_q[chain][part]) : STG_W'(mag_s7_q[chain][part]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        stg_slv_a[chain].re <= part_value[chain][0];
        stg_slv_a[chain].im <= part_value[chain][1];
      end
    end
  end

endmodule
