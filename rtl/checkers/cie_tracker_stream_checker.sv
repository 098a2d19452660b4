// Line buffer beat streamer checker

module cie_tracker_stream_checker #(
    parameter int unsigned FIFO_DEPTH = 2,
    parameter int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               line_valid_q,
    input logic               read_valid_q,
    input logic               issue,
    input logic               forward,
    input logic               beat_land_i,
    input logic [COUNT_W-1:0] fifo_count
);

  // every beat read or forwarded finds room in the FIFO
  a_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (read_valid_q || forward) |-> (fifo_count < COUNT_W'(FIFO_DEPTH)));

  // one step per cycle, and a forwarded beat is the one landing
  a_one_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(issue && forward));

  a_forward_landing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    forward |-> (line_valid_q && beat_land_i));

endmodule

bind cie_tracker_stream cie_tracker_stream_checker #(.FIFO_DEPTH(FIFO_DEPTH)) u_stream_checker (.*);
