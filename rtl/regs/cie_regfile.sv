// APB register file

module cie_regfile
  import cie_pkg::*;
  import cie_rng_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                  apb_ime_psel_i,
    input  logic                  apb_ime_penable_i,
    input  logic                  apb_ime_pwrite_i,
    input  logic [APB_ADDR_W-1:0] apb_ime_paddr_i,
    input  logic [APB_DATA_W-1:0] apb_ime_pwdata_i,
    input  logic [           3:0] apb_ime_pstrb_i,
    // verilator lint_off UNUSEDSIGNAL
    // Every register is open to every access type, so PPROT is not decoded.
    input  logic [           2:0] apb_ime_pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                  ime_apb_pready_o,
    output logic [APB_DATA_W-1:0] ime_apb_prdata_o,
    output logic                  ime_apb_pslverr_o,

    // lookup settings
    output region_t     [REGIONS-1:0] regs_lkp_region_o,
    output lookup_cfg_t               regs_lkp_cfg_o,

    // randomness settings and state
    output logic        [    DIVIDER_W-1:0] regs_rng_divider_o,
    output logic        [MIN_ENTROPY_W-1:0] regs_rng_min_entropy_o,
    output logic        [  RCT_COUNT_W-1:0] regs_rng_rct_cutoff_o,
    output logic        [  APT_COUNT_W-1:0] regs_rng_apt_cutoff_o,
    output logic        [     RESEED_W-1:0] regs_rng_reseed_interval_o,
    output logic                            regs_rng_alarm_clear_o,
    input  rng_status_t                     rng_regs_status_i,
    input  logic                            rng_regs_alarm_event_i,

    // key store
    output logic              regs_ks_share_we_o,
    output logic       [ 3:0] regs_ks_share_word_o,
    output logic       [31:0] regs_ks_share_data_o,
    output logic              regs_ks_cmd_valid_o,
    output key_cmd_t          regs_ks_cmd_o,
    input  ks_status_t        ks_regs_status_i,
    input  logic              ks_regs_load_done_i,

    // page-key cache
    output logic [31:0] regs_pkc_key_wait_limit_o,
    input  logic        pkc_cnt_key_miss_i,

    // metadata engine and tree
    output logic       regs_mde_tree_cmd_o,
    input  logic       mde_regs_tree_ready_i,
    input  logic       mde_regs_tree_init_busy_i,
    input  logic       mde_regs_tree_failed_i,
    input  mde_count_t mde_count_i,
    input  logic       reenc_cnt_overflow_i,
    input  logic       reenc_regs_done_i,

    // fault sources
    input logic         trk_fault_valid_i,
    input fault_event_t trk_fault_i,
    input logic         mde_fault_valid_i,
    input fault_event_t mde_fault_i,

    // answered runs
    input logic       trk_cnt_read_valid_i,
    input run_event_t trk_cnt_read_i,
    input logic       trk_cnt_write_valid_i,
    input run_event_t trk_cnt_write_i,

    // lockdown
    output logic    flt_ks_lock_valid_o,
    output key_id_t flt_ks_lock_key_id_o,

    // interrupt
    output logic ime_irq_o
);

  localparam int unsigned IRQ_W = 7;
  localparam int unsigned STATUS_W = 6;
  localparam int unsigned AREAS = 4;
  localparam int unsigned LOCKDOWN_W = 2 * APB_DATA_W;
  localparam int unsigned REGION_NUM_W = 6;
  localparam int unsigned COUNTERS = 13;
  localparam int unsigned RCT_CUTOFF_W = 16;
  localparam int unsigned APT_CUTOFF_W = 11;
  localparam int unsigned COUNTER_INDEX_W = 4;
  localparam int unsigned FAULT_LOG_DEPTH = 16;
  localparam int unsigned FAULT_COUNT_W = $clog2(FAULT_LOG_DEPTH + 1);
  localparam int unsigned FAULT_LOST_W = 16;

  typedef logic [APB_DATA_W-1:0] word_t;

  // field positions
  localparam int unsigned KEY_FIELD_LSB = 8;
  localparam int unsigned REGION_POLICY_LSB = 4;
  localparam int unsigned KEY_CMD_OP_LSB = 8;

  // STATUS bits
  localparam int unsigned STATUS_TREE_READY = 0;
  localparam int unsigned STATUS_TREE_FAILED = 1;
  localparam int unsigned STATUS_HEALTH_ALARM = 2;
  localparam int unsigned STATUS_STARTUP_DONE = 3;
  localparam int unsigned STATUS_KEY_BUSY = 4;
  localparam int unsigned STATUS_TREE_INIT_BUSY = 5;

  // IRQ_STATUS bits
  localparam int unsigned IRQ_HEALTH_ALARM = 0;
  localparam int unsigned IRQ_FAULT_LOGGED = 1;
  localparam int unsigned IRQ_FAULT_LOST = 2;
  localparam int unsigned IRQ_KEY_DONE = 3;
  localparam int unsigned IRQ_LOCKDOWN = 4;
  localparam int unsigned IRQ_TREE_FAILED = 5;
  localparam int unsigned IRQ_REENC_DONE = 6;

  // FAULT_POP bits
  localparam int unsigned FAULT_POP_ENTRY = 0;
  localparam int unsigned FAULT_POP_CLEAR_LOST = 1;

  // KEY_CMD operations
  localparam logic [1:0] KEY_OP_LOAD = 2'd1;
  localparam logic [1:0] KEY_OP_ZEROIZE = 2'd2;

  // reset values
  localparam word_t KEY_WAIT_LIMIT_RESET = 32'd4096;
  localparam logic [7:0] ENTROPY_DIVIDER_RESET = 8'd8;
  localparam logic [7:0] ENTROPY_MIN_RESET = 8'd8;
  localparam logic [RCT_CUTOFF_W-1:0] RCT_CUTOFF_RESET = 16'd41;
  localparam logic [APT_CUTOFF_W-1:0] APT_CUTOFF_RESET = 11'd793;
  localparam word_t RESEED_INTERVAL_RESET = 32'd1048576;

  // read-only words
  localparam word_t CAP0_VALUE = {
    4'(TREE_LEVELS), 4'(MASK_ORDER), 8'(REGIONS), 8'(KEY_IDS), 8'(TRACKERS)
  };
  localparam word_t CAP1_VALUE = {
    8'(AXI_ID_W), 4'(WALK_SLOTS), 4'(AES_LANES), 6'(PAGES_LOG2), 10'(DATA_W)
  };
  localparam word_t VERSION_VALUE = word_t'(REG_VERSION_VALUE);

  // writable bits
  localparam word_t IRQ_MASK = {{(APB_DATA_W - IRQ_W) {1'b0}}, {IRQ_W{1'b1}}};
  localparam logic [2**REGION_NUM_W-1:0] REGION_PRESENT = {
    {(2 ** REGION_NUM_W - REGIONS) {1'b0}}, {REGIONS{1'b1}}
  };
  localparam logic [LOCKDOWN_W-1:0] LOCKDOWN_MASK = {
    {(LOCKDOWN_W - KEY_IDS) {1'b0}}, {KEY_IDS{1'b1}}
  };

  typedef enum logic [1:0] {
    AREA_CTR  = 2'd0,
    AREA_TAG  = 2'd1,
    AREA_TREE = 2'd2,
    AREA_PROT = 2'd3
  } area_e;

  typedef enum logic [1:0] {
    REGION_FIELD_BASE = 2'd0,
    REGION_FIELD_LIMIT = 2'd1,
    REGION_FIELD_CFG = 2'd2,
    REGION_FIELD_RESERVED = 2'd3
  } region_field_e;

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_DEFAULT_POLICY,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_BASE_LO,
    SEL_BASE_HI,
    SEL_KEY_WAIT_LIMIT,
    SEL_LOCKDOWN_EN_LO,
    SEL_LOCKDOWN_EN_HI,
    SEL_ENTROPY_CFG,
    SEL_RCT_CUTOFF,
    SEL_APT_CUTOFF,
    SEL_RESEED_INTERVAL,
    SEL_REGION,
    SEL_KEY_CMD,
    SEL_KEY_SHARE,
    SEL_HEALTH_CTRL,
    SEL_TREE_CMD,
    SEL_FAULT_POP
  } reg_sel_e;

  // transfer decoded in the setup phase
  typedef struct packed {
    reg_sel_e sel;
    area_e area;
    logic [REGION_NUM_W-1:0] region;
    region_field_e field;
    logic error;
    word_t rdata;
  } decode_t;

  // register state
  policy_e default_policy_q;
  key_id_t default_key_id_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic irq_q;
  logic tree_failed_q;
  addr_t area_base_q[AREAS];
  word_t key_wait_limit_q;
  logic [KEY_IDS-1:0] lockdown_en_q;
  logic [7:0] entropy_divider_q;
  logic [7:0] entropy_min_q;
  logic [RCT_CUTOFF_W-1:0] rct_cutoff_q;
  logic [APT_CUTOFF_W-1:0] apt_cutoff_q;
  word_t reseed_interval_q;
  region_t [REGIONS-1:0] region_q;

  // APB transfer state
  logic setup;
  logic access_done;
  logic write_done;
  decode_t decode;
  decode_t decode_q;
  logic ready_q;
  word_t strobe_mask;

  // engine state
  logic [IRQ_W-1:0] irq_event;
  logic [STATUS_W-1:0] status;
  logic areas_enabled;

  // read views
  word_t default_policy_word;
  word_t base_lo_word[AREAS];
  word_t base_hi_word[AREAS];
  logic [LOCKDOWN_W-1:0] lockdown_word;
  logic [LOCKDOWN_W-1:0] lockdown_write_mask;
  word_t region_base_word;
  word_t region_limit_word;
  word_t region_cfg_word;
  logic region_in_range;
  logic [REGION_NUM_W-1:0] region_number;
  region_t region_read;
  logic region_enable_next;
  region_t region_write;
  page_addr_t page_pwdata;
  page_addr_t page_strobe_mask;
  word_t masked_pwdata;
  word_t key_status_word;
  word_t health_status_word;
  logic [LOCKDOWN_W-1:0] key_valid_word;
  logic [LOCKDOWN_W-1:0] key_ctr_valid_word;
  logic [LOCKDOWN_W-1:0] key_locked_word;
  logic [LOCKDOWN_W-1:0] key_busy_word;
  word_t fault_count_word;
  word_t fault_data0_word;
  word_t fault_data1_word;
  word_t counter_word[2**COUNTER_INDEX_W];

  // fault log, lockdown and counters
  logic [FAULT_COUNT_W-1:0] fault_count;
  logic [FAULT_LOST_W-1:0] fault_lost;
  fault_event_t fault_head;
  logic fault_logged;
  logic fault_dropped;
  logic fault_pop;
  logic fault_clear_lost;
  logic key_zeroize;
  logic [KEY_IDS-1:0] key_locking;
  logic [COUNTERS-1:0][APB_DATA_W-1:0] counter_value;

  // writable bits of each base, which is aligned to its own area size
  function automatic addr_t area_mask(area_e area);
    int unsigned size_log2;
    unique case (area)
      AREA_CTR:  size_log2 = CTR_AREA_LOG2;
      AREA_TAG:  size_log2 = TAG_AREA_LOG2;
      AREA_TREE: size_log2 = TREE_AREA_LOG2;
      default:   size_log2 = PROT_WINDOW_LOG2;
    endcase
    return ~((addr_t'(1) << size_log2) - 1'b1) | addr_t'(1);
  endfunction

  // merge a write into a word under the strobes and writable bits
  function automatic word_t merge(word_t old_value, word_t new_value, word_t write_mask);
    return (old_value & ~write_mask) | (new_value & write_mask);
  endfunction

  function automatic page_addr_t merge_page(page_addr_t old_value, page_addr_t new_value,
                                            page_addr_t write_mask);
    return (old_value & ~write_mask) | (new_value & write_mask);
  endfunction

  for (genvar b = 0; b < 4; b++) begin : g_strobe
    assign strobe_mask[b*8+:8] = {8{apb_ime_pstrb_i[b]}};
  end

  assign masked_pwdata = apb_ime_pwdata_i & strobe_mask;
  assign page_pwdata = apb_ime_pwdata_i[PAGE_ADDR_W-1:0];
  assign page_strobe_mask = strobe_mask[PAGE_ADDR_W-1:0];

  // build read views
  assign default_policy_word = word_t'({default_key_id_q, 6'b0, default_policy_q});

  for (genvar a = 0; a < AREAS; a++) begin : g_area_word
    assign base_lo_word[a] = area_base_q[a][APB_DATA_W-1:0];
    assign base_hi_word[a] = word_t'(area_base_q[a][ADDR_W-1:APB_DATA_W]);
  end

  assign lockdown_word = LOCKDOWN_W'(lockdown_en_q);
  assign key_valid_word = LOCKDOWN_W'(ks_regs_status_i.key_valid);
  assign key_ctr_valid_word = LOCKDOWN_W'(ks_regs_status_i.key_ctr_valid);
  assign key_locked_word = LOCKDOWN_W'(ks_regs_status_i.key_locked);
  assign key_busy_word = LOCKDOWN_W'(ks_regs_status_i.key_busy);
  assign key_status_word = word_t'({
    8'(ks_regs_status_i.load_slot),
    5'b0,
    ks_regs_status_i.load_aborted,
    ks_regs_status_i.tree_key_busy,
    ks_regs_status_i.tree_key_valid
  });
  assign health_status_word = word_t'({
    rng_regs_status_i.seeded,
    rng_regs_status_i.startup_busy,
    rng_regs_status_i.apt_fail,
    rng_regs_status_i.rct_fail
  });
  assign fault_count_word = word_t'({fault_lost, 11'b0, fault_count});
  assign fault_data0_word = {fault_head.line_addr[APB_DATA_W-LINE_OFFSET_W-1:0], 6'b0};
  assign fault_data1_word = {
    fault_count != '0,
    fault_head.internal,
    2'b0,
    fault_head.kind,
    fault_head.write,
    7'(fault_head.slot),
    8'(fault_head.id),
    fault_head.line_addr[LINE_ADDR_W-1-:ADDR_W-APB_DATA_W]
  };

  for (genvar c = 0; c < 2 ** COUNTER_INDEX_W; c++) begin : g_counter_word
    if (c < COUNTERS) begin : g_present
      assign counter_word[c] = counter_value[c];
    end else begin : g_absent
      assign counter_word[c] = '0;
    end
  end

  assign lockdown_write_mask = LOCKDOWN_MASK & ((decode_q.sel == SEL_LOCKDOWN_EN_HI)
      ? {strobe_mask, word_t'(0)} : {word_t'(0), strobe_mask});

  // locate the region slot
  assign region_number = apb_ime_paddr_i[REGION_NUM_W+3:4];
  assign region_in_range = REGION_PRESENT[region_number];
  assign region_read = region_q[REGION_IDX_W'(region_number)];
  assign region_base_word = word_t'(region_read.base);
  assign region_limit_word = word_t'(region_read.limit);
  assign region_cfg_word = word_t'({
    region_read.key_id, 2'b0, region_read.policy, 3'b0, region_read.enable
  });
  assign region_enable_next = apb_ime_pstrb_i[0] ? apb_ime_pwdata_i[0] : region_read.enable;

  // decode the address in the setup phase
  always_comb begin
    logic read_only;
    logic refused;
    logic key_command;
    logic tree_command;
    logic key_load;
    logic tree_slot;
    logic counter_slot;
    key_id_t key_id;
    word_t write_value;

    decode = '0;
    decode.region = region_number;
    decode.field = region_field_e'(apb_ime_paddr_i[3:2]);
    read_only = 1'b0;
    key_command = 1'b0;
    key_load = 1'b0;
    tree_slot = 1'b0;
    tree_command = 1'b0;
    counter_slot = (apb_ime_paddr_i[7:2] < 6'(COUNTERS));
    key_id = '0;

    unique casez (apb_ime_paddr_i)
      REG_CAP0: begin
        decode.rdata = CAP0_VALUE;
        read_only = 1'b1;
      end
      REG_CAP1: begin
        decode.rdata = CAP1_VALUE;
        read_only = 1'b1;
      end
      REG_VERSION: begin
        decode.rdata = VERSION_VALUE;
        read_only = 1'b1;
      end
      REG_STATUS: begin
        decode.rdata = word_t'(status);
        read_only = 1'b1;
      end
      REG_DEFAULT_POLICY: begin
        decode.sel   = SEL_DEFAULT_POLICY;
        decode.rdata = default_policy_word;
      end
      REG_IRQ_STATUS: begin
        decode.sel   = SEL_IRQ_STATUS;
        decode.rdata = word_t'(irq_status_q);
      end
      REG_IRQ_ENABLE: begin
        decode.sel   = SEL_IRQ_ENABLE;
        decode.rdata = word_t'(irq_enable_q);
      end
      REG_CTR_BASE_LO, REG_TAG_BASE_LO, REG_TREE_BASE_LO, REG_PROT_BASE_LO: begin
        decode.sel   = SEL_BASE_LO;
        decode.area  = area_e'(apb_ime_paddr_i[4:3]);
        decode.rdata = base_lo_word[apb_ime_paddr_i[4:3]];
      end
      REG_CTR_BASE_HI, REG_TAG_BASE_HI, REG_TREE_BASE_HI, REG_PROT_BASE_HI: begin
        decode.sel   = SEL_BASE_HI;
        decode.area  = area_e'(apb_ime_paddr_i[4:3]);
        decode.rdata = base_hi_word[apb_ime_paddr_i[4:3]];
      end
      REG_KEY_WAIT_LIMIT: begin
        decode.sel   = SEL_KEY_WAIT_LIMIT;
        decode.rdata = key_wait_limit_q;
      end
      REG_LOCKDOWN_EN_LO: begin
        decode.sel   = SEL_LOCKDOWN_EN_LO;
        decode.rdata = lockdown_word[0+:APB_DATA_W];
      end
      REG_LOCKDOWN_EN_HI: begin
        decode.sel   = SEL_LOCKDOWN_EN_HI;
        decode.rdata = lockdown_word[APB_DATA_W+:APB_DATA_W];
      end
      REG_ENTROPY_CFG: begin
        decode.sel   = SEL_ENTROPY_CFG;
        decode.rdata = word_t'({entropy_min_q, entropy_divider_q});
      end
      REG_RCT_CUTOFF: begin
        decode.sel   = SEL_RCT_CUTOFF;
        decode.rdata = word_t'(rct_cutoff_q);
      end
      REG_APT_CUTOFF: begin
        decode.sel   = SEL_APT_CUTOFF;
        decode.rdata = word_t'(apt_cutoff_q);
      end
      REG_RESEED_INTERVAL: begin
        decode.sel   = SEL_RESEED_INTERVAL;
        decode.rdata = reseed_interval_q;
      end

      // key store and health
      REG_KEY_CMD: begin
        decode.sel  = SEL_KEY_CMD;
        key_command = 1'b1;
      end
      12'b0000_011?_??00, 12'b0000_100?_??00: begin
        decode.sel = SEL_KEY_SHARE;
      end
      REG_HEALTH_CTRL: begin
        decode.sel = SEL_HEALTH_CTRL;
      end
      REG_KEY_STATUS: begin
        decode.rdata = key_status_word;
        read_only = 1'b1;
      end
      REG_KEY_VALID_LO, REG_KEY_VALID_HI: begin
        decode.rdata = key_valid_word[APB_DATA_W*apb_ime_paddr_i[2]+:APB_DATA_W];
        read_only = 1'b1;
      end
      REG_KEY_LOCKED_LO, REG_KEY_LOCKED_HI: begin
        decode.rdata = key_locked_word[APB_DATA_W*apb_ime_paddr_i[2]+:APB_DATA_W];
        read_only = 1'b1;
      end
      REG_KEY_BUSY_LO, REG_KEY_BUSY_HI: begin
        decode.rdata = key_busy_word[APB_DATA_W*apb_ime_paddr_i[2]+:APB_DATA_W];
        read_only = 1'b1;
      end
      REG_KEY_CTR_VALID_LO, REG_KEY_CTR_VALID_HI: begin
        decode.rdata = key_ctr_valid_word[APB_DATA_W*apb_ime_paddr_i[2]+:APB_DATA_W];
        read_only = 1'b1;
      end
      REG_HEALTH_STATUS: begin
        decode.rdata = health_status_word;
        read_only = 1'b1;
      end

      // tree and fault log
      REG_TREE_CMD: begin
        decode.sel   = SEL_TREE_CMD;
        tree_command = 1'b1;
      end
      REG_FAULT_POP: begin
        decode.sel = SEL_FAULT_POP;
      end
      REG_FAULT_COUNT: begin
        decode.rdata = fault_count_word;
        read_only = 1'b1;
      end
      REG_FAULT_DATA0: begin
        decode.rdata = fault_data0_word;
        read_only = 1'b1;
      end
      REG_FAULT_DATA1: begin
        decode.rdata = fault_data1_word;
        read_only = 1'b1;
      end
      12'b0001_????_??00: begin
        decode.rdata = counter_word[apb_ime_paddr_i[COUNTER_INDEX_W+1:2]];
        read_only = 1'b1;
        decode.error = !counter_slot;
      end

      12'b01??_????_??00: begin
        if (!region_in_range) begin
          decode.error = 1'b1;
        end else begin
          decode.sel = SEL_REGION;
          unique case (decode.field)
            REGION_FIELD_BASE: begin
              decode.rdata = region_base_word;
            end
            REGION_FIELD_LIMIT: begin
              decode.rdata = region_limit_word;
            end
            REGION_FIELD_CFG: begin
              decode.rdata = region_cfg_word;
            end
            default: begin
              decode.error = 1'b1;
            end
          endcase
        end
      end

      default: begin
        decode.error = 1'b1;
      end
    endcase

    // apply the refusal rules to the value after the write
    write_value = merge(decode.rdata, apb_ime_pwdata_i, strobe_mask);
    unique case (decode.sel)
      SEL_DEFAULT_POLICY: begin
        refused = (write_value[KEY_FIELD_LSB+:8] >= 8'(KEY_IDS));
      end
      SEL_BASE_LO, SEL_BASE_HI: begin
        refused = status[STATUS_TREE_READY];
      end
      SEL_KEY_WAIT_LIMIT, SEL_RESEED_INTERVAL: begin
        refused = (write_value == '0);
      end
      SEL_ENTROPY_CFG: begin
        refused = (write_value[7:0] == '0) || (write_value[15:8] == '0);
      end
      SEL_REGION: begin
        refused = region_read.enable && ((decode.field != REGION_FIELD_CFG) || region_enable_next);
        if (decode.field == REGION_FIELD_CFG) begin
          refused |= (write_value[KEY_FIELD_LSB+:8] >= 8'(KEY_IDS));
        end
      end
      default: begin
        refused = 1'b0;
      end
    endcase
    if (key_command) begin
      key_load = (write_value[KEY_CMD_OP_LSB+:2] == KEY_OP_LOAD);
      tree_slot = (write_value[7:0] == 8'(KEY_IDS));
      key_id = write_value[KEY_ID_W-1:0];
      refused = (write_value[7:0] > 8'(KEY_IDS))
          || !(write_value[KEY_CMD_OP_LSB+:2] inside {KEY_OP_LOAD, KEY_OP_ZEROIZE})
          || (key_load && (status[STATUS_KEY_BUSY] || status[STATUS_TREE_INIT_BUSY]))
          || (key_load && tree_slot && !status[STATUS_TREE_READY])
          || (key_load && tree_slot && ks_regs_status_i.tree_key_valid)
          || (key_load && !tree_slot
              && (ks_regs_status_i.key_locked[key_id] || key_locking[key_id]));
    end
    if (tree_command) begin
      refused = write_value[0] && (!status[STATUS_STARTUP_DONE] || status[STATUS_KEY_BUSY]
          || status[STATUS_TREE_INIT_BUSY] || !areas_enabled);
    end

    if (apb_ime_pwrite_i && (read_only || refused)) begin
      decode.error = 1'b1;
    end
    if (decode.error) begin
      decode.sel = SEL_NONE;
    end
    if (decode.error || apb_ime_pwrite_i) begin
      decode.rdata = '0;
    end
  end

  // The decode is registered at the end of the setup phase, so that the access
  // phase drives PRDATA and PSLVERR from flops. A transfer whose setup phase fell
  // in reset gets one wait state while it is decoded.
  assign setup = apb_ime_psel_i && !ready_q;
  assign access_done = apb_ime_psel_i && apb_ime_penable_i && ready_q;
  assign write_done = access_done && apb_ime_pwrite_i && !decode_q.error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q  <= 1'b0;
      decode_q <= '0;
    end else begin
      ready_q <= setup;
      if (setup) begin
        decode_q <= decode;
      end
    end
  end

  assign ime_apb_pready_o  = ready_q;
  assign ime_apb_prdata_o  = decode_q.rdata;
  assign ime_apb_pslverr_o = ready_q && decode_q.error;

  // global settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      default_policy_q <= POLICY_BYPASS;
      default_key_id_q <= '0;
      irq_enable_q <= '0;
      key_wait_limit_q <= KEY_WAIT_LIMIT_RESET;
      lockdown_en_q <= '0;
      entropy_divider_q <= ENTROPY_DIVIDER_RESET;
      entropy_min_q <= ENTROPY_MIN_RESET;
      rct_cutoff_q <= RCT_CUTOFF_RESET;
      apt_cutoff_q <= APT_CUTOFF_RESET;
      reseed_interval_q <= RESEED_INTERVAL_RESET;
    end else if (write_done) begin
      unique case (decode_q.sel)
        SEL_DEFAULT_POLICY: begin
          {default_key_id_q, default_policy_q} <= {
            apb_ime_pstrb_i[1] ? apb_ime_pwdata_i[KEY_FIELD_LSB+:KEY_ID_W] : default_key_id_q,
            apb_ime_pstrb_i[0] ? policy_e'(apb_ime_pwdata_i[1:0]) : default_policy_q
          };
        end
        SEL_IRQ_ENABLE: begin
          irq_enable_q <=
              IRQ_W'(merge(word_t'(irq_enable_q), apb_ime_pwdata_i, strobe_mask & IRQ_MASK));
        end
        SEL_KEY_WAIT_LIMIT: begin
          key_wait_limit_q <= merge(key_wait_limit_q, apb_ime_pwdata_i, strobe_mask);
        end
        SEL_LOCKDOWN_EN_LO, SEL_LOCKDOWN_EN_HI: begin
          lockdown_en_q <= KEY_IDS'((lockdown_word & ~lockdown_write_mask)
                                    | ({2{apb_ime_pwdata_i}} & lockdown_write_mask));
        end
        SEL_ENTROPY_CFG: begin
          if (apb_ime_pstrb_i[0]) begin
            entropy_divider_q <= apb_ime_pwdata_i[7:0];
          end
          if (apb_ime_pstrb_i[1]) begin
            entropy_min_q <= apb_ime_pwdata_i[15:8];
          end
        end
        SEL_RCT_CUTOFF: begin
          rct_cutoff_q <=
              RCT_CUTOFF_W'(merge(word_t'(rct_cutoff_q), apb_ime_pwdata_i, strobe_mask));
        end
        SEL_APT_CUTOFF: begin
          apt_cutoff_q <=
              APT_CUTOFF_W'(merge(word_t'(apt_cutoff_q), apb_ime_pwdata_i, strobe_mask));
        end
        SEL_RESEED_INTERVAL: begin
          reseed_interval_q <= merge(reseed_interval_q, apb_ime_pwdata_i, strobe_mask);
        end
        default: begin
        end
      endcase
    end
  end

  // metadata area and window bases
  for (genvar a = 0; a < AREAS; a++) begin : g_area
    localparam addr_t BASE_MASK = area_mask(area_e'(a));

    logic lo_write;
    logic hi_write;

    assign lo_write = write_done && (decode_q.sel == SEL_BASE_LO) && (decode_q.area == area_e'(a));
    assign hi_write = write_done && (decode_q.sel == SEL_BASE_HI) && (decode_q.area == area_e'(a));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        area_base_q[a] <= '0;
      end else if (lo_write) begin
        area_base_q[a][APB_DATA_W-1:0] <=
            merge(base_lo_word[a], apb_ime_pwdata_i, strobe_mask & BASE_MASK[APB_DATA_W-1:0]);
      end else if (hi_write) begin
        area_base_q[a][ADDR_W-1:APB_DATA_W] <=
            (ADDR_W - APB_DATA_W)'(merge(base_hi_word[a], apb_ime_pwdata_i,
                                         strobe_mask & word_t'(BASE_MASK[ADDR_W-1:APB_DATA_W])));
      end
    end
  end

  // region table, written through the slot that PADDR selects
  always_comb begin
    region_write = region_read;
    unique case (decode_q.field)
      REGION_FIELD_BASE: begin
        region_write.base = merge_page(region_read.base, page_pwdata, page_strobe_mask);
      end
      REGION_FIELD_LIMIT: begin
        region_write.limit = merge_page(region_read.limit, page_pwdata, page_strobe_mask);
      end
      REGION_FIELD_CFG: begin
        region_write.enable = region_enable_next;
        if (apb_ime_pstrb_i[0]) begin
          region_write.policy = policy_e'(apb_ime_pwdata_i[REGION_POLICY_LSB+:2]);
        end
        if (apb_ime_pstrb_i[1]) begin
          region_write.key_id = apb_ime_pwdata_i[KEY_FIELD_LSB+:KEY_ID_W];
        end
      end
      default: begin
      end
    endcase
  end

  for (genvar r = 0; r < REGIONS; r++) begin : g_region
    logic slot_write;

    assign slot_write = write_done && (decode_q.sel == SEL_REGION)
        && (decode_q.region == REGION_NUM_W'(r));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        region_q[r] <= '0;
      end else if (slot_write) begin
        region_q[r] <= region_write;
      end
    end
  end

  // engine status and interrupt events
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_HEALTH_ALARM] = rng_regs_alarm_event_i;
    irq_event[IRQ_FAULT_LOGGED] = fault_logged;
    irq_event[IRQ_FAULT_LOST] = fault_dropped;
    irq_event[IRQ_KEY_DONE] = ks_regs_load_done_i;
    irq_event[IRQ_LOCKDOWN] = flt_ks_lock_valid_o;
    irq_event[IRQ_TREE_FAILED] = mde_regs_tree_failed_i && !tree_failed_q;
    irq_event[IRQ_REENC_DONE] = reenc_regs_done_i;
  end

  always_comb begin
    status = '0;
    status[STATUS_TREE_READY] = mde_regs_tree_ready_i;
    status[STATUS_TREE_FAILED] = mde_regs_tree_failed_i;
    status[STATUS_HEALTH_ALARM] = rng_regs_status_i.alarm;
    status[STATUS_STARTUP_DONE] = rng_regs_status_i.startup_done;
    status[STATUS_KEY_BUSY] = ks_regs_status_i.load_busy;
    status[STATUS_TREE_INIT_BUSY] = mde_regs_tree_init_busy_i;
  end

  assign areas_enabled = area_base_q[AREA_CTR][0] && area_base_q[AREA_TAG][0]
      && area_base_q[AREA_TREE][0] && area_base_q[AREA_PROT][0];

  // interrupt status, write one to clear

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
      tree_failed_q <= 1'b0;
    end else begin
      if (write_done && (decode_q.sel == SEL_IRQ_STATUS)) begin
        irq_status_q <= (irq_status_q & ~IRQ_W'(apb_ime_pwdata_i & strobe_mask)) | irq_event;
      end else begin
        irq_status_q <= irq_status_q | irq_event;
      end
      irq_q <= |(irq_status_q & irq_enable_q);
      tree_failed_q <= mde_regs_tree_failed_i;
    end
  end

  assign ime_irq_o = irq_q;

  // key store commands, a byte without its strobe is taken as zero
  assign regs_ks_share_we_o = write_done && (decode_q.sel == SEL_KEY_SHARE);
  assign regs_ks_share_word_o = {apb_ime_paddr_i[7], apb_ime_paddr_i[4:2]};
  assign regs_ks_share_data_o = masked_pwdata;
  assign regs_ks_cmd_valid_o = write_done && (decode_q.sel == SEL_KEY_CMD);
  assign regs_ks_cmd_o = '{
          slot: masked_pwdata[SLOT_W-1:0],
          op: key_cmd_op_e'(masked_pwdata[KEY_CMD_OP_LSB+:2])
      };

  // tree initialization command
  assign regs_mde_tree_cmd_o = write_done && (decode_q.sel == SEL_TREE_CMD) && masked_pwdata[0];

  // fault log
  assign fault_pop = write_done && (decode_q.sel == SEL_FAULT_POP)
      && masked_pwdata[FAULT_POP_ENTRY];
  assign fault_clear_lost = write_done && (decode_q.sel == SEL_FAULT_POP)
      && masked_pwdata[FAULT_POP_CLEAR_LOST];

  cie_fault_log #(
      .DEPTH(FAULT_LOG_DEPTH)
  ) u_fault_log (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .trk_fault_valid_i    (trk_fault_valid_i),
      .trk_fault_i          (trk_fault_i),
      .mde_fault_valid_i    (mde_fault_valid_i),
      .mde_fault_i          (mde_fault_i),
      .regs_flt_pop_i       (fault_pop),
      .regs_flt_clear_lost_i(fault_clear_lost),
      .flt_regs_count_o     (fault_count),
      .flt_regs_lost_o      (fault_lost),
      .flt_regs_head_o      (fault_head),
      .flt_regs_logged_o    (fault_logged),
      .flt_regs_dropped_o   (fault_dropped)
  );

  // lockdown
  assign key_zeroize = regs_ks_cmd_valid_o && (regs_ks_cmd_o.op == KEY_CMD_ZEROIZE);

  cie_lockdown u_lockdown (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .trk_fault_valid_i       (trk_fault_valid_i),
      .trk_fault_i             (trk_fault_i),
      .mde_fault_valid_i       (mde_fault_valid_i),
      .mde_fault_i             (mde_fault_i),
      .regs_flt_lock_enable_i  (lockdown_en_q),
      .ks_flt_locked_i         (ks_regs_status_i.key_locked),
      .regs_flt_zeroize_valid_i(key_zeroize),
      .regs_flt_zeroize_slot_i (regs_ks_cmd_o.slot),
      .flt_ks_lock_valid_o     (flt_ks_lock_valid_o),
      .flt_ks_lock_key_id_o    (flt_ks_lock_key_id_o),
      .flt_regs_locked_o       (key_locking)
  );

  // traffic and miss counters
  cie_counters u_counters (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .trk_cnt_read_valid_i (trk_cnt_read_valid_i),
      .trk_cnt_read_i       (trk_cnt_read_i),
      .trk_cnt_write_valid_i(trk_cnt_write_valid_i),
      .trk_cnt_write_i      (trk_cnt_write_i),
      .mde_count_i          (mde_count_i),
      .pkc_cnt_key_miss_i   (pkc_cnt_key_miss_i),
      .reenc_cnt_overflow_i (reenc_cnt_overflow_i),
      .cnt_regs_value_o     (counter_value)
  );

  // A clear while no alarm is set has no effect.
  assign regs_rng_alarm_clear_o = write_done && (decode_q.sel == SEL_HEALTH_CTRL)
      && masked_pwdata[0] && rng_regs_status_i.alarm;

  // randomness and cache settings
  assign regs_rng_divider_o = entropy_divider_q;
  assign regs_rng_min_entropy_o = entropy_min_q;
  assign regs_rng_rct_cutoff_o = rct_cutoff_q;
  assign regs_rng_apt_cutoff_o = apt_cutoff_q;
  assign regs_rng_reseed_interval_o = reseed_interval_q;
  assign regs_pkc_key_wait_limit_o = key_wait_limit_q;

  // lookup settings
  assign regs_lkp_region_o = region_q;
  assign regs_lkp_cfg_o = '{
          default_policy: default_policy_q,
          default_key_id: default_key_id_q,
          ctr_base: area_base_q[AREA_CTR],
          tag_base: area_base_q[AREA_TAG],
          tree_base: area_base_q[AREA_TREE],
          prot_base: area_base_q[AREA_PROT]
      };

endmodule
