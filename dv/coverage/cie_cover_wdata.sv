// Cover points of the front end's write data path

module cie_cover_wdata (
    input logic clk_i,
    input logic rst_ni,

    input logic wdata_split_run_ready_o
);

  // The split offers a write run only while the queue has room, so a full queue shows as the
  // queue refusing, not as an offer refused.
  cp_write_run_queue_full :
  cover property (@(posedge clk_i) rst_ni && !wdata_split_run_ready_o);

endmodule

bind cie_axi_front_wdata cie_cover_wdata u_cover_wdata (.*);
