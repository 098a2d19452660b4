// Memory port checker

// verilator lint_off SYNCASYNCNET
// The checker samples the reset synchronously to disable its properties.

module cie_mem_port_checker
  import cie_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             trk_mem_req_valid_i,
    input mem_req_t         trk_mem_req_i,
    input logic             mem_trk_req_ready_o,
    input logic             trk_mem_wbeat_valid_i,
    input logic             mem_trk_wbeat_ready_o,
    input logic             mem_trk_rbeat_valid_o,
    input mem_rbeat_t       mem_trk_rbeat_o,
    input logic             mem_trk_bresp_valid_o,
    input mem_bresp_t       mem_trk_bresp_o,
    input logic             mde_mem_req_valid_i,
    input mem_req_t         mde_mem_req_i,
    input logic             mem_mde_req_ready_o,
    input logic             mde_mem_wbeat_valid_i,
    input logic             mem_mde_wbeat_ready_o,
    input logic             mem_mde_rbeat_valid_o,
    input mem_rbeat_t       mem_mde_rbeat_o,
    input logic             mem_mde_bresp_valid_o,
    input mem_bresp_t       mem_mde_bresp_o,
    input logic             ime_mem_awvalid_o,
    input logic             mem_ime_awready_i,
    input mem_id_t          ime_mem_awid_o,
    input addr_t            ime_mem_awaddr_o,
    input logic       [7:0] ime_mem_awlen_o,
    input logic       [2:0] ime_mem_awsize_o,
    input logic       [1:0] ime_mem_awburst_o,
    input logic             ime_mem_wvalid_o,
    input logic             mem_ime_wready_i,
    input data_t            ime_mem_wdata_o,
    input strb_t            ime_mem_wstrb_o,
    input logic             ime_mem_wlast_o,
    input logic             mem_ime_bvalid_i,
    input logic             ime_mem_bready_o,
    input mem_id_t          mem_ime_bid_i,
    input logic       [1:0] mem_ime_bresp_i,
    input logic             ime_mem_arvalid_o,
    input logic             mem_ime_arready_i,
    input mem_id_t          ime_mem_arid_o,
    input addr_t            ime_mem_araddr_o,
    input logic       [7:0] ime_mem_arlen_o,
    input logic       [2:0] ime_mem_arsize_o,
    input logic       [1:0] ime_mem_arburst_o,
    input logic             mem_ime_rvalid_i,
    input logic             ime_mem_rready_o,
    input mem_id_t          mem_ime_rid_i,
    input data_t            mem_ime_rdata_i,
    input logic       [1:0] mem_ime_rresp_i,
    input logic             mem_ime_rlast_i
);

  // Simulation starts flops at random values and an asynchronous reset held from
  // time zero takes effect only at the first edge, so reset checks start one edge in.
  bit reset_held_q = 1'b0;

  always @(posedge clk_i) begin
    reset_held_q <= !rst_ni;
  end

  localparam int unsigned MEM_IDS = 2 ** MEM_ID_W;
  localparam int unsigned OUTSTANDING_W = 16;

  logic aw_fire;
  logic ar_fire;
  logic w_fire;
  logic r_fire;
  logic b_fire;
  int unsigned w_beats_q;
  logic [OUTSTANDING_W-1:0] reads_q[MEM_IDS];
  logic [OUTSTANDING_W-1:0] writes_q[MEM_IDS];
  int unsigned r_beats_q[MEM_IDS];
  int unsigned r_beat;
  logic r_error;
  logic b_error;
  logic r_meta;
  logic b_meta;
  logic r_trk;
  logic b_trk;
  logic trk_write_fire;
  logic mde_write_fire;
  logic trk_w_fire;
  logic mde_w_fire;
  int unsigned client_beats_q;

  // client of every accepted write in order, 1 for the metadata engine
  bit write_client_q[$];

  assign aw_fire = ime_mem_awvalid_o && mem_ime_awready_i;
  assign ar_fire = ime_mem_arvalid_o && mem_ime_arready_i;
  assign w_fire = ime_mem_wvalid_o && mem_ime_wready_i;
  assign r_fire = mem_ime_rvalid_i && ime_mem_rready_o;
  assign b_fire = mem_ime_bvalid_i && ime_mem_bready_o;
  assign r_beat = r_beats_q[mem_ime_rid_i];
  assign r_error = mem_ime_rresp_i inside {AXI_RESP_SLVERR, AXI_RESP_DECERR};
  assign b_error = mem_ime_bresp_i inside {AXI_RESP_SLVERR, AXI_RESP_DECERR};
  assign r_meta = mem_ime_rid_i[MEM_ID_W-1-:2] inside {MEM_CLASS_TAG, MEM_CLASS_META};
  assign b_meta = mem_ime_bid_i[MEM_ID_W-1-:2] inside {MEM_CLASS_TAG, MEM_CLASS_META};
  assign r_trk = mem_ime_rid_i[MEM_ID_W-1-:2] inside {MEM_CLASS_DATA, MEM_CLASS_REENC};
  assign b_trk = mem_ime_bid_i[MEM_ID_W-1-:2] inside {MEM_CLASS_DATA, MEM_CLASS_REENC};
  assign trk_write_fire = trk_mem_req_valid_i && mem_trk_req_ready_o && trk_mem_req_i.write;
  assign mde_write_fire = mde_mem_req_valid_i && mem_mde_req_ready_o && mde_mem_req_i.write;
  assign trk_w_fire = trk_mem_wbeat_valid_i && mem_trk_wbeat_ready_o;
  assign mde_w_fire = mde_mem_wbeat_valid_i && mem_mde_wbeat_ready_o;

  // follow the clients' writes in acceptance order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_client_q.delete();
      client_beats_q <= 0;
    end else begin
      if ((trk_w_fire || mde_w_fire) && (write_client_q.size() != 0)) begin
        if (client_beats_q == BEATS - 1) begin
          void'(write_client_q.pop_front());
          client_beats_q <= 0;
        end else begin
          client_beats_q <= client_beats_q + 1;
        end
      end
      if (mde_write_fire) begin
        write_client_q.push_back(1'b1);
      end else if (trk_write_fire) begin
        write_client_q.push_back(1'b0);
      end
    end
  end

  // count write beats and outstanding bursts per ID
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beats_q <= 0;
      for (int i = 0; i < MEM_IDS; i++) begin
        r_beats_q[i] <= 0;
        reads_q[i]   <= '0;
        writes_q[i]  <= '0;
      end
    end else begin
      if (w_fire) begin
        w_beats_q <= ime_mem_wlast_o ? 0 : w_beats_q + 1;
      end
      if (r_fire) begin
        r_beats_q[mem_ime_rid_i] <= mem_ime_rlast_i ? 0 : r_beat + 1;
      end
      if (ar_fire && !(r_fire && mem_ime_rlast_i && (mem_ime_rid_i == ime_mem_arid_o))) begin
        reads_q[ime_mem_arid_o] <= reads_q[ime_mem_arid_o] + 1'b1;
      end
      if (r_fire && mem_ime_rlast_i && !(ar_fire && (mem_ime_rid_i == ime_mem_arid_o))) begin
        reads_q[mem_ime_rid_i] <= reads_q[mem_ime_rid_i] - 1'b1;
      end
      if (aw_fire && !(b_fire && (mem_ime_bid_i == ime_mem_awid_o))) begin
        writes_q[ime_mem_awid_o] <= writes_q[ime_mem_awid_o] + 1'b1;
      end
      if (b_fire && !(aw_fire && (mem_ime_bid_i == ime_mem_awid_o))) begin
        writes_q[mem_ime_bid_i] <= writes_q[mem_ime_bid_i] - 1'b1;
      end
    end
  end

  // nothing valid or ready in reset
  assert property (@(posedge clk_i) !rst_ni && reset_held_q |-> !ime_mem_awvalid_o && !ime_mem_arvalid_o
      && !ime_mem_wvalid_o && !ime_mem_rready_o && !ime_mem_bready_o);

  assert property (@(posedge clk_i) !rst_ni && reset_held_q |-> !mem_trk_req_ready_o && !mem_trk_wbeat_ready_o
      && !mem_trk_rbeat_valid_o && !mem_trk_bresp_valid_o);

  assert property (@(posedge clk_i) !rst_ni && reset_held_q |-> !mem_mde_req_ready_o && !mem_mde_wbeat_ready_o
      && !mem_mde_rbeat_valid_o && !mem_mde_bresp_valid_o);

  // responses always accepted after reset
  assert property (@(posedge clk_i) rst_ni && $past(
      rst_ni
  ) |-> ime_mem_rready_o && ime_mem_bready_o);

  // valid held until ready with a stable payload
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ime_mem_awvalid_o && !mem_ime_awready_i |=> ime_mem_awvalid_o
        && $stable(
      {ime_mem_awid_o, ime_mem_awaddr_o, ime_mem_awlen_o, ime_mem_awsize_o, ime_mem_awburst_o}
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ime_mem_arvalid_o && !mem_ime_arready_i |=> ime_mem_arvalid_o
        && $stable(
      {ime_mem_arid_o, ime_mem_araddr_o, ime_mem_arlen_o, ime_mem_arsize_o, ime_mem_arburst_o}
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ime_mem_wvalid_o && !mem_ime_wready_i |=> ime_mem_wvalid_o
        && $stable(
      {ime_mem_wdata_o, ime_mem_wstrb_o, ime_mem_wlast_o}
  ));

  // every access is one full line
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ime_mem_awvalid_o |-> (ime_mem_awaddr_o[LINE_OFFSET_W-1:0] == '0)
        && (ime_mem_awlen_o == 8'(BEATS - 1)) && (ime_mem_awsize_o == 3'(BEAT_SIZE))
        && (ime_mem_awburst_o == AXI_BURST_INCR));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ime_mem_arvalid_o |-> (ime_mem_araddr_o[LINE_OFFSET_W-1:0] == '0)
        && (ime_mem_arlen_o == 8'(BEATS - 1)) && (ime_mem_arsize_o == 3'(BEAT_SIZE))
        && (ime_mem_arburst_o == AXI_BURST_INCR));

  // WLAST on every BEATS-th beat
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ime_mem_wvalid_o |-> ime_mem_wlast_o == (w_beats_q == BEATS - 1));

  // no response for an ID with nothing outstanding
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |-> reads_q[mem_ime_rid_i] != '0);

  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> writes_q[mem_ime_bid_i] != '0);

  // data and re-encryption class returns reach the tracker next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_fire && r_trk |=> mem_trk_rbeat_valid_o
        && (mem_trk_rbeat_o.id == $past(
      mem_ime_rid_i
  )) && (mem_trk_rbeat_o.data == $past(
      mem_ime_rdata_i
  )) && (mem_trk_rbeat_o.error == $past(
      r_error
  )) && (32'(mem_trk_rbeat_o.beat) == $past(
      r_beat
  )));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_fire && b_trk |=> mem_trk_bresp_valid_o
        && (mem_trk_bresp_o.id == $past(
      mem_ime_bid_i
  )) && (mem_trk_bresp_o.error == $past(
      b_error
  )));

  // nothing reaches the tracker without a data or re-encryption class return
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_trk_rbeat_valid_o |-> $past(
      r_fire && r_trk
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_trk_bresp_valid_o |-> $past(
      b_fire && b_trk
  ));

  // metadata class returns reach the metadata engine next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_fire && r_meta |=> mem_mde_rbeat_valid_o && !mem_trk_rbeat_valid_o
        && (mem_mde_rbeat_o.id == $past(
      mem_ime_rid_i
  )) && (mem_mde_rbeat_o.data == $past(
      mem_ime_rdata_i
  )) && (mem_mde_rbeat_o.error == $past(
      r_error
  )) && (32'(mem_mde_rbeat_o.beat) == $past(
      r_beat
  )));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_fire && b_meta |=> mem_mde_bresp_valid_o && !mem_trk_bresp_valid_o
        && (mem_mde_bresp_o.id == $past(
      mem_ime_bid_i
  )) && (mem_mde_bresp_o.error == $past(
      b_error
  )));

  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_mde_rbeat_valid_o |-> $past(
      r_fire && r_meta
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_mde_bresp_valid_o |-> $past(
      b_fire && b_meta
  ));

  // metadata requests win over data requests of the same direction
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mde_mem_req_valid_i && trk_mem_req_valid_i
        && (mde_mem_req_i.write == trk_mem_req_i.write) |-> !mem_trk_req_ready_o);

  // the metadata engine uses its own ID classes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mde_mem_req_valid_i |-> mde_mem_req_i.id[MEM_ID_W-1-:2] inside {MEM_CLASS_TAG, MEM_CLASS_META});

  // W beats are taken from the client of the oldest write still owed beats
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(trk_w_fire && mde_w_fire));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_w_fire || mde_w_fire |-> (write_client_q.size() != 0)
        && (write_client_q[0] == mde_w_fire));

  // metadata inputs follow valid/ready
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mde_mem_req_valid_i && !mem_mde_req_ready_o |=> mde_mem_req_valid_i && $stable(
      mde_mem_req_i
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mde_mem_wbeat_valid_i && !mem_mde_wbeat_ready_o |=> mde_mem_wbeat_valid_i);

  // tracker inputs follow valid/ready
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_mem_req_valid_i && !mem_trk_req_ready_o |=> trk_mem_req_valid_i && $stable(
      trk_mem_req_i
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trk_mem_wbeat_valid_i && !mem_trk_wbeat_ready_o |=> trk_mem_wbeat_valid_i);

