// Write data gathering

module cie_axi_front_wdata
  import cie_pkg::*;
  import cie_axi_front_pkg::*;
#(
    parameter int unsigned RUN_DEPTH = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // reserved write runs in AW order
    input  logic       split_wdata_run_valid_i,
    output logic       wdata_split_run_ready_o,
    input  write_run_t split_wdata_run_i,

    // LLC write data
    input  logic  llc_ime_wvalid_i,
    output logic  ime_llc_wready_o,
    input  data_t llc_ime_wdata_i,
    input  strb_t llc_ime_wstrb_i,

    // write data into tracker entries
    output logic       fe_trk_wbeat_valid_o,
    output trk_wbeat_t fe_trk_wbeat_o
);

  localparam beat_idx_t LAST_CHUNK = beat_idx_t'(BEATS - 1);

  write_run_t run;
  logic run_valid;
  logic run_pop;

  line_offset_t beat_q;
  logic accepted_all_q;
  beat_idx_t emit_q;
  data_t gather_data_q[BEATS];
  strb_t gather_strb_q[BEATS];

  line_offset_t offset_now;
  line_offset_t offset_next;
  line_offset_t offset_last;
  beat_idx_t chunk_now;
  beat_idx_t chunk_next;
  beat_idx_t frontier;
  logic beat_last;
  logic beat_fire;
  strb_t beat_strb;
  logic in_order;
  logic accepted_all;
  logic emit;
  logic emit_hit;
  strb_t emit_strb;
  data_t emit_data;

  // reserved write runs
  cie_fifo #(
      .WIDTH($bits(write_run_t)),
      .DEPTH(RUN_DEPTH)
  ) u_run_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (split_wdata_run_valid_i),
      .in_ready_o (wdata_split_run_ready_o),
      .in_data_i  (split_wdata_run_i),
      .out_valid_o(run_valid),
      .out_ready_i(run_pop),
      .out_data_o (run),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy is not needed, in_ready_o already gives room
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // place the next W beat in the line
  assign offset_now = run_beat_offset(run.desc.offset, run.desc.wrap_mask, run.desc.size, beat_q);
  assign offset_next = run_beat_offset(
      run.desc.offset, run.desc.wrap_mask, run.desc.size, beat_q + 1'b1
  );
  assign chunk_now = offset_chunk(offset_now);
  assign chunk_next = offset_chunk(offset_next);
  assign beat_last = (beat_q == run.desc.beats_m1);

  // accept W only for a reserved run that still expects beats
  assign ime_llc_wready_o = rst_ni && run_valid && !accepted_all_q;
  assign beat_fire = llc_ime_wvalid_i && ime_llc_wready_o;

  // Clear strobes outside the transfer's lanes and for every beat of an error run, because the
  // LLC may set WSTRB bits that the narrow transfer does not own.
  assign beat_strb = llc_ime_wstrb_i & beat_lanes(
      offset_now[BEAT_SIZE-1:0], run.desc.size, run.desc.burst_first && (beat_q == '0)
  ) & {STRB_W{!run.desc.burst_error}};

  // An internal beat is complete once no later W beat of the run can reach it. Runs that wrap
  // inside the line, and error runs, are only complete after their last W beat. A run has
  // wrapped when its last beat lies below its first, which also covers a 64-byte WRAP window.
  assign offset_last = run_beat_offset(
      run.desc.offset, run.desc.wrap_mask, run.desc.size, run.desc.beats_m1
  );
  assign in_order = (offset_last >= run.desc.offset) && !run.desc.burst_error;
  assign accepted_all = accepted_all_q || (beat_fire && beat_last);
  assign frontier = beat_fire ? chunk_next : chunk_now;
  assign emit = run_valid && (accepted_all || (in_order && (frontier > emit_q)));
  assign run_pop = emit && (emit_q == LAST_CHUNK);

  // merge the beat arriving now into the emitted chunk
  assign emit_hit = beat_fire && (chunk_now == emit_q);

  always_comb begin
    emit_strb = gather_strb_q[emit_q] | (emit_hit ? beat_strb : '0);
    for (int unsigned byte_idx = 0; byte_idx < STRB_W; byte_idx++) begin
      if (emit_hit && beat_strb[byte_idx]) begin
        emit_data[byte_idx*8+:8] = llc_ime_wdata_i[byte_idx*8+:8];
      end else if (gather_strb_q[emit_q][byte_idx]) begin
        emit_data[byte_idx*8+:8] = gather_data_q[emit_q][byte_idx*8+:8];
      end else begin
        emit_data[byte_idx*8+:8] = 8'h00;
      end
    end
  end

  // track the run position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      accepted_all_q <= 1'b0;
      emit_q <= '0;
    end else begin
      if (run_pop) begin
        beat_q <= '0;
        accepted_all_q <= 1'b0;
        emit_q <= '0;
      end else begin
        if (beat_fire) begin
          beat_q <= beat_q + 1'b1;
          accepted_all_q <= beat_last;
        end
        if (emit) begin
          emit_q <= emit_q + 1'b1;
        end
      end
    end
  end

  // gather beats per internal beat
  for (genvar chunk = 0; chunk < BEATS; chunk++) begin : g_gather
    logic chunk_emit;
    logic chunk_write;

    assign chunk_emit  = emit && (emit_q == beat_idx_t'(chunk));
    assign chunk_write = beat_fire && (chunk_now == beat_idx_t'(chunk)) && !chunk_emit;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gather_strb_q[chunk] <= '0;
      end else if (chunk_emit) begin
        gather_strb_q[chunk] <= '0;
      end else if (chunk_write) begin
        gather_strb_q[chunk] <= gather_strb_q[chunk] | beat_strb;
      end
    end

    for (genvar byte_idx = 0; byte_idx < STRB_W; byte_idx++) begin : g_byte
      always_ff @(posedge clk_i) begin
        if (chunk_write && beat_strb[byte_idx]) begin
          gather_data_q[chunk][byte_idx*8+:8] <= llc_ime_wdata_i[byte_idx*8+:8];
        end
      end
    end
  end

  // register the internal beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_trk_wbeat_valid_o <= 1'b0;
    end else begin
      fe_trk_wbeat_valid_o <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      fe_trk_wbeat_o.idx  <= run.idx;
      fe_trk_wbeat_o.beat <= emit_q;
      fe_trk_wbeat_o.data <= emit_data;
      fe_trk_wbeat_o.strb <= emit_strb;
    end
  end

endmodule
