// Small build parameters

package cie_build_pkg;

  localparam int unsigned BUILD_ID = 1;

  // datapath and ports
  localparam int unsigned DATA_W = 128;
  localparam int unsigned AXI_ID_W = 8;

  // sizes
  localparam int unsigned TRACKERS = 24;
  localparam int unsigned KEY_IDS = 16;
  localparam int unsigned REGIONS = 16;
  localparam int unsigned PAGES_LOG2 = 18;
  localparam int unsigned TREE_LEVELS = 5;
  localparam int unsigned MASK_ORDER = 1;
  localparam int unsigned AES_LANES = 1;
  localparam int unsigned GHASH_MULTS = 1;
  localparam int unsigned MDC_LINES = 64;
  localparam int unsigned PKC_ENTRIES = 56;
  localparam int unsigned WALK_SLOTS = 4;
  localparam int unsigned CHAIN_SLOTS = 4;
  localparam int unsigned REENC_SLOTS = 4;
  localparam int unsigned EVB_ENTRIES = 12;
  localparam int unsigned DRBG_INSTANCES = 1;

endpackage
