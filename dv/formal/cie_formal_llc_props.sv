// Burst properties at the LLC port

module cie_formal_llc_props
  import cie_pkg::*;
#(
    parameter int unsigned BURST_SLOTS = 32,
    parameter int unsigned PROGRESS_BOUND = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // LLC write address, data and response
    input logic          llc_ime_awvalid_i,
    input logic          ime_llc_awready_o,
    input axi_id_t       llc_ime_awid_i,
    input addr_t         llc_ime_awaddr_i,
    input logic    [7:0] llc_ime_awlen_i,
    input logic    [2:0] llc_ime_awsize_i,
    input logic    [1:0] llc_ime_awburst_i,
    input logic          llc_ime_wvalid_i,
    input logic          ime_llc_wready_o,
    input logic          llc_ime_wlast_i,
    input logic          ime_llc_bvalid_o,
    input logic          llc_ime_bready_i,
    input axi_id_t       ime_llc_bid_o,
    input logic    [1:0] ime_llc_bresp_o,

    // LLC read address and data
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

    // Bypass lines of the formal memory, whose data names the line and chunk
    // of every beat. Simulation ties data_check_i low.
    input logic       data_check_i,
    input logic [3:0] bypass_line_i
);

  localparam int unsigned AGE_W = $clog2(PROGRESS_BOUND + 2);

  typedef logic [BURST_SLOTS-1:0] slot_vec_t;
  typedef slot_vec_t [BURST_SLOTS-1:0] slot_mat_t;

  typedef struct packed {
    axi_id_t id;
    logic [11:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic error;
  } burst_t;

  // error bursts of the LLC port rules
  function automatic logic burst_error(logic [11:0] addr, logic [7:0] len, logic [2:0] size,
                                       logic [1:0] burst);
    logic wrap_len;
    logic aligned;
    wrap_len = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
    aligned  = ((addr & ((12'd1 << size) - 12'd1)) == 12'd0);
    return (burst == AXI_BURST_FIXED) || (burst == AXI_BURST_RESERVED)
        || (32'(size) > BEAT_SIZE) || ((burst == AXI_BURST_WRAP) && (!wrap_len || !aligned));
  endfunction

  // low address bits of beat n of a burst
  function automatic logic [11:0] beat_addr(burst_t b, logic [7:0] beat);
    logic [11:0] bytes;
    logic [11:0] total;
    logic [11:0] lower;
    bytes = 12'd1 << b.size;
    if (b.burst == AXI_BURST_WRAP) begin
      total = 12'(b.len + 8'd1) << b.size;
      lower = b.addr & ~(total - 12'd1);
      return lower | ((b.addr - lower + 12'(beat) * bytes) & (total - 12'd1));
    end else if (beat == 8'd0) begin
      return b.addr;
    end else begin
      return (b.addr & ~(bytes - 12'd1)) + 12'(beat) * bytes;
    end
  endfunction

  // slots accepted before a slot, a column of the age matrix
  function automatic slot_vec_t earlier_of(slot_mat_t younger, int unsigned slot);
    slot_vec_t earlier;
    for (int unsigned other = 0; other < BURST_SLOTS; other++) begin
      earlier[other] = younger[other][slot];
    end
    return earlier;
  endfunction

  function automatic slot_vec_t first_free(slot_vec_t open);
    slot_vec_t free;
    free = ~open;
    return free & (~free + slot_vec_t'(1));
  endfunction

  // read and write bursts in acceptance order
  slot_vec_t rd_open_q;
  slot_vec_t wr_open_q;
  slot_vec_t wr_wdone_q;
  burst_t [BURST_SLOTS-1:0] rd_burst_q;
  burst_t [BURST_SLOTS-1:0] wr_burst_q;
  logic [BURST_SLOTS-1:0][7:0] rd_beat_q;
  logic [BURST_SLOTS-1:0][AGE_W-1:0] rd_age_q;
  logic [BURST_SLOTS-1:0][AGE_W-1:0] wr_age_q;
  slot_mat_t rd_younger_q;
  slot_mat_t wr_younger_q;

  logic ar_take;
  logic aw_take;
  logic w_take;
  logic r_take;
  logic b_take;
  slot_vec_t rd_new;
  slot_vec_t wr_new;
  slot_vec_t rhead;
  slot_vec_t bhead;
  slot_vec_t whead;
  burst_t rhead_burst;
  logic [7:0] rhead_beat;
  logic bhead_error;
  logic bhead_wdone;
  logic [11:0] raddr;

  assign ar_take = llc_ime_arvalid_i && ime_llc_arready_o;
  assign aw_take = llc_ime_awvalid_i && ime_llc_awready_o;
  assign w_take  = llc_ime_wvalid_i && ime_llc_wready_o;
  assign r_take  = ime_llc_rvalid_o && llc_ime_rready_i;
  assign b_take  = ime_llc_bvalid_o && llc_ime_bready_i;
  assign rd_new  = first_free(rd_open_q);
  assign wr_new  = first_free(wr_open_q);

  // oldest open burst of the answered ID, and the oldest still taking W beats
  always_comb begin
    slot_vec_t rd_same;
    slot_vec_t wr_same;
    rd_same = '0;
    wr_same = '0;
    for (int unsigned slot = 0; slot < BURST_SLOTS; slot++) begin
      rd_same[slot] = rd_open_q[slot] && (rd_burst_q[slot].id == ime_llc_rid_o);
      wr_same[slot] = wr_open_q[slot] && (wr_burst_q[slot].id == ime_llc_bid_o);
    end
    rhead = '0;
    bhead = '0;
    whead = '0;
    rhead_burst = '0;
    rhead_beat = '0;
    bhead_error = 1'b0;
    bhead_wdone = 1'b0;
    for (int unsigned slot = 0; slot < BURST_SLOTS; slot++) begin
      if (rd_same[slot] && !(|(earlier_of(rd_younger_q, slot) & rd_same))) begin
        rhead[slot] = 1'b1;
        rhead_burst = rd_burst_q[slot];
        rhead_beat  = rd_beat_q[slot];
      end
      if (wr_same[slot] && !(|(earlier_of(wr_younger_q, slot) & wr_same))) begin
        bhead[slot] = 1'b1;
        bhead_error = wr_burst_q[slot].error;
        bhead_wdone = wr_wdone_q[slot];
      end
      if (wr_open_q[slot] && !wr_wdone_q[slot] && !(|(earlier_of(
              wr_younger_q, slot
          ) & wr_open_q & ~wr_wdone_q))) begin
        whead[slot] = 1'b1;
      end
    end
  end

  assign raddr = beat_addr(rhead_burst, rhead_beat);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_open_q <= '0;
      wr_open_q <= '0;
      wr_wdone_q <= '0;
      rd_age_q <= '0;
      wr_age_q <= '0;
      rd_younger_q <= '0;
      wr_younger_q <= '0;
    end else begin
      // age open bursts
      for (int unsigned slot = 0; slot < BURST_SLOTS; slot++) begin
        if (rd_open_q[slot] && (rd_age_q[slot] != AGE_W'(PROGRESS_BOUND + 1))) begin
          rd_age_q[slot] <= rd_age_q[slot] + AGE_W'(1);
        end
        if (wr_open_q[slot] && (wr_age_q[slot] != AGE_W'(PROGRESS_BOUND + 1))) begin
          wr_age_q[slot] <= wr_age_q[slot] + AGE_W'(1);
        end
      end

      // close at RLAST and B, count beats
      for (int unsigned slot = 0; slot < BURST_SLOTS; slot++) begin
        if (r_take && rhead[slot]) begin
          rd_beat_q[slot] <= rd_beat_q[slot] + 8'd1;
          if (ime_llc_rlast_o) begin
            rd_open_q[slot] <= 1'b0;
          end
        end
        if (b_take && bhead[slot]) begin
          wr_open_q[slot] <= 1'b0;
        end
        if (w_take && llc_ime_wlast_i && whead[slot]) begin
          wr_wdone_q[slot] <= 1'b1;
        end
      end

      // open accepted bursts behind every open one
      for (int unsigned slot = 0; slot < BURST_SLOTS; slot++) begin
        if (ar_take && rd_new[slot]) begin
          rd_open_q[slot] <= 1'b1;
          rd_age_q[slot] <= '0;
          rd_beat_q[slot] <= '0;
          rd_younger_q[slot] <= '0;
        end
        if (ar_take) begin
          for (int unsigned other = 0; other < BURST_SLOTS; other++) begin
            if (rd_new[other]) begin
              rd_younger_q[slot][other] <= rd_open_q[slot];
            end
          end
        end
        if (aw_take && wr_new[slot]) begin
          wr_open_q[slot] <= 1'b1;
          wr_wdone_q[slot] <= 1'b0;
          wr_age_q[slot] <= '0;
          wr_younger_q[slot] <= '0;
        end
        if (aw_take) begin
          for (int unsigned other = 0; other < BURST_SLOTS; other++) begin
            if (wr_new[other]) begin
              wr_younger_q[slot][other] <= wr_open_q[slot];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < BURST_SLOTS; slot++) begin
      if (ar_take && rd_new[slot]) begin
        rd_burst_q[slot] <= '{
            id: llc_ime_arid_i,
            addr: llc_ime_araddr_i[11:0],
            len: llc_ime_arlen_i,
            size: llc_ime_arsize_i,
            burst: llc_ime_arburst_i,
            error:
            burst_error
            (
                llc_ime_araddr_i[11:0], llc_ime_arlen_i, llc_ime_arsize_i, llc_ime_arburst_i
            )
        };
      end
      if (aw_take && wr_new[slot]) begin
        wr_burst_q[slot] <= '{
            id: llc_ime_awid_i,
            addr: llc_ime_awaddr_i[11:0],
            len: llc_ime_awlen_i,
            size: llc_ime_awsize_i,
            burst: llc_ime_awburst_i,
            error:
            burst_error
            (
                llc_ime_awaddr_i[11:0], llc_ime_awlen_i, llc_ime_awsize_i, llc_ime_awburst_i
            )
        };
      end
    end
  end

  // property terms
  logic order_ok;
  logic once_ok;
  logic room_ok;
  logic progress_ok;

  assign order_ok = (!r_take || (rhead_burst.error ? (ime_llc_rresp_o == AXI_RESP_SLVERR)
      : (!data_check_i || (ime_llc_rresp_o != AXI_RESP_OKAY) || !bypass_line_i[raddr[7:6]]
      || (ime_llc_rdata_o == DATA_W'({raddr[7:6], raddr[5:4]})))))
      && (!b_take || !bhead_error || (ime_llc_bresp_o == AXI_RESP_SLVERR));
  assign once_ok = (!r_take || ((|rhead) && (ime_llc_rlast_o == (rhead_beat == rhead_burst.len))))
      && (!b_take || ((|bhead) && bhead_wdone));
  assign room_ok = (!ar_take || (|rd_new)) && (!aw_take || (|wr_new));

  always_comb begin
    progress_ok = 1'b1;
    for (int unsigned slot = 0; slot < BURST_SLOTS; slot++) begin
      if ((rd_open_q[slot] && (rd_age_q[slot] > AGE_W'(PROGRESS_BOUND)))
          || (wr_open_q[slot] && (wr_age_q[slot] > AGE_W'(PROGRESS_BOUND)))) begin
        progress_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
`ifdef FV_ORDER
      assert (order_ok);
`endif
`ifdef FV_ONCE
      assert (once_ok && room_ok);
`endif
    end
  end
`else
  // each ID's bursts answered in acceptance order, error bursts with SLVERR
  p_llc_order_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_take && rhead_burst.error |-> ime_llc_rresp_o == AXI_RESP_SLVERR);
  p_llc_order_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_take && bhead_error |-> ime_llc_bresp_o == AXI_RESP_SLVERR);

  // one R beat per burst beat with RLAST on the last, one B after the last W beat
  p_llc_once_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_take |-> (|rhead) && (ime_llc_rlast_o == (rhead_beat == rhead_burst.len)));
  p_llc_once_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_take |-> (|bhead) && bhead_wdone);
  p_llc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) room_ok);

  // every burst answered within the bound
  p_llc_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) progress_ok);
`endif

endmodule

`ifndef FORMAL
bind cie_axi_front cie_formal_llc_props #(
    .BURST_SLOTS(cie_pkg::TRACKERS + 24),
    .PROGRESS_BOUND(cie_pkc_pkg::CTR_REQUEST_BOUND)
) u_formal_llc_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .llc_ime_awvalid_i(llc_ime_awvalid_i),
    .ime_llc_awready_o(ime_llc_awready_o),
    .llc_ime_awid_i   (llc_ime_awid_i),
    .llc_ime_awaddr_i (llc_ime_awaddr_i),
    .llc_ime_awlen_i  (llc_ime_awlen_i),
    .llc_ime_awsize_i (llc_ime_awsize_i),
    .llc_ime_awburst_i(llc_ime_awburst_i),
    .llc_ime_wvalid_i (llc_ime_wvalid_i),
    .ime_llc_wready_o (ime_llc_wready_o),
    .llc_ime_wlast_i  (llc_ime_wlast_i),
    .ime_llc_bvalid_o (ime_llc_bvalid_o),
    .llc_ime_bready_i (llc_ime_bready_i),
    .ime_llc_bid_o    (ime_llc_bid_o),
    .ime_llc_bresp_o  (ime_llc_bresp_o),
    .llc_ime_arvalid_i(llc_ime_arvalid_i),
    .ime_llc_arready_o(ime_llc_arready_o),
    .llc_ime_arid_i   (llc_ime_arid_i),
    .llc_ime_araddr_i (llc_ime_araddr_i),
    .llc_ime_arlen_i  (llc_ime_arlen_i),
    .llc_ime_arsize_i (llc_ime_arsize_i),
    .llc_ime_arburst_i(llc_ime_arburst_i),
    .ime_llc_rvalid_o (ime_llc_rvalid_o),
    .llc_ime_rready_i (llc_ime_rready_i),
    .ime_llc_rid_o    (ime_llc_rid_o),
    .ime_llc_rdata_o  (ime_llc_rdata_o),
    .ime_llc_rresp_o  (ime_llc_rresp_o),
    .ime_llc_rlast_o  (ime_llc_rlast_o),
    .data_check_i     (1'b0),
    .bypass_line_i    ('0)
);
`endif
