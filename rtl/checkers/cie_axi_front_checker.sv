// AXI front end checker

module cie_axi_front_checker
  import cie_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic          llc_ime_awvalid_i,
    input logic          ime_llc_awready_o,
    input axi_id_t       llc_ime_awid_i,
    input addr_t         llc_ime_awaddr_i,
    input logic    [7:0] llc_ime_awlen_i,
    input logic    [2:0] llc_ime_awsize_i,
    input logic    [1:0] llc_ime_awburst_i,

    input logic  llc_ime_wvalid_i,
    input logic  ime_llc_wready_o,
    input data_t llc_ime_wdata_i,
    input strb_t llc_ime_wstrb_i,
    input logic  llc_ime_wlast_i,

    input logic          ime_llc_bvalid_o,
    input logic          llc_ime_bready_i,
    input axi_id_t       ime_llc_bid_o,
    input logic    [1:0] ime_llc_bresp_o,

    input logic          llc_ime_arvalid_i,
    input logic          ime_llc_arready_o,
    input axi_id_t       llc_ime_arid_i,
    input addr_t         llc_ime_araddr_i,
    input logic    [7:0] llc_ime_arlen_i,
    input logic    [2:0] llc_ime_arsize_i,
    input logic    [1:0] llc_ime_arburst_i,

    input logic          ime_llc_rvalid_o,
    input logic          llc_ime_rready_i,
    input axi_id_t       ime_llc_rid_o,
    input data_t         ime_llc_rdata_o,
    input logic    [1:0] ime_llc_rresp_o,
    input logic          ime_llc_rlast_o,

    input logic     trk_fe_alloc_ready_i,
    input trk_idx_t trk_fe_alloc_idx_i,
    input logic     fe_trk_alloc_valid_o,

    input logic      fe_lkp_req_valid_o,
    input line_req_t fe_lkp_req_o,

    input logic       fe_trk_wbeat_valid_o,
    input trk_wbeat_t fe_trk_wbeat_o,

    input logic       trk_fe_rbeat_valid_i,
    input trk_rbeat_t trk_fe_rbeat_i,
    input logic       fe_trk_rbeat_ready_o,
    input logic       trk_fe_bline_valid_i,
    input trk_bline_t trk_fe_bline_i,
    input logic       fe_trk_bline_ready_o
);

  // Simulation starts flops at random values and an asynchronous reset held from
  // time zero takes effect only at the first edge, so reset checks start one edge in.
  bit reset_held_q = 1'b0;

  always @(posedge clk_i) begin
    reset_held_q <= !rst_ni;
  end

  localparam int unsigned LEN_SLOTS = 64;
  localparam int unsigned RUN_SLOTS = 64;
  localparam int unsigned READ_SLOTS = 16;

  typedef struct packed {
    axi_id_t id;
    logic [LINE_OFFSET_W-1:0] beats_m1;
    logic burst_last;
    logic error;
  } read_run_t;

  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic r_fire;
  logic b_fire;
  logic wbeat_fire;
  logic rbeat_fire;

  assign aw_fire = llc_ime_awvalid_i && ime_llc_awready_o;
  assign w_fire = llc_ime_wvalid_i && ime_llc_wready_o;
  assign ar_fire = llc_ime_arvalid_i && ime_llc_arready_o;
  assign r_fire = ime_llc_rvalid_o && llc_ime_rready_i;
  assign b_fire = ime_llc_bvalid_o && llc_ime_bready_i;
  assign wbeat_fire = fe_trk_wbeat_valid_o;
  assign rbeat_fire = trk_fe_rbeat_valid_i && fe_trk_rbeat_ready_o;

  // quiet ports in reset
  property p_quiet_in_reset;
    @(posedge clk_i) !rst_ni && reset_held_q |-> !(ime_llc_awready_o || ime_llc_arready_o || ime_llc_wready_o
                                   || ime_llc_rvalid_o || ime_llc_bvalid_o
                                   || fe_trk_alloc_valid_o || fe_lkp_req_valid_o
                                   || fe_trk_wbeat_valid_o || fe_trk_rbeat_ready_o
                                   || fe_trk_bline_ready_o);
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset);

  // valid held and payload stable until accepted
  property p_held(valid, ready, payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  logic [$bits(axi_id_t)+ADDR_W+13-1:0] aw_payload;
  logic [$bits(axi_id_t)+ADDR_W+13-1:0] ar_payload;
  logic [DATA_W+STRB_W:0] w_payload;
  logic [$bits(axi_id_t)+DATA_W+2:0] r_payload;
  logic [$bits(axi_id_t)+1:0] b_payload;
  logic [$bits(line_req_t)-TRK_IDX_W-1:0] request_payload;

  assign aw_payload = {
    llc_ime_awid_i, llc_ime_awaddr_i, llc_ime_awlen_i, llc_ime_awsize_i, llc_ime_awburst_i
  };
  assign ar_payload = {
    llc_ime_arid_i, llc_ime_araddr_i, llc_ime_arlen_i, llc_ime_arsize_i, llc_ime_arburst_i
  };
  assign w_payload = {llc_ime_wdata_i, llc_ime_wstrb_i, llc_ime_wlast_i};
  assign r_payload = {ime_llc_rid_o, ime_llc_rdata_o, ime_llc_rresp_o, ime_llc_rlast_o};
  assign b_payload = {ime_llc_bid_o, ime_llc_bresp_o};
  assign request_payload = {
    fe_lkp_req_o.line_addr, fe_lkp_req_o.write, fe_lkp_req_o.id, fe_lkp_req_o.desc
  };

  a_aw_held :
  assert property (p_held(llc_ime_awvalid_i, ime_llc_awready_o, aw_payload));
  a_ar_held :
  assert property (p_held(llc_ime_arvalid_i, ime_llc_arready_o, ar_payload));
  a_w_held :
  assert property (p_held(llc_ime_wvalid_i, ime_llc_wready_o, w_payload));
  a_r_held :
  assert property (p_held(ime_llc_rvalid_o, llc_ime_rready_i, r_payload));
  a_b_held :
  assert property (p_held(ime_llc_bvalid_o, llc_ime_bready_i, b_payload));
  a_rbeat_held :
  assert property (p_held(trk_fe_rbeat_valid_i, fe_trk_rbeat_ready_o, trk_fe_rbeat_i));
  a_bline_held :
  assert property (p_held(trk_fe_bline_valid_i, fe_trk_bline_ready_o, trk_fe_bline_i));
  a_reservation_held :
  assert property (p_held(fe_trk_alloc_valid_o, trk_fe_alloc_ready_i, request_payload));

  // bytes not written carry zero
  data_t wbeat_unwritten;

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < STRB_W; byte_idx++) begin
      wbeat_unwritten[byte_idx*8+:8] = fe_trk_wbeat_o.data[byte_idx*8+:8]
                                     & {8{!fe_trk_wbeat_o.strb[byte_idx]}};
    end
  end

  a_wbeat_unwritten_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fe_trk_wbeat_valid_o |-> wbeat_unwritten == '0);

  // address queue and split stage occupancy, rebuilt from the ports
  localparam int unsigned QUEUE_SLOTS = 2;
  localparam int unsigned ORDER_SLOTS = 4;

  typedef struct packed {
    logic write;
    axi_id_t id;
    line_addr_t line_addr;
  } order_entry_t;

  int unsigned queue_count_q;
  logic split_busy_q;
  logic split_done;
  logic split_load;

  assign split_done = fe_lkp_req_valid_o && fe_lkp_req_o.desc.burst_last;
  assign split_load = (queue_count_q != 0) && (!split_busy_q || split_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= 0;
      split_busy_q  <= 1'b0;
    end else begin
      queue_count_q <= queue_count_q + 32'(aw_fire) + 32'(ar_fire) - 32'(split_load);
      split_busy_q  <= split_load || (split_busy_q && !split_done);
    end
  end

  // expected channel for a single free slot, taken from the previous cycle
  logic read_next_q;
  logic read_next_d;
  logic read_choice_q;

  always_comb begin
    read_next_d = read_next_q;
    if (aw_fire || ar_fire) begin
      read_next_d = aw_fire && !ar_fire;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_next_q   <= 1'b0;
      read_choice_q <= 1'b0;
    end else begin
      read_next_q   <= read_next_d;
      read_choice_q <= (llc_ime_arvalid_i != llc_ime_awvalid_i) ? llc_ime_arvalid_i : read_next_d;
    end
  end

  // AWREADY must not depend on ARVALID, nor ARREADY on AWVALID, so that the LLC needs no
  // input-to-output path. Independence is a property of two runs and has no direct assertion.
  // It follows from the checks below, which fix both readies from the queue occupancy and the
  // choice registered at the previous edge.
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count_q <= QUEUE_SLOTS);
  a_empty_both_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_count_q == 0 |-> ime_llc_awready_o && ime_llc_arready_o);
  a_one_slot_chosen_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_count_q == 1
        |-> (read_choice_q ? ime_llc_arready_o && !ime_llc_awready_o
                           : ime_llc_awready_o && !ime_llc_arready_o));
  a_full_no_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    queue_count_q == QUEUE_SLOTS |-> !ime_llc_awready_o && !ime_llc_arready_o);

  // bursts reach the line requests in acceptance order, AW ahead of AR in one cycle
  order_entry_t order_slot_q[ORDER_SLOTS];
  order_entry_t order_head;
  int unsigned order_head_q;
  int unsigned order_tail_q;
  logic burst_start;

  assign order_head  = order_slot_q[order_head_q%ORDER_SLOTS];
  assign burst_start = fe_lkp_req_valid_o && fe_lkp_req_o.desc.burst_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_head_q <= 0;
      order_tail_q <= 0;
    end else begin
      if (aw_fire) begin
        order_slot_q[order_tail_q%ORDER_SLOTS] <= '{
            write: 1'b1,
            id: llc_ime_awid_i,
            line_addr: llc_ime_awaddr_i[ADDR_W-1:LINE_OFFSET_W]
        };
      end
      if (ar_fire) begin
        order_slot_q[(order_tail_q+32'(aw_fire))%ORDER_SLOTS] <= '{
            write: 1'b0,
            id: llc_ime_arid_i,
            line_addr: llc_ime_araddr_i[ADDR_W-1:LINE_OFFSET_W]
        };
      end
      order_tail_q <= order_tail_q + 32'(aw_fire) + 32'(ar_fire);
      if (burst_start) begin
        order_head_q <= order_head_q + 1;
      end
    end
  end

  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    order_tail_q - order_head_q <= ORDER_SLOTS);
  a_burst_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_start |-> order_tail_q != order_head_q);
  a_burst_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    burst_start && (order_tail_q != order_head_q)
        |-> fe_lkp_req_o.write == order_head.write && fe_lkp_req_o.id == order_head.id
            && fe_lkp_req_o.line_addr == order_head.line_addr);

  // one reservation per line request
  a_request_is_reservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fe_lkp_req_valid_o == (fe_trk_alloc_valid_o && trk_fe_alloc_ready_i));
  a_request_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fe_lkp_req_valid_o |-> fe_lkp_req_o.idx == trk_fe_alloc_idx_i);

  // expected AWLEN of each write burst in AW order
  logic [7:0] len_slot_q[LEN_SLOTS];
  int unsigned len_head_q;
  int unsigned len_tail_q;
  int unsigned w_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_head_q <= 0;
      len_tail_q <= 0;
      w_count_q  <= 0;
    end else begin
      if (aw_fire) begin
        len_slot_q[len_tail_q%LEN_SLOTS] <= llc_ime_awlen_i;
        len_tail_q <= len_tail_q + 1;
      end
      if (w_fire) begin
        if (llc_ime_wlast_i) begin
          len_head_q <= len_head_q + 1;
          w_count_q  <= 0;
        end else begin
          w_count_q <= w_count_q + 1;
        end
      end
    end
  end

  a_len_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) len_tail_q - len_head_q <= LEN_SLOTS);
  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire |-> len_tail_q != len_head_q);
  a_wlast_matches_awlen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_fire && (len_tail_q != len_head_q)
        |-> llc_ime_wlast_i == (w_count_q == 32'(len_slot_q[len_head_q%LEN_SLOTS])));

  // exactly BEATS internal beats per reserved write run, in reservation order
  trk_idx_t run_slot_q[RUN_SLOTS];
  int unsigned run_head_q;
  int unsigned run_tail_q;
  int unsigned wbeat_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_head_q <= 0;
      run_tail_q <= 0;
      wbeat_count_q <= 0;
    end else begin
      if (fe_lkp_req_valid_o && fe_lkp_req_o.write) begin
        run_slot_q[run_tail_q%RUN_SLOTS] <= fe_lkp_req_o.idx;
        run_tail_q <= run_tail_q + 1;
      end
      if (wbeat_fire) begin
        if (wbeat_count_q == BEATS - 1) begin
          run_head_q <= run_head_q + 1;
          wbeat_count_q <= 0;
        end else begin
          wbeat_count_q <= wbeat_count_q + 1;
        end
      end
    end
  end

  a_run_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_tail_q - run_head_q <= RUN_SLOTS);
  a_wbeat_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wbeat_fire |-> run_tail_q != run_head_q);
  a_wbeat_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wbeat_fire && (run_tail_q != run_head_q)
        |-> fe_trk_wbeat_o.idx == run_slot_q[run_head_q%RUN_SLOTS]
            && 32'(fe_trk_wbeat_o.beat) == wbeat_count_q);

  // R beats per read run, RLAST on the last beat of the burst
  read_run_t read_slot_q[READ_SLOTS];
  int unsigned read_head_q;
  int unsigned read_tail_q;
  int unsigned rbeat_count_q;
  int unsigned r_count_q;
  read_run_t read_head;

  assign read_head = read_slot_q[read_head_q%READ_SLOTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_head_q <= 0;
      read_tail_q <= 0;
      rbeat_count_q <= 0;
      r_count_q <= 0;
    end else begin
      if (rbeat_fire) begin
        if (rbeat_count_q == 0) begin
          read_slot_q[read_tail_q%READ_SLOTS] <= '{
              id: trk_fe_rbeat_i.id,
              beats_m1: trk_fe_rbeat_i.desc.beats_m1,
              burst_last: trk_fe_rbeat_i.desc.burst_last,
              error: trk_fe_rbeat_i.error
          };
          read_tail_q <= read_tail_q + 1;
        end
        rbeat_count_q <= (rbeat_count_q == BEATS - 1) ? 0 : rbeat_count_q + 1;
      end
      if (r_fire) begin
        if (r_count_q == 32'(read_head.beats_m1)) begin
          read_head_q <= read_head_q + 1;
          r_count_q   <= 0;
        end else begin
          r_count_q <= r_count_q + 1;
        end
      end
    end
  end

  a_rbeat_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rbeat_fire |-> 32'(trk_fe_rbeat_i.beat) == rbeat_count_q);
  a_read_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_tail_q - read_head_q <= READ_SLOTS);
  a_r_has_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |-> read_tail_q != read_head_q);
  a_r_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_fire && (read_tail_q != read_head_q)
        |-> ime_llc_rid_o == read_head.id
            && ime_llc_rlast_o == (read_head.burst_last && r_count_q == 32'(read_head.beats_m1))
            && ime_llc_rresp_o == (read_head.error ? AXI_RESP_SLVERR : AXI_RESP_OKAY)
            && (!read_head.error || ime_llc_rdata_o == '0));

  // never EXOKAY or DECERR
  a_b_resp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_fire |-> ime_llc_bresp_o inside {AXI_RESP_OKAY, AXI_RESP_SLVERR});

  // responses only for outstanding bursts of their ID
  localparam int unsigned IDS = 2 ** AXI_ID_W;
  int unsigned write_open_q[IDS];
  int unsigned read_open_q [IDS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned id = 0; id < IDS; id++) begin
        write_open_q[id] <= 0;
        read_open_q[id]  <= 0;
      end
    end else begin
      for (int unsigned id = 0; id < IDS; id++) begin
        write_open_q[id] <= write_open_q[id] + 32'(aw_fire && llc_ime_awid_i == axi_id_t'(id))
                          - 32'(b_fire && ime_llc_bid_o == axi_id_t'(id));
        read_open_q[id] <= read_open_q[id] + 32'(ar_fire && llc_ime_arid_i == axi_id_t'(id))
                         - 32'(r_fire && ime_llc_rlast_o && ime_llc_rid_o == axi_id_t'(id));
      end
    end
  end

  a_b_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_fire |-> write_open_q[ime_llc_bid_o] != 0);
  a_r_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_fire |-> read_open_q[ime_llc_rid_o] != 0);

