// Caen-IME top level

module cie_top
  import cie_pkg::*;
  import cie_rng_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LLC write address
    input  logic          llc_ime_awvalid_i,
    output logic          ime_llc_awready_o,
    input  axi_id_t       llc_ime_awid_i,
    input  addr_t         llc_ime_awaddr_i,
    input  logic    [7:0] llc_ime_awlen_i,
    input  logic    [2:0] llc_ime_awsize_i,
    input  logic    [1:0] llc_ime_awburst_i,
    input  logic          llc_ime_awlock_i,
    input  logic    [3:0] llc_ime_awcache_i,
    input  logic    [2:0] llc_ime_awprot_i,

    // LLC write data
    input  logic  llc_ime_wvalid_i,
    output logic  ime_llc_wready_o,
    input  data_t llc_ime_wdata_i,
    input  strb_t llc_ime_wstrb_i,
    input  logic  llc_ime_wlast_i,

    // LLC write response
    output logic          ime_llc_bvalid_o,
    input  logic          llc_ime_bready_i,
    output axi_id_t       ime_llc_bid_o,
    output logic    [1:0] ime_llc_bresp_o,

    // LLC read address
    input  logic          llc_ime_arvalid_i,
    output logic          ime_llc_arready_o,
    input  axi_id_t       llc_ime_arid_i,
    input  addr_t         llc_ime_araddr_i,
    input  logic    [7:0] llc_ime_arlen_i,
    input  logic    [2:0] llc_ime_arsize_i,
    input  logic    [1:0] llc_ime_arburst_i,
    input  logic          llc_ime_arlock_i,
    input  logic    [3:0] llc_ime_arcache_i,
    input  logic    [2:0] llc_ime_arprot_i,

    // LLC read data
    output logic          ime_llc_rvalid_o,
    input  logic          llc_ime_rready_i,
    output axi_id_t       ime_llc_rid_o,
    output data_t         ime_llc_rdata_o,
    output logic    [1:0] ime_llc_rresp_o,
    output logic          ime_llc_rlast_o,

    // memory write address
    output logic          ime_mem_awvalid_o,
    input  logic          mem_ime_awready_i,
    output mem_id_t       ime_mem_awid_o,
    output addr_t         ime_mem_awaddr_o,
    output logic    [7:0] ime_mem_awlen_o,
    output logic    [2:0] ime_mem_awsize_o,
    output logic    [1:0] ime_mem_awburst_o,
    output logic          ime_mem_awlock_o,
    output logic    [3:0] ime_mem_awcache_o,
    output logic    [2:0] ime_mem_awprot_o,

    // memory write data
    output logic  ime_mem_wvalid_o,
    input  logic  mem_ime_wready_i,
    output data_t ime_mem_wdata_o,
    output strb_t ime_mem_wstrb_o,
    output logic  ime_mem_wlast_o,

    // memory write response
    input  logic          mem_ime_bvalid_i,
    output logic          ime_mem_bready_o,
    input  mem_id_t       mem_ime_bid_i,
    input  logic    [1:0] mem_ime_bresp_i,

    // memory read address
    output logic          ime_mem_arvalid_o,
    input  logic          mem_ime_arready_i,
    output mem_id_t       ime_mem_arid_o,
    output addr_t         ime_mem_araddr_o,
    output logic    [7:0] ime_mem_arlen_o,
    output logic    [2:0] ime_mem_arsize_o,
    output logic    [1:0] ime_mem_arburst_o,
    output logic          ime_mem_arlock_o,
    output logic    [3:0] ime_mem_arcache_o,
    output logic    [2:0] ime_mem_arprot_o,

    // memory read data
    input  logic          mem_ime_rvalid_i,
    output logic          ime_mem_rready_o,
    input  mem_id_t       mem_ime_rid_i,
    input  data_t         mem_ime_rdata_i,
    input  logic    [1:0] mem_ime_rresp_i,
    input  logic          mem_ime_rlast_i,

    // APB4 control port
    input  logic                  apb_ime_psel_i,
    input  logic                  apb_ime_penable_i,
    input  logic                  apb_ime_pwrite_i,
    input  logic [APB_ADDR_W-1:0] apb_ime_paddr_i,
    input  logic [APB_DATA_W-1:0] apb_ime_pwdata_i,
    input  logic [           3:0] apb_ime_pstrb_i,
    input  logic [           2:0] apb_ime_pprot_i,
    output logic                  ime_apb_pready_o,
    output logic [APB_DATA_W-1:0] ime_apb_prdata_o,
    output logic                  ime_apb_pslverr_o,

    // interrupt and raw entropy
    output logic ime_irq_o,
    input  logic trng_ime_bit_i
);

  logic rst_n;

  logic trk_fe_alloc_ready;
  trk_idx_t trk_fe_alloc_idx;
  logic fe_trk_alloc_valid;
  logic fe_lkp_req_valid;
  line_req_t fe_lkp_req;
  logic fe_trk_wbeat_valid;
  trk_wbeat_t fe_trk_wbeat;
  logic trk_fe_rbeat_valid;
  trk_rbeat_t trk_fe_rbeat;
  logic fe_trk_rbeat_ready;
  logic fe_trk_rrun_done;
  logic trk_fe_bline_valid;
  trk_bline_t trk_fe_bline;
  logic fe_trk_bline_ready;

  region_t [REGIONS-1:0] regs_lkp_region;
  lookup_cfg_t regs_lkp_cfg;
  logic lkp_trk_req_valid;
  trk_req_t lkp_trk_req;

  logic trk_mem_req_valid;
  mem_req_t trk_mem_req;
  logic mem_trk_req_ready;
  logic trk_mem_wbeat_valid;
  mem_wbeat_t trk_mem_wbeat;
  logic mem_trk_wbeat_ready;
  logic mem_trk_rbeat_valid;
  mem_rbeat_t mem_trk_rbeat;
  logic mem_trk_bresp_valid;
  mem_bresp_t mem_trk_bresp;

  rng_status_t rng_regs_status;
  logic rng_regs_alarm_event;
  logic [DIVIDER_W-1:0] regs_rng_divider;
  logic [MIN_ENTROPY_W-1:0] regs_rng_min_entropy;
  logic [RCT_COUNT_W-1:0] regs_rng_rct_cutoff;
  logic [APT_COUNT_W-1:0] regs_rng_apt_cutoff;
  logic [RESEED_W-1:0] regs_rng_reseed_interval;
  logic regs_rng_alarm_clear;
  logic [RAND_W-1:0] rng_mdu_bits;
  logic rng_mdu_valid;
  logic mdu_rng_take;
  logic [RAND_W-1:0] rng_kst_bits;
  logic rng_kst_valid;
  logic kst_rng_take;

  logic regs_ks_share_we;
  logic [3:0] regs_ks_share_word;
  logic [31:0] regs_ks_share_data;
  logic regs_ks_cmd_valid;
  key_cmd_t regs_ks_cmd;
  ks_status_t ks_regs_status;
  logic ks_regs_load_done;
  logic [31:0] regs_pkc_key_wait_limit;

  logic ks_mdu_req_valid;
  logic mdu_ks_req_ready;
  mdu_req_t ks_mdu_req;
  key256_t [SHARES-1:0] ks_mdu_key_shares;
  logic ks_mdu_abort;
  logic mdu_ks_work_valid;
  key256_t [SHARES-1:0] mdu_ks_work_shares;
  logic [MDU_TAG_W-1:0] mdu_ks_work_tag;
  logic mdu_pkc_key_valid;
  mdu_session_t mdu_pkc_key;
  logic mdu_busy;

  logic pkc_ks_derive_valid;
  logic ks_pkc_derive_ready;
  ks_derive_req_t pkc_ks_derive;
  gen_t [SLOTS-1:0] ks_pkc_gen;
  logic [KEY_IDS-1:0] ks_pkc_xts_valid;
  logic [SLOTS-1:0] pkc_ks_slot_pinned;
  logic ks_zeroize_valid;
  slot_t ks_zeroize_slot;

  logic trk_pkc_lookup_valid;
  logic pkc_trk_lookup_ready;
  pkc_lookup_t trk_pkc_lookup;
  logic pkc_trk_answer_valid;
  pkc_answer_t pkc_trk_answer;
  logic trk_pkc_release_valid;
  pkc_idx_t trk_pkc_release_entry;
  logic trk_pkc_issue_rd_valid;
  pkc_idx_t trk_pkc_issue_rd_entry;
  key256_t pkc_trk_issue_key;
  logic trk_pkc_data_rd_valid;
  pkc_idx_t trk_pkc_data_rd_entry;
  xts_data_key_t pkc_trk_data_key;

  logic pkc_aes_side_valid;
  logic aes_pkc_side_ready;
  key256_t pkc_aes_side_key;
  block_t pkc_aes_side_data;
  logic pkc_aes_side_final_key;
  logic [AES_SIDE_TAG_W-1:0] pkc_aes_side_tag;
  logic aes_pkc_side_valid;
  block_t aes_pkc_side_data;
  logic [AES_SIDE_TAG_W-1:0] aes_pkc_side_tag;
  key256_t aes_pkc_side_final_pair;

  logic trk_aes_valid;
  logic trk_aes_decrypt;
  key256_t trk_aes_key;
  block_t [AES_LANES-1:0] trk_aes_data;
  block_t [AES_LANES-1:0] trk_aes_pre_xor;
  logic [AES_TAG_W-1:0] trk_aes_tag;
  logic aes_trk_post_valid;
  logic [AES_TAG_W-1:0] aes_trk_post_tag;
  block_t [AES_LANES-1:0] trk_aes_post_xor;
  logic aes_trk_valid;
  block_t [AES_LANES-1:0] aes_trk_data;
  logic [AES_TAG_W-1:0] aes_trk_tag;

  logic trk_side_valid;
  key256_t trk_side_key;
  block_t trk_side_data;
  logic [AES_SIDE_TAG_W-1:0] trk_side_tag;
  logic side_trk_valid;
  block_t side_trk_data;
  logic [AES_SIDE_TAG_W-1:0] side_trk_tag;

  logic arb_aes_side_valid;
  key256_t arb_aes_side_key;
  block_t arb_aes_side_data;
  logic arb_aes_side_final_key;
  logic [AES_SIDE_TAG_W:0] arb_aes_side_tag;
  logic aes_arb_side_valid;
  block_t aes_arb_side_data;
  logic [AES_SIDE_TAG_W:0] aes_arb_side_tag;
  logic aes_arb_side_final_key_valid;
  key256_t aes_arb_side_final_key;

  logic trk_mde_lookup_valid;
  logic mde_trk_lookup_ready;
  ctr_lookup_t trk_mde_lookup;
  logic mde_trk_answer_valid;
  ctr_answer_t mde_trk_answer;
  logic trk_mde_incr_valid;
  logic mde_trk_incr_ready;
  ctr_incr_t trk_mde_incr;
  logic mde_trk_incr_answer_valid;
  ctr_incr_answer_t mde_trk_incr_answer;
  logic trk_mde_tag_valid;
  logic mde_trk_tag_ready;
  ctr_tag_write_t trk_mde_tag;
  logic trk_mde_ctr_held;
  logic trk_mde_commit_valid;
  logic mde_trk_commit_ready;
  ctr_commit_t trk_mde_commit;
  logic mde_trk_commit_answer_valid;
  ctr_commit_answer_t mde_trk_commit_answer;
  logic trk_mde_tag_read_valid;
  logic mde_trk_tag_read_ready;
  ctr_tag_read_t trk_mde_tag_read;
  logic mde_trk_tag_read_answer_valid;
  ctr_tag_read_answer_t mde_trk_tag_read_answer;
  logic trk_regs_reenc_commit;
  logic trk_regs_reenc_done;

  logic mde_mem_req_valid;
  mem_req_t mde_mem_req;
  logic mem_mde_req_ready;
  logic mde_mem_wbeat_valid;
  mem_wbeat_t mde_mem_wbeat;
  logic mem_mde_wbeat_ready;
  logic mem_mde_rbeat_valid;
  mem_rbeat_t mem_mde_rbeat;
  logic mem_mde_bresp_valid;
  mem_bresp_t mem_mde_bresp;

  logic mde_tag_req_valid;
  logic tag_mde_req_ready;
  meta_tag_req_t mde_tag_req;
  logic tag_mde_answer_valid;
  meta_tag_answer_t tag_mde_answer;
  logic mde_key_req_valid;
  logic key_mde_req_ready;
  meta_key_req_t mde_key_req;

  logic regs_mde_tree_cmd;
  logic mde_tree_ready;
  logic mde_tree_init_busy;
  logic mde_tree_failed;
  logic mde_ctr_open;
  logic mde_tree_init;
  logic [95:0] mde_ks_epoch;
  logic mde_rng_epoch_req;
  logic rng_mde_epoch_valid;
  logic [95:0] rng_mde_epoch;

  logic mde_fault_valid;
  fault_event_t mde_fault;
  mde_count_t mde_count;
  logic trk_fault_valid;
  fault_event_t trk_fault;
  logic trk_cnt_read_valid;
  run_event_t trk_cnt_read;
  logic trk_cnt_write_valid;
  run_event_t trk_cnt_write;
  logic pkc_cnt_key_miss;
  logic flt_ks_lock_valid;
  key_id_t flt_ks_lock_key_id;

  logic trk_ghash_valid;
  ghash_req_t trk_ghash_req;
  logic pkc_ghash_valid;
  logic ghash_pkc_ready;
  ghash_req_t pkc_ghash_req;
  logic ghash_client_valid;
  ghash_result_t ghash_client_result;
  ctr_data_key_t pkc_trk_ctr_data;

  // synchronize reset release
  cie_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_n)
  );

  // AXI front end
  cie_axi_front u_axi_front (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .llc_ime_awvalid_i   (llc_ime_awvalid_i),
      .ime_llc_awready_o   (ime_llc_awready_o),
      .llc_ime_awid_i      (llc_ime_awid_i),
      .llc_ime_awaddr_i    (llc_ime_awaddr_i),
      .llc_ime_awlen_i     (llc_ime_awlen_i),
      .llc_ime_awsize_i    (llc_ime_awsize_i),
      .llc_ime_awburst_i   (llc_ime_awburst_i),
      .llc_ime_wvalid_i    (llc_ime_wvalid_i),
      .ime_llc_wready_o    (ime_llc_wready_o),
      .llc_ime_wdata_i     (llc_ime_wdata_i),
      .llc_ime_wstrb_i     (llc_ime_wstrb_i),
      .llc_ime_wlast_i     (llc_ime_wlast_i),
      .ime_llc_bvalid_o    (ime_llc_bvalid_o),
      .llc_ime_bready_i    (llc_ime_bready_i),
      .ime_llc_bid_o       (ime_llc_bid_o),
      .ime_llc_bresp_o     (ime_llc_bresp_o),
      .llc_ime_arvalid_i   (llc_ime_arvalid_i),
      .ime_llc_arready_o   (ime_llc_arready_o),
      .llc_ime_arid_i      (llc_ime_arid_i),
      .llc_ime_araddr_i    (llc_ime_araddr_i),
      .llc_ime_arlen_i     (llc_ime_arlen_i),
      .llc_ime_arsize_i    (llc_ime_arsize_i),
      .llc_ime_arburst_i   (llc_ime_arburst_i),
      .ime_llc_rvalid_o    (ime_llc_rvalid_o),
      .llc_ime_rready_i    (llc_ime_rready_i),
      .ime_llc_rid_o       (ime_llc_rid_o),
      .ime_llc_rdata_o     (ime_llc_rdata_o),
      .ime_llc_rresp_o     (ime_llc_rresp_o),
      .ime_llc_rlast_o     (ime_llc_rlast_o),
      .trk_fe_alloc_ready_i(trk_fe_alloc_ready),
      .trk_fe_alloc_idx_i  (trk_fe_alloc_idx),
      .fe_trk_alloc_valid_o(fe_trk_alloc_valid),
      .fe_lkp_req_valid_o  (fe_lkp_req_valid),
      .fe_lkp_req_o        (fe_lkp_req),
      .fe_trk_wbeat_valid_o(fe_trk_wbeat_valid),
      .fe_trk_wbeat_o      (fe_trk_wbeat),
      .trk_fe_rbeat_valid_i(trk_fe_rbeat_valid),
      .trk_fe_rbeat_i      (trk_fe_rbeat),
      .fe_trk_rbeat_ready_o(fe_trk_rbeat_ready),
      .fe_trk_rrun_done_o  (fe_trk_rrun_done),
      .trk_fe_bline_valid_i(trk_fe_bline_valid),
      .trk_fe_bline_i      (trk_fe_bline),
      .fe_trk_bline_ready_o(fe_trk_bline_ready)
  );

  // region lookup
  cie_region_lookup u_region_lookup (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .fe_lkp_req_valid_i (fe_lkp_req_valid),
      .fe_lkp_req_i       (fe_lkp_req),
      .regs_lkp_region_i  (regs_lkp_region),
      .regs_lkp_cfg_i     (regs_lkp_cfg),
      .mde_lkp_ctr_open_i (mde_ctr_open),
      .lkp_trk_req_valid_o(lkp_trk_req_valid),
      .lkp_trk_req_o      (lkp_trk_req)
  );

  // APB register file
  cie_regfile u_regfile (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n),
      .apb_ime_psel_i            (apb_ime_psel_i),
      .apb_ime_penable_i         (apb_ime_penable_i),
      .apb_ime_pwrite_i          (apb_ime_pwrite_i),
      .apb_ime_paddr_i           (apb_ime_paddr_i),
      .apb_ime_pwdata_i          (apb_ime_pwdata_i),
      .apb_ime_pstrb_i           (apb_ime_pstrb_i),
      .apb_ime_pprot_i           (apb_ime_pprot_i),
      .ime_apb_pready_o          (ime_apb_pready_o),
      .ime_apb_prdata_o          (ime_apb_prdata_o),
      .ime_apb_pslverr_o         (ime_apb_pslverr_o),
      .regs_lkp_region_o         (regs_lkp_region),
      .regs_lkp_cfg_o            (regs_lkp_cfg),
      .regs_rng_divider_o        (regs_rng_divider),
      .regs_rng_min_entropy_o    (regs_rng_min_entropy),
      .regs_rng_rct_cutoff_o     (regs_rng_rct_cutoff),
      .regs_rng_apt_cutoff_o     (regs_rng_apt_cutoff),
      .regs_rng_reseed_interval_o(regs_rng_reseed_interval),
      .regs_rng_alarm_clear_o    (regs_rng_alarm_clear),
      .rng_regs_status_i         (rng_regs_status),
      .rng_regs_alarm_event_i    (rng_regs_alarm_event),
      .regs_ks_share_we_o        (regs_ks_share_we),
      .regs_ks_share_word_o      (regs_ks_share_word),
      .regs_ks_share_data_o      (regs_ks_share_data),
      .regs_ks_cmd_valid_o       (regs_ks_cmd_valid),
      .regs_ks_cmd_o             (regs_ks_cmd),
      .ks_regs_status_i          (ks_regs_status),
      .ks_regs_load_done_i       (ks_regs_load_done),
      .regs_pkc_key_wait_limit_o (regs_pkc_key_wait_limit),
      .pkc_cnt_key_miss_i        (pkc_cnt_key_miss),
      .regs_mde_tree_cmd_o       (regs_mde_tree_cmd),
      .mde_regs_tree_ready_i     (mde_tree_ready),
      .mde_regs_tree_init_busy_i (mde_tree_init_busy),
      .mde_regs_tree_failed_i    (mde_tree_failed),
      .mde_count_i               (mde_count),
      .reenc_cnt_overflow_i      (trk_regs_reenc_commit),
      .reenc_regs_done_i         (trk_regs_reenc_done),
      .trk_fault_valid_i         (trk_fault_valid),
      .trk_fault_i               (trk_fault),
      .mde_fault_valid_i         (mde_fault_valid),
      .mde_fault_i               (mde_fault),
      .trk_cnt_read_valid_i      (trk_cnt_read_valid),
      .trk_cnt_read_i            (trk_cnt_read),
      .trk_cnt_write_valid_i     (trk_cnt_write_valid),
      .trk_cnt_write_i           (trk_cnt_write),
      .flt_ks_lock_valid_o       (flt_ks_lock_valid),
      .flt_ks_lock_key_id_o      (flt_ks_lock_key_id),
      .ime_irq_o                 (ime_irq_o)
  );

  // transaction tracker
  cie_tracker u_tracker (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_n),
      .trk_fe_alloc_ready_o           (trk_fe_alloc_ready),
      .trk_fe_alloc_idx_o             (trk_fe_alloc_idx),
      .fe_trk_alloc_valid_i           (fe_trk_alloc_valid),
      .lkp_trk_req_valid_i            (lkp_trk_req_valid),
      .lkp_trk_req_i                  (lkp_trk_req),
      .fe_trk_wbeat_valid_i           (fe_trk_wbeat_valid),
      .fe_trk_wbeat_i                 (fe_trk_wbeat),
      .trk_fe_rbeat_valid_o           (trk_fe_rbeat_valid),
      .trk_fe_rbeat_o                 (trk_fe_rbeat),
      .fe_trk_rbeat_ready_i           (fe_trk_rbeat_ready),
      .fe_trk_rrun_done_i             (fe_trk_rrun_done),
      .trk_fe_bline_valid_o           (trk_fe_bline_valid),
      .trk_fe_bline_o                 (trk_fe_bline),
      .fe_trk_bline_ready_i           (fe_trk_bline_ready),
      .trk_mem_req_valid_o            (trk_mem_req_valid),
      .trk_mem_req_o                  (trk_mem_req),
      .mem_trk_req_ready_i            (mem_trk_req_ready),
      .trk_mem_wbeat_valid_o          (trk_mem_wbeat_valid),
      .trk_mem_wbeat_o                (trk_mem_wbeat),
      .mem_trk_wbeat_ready_i          (mem_trk_wbeat_ready),
      .mem_trk_rbeat_valid_i          (mem_trk_rbeat_valid),
      .mem_trk_rbeat_i                (mem_trk_rbeat),
      .mem_trk_bresp_valid_i          (mem_trk_bresp_valid),
      .mem_trk_bresp_i                (mem_trk_bresp),
      .trk_pkc_lookup_valid_o         (trk_pkc_lookup_valid),
      .pkc_trk_lookup_ready_i         (pkc_trk_lookup_ready),
      .trk_pkc_lookup_o               (trk_pkc_lookup),
      .pkc_trk_answer_valid_i         (pkc_trk_answer_valid),
      .pkc_trk_answer_i               (pkc_trk_answer),
      .trk_pkc_release_valid_o        (trk_pkc_release_valid),
      .trk_pkc_release_entry_o        (trk_pkc_release_entry),
      .trk_pkc_issue_rd_valid_o       (trk_pkc_issue_rd_valid),
      .trk_pkc_issue_rd_entry_o       (trk_pkc_issue_rd_entry),
      .pkc_trk_issue_key_i            (pkc_trk_issue_key),
      .trk_pkc_data_rd_valid_o        (trk_pkc_data_rd_valid),
      .trk_pkc_data_rd_entry_o        (trk_pkc_data_rd_entry),
      .pkc_trk_data_key_i             (pkc_trk_data_key),
      .pkc_trk_ctr_data_i             (pkc_trk_ctr_data),
      .trk_mde_lookup_valid_o         (trk_mde_lookup_valid),
      .mde_trk_lookup_ready_i         (mde_trk_lookup_ready),
      .trk_mde_lookup_o               (trk_mde_lookup),
      .mde_trk_answer_valid_i         (mde_trk_answer_valid),
      .mde_trk_answer_i               (mde_trk_answer),
      .trk_mde_incr_valid_o           (trk_mde_incr_valid),
      .mde_trk_incr_ready_i           (mde_trk_incr_ready),
      .trk_mde_incr_o                 (trk_mde_incr),
      .mde_trk_incr_answer_valid_i    (mde_trk_incr_answer_valid),
      .mde_trk_incr_answer_i          (mde_trk_incr_answer),
      .trk_mde_tag_valid_o            (trk_mde_tag_valid),
      .mde_trk_tag_ready_i            (mde_trk_tag_ready),
      .trk_mde_tag_o                  (trk_mde_tag),
      .trk_mde_ctr_held_o             (trk_mde_ctr_held),
      .trk_mde_commit_valid_o         (trk_mde_commit_valid),
      .mde_trk_commit_ready_i         (mde_trk_commit_ready),
      .trk_mde_commit_o               (trk_mde_commit),
      .mde_trk_commit_answer_valid_i  (mde_trk_commit_answer_valid),
      .mde_trk_commit_answer_i        (mde_trk_commit_answer),
      .trk_mde_tag_read_valid_o       (trk_mde_tag_read_valid),
      .mde_trk_tag_read_ready_i       (mde_trk_tag_read_ready),
      .trk_mde_tag_read_o             (trk_mde_tag_read),
      .mde_trk_tag_read_answer_valid_i(mde_trk_tag_read_answer_valid),
      .mde_trk_tag_read_answer_i      (mde_trk_tag_read_answer),
      .trk_regs_reenc_commit_o        (trk_regs_reenc_commit),
      .trk_regs_reenc_done_o          (trk_regs_reenc_done),
      .trk_ghash_valid_o              (trk_ghash_valid),
      .trk_ghash_req_o                (trk_ghash_req),
      .ghash_trk_valid_i              (ghash_client_valid && !ghash_client_result.side),
      .ghash_trk_result_i             (ghash_client_result),
      .trk_fault_valid_o              (trk_fault_valid),
      .trk_fault_o                    (trk_fault),
      .trk_cnt_read_valid_o           (trk_cnt_read_valid),
      .trk_cnt_read_o                 (trk_cnt_read),
      .trk_cnt_write_valid_o          (trk_cnt_write_valid),
      .trk_cnt_write_o                (trk_cnt_write),
      .ks_zeroize_valid_i             (ks_zeroize_valid),
      .ks_zeroize_slot_i              (ks_zeroize_slot),
      .ks_trk_ctr_valid_i             (ks_regs_status.key_ctr_valid),
      .trk_aes_valid_o                (trk_aes_valid),
      .trk_aes_decrypt_o              (trk_aes_decrypt),
      .trk_aes_key_o                  (trk_aes_key),
      .trk_aes_data_o                 (trk_aes_data),
      .trk_aes_pre_xor_o              (trk_aes_pre_xor),
      .trk_aes_tag_o                  (trk_aes_tag),
      .aes_trk_post_valid_i           (aes_trk_post_valid),
      .aes_trk_post_tag_i             (aes_trk_post_tag),
      .trk_aes_post_xor_o             (trk_aes_post_xor),
      .aes_trk_valid_i                (aes_trk_valid),
      .aes_trk_data_i                 (aes_trk_data),
      .aes_trk_tag_i                  (aes_trk_tag),
      .trk_side_valid_o               (trk_side_valid),
      .trk_side_key_o                 (trk_side_key),
      .trk_side_data_o                (trk_side_data),
      .trk_side_tag_o                 (trk_side_tag),
      .side_trk_valid_i               (side_trk_valid),
      .side_trk_data_i                (side_trk_data),
      .side_trk_tag_i                 (side_trk_tag)
  );

  // randomness
  cie_rng u_rng (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n),
      .trng_ime_bit_i            (trng_ime_bit_i),
      .regs_rng_divider_i        (regs_rng_divider),
      .regs_rng_min_entropy_i    (regs_rng_min_entropy),
      .regs_rng_rct_cutoff_i     (regs_rng_rct_cutoff),
      .regs_rng_apt_cutoff_i     (regs_rng_apt_cutoff),
      .regs_rng_reseed_interval_i(regs_rng_reseed_interval),
      .regs_rng_alarm_clear_i    (regs_rng_alarm_clear),
      .rng_regs_status_o         (rng_regs_status),
      .rng_regs_alarm_event_o    (rng_regs_alarm_event),
      .rng_mdu_bits_o            (rng_mdu_bits),
      .rng_mdu_valid_o           (rng_mdu_valid),
      .mdu_rng_take_i            (mdu_rng_take),
      .rng_kst_bits_o            (rng_kst_bits),
      .rng_kst_valid_o           (rng_kst_valid),
      .kst_rng_take_i            (kst_rng_take),
      .mde_rng_epoch_req_i       (mde_rng_epoch_req),
      .rng_mde_epoch_valid_o     (rng_mde_epoch_valid),
      .rng_mde_epoch_o           (rng_mde_epoch)
  );

  // masked derivation unit
  cie_mdu u_mdu (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .ks_mdu_req_valid_i  (ks_mdu_req_valid),
      .mdu_ks_req_ready_o  (mdu_ks_req_ready),
      .ks_mdu_req_i        (ks_mdu_req),
      .ks_mdu_key_shares_i (ks_mdu_key_shares),
      .mdu_pkc_key_valid_o (mdu_pkc_key_valid),
      .mdu_pkc_key_o       (mdu_pkc_key),
      .mdu_ks_work_valid_o (mdu_ks_work_valid),
      .mdu_ks_work_shares_o(mdu_ks_work_shares),
      .mdu_ks_work_tag_o   (mdu_ks_work_tag),
      .rng_mdu_bits_i      (rng_mdu_bits),
      .rng_mdu_valid_i     (rng_mdu_valid),
      .mdu_rng_take_o      (mdu_rng_take),
      .ks_mdu_abort_i      (ks_mdu_abort),
      .rng_mdu_alarm_i     (rng_regs_status.alarm),
      .mdu_busy_o          (mdu_busy)
  );

  // key store
  cie_keystore u_keystore (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .regs_ks_share_we_i   (regs_ks_share_we),
      .regs_ks_share_word_i (regs_ks_share_word),
      .regs_ks_share_data_i (regs_ks_share_data),
      .regs_ks_cmd_valid_i  (regs_ks_cmd_valid),
      .regs_ks_cmd_i        (regs_ks_cmd),
      .ks_regs_status_o     (ks_regs_status),
      .ks_regs_load_done_o  (ks_regs_load_done),
      .tree_ks_ready_i      (mde_tree_ready),
      .mde_ks_tree_init_i   (mde_tree_init),
      .mde_ks_epoch_i       (mde_ks_epoch),
      .flt_ks_lock_valid_i  (flt_ks_lock_valid),
      .flt_ks_lock_key_id_i (flt_ks_lock_key_id),
      .rng_kst_bits_i       (rng_kst_bits),
      .rng_kst_valid_i      (rng_kst_valid),
      .kst_rng_take_o       (kst_rng_take),
      .ks_mdu_req_valid_o   (ks_mdu_req_valid),
      .mdu_ks_req_ready_i   (mdu_ks_req_ready),
      .ks_mdu_req_o         (ks_mdu_req),
      .ks_mdu_key_shares_o  (ks_mdu_key_shares),
      .ks_mdu_abort_o       (ks_mdu_abort),
      .mdu_ks_work_valid_i  (mdu_ks_work_valid),
      .mdu_ks_work_shares_i (mdu_ks_work_shares),
      .mdu_ks_work_tag_i    (mdu_ks_work_tag),
      .pkc_ks_derive_valid_i(pkc_ks_derive_valid),
      .ks_pkc_derive_ready_o(ks_pkc_derive_ready),
      .pkc_ks_derive_i      (pkc_ks_derive),
      .ks_pkc_gen_o         (ks_pkc_gen),
      .ks_pkc_xts_valid_o   (ks_pkc_xts_valid),
      .pkc_ks_slot_pinned_i (pkc_ks_slot_pinned),
      .ks_zeroize_valid_o   (ks_zeroize_valid),
      .ks_zeroize_slot_o    (ks_zeroize_slot)
  );

  // page-key cache
  cie_pkc u_pkc (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_n),
      .trk_pkc_lookup_valid_i   (trk_pkc_lookup_valid),
      .pkc_trk_lookup_ready_o   (pkc_trk_lookup_ready),
      .trk_pkc_lookup_i         (trk_pkc_lookup),
      .pkc_trk_answer_valid_o   (pkc_trk_answer_valid),
      .pkc_trk_answer_o         (pkc_trk_answer),
      .trk_pkc_release_valid_i  (trk_pkc_release_valid),
      .trk_pkc_release_entry_i  (trk_pkc_release_entry),
      .trk_pkc_issue_rd_valid_i (trk_pkc_issue_rd_valid),
      .trk_pkc_issue_rd_entry_i (trk_pkc_issue_rd_entry),
      .pkc_trk_issue_key_o      (pkc_trk_issue_key),
      .trk_pkc_data_rd_valid_i  (trk_pkc_data_rd_valid),
      .trk_pkc_data_rd_entry_i  (trk_pkc_data_rd_entry),
      .pkc_trk_data_key_o       (pkc_trk_data_key),
      .pkc_trk_ctr_data_o       (pkc_trk_ctr_data),
      .pkc_ghash_valid_o        (pkc_ghash_valid),
      .pkc_ghash_req_o          (pkc_ghash_req),
      .tag_mde_req_ready_o      (tag_mde_req_ready),
      .tag_mde_answer_valid_o   (tag_mde_answer_valid),
      .tag_mde_answer_o         (tag_mde_answer),
      .pkc_cnt_key_miss_o       (pkc_cnt_key_miss),
      .ghash_pkc_ready_i        (ghash_pkc_ready),
      .ghash_pkc_valid_i        (ghash_client_valid && ghash_client_result.side),
      .ghash_pkc_result_i       (ghash_client_result),
      .mde_tag_req_valid_i      (mde_tag_req_valid),
      .mde_tag_req_i            (mde_tag_req),
      .mde_key_req_valid_i      (mde_key_req_valid),
      .mde_key_req_i            (mde_key_req),
      .key_mde_req_ready_o      (key_mde_req_ready),
      .mde_tree_init_i          (mde_tree_init),
      .ks_pkc_ctr_valid_i       ({ks_regs_status.tree_key_valid, ks_regs_status.key_ctr_valid}),
      .pkc_ks_derive_valid_o    (pkc_ks_derive_valid),
      .ks_pkc_derive_ready_i    (ks_pkc_derive_ready),
      .pkc_ks_derive_o          (pkc_ks_derive),
      .ks_pkc_gen_i             (ks_pkc_gen),
      .ks_pkc_xts_valid_i       (ks_pkc_xts_valid),
      .pkc_ks_slot_pinned_o     (pkc_ks_slot_pinned),
      .ks_zeroize_valid_i       (ks_zeroize_valid),
      .ks_zeroize_slot_i        (ks_zeroize_slot),
      .mdu_pkc_key_valid_i      (mdu_pkc_key_valid),
      .mdu_pkc_key_i            (mdu_pkc_key),
      .pkc_aes_side_valid_o     (pkc_aes_side_valid),
      .aes_pkc_side_ready_i     (aes_pkc_side_ready),
      .pkc_aes_side_key_o       (pkc_aes_side_key),
      .pkc_aes_side_data_o      (pkc_aes_side_data),
      .pkc_aes_side_final_key_o (pkc_aes_side_final_key),
      .pkc_aes_side_tag_o       (pkc_aes_side_tag),
      .aes_pkc_side_valid_i     (aes_pkc_side_valid),
      .aes_pkc_side_data_i      (aes_pkc_side_data),
      .aes_pkc_side_tag_i       (aes_pkc_side_tag),
      .aes_pkc_side_final_pair_i(aes_pkc_side_final_pair),
      .regs_pkc_key_wait_limit_i(regs_pkc_key_wait_limit),
      .rng_pkc_stalled_i        (rng_regs_status.alarm || !rng_regs_status.seeded)
  );

  // AES side lane arbiter
  cie_aes_side_arb u_aes_side_arb (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_n),
      .trk_side_valid_i              (trk_side_valid),
      .trk_side_key_i                (trk_side_key),
      .trk_side_data_i               (trk_side_data),
      .trk_side_tag_i                (trk_side_tag),
      .side_trk_valid_o              (side_trk_valid),
      .side_trk_data_o               (side_trk_data),
      .side_trk_tag_o                (side_trk_tag),
      .pkc_aes_side_valid_i          (pkc_aes_side_valid),
      .aes_pkc_side_ready_o          (aes_pkc_side_ready),
      .pkc_aes_side_key_i            (pkc_aes_side_key),
      .pkc_aes_side_data_i           (pkc_aes_side_data),
      .pkc_aes_side_final_key_i      (pkc_aes_side_final_key),
      .pkc_aes_side_tag_i            (pkc_aes_side_tag),
      .aes_pkc_side_valid_o          (aes_pkc_side_valid),
      .aes_pkc_side_data_o           (aes_pkc_side_data),
      .aes_pkc_side_tag_o            (aes_pkc_side_tag),
      .aes_pkc_side_final_pair_o     (aes_pkc_side_final_pair),
      .arb_aes_side_valid_o          (arb_aes_side_valid),
      .arb_aes_side_key_o            (arb_aes_side_key),
      .arb_aes_side_data_o           (arb_aes_side_data),
      .arb_aes_side_final_key_o      (arb_aes_side_final_key),
      .arb_aes_side_tag_o            (arb_aes_side_tag),
      .aes_arb_side_valid_i          (aes_arb_side_valid),
      .aes_arb_side_data_i           (aes_arb_side_data),
      .aes_arb_side_tag_i            (aes_arb_side_tag),
      .aes_arb_side_final_key_valid_i(aes_arb_side_final_key_valid),
      .aes_arb_side_final_key_i      (aes_arb_side_final_key)
  );

  // AES pipeline
  cie_aes_pipeline #(
      .LANES     (AES_LANES),
      .TAG_W     (AES_TAG_W),
      .SIDE_TAG_W(AES_SIDE_TAG_W + 1)
  ) u_aes_pipeline (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_n),
      .trk_aes_valid_i               (trk_aes_valid),
      .trk_aes_decrypt_i             (trk_aes_decrypt),
      .trk_aes_key_i                 (trk_aes_key),
      .trk_aes_data_i                (trk_aes_data),
      .trk_aes_pre_xor_i             (trk_aes_pre_xor),
      .trk_aes_tag_i                 (trk_aes_tag),
      .aes_trk_post_valid_o          (aes_trk_post_valid),
      .aes_trk_post_tag_o            (aes_trk_post_tag),
      .trk_aes_post_xor_i            (trk_aes_post_xor),
      .aes_trk_valid_o               (aes_trk_valid),
      .aes_trk_data_o                (aes_trk_data),
      .aes_trk_tag_o                 (aes_trk_tag),
      .trk_aes_side_valid_i          (arb_aes_side_valid),
      .trk_aes_side_key_i            (arb_aes_side_key),
      .trk_aes_side_data_i           (arb_aes_side_data),
      .trk_aes_side_final_key_i      (arb_aes_side_final_key),
      .trk_aes_side_tag_i            (arb_aes_side_tag),
      .aes_trk_side_valid_o          (aes_arb_side_valid),
      .aes_trk_side_data_o           (aes_arb_side_data),
      .aes_trk_side_tag_o            (aes_arb_side_tag),
      .aes_trk_side_final_key_valid_o(aes_arb_side_final_key_valid),
      .aes_trk_side_final_key_o      (aes_arb_side_final_key)
  );

  // memory port
  cie_mem_port u_mem_port (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .trk_mem_req_valid_i  (trk_mem_req_valid),
      .trk_mem_req_i        (trk_mem_req),
      .mem_trk_req_ready_o  (mem_trk_req_ready),
      .trk_mem_wbeat_valid_i(trk_mem_wbeat_valid),
      .trk_mem_wbeat_i      (trk_mem_wbeat),
      .mem_trk_wbeat_ready_o(mem_trk_wbeat_ready),
      .mem_trk_rbeat_valid_o(mem_trk_rbeat_valid),
      .mem_trk_rbeat_o      (mem_trk_rbeat),
      .mem_trk_bresp_valid_o(mem_trk_bresp_valid),
      .mem_trk_bresp_o      (mem_trk_bresp),
      .mde_mem_req_valid_i  (mde_mem_req_valid),
      .mde_mem_req_i        (mde_mem_req),
      .mem_mde_req_ready_o  (mem_mde_req_ready),
      .mde_mem_wbeat_valid_i(mde_mem_wbeat_valid),
      .mde_mem_wbeat_i      (mde_mem_wbeat),
      .mem_mde_wbeat_ready_o(mem_mde_wbeat_ready),
      .mem_mde_rbeat_valid_o(mem_mde_rbeat_valid),
      .mem_mde_rbeat_o      (mem_mde_rbeat),
      .mem_mde_bresp_valid_o(mem_mde_bresp_valid),
      .mem_mde_bresp_o      (mem_mde_bresp),
      .ime_mem_awvalid_o    (ime_mem_awvalid_o),
      .mem_ime_awready_i    (mem_ime_awready_i),
      .ime_mem_awid_o       (ime_mem_awid_o),
      .ime_mem_awaddr_o     (ime_mem_awaddr_o),
      .ime_mem_awlen_o      (ime_mem_awlen_o),
      .ime_mem_awsize_o     (ime_mem_awsize_o),
      .ime_mem_awburst_o    (ime_mem_awburst_o),
      .ime_mem_wvalid_o     (ime_mem_wvalid_o),
      .mem_ime_wready_i     (mem_ime_wready_i),
      .ime_mem_wdata_o      (ime_mem_wdata_o),
      .ime_mem_wstrb_o      (ime_mem_wstrb_o),
      .ime_mem_wlast_o      (ime_mem_wlast_o),
      .mem_ime_bvalid_i     (mem_ime_bvalid_i),
      .ime_mem_bready_o     (ime_mem_bready_o),
      .mem_ime_bid_i        (mem_ime_bid_i),
      .mem_ime_bresp_i      (mem_ime_bresp_i),
      .ime_mem_arvalid_o    (ime_mem_arvalid_o),
      .mem_ime_arready_i    (mem_ime_arready_i),
      .ime_mem_arid_o       (ime_mem_arid_o),
      .ime_mem_araddr_o     (ime_mem_araddr_o),
      .ime_mem_arlen_o      (ime_mem_arlen_o),
      .ime_mem_arsize_o     (ime_mem_arsize_o),
      .ime_mem_arburst_o    (ime_mem_arburst_o),
      .mem_ime_rvalid_i     (mem_ime_rvalid_i),
      .ime_mem_rready_o     (ime_mem_rready_o),
      .mem_ime_rid_i        (mem_ime_rid_i),
      .mem_ime_rdata_i      (mem_ime_rdata_i),
      .mem_ime_rresp_i      (mem_ime_rresp_i),
      .mem_ime_rlast_i      (mem_ime_rlast_i)
  );

  // GHASH unit
  cie_ghash u_ghash (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .trk_ghash_valid_i    (trk_ghash_valid),
      .trk_ghash_req_i      (trk_ghash_req),
      .side_ghash_valid_i   (pkc_ghash_valid),
      .ghash_side_ready_o   (ghash_pkc_ready),
      .side_ghash_req_i     (pkc_ghash_req),
      .ghash_client_valid_o (ghash_client_valid),
      .ghash_client_result_o(ghash_client_result)
  );

  // metadata engine
  cie_mde u_mde (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_n),
      .trk_mde_lookup_valid_i         (trk_mde_lookup_valid),
      .mde_trk_lookup_ready_o         (mde_trk_lookup_ready),
      .trk_mde_lookup_i               (trk_mde_lookup),
      .mde_trk_answer_valid_o         (mde_trk_answer_valid),
      .mde_trk_answer_o               (mde_trk_answer),
      .trk_mde_incr_valid_i           (trk_mde_incr_valid),
      .mde_trk_incr_ready_o           (mde_trk_incr_ready),
      .trk_mde_incr_i                 (trk_mde_incr),
      .mde_trk_incr_answer_valid_o    (mde_trk_incr_answer_valid),
      .mde_trk_incr_answer_o          (mde_trk_incr_answer),
      .trk_mde_tag_valid_i            (trk_mde_tag_valid),
      .mde_trk_tag_ready_o            (mde_trk_tag_ready),
      .trk_mde_tag_i                  (trk_mde_tag),
      .trk_mde_ctr_held_i             (trk_mde_ctr_held),
      .trk_mde_commit_valid_i         (trk_mde_commit_valid),
      .mde_trk_commit_ready_o         (mde_trk_commit_ready),
      .trk_mde_commit_i               (trk_mde_commit),
      .mde_trk_commit_answer_valid_o  (mde_trk_commit_answer_valid),
      .mde_trk_commit_answer_o        (mde_trk_commit_answer),
      .trk_mde_tag_read_valid_i       (trk_mde_tag_read_valid),
      .mde_trk_tag_read_ready_o       (mde_trk_tag_read_ready),
      .trk_mde_tag_read_i             (trk_mde_tag_read),
      .mde_trk_tag_read_answer_valid_o(mde_trk_tag_read_answer_valid),
      .mde_trk_tag_read_answer_o      (mde_trk_tag_read_answer),
      .mde_mem_req_valid_o            (mde_mem_req_valid),
      .mde_mem_req_o                  (mde_mem_req),
      .mem_mde_req_ready_i            (mem_mde_req_ready),
      .mde_mem_wbeat_valid_o          (mde_mem_wbeat_valid),
      .mde_mem_wbeat_o                (mde_mem_wbeat),
      .mem_mde_wbeat_ready_i          (mem_mde_wbeat_ready),
      .mem_mde_rbeat_valid_i          (mem_mde_rbeat_valid),
      .mem_mde_rbeat_i                (mem_mde_rbeat),
      .mem_mde_bresp_valid_i          (mem_mde_bresp_valid),
      .mem_mde_bresp_i                (mem_mde_bresp),
      .mde_tag_req_valid_o            (mde_tag_req_valid),
      .tag_mde_req_ready_i            (tag_mde_req_ready),
      .mde_tag_req_o                  (mde_tag_req),
      .tag_mde_answer_valid_i         (tag_mde_answer_valid),
      .tag_mde_answer_i               (tag_mde_answer),
      .mde_key_req_valid_o            (mde_key_req_valid),
      .key_mde_req_ready_i            (key_mde_req_ready),
      .mde_key_req_o                  (mde_key_req),
      .regs_mde_key_wait_limit_i      (regs_pkc_key_wait_limit),
      .rng_mde_stalled_i              (rng_regs_status.alarm || !rng_regs_status.seeded),
      .regs_mde_cfg_i                 (regs_lkp_cfg),
      .regs_mde_tree_cmd_i            (regs_mde_tree_cmd),
      .ks_zeroize_valid_i             (ks_zeroize_valid),
      .ks_zeroize_slot_i              (ks_zeroize_slot),
      .mde_tree_ready_o               (mde_tree_ready),
      .mde_tree_init_busy_o           (mde_tree_init_busy),
      .mde_tree_failed_o              (mde_tree_failed),
      .mde_ctr_open_o                 (mde_ctr_open),
      .mde_tree_init_o                (mde_tree_init),
      .mde_ks_epoch_o                 (mde_ks_epoch),
      .mde_rng_epoch_req_o            (mde_rng_epoch_req),
      .rng_mde_epoch_valid_i          (rng_mde_epoch_valid),
      .rng_mde_epoch_i                (rng_mde_epoch),
      .mde_fault_valid_o              (mde_fault_valid),
      .mde_fault_o                    (mde_fault),
      .mde_count_o                    (mde_count)
  );

  // memory attributes, fixed: normal non-exclusive, data, secure
  assign ime_mem_awlock_o  = 1'b0;
  assign ime_mem_awcache_o = 4'b0011;
  assign ime_mem_awprot_o  = 3'b000;
  assign ime_mem_arlock_o  = 1'b0;
  assign ime_mem_arcache_o = 4'b0011;
  assign ime_mem_arprot_o  = 3'b000;

endmodule
