// LLC stimulus rules of the formal harness

module cie_formal_llc_rules
  import cie_pkg::*;
#(
    parameter int unsigned LIMIT = 3,
    parameter int unsigned QUEUE_SLOTS = 2,
    parameter int unsigned MAX_LEN = 3,
    parameter int unsigned MAX_OPEN = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic          llc_awvalid_i,
    input logic          ime_llc_awready_i,
    input axi_id_t       llc_awid_i,
    input addr_t         llc_awaddr_i,
    input logic    [7:0] llc_awlen_i,
    input logic    [2:0] llc_awsize_i,
    input logic    [1:0] llc_awburst_i,
    input logic          llc_wvalid_i,
    input logic          ime_llc_wready_i,
    input logic          llc_wlast_i,
    input logic          ime_llc_bvalid_i,
    input logic          llc_bready_i,
    input axi_id_t       ime_llc_bid_i,
    input logic          llc_arvalid_i,
    input logic          ime_llc_arready_i,
    input axi_id_t       llc_arid_i,
    input addr_t         llc_araddr_i,
    input logic    [7:0] llc_arlen_i,
    input logic    [2:0] llc_arsize_i,
    input logic    [1:0] llc_arburst_i,
    input logic          ime_llc_rvalid_i,
    input logic          llc_rready_i,
    input axi_id_t       ime_llc_rid_i,
    input logic          ime_llc_rlast_i,

    output logic legal_o
);

  localparam int unsigned IDS = 2 ** AXI_ID_W;
  localparam int unsigned COUNT_W = $clog2(QUEUE_SLOTS + 1);
  localparam int unsigned WQUEUE_DEPTH = IDS * QUEUE_SLOTS;
  localparam int unsigned WPTR_W = $clog2(WQUEUE_DEPTH);

  typedef struct packed {
    axi_id_t id;
    logic [11:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } request_t;

  logic [IDS-1:0][COUNT_W-1:0] read_count_q;
  logic [IDS-1:0][COUNT_W-1:0] write_count_q;
  logic [WQUEUE_DEPTH-1:0][7:0] wlen_q;
  logic [WPTR_W-1:0] whead_q;
  logic [WPTR_W:0] wcount_q;
  logic [7:0] wbeat_q;

  logic [COUNT_W+AXI_ID_W:0] open_count;
  logic ar_take;
  logic aw_take;
  logic w_take;
  request_t ar_request;
  request_t aw_request;

  assign ar_take = llc_arvalid_i && ime_llc_arready_i;
  assign aw_take = llc_awvalid_i && ime_llc_awready_i;
  assign w_take = llc_wvalid_i && ime_llc_wready_i;
  assign ar_request = '{
          id: llc_arid_i,
          addr: llc_araddr_i[11:0],
          len: llc_arlen_i,
          size: llc_arsize_i,
          burst: llc_arburst_i
      };
  assign aw_request = '{
          id: llc_awid_i,
          addr: llc_awaddr_i[11:0],
          len: llc_awlen_i,
          size: llc_awsize_i,
          burst: llc_awburst_i
      };

  // count open bursts per ID and the W beats owed in AW order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_count_q <= '0;
      write_count_q <= '0;
      whead_q <= '0;
      wcount_q <= '0;
      wbeat_q <= '0;
    end else begin
      for (int unsigned id = 0; id < IDS; id++) begin
        read_count_q[id] <= read_count_q[id] + COUNT_W'(ar_take && (llc_arid_i == axi_id_t'(id)))
            - COUNT_W'(ime_llc_rvalid_i && llc_rready_i && ime_llc_rlast_i
            && (ime_llc_rid_i == axi_id_t'(id)));
        write_count_q[id] <= write_count_q[id] + COUNT_W'(aw_take && (llc_awid_i == axi_id_t'(id)))
            - COUNT_W'(ime_llc_bvalid_i && llc_bready_i && (ime_llc_bid_i == axi_id_t'(id)));
      end
      wcount_q <= wcount_q + (WPTR_W + 1)'(aw_take) - (WPTR_W + 1)'(w_take && llc_wlast_i);
      if (w_take) begin
        wbeat_q <= llc_wlast_i ? 8'd0 : wbeat_q + 8'd1;
        if (llc_wlast_i) begin
          whead_q <= whead_q + WPTR_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      wlen_q[whead_q+wcount_q[WPTR_W-1:0]] <= llc_awlen_i;
    end
  end

  // open bursts of both directions
  always_comb begin
    open_count = '0;
    for (int unsigned id = 0; id < IDS; id++) begin
      open_count = open_count + (COUNT_W + AXI_ID_W + 1)'(read_count_q[id])
          + (COUNT_W + AXI_ID_W + 1)'(write_count_q[id]);
    end
  end

  // hold valids and their payloads until taken
  logic ar_hold_q;
  logic aw_hold_q;
  logic w_hold_q;
  request_t ar_held_q;
  request_t aw_held_q;
  logic w_held_last_q;
  logic w_due;
  logic r_due;
  logic b_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_hold_q <= 1'b0;
      aw_hold_q <= 1'b0;
      w_hold_q  <= 1'b0;
    end else begin
      ar_hold_q <= llc_arvalid_i && !ime_llc_arready_i;
      aw_hold_q <= llc_awvalid_i && !ime_llc_awready_i;
      w_hold_q  <= llc_wvalid_i && !ime_llc_wready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ar_held_q <= ar_request;
    aw_held_q <= aw_request;
    w_held_last_q <= llc_wlast_i;
  end

  // send owed W beats and take R and B within LIMIT cycles
  cie_formal_wait #(
      .LIMIT(LIMIT)
  ) u_w_wait (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .waiting_i(wcount_q != '0),
      .served_i (llc_wvalid_i),
      .due_o    (w_due)
  );

  cie_formal_wait #(
      .LIMIT(LIMIT)
  ) u_r_wait (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .waiting_i(ime_llc_rvalid_i),
      .served_i (llc_rready_i),
      .due_o    (r_due)
  );

  cie_formal_wait #(
      .LIMIT(LIMIT)
  ) u_b_wait (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .waiting_i(ime_llc_bvalid_i),
      .served_i (llc_bready_i),
      .due_o    (b_due)
  );

  assign legal_o = (!llc_arvalid_i || !llc_awvalid_i || (MAX_OPEN > 1))
      && (!(llc_arvalid_i || llc_awvalid_i) || (open_count < (COUNT_W + AXI_ID_W + 1)'(MAX_OPEN)))
      && (!llc_arvalid_i || ((llc_araddr_i[ADDR_W-1:8] == '0)
      && (llc_araddr_i[BEAT_SIZE-1:0] == '0) && (llc_arsize_i == 3'(BEAT_SIZE))
      && (llc_arlen_i <= 8'(MAX_LEN)) && (read_count_q[llc_arid_i] < COUNT_W'(QUEUE_SLOTS))))
      && (!llc_awvalid_i || ((llc_awaddr_i[ADDR_W-1:8] == '0)
      && (llc_awaddr_i[BEAT_SIZE-1:0] == '0) && (llc_awsize_i == 3'(BEAT_SIZE))
      && (llc_awlen_i <= 8'(MAX_LEN)) && (write_count_q[llc_awid_i] < COUNT_W'(QUEUE_SLOTS))))
      && (!ar_hold_q || (llc_arvalid_i && (ar_request == ar_held_q)))
      && (!aw_hold_q || (llc_awvalid_i && (aw_request == aw_held_q)))
      && (!llc_wvalid_i || ((wcount_q != '0) && (llc_wlast_i == (wbeat_q == wlen_q[whead_q]))))
      && (!w_hold_q || (llc_wvalid_i && (llc_wlast_i == w_held_last_q)))
      && (!w_due || llc_wvalid_i) && (!r_due || llc_rready_i) && (!b_due || llc_bready_i);

endmodule
