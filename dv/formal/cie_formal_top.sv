// Formal harness of the front end and the tracker

module cie_formal_top
  import cie_pkg::*;
#(
    parameter int unsigned PROGRESS_BOUND = 34,
    parameter int unsigned QUIET_BOUND = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // LLC write address and data
    input logic          llc_awvalid_i,
    input axi_id_t       llc_awid_i,
    input addr_t         llc_awaddr_i,
    input logic    [7:0] llc_awlen_i,
    input logic    [2:0] llc_awsize_i,
    input logic    [1:0] llc_awburst_i,
    input logic          llc_wvalid_i,
    input strb_t         llc_wstrb_i,
    input logic          llc_wlast_i,
    input logic          llc_bready_i,

    // LLC read address and data
    input logic          llc_arvalid_i,
    input axi_id_t       llc_arid_i,
    input addr_t         llc_araddr_i,
    input logic    [7:0] llc_arlen_i,
    input logic    [2:0] llc_arsize_i,
    input logic    [1:0] llc_arburst_i,
    input logic          llc_rready_i,

    // region lookup choices
    input logic [3:0][1:0] line_policy_i,
    input logic            access_fault_i,

    // memory choices
    input logic    mem_req_ready_i,
    input logic    mem_wbeat_ready_i,
    input logic    mem_rbeat_valid_i,
    input mem_id_t mem_rbeat_id_i,
    input logic    mem_rbeat_error_i,
    input logic    mem_bresp_valid_i,
    input mem_id_t mem_bresp_id_i,
    input logic    mem_bresp_error_i,

    // page-key cache choices
    input logic        pkc_lookup_ready_i,
    input logic        pkc_answer_valid_i,
    input trk_idx_t    pkc_answer_idx_i,
    input pkc_status_e pkc_answer_status_i,

    // metadata engine choices
    input logic                   mde_lookup_ready_i,
    input logic                   mde_answer_valid_i,
    input trk_idx_t               mde_answer_idx_i,
    input ctr_status_e            mde_answer_status_i,
    input logic                   mde_answer_major_i,
    input minor_t                 mde_answer_minor_i,
    input logic             [1:0] mde_answer_tag_i,
    input logic                   mde_incr_ready_i,
    input ctr_incr_status_e       mde_incr_status_i,
    input minor_t                 mde_incr_minor_i,
    input logic                   mde_tag_ready_i
);

  // Neighbours answer within LIMIT cycles of waiting. The progress proof and
  // the one-burst order proof take one burst at a time and prompt neighbours
  // to reach a useful depth. The progress proof also takes no increment
  // retry, because a metadata engine that kept answering RETRY would hold a
  // write forever.
`ifdef FV_PROGRESS
  localparam int unsigned LIMIT = 0;
  localparam int unsigned MAX_OPEN = 1;
  localparam int unsigned MAX_LEN = 0;
  localparam bit INCR_RETRY = 1'b0;
`elsif FV_ONE_BURST
  localparam int unsigned LIMIT = 0;
  localparam int unsigned MAX_OPEN = 1;
  localparam int unsigned MAX_LEN = 3;
  localparam bit INCR_RETRY = 1'b1;
