// Cover points of the directed metadata cases

module cie_cover_meta (
    input logic clk_i,
    input logic rst_ni
);

  // Each bit is set by the test that found its case in the DRAM model's traffic.
  logic [4:0] reached;

  assign reached = cie_tb_pkg::cie_tests::conc_reached;

  // block written back under a pristine node while its siblings walked
  cp_meta_pristine_node_chain :
  cover property (@(posedge clk_i) rst_ni && reached[0]);

  // chain fetched its parent while writes to its block arrived
  cp_meta_write_in_tag_window :
  cover property (@(posedge clk_i) rst_ni && reached[1]);

  // chain discarded on a failed parent fetch with requests waiting
  cp_meta_chain_fetch_error_waiters :
  cover property (@(posedge clk_i) rst_ni && reached[2]);

  // four or more chains under one node after it left the cache
  cp_meta_four_chains_one_node :
  cover property (@(posedge clk_i) rst_ni && reached[3]);

  // tree initialization held back by an old write-back
  cp_meta_init_held_writeback :
  cover property (@(posedge clk_i) rst_ni && reached[4]);

endmodule

bind cie_top cie_cover_meta u_cover_meta (.*);