endmodule

bind cie_axi_front cie_axi_front_checker u_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .llc_ime_awvalid_i   (llc_ime_awvalid_i),
    .ime_llc_awready_o   (ime_llc_awready_o),
    .llc_ime_awid_i      (llc_ime_awid_i),
    .llc_ime_awaddr_i    (llc_ime_awaddr_i),
    .llc_ime_awlen_i     (llc_ime_awlen_i),
    .llc_ime_awsize_i    (llc_ime_awsize_i),
    .llc_ime_awburst_i   (llc_ime_awburst_i),
    .llc_ime_wvalid_i    (llc_ime_wvalid_i),
    .ime_llc_wready_o    (ime_llc_wready_o),
    .llc_ime_wdata_i     (llc_ime_wdata_i),
    .llc_ime_wstrb_i     (llc_ime_wstrb_i),
    .llc_ime_wlast_i     (llc_ime_wlast_i),
    .ime_llc_bvalid_o    (ime_llc_bvalid_o),
    .llc_ime_bready_i    (llc_ime_bready_i),
    .ime_llc_bid_o       (ime_llc_bid_o),
    .ime_llc_bresp_o     (ime_llc_bresp_o),
    .llc_ime_arvalid_i   (llc_ime_arvalid_i),
    .ime_llc_arready_o   (ime_llc_arready_o),
    .llc_ime_arid_i      (llc_ime_arid_i),
    .llc_ime_araddr_i    (llc_ime_araddr_i),
    .llc_ime_arlen_i     (llc_ime_arlen_i),
    .llc_ime_arsize_i    (llc_ime_arsize_i),
    .llc_ime_arburst_i   (llc_ime_arburst_i),
    .ime_llc_rvalid_o    (ime_llc_rvalid_o),
    .llc_ime_rready_i    (llc_ime_rready_i),
    .ime_llc_rid_o       (ime_llc_rid_o),
    .ime_llc_rdata_o     (ime_llc_rdata_o),
    .ime_llc_rresp_o     (ime_llc_rresp_o),
    .ime_llc_rlast_o     (ime_llc_rlast_o),
    .trk_fe_alloc_ready_i(trk_fe_alloc_ready_i),
    .trk_fe_alloc_idx_i  (trk_fe_alloc_idx_i),
    .fe_trk_alloc_valid_o(fe_trk_alloc_valid_o),
    .fe_lkp_req_valid_o  (fe_lkp_req_valid_o),
    .fe_lkp_req_o        (fe_lkp_req_o),
    .fe_trk_wbeat_valid_o(fe_trk_wbeat_valid_o),
    .fe_trk_wbeat_o      (fe_trk_wbeat_o),
    .trk_fe_rbeat_valid_i(trk_fe_rbeat_valid_i),
    .trk_fe_rbeat_i      (trk_fe_rbeat_i),
    .fe_trk_rbeat_ready_o(fe_trk_rbeat_ready_o),
    .trk_fe_bline_valid_i(trk_fe_bline_valid_i),
    .trk_fe_bline_i      (trk_fe_bline_i),
    .fe_trk_bline_ready_o(fe_trk_bline_ready_o)
);