`else
  localparam int unsigned LIMIT = 1;
  localparam int unsigned MAX_OPEN = 2;
  localparam int unsigned MAX_LEN = 3;
  localparam bit INCR_RETRY = 1'b1;
`endif

  // ---------------------------------------------------------------------------
  // design under proof

  logic                                  ime_llc_awready;
  logic                                  ime_llc_wready;
  logic                                  ime_llc_bvalid;
  axi_id_t                               ime_llc_bid;
  logic             [               1:0] ime_llc_bresp;
  logic                                  ime_llc_arready;
  logic                                  ime_llc_rvalid;
  axi_id_t                               ime_llc_rid;
  data_t                                 ime_llc_rdata;
  logic             [               1:0] ime_llc_rresp;
  logic                                  ime_llc_rlast;

  logic                                  trk_fe_alloc_ready;
  trk_idx_t                              trk_fe_alloc_idx;
  logic                                  fe_trk_alloc_valid;
  logic                                  fe_lkp_req_valid;
  line_req_t                             fe_lkp_req;
  logic                                  lkp_trk_req_valid;
  trk_req_t                              lkp_trk_req;
  logic                                  fe_trk_wbeat_valid;
  trk_wbeat_t                            fe_trk_wbeat;
  logic                                  trk_fe_rbeat_valid;
  trk_rbeat_t                            trk_fe_rbeat;
  logic                                  fe_trk_rbeat_ready;
  logic                                  fe_trk_rrun_done;
  logic                                  trk_fe_bline_valid;
  trk_bline_t                            trk_fe_bline;
  logic                                  fe_trk_bline_ready;

  logic                                  trk_mem_req_valid;
  mem_req_t                              trk_mem_req;
  logic                                  mem_trk_req_ready;
  logic                                  trk_mem_wbeat_valid;
  mem_wbeat_t                            trk_mem_wbeat;
  logic                                  mem_trk_wbeat_ready;
  logic                                  mem_trk_rbeat_valid;
  mem_rbeat_t                            mem_trk_rbeat;
  logic                                  mem_trk_bresp_valid;
  mem_bresp_t                            mem_trk_bresp;

  logic                                  trk_pkc_lookup_valid;
  pkc_lookup_t                           trk_pkc_lookup;
  logic                                  pkc_trk_answer_valid;
  pkc_answer_t                           pkc_trk_answer;

  logic                                  trk_mde_lookup_valid;
  ctr_lookup_t                           trk_mde_lookup;
  logic                                  mde_trk_answer_valid;
  ctr_answer_t                           mde_trk_answer;
  logic                                  trk_mde_incr_valid;
  ctr_incr_t                             trk_mde_incr;
  logic                                  mde_trk_incr_answer_valid;
  ctr_incr_answer_t                      mde_trk_incr_answer;

  logic                                  trk_mde_tag_valid;
  logic                                  trk_ghash_valid;
  ghash_req_t                            trk_ghash_req;
  logic                                  ghash_trk_valid;
  ghash_result_t                         ghash_trk_result;

  logic                                  trk_aes_valid;
  logic             [     AES_TAG_W-1:0] trk_aes_tag;
  logic                                  aes_trk_post_valid;
  logic             [     AES_TAG_W-1:0] aes_trk_post_tag;
  logic                                  aes_trk_valid;
  block_t           [     AES_LANES-1:0] aes_trk_data;
  logic             [     AES_TAG_W-1:0] aes_trk_tag;

  logic                                  trk_side_valid;
  key256_t                               trk_side_key;
  block_t                                trk_side_data;
  logic             [AES_SIDE_TAG_W-1:0] trk_side_tag;
  logic                                  side_trk_valid;
  block_t                                side_trk_data;
  logic             [AES_SIDE_TAG_W-1:0] side_trk_tag;
  logic                                  arb_aes_side_valid;
  logic                                  arb_aes_side_final_key;
  logic             [  AES_SIDE_TAG_W:0] arb_aes_side_tag;
  logic                                  aes_arb_side_valid;
  block_t                                aes_arb_side_data;
  logic             [  AES_SIDE_TAG_W:0] aes_arb_side_tag;
  logic                                  aes_arb_side_final_key_valid;

  cie_axi_front u_front (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .llc_ime_awvalid_i   (llc_awvalid_i),
      .ime_llc_awready_o   (ime_llc_awready),
      .llc_ime_awid_i      (llc_awid_i),
      .llc_ime_awaddr_i    (llc_awaddr_i),
      .llc_ime_awlen_i     (llc_awlen_i),
      .llc_ime_awsize_i    (llc_awsize_i),
      .llc_ime_awburst_i   (llc_awburst_i),
      .llc_ime_wvalid_i    (llc_wvalid_i),
      .ime_llc_wready_o    (ime_llc_wready),
      .llc_ime_wdata_i     ('0),
      .llc_ime_wstrb_i     (llc_wstrb_i),
      .llc_ime_wlast_i     (llc_wlast_i),
      .ime_llc_bvalid_o    (ime_llc_bvalid),
      .llc_ime_bready_i    (llc_bready_i),
      .ime_llc_bid_o       (ime_llc_bid),
      .ime_llc_bresp_o     (ime_llc_bresp),
      .llc_ime_arvalid_i   (llc_arvalid_i),
      .ime_llc_arready_o   (ime_llc_arready),
      .llc_ime_arid_i      (llc_arid_i),
      .llc_ime_araddr_i    (llc_araddr_i),
      .llc_ime_arlen_i     (llc_arlen_i),
      .llc_ime_arsize_i    (llc_arsize_i),
      .llc_ime_arburst_i   (llc_arburst_i),
      .ime_llc_rvalid_o    (ime_llc_rvalid),
      .llc_ime_rready_i    (llc_rready_i),
      .ime_llc_rid_o       (ime_llc_rid),
      .ime_llc_rdata_o     (ime_llc_rdata),
      .ime_llc_rresp_o     (ime_llc_rresp),
      .ime_llc_rlast_o     (ime_llc_rlast),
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

  cie_tracker u_tracker (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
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
      .pkc_trk_lookup_ready_i         (pkc_lookup_ready_i),
      .trk_pkc_lookup_o               (trk_pkc_lookup),
      .pkc_trk_answer_valid_i         (pkc_trk_answer_valid),
      .pkc_trk_answer_i               (pkc_trk_answer),
      .trk_pkc_release_valid_o        (),
      .trk_pkc_release_entry_o        (),
      .trk_pkc_issue_rd_valid_o       (),
      .trk_pkc_issue_rd_entry_o       (),
      .pkc_trk_issue_key_i            ('0),
      .trk_pkc_data_rd_valid_o        (),
      .trk_pkc_data_rd_entry_o        (),
      .pkc_trk_data_key_i             ('0),
      .pkc_trk_ctr_data_i             ('0),
      .trk_mde_lookup_valid_o         (trk_mde_lookup_valid),
      .mde_trk_lookup_ready_i         (mde_lookup_ready_i),
      .trk_mde_lookup_o               (trk_mde_lookup),
      .mde_trk_answer_valid_i         (mde_trk_answer_valid),
      .mde_trk_answer_i               (mde_trk_answer),
      .trk_mde_incr_valid_o           (trk_mde_incr_valid),
      .mde_trk_incr_ready_i           (mde_incr_ready_i),
      .trk_mde_incr_o                 (trk_mde_incr),
      .mde_trk_incr_answer_valid_i    (mde_trk_incr_answer_valid),
      .mde_trk_incr_answer_i          (mde_trk_incr_answer),
      .trk_mde_tag_valid_o            (trk_mde_tag_valid),
      .mde_trk_tag_ready_i            (mde_tag_ready_i),
      .trk_mde_tag_o                  (),
      .trk_mde_ctr_held_o             (),
      .trk_mde_commit_valid_o         (),
      .mde_trk_commit_ready_i         (1'b0),
      .trk_mde_commit_o               (),
      .mde_trk_commit_answer_valid_i  (1'b0),
      .mde_trk_commit_answer_i        ('0),
      .trk_mde_tag_read_valid_o       (),
      .mde_trk_tag_read_ready_i       (1'b0),
      .trk_mde_tag_read_o             (),
      .mde_trk_tag_read_answer_valid_i(1'b0),
      .mde_trk_tag_read_answer_i      ('0),
      .trk_regs_reenc_commit_o        (),
      .trk_regs_reenc_done_o          (),
      .trk_ghash_valid_o              (trk_ghash_valid),
      .trk_ghash_req_o                (trk_ghash_req),
      .ghash_trk_valid_i              (ghash_trk_valid),
      .ghash_trk_result_i             (ghash_trk_result),
      .trk_fault_valid_o              (),
      .trk_fault_o                    (),
      .trk_cnt_read_valid_o           (),
      .trk_cnt_read_o                 (),
      .trk_cnt_write_valid_o          (),
      .trk_cnt_write_o                (),
      .ks_zeroize_valid_i             (1'b0),
      .ks_zeroize_slot_i              ('0),
      .ks_trk_ctr_valid_i             ('1),
      .trk_aes_valid_o                (trk_aes_valid),
      .trk_aes_decrypt_o              (),
      .trk_aes_key_o                  (),
      .trk_aes_data_o                 (),
      .trk_aes_pre_xor_o              (),
      .trk_aes_tag_o                  (trk_aes_tag),
      .aes_trk_post_valid_i           (aes_trk_post_valid),
      .aes_trk_post_tag_i             (aes_trk_post_tag),
      .trk_aes_post_xor_o             (),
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

  cie_aes_side_arb u_side_arb (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .trk_side_valid_i              (trk_side_valid),
      .trk_side_key_i                (trk_side_key),
      .trk_side_data_i               (trk_side_data),
      .trk_side_tag_i                (trk_side_tag),
      .side_trk_valid_o              (side_trk_valid),
      .side_trk_data_o               (side_trk_data),
      .side_trk_tag_o                (side_trk_tag),
      .pkc_aes_side_valid_i          (1'b0),
      .aes_pkc_side_ready_o          (),
      .pkc_aes_side_key_i            ('0),
      .pkc_aes_side_data_i           ('0),
      .pkc_aes_side_final_key_i      (1'b0),
      .pkc_aes_side_tag_i            ('0),
      .aes_pkc_side_valid_o          (),
      .aes_pkc_side_data_o           (),
      .aes_pkc_side_tag_o            (),
      .aes_pkc_side_final_pair_o     (),
      .arb_aes_side_valid_o          (arb_aes_side_valid),
      .arb_aes_side_key_o            (),
      .arb_aes_side_data_o           (),
      .arb_aes_side_final_key_o      (arb_aes_side_final_key),
      .arb_aes_side_tag_o            (arb_aes_side_tag),
      .aes_arb_side_valid_i          (aes_arb_side_valid),
      .aes_arb_side_data_i           (aes_arb_side_data),
      .aes_arb_side_tag_i            (aes_arb_side_tag),
      .aes_arb_side_final_key_valid_i(aes_arb_side_final_key_valid),
      .aes_arb_side_final_key_i      ('0)
  );

  // ---------------------------------------------------------------------------
  // neighbours

  logic mem_legal;

  cie_formal_mem #(
      .LIMIT(LIMIT)
  ) u_mem (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .req_ready_i          (mem_req_ready_i),
      .wbeat_ready_i        (mem_wbeat_ready_i),
      .rbeat_valid_i        (mem_rbeat_valid_i),
      .rbeat_id_i           (mem_rbeat_id_i),
      .rbeat_error_i        (mem_rbeat_error_i),
      .bresp_valid_i        (mem_bresp_valid_i),
      .bresp_id_i           (mem_bresp_id_i),
      .bresp_error_i        (mem_bresp_error_i),
      .trk_mem_req_valid_i  (trk_mem_req_valid),
      .trk_mem_req_i        (trk_mem_req),
      .mem_trk_req_ready_o  (mem_trk_req_ready),
      .trk_mem_wbeat_valid_i(trk_mem_wbeat_valid),
      .mem_trk_wbeat_ready_o(mem_trk_wbeat_ready),
      .mem_trk_rbeat_valid_o(mem_trk_rbeat_valid),
      .mem_trk_rbeat_o      (mem_trk_rbeat),
      .mem_trk_bresp_valid_o(mem_trk_bresp_valid),
      .mem_trk_bresp_o      (mem_trk_bresp),
      .legal_o              (mem_legal)
  );

  // Every cipher and hash result is zero, so the tag of every counter-mode
  // line computes to zero whatever its data and counter.
  cie_formal_aes #(
      .TAG_W     (AES_TAG_W),
      .SIDE_TAG_W(AES_SIDE_TAG_W + 1)
  ) u_aes (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .data_value_i          ('0),
      .side_value_i          ('0),
      .trk_aes_valid_i       (trk_aes_valid),
      .trk_aes_tag_i         (trk_aes_tag),
      .aes_trk_post_valid_o  (aes_trk_post_valid),
      .aes_trk_post_tag_o    (aes_trk_post_tag),
      .aes_trk_valid_o       (aes_trk_valid),
      .aes_trk_data_o        (aes_trk_data),
      .aes_trk_tag_o         (aes_trk_tag),
      .side_valid_i          (arb_aes_side_valid),
      .side_final_key_i      (arb_aes_side_final_key),
      .side_tag_i            (arb_aes_side_tag),
      .side_valid_o          (aes_arb_side_valid),
      .side_data_o           (aes_arb_side_data),
      .side_tag_o            (aes_arb_side_tag),
      .side_final_key_valid_o(aes_arb_side_final_key_valid)
  );

  // region lookup, LOOKUP_STAGES cycles, policy fixed per line
  logic [LOOKUP_STAGES-1:0] lookup_valid_q;
  trk_req_t [LOOKUP_STAGES-1:0] lookup_req_q;
  trk_req_t lookup_in;

  assign lookup_in = '{
          req: fe_lkp_req,
          attr: '{
              policy: policy_e'(line_policy_i[fe_lkp_req.line_addr[1:0]]),
              key_id: '0,
              tree_closed: 1'b0,
              access_fault: access_fault_i
          }
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= '0;
    end else begin
      lookup_valid_q <= {lookup_valid_q[LOOKUP_STAGES-2:0], fe_lkp_req_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    lookup_req_q <= {lookup_req_q[LOOKUP_STAGES-2:0], lookup_in};
  end

  assign lkp_trk_req_valid = lookup_valid_q[LOOKUP_STAGES-1];
  assign lkp_trk_req = lookup_req_q[LOOKUP_STAGES-1];

  // GHASH data port, GHASH_LATENCY cycles, zero hash
  logic [GHASH_LATENCY-1:0] ghash_valid_q;
  logic [GHASH_LATENCY-1:0][GHASH_TAG_W-1:0] ghash_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghash_valid_q <= '0;
    end else begin
      ghash_valid_q <= {ghash_valid_q[GHASH_LATENCY-2:0], trk_ghash_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    ghash_tag_q <= {ghash_tag_q[GHASH_LATENCY-2:0], trk_ghash_req.tag};
  end

  assign ghash_trk_valid  = ghash_valid_q[GHASH_LATENCY-1];
  assign ghash_trk_result = '{side: 1'b0, hash: '0, tag: ghash_tag_q[GHASH_LATENCY-1]};

  // page-key cache and metadata engine lookups, answered freely per entry
  logic [TRACKERS-1:0] pkc_pending_q;
  logic [TRACKERS-1:0] pkc_due;
  logic [TRACKERS-1:0] mde_pending_q;
  logic [TRACKERS-1:0] mde_due;
  logic pkc_ready_due;
  logic mde_ready_due;
  logic incr_ready_due;
  logic tag_ready_due;
  logic [CTR_INCR_LATENCY-1:0] incr_valid_q;
  ctr_incr_answer_t [CTR_INCR_LATENCY-1:0] incr_answer_q;

  assign pkc_trk_answer_valid = pkc_answer_valid_i;
  assign pkc_trk_answer = '{idx: pkc_answer_idx_i, status: pkc_answer_status_i, entry: '0};
  assign mde_trk_answer_valid = mde_answer_valid_i;
  assign mde_trk_answer = '{
          idx: mde_answer_idx_i,
          status: mde_answer_status_i,
          major: major_t'(mde_answer_major_i),
          minor: mde_answer_minor_i,
          tag: data_tag_t'(mde_answer_tag_i)
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkc_pending_q <= '0;
      mde_pending_q <= '0;
      incr_valid_q  <= '0;
    end else begin
      if (pkc_answer_valid_i) begin
        pkc_pending_q[pkc_answer_idx_i] <= 1'b0;
      end
      if (trk_pkc_lookup_valid && pkc_lookup_ready_i) begin
        pkc_pending_q[trk_pkc_lookup.idx] <= 1'b1;
      end
      if (mde_answer_valid_i) begin
        mde_pending_q[mde_answer_idx_i] <= 1'b0;
      end
      if (trk_mde_lookup_valid && mde_lookup_ready_i) begin
        mde_pending_q[trk_mde_lookup.idx] <= 1'b1;
      end
      incr_valid_q <= {incr_valid_q[CTR_INCR_LATENCY-2:0], trk_mde_incr_valid && mde_incr_ready_i};
    end
  end

  // increments answer after exactly CTR_INCR_LATENCY cycles
  always_ff @(posedge clk_i) begin
    incr_answer_q <= {
      incr_answer_q[CTR_INCR_LATENCY-2:0],
      ctr_incr_answer_t
'{idx: trk_mde_incr.idx, status: mde_incr_status_i, major: '0, minor: mde_incr_minor_i}
    };
  end

  assign mde_trk_incr_answer_valid = incr_valid_q[CTR_INCR_LATENCY-1];
  assign mde_trk_incr_answer = incr_answer_q[CTR_INCR_LATENCY-1];

  for (genvar entry = 0; entry < TRACKERS; entry++) begin : gen_entry
    cie_formal_wait #(
        .LIMIT(LIMIT)
    ) u_pkc_wait (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .waiting_i(pkc_pending_q[entry]),
        .served_i (pkc_answer_valid_i && (pkc_answer_idx_i == trk_idx_t'(entry))),
        .due_o    (pkc_due[entry])
    );

    cie_formal_wait #(
        .LIMIT(LIMIT)
    ) u_mde_wait (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .waiting_i(mde_pending_q[entry]),
        .served_i (mde_answer_valid_i && (mde_answer_idx_i == trk_idx_t'(entry))),
        .due_o    (mde_due[entry])
    );
  end

  cie_formal_wait #(
      .LIMIT(LIMIT)
  ) u_pkc_ready_wait (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .waiting_i(trk_pkc_lookup_valid),
      .served_i (pkc_lookup_ready_i),
      .due_o    (pkc_ready_due)
  );

  cie_formal_wait #(
      .LIMIT(LIMIT)
  ) u_mde_ready_wait (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .waiting_i(trk_mde_lookup_valid),
      .served_i (mde_lookup_ready_i),
      .due_o    (mde_ready_due)
  );

  cie_formal_wait #(
      .LIMIT(LIMIT)
  ) u_incr_ready_wait (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .waiting_i(trk_mde_incr_valid),
      .served_i (mde_incr_ready_i),
      .due_o    (incr_ready_due)
  );

  cie_formal_wait #(
      .LIMIT(LIMIT)
  ) u_tag_ready_wait (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .waiting_i(1'b1),
      .served_i (mde_tag_ready_i),
      .due_o    (tag_ready_due)
  );

  // ---------------------------------------------------------------------------
  // properties

  logic llc_legal;
  logic [3:0] bypass_line;

  for (genvar line = 0; line < 4; line++) begin : gen_line
    assign bypass_line[line] = (policy_e'(line_policy_i[line]) == POLICY_BYPASS);
  end

  cie_formal_llc_rules #(
      .LIMIT   (LIMIT),
      .MAX_LEN (MAX_LEN),
      .MAX_OPEN(MAX_OPEN)
  ) u_llc_rules (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .llc_awvalid_i    (llc_awvalid_i),
      .ime_llc_awready_i(ime_llc_awready),
      .llc_awid_i       (llc_awid_i),
      .llc_awaddr_i     (llc_awaddr_i),
      .llc_awlen_i      (llc_awlen_i),
      .llc_awsize_i     (llc_awsize_i),
      .llc_awburst_i    (llc_awburst_i),
      .llc_wvalid_i     (llc_wvalid_i),
      .ime_llc_wready_i (ime_llc_wready),
      .llc_wlast_i      (llc_wlast_i),
      .ime_llc_bvalid_i (ime_llc_bvalid),
      .llc_bready_i     (llc_bready_i),
      .ime_llc_bid_i    (ime_llc_bid),
      .llc_arvalid_i    (llc_arvalid_i),
      .ime_llc_arready_i(ime_llc_arready),
      .llc_arid_i       (llc_arid_i),
      .llc_araddr_i     (llc_araddr_i),
      .llc_arlen_i      (llc_arlen_i),
      .llc_arsize_i     (llc_arsize_i),
      .llc_arburst_i    (llc_arburst_i),
      .ime_llc_rvalid_i (ime_llc_rvalid),
      .llc_rready_i     (llc_rready_i),
      .ime_llc_rid_i    (ime_llc_rid),
      .ime_llc_rlast_i  (ime_llc_rlast),
      .legal_o          (llc_legal)
  );

  cie_formal_llc_props #(
      .BURST_SLOTS   (4),
      .PROGRESS_BOUND(PROGRESS_BOUND)
  ) u_llc_props (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .llc_ime_awvalid_i(llc_awvalid_i),
      .ime_llc_awready_o(ime_llc_awready),
      .llc_ime_awid_i   (llc_awid_i),
      .llc_ime_awaddr_i (llc_awaddr_i),
      .llc_ime_awlen_i  (llc_awlen_i),
      .llc_ime_awsize_i (llc_awsize_i),
      .llc_ime_awburst_i(llc_awburst_i),
      .llc_ime_wvalid_i (llc_wvalid_i),
      .ime_llc_wready_o (ime_llc_wready),
      .llc_ime_wlast_i  (llc_wlast_i),
      .ime_llc_bvalid_o (ime_llc_bvalid),
      .llc_ime_bready_i (llc_bready_i),
      .ime_llc_bid_o    (ime_llc_bid),
      .ime_llc_bresp_o  (ime_llc_bresp),
      .llc_ime_arvalid_i(llc_arvalid_i),
      .ime_llc_arready_o(ime_llc_arready),
      .llc_ime_arid_i   (llc_arid_i),
      .llc_ime_araddr_i (llc_araddr_i),
      .llc_ime_arlen_i  (llc_arlen_i),
      .llc_ime_arsize_i (llc_arsize_i),
      .llc_ime_arburst_i(llc_arburst_i),
      .ime_llc_rvalid_o (ime_llc_rvalid),
      .llc_ime_rready_i (llc_rready_i),
      .ime_llc_rid_o    (ime_llc_rid),
      .ime_llc_rdata_o  (ime_llc_rdata),
      .ime_llc_rresp_o  (ime_llc_rresp),
      .ime_llc_rlast_o  (ime_llc_rlast),
      .data_check_i     (1'b1),
      .bypass_line_i    (bypass_line)
  );

  cie_formal_line_props #(
      .PROGRESS_BOUND(PROGRESS_BOUND),
      .QUIET_BOUND   (QUIET_BOUND),
      .LINE_SLOTS    (TRACKERS)
  ) u_line_props (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .lkp_trk_req_valid_i   (lkp_trk_req_valid),
      .lkp_trk_req_i         (lkp_trk_req),
      .trk_fe_rbeat_valid_o  (trk_fe_rbeat_valid),
      .trk_fe_rbeat_o        (trk_fe_rbeat),
      .fe_trk_rbeat_ready_i  (fe_trk_rbeat_ready),
      .trk_fe_bline_valid_o  (trk_fe_bline_valid),
      .trk_fe_bline_o        (trk_fe_bline),
      .fe_trk_bline_ready_i  (fe_trk_bline_ready),
      .mde_trk_answer_valid_i(mde_trk_answer_valid),
      .mde_trk_answer_i      (mde_trk_answer),
      .trk_mem_req_valid_o   (trk_mem_req_valid),
      .mem_trk_req_ready_i   (mem_trk_req_ready),
      .trk_mem_wbeat_valid_o (trk_mem_wbeat_valid),
      .mem_trk_wbeat_ready_i (mem_trk_wbeat_ready),
      .trk_pkc_lookup_valid_o(trk_pkc_lookup_valid),
      .pkc_trk_lookup_ready_i(pkc_lookup_ready_i),
      .trk_mde_lookup_valid_o(trk_mde_lookup_valid),
      .mde_trk_lookup_ready_i(mde_lookup_ready_i),
      .trk_mde_incr_valid_o  (trk_mde_incr_valid),
      .mde_trk_incr_ready_i  (mde_incr_ready_i),
      .trk_mde_tag_valid_o   (trk_mde_tag_valid),
      .mde_trk_tag_ready_i   (mde_tag_ready_i),
      .trk_aes_valid_o       (trk_aes_valid),
      .trk_side_valid_o      (trk_side_valid),
      .trk_ghash_valid_o     (trk_ghash_valid),
      .tag_check_i           (1'b1),
      .tag_expect_i          ('0)
  );

  // ---------------------------------------------------------------------------
  // assumptions

  logic init_q = 1'b1;
  logic [3:0][1:0] line_policy_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    line_policy_q <= line_policy_i;
  end

  always_comb begin
    assume (rst_ni == !init_q);

    // every line is bypass, XTS or counter mode, fixed for the run
    assume (init_q || (line_policy_i == line_policy_q));
    for (int unsigned line = 0; line < 4; line++) begin
      assume (line_policy_i[line] != POLICY_RESERVED);
    end

    // neighbours answer open requests only, within LIMIT cycles
    assume (mem_legal);
    assume (!pkc_answer_valid_i || (pkc_pending_q[pkc_answer_idx_i]
        && (pkc_answer_status_i != PKC_RESERVED)));
    assume (!(|pkc_due) || (pkc_answer_valid_i && pkc_due[pkc_answer_idx_i]));
    assume (!mde_answer_valid_i || (mde_pending_q[mde_answer_idx_i]
        && (mde_answer_status_i != CTR_KEY_WAIT)));
    assume (!(|mde_due) || (mde_answer_valid_i && mde_due[mde_answer_idx_i]));
    assume ((mde_incr_status_i == CTR_INCR_OK)
        || (INCR_RETRY && (mde_incr_status_i == CTR_INCR_RETRY)));
    assume (!pkc_ready_due || pkc_lookup_ready_i);
    assume (!mde_ready_due || mde_lookup_ready_i);
    assume (!incr_ready_due || mde_incr_ready_i);
    assume (!tag_ready_due || mde_tag_ready_i);

    // the LLC keeps the AXI rules and the limits of the proof
    assume (llc_legal);
  end

endmodule