endmodule

bind cie_mem_port cie_mem_port_checker u_mem_port_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .trk_mem_req_valid_i  (trk_mem_req_valid_i),
    .trk_mem_req_i        (trk_mem_req_i),
    .mem_trk_req_ready_o  (mem_trk_req_ready_o),
    .trk_mem_wbeat_valid_i(trk_mem_wbeat_valid_i),
    .mem_trk_wbeat_ready_o(mem_trk_wbeat_ready_o),
    .mem_trk_rbeat_valid_o(mem_trk_rbeat_valid_o),
    .mem_trk_rbeat_o      (mem_trk_rbeat_o),
    .mem_trk_bresp_valid_o(mem_trk_bresp_valid_o),
    .mem_trk_bresp_o      (mem_trk_bresp_o),
    .mde_mem_req_valid_i  (mde_mem_req_valid_i),
    .mde_mem_req_i        (mde_mem_req_i),
    .mem_mde_req_ready_o  (mem_mde_req_ready_o),
    .mde_mem_wbeat_valid_i(mde_mem_wbeat_valid_i),
    .mem_mde_wbeat_ready_o(mem_mde_wbeat_ready_o),
    .mem_mde_rbeat_valid_o(mem_mde_rbeat_valid_o),
    .mem_mde_rbeat_o      (mem_mde_rbeat_o),
    .mem_mde_bresp_valid_o(mem_mde_bresp_valid_o),
    .mem_mde_bresp_o      (mem_mde_bresp_o),
    .ime_mem_awvalid_o    (ime_mem_awvalid_o),
    .mem_ime_awready_i    (mem_ime_awready_i),
    .ime_mem_awid_o       (ime_mem_awid_o),
    .ime_mem_awaddr_o     (ime_mem_awaddr_o),
    .ime_mem_awlen_o      (ime_mem_awlen_o),
    .ime_mem_awsize_o     (ime_mem_awsize_o),
    .ime_mem_awburst_o    (ime_mem_awburst_o),
    .ime_mem_wvalid_o     (ime_mem_wvalid_o),
    .mem_ime_wready_i     (mem_ime_wready_i),
    .ime_mem_wdata_o      (ime_mem_wdata_o),
    .ime_mem_wstrb_o      (ime_mem_wstrb_o),
    .ime_mem_wlast_o      (ime_mem_wlast_o),
    .mem_ime_bvalid_i     (mem_ime_bvalid_i),
    .ime_mem_bready_o     (ime_mem_bready_o),
    .mem_ime_bid_i        (mem_ime_bid_i),
    .mem_ime_bresp_i      (mem_ime_bresp_i),
    .ime_mem_arvalid_o    (ime_mem_arvalid_o),
    .mem_ime_arready_i    (mem_ime_arready_i),
    .ime_mem_arid_o       (ime_mem_arid_o),
    .ime_mem_araddr_o     (ime_mem_araddr_o),
    .ime_mem_arlen_o      (ime_mem_arlen_o),
    .ime_mem_arsize_o     (ime_mem_arsize_o),
    .ime_mem_arburst_o    (ime_mem_arburst_o),
    .mem_ime_rvalid_i     (mem_ime_rvalid_i),
    .ime_mem_rready_o     (ime_mem_rready_o),
    .mem_ime_rid_i        (mem_ime_rid_i),
    .mem_ime_rdata_i      (mem_ime_rdata_i),
    .mem_ime_rresp_i      (mem_ime_rresp_i),
    .mem_ime_rlast_i      (mem_ime_rlast_i)
);
