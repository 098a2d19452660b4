// Line buffer beat streamer

module cie_tracker_stream
  import cie_pkg::*;
  import cie_tracker_pkg::*;
#(
    parameter int unsigned WIDTH = DATA_W,
    parameter int unsigned SIDE_W = 1,
    localparam int unsigned FIFO_DEPTH = 2,
    localparam int unsigned FIFO_W = SIDE_W + BEAT_IDX_W + WIDTH,
    localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // line to stream
    input  logic     start_valid_i,
    output logic     start_ready_o,
    input  trk_idx_t start_idx_i,

    // attributes of the line under way, read at line_idx_o from the cycle after its start
    output trk_idx_t              line_idx_o,
    input  logic                  line_blank_i,
    input  logic     [SIDE_W-1:0] line_side_i,

    // beat under way, whether it is in the buffer yet or lands now
    output beat_idx_t             line_beat_o,
    input  logic                  beat_ready_i,
    input  logic                  beat_land_i,
    input  logic      [WIDTH-1:0] land_data_i,

    // line buffer read port, shared when enable_i is used
    input  logic                  enable_i,
    output logic                  buf_rd_en_o,
    output buf_addr_t             buf_rd_addr_o,
    input  logic      [WIDTH-1:0] buf_rd_data_i,

    // last beat of the line read from the buffer
    output logic     done_o,
    output trk_idx_t done_idx_o,

    // beats out
    output logic                   out_valid_o,
    input  logic                   out_ready_i,
    output logic      [ WIDTH-1:0] out_data_o,
    output beat_idx_t              out_beat_o,
    output logic      [SIDE_W-1:0] out_side_o
);

  logic line_valid_q;
  trk_idx_t line_idx_q;
  beat_idx_t line_beat_q;
  logic read_valid_q;
  beat_idx_t read_beat_q;
  logic read_blank_q;
  logic [SIDE_W-1:0] read_side_q;

  logic [COUNT_W-1:0] fifo_count;
  logic [FIFO_W-1:0] fifo_in;
  logic [FIFO_W-1:0] fifo_out;
  logic pop;
  logic credit;
  logic issue;
  logic forward;
  logic step;
  logic last;

  // read a beat once it has landed and the FIFO will have room for it
  assign pop = out_valid_o && out_ready_i;
  assign credit = (int'(fifo_count) + int'(read_valid_q)) < (FIFO_DEPTH + int'(pop));
  assign issue = line_valid_q && credit && enable_i && (line_blank_i || beat_ready_i);
  assign last = (line_beat_q == beat_idx_t'(BEATS - 1));
  assign start_ready_o = !line_valid_q || (step && last);

  // A beat landing now goes straight into the FIFO when no buffer read is
  // under way, which saves the buffer read. The FIFO takes no push while
  // full, even in a cycle that pops, so a full FIFO waits for the buffer read.
  assign forward = line_valid_q && !line_blank_i && beat_land_i && !read_valid_q &&
                   (int'(fifo_count) < FIFO_DEPTH);
  assign step = issue || forward;

  assign line_idx_o = line_idx_q;
  assign line_beat_o = line_beat_q;

  assign buf_rd_en_o = issue;
  assign buf_rd_addr_o = buf_addr(line_idx_q, line_beat_q);
  assign done_o = step && last;
  assign done_idx_o = line_idx_q;

  // step through the beats of the line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= 1'b0;
      line_beat_q  <= '0;
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue;
      if (start_ready_o) begin
        line_valid_q <= start_valid_i;
        line_beat_q  <= '0;
      end else if (step) begin
        line_beat_q <= line_beat_q + 1'b1;
      end
    end
  end

  // hold the line and the read attributes
  always_ff @(posedge clk_i) begin
    if (start_valid_i && start_ready_o) begin
      line_idx_q <= start_idx_i;
    end
    if (issue) begin
      read_beat_q  <= line_beat_q;
      read_blank_q <= line_blank_i;
      read_side_q  <= line_side_i;
    end
  end

  // queue the buffer output or the forwarded beat
  always_comb begin
    if (forward) begin
      fifo_in = {line_side_i, line_beat_q, land_data_i};
    end else begin
      fifo_in = {read_side_q, read_beat_q, read_blank_q ? WIDTH'(0) : buf_rd_data_i};
    end
  end

  // Room is reserved by the credit check before each read, so the FIFO's own ready is not used.
  /* verilator lint_off PINCONNECTEMPTY */
  cie_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (read_valid_q || forward),
      .in_ready_o (),
      .in_data_i  (fifo_in),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (fifo_out),
      .count_o    (fifo_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {out_side_o, out_beat_o, out_data_o} = fifo_out;

endmodule
