// Metadata cache checker

// verilator lint_off SYNCASYNCNET
// The checker samples the reset synchronously to disable its properties.

module cie_mdc_checker
  import cie_pkg::*;
  import cie_mdc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // counter-and-node array ports
    input logic               eng_mdc_lookup_valid_i,
    input logic               mdc_eng_lookup_valid_o,
    // Only some fields of the lookup answer and the update are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input mdc_lookup_answer_t mdc_eng_lookup_o,
    input mdc_update_t        eng_mdc_update_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               eng_mdc_release_valid_i,
    input mdc_line_t          eng_mdc_release_line_i,
    input logic               eng_mdc_update_valid_i,
    input logic               mdc_eng_update_ready_o,
    input logic               mdc_eng_update_answer_valid_o,
    input logic               eng_mdc_read_valid_i,
    input logic               mdc_eng_read_ready_o,
    input logic               mdc_eng_read_answer_valid_o,
    input logic               eng_mdc_fill_valid_i,
    input logic               mdc_eng_fill_ready_o,
    input mdc_fill_t          eng_mdc_fill_i,
    input logic               mdc_eng_evict_valid_o,
    input logic               eng_mdc_evict_ready_i,
    input mdc_evict_t         mdc_eng_evict_o,
    input logic               eng_mdc_invalidate_i,

    // counter-and-node array state
    input logic        [MDC_LINES-1:0] line_valid_q,
    input logic        [MDC_LINES-1:0] line_dirty_q,
    input logic        [MDC_LINES-1:0] line_held_q,
    input logic        [ MDC_WAYS-1:0] lookup_match,
    input fill_state_e                 fill_state_q,
    input logic                        fill_clean_only_q,
    input logic                        victim_found,
    input mdc_way_t                    victim_way,
    input mdc_set_t                    fill_set,
    input mdc_line_t                   victim_line,
    input logic                        leaving,
    input logic                        update_accept,
    input logic                        update_match,
    input logic                        update_write,
    input mdc_line_t                   write_line_q,
    input logic                        write_fill_q,
    input mdc_line_t                   write_fill_line_q,
    input logic        [ MDC_WAYS-1:0] fill_key_match,

    // tag-line array ports
    input logic           mdc_eng_tag_write_ready_o,
    input logic           eng_mdc_tag_fill_valid_i,
    input logic           mdc_eng_tag_fill_ready_o,
    input tag_fetch_idx_t eng_mdc_tag_fill_slot_i,
    input logic           eng_mdc_tag_lookup_valid_i,
    input logic           mdc_eng_tag_lookup_ready_o,
    input logic           mdc_eng_tag_answer_valid_o,
    input logic           mdc_eng_tag_writeback_valid_o,
    input logic           eng_mdc_tag_writeback_ready_i,
    input tag_writeback_t mdc_eng_tag_writeback_o,
    input logic           eng_mdc_tag_ack_valid_i,
    input tag_hold_idx_t  eng_mdc_tag_ack_entry_i,

    // tag-line array state
    input logic          [TAG_HOLD_ENTRIES-1:0] hold_valid_q,
    input logic          [TAG_HOLD_ENTRIES-1:0] hold_issued_q,
    input tag_key_t                             hold_key_q           [TAG_HOLD_ENTRIES],
    input logic          [ TAG_FETCH_SLOTS-1:0] fetch_valid_q,
    input tag_key_t                             fetch_key_q          [ TAG_FETCH_SLOTS],
    input logic          [        TAG_WAYS-1:0] tag_op_match,
    input logic          [        TAG_WAYS-1:0] tag_lookup_match,
    input logic                                 tag_lookup_accept,
    input logic          [TAG_HOLD_ENTRIES-1:0] tag_lookup_hold_match,
    input logic                                 fetch_alloc,
    input tag_op_state_e                        tag_op_state_q,
    input logic                                 tag_op_valid,
    input logic                                 tag_op_evict
);

  // Simulation starts flops at random values and an asynchronous reset held from
  // time zero takes effect only at the first edge, so reset checks start one edge in.
  bit reset_held_q = 1'b0;

  mdc_line_t chosen_line;

  always @(posedge clk_i) begin
    reset_held_q <= !rst_ni;
  end

  assign chosen_line = {fill_set, victim_way};

  // quiet in reset
  assert property (@(posedge clk_i) reset_held_q && !rst_ni |-> !mdc_eng_lookup_valid_o
      && !mdc_eng_update_ready_o && !mdc_eng_update_answer_valid_o && !mdc_eng_read_ready_o
      && !mdc_eng_read_answer_valid_o && !mdc_eng_fill_ready_o && !mdc_eng_evict_valid_o)
  else $error("ready or valid high in reset");

  // fixed answer latencies
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eng_mdc_lookup_valid_i |=> mdc_eng_lookup_valid_o)
  else $error("lookup answer not one cycle after the lookup");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eng_mdc_update_valid_i && mdc_eng_update_ready_o |=> ##1 mdc_eng_update_answer_valid_o)
  else $error("update answer not two cycles after the update");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eng_mdc_read_valid_i && mdc_eng_read_ready_o |=> mdc_eng_read_answer_valid_o)
  else $error("read answer not one cycle after the read");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mdc_eng_lookup_valid_o |-> mdc_eng_lookup_o.status != LOOKUP_RESERVED)
  else $error("lookup answer with the reserved status");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mdc_eng_lookup_valid_o && mdc_eng_lookup_o.status == LOOKUP_HIT
      && !$past(
      eng_mdc_invalidate_i
  ) |-> line_valid_q[mdc_eng_lookup_o.line])
  else $error("lookup hit on a line that is not valid");

  // at most one valid way per key
  assert property (@(posedge clk_i) disable iff (!rst_ni) eng_mdc_lookup_valid_i |-> $onehot0(
      lookup_match
  ))
  else $error("two valid ways hold one key");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_state_q == FILL_CHOOSE |-> fill_key_match == '0)
  else $error("fill of a key that is already cached");

  // slice writes only into valid lines, and never into a leaving line
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_write |-> line_valid_q[write_line_q])
  else $error("slice write to an invalid line");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_fill_q |-> line_valid_q[write_fill_line_q])
  else $error("install write to an invalid line");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_write |-> !(leaving && write_line_q == victim_line))
  else $error("slice write to the line being evicted");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_accept && update_match |-> !(leaving && eng_mdc_update_i.line == victim_line))
  else $error("update accepted for the line being evicted");

  // no eviction of a held line or of a line with a slice write in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_state_q == FILL_CHOOSE && victim_found |-> !line_held_q[chosen_line]
      && !(update_write && write_line_q == chosen_line)
      && !(update_accept && update_match && eng_mdc_update_i.line == chosen_line))
  else $error("victim is held or has a slice write in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_state_q == FILL_EVICT_READ |-> line_valid_q[victim_line] && line_dirty_q[victim_line])
  else $error("eviction of a clean or invalid line");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_state_q == FILL_EVICT_READ |-> !fill_clean_only_q)
  else $error("clean-only fill evicted a dirty line");

  // the eviction output holds until taken, unless the array is invalidated
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mdc_eng_evict_valid_o && !eng_mdc_evict_ready_i && !eng_mdc_invalidate_i
      |=> mdc_eng_evict_valid_o && $stable(
      mdc_eng_evict_o
  ))
  else $error("eviction output changed before it was taken");

  // the slot belongs to one op
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mdc_eng_update_ready_o |-> !(fill_state_q inside {FILL_EVICT_READ, FILL_WRITE}))
  else $error("update accepted in an eviction read or install cycle");

  // requests from the engine
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eng_mdc_update_valid_i |-> 32'(eng_mdc_update_i.offset) + 32'(eng_mdc_update_i.width_m1)
      < LINE_W)
  else $error("update field runs past the line");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eng_mdc_release_valid_i |-> line_held_q[eng_mdc_release_line_i])
  else $error("release of a line that is not held");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eng_mdc_fill_valid_i && !mdc_eng_fill_ready_o && !eng_mdc_invalidate_i
      |=> eng_mdc_fill_valid_i && $stable(
      eng_mdc_fill_i
  ))
  else $error("fill request changed before it was taken");

  // tag lines: one copy per key in the array and in the hold
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_op_valid |-> $onehot0(tag_op_match))
  else $error("two valid ways hold one tag line");

  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_lookup_accept |-> $onehot0(
      tag_lookup_match
  ) && $onehot0(
      tag_lookup_hold_match
  ))
  else $error("two copies of one tag line in the array or in the hold");

  // a held tag line is never fetched, and no write-back overlaps a fetch of its line
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_alloc |-> tag_lookup_hold_match == '0)
  else $error("fetch started for a tag line in the hold");

  for (genvar h = 0; h < TAG_HOLD_ENTRIES; h++) begin : gen_hold
    for (genvar f = 0; f < TAG_FETCH_SLOTS; f++) begin : gen_fetch
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(hold_valid_q[h] && fetch_valid_q[f] && hold_key_q[h] == fetch_key_q[f]))
      else $error("tag line in the hold while a fetch of it is outstanding");
    end
  end

  for (genvar f = 0; f < TAG_FETCH_SLOTS; f++) begin : gen_fetch_pair
    for (genvar g = f + 1; g < TAG_FETCH_SLOTS; g++) begin : gen_other
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(fetch_valid_q[f] && fetch_valid_q[g] && fetch_key_q[f] == fetch_key_q[g]))
      else $error("two fetches of one tag line");
    end
  end

  // the write-back holds until taken or dropped, and is acknowledged once
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mdc_eng_tag_writeback_valid_o && !eng_mdc_tag_writeback_ready_i && !eng_mdc_invalidate_i
      |=> mdc_eng_tag_writeback_valid_o && $stable(
      mdc_eng_tag_writeback_o
  ))
  else $error("tag write-back changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mdc_eng_tag_writeback_valid_o |-> mdc_eng_tag_writeback_o.strobe != '0)
  else $error("tag write-back without a dirty tag");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eng_mdc_tag_ack_valid_i |-> hold_valid_q[eng_mdc_tag_ack_entry_i]
      && hold_issued_q[eng_mdc_tag_ack_entry_i])
  else $error("acknowledge of a tag write-back that was not sent");

  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_op_evict |-> hold_valid_q != '1)
  else $error("tag line evicted with the hold full");

  // requests from the engine
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eng_mdc_tag_fill_valid_i |-> fetch_valid_q[eng_mdc_tag_fill_slot_i])
  else $error("tag fill for a slot without a fetch");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      eng_mdc_tag_lookup_valid_i && mdc_eng_tag_lookup_ready_o |=> mdc_eng_tag_answer_valid_o)
  else $error("tag answer not one cycle after the lookup");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mdc_eng_tag_lookup_ready_o |-> tag_op_state_q != TAG_OP_EVICT_READ)
  else $error("tag lookup accepted in an eviction read");

  assert property (@(posedge clk_i) reset_held_q && !rst_ni |-> !mdc_eng_tag_write_ready_o
      && !mdc_eng_tag_fill_ready_o && !mdc_eng_tag_lookup_ready_o && !mdc_eng_tag_answer_valid_o
      && !mdc_eng_tag_writeback_valid_o)
  else $error("tag ready or valid high in reset");

