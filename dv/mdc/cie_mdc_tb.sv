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
  logic evict_valid;
  logic evict_ready;
  mdc_evict_t evict;
  logic invalidate;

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
      .mdc_eng_evict_valid_o        (evict_valid),
      .eng_mdc_evict_ready_i        (evict_ready),
      .mdc_eng_evict_o              (evict),
      .eng_mdc_invalidate_i         (invalidate)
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
    return $sformatf("%s %0d", key.kind == META_NODE ? "node" : "block", key.index);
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
  mdc_lookup_status_e last_lookup_status;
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
  int unsigned per_mille_invalidate;
  meta_key_t hot_key;
  int unsigned hot_minor;

  function automatic meta_key_t random_key();
    meta_key_t   key;
    int unsigned set = $urandom_range(random_sets - 1) * (MDC_SETS / random_sets);
    key.kind  = meta_kind_e'($urandom_range(1));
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
    req.line  = model[key].handle;
    req.key   = key;
    req.value = {$urandom(), $urandom()};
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
          held_per_set[set_of(next_lookup_req.key)] < MDC_WAYS - 2;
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
      fill_key  = fill_req.key;
    end

    if (invalidate) begin
      inv_epoch++;
      model.delete();
      foreach (held_per_set[s]) held_per_set[s] = 0;
      fill_busy = 1'b0;
    end
  endtask

  // one clock cycle: answers of the last edge, then the requests of the next
  task automatic clear_next();
    next_lookup = 1'b0;
    next_release = 1'b0;
    next_update = 1'b0;
    next_read = 1'b0;
    next_fill = 1'b0;
    next_invalidate = 1'b0;
  endtask

  // The cycle work runs in one process, so the tests only wait for it.
  event tick_done;

  always begin
    @(negedge clk);
    cycle++;
    if (rst_n) begin
      observe_lines();
    end
    if (random_mode && rst_n) begin
      random_stimulus();
    end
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
    end
    fill_valid  = fill_pending;
    invalidate  = next_invalidate;
    evict_ready = $urandom_range(99) < evict_ready_percent;
    clear_next();
    #1;
    if (rst_n) begin
      accept_lines();
    end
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
  function automatic meta_key_t make_key(meta_kind_e kind, int unsigned set, int unsigned tag);
    meta_key_t key;
    key.kind  = kind;
    key.index = META_INDEX_W'(set + MDC_SETS * tag);
    return key;
  endfunction

  task automatic fill_line(meta_key_t key, bit dirty, bit pristine = 1'b0);
    next_fill = 1'b1;
    next_fill_req = '{key: key, dirty: dirty, data: pristine ? '0 : random_line()};
    tick();
    while (fill_pending || fill_busy) tick();
  endtask

  task automatic lookup_line(meta_key_t key, bit hold);
    next_lookup = 1'b1;
    next_lookup_req = '{key: key, hold: hold};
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
        value: value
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
    meta_key_t   key = make_key(META_COUNTER, 3, 1);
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
    meta_key_t newcomer = make_key(META_NODE, 5, 9);
    int unsigned gone_before;
    int unsigned done_before;
    begin_test("evict_stall");
    evict_ready_percent = 100;
    for (int w = 0; w < 4; w++) begin
      keys[w] = make_key(META_COUNTER, 5, w);
      fill_line(keys[w], 1'b1, 1'b1);
      lookup_line(keys[w], w != 0);
    end

    // increments on the only candidate every cycle while the fill waits
    next_fill = 1'b1;
    next_fill_req = '{key: newcomer, dirty: 1'b0, data: random_line()};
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

  // RULE_SEALED_CHECK: an update with a handle whose line has left does nothing
  task automatic test_sealed_check();
    meta_key_t keys[4];
    mdc_line_t old_handle;
    meta_key_t newcomer = make_key(META_COUNTER, 7, 11);
    begin_test("sealed_check");
    evict_ready_percent = 0;
    for (int w = 0; w < 4; w++) begin
      keys[w] = make_key(META_NODE, 7, w);
      fill_line(keys[w], 1'b1);
      lookup_line(keys[w], w != 0);
    end
    old_handle = model[keys[0]].handle;

    // eviction waits at the output, so the line is leaving
    next_fill = 1'b1;
    next_fill_req = '{key: newcomer, dirty: 1'b0, data: random_line()};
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
        value: '0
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
      key = make_key(META_COUNTER, 9, round + 4);
      next_fill = 1'b1;
      next_fill_req = '{key: key, dirty: 1'b1, data: random_line()};
      tick();
      hits   = count_hit;
      misses = count_miss;
      do begin
        next_lookup = 1'b1;
        next_lookup_req = '{key: key, hold: 1'b0};
        tick();
      end while (fill_pending || fill_busy);
      for (int i = 0; i < 4; i++) begin
        next_lookup = 1'b1;
        next_lookup_req = '{key: key, hold: 1'b0};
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
      keys[w] = make_key(META_COUNTER, 11, w);
    end
    for (int w = 0; w < 4; w++) begin
      fill_line(keys[w], 1'b1);
    end
    next_fill = 1'b1;
    next_fill_req = '{key: keys[4], dirty: 1'b0, data: random_line()};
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
      keys[w] = make_key(META_COUNTER, 13, w);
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
      next_lookup_req = '{key: keys[(i+1)%4], hold: 1'b0};
      tick();
      refused += int'(!update_ready) + int'(!read_ready);
    end
    run(3);
    $display("[mdc] 400 increments, reads and lookups in %0d cycles, %0d refused",
             cycle - start - 3, refused);
    check(refused == 0, "a request was refused at full rate");
    end_test();
  endtask

  // random traffic on a few crowded sets
  task automatic test_random(string name, int unsigned cycles, int unsigned sets, int unsigned keys,
                             int unsigned invalidates);
    begin_test(name);
    random_mode = 1'b1;
    random_sets = sets;
    random_keys_per_set = keys;
    percent_lookup = 50;
    percent_update = 60;
    percent_read = 30;
    percent_fill = 15;
    percent_hold = 5;
    per_mille_invalidate = invalidates;
    evict_ready_percent = 50;
    for (int chunk = 0; chunk < 10; chunk++) begin
      run(cycles / 10);
      if (chunk % 3 == 2) evict_ready_percent = $urandom_range(5, 100);
      $display(
          "[mdc] %s: %0d cycles, %0d hits, %0d misses, %0d busy, %0d done, %0d gone, %0d overflow, %0d reads, %0d fills, %0d evictions",
          name, (chunk + 1) * (cycles / 10), count_hit, count_miss, count_busy, count_done,
          count_gone, count_overflow, count_read, count_fill, count_evict);
    end
    random_mode = 1'b0;
    settle();
    foreach (model[k]) begin
      if (model[k].held && model[k].handle_known) release_key(k);
    end
    end_test();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "unnamed";
    trace = $test$plusargs("trace");
    process::self().srandom(seed);
    $display("[mdc] %0d lines in %0d sets of %0d ways, seed %s (%0d)", MDC_LINES, MDC_SETS,
             MDC_WAYS, seed_name, seed);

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
    clear_next();
    lookup_valid = 1'b0;
    release_valid = 1'b0;
    update_valid = 1'b0;
    read_valid = 1'b0;
    fill_valid = 1'b0;
    fill_pending = 1'b0;
    invalidate = 1'b0;
    evict_ready = 1'b0;
    lookup_req = '0;
    release_line = '0;
    update_req = '0;
    read_req = '0;
    fill_req = '0;
    apply_reset();

    test_slice_forward();
    test_evict_stall();
    test_sealed_check();
    test_fill_bypass();
    test_invalidate();
    test_full_rate();
    test_random("random_crowded", 40000, 2, 12, 0);
    test_random("random_wide", 40000, MDC_SETS, 16, 0);
    test_random("random_invalidate", 30000, 4, 10, 1);

    $display("[mdc] %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
