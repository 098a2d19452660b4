// Page-key cache types

package cie_pkc_pkg;
  import cie_pkg::*;

  localparam int unsigned DOMAIN_W = 8;
  localparam int unsigned OBJECT_W = 48;
  localparam int unsigned EPOCH_W = 64;
  localparam int unsigned PIN_W = $clog2(TRACKERS + 1);
  localparam int unsigned SEQ_W = MDU_TAG_W - PKC_IDX_W;
  localparam int unsigned WAIT_COUNT_W = 32;

  localparam logic [DOMAIN_W-1:0] DOMAIN_XTS = 8'h11;

  // derivation context of one entry
  typedef struct packed {
    slot_t               slot;
    logic [DOMAIN_W-1:0] domain;
    logic [OBJECT_W-1:0] object;
    logic [EPOCH_W-1:0]  epoch;
    gen_t                gen;
  } pkc_tag_t;

  typedef logic [PIN_W-1:0] pin_count_t;

  // state of a lookup between its arrival and its answer
  typedef enum logic [1:0] {
    WAIT_PENDING = 2'd0,
    WAIT_READY   = 2'd1,
    WAIT_NO_KEY  = 2'd2,
    WAIT_TIMEOUT = 2'd3
  } wait_state_e;

endpackage