endmodule

bind cie_mdc cie_mdc_checker u_mdc_checker (
    .clk_i                        (clk_i),
    .rst_ni                       (rst_ni),
    .eng_mdc_lookup_valid_i       (eng_mdc_lookup_valid_i),
    .mdc_eng_lookup_valid_o       (mdc_eng_lookup_valid_o),
    .mdc_eng_lookup_o             (mdc_eng_lookup_o),
    .eng_mdc_release_valid_i      (eng_mdc_release_valid_i),
    .eng_mdc_release_line_i       (eng_mdc_release_line_i),
    .eng_mdc_update_valid_i       (eng_mdc_update_valid_i),
    .mdc_eng_update_ready_o       (mdc_eng_update_ready_o),
    .eng_mdc_update_i             (eng_mdc_update_i),
    .mdc_eng_update_answer_valid_o(mdc_eng_update_answer_valid_o),
    .eng_mdc_read_valid_i         (eng_mdc_read_valid_i),
    .mdc_eng_read_ready_o         (mdc_eng_read_ready_o),
    .mdc_eng_read_answer_valid_o  (mdc_eng_read_answer_valid_o),
    .eng_mdc_fill_valid_i         (eng_mdc_fill_valid_i),
    .mdc_eng_fill_ready_o         (mdc_eng_fill_ready_o),
    .eng_mdc_fill_i               (eng_mdc_fill_i),
    .mdc_eng_evict_valid_o        (mdc_eng_evict_valid_o),
    .eng_mdc_evict_ready_i        (eng_mdc_evict_ready_i),
    .mdc_eng_evict_o              (mdc_eng_evict_o),
    .eng_mdc_invalidate_i         (eng_mdc_invalidate_i),
    .line_valid_q                 (u_lines.line_valid_q),
    .line_dirty_q                 (u_lines.line_dirty_q),
    .line_held_q                  (u_lines.line_held_q),
    .lookup_match                 (u_lines.lookup_match),
    .fill_state_q                 (u_lines.fill_state_q),
    .fill_clean_only_q            (u_lines.fill_clean_only_q),
    .victim_found                 (u_lines.victim_found),
    .victim_way                   (u_lines.victim_way),
    .fill_set                     (u_lines.fill_set),
    .victim_line                  (u_lines.victim_line),
    .leaving                      (u_lines.leaving),
    .update_accept                (u_lines.update_accept),
    .update_match                 (u_lines.update_match),
    .update_write                 (u_lines.update_write),
    .write_line_q                 (u_lines.write_line_q),
    .write_fill_q                 (u_lines.write_fill_q),
    .write_fill_line_q            (u_lines.write_fill_line_q),
    .fill_key_match               (u_lines.fill_key_match),
    .mdc_eng_tag_write_ready_o    (mdc_eng_tag_write_ready_o),
    .eng_mdc_tag_fill_valid_i     (eng_mdc_tag_fill_valid_i),
    .mdc_eng_tag_fill_ready_o     (mdc_eng_tag_fill_ready_o),
    .eng_mdc_tag_fill_slot_i      (eng_mdc_tag_fill_i.slot),
    .eng_mdc_tag_lookup_valid_i   (eng_mdc_tag_lookup_valid_i),
    .mdc_eng_tag_lookup_ready_o   (mdc_eng_tag_lookup_ready_o),
    .mdc_eng_tag_answer_valid_o   (mdc_eng_tag_answer_valid_o),
    .mdc_eng_tag_writeback_valid_o(mdc_eng_tag_writeback_valid_o),
    .eng_mdc_tag_writeback_ready_i(eng_mdc_tag_writeback_ready_i),
    .mdc_eng_tag_writeback_o      (mdc_eng_tag_writeback_o),
    .eng_mdc_tag_ack_valid_i      (eng_mdc_tag_ack_valid_i),
    .eng_mdc_tag_ack_entry_i      (eng_mdc_tag_ack_entry_i),
    .hold_valid_q                 (u_tags.hold_valid_q),
    .hold_issued_q                (u_tags.hold_issued_q),
    .hold_key_q                   (u_tags.hold_key_q),
    .fetch_valid_q                (u_tags.fetch_valid_q),
    .fetch_key_q                  (u_tags.fetch_key_q),
    .tag_op_match                 (u_tags.op_match),
    .tag_lookup_match             (u_tags.lookup_match),
    .tag_lookup_accept            (u_tags.lookup_accept),
    .tag_lookup_hold_match        (u_tags.lookup_hold_match),
    .fetch_alloc                  (u_tags.fetch_alloc),
    .tag_op_state_q               (u_tags.op_state_q),
    .tag_op_valid                 (u_tags.op_valid),
    .tag_op_evict                 (u_tags.op_evict)
);
