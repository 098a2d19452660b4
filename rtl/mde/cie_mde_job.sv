// Metadata engine re-encryption job support

module cie_mde_job
  import cie_pkg::*;
  import cie_mdc_pkg::*;
  import cie_mde_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic open_i,

    // tracker commit and tag line read
    input  logic                 trk_mde_commit_valid_i,
    output logic                 mde_trk_commit_ready_o,
    input  ctr_commit_t          trk_mde_commit_i,
    output logic                 mde_trk_commit_answer_valid_o,
    output ctr_commit_answer_t   mde_trk_commit_answer_o,
    input  logic                 trk_mde_tag_read_valid_i,
    output logic                 mde_trk_tag_read_ready_o,
    input  ctr_tag_read_t        trk_mde_tag_read_i,
    output logic                 mde_trk_tag_read_answer_valid_o,
    output ctr_tag_read_answer_t mde_trk_tag_read_answer_o,

    // metadata cache ports, each taken when the engine leaves it free
    input  logic               engine_lookup_i,
    output logic               commit_lookup_o,
    output mdc_lookup_t        commit_lookup_req_o,
    // the held and dirty flags of an answer are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mdc_lookup_answer_t lookup_answer_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               engine_read_i,
    output logic               commit_read_o,
    output mdc_read_t          commit_read_req_o,
    input  logic               read_ready_i,
    input  mdc_read_answer_t   read_answer_i,
    input  logic               chain_update_i,
    output logic               commit_update_o,
    output mdc_update_t        commit_update_req_o,
    input  logic               update_ready_i,
    output logic               commit_release_o,
    output mdc_line_t          commit_line_o,
    output logic               commit_owns_slices_o,

    // walk of the committed block
    input  logic      walk_idle_i,
    input  logic      walk_end_i,
    input  logic      walk_fail_i,
    input  logic      walk_start_i,
    input  logic      chain_idle_i,
    input  logic      chain_done_i,
    output logic      commit_walk_start_o,
    output page_idx_t commit_page_o,

    // tag port, taken when the lookup pipeline leaves it free
    input  logic        tag_port_busy_i,
    output logic        read_lookup_o,
    output tag_lookup_t read_lookup_req_o,
    input  logic        tag_lookup_ready_i,
    input  tag_answer_t tag_answer_i,
    input  logic        tag_fill_take_i,
    // the data of a fill is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  tag_fill_t   tag_fill_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        read_fetch_o,
    output tag_key_t    read_fetch_key_o,

    output logic idle_o
);

  // counter block commit
  commit_state_e                          commit_state_q;
  ctr_commit_t                            commit_q;
  mdc_line_t                              commit_line_q;
  logic                 [SLICE_IDX_W-1:0] commit_slice_q;
  ctr_commit_answer_t                     commit_answer_q;
  logic                                   commit_take;

  // tag line read
  tag_read_state_e                        read_state_q;
  ctr_tag_read_t                          read_q;
  logic                 [SLICE_IDX_W-1:0] read_index_q;
  tag_fetch_idx_t                         read_slot_q;
  ctr_tag_read_answer_t                   read_answer_q;
  logic                                   read_take;
  logic                                   read_filled;

  assign idle_o = commit_state_q == COMMIT_IDLE && read_state_q == READ_IDLE;
  assign commit_page_o = commit_q.page;
  assign commit_line_o = commit_line_q;

  // Commit: hold the block in the cache, walking it in first if needed, read
  // its minors, then write major + 1 and zero minors one slice at a time.
  // Increments wait from the read to the last write, so the minors answered
  // are the last ones, and one at the old major answers RETRY after.
  assign mde_trk_commit_ready_o = rst_ni && commit_state_q == COMMIT_IDLE;
  assign commit_take = trk_mde_commit_valid_i && mde_trk_commit_ready_o;
  assign commit_lookup_o = commit_state_q == COMMIT_LOOKUP && open_i && !engine_lookup_i;
  assign commit_lookup_req_o = '{key: level_key('0, commit_q.page), hold: 1'b1, keep: 1'b0};
  assign commit_walk_start_o = commit_state_q == COMMIT_MATCH
      && lookup_answer_i.status == LOOKUP_MISS && walk_idle_i && chain_idle_i && !walk_start_i;
  assign commit_read_o = commit_state_q == COMMIT_READ && !engine_read_i;
  assign commit_read_req_o = '{
          line: commit_line_q,
          key: level_key('0, commit_q.page),
          slices: '1
      };
  assign commit_update_o = commit_state_q == COMMIT_WRITE && !chain_update_i;
  assign commit_release_o = commit_state_q == COMMIT_RELEASE;
  assign commit_owns_slices_o = commit_state_q inside {COMMIT_READ, COMMIT_CHECK, COMMIT_WRITE};
  assign commit_update_req_o = '{
          line: commit_line_q,
          key: level_key('0, commit_q.page),
          op: FIELD_WRITE,
          offset: LINE_BIT_W'(commit_slice_q) << 6,
          width_m1: FIELD_WIDTH_W'(SLICE_W - 1),
          value: commit_slice_q == '0 ? commit_q.major + 1'b1 : '0,
          check_major: 1'b0
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_state_q <= COMMIT_IDLE;
      commit_slice_q <= '0;
    end else begin
      unique case (commit_state_q)
        COMMIT_IDLE: begin
          if (commit_take) begin
            commit_state_q <= COMMIT_LOOKUP;
          end
        end
        COMMIT_LOOKUP: begin
          if (!open_i) begin
            commit_state_q <= COMMIT_ANSWER;
          end else if (commit_lookup_o) begin
            commit_state_q <= COMMIT_MATCH;
          end
        end
        COMMIT_MATCH: begin
          unique case (lookup_answer_i.status)
            LOOKUP_HIT: commit_state_q <= COMMIT_READ;
            LOOKUP_MISS: commit_state_q <= commit_walk_start_o ? COMMIT_WALK : COMMIT_WAIT;
            default: commit_state_q <= COMMIT_LOOKUP;
          endcase
        end
        COMMIT_WALK: begin
          if (walk_end_i) begin
            commit_state_q <= walk_fail_i ? COMMIT_ANSWER : COMMIT_LOOKUP;
          end
        end
        COMMIT_WAIT: begin
          if (!open_i || walk_end_i || chain_done_i || (walk_idle_i && chain_idle_i)) begin
            commit_state_q <= COMMIT_LOOKUP;
          end
        end
        COMMIT_READ: begin
          if (commit_read_o && read_ready_i) begin
            commit_state_q <= COMMIT_CHECK;
          end
        end
        COMMIT_CHECK: begin
          if (!read_answer_i.hit) begin
            commit_state_q <= COMMIT_LOOKUP;
          end else if (read_answer_i.data[0] != commit_q.major) begin
            commit_state_q <= COMMIT_RELEASE;
          end else begin
            commit_state_q <= COMMIT_WRITE;
            commit_slice_q <= '0;
          end
        end
        COMMIT_WRITE: begin
          if (commit_update_o && update_ready_i) begin
            commit_slice_q <= commit_slice_q + 1'b1;
            if (commit_slice_q == SLICE_IDX_W'(SLICES - 1)) begin
              commit_state_q <= COMMIT_RELEASE;
            end
          end
        end
        COMMIT_RELEASE: commit_state_q <= COMMIT_ANSWER;
        COMMIT_ANSWER: commit_state_q <= COMMIT_IDLE;
        default: commit_state_q <= COMMIT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_take) begin
      commit_q <= trk_mde_commit_i;
      commit_answer_q <= '{status: CTR_UNAVAILABLE, minors: '0};
    end
    if (commit_state_q == COMMIT_MATCH && lookup_answer_i.status == LOOKUP_HIT) begin
      commit_line_q <= lookup_answer_i.line;
    end
    if (commit_state_q == COMMIT_WALK && walk_end_i && walk_fail_i) begin
      commit_answer_q.status <= CTR_FAULT;
    end
    if (commit_state_q == COMMIT_CHECK && read_answer_i.hit) begin
      if (read_answer_i.data[0] != commit_q.major) begin
        commit_answer_q.status <= CTR_FAULT;
      end else begin
        commit_answer_q.status <= CTR_OK;
        commit_answer_q.minors <= read_answer_i.data[SLICES-1:1];
      end
    end
  end

  assign mde_trk_commit_answer_valid_o = commit_state_q == COMMIT_ANSWER;
  assign mde_trk_commit_answer_o = commit_answer_q;

  // Tag read: look up the eight tags of the line in turn on the tag port when
  // the pipeline leaves it free. A miss starts the fetch of the line, and the
  // read waits for the fill of its fetch slot before it looks up again.
  assign mde_trk_tag_read_ready_o = rst_ni && read_state_q == READ_IDLE;
  assign read_take = trk_mde_tag_read_valid_i && mde_trk_tag_read_ready_o;
  assign read_lookup_o = read_state_q == READ_LOOKUP && open_i && !tag_port_busy_i;
  assign read_lookup_req_o = '{page: read_q.page, line: {read_q.part, read_index_q}};
  assign read_fetch_o = read_state_q == READ_MATCH && tag_answer_i.status == TAG_MISS;
  assign read_fetch_key_o = {read_q.page, read_q.part};
  assign read_filled = tag_fill_take_i && tag_fill_i.slot == read_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_state_q <= READ_IDLE;
      read_index_q <= '0;
      read_slot_q  <= '0;
    end else begin
      unique case (read_state_q)
        READ_IDLE: begin
          if (read_take) begin
            read_state_q <= READ_LOOKUP;
            read_index_q <= '0;
          end
        end
        READ_LOOKUP: begin
          if (!open_i) begin
            read_state_q <= READ_ANSWER;
          end else if (read_lookup_o && tag_lookup_ready_i) begin
            read_state_q <= READ_MATCH;
          end
        end
        READ_MATCH: begin
          read_slot_q <= tag_answer_i.slot;
          unique case (tag_answer_i.status)
            TAG_HIT: begin
              read_index_q <= read_index_q + 1'b1;
              read_state_q <= read_index_q == SLICE_IDX_W'(SLICES - 1) ? READ_ANSWER : READ_LOOKUP;
            end
            TAG_MISS, TAG_PENDING: begin
              // a fill of the slot taken now has already passed
              read_state_q <= tag_fill_take_i && tag_fill_i.slot == tag_answer_i.slot ?
                  READ_LOOKUP : READ_WAIT;
            end
            default: read_state_q <= READ_LOOKUP;
          endcase
        end
        READ_WAIT: begin
          if (read_filled) begin
            read_state_q <= tag_fill_i.error ? READ_ANSWER : READ_LOOKUP;
          end
        end
        READ_ANSWER: read_state_q <= READ_IDLE;
        default: read_state_q <= READ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_take) begin
      read_q <= trk_mde_tag_read_i;
      read_answer_q <= '{status: CTR_OK, tags: '0};
    end
    if (read_state_q == READ_LOOKUP && !open_i) begin
      read_answer_q.status <= CTR_UNAVAILABLE;
    end
    if (read_state_q == READ_MATCH && tag_answer_i.status == TAG_HIT) begin
      read_answer_q.tags[read_index_q] <= tag_answer_i.tag;
    end
    if (read_state_q == READ_WAIT && read_filled && tag_fill_i.error) begin
      read_answer_q.status <= CTR_FAULT;
    end
  end

  assign mde_trk_tag_read_answer_valid_o = read_state_q == READ_ANSWER;
  assign mde_trk_tag_read_answer_o = read_answer_q;

endmodule
