// Weight and state dumps, and the arbiter of the AXI4 writer's job port.
module ib_dmp
  import ib_pkg::*;
  import ib_axw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONTROL
    input  logic                  ctrl_job_clear,
    input  ib_mode_t              ctrl_dmp_mode,
    input  logic                  ctrl_dmp_wdump_start,
    input  logic     [JOB_AW-1:0] ctrl_dmp_wdump_base,
    input  logic                  ctrl_dmp_sdump_start,
    input  logic     [JOB_AW-1:0] ctrl_dmp_sdump_base,
    output logic                  dmp_ctrl_wdump_busy,
    output logic                  dmp_ctrl_wdump_done,
    output logic                  dmp_ctrl_sdump_busy,
    output logic                  dmp_ctrl_sdump_done,
    output logic                  dmp_ctrl_dump_error,

    // TABLE PORT
    input  ib_tbl_req_t ctrl_tbl_req,
    output ib_tbl_rsp_t dmp_ctrl_tbl_rsp,
    output ib_tbl_req_t dmp_tst_tbl_req,
    input  ib_tbl_rsp_t tst_dmp_tbl_rsp,

    // ENGINE TAP
    input logic                               bwe_wst_rd_en,
    input logic    [ WORD_AW-1:0]             bwe_wst_rd_addr,
    input logic    [    MACS-1:0][BEAM_W-1:0] bwe_wst_rd_beam,
    input ib_wgt_t [    MACS-1:0]             wst_bwe_rd_data,
    input logic    [BEAM_MAX-1:0]             wst_bwe_valid,

    // SCAN JOB PORT
    input  logic                         scn_dmp_req_valid,
    output logic                         dmp_scn_req_ready,
    input  ib_axw_job_t                  scn_dmp_req,
    input  logic                         scn_dmp_data_valid,
    output logic                         dmp_scn_data_ready,
    input  logic        [AXI_DATA_W-1:0] scn_dmp_data,
    output logic                         dmp_scn_done,
    output logic                         dmp_scn_error,

    // WRITER JOB PORT
    output logic                         job_axw_req_valid,
    input  logic                         axw_job_req_ready,
    output ib_axw_job_t                  job_axw_req,
    output logic                         job_axw_data_valid,
    input  logic                         axw_job_data_ready,
    output logic        [AXI_DATA_W-1:0] job_axw_data,
    input  logic                         axw_job_done,
    input  logic                         axw_job_error
);

  typedef enum logic [1:0] {
    OWNER_NONE,
    OWNER_SCAN,
    OWNER_WEIGHT,
    OWNER_STATE
  } owner_e;

  // SOURCES
  logic weight_arb_req_valid;
  logic arb_weight_req_ready;
  ib_axw_job_t weight_arb_req;
  logic weight_arb_data_valid;
  logic arb_weight_data_ready;
  logic [AXI_DATA_W-1:0] weight_arb_data;
  logic arb_weight_done;
  logic state_arb_req_valid;
  logic arb_state_req_ready;
  ib_axw_job_t state_arb_req;
  logic state_arb_data_valid;
  logic arb_state_data_ready;
  logic [AXI_DATA_W-1:0] state_arb_data;
  logic arb_state_done;
  logic ctrl_state_hit;
  logic state_tbl_own;
  ib_tbl_req_t state_tbl_req;

  ib_dmp_weight u_weight (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_job_clear(ctrl_job_clear),
      .ctrl_dmp_wdump_start(ctrl_dmp_wdump_start),
      .ctrl_dmp_wdump_base(ctrl_dmp_wdump_base),
      .ctrl_dmp_mode(ctrl_dmp_mode),
      .arb_weight_done(arb_weight_done),
      .weight_busy(dmp_ctrl_wdump_busy),
      .bwe_wst_rd_en(bwe_wst_rd_en),
      .bwe_wst_rd_addr(bwe_wst_rd_addr),
      .bwe_wst_rd_beam(bwe_wst_rd_beam),
      .wst_bwe_rd_data(wst_bwe_rd_data),
      .wst_bwe_valid(wst_bwe_valid),
      .weight_arb_req_valid(weight_arb_req_valid),
      .arb_weight_req_ready(arb_weight_req_ready),
      .weight_arb_req(weight_arb_req),
      .weight_arb_data_valid(weight_arb_data_valid),
      .arb_weight_data_ready(arb_weight_data_ready),
      .weight_arb_data(weight_arb_data)
  );

  ib_dmp_state u_state (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_job_clear(ctrl_job_clear),
      .ctrl_dmp_sdump_start(ctrl_dmp_sdump_start),
      .ctrl_dmp_sdump_base(ctrl_dmp_sdump_base),
      .ctrl_dmp_mode(ctrl_dmp_mode),
      .arb_state_done(arb_state_done),
      .state_busy(dmp_ctrl_sdump_busy),
      .ctrl_state_hit(ctrl_state_hit),
      .state_tbl_own(state_tbl_own),
      .state_tbl_req(state_tbl_req),
      .tst_dmp_tbl_rsp(tst_dmp_tbl_rsp),
      .state_arb_req_valid(state_arb_req_valid),
      .arb_state_req_ready(arb_state_req_ready),
      .state_arb_req(state_arb_req),
      .state_arb_data_valid(state_arb_data_valid),
      .arb_state_data_ready(arb_state_data_ready),
      .state_arb_data(state_arb_data)
  );

  // TABLE PATH
  // Control's requests and the store's answers to control pass through a
  // flop each, so no path runs from an input to an output of the unit. This
  // adds two clocks to a host state table access. An ack in a clock where the
  // dump's read is up belongs to the dump.
  ib_tbl_req_t ctrl_req_q;
  ib_tbl_rsp_t ctrl_rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_req_q <= '0;
      ctrl_rsp_q <= '0;
    end else begin
      ctrl_req_q <= ctrl_tbl_req;
      ctrl_rsp_q <= state_tbl_req.rd ? '0 : tst_dmp_tbl_rsp;
    end
  end

  // The dump's bookkeeping of control accesses looks at the request before
  // its flop, so one raised in the clock of the start is still served first.
  assign ctrl_state_hit   = (ctrl_tbl_req.rd || ctrl_tbl_req.wr) && ctrl_tbl_req.id == TBL_STATE;

  assign dmp_tst_tbl_req  = state_tbl_own ? state_tbl_req : ctrl_req_q;
  assign dmp_ctrl_tbl_rsp = ctrl_rsp_q;

  // ARBITER
  // Waiting sources are served in turn, starting after the last owner. The
  // grant holds from the pick until the writer's done for that job. The
  // owner's request is copied into a register and offered from there, so the
  // writer's ready never reaches a source in the same clock.
  owner_e grant_q;
  owner_e last_q;
  owner_e pick;
  logic [2:0] want;  // bit 0 scan, 1 weight, 2 state
  logic loaded_q;  // the owner's request has been copied
  logic req_valid_q;
  ib_axw_job_t req_q;
  logic load;
  logic owner_want;
  ib_axw_job_t owner_req;

  assign want = {state_arb_req_valid, weight_arb_req_valid, scn_dmp_req_valid};

  always_comb begin
    pick = OWNER_NONE;
    unique case (last_q)
      OWNER_SCAN: begin
        if (want[1]) pick = OWNER_WEIGHT;
        else if (want[2]) pick = OWNER_STATE;
        else if (want[0]) pick = OWNER_SCAN;
      end
      OWNER_WEIGHT: begin
        if (want[2]) pick = OWNER_STATE;
        else if (want[0]) pick = OWNER_SCAN;
        else if (want[1]) pick = OWNER_WEIGHT;
      end
      default: begin
        if (want[0]) pick = OWNER_SCAN;
        else if (want[1]) pick = OWNER_WEIGHT;
        else if (want[2]) pick = OWNER_STATE;
      end
    endcase
  end

  always_comb begin
    owner_want = 1'b0;
    owner_req  = state_arb_req;
    unique case (grant_q)
      OWNER_SCAN: begin
        owner_want = want[0];
        owner_req  = scn_dmp_req;
      end
      OWNER_WEIGHT: begin
        owner_want = want[1];
        owner_req  = weight_arb_req;
      end
      OWNER_STATE: owner_want = want[2];
      default: ;
    endcase
  end

  assign load = owner_want && !loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= OWNER_NONE;
      last_q <= OWNER_NONE;
      loaded_q <= 1'b0;
      req_valid_q <= 1'b0;
    end else if (ctrl_job_clear) begin
      grant_q <= OWNER_NONE;
      loaded_q <= 1'b0;
      req_valid_q <= 1'b0;
    end else begin
      if (grant_q == OWNER_NONE) begin
        grant_q <= pick;
        if (pick != OWNER_NONE) begin
          last_q <= pick;
        end
      end else if (axw_job_done) begin
        grant_q  <= OWNER_NONE;
        loaded_q <= 1'b0;
      end else if (load) begin
        loaded_q <= 1'b1;
      end
      if (load) begin
        req_valid_q <= 1'b1;
      end else if (axw_job_req_ready) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      req_q <= owner_req;
    end
  end

  assign job_axw_req_valid = req_valid_q;
  assign job_axw_req = req_q;

  assign dmp_scn_req_ready = grant_q == OWNER_SCAN && !loaded_q;
  assign arb_weight_req_ready = grant_q == OWNER_WEIGHT && !loaded_q;
  assign arb_state_req_ready = grant_q == OWNER_STATE && !loaded_q;

  // SCAN DATA
  // Scan beats enter a two-beat queue, which keeps one beat a clock without
  // a path from the writer's ready to the scan unit. The dump sources hold
  // their beats in flops already and feed the writer directly.
  localparam int unsigned SCAN_QUEUE = 2;

  logic scan_queue_ready;
  logic scan_push;
  logic scan_head_valid;
  logic scan_pop;
  logic [AXI_DATA_W-1:0] scan_head;

  assign dmp_scn_data_ready = grant_q == OWNER_SCAN && loaded_q && scan_queue_ready;
  assign scan_push = scn_dmp_data_valid && dmp_scn_data_ready;
  assign scan_pop = grant_q == OWNER_SCAN && scan_head_valid && axw_job_data_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  ib_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(SCAN_QUEUE)
  ) u_scan_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(ctrl_job_clear),
      .in_valid(scan_push),
      .in_ready(scan_queue_ready),
      .in_data(scn_dmp_data),
      .out_valid(scan_head_valid),
      .out_ready(scan_pop),
      .out_data(scan_head),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // WRITER DATA
  always_comb begin
    job_axw_data_valid = 1'b0;
    job_axw_data = '0;
    unique case (grant_q)
      OWNER_SCAN: begin
        job_axw_data_valid = scan_head_valid;
        job_axw_data = scan_head;
      end
      OWNER_WEIGHT: begin
        job_axw_data_valid = weight_arb_data_valid;
        job_axw_data = weight_arb_data;
      end
      OWNER_STATE: begin
        job_axw_data_valid = state_arb_data_valid;
        job_axw_data = state_arb_data;
      end
      default: ;
    endcase
  end

  assign arb_weight_data_ready = grant_q == OWNER_WEIGHT && axw_job_data_ready;
  assign arb_state_data_ready  = grant_q == OWNER_STATE && axw_job_data_ready;

  // COMPLETION
  // Done and error go back to the owner a clock after the writer's done. A
  // done in the clock of a clear belongs to a dropped job and is not passed
  // on.
  logic scan_done_q;
  logic weight_done_q;
  logic state_done_q;
  logic error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_done_q <= 1'b0;
      weight_done_q <= 1'b0;
      state_done_q <= 1'b0;
      error_q <= 1'b0;
    end else begin
      scan_done_q <= axw_job_done && !ctrl_job_clear && grant_q == OWNER_SCAN;
      weight_done_q <= axw_job_done && !ctrl_job_clear && grant_q == OWNER_WEIGHT;
      state_done_q <= axw_job_done && !ctrl_job_clear && grant_q == OWNER_STATE;
      error_q <= axw_job_error && !ctrl_job_clear;
    end
  end

  assign arb_weight_done = weight_done_q;
  assign arb_state_done = state_done_q;
  assign dmp_scn_done = scan_done_q;
  assign dmp_scn_error = scan_done_q && error_q;
  assign dmp_ctrl_wdump_done = weight_done_q;
  assign dmp_ctrl_sdump_done = state_done_q;
  assign dmp_ctrl_dump_error = error_q && (weight_done_q || state_done_q);

endmodule
