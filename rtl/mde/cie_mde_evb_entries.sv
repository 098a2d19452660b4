// Eviction buffer entries

module cie_mde_evb_entries
  import cie_pkg::*;
  import cie_mdc_pkg::*;
  import cie_mde_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input addr_t     ctr_base_i,
    input addr_t     tree_base_i,
    input tree_gen_t generation_i,
    input logic      abort_i,
    input logic      drop_i,
    input logic      failed_i,

    // free entries
    output logic     [          EVB_ENTRIES-1:0] free_o,
    output evb_idx_t                             free_entry_o,
    output logic     [$clog2(EVB_ENTRIES+1)-1:0] free_count_o,
    output logic     [          EVB_ENTRIES-1:0] entry_valid_o,
    output logic     [          EVB_ENTRIES-1:0] entry_ready_o,

    // victim and parent allocation
    input logic       evict_take_i,
    input mdc_evict_t evict_i,
    input chain_idx_t evict_owner_i,
    input logic       alloc_i,
    input chain_idx_t alloc_owner_i,
    input meta_key_t  alloc_key_i,
    input logic       alloc_ready_i,

    // chain updates of their levels
    input  logic       [CHAIN_SLOTS-1:0] discard_i,
    input  logic       [CHAIN_SLOTS-1:0] verify_write_i,
    input  logic       [CHAIN_SLOTS-1:0] seal_i,
    input  logic       [CHAIN_SLOTS-1:0] link_i,
    input  logic       [CHAIN_SLOTS-1:0] link_write_i,
    input  evb_idx_t                     level_entry_i [CHAIN_SLOTS],
    input  evb_idx_t                     parent_entry_i[CHAIN_SLOTS],
    input  line_data_t                   work_i        [CHAIN_SLOTS],
    input  line_data_t                   parent_write_i[CHAIN_SLOTS],
    output line_data_t                   load_data_o   [CHAIN_SLOTS],
    output line_data_t                   parent_data_o [CHAIN_SLOTS],

    // probe by key, one a cycle
    input  logic      probe_i,
    input  logic      walk_probe_i,
    input  meta_key_t probe_key_i,
    input  slot_idx_t probe_slot_i,
    input  line_idx_t probe_line_i,
    output logic      probe_hit_o,
    output evb_idx_t  probe_entry_o,
    output logic      probe_ready_o,
    output node_tag_t probe_slot_tag_o,
    output major_t    probe_major_o,
    output minor_t    probe_minor_o,
    output logic      probe_open_o,

    // increments of a block in an open entry that no chain has loaded yet
    input  logic               [EVB_ENTRIES-1:0] load_i,
    input  logic                                 incr_i,
    input  meta_key_t                            incr_key_i,
    input  line_idx_t                            incr_line_i,
    input  major_t                               incr_major_i,
    output logic                                 incr_hit_o,
    output mdc_update_answer_t                   incr_answer_o,

    // clean install of a retiring entry that a walk has met
    output logic      install_valid_o,
    output mdc_fill_t install_o,
    input  logic      install_ready_i,

    // write-backs and their responses
    output logic        write_valid_o,
    output meta_write_t write_o,
    input  logic        write_ready_i,
    input  logic        bresp_valid_i,
    input  mem_bresp_t  bresp_i,
    output logic        write_fail_o,
    output logic        write_fault_o,
    output line_addr_t  write_fault_line_o,
    input  logic        write_fault_take_i,
    output logic        writes_out_o
);

  localparam int unsigned COUNT_W = $clog2(EVB_ENTRIES + 1);
  localparam logic [1:0] ID_WRITE = 2'b11;

  typedef logic [EVB_ENTRIES-1:0] entry_vec_t;

  function automatic evb_idx_t entry_first(entry_vec_t vector);
    evb_idx_t index = '0;
    for (int e = EVB_ENTRIES - 1; e >= 0; e--) begin
      if (vector[e]) begin
        index = evb_idx_t'(e);
      end
    end
    return index;
  endfunction

  function automatic node_tag_t slot_tag(line_data_t data, slot_idx_t slot);
    logic [LINE_W-1:0] line;
    line = data;
    return line[SLOT_BASE+32'(slot)*NODE_TAG_W+:NODE_TAG_W];
  endfunction

  function automatic minor_t block_minor(line_data_t data, line_idx_t line_index);
    logic [LINE_W-1:0] line;
    line = data;
    return line[MINOR_BASE+32'(line_index)*MINOR_W+:MINOR_W];
  endfunction

  evb_state_e                           state_q          [EVB_ENTRIES];
  meta_key_t                            key_q            [EVB_ENTRIES];
  tree_gen_t                            entry_gen_q      [EVB_ENTRIES];
  chain_idx_t                           owner_q          [EVB_ENTRIES];
  entry_vec_t                           entry_fresh;
  line_data_t         [EVB_ENTRIES-1:0] data_q;
  entry_vec_t                           issued_q;
  entry_vec_t                           acked_q;
  entry_vec_t                           linked_q;
  entry_vec_t                           write_fault_q;
  entry_vec_t                           ready_q;
  entry_vec_t                           wanted_q;
  entry_vec_t                           install_vec;
  evb_idx_t                             install_entry;
  logic                                 install_take;
  logic                                 install_wait_q;
  evb_idx_t                             install_entry_q;
  logic                                 walk_probe_q;
  entry_vec_t                           free_vec;
  entry_vec_t                           retire_vec;
  entry_vec_t                           write_candidates;
  logic               [    COUNT_W-1:0] free_count;
  evb_idx_t                             free_entry;
  evb_idx_t                             write_entry;
  logic                                 write_take;
  evb_idx_t                             bresp_entry;
  logic                                 bresp_meta;
  entry_vec_t                           probe_match;
  evb_idx_t                             probe_first;
  logic                                 probe_hit_q;
  evb_idx_t                             probe_entry_q;
  logic                                 probe_ready_q;
  major_t                               probe_major_q;
  minor_t                               probe_minor_q;
  node_tag_t                            probe_slot_tag_q;
  logic                                 probe_open_q;
  entry_vec_t                           frozen_q;
  entry_vec_t                           open_vec;
  entry_vec_t                           incr_match;
  evb_idx_t                             incr_entry;
  minor_t                               incr_old;
  logic                                 incr_major_ok;
  logic                                 incr_write;
  logic               [     LINE_W-1:0] incr_data;
  logic                                 incr_hit_q;
  mdc_update_answer_t                   incr_answer_q;

  // entry vectors
  always_comb begin
    free_count = '0;
    for (int unsigned e = 0; e < EVB_ENTRIES; e++) begin
      entry_fresh[e] = entry_gen_q[e] == generation_i;
      free_vec[e] = state_q[e] == EVB_FREE;
      install_vec[e] = state_q[e] == EVB_SEALED && acked_q[e] && linked_q[e] && wanted_q[e]
          && entry_fresh[e];
      retire_vec[e] = state_q[e] == EVB_SEALED && acked_q[e] && linked_q[e] && !install_vec[e];
      write_candidates[e] = state_q[e] == EVB_SEALED && !issued_q[e] && entry_fresh[e];
      entry_valid_o[e] = !free_vec[e];
      entry_ready_o[e] = !free_vec[e] && ready_q[e];
      open_vec[e] = state_q[e] == EVB_OPEN && !frozen_q[e] && !load_i[e];
      free_count = free_count + COUNT_W'(free_vec[e]);
    end
  end

  assign free_entry = entry_first(free_vec);
  assign free_o = free_vec;
  assign free_entry_o = free_entry;
  assign free_count_o = free_count;

  // chain views of their level and its parent
  always_comb begin
    for (int unsigned c = 0; c < CHAIN_SLOTS; c++) begin
      load_data_o[c]   = data_q[level_entry_i[c]];
      parent_data_o[c] = data_q[parent_entry_i[c]];
    end
  end

  // probe
  always_comb begin
    for (int unsigned e = 0; e < EVB_ENTRIES; e++) begin
      probe_match[e] = !free_vec[e] && entry_fresh[e] && key_q[e] == probe_key_i;
    end
  end

  assign probe_first = entry_first(probe_match);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_hit_q <= 1'b0;
    end else begin
      probe_hit_q <= probe_i && |probe_match && !drop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (probe_i) begin
      probe_entry_q <= probe_first;
      probe_ready_q <= ready_q[probe_first];
      probe_slot_tag_q <= slot_tag(data_q[probe_first], probe_slot_i);
      probe_major_q <= data_q[probe_first][0];
      probe_minor_q <= block_minor(data_q[probe_first], probe_line_i);
      probe_open_q <= open_vec[probe_first];
    end
  end

  assign probe_hit_o = probe_hit_q;
  assign probe_entry_o = probe_entry_q;
  assign probe_ready_o = probe_ready_q;
  assign probe_major_o = probe_major_q;
  assign probe_minor_o = probe_minor_q;
  assign probe_slot_tag_o = probe_slot_tag_q;
  assign probe_open_o = probe_open_q;

  // A block entry takes increments until its chain loads it for the tag op,
  // because the seal writes back the loaded copy. Later increments are
  // answered as gone, and the write looks up again and waits for the retire.
  // An entry being installed is left to the cache, which may already hold
  // the line and take the increment itself.
  always_comb begin
    for (int unsigned e = 0; e < EVB_ENTRIES; e++) begin
      incr_match[e] = !free_vec[e] && entry_fresh[e] && key_q[e] == incr_key_i
          && !(install_wait_q && install_entry_q == evb_idx_t'(e))
          && !(install_take && install_entry == evb_idx_t'(e));
    end
  end

  assign incr_entry = entry_first(incr_match);
  assign incr_old = block_minor(data_q[incr_entry], incr_line_i);
  assign incr_major_ok = data_q[incr_entry][0] == incr_major_i;
  assign incr_write = incr_i && |incr_match && open_vec[incr_entry] && incr_major_ok
      && incr_old != '1 && !drop_i;

  always_comb begin
    incr_data = data_q[incr_entry];
    incr_data[MINOR_BASE+32'(incr_line_i)*MINOR_W+:MINOR_W] = incr_old + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      incr_hit_q <= 1'b0;
    end else begin
      incr_hit_q <= incr_i && |incr_match;
    end
  end

  always_ff @(posedge clk_i) begin
    if (incr_i) begin
      incr_answer_q.old_value <= incr_major_ok ? field_t'(incr_old) : field_t'(data_q[incr_entry][0]);
      if (!open_vec[incr_entry] || drop_i) begin
        incr_answer_q.status <= UPDATE_GONE;
      end else if (!incr_major_ok) begin
        incr_answer_q.status <= UPDATE_MAJOR;
      end else if (incr_old == '1) begin
        incr_answer_q.status <= UPDATE_OVERFLOW;
      end else begin
        incr_answer_q.status <= UPDATE_DONE;
      end
    end
  end

  assign incr_hit_o = incr_hit_q;
  assign incr_answer_o = incr_answer_q;

  // Install at retire: an entry that a walk has found is offered to the cache
  // as a clean line once written and linked. The cache takes a free or clean
  // way or refuses in the next cycle, and the entry is freed after that
  // cycle either way, so a probe finds the line in exactly one place. The
  // offer is made only when the fill port is ready, so it never has to be
  // held unchanged.
  assign install_entry = entry_first(install_vec);
  assign install_valid_o = |install_vec && !install_wait_q && !abort_i && !drop_i && !failed_i
      && install_ready_i;
  assign install_take = install_valid_o;
  assign install_o = '{
          key: key_q[install_entry],
          dirty: 1'b0,
          keep_dirty: 1'b0,
          data: data_q[install_entry]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_wait_q <= 1'b0;
      walk_probe_q   <= 1'b0;
    end else begin
      install_wait_q <= install_take;
      walk_probe_q   <= walk_probe_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (install_take) begin
      install_entry_q <= install_entry;
    end
  end

  // write-backs
  assign write_entry = entry_first(write_candidates);
  assign write_valid_o = |write_candidates && !abort_i && !drop_i;
  assign write_o = '{
          id: {MEM_CLASS_META, ID_WRITE, (MEM_ID_INDEX_W - 2)'(write_entry)},
          line_addr: meta_line_addr(ctr_base_i, tree_base_i, key_q[write_entry]),
          data: data_q[write_entry]
      };
  assign write_take = write_valid_o && write_ready_i;
  assign bresp_meta = bresp_valid_i && bresp_i.id[MEM_ID_W-1-:4] == {MEM_CLASS_META, ID_WRITE};
  assign bresp_entry = evb_idx_t'(bresp_i.id[EVB_IDX_W-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frozen_q <= '0;
      issued_q <= '0;
      acked_q <= '0;
      linked_q <= '0;
      write_fault_q <= '0;
      ready_q <= '0;
      wanted_q <= '0;
      for (int unsigned e = 0; e < EVB_ENTRIES; e++) begin
        state_q[e] <= EVB_FREE;
        entry_gen_q[e] <= '0;
        owner_q[e] <= '0;
      end
    end else if (drop_i) begin
      frozen_q <= '0;
      issued_q <= '0;
      acked_q <= '0;
      linked_q <= '0;
      write_fault_q <= '0;
      ready_q <= '0;
      wanted_q <= '0;
      for (int unsigned e = 0; e < EVB_ENTRIES; e++) begin
        state_q[e] <= EVB_FREE;
      end
    end else begin
      // retire written and linked entries
      for (int unsigned e = 0; e < EVB_ENTRIES; e++) begin
        if (retire_vec[e]) begin
          state_q[e]  <= EVB_FREE;
          issued_q[e] <= 1'b0;
          acked_q[e]  <= 1'b0;
          linked_q[e] <= 1'b0;
        end
      end

      // free an installed or refused entry, and mark entries walks have met
      if (install_wait_q) begin
        state_q[install_entry_q]  <= EVB_FREE;
        issued_q[install_entry_q] <= 1'b0;
        acked_q[install_entry_q]  <= 1'b0;
        linked_q[install_entry_q] <= 1'b0;
      end
      if (walk_probe_q && probe_hit_q) begin
        wanted_q[probe_entry_q] <= 1'b1;
      end

      // Free the open entries of a discarded or stopped chain. Its sealed
      // entries are marked linked so that they retire once written.
      for (int unsigned c = 0; c < CHAIN_SLOTS; c++) begin
        if (discard_i[c]) begin
          for (int unsigned e = 0; e < EVB_ENTRIES; e++) begin
            if (owner_q[e] == chain_idx_t'(c) && state_q[e] == EVB_OPEN) begin
              state_q[e] <= EVB_FREE;
            end
            if (owner_q[e] == chain_idx_t'(c) && state_q[e] == EVB_SEALED) begin
              linked_q[e] <= 1'b1;
            end
          end
        end
      end

      // freeze a block as its chain loads it
      frozen_q <= frozen_q | load_i;

      // take the victim, or a parent, under its chain's slot and generation
      if (evict_take_i) begin
        frozen_q[free_entry] <= 1'b0;
        state_q[free_entry] <= EVB_OPEN;
        entry_gen_q[free_entry] <= generation_i;
        owner_q[free_entry] <= evict_owner_i;
        ready_q[free_entry] <= 1'b1;
        wanted_q[free_entry] <= 1'b0;
      end
      if (alloc_i) begin
        frozen_q[free_entry] <= 1'b0;
        state_q[free_entry] <= EVB_OPEN;
        entry_gen_q[free_entry] <= generation_i;
        owner_q[free_entry] <= alloc_owner_i;
        ready_q[free_entry] <= alloc_ready_i;
        wanted_q[free_entry] <= 1'b0;
      end

      // seal as the tag op takes the content, linked once the parent holds it
      for (int unsigned c = 0; c < CHAIN_SLOTS; c++) begin
        if (seal_i[c]) begin
          state_q[level_entry_i[c]] <= EVB_SEALED;
        end
        if (verify_write_i[c] || seal_i[c]) begin
          ready_q[level_entry_i[c]] <= 1'b1;
        end
        if (link_i[c]) begin
          linked_q[level_entry_i[c]] <= 1'b1;
        end
      end

      // write-back and its response
      if (write_take) begin
        issued_q[write_entry] <= 1'b1;
      end
      if (bresp_meta) begin
        acked_q[bresp_entry] <= 1'b1;
        if (bresp_i.error && entry_fresh[bresp_entry]) begin
          write_fault_q[bresp_entry] <= 1'b1;
        end
      end
      if (write_fault_take_i && |write_fault_q) begin
        write_fault_q[entry_first(write_fault_q)] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (evict_take_i) begin
      key_q[free_entry]  <= evict_i.key;
      data_q[free_entry] <= evict_i.data;
    end
    if (alloc_i) begin
      key_q[free_entry]  <= alloc_key_i;
      data_q[free_entry] <= '0;
    end
    if (incr_write) begin
      data_q[incr_entry] <= incr_data;
    end
    for (int unsigned c = 0; c < CHAIN_SLOTS; c++) begin
      if (verify_write_i[c] || seal_i[c]) begin
        data_q[level_entry_i[c]] <= work_i[c];
      end
      if (link_write_i[c]) begin
        data_q[parent_entry_i[c]] <= parent_write_i[c];
      end
    end
  end

  // failed write-backs of this generation
  assign write_fail_o = bresp_meta && bresp_i.error && entry_fresh[bresp_entry];
  assign write_fault_o = |write_fault_q;
  assign write_fault_line_o = meta_line_addr(
      ctr_base_i, tree_base_i, key_q[entry_first(write_fault_q)]
  );
  assign writes_out_o = (issued_q & ~acked_q) != '0;

endmodule
