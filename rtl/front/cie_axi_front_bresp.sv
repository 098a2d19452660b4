// Write response merging

module cie_axi_front_bresp
  import cie_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // write completions from the tracker
    input  logic       trk_fe_bline_valid_i,
    input  trk_bline_t trk_fe_bline_i,
    output logic       fe_trk_bline_ready_o,

    // LLC write response
    output logic          ime_llc_bvalid_o,
    input  logic          llc_ime_bready_i,
    output axi_id_t       ime_llc_bid_o,
    output logic    [1:0] ime_llc_bresp_o
);

  localparam int unsigned IDS = 2 ** AXI_ID_W;
  localparam int unsigned QUEUE_DEPTH = 2;

  typedef struct packed {
    axi_id_t   id;
    axi_resp_e resp;
  } write_resp_t;

  logic [IDS-1:0] error_q;
  logic line_fire;
  logic resp_push;
  logic burst_error;
  write_resp_t write_resp;
  write_resp_t queue_out;

  assign line_fire   = trk_fe_bline_valid_i && fe_trk_bline_ready_o;
  assign resp_push   = trk_fe_bline_valid_i && trk_fe_bline_i.burst_last;
  assign burst_error = error_q[trk_fe_bline_i.id] || trk_fe_bline_i.error;

  // accumulate line errors per ID until the burst's last line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else if (line_fire) begin
      error_q[trk_fe_bline_i.id] <= burst_error && !trk_fe_bline_i.burst_last;
    end
  end

  assign write_resp.id   = trk_fe_bline_i.id;
  assign write_resp.resp = burst_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;

  // one B per burst
  cie_fifo #(
      .WIDTH($bits(write_resp_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_resp_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (resp_push),
      .in_ready_o (fe_trk_bline_ready_o),
      .in_data_i  (write_resp),
      .out_valid_o(ime_llc_bvalid_o),
      .out_ready_i(llc_ime_bready_i),
      .out_data_o (queue_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy is not needed, in_ready_o already gives room
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign ime_llc_bid_o   = queue_out.id;
  assign ime_llc_bresp_o = queue_out.resp;

endmodule
