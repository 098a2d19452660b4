// Shared types and constants

package cie_pkg;

  // build parameters
  localparam int unsigned BUILD_ID = cie_build_pkg::BUILD_ID;
  localparam int unsigned DATA_W = cie_build_pkg::DATA_W;
  localparam int unsigned AXI_ID_W = cie_build_pkg::AXI_ID_W;
  localparam int unsigned TRACKERS = cie_build_pkg::TRACKERS;
  localparam int unsigned KEY_IDS = cie_build_pkg::KEY_IDS;
  localparam int unsigned REGIONS = cie_build_pkg::REGIONS;
  localparam int unsigned PAGES_LOG2 = cie_build_pkg::PAGES_LOG2;
  localparam int unsigned TREE_LEVELS = cie_build_pkg::TREE_LEVELS;
  localparam int unsigned MASK_ORDER = cie_build_pkg::MASK_ORDER;
  localparam int unsigned AES_LANES = cie_build_pkg::AES_LANES;
  localparam int unsigned GHASH_MULTS = cie_build_pkg::GHASH_MULTS;
  localparam int unsigned MDC_LINES = cie_build_pkg::MDC_LINES;
  localparam int unsigned PKC_ENTRIES = cie_build_pkg::PKC_ENTRIES;
  localparam int unsigned WALK_SLOTS = cie_build_pkg::WALK_SLOTS;
  localparam int unsigned CHAIN_SLOTS = cie_build_pkg::CHAIN_SLOTS;
  localparam int unsigned REENC_SLOTS = cie_build_pkg::REENC_SLOTS;
  localparam int unsigned EVB_ENTRIES = cie_build_pkg::EVB_ENTRIES;
  localparam int unsigned DRBG_INSTANCES = cie_build_pkg::DRBG_INSTANCES;

  // addresses
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - LINE_OFFSET_W;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned PAGE_ADDR_W = ADDR_W - PAGE_OFFSET_W;
  localparam int unsigned LINE_W = LINE_BYTES * 8;

  // beats of one line on the internal datapath and on both AXI ports
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned BEATS = LINE_W / DATA_W;
  localparam int unsigned BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned BEAT_SIZE = $clog2(STRB_W);

  // index widths
  localparam int unsigned TRK_IDX_W = $clog2(TRACKERS);
  localparam int unsigned KEY_ID_W = $clog2(KEY_IDS);
  localparam int unsigned REGION_IDX_W = $clog2(REGIONS);

  // memory port IDs: class in the top two bits, index below
  localparam int unsigned MEM_ID_W = 8;
  localparam int unsigned MEM_ID_INDEX_W = MEM_ID_W - 2;
  localparam logic [1:0] MEM_CLASS_DATA = 2'd0;
  localparam logic [1:0] MEM_CLASS_TAG = 2'd1;
  localparam logic [1:0] MEM_CLASS_META = 2'd2;
  localparam logic [1:0] MEM_CLASS_REENC = 2'd3;

  // protected window and metadata areas, each aligned to its own size
  localparam int unsigned PROT_WINDOW_LOG2 = PAGES_LOG2 + PAGE_OFFSET_W;
  localparam int unsigned CTR_AREA_LOG2 = PAGES_LOG2 + 6;
  localparam int unsigned TAG_AREA_LOG2 = PAGES_LOG2 + 9;
  localparam int unsigned TREE_AREA_LOG2 = PAGES_LOG2 + 4;

  // masking and randomness
  localparam int unsigned SHARES = MASK_ORDER + 1;
  localparam int unsigned RAND_W = 64 * DRBG_INSTANCES;
  localparam int unsigned MDU_TAG_W = 16;

  // key slots: data key IDs, then the tree key
  localparam int unsigned SLOTS = KEY_IDS + 1;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned GEN_W = 8;
  localparam int unsigned PKC_IDX_W = $clog2(PKC_ENTRIES);

  // opaque op tags carried through the AES pipeline
  localparam int unsigned AES_TAG_W = 16;
  localparam int unsigned AES_SIDE_TAG_W = 16;

  // region lookup latency in cycles, fixed
  localparam int unsigned LOOKUP_STAGES = 2;

  // APB register file
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned REG_VERSION_VALUE = 32'h0001_0000;

  localparam logic [APB_ADDR_W-1:0] REG_CAP0 = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CAP1 = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_DEFAULT_POLICY = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_CTR_BASE_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_CTR_BASE_HI = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_TAG_BASE_LO = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_TAG_BASE_HI = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_TREE_BASE_LO = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_TREE_BASE_HI = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_PROT_BASE_LO = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_PROT_BASE_HI = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_KEY_WAIT_LIMIT = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_TREE_CMD = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_KEY_CMD = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_KEY_STATUS = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_LOCKDOWN_EN_LO = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_LOCKDOWN_EN_HI = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_KEY_SHARE0 = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_KEY_SHARE1 = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_KEY_VALID_LO = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] REG_KEY_VALID_HI = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] REG_KEY_LOCKED_LO = 12'h0A8;
  localparam logic [APB_ADDR_W-1:0] REG_KEY_LOCKED_HI = 12'h0AC;
  localparam logic [APB_ADDR_W-1:0] REG_KEY_BUSY_LO = 12'h0B0;
  localparam logic [APB_ADDR_W-1:0] REG_KEY_BUSY_HI = 12'h0B4;
  localparam logic [APB_ADDR_W-1:0] REG_KEY_CTR_VALID_LO = 12'h0B8;
  localparam logic [APB_ADDR_W-1:0] REG_KEY_CTR_VALID_HI = 12'h0BC;
  localparam logic [APB_ADDR_W-1:0] REG_ENTROPY_CFG = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_RCT_CUTOFF = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] REG_APT_CUTOFF = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] REG_RESEED_INTERVAL = 12'h0CC;
  localparam logic [APB_ADDR_W-1:0] REG_HEALTH_STATUS = 12'h0D0;
  localparam logic [APB_ADDR_W-1:0] REG_HEALTH_CTRL = 12'h0D4;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_COUNT = 12'h0E0;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_DATA0 = 12'h0E4;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_DATA1 = 12'h0E8;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_POP = 12'h0EC;
  localparam logic [APB_ADDR_W-1:0] REG_COUNTER_BASE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_REGION_BASE = 12'h400;
  localparam int unsigned REG_REGION_STRIDE = 16;

  // common scalar types
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [PAGE_ADDR_W-1:0] page_addr_t;
  typedef logic [AXI_ID_W-1:0] axi_id_t;
  typedef logic [MEM_ID_W-1:0] mem_id_t;
  typedef logic [TRK_IDX_W-1:0] trk_idx_t;
  typedef logic [KEY_ID_W-1:0] key_id_t;
  typedef logic [BEAT_IDX_W-1:0] beat_idx_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [STRB_W-1:0] strb_t;

  typedef enum logic [1:0] {
    POLICY_BYPASS = 2'd0,
    POLICY_XTS = 2'd1,
    POLICY_CTR = 2'd2,
    POLICY_RESERVED = 2'd3
  } policy_e;

  typedef enum logic [1:0] {
    AXI_BURST_FIXED = 2'd0,
    AXI_BURST_INCR = 2'd1,
    AXI_BURST_WRAP = 2'd2,
    AXI_BURST_RESERVED = 2'd3
  } axi_burst_e;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'd0,
    AXI_RESP_EXOKAY = 2'd1,
    AXI_RESP_SLVERR = 2'd2,
    AXI_RESP_DECERR = 2'd3
  } axi_resp_e;

  // beats of one burst that fall in one line, in burst order
  typedef struct packed {
    logic [LINE_OFFSET_W-1:0] offset;
    logic [LINE_OFFSET_W-1:0] wrap_mask;
    logic [2:0] size;
    logic [LINE_OFFSET_W-1:0] beats_m1;
    logic burst_first;
    logic burst_last;
    logic burst_error;
  } run_desc_t;

  // line request from the front end, tracker entry reserved
  typedef struct packed {
    line_addr_t line_addr;
    logic write;
    axi_id_t id;
    trk_idx_t idx;
    run_desc_t desc;
  } line_req_t;

  // Result of the region lookup. A counter-mode line refused because the tree
  // is not open has tree_closed set instead of access_fault. It makes no memory
  // access either, but counts under its policy.
  typedef struct packed {
    policy_e policy;
    key_id_t key_id;
    logic tree_closed;
    logic access_fault;
  } line_attr_t;

  typedef struct packed {
    line_req_t  req;
    line_attr_t attr;
  } trk_req_t;

  // write data beat into a tracker entry
  typedef struct packed {
    trk_idx_t idx;
    beat_idx_t beat;
    data_t data;
    strb_t strb;
  } trk_wbeat_t;

  // read data beat of one line back to the front end
  typedef struct packed {
    axi_id_t id;
    beat_idx_t beat;
    data_t data;
    logic error;
    run_desc_t desc;
  } trk_rbeat_t;

  // write completion of one line back to the front end
  typedef struct packed {
    axi_id_t id;
    logic error;
    logic burst_last;
  } trk_bline_t;

  // memory port requests and returns
  typedef struct packed {
    mem_id_t id;
    line_addr_t line_addr;
    logic write;
  } mem_req_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
  } mem_wbeat_t;

  typedef struct packed {
    mem_id_t id;
    beat_idx_t beat;
    data_t data;
    logic error;
  } mem_rbeat_t;

  typedef struct packed {
    mem_id_t id;
    logic error;
  } mem_bresp_t;

  // masked derivation unit job: AES-256 of up to four public blocks under a shared key
  typedef enum logic {
    MDU_OP_ACTIVATE = 1'b0,
    MDU_OP_DERIVE   = 1'b1
  } mdu_op_e;

  typedef logic [127:0] block_t;
  typedef logic [255:0] key256_t;

  typedef struct packed {
    mdu_op_e op;
    logic [1:0] blocks_m1;
    block_t [3:0] block;
    logic [MDU_TAG_W-1:0] tag;
  } mdu_req_t;

  typedef struct packed {
    logic [MDU_TAG_W-1:0] tag;
    block_t [3:0] key;
  } mdu_session_t;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [PKC_IDX_W-1:0] pkc_idx_t;

  // key command as accepted by the register file
  typedef enum logic [1:0] {
    KEY_CMD_NONE = 2'd0,
    KEY_CMD_LOAD = 2'd1,
    KEY_CMD_ZEROIZE = 2'd2,
    KEY_CMD_RESERVED = 2'd3
  } key_cmd_op_e;

  typedef struct packed {
    slot_t slot;
    key_cmd_op_e op;
  } key_cmd_t;

  // key store state seen by software
  typedef struct packed {
    logic [KEY_IDS-1:0] key_valid;
    logic [KEY_IDS-1:0] key_ctr_valid;
    logic [KEY_IDS-1:0] key_locked;
    logic [KEY_IDS-1:0] key_busy;
    logic tree_key_valid;
    logic tree_key_busy;
    logic load_busy;
    logic load_aborted;
    slot_t load_slot;
  } ks_status_t;

  // derivation request from the page-key cache, under the slot's W_X or W_C
  typedef struct packed {
    slot_t slot;
    logic xts;
    gen_t gen;
    mdu_req_t job;
  } ks_derive_req_t;

  // session key lookup by a tracker entry, XTS pair per key ID
  // Session key lookup by a tracker entry. An XTS lookup names the key ID's
  // pair, a counter-mode lookup the page key K(key ID, P, major).
  typedef struct packed {
    trk_idx_t idx;
    key_id_t key_id;
    logic ctr;
    page_addr_t page;
    logic [63:0] major;
  } pkc_lookup_t;

  typedef enum logic [1:0] {
    PKC_READY = 2'd0,
    PKC_NO_KEY = 2'd1,
    PKC_TIMEOUT = 2'd2,
    PKC_RESERVED = 2'd3
  } pkc_status_e;

  typedef struct packed {
    trk_idx_t idx;
    pkc_status_e status;
    pkc_idx_t entry;
  } pkc_answer_t;

  // XTS data-bank contents: K1 and its final round key pair
  typedef struct packed {
    key256_t key;
    key256_t final_pair;
  } xts_data_key_t;

  // counter-mode data-bank contents, power[j] = H^(5-j) multiplies block j
  typedef struct packed {
    block_t [3:0] power;
    block_t length_product;
  } ctr_data_key_t;

  // counter-mode metadata geometry
  localparam int unsigned LINES_PER_PAGE = 64;
  localparam int unsigned LINE_INDEX_W = 6;
  localparam int unsigned MAJOR_W = 64;
  localparam int unsigned MINOR_W = 7;
  localparam int unsigned DATA_TAG_W = 64;
  localparam int unsigned NODE_TAG_W = 56;
  localparam int unsigned TREE_ARITY = 8;

  typedef logic [PAGES_LOG2-1:0] page_idx_t;
  typedef logic [LINE_INDEX_W-1:0] line_idx_t;
  typedef logic [MAJOR_W-1:0] major_t;
  typedef logic [MINOR_W-1:0] minor_t;
  typedef logic [DATA_TAG_W-1:0] data_tag_t;

  // counter lookup by a tracker entry
  typedef struct packed {
    trk_idx_t idx;
    page_idx_t page;
    line_idx_t line;
    logic write;
  } ctr_lookup_t;

  typedef enum logic [1:0] {
    CTR_OK = 2'd0,
    CTR_FAULT = 2'd1,
    CTR_UNAVAILABLE = 2'd2,
    CTR_KEY_WAIT = 2'd3
  } ctr_status_e;

  // Answer to a lookup: the verified counter and, for a read, the stored tag
  // of the line. CTR_FAULT is a failed walk, CTR_KEY_WAIT a walk that passed
  // the key-wait limit, CTR_UNAVAILABLE a tree that is not ready or has failed.
  typedef struct packed {
    trk_idx_t idx;
    ctr_status_e status;
    major_t major;
    minor_t minor;
    data_tag_t tag;
  } ctr_answer_t;

  // minor increment by a write whose key is pinned and keystream slot reserved
  typedef struct packed {
    trk_idx_t idx;
    page_idx_t page;
    line_idx_t line;
    major_t major;
  } ctr_incr_t;

  typedef enum logic [1:0] {
    CTR_INCR_OK = 2'd0,
    CTR_INCR_RETRY = 2'd1,
    CTR_INCR_OVERFLOW = 2'd2,
    CTR_INCR_MAJOR = 2'd3
  } ctr_incr_status_e;

  // Increment answer, CTR_INCR_LATENCY cycles after the request. RETRY means
  // the block is sealed or gone, so the entry looks up again. MAJOR means the
  // block holds another major, given in the answer, and nothing was
  // incremented. OVERFLOW means the minor was at its maximum and the page's
  // job owns the write from here.
  typedef struct packed {
    trk_idx_t idx;
    ctr_incr_status_e status;
    major_t major;
    minor_t minor;
  } ctr_incr_answer_t;

  localparam int unsigned CTR_INCR_LATENCY = 2;

  // data tag into its tag line after a counter-mode write
  typedef struct packed {
    page_idx_t page;
    line_idx_t line;
    data_tag_t tag;
  } ctr_tag_write_t;

  // Counter block commit by a page's re-encryption job: the block moves from
  // major to major + 1 with every minor 0. The answer carries the minors it
  // held before, which the job needs to decrypt the old lines.
  typedef struct packed {
    page_idx_t page;
    major_t major;
  } ctr_commit_t;

  typedef struct packed {
    ctr_status_e status;
    logic [LINES_PER_PAGE-1:0][MINOR_W-1:0] minors;
  } ctr_commit_answer_t;

  // one tag line of a page read by the re-encryption job, lines 8 x part to
  // 8 x part + 7, answered in request order
  localparam int unsigned TAG_LINE_PARTS = LINES_PER_PAGE / 8;

  typedef struct packed {
    page_idx_t page;
    logic [$clog2(TAG_LINE_PARTS)-1:0] part;
  } ctr_tag_read_t;

  typedef struct packed {
    ctr_status_e status;
    logic [7:0][DATA_TAG_W-1:0] tags;
  } ctr_tag_read_answer_t;

  // counter block and tree node tags, computed under tree-derived keys
  localparam int unsigned META_TAG_OP_W = 9;

  typedef enum logic {
    META_BLOCK = 1'b0,
    META_NODE  = 1'b1
  } meta_kind_e;

  // Object is the window page or (level << 40) | node, epoch the major or
  // version >> 7, nonce the sum of the minors or version & 0x7F.
  // Chain is set by a write-back chain, whose key derivations go ahead of
  // every other waiting derivation.
  typedef struct packed {
    logic chain;
    logic [META_TAG_OP_W-1:0] op;
    meta_kind_e kind;
    logic [47:0] object;
    logic [63:0] epoch;
    logic [15:0] nonce;
    logic [LINE_W-1:0] content;
  } meta_tag_req_t;

  // tree-derived key wanted ahead of its tag op, no answer
  typedef struct packed {
    logic chain;
    meta_kind_e kind;
    logic [47:0] object;
    logic [63:0] epoch;
  } meta_key_req_t;

  // 56-bit tag with a zero result already stored as one, or no key
  typedef struct packed {
    logic [META_TAG_OP_W-1:0] op;
    logic no_key;
    logic [NODE_TAG_W-1:0] value;
  } meta_tag_answer_t;

  // fault log entry as raised by its source
  typedef enum logic [3:0] {
    FAULT_NONE = 4'd0,
    FAULT_DATA_TAG = 4'd1,
    FAULT_BLOCK_TAG = 4'd2,
    FAULT_NODE_TAG = 4'd3,
    FAULT_META_FETCH = 4'd4,
    FAULT_META_WRITE = 4'd5,
    FAULT_DATA_MEM = 4'd6,
    FAULT_CHAIN_DISCARD = 4'd7,
    FAULT_KEY_WAIT = 4'd8
  } fault_type_e;

  typedef struct packed {
    fault_type_e kind;
    line_addr_t line_addr;
    slot_t slot;
    axi_id_t id;
    logic write;
    logic internal;
  } fault_event_t;

  // one answered run for the traffic counters; attributed is low for an
  // access fault or an error burst, which count by direction and error only
  typedef struct packed {
    logic error;
    logic attributed;
    policy_e policy;
  } run_event_t;

  // metadata engine events for the miss counters, each at most once a cycle
  typedef struct packed {
    logic ctr_hit;
    logic ctr_miss;
    logic meta_fetch;
    logic tag_fetch;
    logic meta_write;
  } mde_count_t;

  // region table entry, base and limit are inclusive page numbers
  typedef struct packed {
    logic enable;
    policy_e policy;
    key_id_t key_id;
    page_addr_t base;
    page_addr_t limit;
  } region_t;

  // global lookup settings
  typedef struct packed {
    policy_e default_policy;
    key_id_t default_key_id;
    addr_t   ctr_base;
    addr_t   tag_base;
    addr_t   tree_base;
    addr_t   prot_base;
  } lookup_cfg_t;

  // GHASH unit, sums of products over GF(2^128) with one reduction per op
  localparam int unsigned GHASH_TAG_W = 16;
  localparam int unsigned GHASH_LATENCY = 2;

  // one product term, a block times a power of H
  typedef struct packed {
    block_t block;
    block_t power;
  } ghash_pair_t;

  // Op on either port. Unused pairs are zero, and the addend is L*H on the op
  // that carries the length block, else zero.
  typedef struct packed {
    ghash_pair_t [GHASH_MULTS-1:0] pair;
    block_t addend;
    logic [GHASH_TAG_W-1:0] tag;
  } ghash_req_t;

  // reduced sum of products XOR addend, GHASH_LATENCY cycles after the op
  typedef struct packed {
    logic side;
    block_t hash;
    logic [GHASH_TAG_W-1:0] tag;
  } ghash_result_t;

endpackage
