// Read data scattering

module cie_axi_front_rdata
  import cie_pkg::*;
  import cie_axi_front_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // read data from the tracker
    input  logic       trk_fe_rbeat_valid_i,
    input  trk_rbeat_t trk_fe_rbeat_i,
    output logic       fe_trk_rbeat_ready_o,

    // LLC read data
    output logic          ime_llc_rvalid_o,
    input  logic          llc_ime_rready_i,
    output axi_id_t       ime_llc_rid_o,
    output data_t         ime_llc_rdata_o,
    output logic    [1:0] ime_llc_rresp_o,
    output logic          ime_llc_rlast_o,

    // last R beat of a run taken by the LLC
    output logic fe_trk_rrun_done_o
);

  localparam int unsigned RECEIVED_W = BEAT_IDX_W + 1;
  localparam logic [RECEIVED_W-1:0] ALL_RECEIVED = RECEIVED_W'(BEATS);
  localparam int unsigned QUEUE_DEPTH = 2;

  typedef struct packed {
    axi_id_t id;
    data_t data;
    axi_resp_e resp;
    logic last;
    logic run_last;
  } read_beat_t;

  typedef struct packed {
    line_offset_t offset;
    line_offset_t wrap_mask;
    logic [2:0] size;
    line_offset_t beats_m1;
    logic burst_last;
  } read_run_t;

  data_t line_q[BEATS];
  logic [RECEIVED_W-1:0] received_q;
  logic done_q;
  line_offset_t beat_q;
  read_run_t run_q;
  axi_id_t id_q;
  logic error_q;

  beat_idx_t chunk;
  logic available;
  logic beat_last;
  logic push;
  logic queue_ready;
  logic fill;
  logic fill_mid;
  logic forward;
  logic forward_start;
  beat_idx_t start_chunk;
  logic start_last;
  logic push_mid;
  logic push_start;
  logic start;
  beat_idx_t fill_slot;
  read_beat_t read_beat;
  logic read_beat_error;
  data_t read_beat_data;
  read_beat_t queue_out;

  // Take the next R beat from the line buffer, or straight from the tracker
  // in the cycle its internal beat arrives. A line's first beat is forwarded
  // only once every R beat of the previous line has been pushed, so that the
  // tracker handshake never depends on the push.
  assign chunk = offset_chunk(run_beat_offset(run_q.offset, run_q.wrap_mask, run_q.size, beat_q));
  assign fill_mid = trk_fe_rbeat_valid_i && (received_q != ALL_RECEIVED);
  assign forward = fill_mid && (RECEIVED_W'(chunk) == received_q) && (fill_slot == chunk);
  assign available = (RECEIVED_W'(chunk) < received_q) || forward;
  assign beat_last = (beat_q == run_q.beats_m1);
  assign push_mid = !done_q && available && queue_ready;

  assign start_chunk = offset_chunk(trk_fe_rbeat_i.desc.offset);
  assign forward_start = trk_fe_rbeat_valid_i && (received_q == ALL_RECEIVED) && done_q &&
                         (start_chunk == fill_slot);
  assign start_last = (trk_fe_rbeat_i.desc.beats_m1 == '0);
  assign push_start = forward_start && queue_ready;
  assign push = push_mid || push_start;

  // The next line may start while the last R beat of this one is pushed, because the line buffer
  // is read before it is overwritten.
  assign fe_trk_rbeat_ready_o = rst_ni && ((received_q != ALL_RECEIVED) || done_q
                                           || (push_mid && beat_last));
  assign fill = trk_fe_rbeat_valid_i && fe_trk_rbeat_ready_o;
  assign start = fill && (received_q == ALL_RECEIVED);
  assign fill_slot = trk_fe_rbeat_i.beat;

  // store internal beats of the current line
  for (genvar slot = 0; slot < BEATS; slot++) begin : g_line
    always_ff @(posedge clk_i) begin
      if (fill && (fill_slot == beat_idx_t'(slot))) begin
        line_q[slot] <= trk_fe_rbeat_i.data;
      end
    end
  end

  // count received beats and pushed R beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      received_q <= ALL_RECEIVED;
      done_q <= 1'b1;
      beat_q <= '0;
    end else begin
      if (start) begin
        received_q <= RECEIVED_W'(1);
        done_q <= push_start && start_last;
        beat_q <= push_start ? line_offset_t'(1) : '0;
      end else begin
        if (fill) begin
          received_q <= received_q + 1'b1;
        end
        if (push) begin
          beat_q <= beat_q + 1'b1;
          done_q <= beat_last;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      run_q.offset <= trk_fe_rbeat_i.desc.offset;
      run_q.wrap_mask <= trk_fe_rbeat_i.desc.wrap_mask;
      run_q.size <= trk_fe_rbeat_i.desc.size;
      run_q.beats_m1 <= trk_fe_rbeat_i.desc.beats_m1;
      run_q.burst_last <= trk_fe_rbeat_i.desc.burst_last;
      id_q <= trk_fe_rbeat_i.id;
      error_q <= trk_fe_rbeat_i.error || trk_fe_rbeat_i.desc.burst_error;
    end
  end

  // build the R beat, error lines return zero data
  assign read_beat_data = (forward || forward_start) ? trk_fe_rbeat_i.data : line_q[chunk];

  always_comb begin
    if (forward_start) begin
      read_beat.id = trk_fe_rbeat_i.id;
      read_beat_error = trk_fe_rbeat_i.error || trk_fe_rbeat_i.desc.burst_error;
      read_beat.last = start_last && trk_fe_rbeat_i.desc.burst_last;
      read_beat.run_last = start_last;
    end else begin
      read_beat.id = id_q;
      read_beat_error = error_q;
      read_beat.last = beat_last && run_q.burst_last;
      read_beat.run_last = beat_last;
    end
    read_beat.data = read_beat_error ? '0 : read_beat_data;
    read_beat.resp = read_beat_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  end

  // decouple RREADY from the tracker
  cie_fifo #(
      .WIDTH($bits(read_beat_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_read_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (queue_ready),
      .in_data_i  (read_beat),
      .out_valid_o(ime_llc_rvalid_o),
      .out_ready_i(llc_ime_rready_i),
      .out_data_o (queue_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy is not needed, in_ready_o already gives room
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign ime_llc_rid_o = queue_out.id;
  assign ime_llc_rdata_o = queue_out.data;
  assign ime_llc_rresp_o = queue_out.resp;
  assign ime_llc_rlast_o = queue_out.last;

  assign fe_trk_rrun_done_o = ime_llc_rvalid_o && llc_ime_rready_i && queue_out.run_last;

endmodule
