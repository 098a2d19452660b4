// Metadata cache types

package cie_mdc_pkg;
  import cie_pkg::*;

  // line slices, one RAM wrapper each
  localparam int unsigned SLICES = 8;
  localparam int unsigned SLICE_W = 64;
  localparam int unsigned SLICE_IDX_W = 3;
  localparam int unsigned LINE_BIT_W = 9;
  localparam int unsigned FIELD_W = 64;
  localparam int unsigned FIELD_WIDTH_W = 6;

  // counter-and-node array: four ways per set
  localparam int unsigned MDC_WAYS = 4;
  localparam int unsigned MDC_WAY_W = 2;
  localparam int unsigned MDC_SETS = MDC_LINES / MDC_WAYS;
  localparam int unsigned MDC_SET_W = $clog2(MDC_SETS);
  localparam int unsigned MDC_LINE_W = MDC_SET_W + MDC_WAY_W;

  // A key names a counter block by its window page, or a node by its line in
  // the tree area, which needs two bits fewer.
  localparam int unsigned META_INDEX_W = PAGES_LOG2;
  localparam int unsigned META_TAG_W = 1 + META_INDEX_W - MDC_SET_W;

  // Tag-line array: twice the resident footprint of either build (16 or 4
  // pages of 8 tag lines each).
  localparam int unsigned TAG_LINES = MDC_LINES;
  localparam int unsigned TAG_WAYS = 4;
  localparam int unsigned TAG_WAY_W = 2;
  localparam int unsigned TAG_SETS = TAG_LINES / TAG_WAYS;
  localparam int unsigned TAG_SET_W = $clog2(TAG_SETS);
  localparam int unsigned TAG_LINE_W = TAG_SET_W + TAG_WAY_W;
  localparam int unsigned TAG_KEY_W = PAGES_LOG2 + 3;
  localparam int unsigned TAG_KEY_TAG_W = TAG_KEY_W - TAG_SET_W;
  localparam int unsigned TAG_HOLD_ENTRIES = 4;
  localparam int unsigned TAG_HOLD_W = 2;
  localparam int unsigned TAG_FETCH_SLOTS = (TRACKERS >= 64) ? 8 : 4;
  localparam int unsigned TAG_FETCH_W = $clog2(TAG_FETCH_SLOTS);

  typedef logic [SLICE_W-1:0] slice_t;
  typedef slice_t [SLICES-1:0] line_data_t;
  typedef logic [SLICES-1:0] slice_vec_t;
  typedef logic [FIELD_W-1:0] field_t;

  // counter-and-node array
  typedef enum logic {
    MDC_COUNTER = 1'b0,
    MDC_NODE = 1'b1
  } mdc_kind_e;

  typedef struct packed {
    mdc_kind_e kind;
    logic [META_INDEX_W-1:0] index;
  } meta_key_t;

  typedef logic [MDC_LINE_W-1:0] mdc_line_t;
  typedef logic [MDC_SET_W-1:0] mdc_set_t;
  typedef logic [MDC_WAY_W-1:0] mdc_way_t;
  typedef logic [META_TAG_W-1:0] meta_tag_t;

  // Keep marks the block of a write lookup, which is then chosen as a
  // victim only after every other line of its set, until it is updated.
  typedef struct packed {
    meta_key_t key;
    logic hold;
    logic keep;
  } mdc_lookup_t;

  typedef enum logic [1:0] {
    LOOKUP_MISS = 2'd0,
    LOOKUP_HIT = 2'd1,
    LOOKUP_BUSY = 2'd2,
    LOOKUP_RESERVED = 2'd3
  } mdc_lookup_status_e;

  typedef struct packed {
    mdc_lookup_status_e status;
    mdc_line_t line;
    logic dirty;
    logic held;
  } mdc_lookup_answer_t;

  // field update by read-modify-write of one or two slices
  typedef enum logic {
    FIELD_WRITE = 1'b0,
    FIELD_INCREMENT = 1'b1
  } field_op_e;

  typedef struct packed {
    mdc_line_t line;
    meta_key_t key;
    field_op_e op;
    logic [LINE_BIT_W-1:0] offset;
    logic [FIELD_WIDTH_W-1:0] width_m1;
    field_t value;
    logic check_major;
  } mdc_update_t;

  typedef enum logic [1:0] {
    UPDATE_DONE = 2'd0,
    UPDATE_GONE = 2'd1,
    UPDATE_OVERFLOW = 2'd2,
    UPDATE_MAJOR = 2'd3
  } mdc_update_status_e;

  typedef struct packed {
    mdc_update_status_e status;
    field_t old_value;
  } mdc_update_answer_t;

  typedef struct packed {
    mdc_line_t  line;
    meta_key_t  key;
    slice_vec_t slices;
  } mdc_read_t;

  typedef struct packed {
    logic hit;
    line_data_t data;
  } mdc_read_answer_t;

  // A fill with keep_dirty set is refused rather than evict a dirty line.
  typedef struct packed {
    meta_key_t key;
    logic dirty;
    logic keep_dirty;
    line_data_t data;
  } mdc_fill_t;

  typedef struct packed {
    meta_key_t  key;
    line_data_t data;
  } mdc_evict_t;

  typedef enum logic [2:0] {
    FILL_IDLE = 3'd0,
    FILL_CHOOSE = 3'd1,
    FILL_EVICT_READ = 3'd2,
    FILL_EVICT_CAPTURE = 3'd3,
    FILL_HANDOFF = 3'd4,
    FILL_WRITE = 3'd5
  } fill_state_e;

  // tag-line array
  typedef logic [TAG_KEY_W-1:0] tag_key_t;
  typedef logic [TAG_LINE_W-1:0] tag_line_t;
  typedef logic [TAG_SET_W-1:0] tag_set_t;
  typedef logic [TAG_WAY_W-1:0] tag_way_t;
  typedef logic [TAG_KEY_TAG_W-1:0] tag_key_tag_t;
  typedef logic [TAG_HOLD_W-1:0] tag_hold_idx_t;
  typedef logic [TAG_FETCH_W-1:0] tag_fetch_idx_t;

  typedef struct packed {
    page_idx_t page;
    line_idx_t line;
  } tag_lookup_t;

  typedef enum logic [1:0] {
    TAG_HIT = 2'd0,
    TAG_MISS = 2'd1,
    TAG_PENDING = 2'd2,
    TAG_BUSY = 2'd3
  } tag_status_e;

  // MISS has started a fetch in the slot, PENDING joins one
  typedef struct packed {
    tag_status_e status;
    tag_fetch_idx_t slot;
    data_tag_t tag;
  } tag_answer_t;

  typedef struct packed {
    tag_fetch_idx_t slot;
    logic error;
    line_data_t data;
  } tag_fill_t;

  typedef struct packed {
    tag_hold_idx_t entry;
    tag_key_t key;
    slice_vec_t strobe;
    line_data_t data;
  } tag_writeback_t;

  typedef enum logic [1:0] {
    TAG_OP_RUN = 2'd0,
    TAG_OP_EVICT_READ = 2'd1,
    TAG_OP_EVICT_CAPTURE = 2'd2
  } tag_op_state_e;

endpackage
