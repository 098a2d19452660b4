// Memory port

module cie_mem_port
  import cie_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // requests from the tracker
    input  logic       trk_mem_req_valid_i,
    input  mem_req_t   trk_mem_req_i,
    output logic       mem_trk_req_ready_o,
    input  logic       trk_mem_wbeat_valid_i,
    input  mem_wbeat_t trk_mem_wbeat_i,
    output logic       mem_trk_wbeat_ready_o,
    output logic       mem_trk_rbeat_valid_o,
    output mem_rbeat_t mem_trk_rbeat_o,
    output logic       mem_trk_bresp_valid_o,
    output mem_bresp_t mem_trk_bresp_o,

    // requests from the metadata engine
    input  logic       mde_mem_req_valid_i,
    input  mem_req_t   mde_mem_req_i,
    output logic       mem_mde_req_ready_o,
    input  logic       mde_mem_wbeat_valid_i,
    input  mem_wbeat_t mde_mem_wbeat_i,
    output logic       mem_mde_wbeat_ready_o,
    output logic       mem_mde_rbeat_valid_o,
    output mem_rbeat_t mem_mde_rbeat_o,
    output logic       mem_mde_bresp_valid_o,
    output mem_bresp_t mem_mde_bresp_o,

    // memory write address
    output logic          ime_mem_awvalid_o,
    input  logic          mem_ime_awready_i,
    output mem_id_t       ime_mem_awid_o,
    output addr_t         ime_mem_awaddr_o,
    output logic    [7:0] ime_mem_awlen_o,
    output logic    [2:0] ime_mem_awsize_o,
    output logic    [1:0] ime_mem_awburst_o,

    // memory write data
    output logic  ime_mem_wvalid_o,
    input  logic  mem_ime_wready_i,
    output data_t ime_mem_wdata_o,
    output strb_t ime_mem_wstrb_o,
    output logic  ime_mem_wlast_o,

    // memory write response
    input  logic          mem_ime_bvalid_i,
    output logic          ime_mem_bready_o,
    input  mem_id_t       mem_ime_bid_i,
    input  logic    [1:0] mem_ime_bresp_i,

    // memory read address
    output logic          ime_mem_arvalid_o,
    input  logic          mem_ime_arready_i,
    output mem_id_t       ime_mem_arid_o,
    output addr_t         ime_mem_araddr_o,
    output logic    [7:0] ime_mem_arlen_o,
    output logic    [2:0] ime_mem_arsize_o,
    output logic    [1:0] ime_mem_arburst_o,

    // memory read data
    input  logic          mem_ime_rvalid_i,
    output logic          ime_mem_rready_o,
    input  mem_id_t       mem_ime_rid_i,
    input  data_t         mem_ime_rdata_i,
    input  logic    [1:0] mem_ime_rresp_i,
    input  logic          mem_ime_rlast_i
);

  // Two entries let each queue take and send one item per cycle. The W order
  // queue holds a line from its AW until its last beat is taken, and it is
  // deeper than the tracker's write queue, so it rarely holds back an AW.
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned ORDER_DEPTH = 32;
  localparam int unsigned MEM_IDS = 2 ** MEM_ID_W;

  typedef struct packed {
    mem_id_t id;
    line_addr_t line_addr;
  } line_cmd_t;

  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);

  logic accept;

  logic mde_aw;
  logic mde_ar;
  logic trk_aw;
  logic trk_ar;
  logic aw_open;
  logic aw_push;
  logic aw_in_ready;
  line_cmd_t aw_in;
  line_cmd_t aw_head;
  logic ar_push;
  logic ar_in_ready;
  line_cmd_t ar_in;
  line_cmd_t ar_head;
  mem_wbeat_t w_head;
  logic w_last;

  logic order_in_ready;
  logic order_valid;
  logic order_mde;
  logic order_pop;
  logic w_in_valid;
  logic w_in_ready;
  logic w_in_last;
  mem_wbeat_t w_in;

  logic r_take;
  logic b_take;
  beat_idx_t r_beat;
  logic r_valid_q;
  mem_id_t r_id_q;
  beat_idx_t r_beat_q;
  data_t r_data_q;
  logic [1:0] r_resp_q;
  logic b_valid_q;
  mem_id_t b_id_q;
  logic [1:0] b_resp_q;
  logic r_meta;
  logic b_meta;
  logic r_trk;
  logic b_trk;
  mem_rbeat_t rbeat;
  mem_bresp_t bresp;

  // verilator lint_off UNUSEDSIGNAL
  // The occupancy outputs of the queues are not needed here.
  logic [QUEUE_COUNT_W-1:0] aw_count;
  logic [QUEUE_COUNT_W-1:0] ar_count;
  logic [QUEUE_COUNT_W-1:0] w_count;
  logic [ORDER_COUNT_W-1:0] order_count;
  // verilator lint_on UNUSEDSIGNAL

  // hold R and B ready low in reset; rst_ni is already synchronized
  assign accept = rst_ni;

  // steer requests into the address queues, the metadata engine first
  assign mde_aw = mde_mem_req_valid_i && mde_mem_req_i.write;
  assign mde_ar = mde_mem_req_valid_i && !mde_mem_req_i.write;
  assign trk_aw = trk_mem_req_valid_i && trk_mem_req_i.write;
  assign trk_ar = trk_mem_req_valid_i && !trk_mem_req_i.write;
  assign aw_open = aw_in_ready && order_in_ready;

  assign aw_push = (mde_aw || trk_aw) && aw_open;
  assign ar_push = (mde_ar || trk_ar) && ar_in_ready;
  assign mem_mde_req_ready_o = mde_mem_req_i.write ? aw_open : ar_in_ready;
  assign mem_trk_req_ready_o = trk_mem_req_i.write ? (aw_open && !mde_aw) : (ar_in_ready && !mde_ar);
  assign aw_in = mde_aw ?
      '{id: mde_mem_req_i.id, line_addr: mde_mem_req_i.line_addr}
      : '{id: trk_mem_req_i.id, line_addr: trk_mem_req_i.line_addr};
  assign ar_in = mde_ar ?
      '{id: mde_mem_req_i.id, line_addr: mde_mem_req_i.line_addr}
      : '{id: trk_mem_req_i.id, line_addr: trk_mem_req_i.line_addr};

  // write address
  cie_fifo #(
      .WIDTH($bits(line_cmd_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_aw_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_push),
      .in_ready_o (aw_in_ready),
      .in_data_i  (aw_in),
      .out_valid_o(ime_mem_awvalid_o),
      .out_ready_i(mem_ime_awready_i),
      .out_data_o (aw_head),
      .count_o    (aw_count)
  );

  assign ime_mem_awid_o = aw_head.id;
  assign ime_mem_awaddr_o = {aw_head.line_addr, LINE_OFFSET_W'(0)};
  assign ime_mem_awlen_o = 8'(BEATS - 1);
  assign ime_mem_awsize_o = 3'(BEAT_SIZE);
  assign ime_mem_awburst_o = AXI_BURST_INCR;

  // read address
  cie_fifo #(
      .WIDTH($bits(line_cmd_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_ar_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_push),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar_in),
      .out_valid_o(ime_mem_arvalid_o),
      .out_ready_i(mem_ime_arready_i),
      .out_data_o (ar_head),
      .count_o    (ar_count)
  );

  assign ime_mem_arid_o = ar_head.id;
  assign ime_mem_araddr_o = {ar_head.line_addr, LINE_OFFSET_W'(0)};
  assign ime_mem_arlen_o = 8'(BEATS - 1);
  assign ime_mem_arsize_o = 3'(BEAT_SIZE);
  assign ime_mem_arburst_o = AXI_BURST_INCR;

  // note the client of every queued AW
  cie_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER_DEPTH)
  ) u_order_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_push),
      .in_ready_o (order_in_ready),
      .in_data_i  (mde_aw),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_mde),
      .count_o    (order_count)
  );

  // Take W beats from the client of the oldest AW whose beats are still due.
  // A beat waits only for its own AW to enter the queue, never for AWREADY,
  // because an AXI master must not wait for AWREADY before WVALID.
  assign w_in_valid = order_valid && (order_mde ? mde_mem_wbeat_valid_i : trk_mem_wbeat_valid_i);
  assign w_in = order_mde ? mde_mem_wbeat_i : trk_mem_wbeat_i;
  assign mem_mde_wbeat_ready_o = order_valid && order_mde && w_in_ready;
  assign mem_trk_wbeat_ready_o = order_valid && !order_mde && w_in_ready;
  assign order_pop = w_in_valid && w_in_ready && w_in_last;

  if (BEATS > 1) begin : g_w_in_count
    beat_idx_t w_in_beat_q;

    assign w_in_last = (w_in_beat_q == beat_idx_t'(BEATS - 1));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        w_in_beat_q <= '0;
      end else if (w_in_valid && w_in_ready) begin
        w_in_beat_q <= w_in_last ? '0 : w_in_beat_q + 1'b1;
      end
    end
  end else begin : g_w_in_single
    assign w_in_last = 1'b1;
  end

  cie_fifo #(
      .WIDTH($bits(mem_wbeat_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_w_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_in_valid),
      .in_ready_o (w_in_ready),
      .in_data_i  (w_in),
      .out_valid_o(ime_mem_wvalid_o),
      .out_ready_i(mem_ime_wready_i),
      .out_data_o (w_head),
      .count_o    (w_count)
  );

  assign ime_mem_wdata_o = w_head.data;
  assign ime_mem_wstrb_o = w_head.strb;
  assign ime_mem_wlast_o = w_last;

  // count write beats for WLAST
  if (BEATS > 1) begin : g_w_count
    beat_idx_t w_beat_q;

    assign w_last = (w_beat_q == beat_idx_t'(BEATS - 1));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        w_beat_q <= '0;
      end else if (ime_mem_wvalid_o && mem_ime_wready_i) begin
        w_beat_q <= w_last ? '0 : w_beat_q + 1'b1;
      end
    end
  end else begin : g_w_single
    assign w_last = 1'b1;
  end

  // responses are always taken once out of reset
  assign ime_mem_rready_o = accept;
  assign ime_mem_bready_o = accept;
  assign r_take = mem_ime_rvalid_i && accept;
  assign b_take = mem_ime_bvalid_i && accept;

  // RLAST is not used, because every burst has exactly BEATS beats.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_rlast;
  // verilator lint_on UNUSEDSIGNAL

  assign unused_rlast = mem_ime_rlast_i;

  // R beats of different IDs interleave, so each ID keeps its own beat count
  if (BEATS > 1) begin : g_r_count
    beat_idx_t beat_count_q[MEM_IDS];

    assign r_beat = beat_count_q[mem_ime_rid_i];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int i = 0; i < MEM_IDS; i++) begin
          beat_count_q[i] <= '0;
        end
      end else if (r_take) begin
        beat_count_q[mem_ime_rid_i] <= r_beat + 1'b1;
      end
    end
  end else begin : g_r_single
    assign r_beat = '0;
  end

  // Take R and B into registers first. Only the valid flags have an enable
  // (the reset), so the memory inputs drive no wide enable.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_take;
      b_valid_q <= b_take;
    end
  end

  always_ff @(posedge clk_i) begin
    r_id_q   <= mem_ime_rid_i;
    r_beat_q <= r_beat;
    r_data_q <= mem_ime_rdata_i;
    r_resp_q <= mem_ime_rresp_i;
    b_id_q   <= mem_ime_bid_i;
    b_resp_q <= mem_ime_bresp_i;
  end

  // SLVERR and DECERR both count as errors
  assign rbeat = '{
          id: r_id_q,
          beat: r_beat_q,
          data: r_data_q,
          error: (r_resp_q == AXI_RESP_SLVERR) || (r_resp_q == AXI_RESP_DECERR)
      };
  assign bresp = '{
          id: b_id_q,
          error: (b_resp_q == AXI_RESP_SLVERR) || (b_resp_q == AXI_RESP_DECERR)
      };

  // route returns by ID class
  assign r_meta = (r_id_q[MEM_ID_W-1-:2] == MEM_CLASS_TAG)
      || (r_id_q[MEM_ID_W-1-:2] == MEM_CLASS_META);
  assign b_meta = (b_id_q[MEM_ID_W-1-:2] == MEM_CLASS_TAG)
      || (b_id_q[MEM_ID_W-1-:2] == MEM_CLASS_META);

  // the tracker takes its entries' returns and those of its re-encryption job
  assign r_trk = (r_id_q[MEM_ID_W-1-:2] == MEM_CLASS_DATA) ||
                 (r_id_q[MEM_ID_W-1-:2] == MEM_CLASS_REENC);
  assign b_trk = (b_id_q[MEM_ID_W-1-:2] == MEM_CLASS_DATA) ||
                 (b_id_q[MEM_ID_W-1-:2] == MEM_CLASS_REENC);

  assign mem_trk_rbeat_valid_o = r_valid_q && r_trk;
  assign mem_trk_rbeat_o = rbeat;
  assign mem_trk_bresp_valid_o = b_valid_q && b_trk;
  assign mem_trk_bresp_o = bresp;
  assign mem_mde_rbeat_valid_o = r_valid_q && r_meta;
  assign mem_mde_rbeat_o = rbeat;
  assign mem_mde_bresp_valid_o = b_valid_q && b_meta;
  assign mem_mde_bresp_o = bresp;

endmodule
