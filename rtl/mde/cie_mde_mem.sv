// Metadata engine memory side

module cie_mde_mem
  import cie_pkg::*;
  import cie_mdc_pkg::*;
  import cie_mde_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input addr_t tag_base_i,
    input logic  drop_i,

    // tag line fetches started by the tag array
    input logic           fetch_valid_i,
    input tag_fetch_idx_t fetch_slot_i,
    input tag_key_t       fetch_key_i,

    // counter block and node fetches of the walk
    input  logic     meta_fetch_valid_i,
    input  mem_req_t meta_fetch_i,
    output logic     meta_fetch_ready_o,

    // counter block and node write-backs from the eviction buffer
    input  logic        meta_write_valid_i,
    input  meta_write_t meta_write_i,
    output logic        meta_write_ready_o,

    // tag array fills, write-backs and acknowledges
    output logic           mde_mdc_tag_fill_valid_o,
    input  logic           mdc_mde_tag_fill_ready_i,
    output tag_fill_t      mde_mdc_tag_fill_o,
    input  logic           mdc_mde_tag_writeback_valid_i,
    output logic           mde_mdc_tag_writeback_ready_o,
    input  tag_writeback_t mdc_mde_tag_writeback_i,
    output logic           mde_mdc_tag_ack_valid_o,
    output tag_hold_idx_t  mde_mdc_tag_ack_entry_o,

    // memory port
    output logic       mde_mem_req_valid_o,
    output mem_req_t   mde_mem_req_o,
    input  logic       mem_mde_req_ready_i,
    output logic       mde_mem_wbeat_valid_o,
    output mem_wbeat_t mde_mem_wbeat_o,
    input  logic       mem_mde_wbeat_ready_i,
    input  logic       mem_mde_rbeat_valid_i,
    input  mem_rbeat_t mem_mde_rbeat_i,
    input  logic       mem_mde_bresp_valid_i,
    input  mem_bresp_t mem_mde_bresp_i,

    // status, events and faults
    output logic         quiet_o,
    output logic         count_tag_fetch_o,
    output logic         count_meta_fetch_o,
    output logic         count_meta_write_o,
    output logic         mde_fault_valid_o,
    output fault_event_t mde_fault_o
);

  localparam int unsigned TAG_BEATS = BEATS;
  localparam int unsigned BEAT_COUNT_W = $clog2(TAG_BEATS + 1);
  localparam int unsigned TAGS_PER_BEAT = DATA_W / DATA_TAG_W;
  localparam int unsigned FETCH_ENTRY_W = TAG_FETCH_W + TAG_KEY_W;

  typedef logic [TAG_FETCH_SLOTS-1:0] fetch_vec_t;
  typedef logic [TAG_HOLD_ENTRIES-1:0] hold_vec_t;
  typedef logic [BEAT_COUNT_W-1:0] beat_count_t;

  // The tag area is aligned to its size, so its base bits below are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic line_addr_t tag_line_addr(addr_t base, tag_key_t key);
    return {base[ADDR_W-1:TAG_AREA_LOG2], key};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic tag_fetch_idx_t fetch_first(fetch_vec_t vector);
    tag_fetch_idx_t index = '0;
    for (int f = TAG_FETCH_SLOTS - 1; f >= 0; f--) begin
      if (vector[f]) begin
        index = tag_fetch_idx_t'(f);
      end
    end
    return index;
  endfunction

  function automatic tag_hold_idx_t hold_first(hold_vec_t vector);
    tag_hold_idx_t index = '0;
    for (int h = TAG_HOLD_ENTRIES - 1; h >= 0; h--) begin
      if (vector[h]) begin
        index = tag_hold_idx_t'(h);
      end
    end
    return index;
  endfunction

  // fetch queue
  // The queue never fills, because each entry holds a fetch slot.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                           queue_in_ready;
  logic           [$clog2(TAG_FETCH_SLOTS+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           queue_out_valid;
  logic           [            FETCH_ENTRY_W-1:0] queue_out_data;
  tag_fetch_idx_t                                 queue_slot;
  tag_key_t                                       queue_key;
  logic                                           queue_pop;

  // read returns per fetch slot
  fetch_vec_t                                     read_out_q;
  fetch_vec_t                                     read_done_q;
  fetch_vec_t                                     read_error_q;
  beat_count_t                                    read_beats_q      [ TAG_FETCH_SLOTS];
  line_data_t                                     read_data_q       [ TAG_FETCH_SLOTS];
  tag_key_t                                       read_key_q        [ TAG_FETCH_SLOTS];
  tag_fetch_idx_t                                 rbeat_slot;
  logic                                           rbeat_tag;
  logic                                           fill_take;
  tag_fetch_idx_t                                 fill_slot;

  // write-back
  wb_state_e                                      wb_state_q;
  tag_writeback_t                                 wb_q;
  beat_idx_t                                      wb_beat_q;
  logic                                           wb_take;
  logic                                           wb_aw_take;
  logic                                           wb_last_beat;
  hold_vec_t                                      write_out_q;
  tag_key_t                                       write_key_q       [TAG_HOLD_ENTRIES];
  tag_hold_idx_t                                  bresp_entry;
  logic                                           bresp_tag;
  logic           [                   LINE_W-1:0] wb_line;
  logic           [               LINE_BYTES-1:0] wb_strobe;
  logic                                           wb_meta_q;
  mem_id_t                                        wb_meta_id_q;
  line_addr_t                                     wb_meta_addr_q;
  logic                                           wb_meta_take;

  // faults
  fetch_vec_t                                     fetch_fault_q;
  hold_vec_t                                      write_fault_q;
  line_addr_t                                     fetch_fault_addr_q[ TAG_FETCH_SLOTS];
  line_addr_t                                     write_fault_addr_q[TAG_HOLD_ENTRIES];
  logic                                           fault_fetch_pick;
  tag_fetch_idx_t                                 fault_fetch_slot;
  tag_hold_idx_t                                  fault_write_entry;

  // queue fetches in the order the tag array started them
  cie_fifo #(
      .WIDTH(FETCH_ENTRY_W),
      .DEPTH(TAG_FETCH_SLOTS)
  ) u_fetch_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fetch_valid_i),
      .in_ready_o (queue_in_ready),
      .in_data_i  ({fetch_slot_i, fetch_key_i}),
      .out_valid_o(queue_out_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_out_data),
      .count_o    (queue_count)
  );

  assign {queue_slot, queue_key} = queue_out_data;

  // issue a write-back address first, then metadata fetches, then tag fetches
  assign wb_aw_take = wb_state_q == WB_ADDR && mem_mde_req_ready_i;
  assign meta_fetch_ready_o = wb_state_q != WB_ADDR && mem_mde_req_ready_i;
  assign queue_pop = queue_out_valid && wb_state_q != WB_ADDR && !meta_fetch_valid_i
      && mem_mde_req_ready_i;

  always_comb begin
    mde_mem_req_valid_o = 1'b0;
    mde_mem_req_o = '{id: '0, line_addr: tag_line_addr(tag_base_i, queue_key), write: 1'b0};
    if (wb_state_q == WB_ADDR) begin
      mde_mem_req_valid_o = 1'b1;
      mde_mem_req_o.id = {MEM_CLASS_TAG, 1'b1, (MEM_ID_INDEX_W - 1)'(wb_q.entry)};
      mde_mem_req_o.line_addr = tag_line_addr(tag_base_i, wb_q.key);
      mde_mem_req_o.write = 1'b1;
      if (wb_meta_q) begin
        mde_mem_req_o.id = wb_meta_id_q;
        mde_mem_req_o.line_addr = wb_meta_addr_q;
      end
    end else if (meta_fetch_valid_i) begin
      mde_mem_req_valid_o = 1'b1;
      mde_mem_req_o = meta_fetch_i;
    end else if (queue_out_valid) begin
      mde_mem_req_valid_o = 1'b1;
      mde_mem_req_o.id = {MEM_CLASS_TAG, 1'b0, (MEM_ID_INDEX_W - 1)'(queue_slot)};
    end
  end

  assign count_tag_fetch_o = queue_pop;
  assign count_meta_fetch_o = meta_fetch_valid_i && meta_fetch_ready_o;
  assign count_meta_write_o = wb_aw_take;

  // gather read beats per slot
  assign rbeat_tag = mem_mde_rbeat_valid_i && mem_mde_rbeat_i.id[MEM_ID_W-1-:2] == MEM_CLASS_TAG;
  assign rbeat_slot = tag_fetch_idx_t'(mem_mde_rbeat_i.id[TAG_FETCH_W-1:0]);

  assign fill_slot = fetch_first(read_done_q);
  assign mde_mdc_tag_fill_valid_o = |read_done_q && !drop_i;
  assign mde_mdc_tag_fill_o = '{
          slot: fill_slot,
          error: read_error_q[fill_slot],
          data: read_data_q[fill_slot]
      };
  assign fill_take = mde_mdc_tag_fill_valid_o && mdc_mde_tag_fill_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_out_q   <= '0;
      read_done_q  <= '0;
      read_error_q <= '0;
      for (int unsigned f = 0; f < TAG_FETCH_SLOTS; f++) begin
        read_beats_q[f] <= '0;
      end
    end else if (drop_i) begin
      read_done_q <= '0;
    end else begin
      if (fill_take) begin
        read_done_q[fill_slot] <= 1'b0;
      end
      if (queue_pop) begin
        read_out_q[queue_slot]   <= 1'b1;
        read_error_q[queue_slot] <= 1'b0;
        read_beats_q[queue_slot] <= '0;
      end
      if (rbeat_tag) begin
        read_beats_q[rbeat_slot] <= read_beats_q[rbeat_slot] + 1'b1;
        if (mem_mde_rbeat_i.error) begin
          read_error_q[rbeat_slot] <= 1'b1;
        end
        if (read_beats_q[rbeat_slot] == beat_count_t'(TAG_BEATS - 1)) begin
          read_out_q[rbeat_slot]  <= 1'b0;
          read_done_q[rbeat_slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      read_key_q[queue_slot] <= queue_key;
    end
    if (rbeat_tag) begin
      for (int unsigned b = 0; b < TAG_BEATS; b++) begin
        if (mem_mde_rbeat_i.beat == beat_idx_t'(b)) begin
          read_data_q[rbeat_slot][b*TAGS_PER_BEAT+:TAGS_PER_BEAT] <= mem_mde_rbeat_i.data;
        end
      end
    end
  end

  // Write-back: address, then every beat with the strobes of the dirty tags.
  // Counter blocks and nodes go first and are written whole.
  assign meta_write_ready_o = wb_state_q == WB_IDLE;
  assign wb_meta_take = meta_write_valid_i && meta_write_ready_o;
  // A write-back offered in the cycle of a tree initialization's drop is
  // refused, because the drop clears its hold entry and its acknowledge
  // would find nothing to release.
  assign mde_mdc_tag_writeback_ready_o = wb_state_q == WB_IDLE && !meta_write_valid_i && !drop_i;
  assign wb_take = (mdc_mde_tag_writeback_valid_i && mde_mdc_tag_writeback_ready_o) || wb_meta_take;
  assign wb_line = wb_q.data;
  assign wb_last_beat = wb_beat_q == beat_idx_t'(TAG_BEATS - 1);

  always_comb begin
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      wb_strobe[b] = wb_q.strobe[b/8];
    end
  end

  assign mde_mem_wbeat_valid_o = wb_state_q == WB_DATA;
  assign mde_mem_wbeat_o = '{
          data: wb_line[32'(wb_beat_q)*DATA_W+:DATA_W],
          strb: wb_strobe[32'(wb_beat_q)*STRB_W+:STRB_W]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_state_q <= WB_IDLE;
      wb_beat_q  <= '0;
      wb_meta_q  <= 1'b0;
    end else begin
      if (wb_take) begin
        wb_meta_q <= wb_meta_take;
      end
      unique case (wb_state_q)
        WB_IDLE: begin
          if (wb_take) begin
            wb_state_q <= WB_ADDR;
          end
        end
        WB_ADDR: begin
          if (wb_aw_take) begin
            wb_state_q <= WB_DATA;
            wb_beat_q  <= '0;
          end
        end
        WB_DATA: begin
          if (mem_mde_wbeat_ready_i) begin
            wb_beat_q <= wb_beat_q + 1'b1;
            if (wb_last_beat) begin
              wb_state_q <= WB_IDLE;
            end
          end
        end
        default: wb_state_q <= WB_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_take) begin
      wb_q <= mdc_mde_tag_writeback_i;
      wb_meta_id_q <= meta_write_i.id;
      wb_meta_addr_q <= meta_write_i.line_addr;
    end
    if (wb_meta_take) begin
      wb_q.strobe <= '1;
      wb_q.data   <= meta_write_i.data;
    end
    if (wb_aw_take && !wb_meta_q) begin
      write_key_q[wb_q.entry] <= wb_q.key;
    end
  end

  // write responses release the hold entry
  assign bresp_tag = mem_mde_bresp_valid_i && mem_mde_bresp_i.id[MEM_ID_W-1-:2] == MEM_CLASS_TAG;
  assign bresp_entry = tag_hold_idx_t'(mem_mde_bresp_i.id[TAG_HOLD_W-1:0]);
  assign mde_mdc_tag_ack_valid_o = bresp_tag;
  assign mde_mdc_tag_ack_entry_o = bresp_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_out_q <= '0;
    end else begin
      if (bresp_tag) begin
        write_out_q[bresp_entry] <= 1'b0;
      end
      if (wb_aw_take && !wb_meta_q) begin
        write_out_q[wb_q.entry] <= 1'b1;
      end
    end
  end

  assign quiet_o = read_out_q == '0 && write_out_q == '0 && wb_state_q == WB_IDLE
      && !queue_out_valid && !mdc_mde_tag_writeback_valid_i && !meta_write_valid_i;

  // Fault events wait per fetch slot and hold entry, so that none is lost
  // when several end in one cycle.
  assign fault_fetch_pick = |fetch_fault_q;
  assign fault_fetch_slot = fetch_first(fetch_fault_q);
  assign fault_write_entry = hold_first(write_fault_q);
  assign mde_fault_valid_o = |fetch_fault_q || |write_fault_q;

  always_comb begin
    mde_fault_o = '0;
    mde_fault_o.slot = slot_t'(KEY_IDS);
    mde_fault_o.internal = 1'b1;
    if (fault_fetch_pick) begin
      mde_fault_o.kind = FAULT_META_FETCH;
      mde_fault_o.line_addr = fetch_fault_addr_q[fault_fetch_slot];
    end else begin
      mde_fault_o.kind = FAULT_META_WRITE;
      mde_fault_o.line_addr = write_fault_addr_q[fault_write_entry];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_fault_q <= '0;
      write_fault_q <= '0;
    end else begin
      if (fault_fetch_pick) begin
        fetch_fault_q[fault_fetch_slot] <= 1'b0;
      end else if (|write_fault_q) begin
        write_fault_q[fault_write_entry] <= 1'b0;
      end
      if (fill_take && read_error_q[fill_slot]) begin
        fetch_fault_q[fill_slot] <= 1'b1;
      end
      if (bresp_tag && mem_mde_bresp_i.error) begin
        write_fault_q[bresp_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_take && read_error_q[fill_slot]) begin
      fetch_fault_addr_q[fill_slot] <= tag_line_addr(tag_base_i, read_key_q[fill_slot]);
    end
    if (bresp_tag && mem_mde_bresp_i.error) begin
      write_fault_addr_q[bresp_entry] <= tag_line_addr(tag_base_i, write_key_q[bresp_entry]);
    end
  end

endmodule
