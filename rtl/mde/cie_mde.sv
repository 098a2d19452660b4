// Metadata engine

module cie_mde
  import cie_pkg::*;
  import cie_mdc_pkg::*;
  import cie_mde_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // tracker counter interface
    input  logic                 trk_mde_lookup_valid_i,
    output logic                 mde_trk_lookup_ready_o,
    input  ctr_lookup_t          trk_mde_lookup_i,
    output logic                 mde_trk_answer_valid_o,
    output ctr_answer_t          mde_trk_answer_o,
    input  logic                 trk_mde_incr_valid_i,
    output logic                 mde_trk_incr_ready_o,
    input  ctr_incr_t            trk_mde_incr_i,
    output logic                 mde_trk_incr_answer_valid_o,
    output ctr_incr_answer_t     mde_trk_incr_answer_o,
    input  logic                 trk_mde_tag_valid_i,
    output logic                 mde_trk_tag_ready_o,
    input  ctr_tag_write_t       trk_mde_tag_i,
    input  logic                 trk_mde_ctr_held_i,
    // re-encryption job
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

    // counter block and node tags
    output logic             mde_tag_req_valid_o,
    input  logic             tag_mde_req_ready_i,
    output meta_tag_req_t    mde_tag_req_o,
    input  logic             tag_mde_answer_valid_i,
    input  meta_tag_answer_t tag_mde_answer_i,

    // tree-derived keys asked for ahead of their tag ops
    output logic          mde_key_req_valid_o,
    input  logic          key_mde_req_ready_i,
    output meta_key_req_t mde_key_req_o,

    // key-wait limit of requests that wait through a walk
    input logic [31:0] regs_mde_key_wait_limit_i,
    input logic        rng_mde_stalled_i,

    // Configuration and tree control. The protected window and the default
    // policy are applied by the region lookup, not here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_cfg_t        regs_mde_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               regs_mde_tree_cmd_i,
    input  logic               ks_zeroize_valid_i,
    input  slot_t              ks_zeroize_slot_i,
    output logic               mde_tree_ready_o,
    output logic               mde_tree_init_busy_o,
    output logic               mde_tree_failed_o,
    output logic               mde_ctr_open_o,
    output logic               mde_tree_init_o,
    output logic        [95:0] mde_ks_epoch_o,
    output logic               mde_rng_epoch_req_o,
    input  logic               rng_mde_epoch_valid_i,
    input  logic        [95:0] rng_mde_epoch_i,

    // fault log and counters
    output logic         mde_fault_valid_o,
    output fault_event_t mde_fault_o,
    output mde_count_t   mde_count_o
);


  // tree state
  logic                                     open;
  logic                                     busy;
  logic                                     drop;
  tree_gen_t                                generation;
  tree_gen_t                                root_generation;
  logic                                     init_quiet;
  logic                                     waits_empty;
  node_tag_t                                root                    [ TREE_ARITY];

  // Answer valids follow fixed latencies.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     mdc_lookup_answer_valid;
  logic                                     mdc_update_answer_valid;
  logic                                     mdc_read_answer_valid;
  logic                                     tag_answer_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     mdc_evict_valid;
  logic                                     mdc_evict_ready;
  mdc_evict_t                               mdc_evict;

  // metadata cache ports
  logic                                     mdc_lookup_valid;
  mdc_lookup_t                              mdc_lookup;
  // The held flag of a lookup answer is not used, because no line is held.
  /* verilator lint_off UNUSEDSIGNAL */
  mdc_lookup_answer_t                       mdc_lookup_answer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     mdc_update_valid;
  logic                                     mdc_update_ready;
  mdc_update_t                              mdc_update;
  mdc_update_answer_t                       mdc_update_answer;
  logic                                     mdc_read_valid;
  logic                                     mdc_read_ready;
  mdc_read_t                                mdc_read;
  mdc_read_answer_t                         mdc_read_answer;
  logic                                     mdc_fill_valid;
  logic                                     mdc_fill_ready;
  logic                                     mdc_fill_refused;
  logic                                     mdc_fill_blocked;
  mdc_fill_t                                mdc_fill;
  logic                                     mdc_invalidate;
  logic                                     tag_fill_valid;
  logic                                     tag_fill_ready;
  tag_fill_t                                tag_fill;
  logic                                     tag_fill_take;
  logic                                     tag_lookup_valid;
  logic                                     tag_lookup_ready;
  tag_lookup_t                              tag_lookup;
  tag_answer_t                              tag_answer;
  logic                                     tag_writeback_valid;
  logic                                     tag_writeback_ready;
  tag_writeback_t                           tag_writeback;
  logic                                     tag_ack_valid;
  tag_hold_idx_t                            tag_ack_entry;

  // lookup path
  logic                                     pipe_lookup_valid;
  mdc_lookup_t                              pipe_lookup;
  logic                                     pipe_read_valid;
  mdc_read_t                                pipe_read;
  page_idx_t                                miss_page;
  logic                                     pipe_probe;
  meta_key_t                                pipe_probe_key;
  line_idx_t                                pipe_probe_line;
  logic                                     pipe_tag_lookup_valid;
  tag_lookup_t                              pipe_tag_lookup;
  logic                                     pipe_tag_fetch;
  tag_key_t                                 pipe_tag_fetch_key;
  logic                                     replay_waiting;
  logic                                     lookup_quiet;
  logic                                     count_miss;
  logic                                     walk_lookup;
  logic                                     walk_read;
  logic                                     p1_walk_start;

  // eviction buffer and write-back chains
  logic                                     chain_idle;
  logic                                     chain_done;
  logic               [    CHAIN_SLOTS-1:0] chain_take;
  logic               [    CHAIN_SLOTS-1:0] chain_end;
  logic               [    CHAIN_SLOTS-1:0] chain_active;
  page_idx_t                                chain_page              [CHAIN_SLOTS];
  level_t                                   chain_low               [CHAIN_SLOTS];
  level_t                                   chain_high              [CHAIN_SLOTS];
  logic                                     chain_lookup;
  meta_key_t                                chain_lookup_key;
  logic                                     chain_read;
  mdc_read_t                                chain_read_req;
  logic                                     chain_update;
  mdc_update_t                              chain_update_req;
  logic                                     engine_lookup;
  logic                                     engine_read;
  logic                                     evb_room;
  logic                                     evb_reserve;
  logic                                     fill_done;
  logic                                     evb_probe;
  meta_key_t                                evb_probe_key;
  slot_idx_t                                evb_probe_slot;
  logic                                     evb_hit;
  evb_idx_t                                 evb_entry;
  node_tag_t                                evb_slot_tag;
  logic                                     evb_entry_ready;
  logic               [    EVB_ENTRIES-1:0] evb_valid;
  logic               [    EVB_ENTRIES-1:0] evb_ready;
  major_t                                   evb_major;
  logic                                     evb_install_valid;
  mdc_fill_t                                evb_install;
  logic                                     walk_fill_valid;
  logic                                     walk_fill_offered_q;
  logic                                     install_busy;
  logic                                     install_pending_q;
  mdc_fill_t                                walk_fill;
  minor_t                                   evb_minor;
  logic                                     evb_open;
  logic                                     entry_incr_hit;
  mdc_update_answer_t                       entry_incr_answer;
  logic                                     root_write;
  slot_idx_t                                root_slot;
  node_tag_t                                root_tag;
  logic                                     chain_fetch_valid;
  mem_req_t                                 chain_fetch;
  logic                                     walk_fetch_valid;
  mem_req_t                                 walk_fetch;
  logic                                     meta_write_valid;
  meta_write_t                              meta_write;
  logic                                     meta_write_ready;
  logic                                     meta_write_hold;
  logic                                     walk_fetch_first;
  logic                                     meta_fetch_port_ready;
  logic                                     tag_fetch_offered_q;
  logic                                     mem_read_waiting;
  logic                                     walk_fetch_offered_q;
  logic                                     walk_tag_valid;
  meta_tag_req_t                            walk_tag_req;
  logic                                     walk_tag_first;
  logic                                     walk_tag_turn_q;
  logic                                     chain_tag_valid;
  meta_tag_req_t                            chain_tag_req;
  logic                                     tree_fail;
  logic                                     walk_key_valid;
  meta_key_req_t                            walk_key_req;
  logic                                     chain_key_valid;
  meta_key_req_t                            chain_key_req;
  logic                                     evb_fault_valid;
  fault_event_t                             evb_fault;
  logic                                     evb_quiet;

  // re-encryption job support
  logic                                     job_idle;
  logic                                     commit_lookup;
  mdc_lookup_t                              commit_lookup_req;
  logic                                     commit_walk_start;
  page_idx_t                                commit_page;
  logic                                     commit_read;
  mdc_read_t                                commit_read_req;
  logic                                     commit_update;
  mdc_update_t                              commit_update_req;
  logic                                     commit_release;
  mdc_line_t                                commit_line;
  logic                                     job_release;
  mdc_line_t                                job_line;
  logic                                     chain_release;
  mdc_line_t                                chain_release_line;
  logic                                     commit_owns_slices;
  logic                                     port_lookup;
  mdc_update_t                              incr_update_req;
  logic                                     read_lookup;
  tag_lookup_t                              read_lookup_req;
  logic                                     read_fetch;
  tag_key_t                                 read_fetch_key;

  // walk slots
  logic                                     walk_idle;
  logic                                     walk_free;
  walk_idx_t                                walk_free_slot;
  logic                                     walk_match;
  walk_idx_t                                walk_match_slot;
  logic                                     commit_match;
  logic               [(1<<WALK_IDX_W)-1:0] walk_end;
  logic               [(1<<WALK_IDX_W)-1:0] walk_fail;
  logic               [(1<<WALK_IDX_W)-1:0] walk_wait_fail;
  logic               [     WALK_SLOTS-1:0] walk_wait_log;
  logic                                     walk_lookup_q;
  logic                                     walk_lookup_block;
  logic                                     commit_walking_q;
  walk_idx_t                                commit_slot_q;
  logic                                     job_walk_idle;
  logic                                     job_walk_end;
  logic                                     job_walk_fail;
  meta_key_t                                walk_lookup_key;
  mdc_read_t                                walk_read_req;
  logic                                     meta_fetch_valid;
  mem_req_t                                 meta_fetch;
  logic                                     meta_fetch_ready;
  logic                                     walk_fault_valid;
  fault_event_t                             walk_fault;
  logic                                     mem_fault_valid;
  fault_event_t                             mem_fault;
  logic                                     incr_update;

  // memory side
  logic                                     mem_quiet;
  logic                                     count_tag_fetch;
  logic                                     count_meta_fetch;
  logic                                     count_meta_write;
  logic                                     count_hit;

  // counter lookups and increments
  cie_mde_lookup u_lookup (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .open_i                     (open),
      .busy_i                     (busy),
      .trk_mde_lookup_valid_i     (trk_mde_lookup_valid_i),
      .mde_trk_lookup_ready_o     (mde_trk_lookup_ready_o),
      .trk_mde_lookup_i           (trk_mde_lookup_i),
      .mde_trk_answer_valid_o     (mde_trk_answer_valid_o),
      .mde_trk_answer_o           (mde_trk_answer_o),
      .trk_mde_incr_valid_i       (trk_mde_incr_valid_i),
      .mde_trk_incr_ready_o       (mde_trk_incr_ready_o),
      .trk_mde_incr_i             (trk_mde_incr_i),
      .mde_trk_incr_answer_valid_o(mde_trk_incr_answer_valid_o),
      .mde_trk_incr_answer_o      (mde_trk_incr_answer_o),
      .port_lookup_i              (port_lookup),
      .lookup_valid_o             (pipe_lookup_valid),
      .lookup_o                   (pipe_lookup),
      .lookup_answer_i            (mdc_lookup_answer),
      .port_read_i                (engine_read || commit_read),
      .read_valid_o               (pipe_read_valid),
      .read_o                     (pipe_read),
      .read_ready_i               (mdc_read_ready),
      .read_answer_i              (mdc_read_answer),
      .update_free_i              (mdc_update_ready && !chain_update && !commit_owns_slices),
      .update_valid_o             (incr_update),
      .update_o                   (incr_update_req),
      .update_answer_i            (mdc_update_answer),
      .walk_start_o               (p1_walk_start),
      .miss_page_o                (miss_page),
      .walk_free_i                (walk_free),
      .walk_free_slot_i           (walk_free_slot),
      .walk_match_i               (walk_match),
      .walk_match_slot_i          (walk_match_slot),
      .walk_end_i                 (walk_end),
      .walk_fail_i                (walk_fail),
      .walk_wait_fail_i           (walk_wait_fail),
      .chain_done_i               (chain_done),
      .replay_waiting_o           (replay_waiting),
      .probe_o                    (pipe_probe),
      .probe_key_o                (pipe_probe_key),
      .probe_line_o               (pipe_probe_line),
      .evb_hit_i                  (evb_hit),
      .evb_major_i                (evb_major),
      .evb_minor_i                (evb_minor),
      .evb_open_i                 (evb_open),
      .entry_incr_hit_i           (entry_incr_hit),
      .entry_incr_answer_i        (entry_incr_answer),
      .tag_lookup_valid_o         (pipe_tag_lookup_valid),
      .tag_lookup_o               (pipe_tag_lookup),
      .tag_lookup_ready_i         (tag_lookup_ready),
      .tag_answer_i               (tag_answer),
      .tag_fill_take_i            (tag_fill_take),
      .tag_fill_slot_i            (tag_fill.slot),
      .tag_fill_error_i           (tag_fill.error),
      .tag_fetch_o                (pipe_tag_fetch),
      .tag_fetch_key_o            (pipe_tag_fetch_key),
      .waits_empty_o              (waits_empty),
      .quiet_o                    (lookup_quiet),
      .count_hit_o                (count_hit),
      .count_miss_o               (count_miss)
  );

  // Cache ports go to the chains, the walks and the commit ahead of the
  // lookup pipeline, which takes a cycle only when they leave it free.
  assign engine_lookup = walk_lookup || chain_lookup;
  assign port_lookup = engine_lookup || commit_lookup;
  assign mdc_lookup_valid = port_lookup || pipe_lookup_valid;

  always_comb begin
    mdc_lookup = pipe_lookup;
    if (chain_lookup) begin
      mdc_lookup = '{key: chain_lookup_key, hold: 1'b1, keep: 1'b0};
    end else if (walk_lookup) begin
      mdc_lookup = '{key: walk_lookup_key, hold: 1'b0, keep: 1'b0};
    end else if (commit_lookup) begin
      mdc_lookup = commit_lookup_req;
    end
  end

  assign engine_read = walk_read || chain_read;
  assign mdc_read_valid = engine_read || commit_read || pipe_read_valid;

  always_comb begin
    if (chain_read) begin
      mdc_read = chain_read_req;
    end else if (commit_read) begin
      mdc_read = commit_read_req;
    end else if (walk_read) begin
      mdc_read = walk_read_req;
    end else begin
      mdc_read = pipe_read;
    end
  end

  assign mdc_update_valid = incr_update || ((chain_update || commit_update) && mdc_update_ready);
  assign mdc_update = chain_update ? chain_update_req
      : commit_update ? commit_update_req : incr_update_req;

  assign tag_lookup_valid = pipe_tag_lookup_valid || read_lookup;
  assign tag_lookup = pipe_tag_lookup_valid ? pipe_tag_lookup : read_lookup_req;

  // tree initialization
  // Lookups that entered the pipeline after the start answer CTR_UNAVAILABLE
  // without waiting or touching a tag line. The older ones must leave the
  // pipeline and the wait table first, because a wait for a tag line fill
  // would never end once the fetch slots are cleared.
  assign init_quiet = !trk_mde_ctr_held_i && !trk_mde_tag_valid_i && walk_idle && evb_quiet
      && job_idle && mem_quiet && lookup_quiet;
  assign mdc_invalidate = drop;

  cie_mde_tree u_tree (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .regs_mde_tree_cmd_i(regs_mde_tree_cmd_i),
      .ks_zeroize_valid_i (ks_zeroize_valid_i),
      .ks_zeroize_slot_i  (ks_zeroize_slot_i),
      .quiet_i            (init_quiet),
      .rng_epoch_req_o    (mde_rng_epoch_req_o),
      .rng_epoch_valid_i  (rng_mde_epoch_valid_i),
      .rng_epoch_i        (rng_mde_epoch_i),
      .tree_fail_i        (tree_fail),
      .root_write_i       (root_write),
      .root_generation_i  (root_generation),
      .root_slot_i        (root_slot),
      .root_tag_i         (root_tag),
      .ready_o            (mde_tree_ready_o),
      .failed_o           (mde_tree_failed_o),
      .open_o             (open),
      .busy_o             (busy),
      .drop_o             (drop),
      .epoch_o            (mde_ks_epoch_o),
      .generation_o       (generation),
      .root_o             (root)
  );

  assign mde_tree_init_busy_o = busy;
  assign mde_ctr_open_o = open;
  assign mde_tree_init_o = drop;


  // walk slots
  cie_mde_walks u_walks (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctr_base_i        (regs_mde_cfg_i.ctr_base),
      .tree_base_i       (regs_mde_cfg_i.tree_base),
      .root_i            (root),
      .abort_i           (busy),
      .generation_i      (generation),
      .start_i           (p1_walk_start || commit_walk_start),
      .start_page_i      (p1_walk_start ? miss_page : commit_page),
      .free_o            (walk_free),
      .free_slot_o       (walk_free_slot),
      .miss_page_i       (miss_page),
      .miss_match_o      (walk_match),
      .miss_slot_o       (walk_match_slot),
      .commit_page_i     (commit_page),
      .commit_match_o    (commit_match),
      .idle_o            (walk_idle),
      .end_o             (walk_end),
      .fail_o            (walk_fail),
      .stalled_i         (rng_mde_stalled_i),
      .wait_limit_i      (wait_count_t'(regs_mde_key_wait_limit_i)),
      .wait_log_i        (walk_wait_log),
      .wait_fail_o       (walk_wait_fail),
      .lookup_o          (walk_lookup),
      .lookup_key_o      (walk_lookup_key),
      .lookup_block_i    (walk_lookup_block),
      .lookup_answer_i   (mdc_lookup_answer),
      .read_o            (walk_read),
      .read_req_o        (walk_read_req),
      .read_block_i      (chain_read),
      .read_ready_i      (mdc_read_ready),
      .read_answer_i     (mdc_read_answer),
      .fill_valid_o      (walk_fill_valid),
      .fill_o            (walk_fill),
      .fill_ready_i      (mdc_fill_ready && !evb_install_valid && !install_busy),
      .fill_refused_i    (mdc_fill_refused && !install_pending_q),
      .fill_blocked_i    (mdc_fill_blocked && !install_pending_q),
      .release_i         (commit_release),
      .release_set_i     (commit_line[MDC_LINE_W-1:MDC_WAY_W]),
      .evb_probe_slot_o  (evb_probe_slot),
      .evb_hit_i         (evb_hit),
      .evb_entry_i       (evb_entry),
      .evb_entry_ready_i (evb_entry_ready),
      .evb_slot_tag_i    (evb_slot_tag),
      .evb_valid_i       (evb_valid),
      .evb_ready_i       (evb_ready),
      .evb_room_i        (evb_room),
      .evb_reserve_o     (evb_reserve),
      .fill_done_o       (fill_done),
      .chain_lookup_i    (chain_lookup),
      .chain_active_i    (chain_active),
      .chain_page_i      (chain_page),
      .chain_low_i       (chain_low),
      .chain_high_i      (chain_high),
      .fetch_valid_o     (walk_fetch_valid),
      .fetch_o           (walk_fetch),
      .fetch_ready_i     (meta_fetch_ready && walk_fetch_first),
      .rbeat_valid_i     (mem_mde_rbeat_valid_i),
      .rbeat_i           (mem_mde_rbeat_i),
      .write_addr_i      (meta_write.line_addr),
      .write_hold_o      (meta_write_hold),
      .tag_req_valid_o   (walk_tag_valid),
      .tag_req_ready_i   (tag_mde_req_ready_i && walk_tag_first),
      .tag_req_o         (walk_tag_req),
      .tag_answer_valid_i(tag_mde_answer_valid_i),
      .tag_answer_i      (tag_mde_answer_i),
      .key_req_valid_o   (walk_key_valid),
      .key_req_ready_i   (key_mde_req_ready_i && !chain_key_valid),
      .key_req_o         (walk_key_req),
      .fault_valid_o     (walk_fault_valid),
      .fault_o           (walk_fault),
      .fault_take_i      (!mem_fault_valid)
  );

  assign evb_probe = walk_lookup;

  // Walk probes leave every other cycle to the tracker's lookups and the
  // replays while these wait, so that many walks cannot hold them off.
  assign walk_lookup_block = chain_lookup
      || (walk_lookup_q && (trk_mde_lookup_valid_i || replay_waiting));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_lookup_q <= 1'b0;
    end else begin
      walk_lookup_q <= walk_lookup;
    end
  end
  assign evb_probe_key = walk_lookup_key;

  // eviction buffer and write-back chains
  cie_mde_evb u_evb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctr_base_i        (regs_mde_cfg_i.ctr_base),
      .tree_base_i       (regs_mde_cfg_i.tree_base),
      .root_i            (root),
      .generation_i      (generation),
      .abort_i           (busy),
      .drop_i            (mdc_invalidate),
      .failed_i          (mde_tree_failed_o),
      .room_o            (evb_room),
      .reserve_i         (evb_reserve),
      .fill_done_i       (fill_done),
      .evict_valid_i     (mdc_evict_valid),
      .evict_ready_o     (mdc_evict_ready),
      .evict_i           (mdc_evict),
      .idle_o            (chain_idle),
      .done_o            (chain_done),
      .take_o            (chain_take),
      .end_o             (chain_end),
      .chain_active_o    (chain_active),
      .chain_page_o      (chain_page),
      .chain_low_o       (chain_low),
      .chain_high_o      (chain_high),
      .walk_probe_i      (evb_probe),
      .walk_probe_key_i  (evb_probe_key),
      .walk_probe_slot_i (evb_probe_slot),
      .probe_hit_o       (evb_hit),
      .probe_entry_o     (evb_entry),
      .probe_ready_o     (evb_entry_ready),
      .probe_slot_tag_o  (evb_slot_tag),
      .entry_valid_o     (evb_valid),
      .entry_ready_o     (evb_ready),
      .install_valid_o   (evb_install_valid),
      .install_o         (evb_install),
      .install_ready_i   (mdc_fill_ready && !walk_fill_valid && !walk_fill_offered_q),
      .pipe_probe_i      (pipe_probe),
      .pipe_probe_key_i  (pipe_probe_key),
      .pipe_probe_line_i (pipe_probe_line),
      .probe_major_o     (evb_major),
      .probe_minor_o     (evb_minor),
      .probe_open_o      (evb_open),
      .incr_i            (incr_update),
      .incr_key_i        (level_key('0, trk_mde_incr_i.page)),
      .incr_line_i       (trk_mde_incr_i.line),
      .incr_major_i      (trk_mde_incr_i.major),
      .incr_hit_o        (entry_incr_hit),
      .incr_answer_o     (entry_incr_answer),
      .lookup_o          (chain_lookup),
      .lookup_key_o      (chain_lookup_key),
      .lookup_answer_i   (mdc_lookup_answer),
      .read_o            (chain_read),
      .read_req_o        (chain_read_req),
      .read_ready_i      (mdc_read_ready),
      .read_answer_i     (mdc_read_answer),
      .update_o          (chain_update),
      .update_req_o      (chain_update_req),
      .update_ready_i    (mdc_update_ready),
      .update_answer_i   (mdc_update_answer),
      .release_o         (chain_release),
      .release_line_o    (chain_release_line),
      .release_ready_i   (!job_release),
      .root_write_o      (root_write),
      .root_generation_o (root_generation),
      .root_slot_o       (root_slot),
      .root_tag_o        (root_tag),
      .fetch_valid_o     (chain_fetch_valid),
      .fetch_o           (chain_fetch),
      .fetch_ready_i     (meta_fetch_ready && !walk_fetch_first),
      .rbeat_valid_i     (mem_mde_rbeat_valid_i),
      .rbeat_i           (mem_mde_rbeat_i),
      .write_valid_o     (meta_write_valid),
      .write_o           (meta_write),
      .write_ready_i     (meta_write_ready && !meta_write_hold && !mem_read_waiting),
      .bresp_valid_i     (mem_mde_bresp_valid_i),
      .bresp_i           (mem_mde_bresp_i),
      .tag_req_valid_o   (chain_tag_valid),
      .tag_req_ready_i   (tag_mde_req_ready_i && !walk_tag_first),
      .tag_req_o         (chain_tag_req),
      .tag_answer_valid_i(tag_mde_answer_valid_i),
      .tag_answer_i      (tag_mde_answer_i),
      .key_req_valid_o   (chain_key_valid),
      .key_req_ready_i   (key_mde_req_ready_i),
      .key_req_o         (chain_key_req),
      .tree_fail_o       (tree_fail),
      .fault_valid_o     (evb_fault_valid),
      .fault_o           (evb_fault),
      .fault_take_i      (!mem_fault_valid && !walk_fault_valid),
      .quiet_o           (evb_quiet)
  );

  // A retiring entry is installed only in a cycle with no walk fill offered,
  // and walk fills are held back until the cache has installed or refused it.
  // Otherwise a walk would offer its fill to a busy cache, and its request
  // could change as other walks come and go before the cache takes it. The
  // refusal of a clean-only fill comes in the cache's check cycle, so it
  // belongs to the install until the cache is ready again.
  assign mdc_fill_valid = evb_install_valid || (walk_fill_valid && !install_busy);
  assign mdc_fill = evb_install_valid ? evb_install : walk_fill;
  assign install_busy = install_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_fill_offered_q <= 1'b0;
      install_pending_q   <= 1'b0;
    end else begin
      walk_fill_offered_q <= walk_fill_valid && !mdc_fill_ready && !mdc_invalidate;
      if (evb_install_valid) begin
        install_pending_q <= 1'b1;
      end else if (mdc_fill_ready || mdc_invalidate) begin
        install_pending_q <= 1'b0;
      end
    end
  end

  // The chains release their held ancestors on the job's release port.
  assign commit_release = job_release || chain_release;
  assign commit_line = job_release ? job_line : chain_release_line;

  // Parent fetches go ahead of the walks', except that a walk fetch already
  // offered to memory stays there until it is taken.
  assign walk_fetch_first = walk_fetch_offered_q || !chain_fetch_valid;
  assign meta_fetch_valid = chain_fetch_valid || walk_fetch_valid;
  assign meta_fetch = walk_fetch_first ? walk_fetch : chain_fetch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_fetch_offered_q <= 1'b0;
    end else begin
      walk_fetch_offered_q <= walk_fetch_valid && walk_fetch_first && !meta_fetch_ready;
    end
  end
  // Tag ops take turns once a chain op has been taken, because a chain asks
  // again at once after a no_key answer and its retries through a health
  // alarm would otherwise keep every walk op out of the tagger.
  assign walk_tag_first = walk_tag_valid && (walk_tag_turn_q || !chain_tag_valid);
  assign mde_tag_req_valid_o = chain_tag_valid || walk_tag_valid;
  assign mde_tag_req_o = walk_tag_first ? walk_tag_req : chain_tag_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_tag_turn_q <= 1'b0;
    end else if (mde_tag_req_valid_o && tag_mde_req_ready_i) begin
      walk_tag_turn_q <= !walk_tag_first;
    end
  end

  // key requests, the chain's first
  assign mde_key_req_valid_o = chain_key_valid || walk_key_valid;
  assign mde_key_req_o = chain_key_valid ? chain_key_req : walk_key_req;

  // memory faults first, the walk's waits, then the eviction buffer's
  assign mde_fault_valid_o = mem_fault_valid || walk_fault_valid || evb_fault_valid;
  assign mde_fault_o = mem_fault_valid ? mem_fault : walk_fault_valid ? walk_fault : evb_fault;

  // metadata cache
  cie_mdc u_mdc (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .eng_mdc_lookup_valid_i       (mdc_lookup_valid),
      .eng_mdc_lookup_i             (mdc_lookup),
      .mdc_eng_lookup_valid_o       (mdc_lookup_answer_valid),
      .mdc_eng_lookup_o             (mdc_lookup_answer),
      .eng_mdc_release_valid_i      (commit_release),
      .eng_mdc_release_line_i       (commit_line),
      .eng_mdc_update_valid_i       (mdc_update_valid),
      .mdc_eng_update_ready_o       (mdc_update_ready),
      .eng_mdc_update_i             (mdc_update),
      .mdc_eng_update_answer_valid_o(mdc_update_answer_valid),
      .mdc_eng_update_answer_o      (mdc_update_answer),
      .eng_mdc_read_valid_i         (mdc_read_valid),
      .mdc_eng_read_ready_o         (mdc_read_ready),
      .eng_mdc_read_i               (mdc_read),
      .mdc_eng_read_answer_valid_o  (mdc_read_answer_valid),
      .mdc_eng_read_answer_o        (mdc_read_answer),
      .eng_mdc_fill_valid_i         (mdc_fill_valid),
      .mdc_eng_fill_ready_o         (mdc_fill_ready),
      .eng_mdc_fill_i               (mdc_fill),
      .eng_mdc_fill_clean_only_i    (evb_install_valid),
      .eng_mdc_refuse_held_i        (rng_mde_stalled_i),
      .mdc_eng_evict_valid_o        (mdc_evict_valid),
      .eng_mdc_evict_ready_i        (mdc_evict_ready),
      .mdc_eng_evict_o              (mdc_evict),
      .mdc_eng_fill_refused_o       (mdc_fill_refused),
      .mdc_eng_fill_blocked_o       (mdc_fill_blocked),
      .eng_mdc_invalidate_i         (mdc_invalidate),
      .eng_mdc_tag_write_valid_i    (trk_mde_tag_valid_i),
      .mdc_eng_tag_write_ready_o    (mde_trk_tag_ready_o),
      .eng_mdc_tag_write_i          (trk_mde_tag_i),
      .eng_mdc_tag_fill_valid_i     (tag_fill_valid),
      .mdc_eng_tag_fill_ready_o     (tag_fill_ready),
      .eng_mdc_tag_fill_i           (tag_fill),
      .eng_mdc_tag_lookup_valid_i   (tag_lookup_valid),
      .mdc_eng_tag_lookup_ready_o   (tag_lookup_ready),
      .eng_mdc_tag_lookup_i         (tag_lookup),
      .mdc_eng_tag_answer_valid_o   (tag_answer_valid),
      .mdc_eng_tag_answer_o         (tag_answer),
      .mdc_eng_tag_writeback_valid_o(tag_writeback_valid),
      .eng_mdc_tag_writeback_ready_i(tag_writeback_ready && !mem_read_waiting),
      .mdc_eng_tag_writeback_o      (tag_writeback),
      .eng_mdc_tag_ack_valid_i      (tag_ack_valid),
      .eng_mdc_tag_ack_entry_i      (tag_ack_entry),
      .eng_mdc_tag_invalidate_i     (mdc_invalidate)
  );

  assign tag_fill_take = tag_fill_valid && tag_fill_ready;

  // tag line fetches and write-backs
  cie_mde_mem u_mem (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tag_base_i(regs_mde_cfg_i.tag_base),
      .drop_i(mdc_invalidate),
      .fetch_valid_i(pipe_tag_fetch || read_fetch),
      .fetch_slot_i(tag_answer.slot),
      .fetch_key_i(pipe_tag_fetch ? pipe_tag_fetch_key : read_fetch_key),
      .mde_mdc_tag_fill_valid_o(tag_fill_valid),
      .mdc_mde_tag_fill_ready_i(tag_fill_ready),
      .mde_mdc_tag_fill_o(tag_fill),
      .mdc_mde_tag_writeback_valid_i(tag_writeback_valid && !mem_read_waiting),
      .mde_mdc_tag_writeback_ready_o(tag_writeback_ready),
      .mdc_mde_tag_writeback_i(tag_writeback),
      .mde_mdc_tag_ack_valid_o(tag_ack_valid),
      .mde_mdc_tag_ack_entry_o(tag_ack_entry),
      .mde_mem_req_valid_o(mde_mem_req_valid_o),
      .mde_mem_req_o(mde_mem_req_o),
      .mem_mde_req_ready_i(mem_mde_req_ready_i),
      .mde_mem_wbeat_valid_o(mde_mem_wbeat_valid_o),
      .mde_mem_wbeat_o(mde_mem_wbeat_o),
      .mem_mde_wbeat_ready_i(mem_mde_wbeat_ready_i),
      .mem_mde_rbeat_valid_i(mem_mde_rbeat_valid_i),
      .mem_mde_rbeat_i(mem_mde_rbeat_i),
      .mem_mde_bresp_valid_i(mem_mde_bresp_valid_i),
      .mem_mde_bresp_i(mem_mde_bresp_i),
      .quiet_o(mem_quiet),
      .count_tag_fetch_o(count_tag_fetch),
      .count_meta_write_o(count_meta_write),
      .meta_fetch_valid_i(meta_fetch_valid && !tag_fetch_offered_q),
      .meta_fetch_i(meta_fetch),
      .meta_fetch_ready_o(meta_fetch_port_ready),
      .meta_write_valid_i(meta_write_valid && !meta_write_hold && !mem_read_waiting),
      .meta_write_i(meta_write),
      .meta_write_ready_o(meta_write_ready),
      .count_meta_fetch_o(count_meta_fetch),
      .mde_fault_valid_o(mem_fault_valid),
      .mde_fault_o(mem_fault)
  );

  // A read request offered to memory must stay until it is taken, so no
  // write-back address is taken in behind it, and a metadata fetch does not
  // replace a tag line fetch already offered.
  assign mem_read_waiting = mde_mem_req_valid_o && !mde_mem_req_o.write && !mem_mde_req_ready_i;
  assign meta_fetch_ready = meta_fetch_port_ready && !tag_fetch_offered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_fetch_offered_q <= 1'b0;
    end else begin
      tag_fetch_offered_q <= mem_read_waiting && mde_mem_req_o.id[MEM_ID_W-1-:2] == MEM_CLASS_TAG;
    end
  end

  // miss counters
  assign mde_count_o = '{
          ctr_hit: count_hit,
          ctr_miss: count_miss,
          meta_fetch: count_meta_fetch,
          tag_fetch: count_tag_fetch,
          meta_write: count_meta_write
      };

  // The commit's walk takes a free slot when no walk has its page, and its
  // end is the end of that slot. Any other end wakes a waiting commit. A
  // commit walk that gives up at the key-wait limit fails the commit at once
  // and logs the key-wait fault itself, because the job has no request entry.
  assign job_walk_idle = walk_free && !commit_match && !busy;
  assign job_walk_end = commit_walking_q ? walk_end[commit_slot_q] || walk_wait_fail[commit_slot_q]
      : |walk_end;
  assign job_walk_fail = walk_fail[commit_slot_q] || walk_wait_fail[commit_slot_q];

  always_comb begin
    for (int unsigned s = 0; s < WALK_SLOTS; s++) begin
      walk_wait_log[s] = commit_walking_q && commit_slot_q == walk_idx_t'(s);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_walking_q <= 1'b0;
      commit_slot_q <= '0;
    end else if (commit_walk_start) begin
      commit_walking_q <= 1'b1;
      commit_slot_q <= walk_free_slot;
    end else if (walk_end[commit_slot_q]) begin
      commit_walking_q <= 1'b0;
    end
  end

  // commit and tag line read of the re-encryption job
  cie_mde_job u_job (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .open_i                         (open),
      .trk_mde_commit_valid_i         (trk_mde_commit_valid_i),
      .mde_trk_commit_ready_o         (mde_trk_commit_ready_o),
      .trk_mde_commit_i               (trk_mde_commit_i),
      .mde_trk_commit_answer_valid_o  (mde_trk_commit_answer_valid_o),
      .mde_trk_commit_answer_o        (mde_trk_commit_answer_o),
      .trk_mde_tag_read_valid_i       (trk_mde_tag_read_valid_i),
      .mde_trk_tag_read_ready_o       (mde_trk_tag_read_ready_o),
      .trk_mde_tag_read_i             (trk_mde_tag_read_i),
      .mde_trk_tag_read_answer_valid_o(mde_trk_tag_read_answer_valid_o),
      .mde_trk_tag_read_answer_o      (mde_trk_tag_read_answer_o),
      .engine_lookup_i                (engine_lookup),
      .commit_lookup_o                (commit_lookup),
      .commit_lookup_req_o            (commit_lookup_req),
      .lookup_answer_i                (mdc_lookup_answer),
      .engine_read_i                  (engine_read),
      .commit_read_o                  (commit_read),
      .commit_read_req_o              (commit_read_req),
      .read_ready_i                   (mdc_read_ready),
      .read_answer_i                  (mdc_read_answer),
      .chain_update_i                 (chain_update),
      .commit_update_o                (commit_update),
      .commit_update_req_o            (commit_update_req),
      .update_ready_i                 (mdc_update_ready),
      .commit_release_o               (job_release),
      .commit_line_o                  (job_line),
      .commit_owns_slices_o           (commit_owns_slices),
      .walk_idle_i                    (job_walk_idle),
      .walk_end_i                     (job_walk_end),
      .walk_fail_i                    (job_walk_fail),
      .walk_start_i                   (p1_walk_start),
      .chain_idle_i                   (chain_idle),
      .chain_done_i                   (chain_done),
      .commit_walk_start_o            (commit_walk_start),
      .commit_page_o                  (commit_page),
      .tag_port_busy_i                (pipe_tag_lookup_valid),
      .read_lookup_o                  (read_lookup),
      .read_lookup_req_o              (read_lookup_req),
      .tag_lookup_ready_i             (tag_lookup_ready),
      .tag_answer_i                   (tag_answer),
      .tag_fill_take_i                (tag_fill_take),
      .tag_fill_i                     (tag_fill),
      .read_fetch_o                   (read_fetch),
      .read_fetch_key_o               (read_fetch_key),
      .idle_o                         (job_idle)
  );

endmodule
