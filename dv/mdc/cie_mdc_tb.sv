// Metadata cache testbench

module cie_mdc_tb;
  import cie_pkg::*;
  import cie_mdc_pkg::*;

  // Stop a run that keeps failing or never ends, with a FAIL line the make target counts
  localparam int unsigned ERROR_LIMIT = 200;
  localparam longint unsigned CYCLE_LIMIT = 4_000_000;

  // field positions in counter blocks and nodes
  localparam int unsigned MINOR_BASE = 64;
  localparam int unsigned SLOT_BASE = 64;

  // port timing from the cache's guide, in cycles after fill acceptance
  localparam longint unsigned CLEAN_ONLY_REFUSE_DELAY = 1;
  localparam longint unsigned HELD_SET_REFUSE_DELAY = 1;
  // and of a tag line write-back, in cycles after its eviction read
  localparam longint unsigned TAG_WRITEBACK_DELAY = 3;

  // Give up on a directed fill after this many cycles. A fill that waits in
  // its set for a release would otherwise run into the cycle watchdog.
  localparam int unsigned FILL_WAIT_LIMIT = 64;

  logic clk;
  logic rst_n;

  // counter-and-node array
  logic lookup_valid;
  mdc_lookup_t lookup_req;
  logic lookup_answer_valid;
  mdc_lookup_answer_t lookup_answer;
  logic release_valid;
  mdc_line_t release_line;
  logic update_valid;
  logic update_ready;
  mdc_update_t update_req;
  logic update_answer_valid;
  mdc_update_answer_t update_answer;
  logic read_valid;
  logic read_ready;
  mdc_read_t read_req;
  logic read_answer_valid;
  mdc_read_answer_t read_answer;
  logic fill_valid;
  logic fill_ready;
  mdc_fill_t fill_req;
  logic fill_clean_only;
  logic fill_refused;
  logic fill_blocked;
  logic refuse_held;
  logic refuse_held_seen;
  logic evict_valid;
  logic evict_ready;
  mdc_evict_t evict;
  logic invalidate;

  // tag-line array
  logic tag_write_valid;
  logic tag_write_ready;
  ctr_tag_write_t tag_write_req;
  logic tag_fill_valid;
  logic tag_fill_ready;
  tag_fill_t tag_fill_req;
  logic tag_lookup_valid;
  logic tag_lookup_ready;
  tag_lookup_t tag_lookup_req;
  logic tag_answer_valid;
  tag_answer_t tag_answer;
  logic writeback_valid;
  logic writeback_ready;
  tag_writeback_t writeback;
  logic ack_valid;
  tag_hold_idx_t ack_entry;

  cie_mdc u_dut (
      .clk_i                        (clk),
      .rst_ni                       (rst_n),
      .eng_mdc_lookup_valid_i       (lookup_valid),
      .eng_mdc_lookup_i             (lookup_req),
      .mdc_eng_lookup_valid_o       (lookup_answer_valid),
      .mdc_eng_lookup_o             (lookup_answer),
      .eng_mdc_release_valid_i      (release_valid),
      .eng_mdc_release_line_i       (release_line),
      .eng_mdc_update_valid_i       (update_valid),
      .mdc_eng_update_ready_o       (update_ready),
      .eng_mdc_update_i             (update_req),
      .mdc_eng_update_answer_valid_o(update_answer_valid),
      .mdc_eng_update_answer_o      (update_answer),
      .eng_mdc_read_valid_i         (read_valid),
      .mdc_eng_read_ready_o         (read_ready),
      .eng_mdc_read_i               (read_req),
      .mdc_eng_read_answer_valid_o  (read_answer_valid),
      .mdc_eng_read_answer_o        (read_answer),
      .eng_mdc_fill_valid_i         (fill_valid),
      .mdc_eng_fill_ready_o         (fill_ready),
      .eng_mdc_fill_i               (fill_req),
      .eng_mdc_fill_clean_only_i    (fill_clean_only),
      .mdc_eng_evict_valid_o        (evict_valid),
      .eng_mdc_evict_ready_i        (evict_ready),
      .mdc_eng_evict_o              (evict),
      .eng_mdc_invalidate_i         (invalidate),
      .mdc_eng_fill_refused_o       (fill_refused),
      .mdc_eng_fill_blocked_o       (fill_blocked),
      .eng_mdc_refuse_held_i        (refuse_held),
      .eng_mdc_tag_invalidate_i     (1'b0),
      .eng_mdc_tag_write_valid_i    (tag_write_valid),
      .mdc_eng_tag_write_ready_o    (tag_write_ready),
      .eng_mdc_tag_write_i          (tag_write_req),
      .eng_mdc_tag_fill_valid_i     (tag_fill_valid),
      .mdc_eng_tag_fill_ready_o     (tag_fill_ready),
      .eng_mdc_tag_fill_i           (tag_fill_req),
      .eng_mdc_tag_lookup_valid_i   (tag_lookup_valid),
      .mdc_eng_tag_lookup_ready_o   (tag_lookup_ready),
      .eng_mdc_tag_lookup_i         (tag_lookup_req),
      .mdc_eng_tag_answer_valid_o   (tag_answer_valid),
      .mdc_eng_tag_answer_o         (tag_answer),
      .mdc_eng_tag_writeback_valid_o(writeback_valid),
      .eng_mdc_tag_writeback_ready_i(writeback_ready),
      .mdc_eng_tag_writeback_o      (writeback),
      .eng_mdc_tag_ack_valid_i      (ack_valid),
      .eng_mdc_tag_ack_entry_i      (ack_entry)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // bookkeeping
  longint unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned passed;
  int unsigned failed;
  string seed_name;
  bit trace;

  function automatic void stop_run(string reason);
    $display("[mdc] ERROR cycle %0d: %s", cycle, reason);
    $display("FAIL run stopped: %s", reason);
    $display("[mdc] %0d passed, %0d failed", passed, failed + 1);
    $finish;
  endfunction

  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) begin
      stop_run($sformatf("cycle watchdog, no end after %0d cycles", CYCLE_LIMIT));
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors >= ERROR_LIMIT) begin
      stop_run($sformatf("more than %0d errors", ERROR_LIMIT));
    end
    if (errors <= 30) begin
      $display("[mdc] ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endfunction

  function automatic line_data_t random_line();
    line_data_t data;
    for (int s = 0; s < SLICES; s++) begin
      data[s] = {$urandom(), $urandom()};
    end
    return data;
  endfunction

  function automatic field_t field_mask(int unsigned width);
    return width >= 64 ? '1 : (field_t'(1) << width) - 1;
  endfunction

  function automatic field_t field_get(line_data_t data, int unsigned offset, int unsigned width);
    line_data_t shifted = data >> offset;
    return shifted[0] & field_mask(width);
  endfunction

  function automatic line_data_t field_put(line_data_t data, int unsigned offset,
                                           int unsigned width, field_t value);
    field_t masked = value & field_mask(width);
    line_data_t mask = line_data_t'(field_mask(width)) << offset;
    line_data_t wide = line_data_t'(masked) << offset;
    return (data & ~mask) | (wide & mask);
  endfunction

  function automatic mdc_set_t set_of(meta_key_t key);
    return key.index[MDC_SET_W-1:0];
  endfunction

  function automatic string key_text(meta_key_t key);
    return $sformatf("%s %0d", key.kind == MDC_NODE ? "node" : "block", key.index);
  endfunction

  // Reference model of the counter-and-node array. It holds what must be on
  // chip: every filled line until its eviction is taken, or until a lookup
  // misses it after a fill in its set could have dropped it clean.
  typedef struct {
    line_data_t data;
    bit dirty;
    bit held;
    bit handle_known;
    mdc_line_t handle;
    int unsigned handle_fills;
    int unsigned confirm_fills;
  } model_line_t;

  model_line_t model[meta_key_t];
  line_data_t evicted[meta_key_t];
  int unsigned set_fills[MDC_SETS];
  int unsigned inv_epoch;
  bit fill_busy;
  bit fill_busy_clean_only;
  meta_key_t fill_key;
  int unsigned held_per_set[MDC_SETS];

  typedef struct {
    meta_key_t key;
    bit hold;
    bit present;
    bit droppable;
    bit busy_allowed;
    int unsigned fills;
    int unsigned inv;
  } lookup_rec_t;

  typedef struct {
    mdc_update_t req;
    bit gone_allowed;
    int unsigned inv;
  } update_rec_t;

  typedef struct {
    mdc_read_t req;
    bit gone_allowed;
    int unsigned inv;
  } read_rec_t;

  lookup_rec_t lookup_rec[$];
  update_rec_t update_rec[$];
  read_rec_t read_rec[$];

  // results seen by the directed tests
  int unsigned count_hit;
  int unsigned count_miss;
  int unsigned count_busy;
  int unsigned count_done;
  int unsigned count_gone;
  int unsigned count_overflow;
  int unsigned count_evict;
  int unsigned count_read;
  int unsigned count_fill;
  int unsigned count_refused;
  int unsigned count_blocked;
  longint unsigned fill_accept_cycle;
  longint unsigned refuse_delay;
  bit last_refuse_blocked;
  mdc_lookup_status_e last_lookup_status;
  bit last_lookup_held;
  mdc_update_status_e last_update_status;
  field_t last_old_value;
  bit last_read_hit;

  function automatic void model_clear();
    model.delete();
    evicted.delete();
    foreach (set_fills[s]) begin
      set_fills[s] = 0;
      held_per_set[s] = 0;
    end
    fill_busy = 1'b0;
    lookup_rec.delete();
    update_rec.delete();
    read_rec.delete();
  endfunction

  // ways of a set held by answered hold lookups and not yet released
  function automatic int unsigned held_ways(mdc_set_t set);
    int unsigned count = 0;
    foreach (model[k]) begin
      if (model[k].held && set_of(k) == set) count++;
    end
    return count;
  endfunction

  // an answer of GONE or a missed read is explained by a fill in the set
  // since the handle was learned, by a running fill, or by an invalidate
  function automatic bit gone_explained(meta_key_t key);
    if (!model.exists(key)) return 1'b1;
    if (!model[key].handle_known) return 1'b1;
    if (model[key].handle_fills != set_fills[set_of(key)]) return 1'b1;
    if (fill_busy && set_of(fill_key) == set_of(key)) return 1'b1;
    return 1'b0;
  endfunction

  // stimulus for the next edge
  bit next_lookup;
  mdc_lookup_t next_lookup_req;
  bit next_release;
  mdc_line_t next_release_line;
  bit next_update;
  mdc_update_t next_update_req;
  bit next_read;
  mdc_read_t next_read_req;
  bit next_fill;
  mdc_fill_t next_fill_req;
  bit next_fill_clean_only;
  bit fill_pending;
  bit next_invalidate;
  int unsigned evict_ready_percent;

  // random traffic settings
  bit random_mode;
  int unsigned random_sets;
  int unsigned random_keys_per_set;
  int unsigned percent_lookup;
  int unsigned percent_update;
  int unsigned percent_read;
  int unsigned percent_fill;
  int unsigned percent_hold;
  int unsigned random_held_ways;
  int unsigned refuse_held_percent = 100;
  int unsigned per_mille_invalidate;
  meta_key_t hot_key;
  int unsigned hot_minor;

  function automatic meta_key_t random_key();
    meta_key_t   key;
    int unsigned set = $urandom_range(random_sets - 1) * (MDC_SETS / random_sets);
    key.kind  = mdc_kind_e'($urandom_range(1));
    key.index = META_INDEX_W'(set + MDC_SETS * $urandom_range(random_keys_per_set / 2 - 1));
    return key;
  endfunction

  function automatic bit pick_known(output meta_key_t key);
    meta_key_t keys[$];
    foreach (model[k]) begin
      if (model[k].handle_known) keys.push_back(k);
    end
    if (keys.size() == 0) return 1'b0;
    if (model.exists(hot_key) && model[hot_key].handle_known && $urandom_range(99) < 60) begin
      key = hot_key;
    end else begin
      key = keys[$urandom_range(keys.size()-1)];
    end
    return 1'b1;
  endfunction

  function automatic mdc_update_t make_update(meta_key_t key, int unsigned kind);
    mdc_update_t req;
    int unsigned width;
    int unsigned offset;
    req.line = model[key].handle;
    req.key = key;
    req.value = {$urandom(), $urandom()};
    req.check_major = 1'b0;
    unique case (kind)
      0: begin
        req.op = FIELD_INCREMENT;
        offset = MINOR_BASE + MINOR_W * (key == hot_key ? hot_minor : $urandom_range(63));
        width  = MINOR_W;
      end
      1: begin
        req.op = FIELD_WRITE;
        offset = SLOT_BASE + NODE_TAG_W * $urandom_range(7);
        width  = NODE_TAG_W;
      end
      2: begin
        req.op = FIELD_INCREMENT;
        offset = 0;
        width  = 64;
      end
      default: begin
        req.op = field_op_e'($urandom_range(1));
        width  = $urandom_range(1, 64);
        offset = $urandom_range(LINE_W - width);
      end
    endcase
    req.offset   = LINE_BIT_W'(offset);
    req.width_m1 = FIELD_WIDTH_W'(width - 1);
    return req;
  endfunction

  task automatic random_stimulus();
    meta_key_t   key;
    int unsigned roll;
    if ($urandom_range(99) < percent_lookup) begin
      next_lookup = 1'b1;
      next_lookup_req.key = random_key();
      next_lookup_req.hold = $urandom_range(99) < percent_hold &&
          held_per_set[set_of(next_lookup_req.key)] < random_held_ways;
    end
    if ($urandom_range(99) < 8) begin
      foreach (model[k]) begin
        if (model[k].held && model[k].handle_known && !next_release) begin
          next_release = 1'b1;
          next_release_line = model[k].handle;
        end
      end
    end
    if ($urandom_range(99) < percent_update && pick_known(key)) begin
      roll = $urandom_range(99);
      next_update = 1'b1;
      next_update_req = make_update(key, roll < 55 ? 0 : roll < 75 ? 1 : roll < 85 ? 2 : 3);
    end
    if ($urandom_range(99) < percent_read && pick_known(key)) begin
      next_read = 1'b1;
      next_read_req.line = model[key].handle;
      next_read_req.key = key;
      next_read_req.slices = slice_vec_t'($urandom_range(1, 255));
    end
    if (!fill_busy && !fill_pending && $urandom_range(99) < percent_fill) begin
      key = random_key();
      if (!model.exists(key) && !(evict_valid && evict.key == key)) begin
        next_fill = 1'b1;
        next_fill_req.key = key;
        next_fill_req.dirty = $urandom_range(99) < 30;
        next_fill_req.keep_dirty = 1'b0;
        next_fill_req.data = random_line();
      end
    end
    if ($urandom_range(999) < per_mille_invalidate) begin
      next_invalidate = 1'b1;
    end
    if ($urandom_range(99) < 10) begin
      hot_minor = $urandom_range(63);
      if (pick_known(key)) hot_key = key;
    end
  endtask

  // answers of the previous edges
  task automatic observe_lines();
    lookup_rec_t lookup;
    update_rec_t update;
    read_rec_t read;
    field_t expected;
    int unsigned offset;
    int unsigned width;
    int unsigned held;

    // update answers commit in request order
    if (trace && update_answer_valid)
      $display(
          "[mdc] %0d update answer %s old %h",
          cycle,
          update_answer.status.name(),
          update_answer.old_value
      );
    if (trace && lookup_answer_valid)
      $display(
          "[mdc] %0d lookup answer %s line %0d",
          cycle,
          lookup_answer.status.name(),
          lookup_answer.line
      );
    if (trace && read_answer_valid)
      $display("[mdc] %0d read answer hit %0d", cycle, read_answer.hit);
    if (trace && evict_valid)
      $display("[mdc] %0d evict %s ready %0d", cycle, key_text(evict.key), evict_ready);
    if (update_answer_valid) begin
      check(update_rec.size() != 0, "update answer without a request");
      if (update_rec.size() != 0) begin
        update = update_rec.pop_front();
        offset = int'(update.req.offset);
        width = int'(update.req.width_m1) + 1;
        last_update_status = update_answer.status;
        last_old_value = update_answer.old_value;
        if (update.inv != inv_epoch) begin
          // invalidated since the request
        end else if (update_answer.status == UPDATE_GONE) begin
          count_gone++;
          check(update.gone_allowed || gone_explained(update.req.key), $sformatf(
                "update of %s at line %0d answered GONE", key_text(update.req.key), update.req.line
                ));
          if (model.exists(update.req.key)) model[update.req.key].handle_known = 1'b0;
        end else if (!model.exists(update.req.key)) begin
          fail($sformatf(
               "update of %s answered %s, line not on chip",
               key_text(
                   update.req.key
               ),
               update_answer.status.name()
               ));
        end else begin
          expected = field_get(model[update.req.key].data, offset, width);
          check(update_answer.old_value == expected, $sformatf(
                "update of %s at bit %0d width %0d: old %h, expected %h",
                key_text(
                    update.req.key
                ),
                offset,
                width,
                update_answer.old_value,
                expected
                ));
          if (update.req.op == FIELD_INCREMENT && expected == field_mask(width)) begin
            check(update_answer.status == UPDATE_OVERFLOW, $sformatf(
                  "increment of a full field answered %s", update_answer.status.name()));
            count_overflow++;
          end else begin
            check(update_answer.status == UPDATE_DONE, $sformatf(
                  "update of %s answered %s, expected DONE",
                  key_text(
                      update.req.key
                  ),
                  update_answer.status.name()
                  ));
            count_done++;
            model[update.req.key].data = field_put(
                model[update.req.key].data,
                offset,
                width,
                update.req.op == FIELD_INCREMENT ? expected + 1 : update.req.value
            );
            model[update.req.key].dirty = 1'b1;
          end
        end
      end
    end

    // lookups
    if (lookup_answer_valid) begin
      check(lookup_rec.size() != 0, "lookup answer without a lookup");
      if (lookup_rec.size() != 0) begin
        lookup = lookup_rec.pop_front();
        last_lookup_status = lookup_answer.status;
        last_lookup_held = lookup_answer.held;
        if (lookup.inv != inv_epoch) begin
          check(lookup_answer.status != LOOKUP_HIT || lookup.present,
                "hit on an absent key across an invalidate");
        end else begin
          unique case (lookup_answer.status)
            LOOKUP_HIT: begin
              count_hit++;
              check(lookup.present, $sformatf(
                    "lookup hit on %s, which is not on chip", key_text(lookup.key)));
              check(lookup_answer.line[MDC_LINE_W-1:MDC_WAY_W] == set_of(lookup.key),
                    "lookup hit in another set");
              if (model.exists(lookup.key)) begin
                model[lookup.key].handle_known = 1'b1;
                model[lookup.key].handle = lookup_answer.line;
                model[lookup.key].handle_fills = lookup.fills;
                model[lookup.key].confirm_fills = lookup.fills;
                if (lookup.hold) begin
                  check(lookup_answer.held, "lookup with hold answered without held");
                  if (!model[lookup.key].held) held_per_set[set_of(lookup.key)]++;
                  model[lookup.key].held = 1'b1;
                end
              end
            end
            LOOKUP_MISS: begin
              count_miss++;
              check(!lookup.present || lookup.droppable, $sformatf(
                    "lookup missed %s, which is on chip and dirty, held or just filled",
                    key_text(
                        lookup.key
                    )
                    ));
              if (lookup.present && lookup.droppable && model.exists(lookup.key)) begin
                model.delete(lookup.key);
              end
            end
            LOOKUP_BUSY: begin
              count_busy++;
              check(lookup.busy_allowed, $sformatf(
                    "lookup of %s answered BUSY with no fill running", key_text(lookup.key)));
            end
            default: fail("lookup answer with the reserved status");
          endcase
        end
      end
    end

    // slice reads
    if (read_answer_valid) begin
      check(read_rec.size() != 0, "read answer without a read");
      if (read_rec.size() != 0) begin
        read = read_rec.pop_front();
        last_read_hit = read_answer.hit;
        count_read++;
        if (read.inv != inv_epoch) begin
          // invalidated since the read
        end else if (!read_answer.hit) begin
          check(read.gone_allowed, $sformatf("read of %s missed its line", key_text(read.req.key)));
        end else begin
          for (int s = 0; s < SLICES; s++) begin
            if (read.req.slices[s]) begin
              if (model.exists(read.req.key)) begin
                check(read_answer.data[s] == model[read.req.key].data[s], $sformatf(
                      "read of %s slice %0d: %h, expected %h",
                      key_text(
                          read.req.key
                      ),
                      s,
                      read_answer.data[s],
                      model[read.req.key].data[s]
                      ));
              end else if (evicted.exists(read.req.key)) begin
                check(read_answer.data[s] == evicted[read.req.key][s], $sformatf(
                      "read of evicted %s slice %0d: %h, expected %h",
                      key_text(
                          read.req.key
                      ),
                      s,
                      read_answer.data[s],
                      evicted[read.req.key][s]
                      ));
              end else begin
                fail($sformatf("read hit on %s, which is not on chip", key_text(read.req.key)));
              end
            end
          end
        end
      end
    end

    // dirty victims
    if (evict_valid) begin
      if (!model.exists(evict.key)) begin
        fail($sformatf("eviction of %s, which is not on chip", key_text(evict.key)));
      end else begin
        check(model[evict.key].dirty, $sformatf("eviction of clean %s", key_text(evict.key)));
        check(!model[evict.key].held, $sformatf("eviction of held %s", key_text(evict.key)));
        check(evict.data == model[evict.key].data, $sformatf(
              "eviction of %s carries other content", key_text(evict.key)));
      end
    end

    // a fill is blocked only by a set whose every way is held
    held = held_ways(set_of(fill_key));
    if (fill_blocked) begin
      count_blocked++;
      check(fill_refused, "fill blocked without a refusal");
      check(refuse_held_seen, "fill blocked while held sets were not to be refused");
      check(fill_busy && !fill_busy_clean_only, "fill blocked with no full fill running");
      check(held == MDC_WAYS, $sformatf(
            "fill of %s blocked with %0d of %0d ways held", key_text(fill_key), held, MDC_WAYS));
    end

    // The set is checked in the first cycle after acceptance, and a full
    // fill that finds every way held there must be refused as blocked.
    if (fill_busy && !fill_busy_clean_only && held == MDC_WAYS && refuse_held_seen
        && cycle == fill_accept_cycle + HELD_SET_REFUSE_DELAY) begin
      check(fill_refused && fill_blocked, $sformatf(
            "fill of %s into a held set not refused as blocked", key_text(fill_key)));
    end

    // a refused fill leaves nothing on chip
    if (fill_refused) begin
      if (trace)
        $display("[mdc] %0d fill %s refused blocked %0d", cycle, key_text(fill_key), fill_blocked);
      check(fill_busy, "fill refused with no fill running");
      count_refused++;
      refuse_delay = cycle - fill_accept_cycle;
      last_refuse_blocked = fill_blocked;
      if (model.exists(fill_key)) model.delete(fill_key);
    end

    // a fill has ended once the port is ready again
    if (fill_ready) begin
      fill_busy = 1'b0;
    end
  endtask

  // requests taken at the coming edge, in the order the array sees them
  task automatic accept_lines();
    lookup_rec_t lookup;
    update_rec_t update;
    read_rec_t   read;
    meta_key_t   key;

    if (trace) begin
      if (lookup_valid)
        $display("[mdc] %0d lookup %s hold %0d", cycle, key_text(lookup_req.key), lookup_req.hold);
      if (update_valid)
        $display(
            "[mdc] %0d update %s line %0d ready %0d bit %0d",
            cycle,
            key_text(
                update_req.key
            ),
            update_req.line,
            update_ready,
            update_req.offset
        );
      if (read_valid)
        $display(
            "[mdc] %0d read %s line %0d ready %0d",
            cycle,
            key_text(
                read_req.key
            ),
            read_req.line,
            read_ready
        );
      if (fill_valid)
        $display(
            "[mdc] %0d fill %s ready %0d dirty %0d",
            cycle,
            key_text(
                fill_req.key
            ),
            fill_ready,
            fill_req.dirty
        );
      if (release_valid) $display("[mdc] %0d release line %0d", cycle, release_line);
      if (invalidate) $display("[mdc] %0d invalidate", cycle);
    end
    if (lookup_valid) begin
      key = lookup_req.key;
      lookup.key = key;
      lookup.hold = lookup_req.hold;
      lookup.present = model.exists(key);
      lookup.droppable = lookup.present && !model[key].dirty && !model[key].held
          && model[key].confirm_fills != set_fills[set_of(key)];
      lookup.busy_allowed = (fill_busy && set_of(fill_key) == set_of(key)) ||
          (evict_valid && evict.key == key);
      // a fill already running in the set can still replace the line
      lookup.fills = set_fills[set_of(key)] - int'(fill_busy && set_of(fill_key) == set_of(key));
      lookup.inv = inv_epoch;
      lookup_rec.push_back(lookup);
    end

    if (read_valid && read_ready) begin
      read.req = read_req;
      read.gone_allowed = gone_explained(read_req.key);
      read.inv = inv_epoch;
      read_rec.push_back(read);
    end

    if (update_valid && update_ready) begin
      update.req = update_req;
      update.gone_allowed = gone_explained(update_req.key);
      update.inv = inv_epoch;
      update_rec.push_back(update);
    end

    if (release_valid) begin
      foreach (model[k]) begin
        if (model[k].held && model[k].handle == release_line) begin
          model[k].held = 1'b0;
          held_per_set[set_of(k)]--;
        end
      end
    end

    if (evict_valid && evict_ready && model.exists(evict.key)) begin
      count_evict++;
      evicted[evict.key] = model[evict.key].data;
      model.delete(evict.key);
    end

    if (fill_valid && fill_ready) begin
      fill_pending = 1'b0;
      count_fill++;
      set_fills[set_of(fill_req.key)]++;
      model[fill_req.key] = '{
          data: fill_req.data,
          dirty: fill_req.dirty,
          held: 1'b0,
          handle_known: 1'b0,
          handle: '0,
          handle_fills: 0,
          confirm_fills: set_fills[set_of(fill_req.key)]
      };
      if (evicted.exists(fill_req.key)) evicted.delete(fill_req.key);
      fill_busy = 1'b1;
      fill_busy_clean_only = fill_clean_only;
      fill_key = fill_req.key;
      fill_accept_cycle = cycle;
    end

    if (invalidate) begin
      inv_epoch++;
      model.delete();
      foreach (held_per_set[s]) held_per_set[s] = 0;
      fill_busy = 1'b0;
    end
  endtask

  // Reference model of the tag lines. Every tag has one newest value, the
  // last one written or else its initial memory content, and a lookup hit
  // must return it. Memory takes a write-back when it is acknowledged.
  typedef bit [TAG_KEY_W+SLICE_IDX_W-1:0] tag_ref_t;

  typedef struct {
    bit valid;
    tag_key_t key;
    longint unsigned due;
  } tag_fetch_rec_t;

  typedef struct {
    tag_hold_idx_t entry;
    tag_key_t key;
    slice_vec_t strobe;
    line_data_t data;
    longint unsigned due;
  } tag_wb_rec_t;

  typedef struct {
    tag_key_t key;
    int unsigned index;
    data_tag_t expected;
  } tag_lookup_rec_t;

  data_tag_t tag_newest[tag_ref_t];
  data_tag_t tag_memory[tag_ref_t];
  data_tag_t tag_history[tag_ref_t][$];
  tag_fetch_rec_t tag_fetch[TAG_FETCH_SLOTS];
  tag_wb_rec_t tag_wb[$];
  tag_lookup_rec_t tag_lookup_rec[$];
  bit tag_wb_seen;
  bit tag_ready_seen;
  longint unsigned tag_evict_reads[$];
  longint unsigned tag_timed_read;
  bit tag_timed_valid;
  int unsigned count_tag_timed;
  bit tag_fill_pending;
  int unsigned writeback_ready_percent;
  int unsigned ack_percent;
  int unsigned ack_delay_max;
  int unsigned fill_delay_max;
  int unsigned fill_error_percent;
  bit fills_enabled;

  int unsigned count_tag_hit;
  int unsigned count_tag_miss;
  int unsigned count_tag_pending;
  int unsigned count_tag_busy;
  int unsigned count_tag_write;
  int unsigned count_tag_fill;
  int unsigned count_tag_writeback;
  int unsigned count_tag_ack;
  tag_status_e last_tag_status;
  data_tag_t last_tag_value;

  function automatic tag_ref_t tag_ref(tag_key_t key, int unsigned index);
    return {key, SLICE_IDX_W'(index)};
  endfunction

  function automatic data_tag_t tag_initial(tag_ref_t reference);
    return data_tag_t'(reference) * 64'h9E37_79B9_7F4A_7C15 ^ 64'h5A5A_0000_0000_A5A5;
  endfunction

  function automatic data_tag_t tag_newest_value(tag_ref_t reference);
    return tag_newest.exists(reference) ? tag_newest[reference] : tag_initial(reference);
  endfunction

  function automatic data_tag_t tag_memory_value(tag_ref_t reference);
    return tag_memory.exists(reference) ? tag_memory[reference] : tag_initial(reference);
  endfunction

  // position of a value in the tag's write history, -1 if never written
  function automatic int tag_age(tag_ref_t reference, data_tag_t value);
    int position = -1;
    if (tag_history.exists(reference)) begin
      foreach (tag_history[reference][i]) begin
        if (tag_history[reference][i] == value) position = i;
      end
    end
    return position;
  endfunction

  function automatic bit tag_fetching(tag_key_t key);
    foreach (tag_fetch[f]) begin
      if (tag_fetch[f].valid && tag_fetch[f].key == key) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit tag_writing(tag_key_t key);
    foreach (tag_wb[i]) begin
      if (tag_wb[i].key == key) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic string tag_text(tag_key_t key);
    return $sformatf("tag line %0d", key);
  endfunction

  function automatic void tag_model_clear();
    foreach (tag_fetch[f]) tag_fetch[f].valid = 1'b0;
    tag_wb.delete();
    tag_lookup_rec.delete();
    tag_wb_seen = 1'b0;
    tag_fill_pending = 1'b0;
    tag_ready_seen = 1'b0;
    tag_evict_reads.delete();
    tag_timed_valid = 1'b0;
  endfunction

  // tag stimulus for the next edge
  bit next_tag_write;
  ctr_tag_write_t next_tag_write_req;
  bit next_tag_lookup;
  tag_lookup_t next_tag_lookup_req;
  bit random_tags;
  int unsigned random_tag_sets;
  int unsigned random_tag_keys;
  int unsigned percent_tag_write;
  int unsigned percent_tag_lookup;

  function automatic tag_key_t random_tag_key();
    int unsigned set = $urandom_range(random_tag_sets - 1) * (TAG_SETS / random_tag_sets);
    return TAG_KEY_W'(set + TAG_SETS * $urandom_range(random_tag_keys - 1));
  endfunction

  function automatic ctr_tag_write_t make_tag_write(tag_key_t key, int unsigned index,
                                                    data_tag_t tag);
    ctr_tag_write_t write;
    write.page = page_idx_t'(key >> 3);
    write.line = {key[2:0], SLICE_IDX_W'(index)};
    write.tag  = tag;
    return write;
  endfunction

  function automatic tag_lookup_t make_tag_lookup(tag_key_t key, int unsigned index);
    tag_lookup_t lookup;
    lookup.page = page_idx_t'(key >> 3);
    lookup.line = {key[2:0], SLICE_IDX_W'(index)};
    return lookup;
  endfunction

  function automatic tag_key_t tag_key_of(page_idx_t page, line_idx_t line);
    return {page, line[LINE_INDEX_W-1:SLICE_IDX_W]};
  endfunction

  task automatic random_tag_stimulus();
    if ($urandom_range(99) < percent_tag_write) begin
      next_tag_write = 1'b1;
      next_tag_write_req =
          make_tag_write(random_tag_key(), $urandom_range(7), {$urandom(), $urandom()});
    end
    if ($urandom_range(99) < percent_tag_lookup) begin
      next_tag_lookup = 1'b1;
      next_tag_lookup_req = make_tag_lookup(random_tag_key(), $urandom_range(7));
    end
  endtask

  // answers, write-backs and acknowledges of the tag lines
  task automatic observe_tags();
    tag_lookup_rec_t lookup;
    tag_ref_t reference;
    longint unsigned evict_read;
    if (trace && tag_answer_valid) begin
      $display("[mdc] %0d tag answer %s slot %0d tag %h", cycle, tag_answer.status.name(),
               tag_answer.slot, tag_answer.tag);
    end
    if (trace && writeback_valid) begin
      $display("[mdc] %0d write-back %s entry %0d strobe %b ready %0d", cycle, tag_text(
               writeback.key), writeback.entry, writeback.strobe, writeback_ready);
    end

    if (tag_answer_valid) begin
      check(tag_lookup_rec.size() != 0, "tag answer without a lookup");
      if (tag_lookup_rec.size() != 0) begin
        lookup = tag_lookup_rec.pop_front();
        last_tag_status = tag_answer.status;
        last_tag_value = tag_answer.tag;
        unique case (tag_answer.status)
          TAG_HIT: begin
            count_tag_hit++;
            check(tag_answer.tag == lookup.expected, $sformatf(
                  "%s tag %0d: %h, expected %h",
                  tag_text(
                      lookup.key
                  ),
                  lookup.index,
                  tag_answer.tag,
                  lookup.expected
                  ));
          end
          TAG_MISS: begin
            count_tag_miss++;
            check(!tag_writing(lookup.key), $sformatf(
                  "RULE_TAG_HOLD: %s missed while its write-back waits for memory",
                  tag_text(
                      lookup.key
                  )
                  ));
            check(!tag_fetching(lookup.key), $sformatf(
                  "%s missed again while fetched", tag_text(lookup.key)));
            check(!tag_fetch[tag_answer.slot].valid, "fetch started in a busy slot");
            tag_fetch[tag_answer.slot] = '{
                valid: 1'b1,
                key: lookup.key,
                due: cycle + 64'($urandom_range(3, fill_delay_max))
            };
          end
          TAG_PENDING: begin
            count_tag_pending++;
            check(tag_fetch[tag_answer.slot].valid && tag_fetch[tag_answer.slot].key == lookup.key,
                  $sformatf(
                  "%s joined slot %0d, which fetches another line",
                  tag_text(
                      lookup.key
                  ),
                  tag_answer.slot
                  ));
          end
          default: count_tag_busy++;
        endcase
      end
    end

    // RULE_TAG_WRITEBACK_CYCLE: an eviction read is the one cycle in which a
    // lookup is refused. Its write-back must come exactly TAG_WRITEBACK_DELAY
    // cycles later when the port is idle in the cycle after the read and no
    // other evicted line waits to be offered.
    if (tag_lookup_ready) begin
      tag_ready_seen = 1'b1;
    end else if (tag_ready_seen) begin
      tag_evict_reads.push_back(cycle);
    end
    if (!writeback_valid && tag_evict_reads.size() == 1 && tag_evict_reads[0] == cycle - 1) begin
      tag_timed_read  = tag_evict_reads[0];
      tag_timed_valid = 1'b1;
    end
    if (writeback_valid && !tag_wb_seen) begin
      check(tag_evict_reads.size() != 0, "write-back offered without an eviction read");
      if (tag_evict_reads.size() != 0) begin
        evict_read = tag_evict_reads.pop_front();
        if (tag_timed_valid && evict_read == tag_timed_read) begin
          tag_timed_valid = 1'b0;
          count_tag_timed++;
          check(cycle - evict_read == TAG_WRITEBACK_DELAY, $sformatf(
                "RULE_TAG_WRITEBACK_CYCLE: write-back of %s offered %0d cycles after its eviction read, expected %0d",
                tag_text(
                    writeback.key
                ),
                cycle - evict_read,
                TAG_WRITEBACK_DELAY
                ));
        end
      end
    end

    // write-backs: newest or older written values, one at a time per line
    if (writeback_valid && !tag_wb_seen) begin
      tag_wb_seen = 1'b1;
      check(writeback.strobe != '0, "write-back without a dirty tag");
      check(!tag_fetching(writeback.key), $sformatf(
            "RULE_TAG_FETCH_ORDER: write-back of %s while it is fetched", tag_text(writeback.key)));
      check(!tag_writing(writeback.key), $sformatf(
            "RULE_TAG_HOLD: second write-back of %s before the first was acknowledged",
            tag_text(
                writeback.key
            )
            ));
      for (int i = 0; i < SLICES; i++) begin
        if (writeback.strobe[i]) begin
          reference = tag_ref(writeback.key, i);
          check(tag_age(reference, writeback.data[i]) >= 0, $sformatf(
                "write-back of %s tag %0d carries %h, never written",
                tag_text(
                    writeback.key
                ),
                i,
                writeback.data[i]
                ));
        end
      end
    end
  endtask

  task automatic accept_tags();
    tag_lookup_rec_t lookup;
    tag_ref_t reference;
    int pick;
    if (trace) begin
      if (tag_lookup_valid) begin
        $display("[mdc] %0d tag lookup %s tag %0d ready %0d", cycle, tag_text(
                 tag_key_of(tag_lookup_req.page, tag_lookup_req.line)),
                 tag_lookup_req.line[SLICE_IDX_W-1:0], tag_lookup_ready);
      end
      if (tag_write_valid) begin
        $display("[mdc] %0d tag write %s tag %0d ready %0d", cycle, tag_text(
                 tag_key_of(tag_write_req.page, tag_write_req.line)),
                 tag_write_req.line[SLICE_IDX_W-1:0], tag_write_ready);
      end
      if (tag_fill_valid) begin
        $display("[mdc] %0d tag fill slot %0d ready %0d error %0d key %0d data %h", cycle,
                 tag_fill_req.slot, tag_fill_ready, tag_fill_req.error,
                 tag_fetch[tag_fill_req.slot].key, tag_fill_req.data);
      end
      if (ack_valid) $display("[mdc] %0d tag acknowledge entry %0d", cycle, ack_entry);
    end

    if (tag_lookup_valid && tag_lookup_ready) begin
      lookup.key = tag_key_of(tag_lookup_req.page, tag_lookup_req.line);
      lookup.index = int'(tag_lookup_req.line[SLICE_IDX_W-1:0]);
      lookup.expected = tag_newest_value(tag_ref(lookup.key, lookup.index));
      tag_lookup_rec.push_back(lookup);
    end

    if (tag_write_valid && tag_write_ready) begin
      count_tag_write++;
      reference = tag_ref(
          tag_key_of(
              tag_write_req.page, tag_write_req.line
          ),
          int'(tag_write_req.line[SLICE_IDX_W-1:0])
      );
      tag_newest[reference] = tag_write_req.tag;
      tag_history[reference].push_back(tag_write_req.tag);
    end

    if (tag_fill_valid && tag_fill_ready) begin
      count_tag_fill++;
      tag_fill_pending = 1'b0;
      tag_fetch[tag_fill_req.slot].valid = 1'b0;
    end

    if (writeback_valid && writeback_ready) begin
      count_tag_writeback++;
      tag_wb_seen = 1'b0;
      tag_wb.push_back('{entry: writeback.entry, key: writeback.key, strobe: writeback.strobe,
                       data: writeback.data, due: cycle + 64'($urandom_range(1, ack_delay_max))});
    end

    // memory performs an acknowledged write, possibly out of order
    if (ack_valid) begin
      pick = -1;
      foreach (tag_wb[i]) begin
        if (tag_wb[i].entry == ack_entry && pick < 0) pick = i;
      end
      if (pick >= 0) begin
        count_tag_ack++;
        for (int i = 0; i < SLICES; i++) begin
          if (tag_wb[pick].strobe[i]) begin
            reference = tag_ref(tag_wb[pick].key, i);
            check(tag_age(reference, tag_wb[pick].data[i]) >= tag_age(
                  reference, tag_memory_value(reference)), $sformatf(
                  "memory copy of %s tag %0d would go back to an older value",
                  tag_text(
                      tag_wb[pick].key
                  ),
                  i
                  ));
            tag_memory[reference] = tag_wb[pick].data[i];
          end
        end
        tag_wb.delete(pick);
      end
    end
  endtask

  // fills and acknowledges driven by the memory side of the bench
  task automatic drive_tag_memory();
    int candidates[$];
    tag_key_t key;
    if (!tag_fill_pending && fills_enabled) begin
      foreach (tag_fetch[f]) begin
        if (tag_fetch[f].valid && tag_fetch[f].due <= cycle && !tag_fill_pending) begin
          key = tag_fetch[f].key;
          tag_fill_pending = 1'b1;
          tag_fill_req.slot = tag_fetch_idx_t'(f);
          tag_fill_req.error = $urandom_range(99) < fill_error_percent;
          for (int i = 0; i < SLICES; i++) begin
            tag_fill_req.data[i] = tag_memory_value(tag_ref(key, i));
          end
        end
      end
    end
    tag_fill_valid = tag_fill_pending;

    ack_valid = 1'b0;
    foreach (tag_wb[i]) begin
      if (tag_wb[i].due <= cycle) candidates.push_back(i);
    end
    if (candidates.size() != 0 && $urandom_range(99) < ack_percent) begin
      ack_valid = 1'b1;
      ack_entry = tag_wb[candidates[$urandom_range(candidates.size()-1)]].entry;
    end
    writeback_ready = $urandom_range(99) < writeback_ready_percent;
  endtask

  // one clock cycle: answers of the last edge, then the requests of the next
  task automatic clear_next();
    next_lookup = 1'b0;
    next_release = 1'b0;
    next_update = 1'b0;
    next_read = 1'b0;
    next_fill = 1'b0;
    next_fill_clean_only = 1'b0;
    next_invalidate = 1'b0;
    next_tag_write = 1'b0;
    next_tag_lookup = 1'b0;
  endtask

  // The cycle work runs in one process, so the tests only wait for it.
  event tick_done;

  always begin
    @(negedge clk);
    cycle++;
    if (rst_n) begin
      observe_lines();
      observe_tags();
    end
    if (random_mode && rst_n) begin
      random_stimulus();
    end
    if (random_tags && rst_n) begin
      random_tag_stimulus();
    end
    tag_write_valid = next_tag_write;
    tag_write_req = next_tag_write_req;
    tag_lookup_valid = next_tag_lookup;
    tag_lookup_req = next_tag_lookup_req;
    drive_tag_memory();
    lookup_valid = next_lookup;
    lookup_req = next_lookup_req;
    release_valid = next_release;
    release_line = next_release_line;
    update_valid = next_update;
    update_req = next_update_req;
    read_valid = next_read;
    read_req = next_read_req;
    if (next_fill) begin
      fill_pending = 1'b1;
      fill_req = next_fill_req;
      fill_clean_only = next_fill_clean_only;
    end
    fill_valid  = fill_pending;
    invalidate  = next_invalidate;
    evict_ready = $urandom_range(99) < evict_ready_percent;
    refuse_held = $urandom_range(99) < refuse_held_percent;
    clear_next();
    #1;
    if (rst_n) begin
      accept_lines();
      accept_tags();
    end

    // the cache registers the refusal input
    refuse_held_seen = refuse_held;
    ->tick_done;
  end

  task automatic tick();
    @(tick_done);
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    clear_next();
    fill_pending = 1'b0;
    run(4);
    rst_n = 1'b1;
    model_clear();
    tag_model_clear();
    run(2);
  endtask

  // drain the answers in flight
  task automatic settle();
    bit saved = random_mode;
    random_mode = 1'b0;
    run(4);
    while (fill_pending || fill_busy || evict_valid) begin
      evict_ready_percent = 100;
      tick();
    end
    random_mode = saved;
  endtask

  // test framing
  int unsigned test_errors;
  int unsigned test_checks;
  string test_name;

  task automatic begin_test(string name);
    test_name   = name;
    test_errors = errors;
    test_checks = checks;
    $display("[mdc] test %s", name);
  endtask

  task automatic end_test();
    if (checks == test_checks) begin
      fail("no result was checked");
    end
    if (errors == test_errors) begin
      passed++;
      $display("PASS %s (%0d checks)", test_name, checks - test_checks);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, errors - test_errors);
    end
  endtask

  // directed helpers
  function automatic meta_key_t make_key(mdc_kind_e kind, int unsigned set, int unsigned tag);
    meta_key_t key;
    key.kind  = kind;
    key.index = META_INDEX_W'(set + MDC_SETS * tag);
    return key;
  endfunction

  task automatic fill_line(meta_key_t key, bit dirty, bit pristine = 1'b0);
    next_fill = 1'b1;
    next_fill_req = '{
        key: key,
        dirty: dirty,
        keep_dirty: 1'b0,
        data: pristine ? '0 : random_line()
    };
    tick();
    while (fill_pending || fill_busy) tick();
  endtask

  task automatic lookup_line(meta_key_t key, bit hold, bit keep = 1'b0);
    next_lookup = 1'b1;
    next_lookup_req = '{key: key, hold: hold, keep: keep};
    tick();
    tick();
  endtask

  task automatic update_line(meta_key_t key, field_op_e op, int unsigned offset, int unsigned width,
                             field_t value);
    next_update = 1'b1;
    next_update_req = '{
        line: model[key].handle,
        key: key,
        op: op,
        offset: LINE_BIT_W'(offset),
        width_m1: FIELD_WIDTH_W'(width - 1),
        value: value,
        check_major: 1'b0
    };
  endtask

  task automatic release_key(meta_key_t key);
    next_release = 1'b1;
    next_release_line = model[key].handle;
    tick();
  endtask

  // tests

  // RULE_SLICE_FORWARD: increments of one minor in consecutive cycles
  task automatic test_slice_forward();
    meta_key_t   key = make_key(MDC_COUNTER, 3, 1);
    int unsigned done_before;
    begin_test("slice_forward");
    evict_ready_percent = 100;
    fill_line(key, 1'b0, 1'b1);
    lookup_line(key, 1'b0);
    done_before = count_done;

    // one minor, 60 back-to-back increments with a read after each
    for (int i = 0; i < 60; i++) begin
      update_line(key, FIELD_INCREMENT, MINOR_BASE + MINOR_W * 5, MINOR_W, '0);
      next_read = 1'b1;
      next_read_req = '{
          line: model[key].handle,
          key: key,
          slices: 8'h01 << ((MINOR_BASE + MINOR_W * 5) / 64)
      };
      check(update_ready, "update port not ready during the stream");
      tick();
    end
    run(3);
    check(field_get(model[key].data, MINOR_BASE + MINOR_W * 5, MINOR_W) == 60,
          "minor 5 did not reach 60");

    // two minors in one slice, alternating
    for (int i = 0; i < 40; i++) begin
      update_line(key, FIELD_INCREMENT, MINOR_BASE + MINOR_W * (i % 2 == 1 ? 2 : 6), MINOR_W, '0);
      tick();
    end

    // minor 9 straddles slices 1 and 2, and slot 1 straddles slices 1 and 2 of a node
    for (int i = 0; i < 30; i++) begin
      update_line(key, FIELD_INCREMENT,
                  MINOR_BASE + MINOR_W * (i % 3 == 0 ? 9 : i % 3 == 1 ? 8 : 10), MINOR_W, '0);
      tick();
    end
    for (int i = 0; i < 20; i++) begin
      update_line(key, FIELD_WRITE, SLOT_BASE + NODE_TAG_W * (i % 2), NODE_TAG_W, {
                  $urandom(), $urandom()});
      tick();
    end
    run(4);
    check(count_done - done_before == 150, $sformatf(
          "%0d of 150 updates done", count_done - done_before));
    end_test();
  endtask

  // RULE_EVICT_STALL: a fill whose only candidate takes a slice write every cycle
  task automatic test_evict_stall();
    meta_key_t keys[4];
    meta_key_t newcomer = make_key(MDC_NODE, 5, 9);
    int unsigned gone_before;
    int unsigned done_before;
    begin_test("evict_stall");
    evict_ready_percent = 100;
    for (int w = 0; w < 4; w++) begin
      keys[w] = make_key(MDC_COUNTER, 5, w);
      fill_line(keys[w], 1'b1, 1'b1);
      lookup_line(keys[w], w != 0);
    end

    // increments on the only candidate every cycle while the fill waits
    next_fill = 1'b1;
    next_fill_req = '{key: newcomer, dirty: 1'b0, keep_dirty: 1'b0, data: random_line()};
    done_before = count_done;
    for (int i = 0; i < 50; i++) begin
      update_line(keys[0], FIELD_INCREMENT, MINOR_BASE + MINOR_W * 20, MINOR_W, '0);
      tick();
    end
    run(3);
    check(count_done - done_before == 50, "increments lost while the fill waited");
    check(fill_busy || fill_pending, "fill finished although its victim took a write every cycle");

    // every other cycle: the victim leaves between two writes and later ones are GONE
    gone_before = count_gone;
    for (int i = 0; i < 60; i++) begin
      if (i % 3 == 0 && model.exists(keys[0]) && model[keys[0]].handle_known) begin
        update_line(keys[0], FIELD_INCREMENT, MINOR_BASE + MINOR_W * 20, MINOR_W, '0);
      end
      tick();
    end
    settle();
    check(count_gone > gone_before, "no increment was refused after the victim left");
    check(!model.exists(keys[0]), "victim still on chip");
    check(evicted.exists(keys[0]), "victim was not evicted");
    for (int w = 1; w < 4; w++) release_key(keys[w]);
    end_test();
  endtask

  // The block of a write lookup goes after every other line of its set.
  task automatic test_keep_victim();
    meta_key_t keys[4];
    meta_key_t kept = make_key(MDC_COUNTER, 2, 3);
    meta_key_t first = make_key(MDC_NODE, 2, 20);
    meta_key_t fill_key = make_key(MDC_NODE, 4, 20);
    int unsigned evictions;
    begin_test("keep_victim");
    evict_ready_percent = 100;
    for (int w = 0; w < 3; w++) begin
      keys[w] = make_key(MDC_COUNTER, 2, w);
      fill_line(keys[w], 1'b1, 1'b1);
    end
    fill_line(kept, 1'b0);
    lookup_line(kept, 1'b0, 1'b1);

    // a clean kept block outlasts the dirty lines
    evictions = evicted.size();
    fill_line(first, 1'b0);
    settle();
    check(evicted.size() == evictions + 1, "no dirty line left the set for the fill");
    lookup_line(kept, 1'b0);
    check(last_lookup_status == LOOKUP_HIT, "kept clean block evicted ahead of dirty lines");

    // its increment ends the keep, and then the clean line goes first
    update_line(kept, FIELD_INCREMENT, MINOR_BASE, MINOR_W, '0);
    tick();
    settle();
    evictions = evicted.size();
    fill_line(make_key(MDC_NODE, 2, 21), 1'b0);
    settle();
    check(evicted.size() == evictions, "a dirty line left while a clean one was free to go");
    lookup_line(first, 1'b0);
    check(last_lookup_status == LOOKUP_MISS, "clean line stayed after the keep ended");

    // a set of kept blocks still takes a fill
    for (int w = 0; w < 4; w++) begin
      keys[w] = make_key(MDC_COUNTER, 4, w);
      fill_line(keys[w], 1'b0);
      lookup_line(keys[w], 1'b0, 1'b1);
    end
    fill_line(fill_key, 1'b0);
    settle();
    lookup_line(fill_key, 1'b0);
    check(last_lookup_status == LOOKUP_HIT, "fill into a set of kept blocks not installed");
    end_test();
  endtask

  task automatic fill_clean_only_line(meta_key_t key);
    next_fill = 1'b1;
    next_fill_clean_only = 1'b1;
    next_fill_req = '{key: key, dirty: 1'b0, keep_dirty: 1'b0, data: random_line()};
    tick();
    while (fill_pending || fill_busy) tick();
  endtask

  // RULE_CLEAN_ONLY_FILL: a clean-only fill takes a free or clean way at once,
  // and is otherwise refused without an eviction
  task automatic test_clean_only_fill();
    meta_key_t keys[4];
    meta_key_t first = make_key(MDC_NODE, 12, 30);
    meta_key_t second = make_key(MDC_NODE, 12, 31);
    meta_key_t third = make_key(MDC_NODE, 12, 32);
    int unsigned evictions;
    int unsigned refusals;
    begin_test("clean_only_fill");
    evict_ready_percent = 100;
    for (int w = 0; w < 4; w++) begin
      keys[w] = make_key(MDC_COUNTER, 12, w);
      fill_line(keys[w], 1'b1);
    end

    // refuse when every way is dirty
    evictions = count_evict;
    refusals  = count_refused;
    fill_clean_only_line(first);
    check(count_refused == refusals + 1, "clean-only fill into a dirty set was not refused");
    check(refuse_delay == CLEAN_ONLY_REFUSE_DELAY, $sformatf(
          "refusal %0d cycles after acceptance, expected %0d", refuse_delay, CLEAN_ONLY_REFUSE_DELAY
          ));
    check(count_evict == evictions, "clean-only fill evicted a dirty line");
    lookup_line(first, 1'b0);
    check(last_lookup_status == LOOKUP_MISS, "refused fill was installed");
    for (int w = 0; w < 4; w++) begin
      lookup_line(keys[w], 1'b0);
      check(last_lookup_status == LOOKUP_HIT, "dirty line lost to a refused fill");
    end

    // the default fill into the same set still evicts a dirty line
    fill_line(first, 1'b0);
    settle();
    check(count_evict == evictions + 1, "default fill did not evict a dirty line");

    // take the clean way without an eviction
    evictions = count_evict;
    refusals  = count_refused;
    fill_clean_only_line(second);
    settle();
    check(count_refused == refusals, "clean-only fill refused with a clean way in its set");
    check(count_evict == evictions, "clean-only fill evicted a dirty line");
    lookup_line(second, 1'b0);
    check(last_lookup_status == LOOKUP_HIT, "clean-only fill not installed");
    lookup_line(first, 1'b0);
    check(last_lookup_status == LOOKUP_MISS, "clean line not replaced by the clean-only fill");

    // refuse rather than wait for a held clean way
    lookup_line(second, 1'b1);
    refusals = count_refused;
    fill_clean_only_line(third);
    check(count_refused == refusals + 1, "clean-only fill waited for a held clean way");
    check(count_evict == evictions, "clean-only fill evicted a dirty line");
    release_key(second);
    settle();
    end_test();
  endtask

  // offer a fill and wait a bounded time for it to end
  task automatic offer_fill(meta_key_t key, bit dirty, bit keep_dirty, output bit ended);
    next_fill = 1'b1;
    next_fill_req = '{key: key, dirty: dirty, keep_dirty: keep_dirty, data: random_line()};
    tick();
    for (int i = 0; i < FILL_WAIT_LIMIT && (fill_pending || fill_busy); i++) tick();
    ended = !(fill_pending || fill_busy);
  endtask

  task automatic read_whole(meta_key_t key);
    next_read = 1'b1;
    next_read_req = '{line: model[key].handle, key: key, slices: '1};
    tick();
    tick();
    check(last_read_hit, $sformatf("read of %s missed its line", key_text(key)));
  endtask

  task automatic release_set(mdc_set_t set);
    foreach (model[k]) begin
      if (model[k].held && model[k].handle_known && set_of(k) == set) release_key(k);
    end
  endtask

  // expect a full fill into a held set to be refused as blocked, and report
  // whether it ended at all
  task automatic expect_blocked(meta_key_t key, bit keep_dirty, output bit ended);
    int unsigned evictions = count_evict;
    int unsigned refusals = count_refused;
    int unsigned blocks = count_blocked;
    offer_fill(key, 1'b0, keep_dirty, ended);
    check(ended, $sformatf(
          "fill of %s with keep_dirty %0d into a held set still waits after %0d cycles",
          key_text(
              key
          ),
          keep_dirty,
          FILL_WAIT_LIMIT
          ));
    if (!ended) return;
    check(count_refused == refusals + 1, $sformatf(
          "fill of %s with keep_dirty %0d into a held set not refused", key_text(key), keep_dirty));
    check(count_blocked == blocks + 1 && last_refuse_blocked, $sformatf(
          "fill of %s with keep_dirty %0d refused without blocked", key_text(key), keep_dirty));
    check(refuse_delay == HELD_SET_REFUSE_DELAY, $sformatf(
          "refusal %0d cycles after acceptance, expected %0d", refuse_delay, HELD_SET_REFUSE_DELAY
          ));
    check(count_evict == evictions && !evict_valid, "fill into a held set offered an eviction");
    lookup_line(key, 1'b0);
    check(last_lookup_status == LOOKUP_MISS, $sformatf(
          "refused fill of %s was installed", key_text(key)));
  endtask

  // check that the held ways from first to last are still there, then free the set
  task automatic close_held_set(mdc_set_t set, meta_key_t keys[4], int first, int last);
    for (int w = first; w <= last; w++) begin
      lookup_line(keys[w], 1'b0);
      check(last_lookup_status == LOOKUP_HIT && last_lookup_held, $sformatf(
            "held %s lost or unheld", key_text(keys[w])));
    end
    release_set(set);
    settle();
    end_test();
  endtask

  // A full fill into a set whose every way is held is refused as blocked in
  // the cycle after acceptance, and takes a way once one is released.
  task automatic test_held_set_refusal();
    mdc_set_t set = 6;
    meta_key_t keys[4];
    meta_key_t newcomer = make_key(MDC_NODE, int'(set), 40);
    meta_key_t second = make_key(MDC_NODE, int'(set), 41);
    meta_key_t other = make_key(MDC_COUNTER, 8, 40);
    int unsigned evictions;
    int unsigned refusals;
    bit ended;
    begin_test("held_set_refusal");
    evict_ready_percent = 100;

    // hold every way, dirty and clean lines in turn
    for (int w = 0; w < 4; w++) begin
      keys[w] = make_key(MDC_COUNTER, int'(set), w);
      fill_line(keys[w], w % 2 == 0);
      lookup_line(keys[w], 1'b1);
      check(last_lookup_status == LOOKUP_HIT && last_lookup_held, $sformatf(
            "hold lookup of %s not answered held", key_text(keys[w])));
    end
    check(held_ways(set) == MDC_WAYS, "set not fully held");

    // refuse the fill with and without keep_dirty
    for (int keep = 0; keep < 2; keep++) begin
      expect_blocked(newcomer, keep[0], ended);
      if (!ended) break;
      for (int w = 0; w < 4; w++) begin
        lookup_line(keys[w], 1'b0);
        check(last_lookup_status == LOOKUP_HIT && last_lookup_held, $sformatf(
              "held %s lost or unheld after a refused fill", key_text(keys[w])));
        read_whole(keys[w]);
      end
    end

    // free the set and leave if the fill hangs, as the refusal is missing
    if (!ended) begin
      release_set(set);
      settle();
      end_test();
      return;
    end

    // without the refusal the fill waits for a way, and is refused once asked
    refuse_held_percent = 0;
    refusals = count_refused;
    offer_fill(newcomer, 1'b0, 1'b0, ended);
    check(!ended && count_refused == refusals, $sformatf(
          "fill into a held set ended within %0d cycles without the refusal", FILL_WAIT_LIMIT));
    refuse_held_percent = 100;
    for (int i = 0; i < FILL_WAIT_LIMIT && (fill_pending || fill_busy); i++) tick();
    check(!(fill_pending || fill_busy) && count_refused == refusals + 1 && last_refuse_blocked,
          "waiting fill into a held set not refused as blocked once the refusal was asked");

    // the fill port is free for another set
    refusals = count_refused;
    offer_fill(other, 1'b0, 1'b0, ended);
    check(ended && count_refused == refusals, "fill into another set not taken after the refusal");
    lookup_line(other, 1'b0);
    check(last_lookup_status == LOOKUP_HIT, "fill into another set not installed");

    // a released clean way takes the fill without an eviction
    release_key(keys[1]);
    evictions = count_evict;
    refusals  = count_refused;
    offer_fill(newcomer, 1'b0, 1'b0, ended);
    check(ended && count_refused == refusals, "fill refused after a clean way was released");
    check(count_evict == evictions, "fill evicted a line although a clean way was released");
    lookup_line(newcomer, 1'b1);
    check(last_lookup_status == LOOKUP_HIT, "fill into the released clean way not installed");
    lookup_line(keys[1], 1'b0);
    check(last_lookup_status == LOOKUP_MISS, "released clean line not replaced");

    // hold the set again, then a released dirty way goes through an eviction
    check(held_ways(set) == MDC_WAYS, "set not fully held again");
    expect_blocked(second, 1'b0, ended);
    release_key(keys[0]);
    evictions = count_evict;
    refusals  = count_refused;
    offer_fill(second, 1'b0, 1'b0, ended);
    check(ended && count_refused == refusals, "fill refused after a dirty way was released");
    check(count_evict == evictions + 1 && evicted.exists(keys[0]),
          "released dirty line was not evicted for the fill");
    lookup_line(second, 1'b0);
    check(last_lookup_status == LOOKUP_HIT, "fill into the released dirty way not installed");
    close_held_set(set, keys, 2, 3);
  endtask

  // With three ways held and the fourth dirty, the fill evicts the dirty way,
  // and keep_dirty refuses it without blocked.
  task automatic test_held_set_dirty_way();
    mdc_set_t set = 10;
    meta_key_t keys[4];
    meta_key_t newcomer = make_key(MDC_NODE, int'(set), 40);
    int unsigned evictions;
    int unsigned refusals;
    int unsigned blocks;
    bit ended;
    begin_test("held_set_dirty_way");
    evict_ready_percent = 100;
    for (int w = 0; w < 4; w++) begin
      keys[w] = make_key(MDC_COUNTER, int'(set), w);
      fill_line(keys[w], w != 1);
      lookup_line(keys[w], w != 3);
    end
    check(held_ways(set) == MDC_WAYS - 1, "three ways not held");

    // keep_dirty refuses the dirty victim, not the set
    evictions = count_evict;
    refusals = count_refused;
    blocks = count_blocked;
    offer_fill(newcomer, 1'b0, 1'b1, ended);
    check(ended && count_refused == refusals + 1,
          "keep_dirty fill with a dirty victim not refused");
    check(count_blocked == blocks && !last_refuse_blocked,
          "keep_dirty refusal reported as blocked");
    check(count_evict == evictions && !evict_valid, "keep_dirty fill offered an eviction");
    lookup_line(newcomer, 1'b0);
    check(last_lookup_status == LOOKUP_MISS, "refused keep_dirty fill was installed");

    // without keep_dirty the dirty way leaves
    refusals = count_refused;
    offer_fill(newcomer, 1'b0, 1'b0, ended);
    check(ended && count_refused == refusals, "fill refused with a dirty way free to evict");
    check(count_blocked == blocks, "fill blocked with a way not held");
    check(count_evict == evictions + 1 && evicted.exists(keys[3]),
          "dirty way was not evicted for the fill");
    lookup_line(newcomer, 1'b0);
    check(last_lookup_status == LOOKUP_HIT, "fill into the dirty way not installed");
    close_held_set(set, keys, 0, 2);
  endtask

  // RULE_SEALED_CHECK: an update with a handle whose line has left does nothing
  task automatic test_sealed_check();
    meta_key_t keys[4];
    mdc_line_t old_handle;
    meta_key_t newcomer = make_key(MDC_COUNTER, 7, 11);
    begin_test("sealed_check");
    evict_ready_percent = 0;
    for (int w = 0; w < 4; w++) begin
      keys[w] = make_key(MDC_NODE, 7, w);
      fill_line(keys[w], 1'b1);
      lookup_line(keys[w], w != 0);
    end
    old_handle = model[keys[0]].handle;

    // eviction waits at the output, so the line is leaving
    next_fill = 1'b1;
    next_fill_req = '{key: newcomer, dirty: 1'b0, keep_dirty: 1'b0, data: random_line()};
    tick();
    while (!evict_valid) tick();
    update_line(keys[0], FIELD_INCREMENT, MINOR_BASE, MINOR_W, '0);
    tick();
    run(2);
    check(last_update_status == UPDATE_GONE, "update of a leaving line was not refused");
    lookup_line(keys[0], 1'b0);
    check(last_lookup_status == LOOKUP_BUSY, "lookup of a leaving line did not answer BUSY");

    // after the handoff the way holds the newcomer, and the old handle finds nothing
    evict_ready_percent = 100;
    settle();
    next_update = 1'b1;
    next_update_req = '{
        line: old_handle,
        key: keys[0],
        op: FIELD_INCREMENT,
        offset: LINE_BIT_W'(MINOR_BASE),
        width_m1: FIELD_WIDTH_W'(MINOR_W - 1),
        value: '0,
        check_major: 1'b0
    };
    tick();
    run(2);
    check(last_update_status == UPDATE_GONE, "update with a stale handle was not refused");
    next_read = 1'b1;
    next_read_req = '{line: old_handle, key: keys[0], slices: '1};
    tick();
    tick();
    check(!last_read_hit, "read with a stale handle hit");
    for (int w = 1; w < 4; w++) release_key(keys[w]);
    end_test();
  endtask

  // RULE_FILL_BYPASS: a lookup in every cycle of a fill never misses
  task automatic test_fill_bypass();
    meta_key_t   key;
    int unsigned hits;
    int unsigned misses;
    begin_test("fill_bypass");
    for (int round = 0; round < 8; round++) begin
      evict_ready_percent = round < 4 ? 100 : 20;
      // fill the set with dirty lines first so later rounds evict
      key = make_key(MDC_COUNTER, 9, round + 4);
      next_fill = 1'b1;
      next_fill_req = '{key: key, dirty: 1'b1, keep_dirty: 1'b0, data: random_line()};
      tick();
      hits   = count_hit;
      misses = count_miss;
      do begin
        next_lookup = 1'b1;
        next_lookup_req = '{key: key, hold: 1'b0, keep: 1'b0};
        tick();
      end while (fill_pending || fill_busy);
      for (int i = 0; i < 4; i++) begin
        next_lookup = 1'b1;
        next_lookup_req = '{key: key, hold: 1'b0, keep: 1'b0};
        tick();
      end
      run(2);
      check(count_miss == misses, $sformatf("round %0d: lookup missed the line being filled", round
            ));
      check(count_hit > hits, $sformatf("round %0d: fill never hit", round));
      settle();
    end
    end_test();
  endtask

  // invalidate-all with a dirty victim waiting at the output
  task automatic test_invalidate();
    meta_key_t keys[5];
    begin_test("invalidate_all");
    evict_ready_percent = 0;
    for (int w = 0; w < 5; w++) begin
      keys[w] = make_key(MDC_COUNTER, 11, w);
    end
    for (int w = 0; w < 4; w++) begin
      fill_line(keys[w], 1'b1);
    end
    next_fill = 1'b1;
    next_fill_req = '{key: keys[4], dirty: 1'b0, keep_dirty: 1'b0, data: random_line()};
    tick();
    while (!evict_valid) tick();
    next_invalidate = 1'b1;
    tick();
    tick();
    check(!evict_valid, "eviction output still valid after the invalidate");
    check(fill_ready, "fill port not ready one cycle after the invalidate");
    for (int w = 0; w < 5; w++) begin
      lookup_line(keys[w], 1'b0);
      check(last_lookup_status == LOOKUP_MISS, $sformatf("%s still cached", key_text(keys[w])));
    end
    evict_ready_percent = 100;
    end_test();
  endtask

  // one increment, one read and one lookup in every cycle
  task automatic test_full_rate();
    meta_key_t keys[4];
    int unsigned refused;
    longint unsigned start;
    begin_test("full_rate");
    evict_ready_percent = 100;
    for (int w = 0; w < 4; w++) begin
      keys[w] = make_key(MDC_COUNTER, 13, w);
      fill_line(keys[w], 1'b0);
      lookup_line(keys[w], 1'b0);
    end
    refused = 0;
    start   = cycle;
    for (int i = 0; i < 400; i++) begin
      update_line(keys[i%4], FIELD_INCREMENT, MINOR_BASE + MINOR_W * (i % 64), MINOR_W, '0);
      next_read = 1'b1;
      next_read_req = '{line: model[keys[i%4]].handle, key: keys[i%4], slices: 8'h01};
      next_lookup = 1'b1;
      next_lookup_req = '{key: keys[(i+1)%4], hold: 1'b0, keep: 1'b0};
      tick();
      refused += int'(!update_ready) + int'(!read_ready);
    end
    run(3);
    $display("[mdc] 400 increments, reads and lookups in %0d cycles, %0d refused",
             cycle - start - 3, refused);
    check(refused == 0, "a request was refused at full rate");
    end_test();
  endtask

  // Random traffic on a few crowded sets. Hold lookups stop at held_ways
  // ways of a set, and a run that may hold every way must see blocked fills.
  task automatic test_random(string name, int unsigned cycles, int unsigned sets, int unsigned keys,
                             int unsigned invalidates, int unsigned hold_percent = 5,
                             int unsigned held_ways = MDC_WAYS - 2);
    int unsigned blocks = count_blocked;
    begin_test(name);
    random_mode = 1'b1;
    random_sets = sets;
    random_keys_per_set = keys;
    percent_lookup = 50;
    percent_update = 60;
    percent_read = 30;
    percent_fill = 15;
    percent_hold = hold_percent;
    random_held_ways = held_ways;
    refuse_held_percent = held_ways >= MDC_WAYS ? 60 : 100;
    per_mille_invalidate = invalidates;
    evict_ready_percent = 50;
    for (int chunk = 0; chunk < 10; chunk++) begin
      run(cycles / 10);
      if (chunk % 3 == 2) evict_ready_percent = $urandom_range(5, 100);
      $display(
          "[mdc] %s: %0d cycles, %0d hits, %0d misses, %0d busy, %0d done, %0d gone, %0d overflow, %0d reads, %0d fills, %0d evictions, %0d blocked",
          name, (chunk + 1) * (cycles / 10), count_hit, count_miss, count_busy, count_done,
          count_gone, count_overflow, count_read, count_fill, count_evict, count_blocked - blocks);
    end
    random_mode = 1'b0;
    refuse_held_percent = 100;
    settle();
    foreach (model[k]) begin
      if (model[k].held && model[k].handle_known) release_key(k);
    end
    if (held_ways >= MDC_WAYS) begin
      check(count_blocked > blocks, "no fill found its set held on every way");
    end
    end_test();
  endtask

  // tag helpers
  function automatic tag_key_t make_tag_key(int unsigned set, int unsigned tag);
    return TAG_KEY_W'(set + TAG_SETS * tag);
  endfunction

  task automatic write_tag(tag_key_t key, int unsigned index, data_tag_t value);
    next_tag_write = 1'b1;
    next_tag_write_req = make_tag_write(key, index, value);
    tick();
    while (!(tag_write_valid && tag_write_ready)) begin
      next_tag_write = 1'b1;
      tick();
    end
  endtask

  task automatic lookup_tag(tag_key_t key, int unsigned index);
    next_tag_lookup = 1'b1;
    next_tag_lookup_req = make_tag_lookup(key, index);
    tick();
    tick();
  endtask

  task automatic tag_settle();
    int unsigned saved_ready = writeback_ready_percent;
    writeback_ready_percent = 100;
    fills_enabled = 1'b1;
    run(4);
    while (tag_fill_pending || tag_wb.size() != 0 || writeback_valid) begin
      foreach (tag_fetch[f]) tag_fetch[f].due = 0;
      tick();
    end
    writeback_ready_percent = saved_ready;
  endtask

  // one tag write and one lookup in every cycle
  task automatic test_tag_full_rate();
    int unsigned refused = 0;
    int unsigned hits;
    begin_test("tag_full_rate");
    hits = count_tag_hit;
    for (int i = 0; i < 128; i++) begin
      next_tag_write = 1'b1;
      next_tag_write_req = make_tag_write(
          make_tag_key(
              i / 8 % (TAG_SETS / 2), 1 + i / 8 / (TAG_SETS / 2)
          ),
          i % 8,
          {
            $urandom(), $urandom()
          }
      );
      if (i > 0) begin
        next_tag_lookup = 1'b1;
        next_tag_lookup_req = make_tag_lookup(
            make_tag_key(
                (i - 1) / 8 % (TAG_SETS / 2), 1 + (i - 1) / 8 / (TAG_SETS / 2)
            ),
            (i - 1) % 8
        );
      end
      tick();
      refused += int'(!tag_write_ready) + int'(i > 0 && !tag_lookup_ready);
    end
    run(3);
    $display("[mdc] 128 tag writes and 127 lookups, %0d refused, %0d hits", refused,
             count_tag_hit - hits);
    check(refused == 0, "a tag request was refused at full rate");
    check(count_tag_hit - hits == 127, "a lookup of the tag written the cycle before missed");
    tag_settle();
    end_test();
  endtask

  // RULE_TAG_HOLD: an evicted tag line serves lookups until memory acknowledges it
  task automatic test_tag_hold();
    tag_key_t keys[6];
    tag_key_t victim;
    int unsigned busy_before;
    begin_test("tag_hold");
    writeback_ready_percent = 0;
    ack_percent = 0;
    fills_enabled = 1'b0;
    for (int k = 0; k < 6; k++) keys[k] = make_tag_key(TAG_SETS - 2, k + 10);
    for (int k = 0; k < 4; k++) begin
      for (int i = 0; i < 4; i++) write_tag(keys[k], i, {$urandom(), $urandom()});
    end

    // a fifth line pushes a dirty one into the hold
    write_tag(keys[4], 0, {$urandom(), $urandom()});
    for (int i = 0; i < 10 && !writeback_valid; i++) tick();
    check(writeback_valid, "no write-back after the set overflowed");
    victim = writeback.key;
    for (int i = 0; i < 4; i++) begin
      lookup_tag(victim, i);
      check(last_tag_status == TAG_HIT, $sformatf("written tag %0d of the held line not served", i
            ));
    end
    busy_before = count_tag_busy;
    for (int i = 4; i < 8; i++) begin
      lookup_tag(victim, i);
      check(last_tag_status == TAG_BUSY, $sformatf(
            "unwritten tag %0d of the held line answered %s, not BUSY", i, last_tag_status.name()));
    end

    // the write-back leaves, the acknowledge comes late
    writeback_ready_percent = 100;
    run(3);
    check(!writeback_valid && tag_wb.size() == 1, "write-back not taken");
    writeback_ready_percent = 0;

    // the line comes back by a write and is pushed out again before the acknowledge
    write_tag(victim, 6, {$urandom(), $urandom()});
    for (int k = 0; k < 6; k++) begin
      if (keys[k] != victim) write_tag(keys[k], 7, {$urandom(), $urandom()});
    end
    writeback_ready_percent = 100;
    for (int i = 0; i < 40; i++) begin
      lookup_tag(victim, i % 8);
      check(last_tag_status inside {TAG_HIT, TAG_BUSY}, $sformatf(
            "tag %0d of a line in the hold answered %s", i % 8, last_tag_status.name()));
    end
    check(tag_wb.size() >= 1 && tag_wb[0].key == victim, "first write-back of the line gone");
    ack_percent = 100;
    tag_settle();

    // after the acknowledge a fetch is allowed and returns memory's copy
    fills_enabled = 1'b1;
    for (int i = 0; i < 8; i++) begin
      do begin
        lookup_tag(victim, i);
        run(4);
      end while (last_tag_status != TAG_HIT);
    end
    tag_settle();
    end_test();
  endtask

  // RULE_TAG_FETCH_ORDER: a line written during its fetch is not written back before the fill
  task automatic test_tag_fetch_order();
    tag_key_t target = make_tag_key(TAG_SETS - 3, 9);
    tag_key_t others[5];
    int unsigned slot;
    data_tag_t value;
    begin_test("tag_fetch_order");
    writeback_ready_percent = 100;
    ack_percent = 100;
    fills_enabled = 1'b0;
    lookup_tag(target, 2);
    check(last_tag_status == TAG_MISS, "first lookup did not start a fetch");
    lookup_tag(target, 3);
    check(last_tag_status == TAG_PENDING, "second lookup did not join the fetch");
    value = {$urandom(), $urandom()};
    write_tag(target, 5, value);

    // pressure on the set: the fetched line must stay
    for (int k = 0; k < 5; k++) begin
      others[k] = make_tag_key(TAG_SETS - 3, k + 20);
      for (int i = 0; i < 3; i++) write_tag(others[k], i, {$urandom(), $urandom()});
    end
    run(20);

    // the fill keeps the written tag and brings the rest from memory
    fills_enabled = 1'b1;
    foreach (tag_fetch[f]) tag_fetch[f].due = 0;
    run(6);
    lookup_tag(target, 5);
    check(last_tag_status == TAG_HIT && last_tag_value == value, "written tag lost by the fill");
    lookup_tag(target, 2);
    check(last_tag_status == TAG_HIT, "fetched tag not served after the fill");
    tag_settle();
    end_test();
  endtask

  // random tag traffic with late, reordered acknowledges
  task automatic test_tag_random(string name, int unsigned cycles, int unsigned sets,
                                 int unsigned keys);
    int unsigned hits = count_tag_hit;
    int unsigned timed = count_tag_timed;
    begin_test(name);
    random_tags = 1'b1;
    random_tag_sets = sets;
    random_tag_keys = keys;
    percent_tag_write = 45;
    percent_tag_lookup = 50;
    writeback_ready_percent = 60;
    ack_percent = 40;
    ack_delay_max = 80;
    fill_delay_max = 60;
    fill_error_percent = 2;
    fills_enabled = 1'b1;
    for (int chunk = 0; chunk < 10; chunk++) begin
      run(cycles / 10);
      if (chunk % 3 == 1) writeback_ready_percent = $urandom_range(10, 100);
      $display(
          "[mdc] %s: %0d cycles, %0d writes, %0d hits, %0d misses, %0d pending, %0d busy, %0d fills, %0d write-backs, %0d acknowledges",
          name, (chunk + 1) * (cycles / 10), count_tag_write, count_tag_hit, count_tag_miss,
          count_tag_pending, count_tag_busy, count_tag_fill, count_tag_writeback, count_tag_ack);
    end
    random_tags = 1'b0;
    tag_settle();
    check(count_tag_hit > hits, "no tag lookup hit");
    check(count_tag_timed > timed, "no write-back was timed against its eviction read");
    $display("[mdc] %s: %0d write-backs timed against their eviction read", name,
             count_tag_timed - timed);
    end_test();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "unnamed";
    trace = $test$plusargs("trace");
    process::self().srandom(seed);
    $display("[mdc] %0d lines in %0d sets of %0d ways, %0d tag lines, seed %s (%0d)", MDC_LINES,
             MDC_SETS, MDC_WAYS, TAG_LINES, seed_name, seed);

    errors = 0;
    checks = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    inv_epoch = 0;
    random_mode = 1'b0;
    evict_ready_percent = 100;
    hot_key = '0;
    hot_minor = 0;
    random_held_ways = MDC_WAYS - 2;
    clear_next();
    lookup_valid = 1'b0;
    release_valid = 1'b0;
    update_valid = 1'b0;
    read_valid = 1'b0;
    fill_valid = 1'b0;
    fill_pending = 1'b0;
    fill_clean_only = 1'b0;
    refuse_held = 1'b1;
    count_refused = 0;
    count_blocked = 0;
    count_tag_timed = 0;
    invalidate = 1'b0;
    evict_ready = 1'b0;
    random_tags = 1'b0;
    tag_write_valid = 1'b0;
    tag_lookup_valid = 1'b0;
    tag_fill_valid = 1'b0;
    ack_valid = 1'b0;
    writeback_ready = 1'b0;
    tag_write_req = '0;
    tag_lookup_req = '0;
    tag_fill_req = '0;
    ack_entry = '0;
    writeback_ready_percent = 100;
    ack_percent = 100;
    ack_delay_max = 40;
    fill_delay_max = 40;
    fill_error_percent = 0;
    fills_enabled = 1'b1;
    lookup_req = '0;
    release_line = '0;
    update_req = '0;
    read_req = '0;
    fill_req = '0;
    apply_reset();

    test_slice_forward();
    test_evict_stall();
    test_keep_victim();
    test_clean_only_fill();
    test_held_set_refusal();
    test_held_set_dirty_way();
    test_sealed_check();
    test_fill_bypass();
    test_invalidate();
    test_full_rate();
    test_random("random_crowded", 40000, 2, 12, 0);
    test_random("random_wide", 40000, MDC_SETS, 16, 0);
    test_random("random_invalidate", 30000, 4, 10, 1);
    test_random("random_held", 30000, 2, 8, 0, 60, MDC_WAYS);
    test_tag_full_rate();
    test_tag_hold();
    test_tag_fetch_order();
    test_tag_random("tag_random_crowded", 40000, 2, 8);
    test_tag_random("tag_random_wide", 40000, TAG_SETS, 12);

    $display("[mdc] %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
