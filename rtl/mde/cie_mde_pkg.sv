// Metadata engine types

package cie_mde_pkg;
  import cie_pkg::*;
  import cie_mdc_pkg::*;

  // tree levels: 0 is the counter block, TOP_LEVEL the node under the root
  localparam int unsigned TOP_LEVEL = TREE_LEVELS;
  localparam int unsigned LEVEL_W = 3;
  localparam int unsigned SLOT_IDX_W = 3;
  localparam int unsigned MINOR_BASE = 64;
  localparam int unsigned SLOT_BASE = 64;

  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;
  typedef logic [NODE_TAG_W-1:0] node_tag_t;

  // tree generation, advanced by every tree initialization
  localparam int unsigned TREE_GEN_W = 2;
  localparam int unsigned WALK_IDX_W = 3;

  typedef logic [TREE_GEN_W-1:0] tree_gen_t;
  typedef logic [WALK_IDX_W-1:0] walk_idx_t;

  // stopped cycles of a walk's key waits, as wide as KEY_WAIT_LIMIT
  localparam int unsigned KEY_WAIT_W = 32;
  typedef logic [KEY_WAIT_W-1:0] wait_count_t;

  // tag op of the metadata engine, echoed in the tagger's answer
  typedef struct packed {
    logic chain;
    tree_gen_t generation;
    walk_idx_t slot;
    level_t level;
  } mde_tag_op_t;

  // first line of each level in the tree area, level 1 at zero
  function automatic logic [META_INDEX_W-1:0] level_base(level_t level);
    logic [META_INDEX_W-1:0] base = '0;
    for (int unsigned l = 1; l < TOP_LEVEL; l++) begin
      if (l < 32'(level)) begin
        base = base + (META_INDEX_W'(1) << (PAGES_LOG2 - 3 * l));
      end
    end
    return base;
  endfunction

  // cache key of the counter block (level 0) or node above a page
  function automatic meta_key_t level_key(level_t level, page_idx_t page);
    meta_key_t key;
    if (level == '0) begin
      key.kind  = MDC_COUNTER;
      key.index = META_INDEX_W'(page);
    end else begin
      key.kind  = MDC_NODE;
      key.index = level_base(level) + META_INDEX_W'(page >> (3 * 32'(level)));
    end
    return key;
  endfunction

  // The metadata areas are aligned to their sizes, so their low base bits are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic line_addr_t meta_line_addr(addr_t ctr_base, addr_t tree_base, meta_key_t key);
    if (key.kind == MDC_COUNTER) begin
      return {ctr_base[ADDR_W-1:CTR_AREA_LOG2], key.index[PAGES_LOG2-1:0]};
    end
    return {tree_base[ADDR_W-1:TREE_AREA_LOG2], key.index[TREE_AREA_LOG2-LINE_OFFSET_W-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // slot of the level's block or node in its parent, or in the root
  function automatic slot_idx_t parent_slot(level_t level, page_idx_t page);
    return slot_idx_t'(page >> (3 * 32'(level)));
  endfunction

  // lookup pipeline request, fault set for one answered CTR_FAULT
  typedef struct packed {
    trk_idx_t idx;
    page_idx_t page;
    line_idx_t line;
    logic write;
    logic missed;
    logic fault;
    logic key_wait;
    logic from_buffer;
  } pipe_req_t;

  // lookups waiting off the pipeline, one per tracker entry
  typedef enum logic [2:0] {
    WAIT_NONE  = 3'd0,
    WAIT_RETRY = 3'd1,
    WAIT_WALK  = 3'd2,
    WAIT_TAG   = 3'd3,
    WAIT_FAULT = 3'd4,
    WAIT_KEY   = 3'd5
  } wait_state_e;

  typedef struct packed {
    page_idx_t page;
    line_idx_t line;
    logic write;
    logic missed;
    tag_fetch_idx_t slot;
  } wait_entry_t;

  // walk of one counter block
  typedef enum logic [3:0] {
    WALK_IDLE = 4'd0,
    WALK_PROBE = 4'd1,
    WALK_ANSWER = 4'd2,
    WALK_READ = 4'd3,
    WALK_SLOT = 4'd4,
    WALK_VERIFY = 4'd5,
    WALK_FILL = 4'd6,
    WALK_FILL_WAIT = 4'd7,
    WALK_DRAIN = 4'd8,
    WALK_END = 4'd9,
    WALK_HELD = 4'd10,
    WALK_RESTART = 4'd11
  } walk_state_e;

  // eviction buffer entries and their write-back chain
  localparam int unsigned EVB_IDX_W = $clog2(EVB_ENTRIES);
  localparam int unsigned CHAIN_ENTRIES = TOP_LEVEL + 1;

  localparam int unsigned CHAIN_IDX_W = $clog2(CHAIN_SLOTS);

  typedef logic [EVB_IDX_W-1:0] evb_idx_t;
  typedef logic [LEVEL_W:0] chain_top_t;
  typedef logic [CHAIN_IDX_W-1:0] chain_idx_t;
  typedef logic [EVB_IDX_W:0] evb_count_t;

  typedef enum logic [1:0] {
    EVB_FREE   = 2'd0,
    EVB_OPEN   = 2'd1,
    EVB_SEALED = 2'd2
  } evb_state_e;

  typedef enum logic [4:0] {
    CHAIN_IDLE = 5'd0,
    CHAIN_RESERVED = 5'd1,
    CHAIN_PROBE = 5'd2,
    CHAIN_ANSWER = 5'd3,
    CHAIN_HELD = 5'd4,
    CHAIN_READ = 5'd5,
    CHAIN_SLOT = 5'd6,
    CHAIN_DOWN = 5'd7,
    CHAIN_FETCH = 5'd8,
    CHAIN_VERIFY = 5'd9,
    CHAIN_LOAD = 5'd10,
    CHAIN_SUM = 5'd11,
    CHAIN_TAG = 5'd12,
    CHAIN_LINK = 5'd13,
    CHAIN_LINK_WAIT = 5'd14,
    CHAIN_DISCARD = 5'd15,
    CHAIN_CLAIM = 5'd16
  } chain_state_e;

  // counter block commit of the re-encryption job
  typedef enum logic [3:0] {
    COMMIT_IDLE = 4'd0,
    COMMIT_LOOKUP = 4'd1,
    COMMIT_MATCH = 4'd2,
    COMMIT_WALK = 4'd3,
    COMMIT_WAIT = 4'd4,
    COMMIT_READ = 4'd5,
    COMMIT_CHECK = 4'd6,
    COMMIT_WRITE = 4'd7,
    COMMIT_RELEASE = 4'd8,
    COMMIT_ANSWER = 4'd9
  } commit_state_e;

  // tag line read of the re-encryption job
  typedef enum logic [2:0] {
    READ_IDLE   = 3'd0,
    READ_LOOKUP = 3'd1,
    READ_MATCH  = 3'd2,
    READ_WAIT   = 3'd3,
    READ_ANSWER = 3'd4
  } tag_read_state_e;

  // metadata line write of a sealed entry
  typedef struct packed {
    mem_id_t id;
    line_addr_t line_addr;
    line_data_t data;
  } meta_write_t;

  // tree initialization
  typedef enum logic [1:0] {
    INIT_IDLE  = 2'd0,
    INIT_DRAIN = 2'd1,
    INIT_DROP  = 2'd2,
    INIT_EPOCH = 2'd3
  } init_state_e;

  // tag line write-back
  typedef enum logic [1:0] {
    WB_IDLE = 2'd0,
    WB_ADDR = 2'd1,
    WB_DATA = 2'd2
  } wb_state_e;

endpackage
