// Output buffer landing port

module cie_tracker_land
  import cie_pkg::*;
  import cie_tracker_pkg::*;
#(
    localparam int unsigned SKID_W = $bits(land_t) + DATA_W,
    localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // data lane results
    input land_t aes_land_i,
    input data_t aes_data_i,

    // memory read beats that skip the data lanes
    input land_t direct_land_i,
    input data_t direct_data_i,

    // output buffer write port
    output logic      buf_wr_en_o,
    output buf_addr_t buf_wr_addr_o,
    output data_t     buf_wr_data_o,

    // beat written in this cycle
    output land_t land_o,

    // skid state
    output logic                    skid_push_o,
    output logic                    skid_ready_o,
    output logic [SKID_COUNT_W-1:0] skid_count_o
);

  logic skid_valid;
  logic skid_pop;
  logic [SKID_W-1:0] skid_head;
  land_t skid_land;
  data_t skid_data;

  // A direct beat waits while a lane result lands or older direct beats wait.
  assign skid_push_o = direct_land_i.valid && (aes_land_i.valid || skid_valid);
  assign skid_pop = skid_valid && !aes_land_i.valid;

  cie_fifo #(
      .WIDTH(SKID_W),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (skid_push_o),
      .in_ready_o (skid_ready_o),
      .in_data_i  ({direct_land_i, direct_data_i}),
      .out_valid_o(skid_valid),
      .out_ready_i(skid_pop),
      .out_data_o (skid_head),
      .count_o    (skid_count_o)
  );

  assign {skid_land, skid_data} = skid_head;

  // lane results first, then waiting direct beats, then a new direct beat
  always_comb begin
    if (aes_land_i.valid) begin
      land_o = aes_land_i;
      buf_wr_data_o = aes_data_i;
    end else if (skid_valid) begin
      land_o = skid_land;
      buf_wr_data_o = skid_data;
    end else begin
      land_o = direct_land_i;
      buf_wr_data_o = direct_data_i;
    end
  end

  assign buf_wr_en_o   = land_o.valid;
  assign buf_wr_addr_o = buf_addr(land_o.idx, land_o.beat);

endmodule
