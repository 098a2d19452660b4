// Memory stand-in for the tracker's memory side

module cie_formal_mem
  import cie_pkg::*;
#(
    parameter int unsigned LIMIT = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the memory
    input logic    req_ready_i,
    input logic    wbeat_ready_i,
    input logic    rbeat_valid_i,
    input mem_id_t rbeat_id_i,
    input logic    rbeat_error_i,
    input logic    bresp_valid_i,
    input mem_id_t bresp_id_i,
    input logic    bresp_error_i,

    // tracker side
    input  logic       trk_mem_req_valid_i,
    input  mem_req_t   trk_mem_req_i,
    output logic       mem_trk_req_ready_o,
    input  logic       trk_mem_wbeat_valid_i,
    output logic       mem_trk_wbeat_ready_o,
    output logic       mem_trk_rbeat_valid_o,
    output mem_rbeat_t mem_trk_rbeat_o,
    output logic       mem_trk_bresp_valid_o,
    output mem_bresp_t mem_trk_bresp_o,

    // assumption on the free choices
    output logic legal_o
);

  // slots by index, data and re-encryption classes apart
  localparam int unsigned SLOT_W = 1 + TRK_IDX_W;
  localparam int unsigned SLOTS = 2 ** SLOT_W;
  localparam int unsigned AW_DEPTH = 8;
  localparam int unsigned AW_PTR_W = $clog2(AW_DEPTH);

  typedef logic [SLOT_W-1:0] slot_t;

  function automatic slot_t slot_of(mem_id_t id);
    return {id[MEM_ID_W-1] && id[MEM_ID_W-2], id[TRK_IDX_W-1:0]};
  endfunction

  logic [SLOTS-1:0] read_pending_q;
  logic [SLOTS-1:0][1:0] read_line_q;
  mem_id_t [SLOTS-1:0] read_id_q;
  mem_id_t [SLOTS-1:0] write_id_q;
  beat_idx_t [SLOTS-1:0] read_beat_q;
  logic [SLOTS-1:0] write_done_q;
  logic [AW_DEPTH-1:0][SLOT_W-1:0] aw_slot_q;
  logic [AW_PTR_W:0] aw_count_q;
  logic [AW_PTR_W-1:0] aw_head_q;
  beat_idx_t wbeat_q;

  logic req_take;
  logic wbeat_take;
  logic aw_pop;
  slot_t req_slot;
  slot_t rbeat_slot;
  slot_t bresp_slot;
  logic [SLOTS-1:0] read_due;
  logic [SLOTS-1:0] write_due;
  logic req_due;
  logic wbeat_due;

  assign req_slot = slot_of(trk_mem_req_i.id);
  assign rbeat_slot = slot_of(rbeat_id_i);
  assign bresp_slot = slot_of(bresp_id_i);

  // take requests, and W beats only behind their AW
  assign mem_trk_req_ready_o = req_ready_i && (aw_count_q != (AW_PTR_W + 1)'(AW_DEPTH));
  assign mem_trk_wbeat_ready_o = wbeat_ready_i && (aw_count_q != '0);
  assign req_take = trk_mem_req_valid_i && mem_trk_req_ready_o;
  assign wbeat_take = trk_mem_wbeat_valid_i && mem_trk_wbeat_ready_o;
  assign aw_pop = wbeat_take && (wbeat_q == beat_idx_t'(BEATS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= '0;
      write_done_q <= '0;
      aw_count_q <= '0;
      aw_head_q <= '0;
      wbeat_q <= '0;
    end else begin
      // record reads and count their beats
      if (req_take && !trk_mem_req_i.write) begin
        read_pending_q[req_slot] <= 1'b1;
      end
      if (mem_trk_rbeat_valid_o && (read_beat_q[rbeat_slot] == beat_idx_t'(BEATS - 1))) begin
        read_pending_q[rbeat_slot] <= 1'b0;
      end
      if (mem_trk_rbeat_valid_o) begin
        read_beat_q[rbeat_slot] <= read_beat_q[rbeat_slot] + beat_idx_t'(1);
      end
      if (req_take && !trk_mem_req_i.write) begin
        read_beat_q[req_slot] <= '0;
      end

      // queue writes until their last W beat
      aw_count_q <= aw_count_q + (AW_PTR_W + 1)'(req_take && trk_mem_req_i.write)
          - (AW_PTR_W + 1)'(aw_pop);
      if (aw_pop) begin
        aw_head_q <= aw_head_q + AW_PTR_W'(1);
        write_done_q[aw_slot_q[aw_head_q]] <= 1'b1;
      end
      if (wbeat_take) begin
        wbeat_q <= wbeat_q + beat_idx_t'(1);
      end
      if (mem_trk_bresp_valid_o) begin
        write_done_q[bresp_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take) begin
      if (trk_mem_req_i.write) begin
        write_id_q[req_slot] <= trk_mem_req_i.id;
      end else begin
        read_id_q[req_slot]   <= trk_mem_req_i.id;
        read_line_q[req_slot] <= trk_mem_req_i.line_addr[1:0];
      end
      if (trk_mem_req_i.write) begin
        aw_slot_q[AW_PTR_W'(aw_head_q+aw_count_q[AW_PTR_W-1:0])] <= req_slot;
      end
    end
  end

  // return beats and responses chosen freely among the open accesses
  assign mem_trk_rbeat_valid_o = rbeat_valid_i;
  assign mem_trk_rbeat_o = '{
          id: rbeat_id_i,
          beat: read_beat_q[rbeat_slot],
          data: DATA_W'({read_line_q[rbeat_slot], read_beat_q[rbeat_slot]}),
          error: rbeat_error_i
      };
  assign mem_trk_bresp_valid_o = bresp_valid_i;
  assign mem_trk_bresp_o = '{id: bresp_id_i, error: bresp_error_i};

  // serve every open access within LIMIT cycles
  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    cie_formal_wait #(
        .LIMIT(LIMIT)
    ) u_read_wait (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .waiting_i(read_pending_q[slot]),
        .served_i (rbeat_valid_i && (rbeat_slot == slot_t'(slot))),
        .due_o    (read_due[slot])
    );

    cie_formal_wait #(
        .LIMIT(LIMIT)
    ) u_write_wait (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .waiting_i(write_done_q[slot]),
        .served_i (bresp_valid_i && (bresp_slot == slot_t'(slot))),
        .due_o    (write_due[slot])
    );
  end

  cie_formal_wait #(
      .LIMIT(LIMIT)
  ) u_req_wait (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .waiting_i(trk_mem_req_valid_i),
      .served_i (req_ready_i),
      .due_o    (req_due)
  );

  cie_formal_wait #(
      .LIMIT(LIMIT)
  ) u_wbeat_wait (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .waiting_i(trk_mem_wbeat_valid_i),
      .served_i (wbeat_ready_i),
      .due_o    (wbeat_due)
  );

  // answer only open accesses, every ID with a fitting slot
  assign legal_o = (!rbeat_valid_i || (read_pending_q[rbeat_slot] && (rbeat_id_i == read_id_q[rbeat_slot])))
      && (!bresp_valid_i || (write_done_q[bresp_slot] && (bresp_id_i == write_id_q[bresp_slot])))
      && (!(|read_due) || (rbeat_valid_i && read_due[rbeat_slot]))
      && (!(|write_due) || (bresp_valid_i && write_due[bresp_slot]))
      && (!req_due || req_ready_i) && (!wbeat_due || wbeat_ready_i);

endmodule
