// PE input queue: stream elements, announced visits and the producer's room.
module ib_sgr_queue
  import ib_pkg::*;
  import ib_sgr_pkg::*;
#(
    parameter int unsigned DEPTH = ELEM_MAX,  // one whole visit of the longest mode
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // PRODUCER
    input  logic                   reserve_valid,
    input  logic      [QCNT_W-1:0] reserve_count,
    output logic      [QCNT_W-1:0] room,
    input  logic                   announce_valid,
    input  logic      [ ROW_W-1:0] announce_tag,
    input  logic                   push_valid,
    input  ib_sgr_x_t              push_data,

    // CONSUMER
    output logic                   visit_valid,
    output logic      [ ROW_W-1:0] visit_tag,
    input  logic                   visit_take,
    input  logic                   pop,
    output ib_sgr_x_t              head,
    output logic      [QCNT_W-1:0] count
);

  // ELEMENTS
  // Elements are written blind: the producer reserved room for its whole
  // visit before it started.
  ib_sgr_x_t mem_q[DEPTH];
  logic [AW-1:0] wr_ptr_q;
  logic [DEPTH-1:0] rd_sel_q;  // one-hot read pointer
  logic [DEPTH-1:0] rd_sel_next;
  logic [QCNT_W-1:0] count_q;
  logic [QCNT_W-1:0] room_q;

  always_ff @(posedge clk) begin
    if (push_valid) begin
      mem_q[wr_ptr_q] <= push_data;
    end
  end

  if (DEPTH > 1) begin : g_rotate
    assign rd_sel_next = {rd_sel_q[DEPTH-2:0], rd_sel_q[DEPTH-1]};
  end else begin : g_single
    assign rd_sel_next = rd_sel_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_sel_q <= DEPTH'(1);
      count_q  <= '0;
      room_q   <= QCNT_W'(DEPTH);
    end else if (clear) begin
      wr_ptr_q <= '0;
      rd_sel_q <= DEPTH'(1);
      count_q  <= '0;
      room_q   <= QCNT_W'(DEPTH);
    end else begin
      if (push_valid) begin
        wr_ptr_q <= (wr_ptr_q == AW'(DEPTH - 1)) ? '0 : wr_ptr_q + AW'(1);
      end
      if (pop) begin
        rd_sel_q <= rd_sel_next;
      end
      if (push_valid != pop) begin
        count_q <= push_valid ? count_q + QCNT_W'(1) : count_q - QCNT_W'(1);
      end
      if (reserve_valid || pop) begin
        room_q <= room_q - (reserve_valid ? reserve_count : '0) + QCNT_W'(pop);
      end
    end
  end

  // HEAD REGISTER
  // The head feeds two multipliers in the clock it is popped, so it is kept
  // in a register: the next element is chosen one clock ahead, and an element
  // pushed into a queue that is empty, or is being emptied, goes straight in.
  ib_sgr_x_t head_q;
  ib_sgr_x_t next_entry;

  always_comb begin
    next_entry = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      next_entry = next_entry | (mem_q[entry] & {$bits(ib_sgr_x_t) {rd_sel_next[entry]}});
    end
  end

  always_ff @(posedge clk) begin
    if (pop && count_q > QCNT_W'(1)) begin
      head_q <= next_entry;
    end else if (push_valid && (count_q == '0 || (pop && count_q == QCNT_W'(1)))) begin
      head_q <= push_data;
    end
  end

  assign head  = head_q;
  assign room  = room_q;
  assign count = count_q;

  // ANNOUNCED VISITS
  // A visit is announced with room for all its elements reserved, so there
  // are never more visits than elements.
  logic [ROW_W-1:0] tag_q[DEPTH];
  logic [AW-1:0] tag_wr_q;
  logic [AW-1:0] tag_rd_q;
  logic [QCNT_W-1:0] visits_q;

  always_ff @(posedge clk) begin
    if (announce_valid) begin
      tag_q[tag_wr_q] <= announce_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_wr_q <= '0;
      tag_rd_q <= '0;
      visits_q <= '0;
    end else if (clear) begin
      tag_wr_q <= '0;
      tag_rd_q <= '0;
      visits_q <= '0;
    end else begin
      if (announce_valid) begin
        tag_wr_q <= (tag_wr_q == AW'(DEPTH - 1)) ? '0 : tag_wr_q + AW'(1);
      end
      if (visit_take) begin
        tag_rd_q <= (tag_rd_q == AW'(DEPTH - 1)) ? '0 : tag_rd_q + AW'(1);
      end
      if (announce_valid != visit_take) begin
        visits_q <= announce_valid ? visits_q + QCNT_W'(1) : visits_q - QCNT_W'(1);
      end
    end
  end

  assign visit_valid = visits_q != '0;
  assign visit_tag   = tag_q[tag_rd_q];

endmodule
