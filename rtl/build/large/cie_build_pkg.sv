// Large build parameters

package cie_build_pkg;

  localparam int unsigned BUILD_ID = 0;

  // datapath and ports
  localparam int unsigned DATA_W = 512;
  localparam int unsigned AXI_ID_W = 8;

  // sizes
  localparam int unsigned TRACKERS = 64;
  localparam int unsigned KEY_IDS = 64;
  localparam int unsigned REGIONS = 64;
  localparam int unsigned PAGES_LOG2 = 24;
  localparam int unsigned TREE_LEVELS = 7;
  localparam int unsigned MASK_ORDER = 2;
  localparam int unsigned AES_LANES = 4;
  localparam int unsigned GHASH_MULTS = 4;
  localparam int unsigned MDC_LINES = 256;
  localparam int unsigned PKC_ENTRIES = 128;
  localparam int unsigned WALK_SLOTS = 8;
  localparam int unsigned CHAIN_SLOTS = 4;
  localparam int unsigned REENC_SLOTS = 8;
  localparam int unsigned EVB_ENTRIES = 16;
  localparam int unsigned DRBG_INSTANCES = 2;

endpackage
