// AR and AW acceptance and line splitting

module cie_axi_front_split
  import cie_pkg::*;
  import cie_axi_front_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LLC write address
    input  logic          llc_ime_awvalid_i,
    output logic          ime_llc_awready_o,
    input  axi_id_t       llc_ime_awid_i,
    input  addr_t         llc_ime_awaddr_i,
    input  logic    [7:0] llc_ime_awlen_i,
    input  logic    [2:0] llc_ime_awsize_i,
    input  logic    [1:0] llc_ime_awburst_i,

    // LLC read address
    input  logic          llc_ime_arvalid_i,
    output logic          ime_llc_arready_o,
    input  axi_id_t       llc_ime_arid_i,
    input  addr_t         llc_ime_araddr_i,
    input  logic    [7:0] llc_ime_arlen_i,
    input  logic    [2:0] llc_ime_arsize_i,
    input  logic    [1:0] llc_ime_arburst_i,

    // tracker entry reservation
    input  logic     trk_fe_alloc_ready_i,
    input  trk_idx_t trk_fe_alloc_idx_i,
    output logic     fe_trk_alloc_valid_o,

    // line requests into the region lookup
    output logic      fe_lkp_req_valid_o,
    output line_req_t fe_lkp_req_o,

    // reserved write runs to the W path
    input  logic       wdata_split_run_ready_i,
    output logic       split_wdata_run_valid_o,
    output write_run_t split_wdata_run_o
);

  localparam int unsigned QUEUE_DEPTH = 2;

  axi_burst_t queue_slot_q[QUEUE_DEPTH];
  logic queue_write_ptr_q;
  logic queue_read_ptr_q;
  logic [1:0] queue_count_q;
  logic [1:0] queue_count_d;
  logic queue_push;
  logic queue_push_pair;
  logic queue_pop;
  logic prefer_read_q;
  logic prefer_read_d;
  logic grant_read_d;
  logic aw_open_q;
  logic aw_open_d;
  logic ar_open_q;
  logic ar_open_d;
  logic aw_accept;
  logic ar_accept;
  axi_burst_t write_burst;
  axi_burst_t read_burst;
  axi_burst_t accepted_burst;

  split_burst_t head_split;
  split_burst_t split_q;
  logic split_valid_q;
  run_count_t run_q;
  logic run_first;
  logic run_last;
  logic reserve;
  logic split_load;
  line_addr_t next_line;
  window_lines_t line_low;
  window_lines_t line_low_next;
  run_desc_t run_desc;

  // take both readies from registered state
  assign ime_llc_awready_o = rst_ni && aw_open_q;
  assign ime_llc_arready_o = rst_ni && ar_open_q;
  assign aw_accept = llc_ime_awvalid_i && ime_llc_awready_o;
  assign ar_accept = llc_ime_arvalid_i && ime_llc_arready_o;
  assign queue_push = aw_accept || ar_accept;
  assign queue_push_pair = aw_accept && ar_accept;
  assign queue_count_d = queue_count_q + 2'(aw_accept) + 2'(ar_accept) - 2'(queue_pop);

  // choose the channel for a single free slot, a lone valid first, then alternation
  always_comb begin
    prefer_read_d = prefer_read_q;
    if (queue_push) begin
      prefer_read_d = aw_accept && !ar_accept;
    end
    if (llc_ime_awvalid_i == llc_ime_arvalid_i) begin
      grant_read_d = prefer_read_d;
    end else begin
      grant_read_d = llc_ime_arvalid_i;
    end
  end

  // open both channels on an empty queue, the chosen one on a single free slot
  assign aw_open_d = (queue_count_d == '0) || ((queue_count_d == 2'd1) && !grant_read_d);
  assign ar_open_d = (queue_count_d == '0) || ((queue_count_d == 2'd1) && grant_read_d);

  // gather each channel's burst
  always_comb begin
    write_burst.write = 1'b1;
    write_burst.id = llc_ime_awid_i;
    write_burst.addr = llc_ime_awaddr_i;
    write_burst.len = llc_ime_awlen_i;
    write_burst.size = llc_ime_awsize_i;
    write_burst.burst = axi_burst_e'(llc_ime_awburst_i);

    read_burst.write = 1'b0;
    read_burst.id = llc_ime_arid_i;
    read_burst.addr = llc_ime_araddr_i;
    read_burst.len = llc_ime_arlen_i;
    read_burst.size = llc_ime_arsize_i;
    read_burst.burst = axi_burst_e'(llc_ime_arburst_i);
  end

  assign accepted_burst = aw_accept ? write_burst : read_burst;

  // store accepted bursts in acceptance order, AW ahead of AR in one cycle
  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_slot_q[queue_write_ptr_q] <= accepted_burst;
    end
    if (queue_push_pair) begin
      queue_slot_q[!queue_write_ptr_q] <= read_burst;
    end
  end

  // The open flags reset high, because an empty queue opens both channels and a request in the
  // first cycle after reset must be taken at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_write_ptr_q <= 1'b0;
      queue_read_ptr_q <= 1'b0;
      queue_count_q <= '0;
      prefer_read_q <= 1'b0;
      aw_open_q <= 1'b1;
      ar_open_q <= 1'b1;
    end else begin
      if (queue_push) begin
        prefer_read_q <= prefer_read_d;
      end
      if (queue_push && !queue_push_pair) begin
        queue_write_ptr_q <= !queue_write_ptr_q;
      end
      if (queue_pop) begin
        queue_read_ptr_q <= !queue_read_ptr_q;
      end
      if (queue_push || queue_pop) begin
        queue_count_q <= queue_count_d;
      end
      aw_open_q <= aw_open_d;
      ar_open_q <= ar_open_d;
    end
  end

  // decode the oldest burst
  assign head_split = split_decode(queue_slot_q[queue_read_ptr_q]);

  // reserve one run per cycle, write runs need room in the W path
  assign run_first = (run_q == '0);
  assign run_last = (run_q == split_q.runs_m1);
  assign fe_trk_alloc_valid_o = split_valid_q && (!split_q.write || wdata_split_run_ready_i);
  assign reserve = fe_trk_alloc_valid_o && trk_fe_alloc_ready_i;
  assign split_load = (queue_count_q != '0) && (!split_valid_q || (reserve && run_last));
  assign queue_pop = split_load;

  always_comb begin
    run_desc.offset = run_first ? split_q.offset : '0;
    run_desc.wrap_mask = run_first ? split_q.first_wrap_mask : '1;
    run_desc.size = split_q.size;
    if (run_first) begin
      run_desc.beats_m1 = split_q.first_beats_m1;
    end else if (run_last) begin
      run_desc.beats_m1 = split_q.last_beats_m1;
    end else begin
      run_desc.beats_m1 = split_q.middle_beats_m1;
    end
    run_desc.burst_first = run_first;
    run_desc.burst_last  = run_last;
    run_desc.burst_error = split_q.error;
  end

  assign fe_lkp_req_valid_o = reserve;
  assign fe_lkp_req_o.line_addr = split_q.line_addr;
  assign fe_lkp_req_o.write = split_q.write;
  assign fe_lkp_req_o.id = split_q.id;
  assign fe_lkp_req_o.idx = trk_fe_alloc_idx_i;
  assign fe_lkp_req_o.desc = run_desc;

  assign split_wdata_run_valid_o = reserve && split_q.write;
  assign split_wdata_run_o.idx = trk_fe_alloc_idx_i;
  assign split_wdata_run_o.desc = run_desc;

  // step to the next line, wrapping inside a multi-line WRAP window
  assign line_low = split_q.line_addr[WINDOW_LINES_W-1:0];
  assign line_low_next = (line_low & ~split_q.window_mask)
                       | ((line_low + 1'b1) & split_q.window_mask);

  always_comb begin
    if (split_q.error) begin
      next_line = split_q.line_addr;
    end else if (split_q.window_wrap) begin
      next_line = {split_q.line_addr[LINE_ADDR_W-1:WINDOW_LINES_W], line_low_next};
    end else begin
      next_line = split_q.line_addr + 1'b1;
    end
  end

  // walk the runs of the current burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= 1'b0;
      run_q <= '0;
    end else begin
      if (split_load) begin
        split_valid_q <= 1'b1;
        run_q <= '0;
      end else if (reserve) begin
        split_valid_q <= !run_last;
        run_q <= run_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (split_load) begin
      split_q <= head_split;
    end else if (reserve) begin
      split_q.line_addr <= next_line;
    end
  end

endmodule
