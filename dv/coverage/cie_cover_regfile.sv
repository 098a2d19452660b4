// Cover points of the register file

module cie_cover_regfile
  import cie_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  apb_ime_psel_i,
    input logic                  apb_ime_penable_i,
    input logic                  apb_ime_pwrite_i,
    input logic [APB_ADDR_W-1:0] apb_ime_paddr_i,
    input logic [APB_DATA_W-1:0] apb_ime_pwdata_i,
    input logic [           3:0] apb_ime_pstrb_i,
    input logic                  ime_apb_pready_o,
    input logic                  ime_apb_pslverr_o,

    input logic               ks_regs_load_busy_i,
    input logic [KEY_IDS-1:0] ks_regs_key_locked_i,
    input logic               rng_regs_startup_done_i,
    input logic               mde_regs_tree_init_busy_i,
    input logic               areas_enabled,
    input logic [KEY_IDS-1:0] key_locking
);

  localparam int unsigned COUNTERS = 13;
  localparam int unsigned KEY_SHARE_WORDS = 8;
  localparam logic [APB_ADDR_W-1:0] REGION_END = APB_ADDR_W'(REG_REGION_BASE + REGIONS * REG_REGION_STRIDE);

  // completed transfers
  int unsigned address;
  logic done;
  logic read_done;
  logic write_refused;

  assign address = 32'(apb_ime_paddr_i);
  assign done = rst_ni && apb_ime_psel_i && apb_ime_penable_i && ime_apb_pready_o;
  assign read_done = done && !apb_ime_pwrite_i && !ime_apb_pslverr_o;
  assign write_refused = done && apb_ime_pwrite_i && ime_apb_pslverr_o;

  // every register read
  cp_read_cap0 :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_CAP0);
  cp_read_cap1 :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_CAP1);
  cp_read_version :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_VERSION);
  cp_read_default_policy :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_DEFAULT_POLICY);
  cp_read_status :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_STATUS);
  cp_read_irq_status :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_IRQ_STATUS);
  cp_read_irq_enable :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_IRQ_ENABLE);
  cp_read_ctr_base_lo :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_CTR_BASE_LO);
  cp_read_ctr_base_hi :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_CTR_BASE_HI);
  cp_read_tag_base_lo :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_TAG_BASE_LO);
  cp_read_tag_base_hi :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_TAG_BASE_HI);
  cp_read_tree_base_lo :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_TREE_BASE_LO);
  cp_read_tree_base_hi :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_TREE_BASE_HI);
  cp_read_prot_base_lo :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_PROT_BASE_LO);
  cp_read_prot_base_hi :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_PROT_BASE_HI);
  cp_read_key_wait_limit :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_WAIT_LIMIT);
  cp_read_tree_cmd :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_TREE_CMD);
  cp_read_key_cmd :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_CMD);
  cp_read_key_status :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_STATUS);
  cp_read_lockdown_en_lo :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_LOCKDOWN_EN_LO);
  cp_read_lockdown_en_hi :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_LOCKDOWN_EN_HI);
  cp_read_key_valid_lo :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_VALID_LO);
  cp_read_key_valid_hi :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_VALID_HI);
  cp_read_key_locked_lo :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_LOCKED_LO);
  cp_read_key_locked_hi :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_LOCKED_HI);
  cp_read_key_busy_lo :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_BUSY_LO);
  cp_read_key_busy_hi :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_BUSY_HI);
  cp_read_key_ctr_valid_lo :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_CTR_VALID_LO);
  cp_read_key_ctr_valid_hi :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_CTR_VALID_HI);
  cp_read_entropy_cfg :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_ENTROPY_CFG);
  cp_read_rct_cutoff :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_RCT_CUTOFF);
  cp_read_apt_cutoff :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_APT_CUTOFF);
  cp_read_reseed_interval :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_RESEED_INTERVAL);
  cp_read_health_status :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_HEALTH_STATUS);
  cp_read_health_ctrl :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_HEALTH_CTRL);
  cp_read_fault_count :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_FAULT_COUNT);
  cp_read_fault_data0 :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_FAULT_DATA0);
  cp_read_fault_data1 :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_FAULT_DATA1);
  cp_read_fault_pop :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_FAULT_POP);

  cp_read_key_share0_0 :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_SHARE0 + 12'd0);
  cp_read_key_share1_0 :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_SHARE1 + 12'd0);
  cp_read_key_share0_1 :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_SHARE0 + 12'd4);
  cp_read_key_share1_1 :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_SHARE1 + 12'd4);
  cp_read_key_share0_2 :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_SHARE0 + 12'd8);
  cp_read_key_share1_2 :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_SHARE1 + 12'd8);
  cp_read_key_share0_3 :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_SHARE0 + 12'd12);
  cp_read_key_share1_3 :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_SHARE1 + 12'd12);
  cp_read_key_share0_4 :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_SHARE0 + 12'd16);
  cp_read_key_share1_4 :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_SHARE1 + 12'd16);
  cp_read_key_share0_5 :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_SHARE0 + 12'd20);
  cp_read_key_share1_5 :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_SHARE1 + 12'd20);
  cp_read_key_share0_6 :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_SHARE0 + 12'd24);
  cp_read_key_share1_6 :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_SHARE1 + 12'd24);
  cp_read_key_share0_7 :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_SHARE0 + 12'd28);
  cp_read_key_share1_7 :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_KEY_SHARE1 + 12'd28);
  cp_read_cnt_read_lines :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_COUNTER_BASE + 12'd0);
  cp_read_cnt_write_lines :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_COUNTER_BASE + 12'd4);
  cp_read_cnt_error_lines :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_COUNTER_BASE + 12'd8);
  cp_read_cnt_bypass_lines :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_COUNTER_BASE + 12'd12);
  cp_read_cnt_xts_lines :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_COUNTER_BASE + 12'd16);
  cp_read_cnt_ctr_lines :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_COUNTER_BASE + 12'd20);
  cp_read_cnt_ctr_hits :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_COUNTER_BASE + 12'd24);
  cp_read_cnt_ctr_misses :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_COUNTER_BASE + 12'd28);
  cp_read_cnt_meta_fetches :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_COUNTER_BASE + 12'd32);
  cp_read_cnt_tag_fetches :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_COUNTER_BASE + 12'd36);
  cp_read_cnt_meta_writes :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_COUNTER_BASE + 12'd40);
  cp_read_cnt_key_misses :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_COUNTER_BASE + 12'd44);
  cp_read_cnt_overflows :
  cover property (@(posedge clk_i) read_done && apb_ime_paddr_i == REG_COUNTER_BASE + 12'd48);
  // first and last region
  cp_read_region_base_first :
  cover property (@(posedge clk_i) read_done &&
                  address == 32'(REG_REGION_BASE) + (0) * REG_REGION_STRIDE + 0);
  cp_read_region_limit_first :
  cover property (@(posedge clk_i) read_done &&
                  address == 32'(REG_REGION_BASE) + (0) * REG_REGION_STRIDE + 4);
  cp_read_region_cfg_first :
  cover property (@(posedge clk_i) read_done &&
                  address == 32'(REG_REGION_BASE) + (0) * REG_REGION_STRIDE + 8);
  cp_read_region_base_last :
  cover property (@(posedge clk_i) read_done &&
                  address == 32'(REG_REGION_BASE) + (REGIONS - 1) * REG_REGION_STRIDE + 0);
  cp_read_region_limit_last :
  cover property (@(posedge clk_i) read_done &&
                  address == 32'(REG_REGION_BASE) + (REGIONS - 1) * REG_REGION_STRIDE + 4);
  cp_read_region_cfg_last :
  cover property (@(posedge clk_i) read_done &&
                  address == 32'(REG_REGION_BASE) + (REGIONS - 1) * REG_REGION_STRIDE + 8);

  // decode the refused write
  logic mapped;
  logic read_only;
  logic region_reg;
  logic base_pair;
  logic [1:0] region_field;
  logic [7:0] slot;
  logic [1:0] operation;

  always_comb begin
    mapped = apb_ime_paddr_i inside {
        REG_CAP0,
        REG_CAP1,
        REG_VERSION,
        REG_DEFAULT_POLICY,
        REG_STATUS,
        REG_IRQ_STATUS,
        REG_IRQ_ENABLE,
        REG_CTR_BASE_LO,
        REG_CTR_BASE_HI,
        REG_TAG_BASE_LO,
        REG_TAG_BASE_HI,
        REG_TREE_BASE_LO,
        REG_TREE_BASE_HI,
        REG_PROT_BASE_LO,
        REG_PROT_BASE_HI,
        REG_KEY_WAIT_LIMIT,
        REG_TREE_CMD,
        REG_KEY_CMD,
        REG_KEY_STATUS,
        REG_LOCKDOWN_EN_LO,
        REG_LOCKDOWN_EN_HI,
        REG_KEY_VALID_LO,
        REG_KEY_VALID_HI,
        REG_KEY_LOCKED_LO,
        REG_KEY_LOCKED_HI,
        REG_KEY_BUSY_LO,
        REG_KEY_BUSY_HI,
        REG_KEY_CTR_VALID_LO,
        REG_KEY_CTR_VALID_HI,
        REG_ENTROPY_CFG,
        REG_RCT_CUTOFF,
        REG_APT_CUTOFF,
        REG_RESEED_INTERVAL,
        REG_HEALTH_STATUS,
        REG_HEALTH_CTRL,
        REG_FAULT_COUNT,
        REG_FAULT_DATA0,
        REG_FAULT_DATA1,
        REG_FAULT_POP
    } ||
        (apb_ime_paddr_i >= REG_KEY_SHARE0 && address < 32'(REG_KEY_SHARE1) + 4 * KEY_SHARE_WORDS) ||
        (apb_ime_paddr_i >= REG_COUNTER_BASE && address < 32'(REG_COUNTER_BASE) + 4 * COUNTERS) ||
        (region_reg && region_field != 2'd3);
    read_only = apb_ime_paddr_i inside {
        REG_CAP0,
        REG_CAP1,
        REG_VERSION,
        REG_STATUS,
        REG_KEY_STATUS,
        REG_KEY_VALID_LO,
        REG_KEY_VALID_HI,
        REG_KEY_LOCKED_LO,
        REG_KEY_LOCKED_HI,
        REG_KEY_BUSY_LO,
        REG_KEY_BUSY_HI,
        REG_KEY_CTR_VALID_LO,
        REG_KEY_CTR_VALID_HI,
        REG_HEALTH_STATUS,
        REG_FAULT_COUNT,
        REG_FAULT_DATA0,
        REG_FAULT_DATA1
    } || (apb_ime_paddr_i >= REG_COUNTER_BASE && address < 32'(REG_COUNTER_BASE) + 4 * COUNTERS);
  end

  assign region_reg = apb_ime_paddr_i >= REG_REGION_BASE && apb_ime_paddr_i < REGION_END &&
      apb_ime_paddr_i[1:0] == 2'b00;
  assign region_field = apb_ime_paddr_i[3:2];
  assign base_pair = apb_ime_paddr_i >= REG_CTR_BASE_LO && apb_ime_paddr_i <= REG_PROT_BASE_HI;
  assign slot = apb_ime_pwdata_i[7:0];
  assign operation = apb_ime_pwdata_i[9:8];

  // every refused register write
  cp_refused_unmapped :
  cover property (@(posedge clk_i) write_refused && apb_ime_paddr_i[1:0] == 2'b00 && !mapped);
  cp_refused_misaligned :
  cover property (@(posedge clk_i) write_refused && apb_ime_paddr_i[1:0] != 2'b00);
  cp_refused_read_only :
  cover property (@(posedge clk_i) write_refused && read_only);
  cp_refused_default_policy_key_id :
  cover property (@(posedge clk_i) write_refused && apb_ime_paddr_i == REG_DEFAULT_POLICY &&
                  apb_ime_pstrb_i[1] && 32'(apb_ime_pwdata_i[15:8]) >= KEY_IDS);
  cp_refused_key_wait_limit_zero :
  cover property (@(posedge clk_i) write_refused && apb_ime_paddr_i == REG_KEY_WAIT_LIMIT &&
                  apb_ime_pstrb_i == 4'hf && apb_ime_pwdata_i == '0);
  cp_refused_tree_cmd_during_init :
  cover property (@(posedge clk_i) write_refused && apb_ime_paddr_i == REG_TREE_CMD &&
                  mde_regs_tree_init_busy_i);
  cp_refused_tree_cmd_during_load :
  cover property (@(posedge clk_i) write_refused && apb_ime_paddr_i == REG_TREE_CMD &&
                  ks_regs_load_busy_i);
  cp_refused_tree_cmd_before_startup :
  cover property (@(posedge clk_i) write_refused && apb_ime_paddr_i == REG_TREE_CMD &&
                  !rng_regs_startup_done_i);
  cp_refused_tree_cmd_area_disabled :
  cover property (@(posedge clk_i) write_refused && apb_ime_paddr_i == REG_TREE_CMD &&
                  !areas_enabled);
  cp_refused_key_cmd_slot :
  cover property (@(posedge clk_i) write_refused && apb_ime_paddr_i == REG_KEY_CMD &&
                  apb_ime_pstrb_i[0] && 32'(slot) > KEY_IDS);
  cp_refused_key_cmd_operation :
  cover property (@(posedge clk_i) write_refused && apb_ime_paddr_i == REG_KEY_CMD &&
                  !(operation inside {2'd1, 2'd2}));
  cp_refused_load_during_load :
  cover property (@(posedge clk_i) write_refused && apb_ime_paddr_i == REG_KEY_CMD &&
                  operation == 2'd1 && ks_regs_load_busy_i);
  cp_refused_load_during_tree_init :
  cover property (@(posedge clk_i) write_refused && apb_ime_paddr_i == REG_KEY_CMD &&
                  operation == 2'd1 && mde_regs_tree_init_busy_i);
  cp_refused_load_locked_key :
  cover property (@(posedge clk_i) write_refused && apb_ime_paddr_i == REG_KEY_CMD &&
                  operation == 2'd1 && 32'(slot) < KEY_IDS &&
                  (ks_regs_key_locked_i[slot[KEY_ID_W-1:0]] || key_locking[slot[KEY_ID_W-1:0]]));
  cp_refused_entropy_divider_zero :
  cover property (@(posedge clk_i) write_refused && apb_ime_paddr_i == REG_ENTROPY_CFG &&
                  apb_ime_pstrb_i[0] && apb_ime_pwdata_i[7:0] == 8'd0);
  cp_refused_entropy_min_zero :
  cover property (@(posedge clk_i) write_refused && apb_ime_paddr_i == REG_ENTROPY_CFG &&
                  apb_ime_pstrb_i[1] && apb_ime_pwdata_i[15:8] == 8'd0);
  cp_refused_reseed_interval_zero :
  cover property (@(posedge clk_i) write_refused && apb_ime_paddr_i == REG_RESEED_INTERVAL &&
                  apb_ime_pstrb_i == 4'hf && apb_ime_pwdata_i == '0);
  cp_refused_region_key_id :
  cover property (@(posedge clk_i) write_refused && region_reg && region_field == 2'd2 &&
                  apb_ime_pstrb_i[1] && 32'(apb_ime_pwdata_i[15:8]) >= KEY_IDS);
  cp_refused_region_enabled :
  cover property (@(posedge clk_i) write_refused && region_reg &&
                  (region_field inside {2'd0, 2'd1} || (region_field == 2'd2 &&
                  apb_ime_pwdata_i[0] && 32'(apb_ime_pwdata_i[15:8]) < KEY_IDS)));
  cp_refused_base_after_tree_ready :
  cover property (@(posedge clk_i) write_refused && base_pair);

endmodule

bind cie_regfile cie_cover_regfile u_cover_regfile (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .apb_ime_psel_i           (apb_ime_psel_i),
    .apb_ime_penable_i        (apb_ime_penable_i),
    .apb_ime_pwrite_i         (apb_ime_pwrite_i),
    .apb_ime_paddr_i          (apb_ime_paddr_i),
    .apb_ime_pwdata_i         (apb_ime_pwdata_i),
    .apb_ime_pstrb_i          (apb_ime_pstrb_i),
    .ime_apb_pready_o         (ime_apb_pready_o),
    .ime_apb_pslverr_o        (ime_apb_pslverr_o),
    .ks_regs_load_busy_i      (ks_regs_status_i.load_busy),
    .ks_regs_key_locked_i     (ks_regs_status_i.key_locked),
    .rng_regs_startup_done_i  (rng_regs_status_i.startup_done),
    .mde_regs_tree_init_busy_i(mde_regs_tree_init_busy_i),
    .areas_enabled            (areas_enabled),
    .key_locking              (key_locking)
);
