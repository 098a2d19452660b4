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

  typedef logic [SLICE_W-1:0] slice_t;
  typedef slice_t [SLICES-1:0] line_data_t;
  typedef logic [SLICES-1:0] slice_vec_t;
  typedef logic [FIELD_W-1:0] field_t;

  // counter-and-node array
  typedef enum logic {
    META_COUNTER = 1'b0,
    META_NODE = 1'b1
  } meta_kind_e;

  typedef struct packed {
    meta_kind_e kind;
    logic [META_INDEX_W-1:0] index;
  } meta_key_t;

  typedef logic [MDC_LINE_W-1:0] mdc_line_t;
  typedef logic [MDC_SET_W-1:0] mdc_set_t;
  typedef logic [MDC_WAY_W-1:0] mdc_way_t;
  typedef logic [META_TAG_W-1:0] meta_tag_t;

  typedef struct packed {
    meta_key_t key;
    logic hold;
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
  } mdc_update_t;

  typedef enum logic [1:0] {
    UPDATE_DONE = 2'd0,
    UPDATE_GONE = 2'd1,
    UPDATE_OVERFLOW = 2'd2,
    UPDATE_RESERVED = 2'd3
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

  typedef struct packed {
    meta_key_t key;
    logic dirty;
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

endpackage
