// Cover points at the top-level ports

module cie_cover_top
  import cie_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        llc_ime_awvalid_i,
    input logic        ime_llc_awready_o,
    input addr_t       llc_ime_awaddr_i,
    input logic  [7:0] llc_ime_awlen_i,
    input logic  [2:0] llc_ime_awsize_i,
    input logic  [1:0] llc_ime_awburst_i,

    input logic        llc_ime_arvalid_i,
    input logic        ime_llc_arready_o,
    input addr_t       llc_ime_araddr_i,
    input logic  [7:0] llc_ime_arlen_i,
    input logic  [2:0] llc_ime_arsize_i,
    input logic  [1:0] llc_ime_arburst_i,

    input logic    ime_mem_awvalid_o,
    input logic    mem_ime_awready_i,
    input mem_id_t ime_mem_awid_o,

    input logic          mem_ime_bvalid_i,
    input logic          ime_mem_bready_o,
    input mem_id_t       mem_ime_bid_i,
    input logic    [1:0] mem_ime_bresp_i,

    input logic          mem_ime_rvalid_i,
    input logic          ime_mem_rready_o,
    input mem_id_t       mem_ime_rid_i,
    input logic    [1:0] mem_ime_rresp_i,
    input logic          mem_ime_rlast_i
);

  localparam int unsigned MAX_SIZE = $clog2(DATA_W / 8);

  // address handshakes
  logic aw_taken;
  logic ar_taken;

  assign aw_taken = rst_ni && llc_ime_awvalid_i && ime_llc_awready_o;
  assign ar_taken = rst_ni && llc_ime_arvalid_i && ime_llc_arready_o;

  // burst types
  cp_aw_burst_fixed :
  cover property (@(posedge clk_i) aw_taken && llc_ime_awburst_i == AXI_BURST_FIXED);
  cp_aw_burst_incr :
  cover property (@(posedge clk_i) aw_taken && llc_ime_awburst_i == AXI_BURST_INCR);
  cp_aw_burst_wrap :
  cover property (@(posedge clk_i) aw_taken && llc_ime_awburst_i == AXI_BURST_WRAP);
  cp_aw_burst_reserved :
  cover property (@(posedge clk_i) aw_taken && llc_ime_awburst_i == AXI_BURST_RESERVED);
  cp_ar_burst_fixed :
  cover property (@(posedge clk_i) ar_taken && llc_ime_arburst_i == AXI_BURST_FIXED);
  cp_ar_burst_incr :
  cover property (@(posedge clk_i) ar_taken && llc_ime_arburst_i == AXI_BURST_INCR);
  cp_ar_burst_wrap :
  cover property (@(posedge clk_i) ar_taken && llc_ime_arburst_i == AXI_BURST_WRAP);
  cp_ar_burst_reserved :
  cover property (@(posedge clk_i) ar_taken && llc_ime_arburst_i == AXI_BURST_RESERVED);

  // Every size up to the data width, and every WRAP length. Verilator merges
  // the cover points of a generate loop, so each one is written out.
  cp_aw_size_0 :
  cover property (@(posedge clk_i) aw_taken && llc_ime_awsize_i == 3'd0);
  cp_ar_size_0 :
  cover property (@(posedge clk_i) ar_taken && llc_ime_arsize_i == 3'd0);
  cp_aw_size_1 :
  cover property (@(posedge clk_i) aw_taken && llc_ime_awsize_i == 3'd1);
  cp_ar_size_1 :
  cover property (@(posedge clk_i) ar_taken && llc_ime_arsize_i == 3'd1);
  cp_aw_size_2 :
  cover property (@(posedge clk_i) aw_taken && llc_ime_awsize_i == 3'd2);
  cp_ar_size_2 :
  cover property (@(posedge clk_i) ar_taken && llc_ime_arsize_i == 3'd2);
  cp_aw_size_3 :
  cover property (@(posedge clk_i) aw_taken && llc_ime_awsize_i == 3'd3);
  cp_ar_size_3 :
  cover property (@(posedge clk_i) ar_taken && llc_ime_arsize_i == 3'd3);
  cp_aw_size_4 :
  cover property (@(posedge clk_i) aw_taken && llc_ime_awsize_i == 3'd4);
  cp_ar_size_4 :
  cover property (@(posedge clk_i) ar_taken && llc_ime_arsize_i == 3'd4);
  if (MAX_SIZE >= 5) begin : g_aw_size_5
    cp_aw_size_5 :
    cover property (@(posedge clk_i) aw_taken && llc_ime_awsize_i == 3'd5);
  end
  if (MAX_SIZE >= 5) begin : g_ar_size_5
    cp_ar_size_5 :
    cover property (@(posedge clk_i) ar_taken && llc_ime_arsize_i == 3'd5);
  end
  if (MAX_SIZE >= 6) begin : g_aw_size_6
    cp_aw_size_6 :
    cover property (@(posedge clk_i) aw_taken && llc_ime_awsize_i == 3'd6);
  end
  if (MAX_SIZE >= 6) begin : g_ar_size_6
    cp_ar_size_6 :
    cover property (@(posedge clk_i) ar_taken && llc_ime_arsize_i == 3'd6);
  end
  cp_aw_wrap_2_beats :
  cover property (@(posedge clk_i) aw_taken && llc_ime_awburst_i == AXI_BURST_WRAP &&
                  llc_ime_awlen_i == 8'd1);
  cp_ar_wrap_2_beats :
  cover property (@(posedge clk_i) ar_taken && llc_ime_arburst_i == AXI_BURST_WRAP &&
                  llc_ime_arlen_i == 8'd1);
  cp_aw_wrap_4_beats :
  cover property (@(posedge clk_i) aw_taken && llc_ime_awburst_i == AXI_BURST_WRAP &&
                  llc_ime_awlen_i == 8'd3);
  cp_ar_wrap_4_beats :
  cover property (@(posedge clk_i) ar_taken && llc_ime_arburst_i == AXI_BURST_WRAP &&
                  llc_ime_arlen_i == 8'd3);
  cp_aw_wrap_8_beats :
  cover property (@(posedge clk_i) aw_taken && llc_ime_awburst_i == AXI_BURST_WRAP &&
                  llc_ime_awlen_i == 8'd7);
  cp_ar_wrap_8_beats :
  cover property (@(posedge clk_i) ar_taken && llc_ime_arburst_i == AXI_BURST_WRAP &&
                  llc_ime_arlen_i == 8'd7);
  cp_aw_wrap_16_beats :
  cover property (@(posedge clk_i) aw_taken && llc_ime_awburst_i == AXI_BURST_WRAP &&
                  llc_ime_awlen_i == 8'd15);
  cp_ar_wrap_16_beats :
  cover property (@(posedge clk_i) ar_taken && llc_ime_arburst_i == AXI_BURST_WRAP &&
                  llc_ime_arlen_i == 8'd15);

  // INCR lengths
  cp_aw_incr_one_beat :
  cover property (@(posedge clk_i) aw_taken && llc_ime_awburst_i == AXI_BURST_INCR &&
                  llc_ime_awlen_i == 8'd0);
  cp_aw_incr_2_to_16_beats :
  cover property (@(posedge clk_i) aw_taken && llc_ime_awburst_i == AXI_BURST_INCR &&
                  llc_ime_awlen_i inside {[8'd1 : 8'd15]});
  cp_aw_incr_over_64_beats :
  cover property (@(posedge clk_i) aw_taken && llc_ime_awburst_i == AXI_BURST_INCR &&
                  llc_ime_awlen_i >= 8'd64);
  cp_ar_incr_one_beat :
  cover property (@(posedge clk_i) ar_taken && llc_ime_arburst_i == AXI_BURST_INCR &&
                  llc_ime_arlen_i == 8'd0);
  cp_ar_incr_2_to_16_beats :
  cover property (@(posedge clk_i) ar_taken && llc_ime_arburst_i == AXI_BURST_INCR &&
                  llc_ime_arlen_i inside {[8'd1 : 8'd15]});
  cp_ar_incr_over_64_beats :
  cover property (@(posedge clk_i) ar_taken && llc_ime_arburst_i == AXI_BURST_INCR &&
                  llc_ime_arlen_i >= 8'd64);

  // starts that are not aligned to the transfer size
  logic aw_unaligned;
  logic ar_unaligned;

  assign aw_unaligned = (llc_ime_awaddr_i & ((addr_t'(1) << llc_ime_awsize_i) - 1)) != '0;
  assign ar_unaligned = (llc_ime_araddr_i & ((addr_t'(1) << llc_ime_arsize_i) - 1)) != '0;

  cp_aw_unaligned_start :
  cover property (@(posedge clk_i) aw_taken && aw_unaligned);
  cp_ar_unaligned_start :
  cover property (@(posedge clk_i) ar_taken && ar_unaligned);

  // A WRAP burst wider than a line that starts inside a line comes back to
  // that line at its end, so the line gets two runs of the one burst.
  logic aw_wrap_two_runs;
  logic ar_wrap_two_runs;

  assign aw_wrap_two_runs = llc_ime_awburst_i == AXI_BURST_WRAP && !aw_unaligned &&
      ((32'(llc_ime_awlen_i) + 1) << llc_ime_awsize_i) > LINE_BYTES &&
      llc_ime_awaddr_i[LINE_OFFSET_W-1:0] != '0;
  assign ar_wrap_two_runs = llc_ime_arburst_i == AXI_BURST_WRAP && !ar_unaligned &&
      ((32'(llc_ime_arlen_i) + 1) << llc_ime_arsize_i) > LINE_BYTES &&
      llc_ime_araddr_i[LINE_OFFSET_W-1:0] != '0;

  cp_aw_wrap_two_runs_one_line :
  cover property (@(posedge clk_i) aw_taken && aw_wrap_two_runs);
  cp_ar_wrap_two_runs_one_line :
  cover property (@(posedge clk_i) ar_taken && ar_wrap_two_runs);

  // Request taken in the first cycle after reset in which an address channel
  // is open. The internal reset ends two edges after rst_ni, so the raw
  // reset does not mark that cycle.
  logic opened;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) opened <= 1'b0;
    else if (ime_llc_awready_o || ime_llc_arready_o) opened <= 1'b1;
  end

  cp_request_first_cycle_after_reset :
  cover property (@(posedge clk_i) !opened && (aw_taken || ar_taken));

  // memory errors
  logic mem_r_taken;
  logic mem_b_taken;

  assign mem_r_taken = rst_ni && mem_ime_rvalid_i && ime_mem_rready_o;
  assign mem_b_taken = rst_ni && mem_ime_bvalid_i && ime_mem_bready_o;

  cp_mem_read_slverr :
  cover property (@(posedge clk_i) mem_r_taken && mem_ime_rresp_i == AXI_RESP_SLVERR);
  cp_mem_read_decerr :
  cover property (@(posedge clk_i) mem_r_taken && mem_ime_rresp_i == AXI_RESP_DECERR);
  cp_mem_write_slverr :
  cover property (@(posedge clk_i) mem_b_taken && mem_ime_bresp_i == AXI_RESP_SLVERR);
  cp_mem_write_decerr :
  cover property (@(posedge clk_i) mem_b_taken && mem_ime_bresp_i == AXI_RESP_DECERR);

  // tag line read answered with an error
  cp_mem_tag_read_error :
  cover property (@(posedge clk_i) mem_r_taken && mem_ime_rid_i[7:6] == 2'd1 &&
                  (mem_ime_rresp_i == AXI_RESP_SLVERR || mem_ime_rresp_i == AXI_RESP_DECERR));

  // R beat of one ID inside an open burst of another
  logic    r_burst_open;
  mem_id_t r_burst_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_burst_open <= 1'b0;
      r_burst_id   <= '0;
    end else if (mem_r_taken) begin
      r_burst_open <= !mem_ime_rlast_i;
      r_burst_id   <= mem_ime_rid_i;
    end
  end

  // A line that fits one beat leaves no burst open, so the large build has no such point.
  if (BEATS > 1) begin : g_mem_read_interleaved
    cp_mem_read_interleaved :
    cover property (@(posedge clk_i) mem_r_taken && r_burst_open && mem_ime_rid_i != r_burst_id);
  end

  // B whose write was not the oldest one outstanding
  mem_id_t aw_ids         [$];
  int      b_match;
  logic    b_out_of_order;

  always_comb begin
    b_match = -1;
    for (int index = 0; index < aw_ids.size(); index++) begin
      if (b_match < 0 && aw_ids[index] == mem_ime_bid_i) b_match = index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ids.delete();
      b_out_of_order <= 1'b0;
    end else begin
      b_out_of_order <= mem_b_taken && b_match > 0;
      if (mem_b_taken && b_match >= 0) aw_ids.delete(b_match);
      if (ime_mem_awvalid_o && mem_ime_awready_i) aw_ids.push_back(ime_mem_awid_o);
    end
  end

  cp_mem_write_b_out_of_order :
  cover property (@(posedge clk_i) b_out_of_order);

endmodule

bind cie_top cie_cover_top u_cover_top (.*);
