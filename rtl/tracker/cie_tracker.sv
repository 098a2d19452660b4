// Transaction tracker

module cie_tracker
  import cie_pkg::*;
  import cie_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // entry reservation for the front end
    output logic     trk_fe_alloc_ready_o,
    output trk_idx_t trk_fe_alloc_idx_o,
    input  logic     fe_trk_alloc_valid_i,

    // attributed line requests
    input logic     lkp_trk_req_valid_i,
    input trk_req_t lkp_trk_req_i,

    // write data from the front end
    input logic       fe_trk_wbeat_valid_i,
    input trk_wbeat_t fe_trk_wbeat_i,

    // read data and write completions to the front end
    output logic       trk_fe_rbeat_valid_o,
    output trk_rbeat_t trk_fe_rbeat_o,
    input  logic       fe_trk_rbeat_ready_i,
    input  logic       fe_trk_rrun_done_i,
    output logic       trk_fe_bline_valid_o,
    output trk_bline_t trk_fe_bline_o,
    input  logic       fe_trk_bline_ready_i,

    // memory port
    output logic       trk_mem_req_valid_o,
    output mem_req_t   trk_mem_req_o,
    input  logic       mem_trk_req_ready_i,
    output logic       trk_mem_wbeat_valid_o,
    output mem_wbeat_t trk_mem_wbeat_o,
    input  logic       mem_trk_wbeat_ready_i,
    input  logic       mem_trk_rbeat_valid_i,
    input  mem_rbeat_t mem_trk_rbeat_i,
    input  logic       mem_trk_bresp_valid_i,
    input  mem_bresp_t mem_trk_bresp_i,

    // page-key cache
    output logic          trk_pkc_lookup_valid_o,
    input  logic          pkc_trk_lookup_ready_i,
    output pkc_lookup_t   trk_pkc_lookup_o,
    input  logic          pkc_trk_answer_valid_i,
    input  pkc_answer_t   pkc_trk_answer_i,
    output logic          trk_pkc_release_valid_o,
    output pkc_idx_t      trk_pkc_release_entry_o,
    output logic          trk_pkc_issue_rd_valid_o,
    output pkc_idx_t      trk_pkc_issue_rd_entry_o,
    input  key256_t       pkc_trk_issue_key_i,
    output logic          trk_pkc_data_rd_valid_o,
    output pkc_idx_t      trk_pkc_data_rd_entry_o,
    input  xts_data_key_t pkc_trk_data_key_i,
    input  ctr_data_key_t pkc_trk_ctr_data_i,

    // metadata engine counters and tags
    output logic                 trk_mde_lookup_valid_o,
    input  logic                 mde_trk_lookup_ready_i,
    output ctr_lookup_t          trk_mde_lookup_o,
    input  logic                 mde_trk_answer_valid_i,
    input  ctr_answer_t          mde_trk_answer_i,
    output logic                 trk_mde_incr_valid_o,
    input  logic                 mde_trk_incr_ready_i,
    output ctr_incr_t            trk_mde_incr_o,
    input  logic                 mde_trk_incr_answer_valid_i,
    input  ctr_incr_answer_t     mde_trk_incr_answer_i,
    output logic                 trk_mde_tag_valid_o,
    input  logic                 mde_trk_tag_ready_i,
    output ctr_tag_write_t       trk_mde_tag_o,
    output logic                 trk_mde_ctr_held_o,
    output logic                 trk_mde_commit_valid_o,
    input  logic                 mde_trk_commit_ready_i,
    output ctr_commit_t          trk_mde_commit_o,
    input  logic                 mde_trk_commit_answer_valid_i,
    input  ctr_commit_answer_t   mde_trk_commit_answer_i,
    output logic                 trk_mde_tag_read_valid_o,
    input  logic                 mde_trk_tag_read_ready_i,
    output ctr_tag_read_t        trk_mde_tag_read_o,
    input  logic                 mde_trk_tag_read_answer_valid_i,
    input  ctr_tag_read_answer_t mde_trk_tag_read_answer_i,
    output logic                 trk_regs_reenc_commit_o,
    output logic                 trk_regs_reenc_done_o,

    // GHASH data port
    output logic          trk_ghash_valid_o,
    output ghash_req_t    trk_ghash_req_o,
    input  logic          ghash_trk_valid_i,
    input  ghash_result_t ghash_trk_result_i,

    // fault log and traffic counters
    output logic         trk_fault_valid_o,
    output fault_event_t trk_fault_o,
    output logic         trk_cnt_read_valid_o,
    output run_event_t   trk_cnt_read_o,
    output logic         trk_cnt_write_valid_o,
    output run_event_t   trk_cnt_write_o,

    // zeroize broadcast
    input logic                ks_zeroize_valid_i,
    input slot_t               ks_zeroize_slot_i,
    input logic  [KEY_IDS-1:0] ks_trk_ctr_valid_i,

    // AES data lanes
    output logic                    trk_aes_valid_o,
    output logic                    trk_aes_decrypt_o,
    output key256_t                 trk_aes_key_o,
    output block_t  [AES_LANES-1:0] trk_aes_data_o,
    output block_t  [AES_LANES-1:0] trk_aes_pre_xor_o,
    output logic    [AES_TAG_W-1:0] trk_aes_tag_o,
    input  logic                    aes_trk_post_valid_i,
    input  logic    [AES_TAG_W-1:0] aes_trk_post_tag_i,
    output block_t  [AES_LANES-1:0] trk_aes_post_xor_o,
    input  logic                    aes_trk_valid_i,
    input  block_t  [AES_LANES-1:0] aes_trk_data_i,
    input  logic    [AES_TAG_W-1:0] aes_trk_tag_i,

    // AES side lane through the side arbiter
    output logic                         trk_side_valid_o,
    output key256_t                      trk_side_key_o,
    output block_t                       trk_side_data_o,
    output logic    [AES_SIDE_TAG_W-1:0] trk_side_tag_o,
    input  logic                         side_trk_valid_i,
    input  block_t                       side_trk_data_i,
    input  logic    [AES_SIDE_TAG_W-1:0] side_trk_tag_i
);

  logic reserve;
  trk_vec_t entry_free;
  entry_ctl_t [TRACKERS-1:0] entry_ctl;
  entry_info_t [TRACKERS-1:0] entry_info;
  logic wdata_done;

  trk_vec_t mem_ready;
  trk_vec_t write_vec;
  trk_vec_t mem_req;
  trk_vec_t mem_pick;
  logic mem_take;
  trk_vec_t mem_grant;
  logic mem_grant_valid;
  trk_idx_t mem_grant_idx;
  logic mem_issue_en;
  logic mem_grant_write;
  line_addr_t mem_grant_line;
  logic mem_req_valid_q;
  mem_req_t mem_req_q;

  trk_vec_t mem_write;
  logic mem_grant_xts;

  logic write_queue_in_ready;
  logic write_queue_out_valid;
  logic write_queue_out_ready;
  logic [TRK_IDX_W+1:0] write_queue_out;
  logic wstream_enable;
  logic wstream_rd_en;
  buf_addr_t wstream_rd_addr;
  logic [DATA_W+STRB_W-1:0] wstream_rd_data;
  logic wline_xts_q;
  logic wread_xts_q;
  trk_idx_t wstream_line_idx;
  beat_idx_t wstream_line_beat;
  logic wstream_beat_ready;
  logic wstream_beat_land;

  logic in_buf_rd_en;
  buf_addr_t in_buf_rd_addr;
  logic [DATA_W+STRB_W-1:0] in_buf_rd_data;
  logic [DATA_W+STRB_W-1:0] mem_wbeat_word;
  logic wbeat_partial;

  logic mem_rbeat;
  trk_idx_t mem_rbeat_idx;
  logic raw_beat;
  trk_idx_t raw_beat_idx;
  logic mem_bresp;
  trk_idx_t mem_bresp_idx;
  trk_vec_t bresp_entry_q;
  trk_vec_t bresp_entry_d;
  logic bresp_error_q;
  logic side_done_q;
  trk_idx_t side_done_idx_q;
  data_tag_t side_j0_q;

  trk_vec_t lookup_cand;
  trk_vec_t lookup_grant;
  logic lookup_grant_valid;
  trk_idx_t lookup_grant_idx;
  key_id_t lookup_grant_key_id;
  logic lookup_grant_insert;
  major_t guess_major;
  logic lookup_issue_en;
  logic lookup_valid_q;
  pkc_lookup_t lookup_q;
  trk_vec_t unpin_cand;
  trk_vec_t unpin_pick;
  trk_idx_t unpin_idx;
  trk_vec_t unpin_grant;
  logic unpin_grant_valid;
  logic release_valid_q;
  pkc_idx_t release_entry_q;
  logic [PKC_IDX_W-1:0] unpin_entry;

  trk_vec_t tweak_cand;
  logic answer_ready;
  trk_vec_t tweak_grant;
  logic tweak_done;
  trk_idx_t tweak_done_idx;
  trk_vec_t enc_cand;
  trk_vec_t enc_grant;
  logic op_last;
  trk_idx_t op_last_idx;
  logic op_last_encrypt;
  logic near;
  trk_idx_t near_idx;
  logic enc_in_rd_en;
  buf_addr_t enc_in_rd_addr;
  logic merge_rd_en;
  buf_addr_t merge_rd_addr;
  land_t aes_land;
  data_t aes_land_data;
  land_t direct_land;
  data_t direct_land_data;
  land_t land;
  land_count_t [TRACKERS-1:0] land_count;
  logic skid_push;
  logic skid_ready;
  logic [$clog2(SKID_DEPTH+1)-1:0] skid_count;

  logic out_buf_wr_en;
  buf_addr_t out_buf_wr_addr;
  data_t out_buf_wr_data;
  logic out_buf_rd_en;
  buf_addr_t out_buf_rd_addr;
  data_t out_buf_rd_data;

  trk_vec_t rresp_cand;
  trk_vec_t rresp_early;
  trk_vec_t rresp_req;
  trk_vec_t rresp_grant;
  logic rresp_grant_valid;
  trk_idx_t rresp_grant_idx;
  logic rresp_start_ready;
  logic rresp_enable;
  logic rresp_rd_en;
  buf_addr_t rresp_rd_addr;
  rresp_side_t rresp_line_side;
  logic rresp_line_blank;
  logic rresp_done;
  trk_idx_t rresp_done_idx;
  rresp_side_t rresp_out_side;
  logic rrun_push;
  run_event_t rrun_event;
  logic rrun_queue_in_ready;
  logic rrun_queue_out_valid;
  logic rresp_out_valid;
  logic rresp_out_ready;
  data_t rresp_out_data;
  logic rresp_out_decided;
  logic rresp_out_failed;
  logic rresp_out_done;
  trk_idx_t rresp_line_idx;
  beat_idx_t rresp_line_beat;
  logic rresp_beat_ready;
  logic rresp_beat_land;

  trk_vec_t bresp_cand;
  logic bresp_pick_valid;
  trk_vec_t bresp_pick;
  trk_idx_t bresp_idx;
  trk_vec_t bresp_grant;
  logic bresp_grant_valid;
  logic bline_in_ready;
  bline_event_t bresp_grant_line;
  bline_event_t bline_out;

  trk_vec_t ctr_cand;
  trk_vec_t ctr_grant;
  logic ctr_grant_valid;
  trk_idx_t ctr_grant_idx;
  logic ctr_issue_en;
  trk_vec_t ctr_write_cand;
  trk_vec_t ctr_read_cand;
  trk_vec_t ctr_req;
  logic read_turn;
  logic [READ_LOOKUP_TURN_W-1:0] read_wait_q;
  logic ctr_valid_q;
  ctr_lookup_t ctr_q;
  trk_vec_t incr_cand;
  trk_vec_t incr_grant;
  logic incr_grant_valid;
  trk_idx_t incr_grant_idx;
  logic incr_issue_en;
  logic incr_valid_q;
  ctr_incr_t incr_q;
  trk_vec_t tag_cand;
  trk_vec_t tag_grant;
  logic tag_grant_valid;
  trk_idx_t tag_grant_idx;
  trk_vec_t tag_owner_q;
  trk_vec_t tag_taken_q;
  logic tag_issue_en;
  logic tag_valid_q;
  ctr_tag_write_t tag_q;
  data_tag_t [TRACKERS-1:0] residual;
  trk_vec_t check_pass;
  trk_vec_t fault_cand;
  trk_vec_t fault_pick;
  trk_vec_t fault_grant;
  logic fault_grant_valid;
  trk_idx_t fault_grant_idx;
  logic fault_valid_q;
  fault_event_t fault_q;
  logic ctr_held;

  logic ks_land;
  trk_idx_t ks_land_idx;
  beat_idx_t ks_land_beat;
  data_t ks_land_data;
  logic post_rd_en;
  buf_addr_t post_rd_addr;
  trk_idx_t post_idx;
  logic post_merge;
  logic ks_buf_rd_en;
  buf_addr_t ks_buf_rd_addr;
  data_t ks_buf_rd_data;
  logic rresp_rd_ctr;
  logic rresp_ks_q;
  data_t rresp_rd_data;
  logic hash_result;

  logic xts_aes_valid;
  logic xts_aes_decrypt;
  key256_t xts_aes_key;
  block_t [AES_LANES-1:0] xts_aes_data;
  block_t [AES_LANES-1:0] xts_aes_pre_xor;
  logic [AES_TAG_W-1:0] xts_aes_tag;
  logic xts_ghash_valid;
  ghash_req_t xts_ghash_req;
  logic xts_lanes_next;
  logic xts_ghash_next;
  logic xts_data_rd_valid;
  pkc_idx_t xts_data_rd_entry;
  logic xts_issue_rd_valid;
  pkc_idx_t xts_issue_rd_entry;
  logic wline_reenc_q;
  logic wread_reenc_q;

  logic reenc_idle;
  logic reenc_committing;
  trk_idx_t reenc_trigger;
  trk_vec_t reenc_hold;
  logic reenc_commit;
  logic reenc_fail;
  logic reenc_overflow;
  logic reenc_data_rd_valid;
  logic reenc_data_rd_grant;
  pkc_idx_t reenc_data_rd_entry;
  logic reenc_release_valid;
  logic reenc_release_grant;
  pkc_idx_t reenc_release_entry;
  logic reenc_lookup_valid;
  logic reenc_lookup_grant;
  pkc_lookup_t reenc_lookup;
  logic reenc_tag_valid;
  logic reenc_tag_grant;
  ctr_tag_write_t reenc_tag;
  logic reenc_mem_valid;
  logic reenc_mem_grant;
  mem_req_t reenc_mem_req;
  logic reenc_rbeat;
  logic reenc_bresp;
  logic reenc_wdata_rd_en;
  data_t reenc_wdata;
  logic reenc_lanes_valid;
  logic reenc_lanes_grant;
  logic reenc_aes_valid;
  key256_t reenc_aes_key;
  block_t [AES_LANES-1:0] reenc_aes_data;
  logic [AES_TAG_W-1:0] reenc_aes_tag;
  logic reenc_ghash_want;
  logic reenc_ghash_grant;
  logic reenc_ghash_valid;
  ghash_req_t reenc_ghash_req;
  logic reenc_fault_valid;
  logic reenc_fault_grant;
  fault_event_t reenc_fault;
  logic reenc_crypto_turn;
  logic reenc_mem_turn;

  // entry reservation
  cie_tracker_alloc u_alloc (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .trk_fe_alloc_ready_o(trk_fe_alloc_ready_o),
      .trk_fe_alloc_idx_o  (trk_fe_alloc_idx_o),
      .fe_trk_alloc_valid_i(fe_trk_alloc_valid_i),
      .entry_free_i        (entry_free),
      .reserve_o           (reserve)
  );

  // entry table
  cie_tracker_entries u_entries (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .reserve_i           (reserve),
      .reserve_idx_i       (trk_fe_alloc_idx_o),
      .insert_i            (lkp_trk_req_valid_i),
      .insert_req_i        (lkp_trk_req_i),
      .wdata_done_i        (wdata_done),
      .wdata_done_idx_i    (fe_trk_wbeat_i.idx),
      .wbeat_i             (fe_trk_wbeat_valid_i),
      .wbeat_idx_i         (fe_trk_wbeat_i.idx),
      .wbeat_partial_i     (wbeat_partial),
      .mem_grant_i         (mem_grant),
      .mem_rbeat_i         (mem_rbeat),
      .mem_rbeat_idx_i     (mem_rbeat_idx),
      .mem_rbeat_last_i    (mem_trk_rbeat_i.beat == beat_idx_t'(BEATS - 1)),
      .mem_rbeat_error_i   (mem_trk_rbeat_i.error),
      .raw_beat_i          (raw_beat),
      .raw_beat_idx_i      (raw_beat_idx),
      .land_i              (land),
      .mem_bresp_sel_i     (bresp_entry_q),
      .mem_bresp_error_i   (bresp_error_q),
      .mem_bresp_next_i    (bresp_entry_d),
      .lookup_grant_i      (lookup_grant),
      .answer_i            (pkc_trk_answer_valid_i),
      .answer_data_i       (pkc_trk_answer_i),
      .unpin_grant_i       (unpin_grant),
      .zeroize_i           (ks_zeroize_valid_i),
      .zeroize_slot_i      (ks_zeroize_slot_i),
      .key_ctr_valid_i     (ks_trk_ctr_valid_i),
      .tweak_grant_i       (tweak_grant),
      .tweak_done_i        (side_done_q),
      .tweak_done_idx_i    (side_done_idx_q),
      .enc_grant_i         (enc_grant),
      .op_last_i           (op_last),
      .op_last_idx_i       (op_last_idx),
      .op_last_encrypt_i   (op_last_encrypt),
      .near_i              (near),
      .near_idx_i          (near_idx),
      .ctr_grant_i         (ctr_grant),
      .ctr_answer_i        (mde_trk_answer_valid_i),
      .ctr_answer_data_i   (mde_trk_answer_i),
      .incr_grant_i        (incr_grant),
      .incr_answer_i       (mde_trk_incr_answer_valid_i),
      .incr_answer_data_i  (mde_trk_incr_answer_i),
      .tag_grant_i         (tag_grant),
      .tag_taken_i         (tag_taken_q),
      .fault_grant_i       (fault_grant),
      .ks_land_i           (ks_land),
      .ks_land_idx_i       (ks_land_idx),
      .ks_land_last_i      (ks_land_beat == beat_idx_t'(BEATS - 1)),
      .j0_i                (side_done_q),
      .j0_idx_i            (side_done_idx_q),
      .j0_value_i          (side_j0_q),
      .hash_i              (hash_result),
      .hash_idx_i          (trk_idx_t'(ghash_trk_result_i.tag)),
      .hash_value_i        (ghash_trk_result_i.hash[127-:TAG_HALF]),
      .reenc_idle_i        (reenc_idle),
      .reenc_committing_i  (reenc_committing),
      .reenc_trigger_i     (reenc_trigger),
      .reenc_hold_i        (reenc_hold),
      .reenc_commit_i      (reenc_commit),
      .reenc_fail_i        (reenc_fail),
      .rresp_grant_i       (rresp_grant),
      .rresp_done_i        (rresp_done),
      .rresp_done_idx_i    (rresp_done_idx),
      .rresp_out_done_i    (rresp_out_done),
      .rresp_out_done_idx_i(rresp_out_side.idx),
      .bresp_grant_i       (bresp_grant),
      .mem_ready_o         (mem_ready),
      .mem_write_o         (mem_write),
      .lookup_cand_o       (lookup_cand),
      .unpin_cand_o        (unpin_cand),
      .tweak_cand_o        (tweak_cand),
      .enc_cand_o          (enc_cand),
      .rresp_cand_o        (rresp_cand),
      .rresp_early_o       (rresp_early),
      .bresp_cand_o        (bresp_cand),
      .ctr_cand_o          (ctr_cand),
      .incr_cand_o         (incr_cand),
      .tag_cand_o          (tag_cand),
      .fault_cand_o        (fault_cand),
      .residual_o          (residual),
      .check_pass_o        (check_pass),
      .ctr_held_o          (ctr_held),
      .guess_major_o       (guess_major),
      .entry_free_o        (entry_free),
      .entry_ctl_o         (entry_ctl),
      .entry_info_o        (entry_info),
      .land_count_o        (land_count)
  );

  // write data into the input buffer
  assign wdata_done = fe_trk_wbeat_valid_i && (fe_trk_wbeat_i.beat == beat_idx_t'(BEATS - 1));
  assign wbeat_partial = (fe_trk_wbeat_i.strb != '1);

  // Encrypted writes read this port into the AES data lanes and send the
  // ciphertext from the output buffer, so each buffer is still read once per line.
  // Counter-mode writes read their plaintext at post time, ahead of both.
  assign in_buf_rd_en = post_rd_en || enc_in_rd_en || (wstream_rd_en && !wline_xts_q && !wline_reenc_q);
  always_comb begin
    if (post_rd_en) begin
      in_buf_rd_addr = post_rd_addr;
    end else if (enc_in_rd_en) begin
      in_buf_rd_addr = enc_in_rd_addr;
    end else begin
      in_buf_rd_addr = wstream_rd_addr;
    end
  end

  cie_ram_1r1w #(
      .WIDTH(DATA_W + STRB_W),
      .DEPTH(BUF_DEPTH)
  ) u_in_buf (
      .clk_i    (clk_i),
      .wr_en_i  (fe_trk_wbeat_valid_i),
      .wr_addr_i(buf_addr(fe_trk_wbeat_i.idx, fe_trk_wbeat_i.beat)),
      .wr_data_i({fe_trk_wbeat_i.data, fe_trk_wbeat_i.strb}),
      .rd_en_i  (in_buf_rd_en),
      .rd_addr_i(in_buf_rd_addr),
      .rd_data_o(in_buf_rd_data)
  );

  // Pick one memory access per cycle. The entries stand aside while the
  // job has its turn.
  assign write_vec = mem_write;
  assign mem_req = reenc_mem_turn ? '0 : (mem_ready & ~(write_queue_in_ready ? '0 : write_vec));
  assign mem_issue_en = !mem_req_valid_q || mem_trk_req_ready_i;

  // Pick an entry a cycle ahead and read its fields through the held index,
  // so that the memory port's ready never reaches the pick.
  cie_tracker_pick u_mem_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (mem_req),
      .take_i     (mem_issue_en),
      .valid_o    (mem_grant_valid),
      .grant_o    (mem_pick),
      .grant_idx_o(mem_grant_idx)
  );

  assign mem_take = mem_issue_en && mem_grant_valid;
  assign mem_grant = mem_take ? mem_pick : '0;

  // XTS and counter-mode writes both send ciphertext from the output buffer
  assign mem_grant_write = mem_write[mem_grant_idx];
  assign mem_grant_xts = entry_ctl[mem_grant_idx].xts || entry_ctl[mem_grant_idx].ctr;
  assign mem_grant_line = entry_info[mem_grant_idx].line_addr;

  // the job takes the memory request register when no entry wants it
  assign reenc_mem_grant = reenc_mem_valid && mem_issue_en && !mem_grant_valid &&
                           (!reenc_mem_req.write || write_queue_in_ready);

  // hold the request until the memory port takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_req_valid_q <= 1'b0;
    end else if (mem_issue_en) begin
      mem_req_valid_q <= mem_grant_valid || reenc_mem_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_take) begin
      mem_req_q.id <= {MEM_CLASS_DATA, MEM_ID_INDEX_W'(mem_grant_idx)};
      mem_req_q.line_addr <= mem_grant_line;
      mem_req_q.write <= mem_grant_write;
    end else if (reenc_mem_grant) begin
      mem_req_q <= reenc_mem_req;
    end
  end

  assign trk_mem_req_valid_o = mem_req_valid_q;
  assign trk_mem_req_o = mem_req_q;

  // queue written lines for their memory beats, in request order
  // The fill level is not needed because writes are granted only on in_ready.
  /* verilator lint_off PINCONNECTEMPTY */
  cie_fifo #(
      .WIDTH(TRK_IDX_W + 2),
      .DEPTH(WRITE_QUEUE_DEPTH)
  ) u_write_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i((mem_take && mem_grant_write) || (reenc_mem_grant && reenc_mem_req.write)),
      .in_ready_o(write_queue_in_ready),
      .in_data_i  (mem_grant_valid ? {1'b0, mem_grant_xts, mem_grant_idx} :
                                     {1'b1, 1'b0, trk_idx_t'(reenc_mem_req.id[MEM_ID_INDEX_W-1:0])}),
      .out_valid_o(write_queue_out_valid),
      .out_ready_i(write_queue_out_ready),
      .out_data_o(write_queue_out),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // track the buffer that holds the streamed line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wline_xts_q   <= 1'b0;
      wread_xts_q   <= 1'b0;
      wline_reenc_q <= 1'b0;
      wread_reenc_q <= 1'b0;
    end else begin
      if (write_queue_out_valid && write_queue_out_ready) begin
        wline_xts_q   <= write_queue_out[TRK_IDX_W];
        wline_reenc_q <= write_queue_out[TRK_IDX_W+1];
      end
      wread_xts_q   <= wline_xts_q;
      wread_reenc_q <= wline_reenc_q;
    end
  end

  // XTS lines send their ciphertext with every strobe set, each beat as it
  // lands or from the output buffer once it has landed
  assign wstream_enable = wline_xts_q ? (!post_merge && !merge_rd_en) :
                                        (!post_rd_en && !enc_in_rd_en);
  assign wstream_beat_ready = !wline_xts_q ||
      (land_count[wstream_line_idx] > land_count_t'(wstream_line_beat));
  assign wstream_beat_land = wline_xts_q && land.valid && land.encrypt &&
                             (land.idx == wstream_line_idx) && (land.beat == wstream_line_beat);
  always_comb begin
    if (wread_reenc_q) begin
      wstream_rd_data = {reenc_wdata, {STRB_W{1'b1}}};
    end else if (wread_xts_q) begin
      wstream_rd_data = {out_buf_rd_data, {STRB_W{1'b1}}};
    end else begin
      wstream_rd_data = in_buf_rd_data;
    end
  end

  // stream memory write beats from the line buffers
  // Memory beats carry no sideband and need no completion event, so those outputs stay open.
  /* verilator lint_off PINCONNECTEMPTY */
  cie_tracker_stream #(
      .WIDTH (DATA_W + STRB_W),
      .SIDE_W(1)
  ) u_wbeat_stream (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(write_queue_out_valid),
      .start_ready_o(write_queue_out_ready),
      .start_idx_i  (write_queue_out[TRK_IDX_W-1:0]),
      .line_idx_o   (wstream_line_idx),
      .line_blank_i (1'b0),
      .line_side_i  (1'b0),
      .line_beat_o  (wstream_line_beat),
      .beat_ready_i (wstream_beat_ready),
      .beat_land_i  (wstream_beat_land),
      .land_data_i  ({out_buf_wr_data, {STRB_W{1'b1}}}),
      .enable_i     (wstream_enable),
      .buf_rd_en_o  (wstream_rd_en),
      .buf_rd_addr_o(wstream_rd_addr),
      .buf_rd_data_i(wstream_rd_data),
      .done_o       (),
      .done_idx_o   (),
      .out_valid_o  (trk_mem_wbeat_valid_o),
      .out_ready_i  (mem_trk_wbeat_ready_i),
      .out_data_o   (mem_wbeat_word),
      .out_beat_o   (),
      .out_side_o   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign trk_mem_wbeat_o.data = mem_wbeat_word[STRB_W+:DATA_W];
  assign trk_mem_wbeat_o.strb = mem_wbeat_word[STRB_W-1:0];

  // route memory returns to their entries
  assign mem_rbeat = mem_trk_rbeat_valid_i && (mem_trk_rbeat_i.id[MEM_ID_W-1-:2] == MEM_CLASS_DATA);
  assign mem_rbeat_idx = trk_idx_t'(mem_trk_rbeat_i.id[MEM_ID_INDEX_W-1:0]);
  assign mem_bresp = mem_trk_bresp_valid_i && (mem_trk_bresp_i.id[MEM_ID_W-1-:2] == MEM_CLASS_DATA);
  assign mem_bresp_idx = trk_idx_t'(mem_trk_bresp_i.id[MEM_ID_INDEX_W-1:0]);

  // Register the decoded B entry, so that the entries take their B from flops.
  // The write response pick sees the B a cycle earlier, so that its
  // registered grant is ready in the cycle the entry takes the B.
  assign bresp_entry_d = mem_bresp ? decode(mem_bresp_idx) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bresp_entry_q <= '0;
    end else begin
      bresp_entry_q <= bresp_entry_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_bresp) begin
      bresp_error_q <= mem_trk_bresp_i.error;
    end
  end

  // send key lookups, one per cycle, the job's in a cycle no entry sends one
  assign lookup_issue_en = !lookup_valid_q || pkc_trk_lookup_ready_i;
  assign reenc_lookup_grant = reenc_lookup_valid && lookup_issue_en && !lookup_grant_valid;

  cie_tracker_arbiter u_lookup_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (lookup_cand),
      .enable_i     (lookup_issue_en),
      .grant_o      (lookup_grant),
      .grant_valid_o(lookup_grant_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
    end else if (lookup_issue_en) begin
      lookup_valid_q <= lookup_grant_valid || reenc_lookup_grant;
    end
  end

  // An entry inserted in this cycle looks up its key straight from the
  // request. XTS entries do that, and so do counter-mode writes that guess
  // their major, while other counter-mode entries wait for their counter.
  assign lookup_grant_idx = encode(lookup_grant);
  assign lookup_grant_insert = lkp_trk_req_valid_i && (lkp_trk_req_i.req.idx == lookup_grant_idx);
  assign lookup_grant_key_id = lookup_grant_insert ? lkp_trk_req_i.attr.key_id :
      entry_info[lookup_grant_idx].key_id;

  always_ff @(posedge clk_i) begin
    if (lookup_issue_en && lookup_grant_valid) begin
      lookup_q.idx <= lookup_grant_idx;
      lookup_q.key_id <= lookup_grant_key_id;
      if (lookup_grant_insert) begin
        lookup_q.ctr   <= (lkp_trk_req_i.attr.policy == POLICY_CTR);
        lookup_q.page  <= page_addr_t'(lkp_trk_req_i.req.line_addr >> LINE_INDEX_W);
        lookup_q.major <= guess_major;
      end else begin
        lookup_q.ctr   <= entry_ctl[lookup_grant_idx].ctr;
        lookup_q.page  <= page_addr_t'(entry_info[lookup_grant_idx].line_addr >> LINE_INDEX_W);
        lookup_q.major <= entry_info[lookup_grant_idx].major;
      end
    end else if (reenc_lookup_grant) begin
      lookup_q <= reenc_lookup;
    end
  end

  assign trk_pkc_lookup_valid_o = lookup_valid_q;
  assign trk_pkc_lookup_o = lookup_q;

  // release pins, one per cycle
  cie_tracker_pick u_unpin_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (unpin_cand),
      .take_i     (1'b1),
      .valid_o    (unpin_grant_valid),
      .grant_o    (unpin_pick),
      .grant_idx_o(unpin_idx)
  );

  assign unpin_grant = unpin_grant_valid ? unpin_pick : '0;
  assign unpin_entry = entry_info[unpin_idx].pkc_entry;

  assign reenc_release_grant = reenc_release_valid && !unpin_grant_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= unpin_grant_valid || reenc_release_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (unpin_grant_valid) begin
      release_entry_q <= unpin_entry;
    end else if (reenc_release_grant) begin
      release_entry_q <= reenc_release_entry;
    end
  end

  assign trk_pkc_release_valid_o = release_valid_q;
  assign trk_pkc_release_entry_o = release_entry_q;

  // tweaks, data lanes and the landing of read beats
  assign answer_ready = (pkc_trk_answer_i.status == PKC_READY);

  cie_tracker_xts u_xts (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .entry_ctl_i             (entry_ctl),
      .entry_info_i            (entry_info),
      .answer_valid_i          (pkc_trk_answer_valid_i),
      .answer_ready_i          (answer_ready),
      .answer_idx_i            (pkc_trk_answer_i.idx),
      .answer_entry_i          (pkc_trk_answer_i.entry),
      .tweak_cand_i            (tweak_cand),
      .tweak_grant_o           (tweak_grant),
      .tweak_done_o            (tweak_done),
      .tweak_done_idx_o        (tweak_done_idx),
      .enc_cand_i              (enc_cand),
      .enc_grant_o             (enc_grant),
      .enc_hold_i              (reenc_crypto_turn),
      .op_last_o               (op_last),
      .op_last_idx_o           (op_last_idx),
      .op_last_encrypt_o       (op_last_encrypt),
      .near_o                  (near),
      .near_idx_o              (near_idx),
      .mem_rbeat_i             (mem_rbeat),
      .mem_rbeat_idx_i         (mem_rbeat_idx),
      .mem_rbeat_beat_i        (mem_trk_rbeat_i.beat),
      .mem_rbeat_data_i        (mem_trk_rbeat_i.data),
      .mem_rbeat_error_i       (mem_trk_rbeat_i.error),
      .raw_beat_o              (raw_beat),
      .raw_beat_idx_o          (raw_beat_idx),
      .in_rd_en_o              (enc_in_rd_en),
      .in_rd_addr_o            (enc_in_rd_addr),
      .in_rd_data_i            (in_buf_rd_data),
      .merge_rd_en_o           (merge_rd_en),
      .merge_rd_addr_o         (merge_rd_addr),
      .out_rd_data_i           (out_buf_rd_data),
      .land_o                  (aes_land),
      .land_data_o             (aes_land_data),
      .direct_o                (direct_land),
      .direct_data_o           (direct_land_data),
      .trk_pkc_issue_rd_valid_o(xts_issue_rd_valid),
      .trk_pkc_issue_rd_entry_o(xts_issue_rd_entry),
      .pkc_trk_issue_key_i     (pkc_trk_issue_key_i),
      .trk_pkc_data_rd_valid_o (xts_data_rd_valid),
      .trk_pkc_data_rd_entry_o (xts_data_rd_entry),
      .pkc_trk_data_key_i      (pkc_trk_data_key_i),
      .pkc_trk_ctr_data_i      (pkc_trk_ctr_data_i),
      .ks_land_o               (ks_land),
      .ks_land_idx_o           (ks_land_idx),
      .ks_land_beat_o          (ks_land_beat),
      .ks_land_data_o          (ks_land_data),
      .post_rd_en_o            (post_rd_en),
      .post_rd_addr_o          (post_rd_addr),
      .ks_rd_data_i            (ks_buf_rd_data),
      .trk_ghash_valid_o       (xts_ghash_valid),
      .trk_ghash_req_o         (xts_ghash_req),
      .lanes_next_o            (xts_lanes_next),
      .ghash_next_o            (xts_ghash_next),
      .trk_aes_valid_o         (xts_aes_valid),
      .trk_aes_decrypt_o       (xts_aes_decrypt),
      .trk_aes_key_o           (xts_aes_key),
      .trk_aes_data_o          (xts_aes_data),
      .trk_aes_pre_xor_o       (xts_aes_pre_xor),
      .trk_aes_tag_o           (xts_aes_tag),
      .aes_trk_post_valid_i    (aes_trk_post_valid_i),
      .aes_trk_post_tag_i      (aes_trk_post_tag_i),
      .trk_aes_post_xor_o      (trk_aes_post_xor_o),
      .aes_trk_valid_i         (aes_trk_valid_i),
      .aes_trk_data_i          (aes_trk_data_i),
      .aes_trk_tag_i           (aes_trk_tag_i),
      .trk_side_valid_o        (trk_side_valid_o),
      .trk_side_key_o          (trk_side_key_o),
      .trk_side_data_o         (trk_side_data_o),
      .trk_side_tag_o          (trk_side_tag_o),
      .side_trk_valid_i        (side_trk_valid_i),
      .side_trk_data_i         (side_trk_data_i),
      .side_trk_tag_i          (side_trk_tag_i)
  );

  // Register side-lane results before they reach the entries. The tweak
  // buffers take the tweak a cycle earlier, so it is stored before its flag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_done_q <= 1'b0;
    end else begin
      side_done_q <= tweak_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tweak_done) begin
      side_done_idx_q <= tweak_done_idx;
      side_j0_q <= side_trk_data_i[127-:TAG_HALF];
    end
  end

  // land lane results and direct beats through one write port
  cie_tracker_land u_land (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .aes_land_i   (aes_land),
      .aes_data_i   (aes_land_data),
      .direct_land_i(direct_land),
      .direct_data_i(direct_land_data),
      .buf_wr_en_o  (out_buf_wr_en),
      .buf_wr_addr_o(out_buf_wr_addr),
      .buf_wr_data_o(out_buf_wr_data),
      .land_o       (land),
      .skid_push_o  (skid_push),
      .skid_ready_o (skid_ready),
      .skid_count_o (skid_count)
  );

  // Share the read port: counter-mode post reads, merge reads, then XTS and
  // counter-mode memory writes, then responses. A post read takes the port
  // only for a partial write that merges into an old line, because a whole
  // write replaces every byte.
  assign post_idx = trk_idx_t'(post_rd_addr >> BEAT_SHIFT);
  assign post_merge = post_rd_en && entry_ctl[post_idx].partial && !entry_ctl[post_idx].ctr_zero;
  assign rresp_enable = !post_merge && !merge_rd_en && !(wstream_rd_en && wline_xts_q);
  assign out_buf_rd_en = post_merge || merge_rd_en || (wstream_rd_en && wline_xts_q) || rresp_rd_en;
  always_comb begin
    if (post_merge) begin
      out_buf_rd_addr = post_rd_addr;
    end else if (merge_rd_en) begin
      out_buf_rd_addr = merge_rd_addr;
    end else if (wstream_rd_en && wline_xts_q) begin
      out_buf_rd_addr = wstream_rd_addr;
    end else begin
      out_buf_rd_addr = rresp_rd_addr;
    end
  end

  cie_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(BUF_DEPTH)
  ) u_out_buf (
      .clk_i    (clk_i),
      .wr_en_i  (out_buf_wr_en),
      .wr_addr_i(out_buf_wr_addr),
      .wr_data_i(out_buf_wr_data),
      .rd_en_i  (out_buf_rd_en),
      .rd_addr_i(out_buf_rd_addr),
      .rd_data_o(out_buf_rd_data)
  );

  // Keystream of counter-mode reads, and of the read half of partial writes.
  // Responses XOR it into the ciphertext, and write merges read it at post time.
  assign rresp_rd_ctr   = entry_ctl[rresp_line_idx].ctr;
  assign ks_buf_rd_en   = post_merge || (rresp_rd_en && rresp_rd_ctr);
  assign ks_buf_rd_addr = post_merge ? post_rd_addr : rresp_rd_addr;

  cie_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(BUF_DEPTH)
  ) u_ks_buf (
      .clk_i    (clk_i),
      .wr_en_i  (ks_land),
      .wr_addr_i(buf_addr(ks_land_idx, ks_land_beat)),
      .wr_data_i(ks_land_data),
      .rd_en_i  (ks_buf_rd_en),
      .rd_addr_i(ks_buf_rd_addr),
      .rd_data_o(ks_buf_rd_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rresp_ks_q <= 1'b0;
    end else begin
      rresp_ks_q <= rresp_rd_en && rresp_rd_ctr;
    end
  end

  assign rresp_rd_data = rresp_ks_q ? (out_buf_rd_data ^ ks_buf_rd_data) : out_buf_rd_data;

  // pick the next read line to answer, landed lines first
  assign rresp_req = (rresp_cand != '0) ? rresp_cand : rresp_early;

  cie_tracker_arbiter u_rresp_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (rresp_req),
      .enable_i     (rresp_start_ready),
      .grant_o      (rresp_grant),
      .grant_valid_o(rresp_grant_valid)
  );

  assign rresp_grant_idx = encode(rresp_grant);

  // The stream reads the side fields of its line from the entry, a cycle after
  // the grant, so that no field mux follows the pick. The entry latches gated
  // at the grant, and its error only matters once the line is gated.
  always_comb begin
    rresp_line_side.id = entry_info[rresp_line_idx].id;
    rresp_line_side.error = entry_ctl[rresp_line_idx].error;
    rresp_line_side.desc = entry_info[rresp_line_idx].desc;
    rresp_line_side.attributed = entry_info[rresp_line_idx].attributed;
    rresp_line_side.policy = entry_info[rresp_line_idx].policy;
    rresp_line_side.gated = entry_ctl[rresp_line_idx].gated;
    rresp_line_side.idx = rresp_line_idx;
  end

  // answer error lines and counter-mode lines at (0, 0) with zero data
  assign rresp_line_blank = !entry_ctl[rresp_line_idx].gated &&
                            (entry_ctl[rresp_line_idx].error || entry_ctl[rresp_line_idx].ctr_zero);

  // stream read beats from the output buffer as they land
  assign rresp_beat_ready = (land_count[rresp_line_idx] > land_count_t'(rresp_line_beat));
  assign rresp_beat_land = land.valid && !land.encrypt && !land.raw && !rresp_rd_ctr &&
                           (land.idx == rresp_line_idx) && (land.beat == rresp_line_beat);

  cie_tracker_stream #(
      .WIDTH (DATA_W),
      .SIDE_W($bits(rresp_side_t))
  ) u_rbeat_stream (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(rresp_grant_valid),
      .start_ready_o(rresp_start_ready),
      .start_idx_i  (rresp_grant_idx),
      .line_idx_o   (rresp_line_idx),
      .line_blank_i (rresp_line_blank),
      .line_side_i  (rresp_line_side),
      .line_beat_o  (rresp_line_beat),
      .beat_ready_i (rresp_beat_ready),
      .beat_land_i  (rresp_beat_land),
      .land_data_i  (out_buf_wr_data),
      .enable_i     (rresp_enable),
      .buf_rd_en_o  (rresp_rd_en),
      .buf_rd_addr_o(rresp_rd_addr),
      .buf_rd_data_i(rresp_rd_data),
      .done_o       (rresp_done),
      .done_idx_o   (rresp_done_idx),
      .out_valid_o  (rresp_out_valid),
      .out_ready_i  (rresp_out_ready),
      .out_data_o   (rresp_out_data),
      .out_beat_o   (trk_fe_rbeat_o.beat),
      .out_side_o   (rresp_out_side)
  );

  // Beats of a counter-mode line wait at the queue head for its tag check,
  // and the first one leaves in the cycle the check passes. A failed check
  // or a memory error turns them into zero SLVERR beats.
  assign rresp_out_decided = !rresp_out_side.gated || entry_ctl[rresp_out_side.idx].tag_checked ||
                             check_pass[rresp_out_side.idx] || entry_ctl[rresp_out_side.idx].error;
  assign rresp_out_failed = rresp_out_side.gated && entry_ctl[rresp_out_side.idx].error;
  assign trk_fe_rbeat_valid_o = rresp_out_valid && rresp_out_decided;
  assign rresp_out_ready = fe_trk_rbeat_ready_i && rresp_out_decided;
  assign rresp_out_done = trk_fe_rbeat_valid_o && fe_trk_rbeat_ready_i && rresp_out_side.gated &&
                          (trk_fe_rbeat_o.beat == beat_idx_t'(BEATS - 1));

  assign trk_fe_rbeat_o.id = rresp_out_side.id;
  assign trk_fe_rbeat_o.error = rresp_out_side.error || rresp_out_failed;
  assign trk_fe_rbeat_o.data = rresp_out_failed ? '0 : rresp_out_data;
  assign trk_fe_rbeat_o.desc = rresp_out_side.desc;

  // Hold each read run from its first internal beat until the front end sends
  // its last R beat, because the counters count runs whose response has left.
  // A short run can leave before the last internal beat of its line, and the
  // front end answers with the error flag of the first beat.
  assign rrun_push = trk_fe_rbeat_valid_o && fe_trk_rbeat_ready_i && (trk_fe_rbeat_o.beat == '0);
  assign rrun_event = '{
          error: trk_fe_rbeat_o.error,
          attributed: rresp_out_side.attributed,
          policy: rresp_out_side.policy
      };

  /* verilator lint_off PINCONNECTEMPTY */
  cie_fifo #(
      .WIDTH($bits(run_event_t)),
      .DEPTH(RRUN_QUEUE_DEPTH)
  ) u_rrun_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rrun_push),
      .in_ready_o (rrun_queue_in_ready),
      .in_data_i  (rrun_event),
      .out_valid_o(rrun_queue_out_valid),
      .out_ready_i(fe_trk_rrun_done_i),
      .out_data_o (trk_cnt_read_o),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign trk_cnt_read_valid_o = fe_trk_rrun_done_i && rrun_queue_out_valid;

  // pick the next write line to answer
  cie_tracker_pick u_bresp_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (bresp_cand),
      .take_i     (bline_in_ready),
      .valid_o    (bresp_pick_valid),
      .grant_o    (bresp_pick),
      .grant_idx_o(bresp_idx)
  );

  assign bresp_grant_valid = bresp_pick_valid && bline_in_ready;
  assign bresp_grant = bresp_grant_valid ? bresp_pick : '0;

  // a line answered in the cycle of its memory B takes the B's error with it
  always_comb begin
    bresp_grant_line.line.id = entry_info[bresp_idx].id;
    bresp_grant_line.line.error = entry_ctl[bresp_idx].error ||
                                  (bresp_entry_q[bresp_idx] && bresp_error_q);
    bresp_grant_line.line.burst_last = entry_info[bresp_idx].desc.burst_last;
    bresp_grant_line.attributed = entry_info[bresp_idx].attributed;
    bresp_grant_line.policy = entry_info[bresp_idx].policy;
  end

  // queue write completions
  // The fill level is not needed because lines are granted only on in_ready.
  /* verilator lint_off PINCONNECTEMPTY */
  cie_fifo #(
      .WIDTH($bits(bline_event_t)),
      .DEPTH(2)
  ) u_bline_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (bresp_grant_valid),
      .in_ready_o (bline_in_ready),
      .in_data_i  (bresp_grant_line),
      .out_valid_o(trk_fe_bline_valid_o),
      .out_ready_i(fe_trk_bline_ready_i),
      .out_data_o (bline_out),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign trk_fe_bline_o = bline_out.line;

  // count a write line at its completion
  assign trk_cnt_write_valid_o = trk_fe_bline_valid_o && fe_trk_bline_ready_i;
  assign trk_cnt_write_o = '{
          error: bline_out.line.error,
          attributed: bline_out.attributed,
          policy: bline_out.policy
      };

  // send counter lookups, one per cycle
  assign ctr_issue_en = !ctr_valid_q || mde_trk_lookup_ready_i;

  // Give writes the lookup port ahead of reads. A waiting read goes after
  // READ_LOOKUP_TURN write lookups in a row.
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      ctr_write_cand[i] = ctr_cand[i] && entry_ctl[i].write;
    end
  end

  assign ctr_read_cand = ctr_cand & ~ctr_write_cand;
  assign read_turn = (read_wait_q == READ_LOOKUP_TURN_W'(READ_LOOKUP_TURN)) && (ctr_read_cand != '0);
  assign ctr_req = ((ctr_write_cand != '0) && !read_turn) ? ctr_write_cand : ctr_read_cand;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q <= '0;
    end else if (ctr_issue_en && ctr_grant_valid) begin
      if ((ctr_grant & ctr_write_cand) == '0) begin
        read_wait_q <= '0;
      end else if (ctr_read_cand != '0) begin
        read_wait_q <= read_wait_q + 1'b1;
      end
    end
  end

  cie_tracker_arbiter u_ctr_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ctr_req),
      .enable_i     (ctr_issue_en),
      .grant_o      (ctr_grant),
      .grant_valid_o(ctr_grant_valid)
  );

  assign ctr_grant_idx = encode(ctr_grant);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctr_valid_q <= 1'b0;
    end else if (ctr_issue_en) begin
      ctr_valid_q <= ctr_grant_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctr_issue_en && ctr_grant_valid) begin
      ctr_q.idx   <= ctr_grant_idx;
      ctr_q.page  <= page_idx_t'(entry_info[ctr_grant_idx].line_addr >> LINE_INDEX_W);
      ctr_q.line  <= line_idx_t'(entry_info[ctr_grant_idx].line_addr);
      // A write looks up once its data is in. A partial write looks up like a
      // read, which returns the stored tag it must check before it merges.
      ctr_q.write <= entry_ctl[ctr_grant_idx].write && !entry_ctl[ctr_grant_idx].partial;
    end
  end

  assign trk_mde_lookup_valid_o = ctr_valid_q;
  assign trk_mde_lookup_o = ctr_q;

  // send increments, one per cycle
  assign incr_issue_en = !incr_valid_q || mde_trk_incr_ready_i;

  cie_tracker_arbiter u_incr_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (incr_cand),
      .enable_i     (incr_issue_en),
      .grant_o      (incr_grant),
      .grant_valid_o(incr_grant_valid)
  );

  assign incr_grant_idx = encode(incr_grant);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      incr_valid_q <= 1'b0;
    end else if (incr_issue_en) begin
      incr_valid_q <= incr_grant_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (incr_grant_valid) begin
      incr_q.idx   <= incr_grant_idx;
      incr_q.page  <= page_idx_t'(entry_info[incr_grant_idx].line_addr >> LINE_INDEX_W);
      incr_q.line  <= line_idx_t'(entry_info[incr_grant_idx].line_addr);
      incr_q.major <= entry_info[incr_grant_idx].major;
    end
  end

  assign trk_mde_incr_valid_o = incr_valid_q;
  assign trk_mde_incr_o = incr_q;

  // send write tags, one per cycle, the job's in a cycle no entry sends one
  assign tag_issue_en = !tag_valid_q || mde_trk_tag_ready_i;
  assign reenc_tag_grant = reenc_tag_valid && tag_issue_en && !tag_grant_valid;

  cie_tracker_arbiter u_tag_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (tag_cand),
      .enable_i     (tag_issue_en),
      .grant_o      (tag_grant),
      .grant_valid_o(tag_grant_valid)
  );

  assign tag_grant_idx = encode(tag_grant);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= 1'b0;
    end else if (tag_issue_en) begin
      tag_valid_q <= tag_grant_valid || reenc_tag_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_issue_en && tag_grant_valid) begin
      tag_q.page <= page_idx_t'(entry_info[tag_grant_idx].line_addr >> LINE_INDEX_W);
      tag_q.line <= line_idx_t'(entry_info[tag_grant_idx].line_addr);
      tag_q.tag  <= swap_tag(residual[tag_grant_idx]);
    end else if (reenc_tag_grant) begin
      tag_q <= reenc_tag;
    end
  end

  // Mark the entry whose tag the metadata engine took, a cycle after the take.
  // The owner is kept one-hot, so no index register is read as a state machine.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_owner_q <= '0;
      tag_taken_q <= '0;
    end else begin
      if (tag_issue_en) begin
        tag_owner_q <= tag_grant;
      end
      tag_taken_q <= (tag_valid_q && mde_trk_tag_ready_i) ? tag_owner_q : '0;
    end
  end

  assign trk_mde_tag_valid_o = tag_valid_q;
  assign trk_mde_tag_o = tag_q;
  assign trk_mde_ctr_held_o = ctr_held;

  // GHASH results of the data port
  assign hash_result = ghash_trk_valid_i && !ghash_trk_result_i.side &&
                       !ghash_trk_result_i.tag[REENC_GHASH_BIT];

  // raise line faults, one per cycle
  cie_tracker_pick u_fault_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (fault_cand),
      .take_i     (1'b1),
      .valid_o    (fault_grant_valid),
      .grant_o    (fault_pick),
      .grant_idx_o(fault_grant_idx)
  );

  assign fault_grant = fault_grant_valid ? fault_pick : '0;

  assign reenc_fault_grant = reenc_fault_valid && !fault_grant_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
    end else begin
      fault_valid_q <= fault_grant_valid || reenc_fault_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fault_grant_valid) begin
      fault_q.kind <= entry_info[fault_grant_idx].fault;
      fault_q.line_addr <= entry_info[fault_grant_idx].line_addr;
      fault_q.slot <= slot_t'(entry_info[fault_grant_idx].key_id);
      fault_q.id <= entry_info[fault_grant_idx].id;
      fault_q.write <= entry_ctl[fault_grant_idx].write;
      fault_q.internal <= 1'b0;
    end else if (reenc_fault_grant) begin
      fault_q <= reenc_fault;
    end
  end

  assign trk_fault_valid_o = fault_valid_q;
  assign trk_fault_o = fault_q;

  // share the data lanes, the GHASH port and the key bank reads with the job
  assign reenc_lanes_grant = reenc_lanes_valid && !xts_lanes_next;
  assign reenc_ghash_grant = reenc_ghash_want && !xts_ghash_next;
  assign reenc_data_rd_grant = reenc_data_rd_valid && !xts_data_rd_valid && !xts_issue_rd_valid;

  assign trk_aes_valid_o = xts_aes_valid || reenc_aes_valid;
  assign trk_aes_decrypt_o = reenc_aes_valid ? 1'b0 : xts_aes_decrypt;
  assign trk_aes_key_o = reenc_aes_valid ? reenc_aes_key : xts_aes_key;
  assign trk_aes_data_o = reenc_aes_valid ? reenc_aes_data : xts_aes_data;
  assign trk_aes_pre_xor_o = reenc_aes_valid ? '0 : xts_aes_pre_xor;
  assign trk_aes_tag_o = reenc_aes_valid ? reenc_aes_tag : xts_aes_tag;
  assign trk_ghash_valid_o = xts_ghash_valid || reenc_ghash_valid;
  assign trk_ghash_req_o = reenc_ghash_valid ? reenc_ghash_req : xts_ghash_req;
  assign trk_pkc_data_rd_valid_o = xts_data_rd_valid || reenc_data_rd_grant;
  assign trk_pkc_data_rd_entry_o = xts_data_rd_valid ? xts_data_rd_entry : reenc_data_rd_entry;
  assign trk_pkc_issue_rd_valid_o = xts_issue_rd_valid || reenc_data_rd_grant;
  assign trk_pkc_issue_rd_entry_o = xts_issue_rd_valid ? xts_issue_rd_entry : reenc_data_rd_entry;

  // memory returns of class 3, and the job's W beats
  assign reenc_rbeat = mem_trk_rbeat_valid_i &&
                       (mem_trk_rbeat_i.id[MEM_ID_W-1-:2] == MEM_CLASS_REENC);
  assign reenc_bresp = mem_trk_bresp_valid_i &&
                       (mem_trk_bresp_i.id[MEM_ID_W-1-:2] == MEM_CLASS_REENC);
  assign reenc_wdata_rd_en = wstream_rd_en && wline_reenc_q;
  assign reenc_overflow = mde_trk_incr_answer_valid_i &&
                          (mde_trk_incr_answer_i.status == CTR_INCR_OVERFLOW);

  // re-encryption job
  cie_tracker_reenc u_reenc (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .entry_ctl_i            (entry_ctl),
      .entry_info_i           (entry_info),
      .overflow_i             (reenc_overflow),
      .overflow_idx_i         (mde_trk_incr_answer_i.idx),
      .idle_o                 (reenc_idle),
      .committing_o           (reenc_committing),
      .trigger_idx_o          (reenc_trigger),
      .hold_o                 (reenc_hold),
      .commit_o               (reenc_commit),
      .fail_o                 (reenc_fail),
      .done_o                 (trk_regs_reenc_done_o),
      .zeroize_i              (ks_zeroize_valid_i),
      .zeroize_slot_i         (ks_zeroize_slot_i),
      .data_rd_valid_o        (reenc_data_rd_valid),
      .data_rd_grant_i        (reenc_data_rd_grant),
      .data_rd_entry_o        (reenc_data_rd_entry),
      .page_key_i             (pkc_trk_issue_key_i),
      .ctr_data_i             (pkc_trk_ctr_data_i),
      .release_valid_o        (reenc_release_valid),
      .release_grant_i        (reenc_release_grant),
      .release_entry_o        (reenc_release_entry),
      .lookup_valid_o         (reenc_lookup_valid),
      .lookup_grant_i         (reenc_lookup_grant),
      .lookup_o               (reenc_lookup),
      .answer_valid_i         (pkc_trk_answer_valid_i),
      .answer_i               (pkc_trk_answer_i),
      .commit_valid_o         (trk_mde_commit_valid_o),
      .commit_ready_i         (mde_trk_commit_ready_i),
      .commit_req_o           (trk_mde_commit_o),
      .commit_answer_valid_i  (mde_trk_commit_answer_valid_i),
      .commit_answer_i        (mde_trk_commit_answer_i),
      .tag_read_valid_o       (trk_mde_tag_read_valid_o),
      .tag_read_ready_i       (mde_trk_tag_read_ready_i),
      .tag_read_o             (trk_mde_tag_read_o),
      .tag_read_answer_valid_i(mde_trk_tag_read_answer_valid_i),
      .tag_read_answer_i      (mde_trk_tag_read_answer_i),
      .tag_write_valid_o      (reenc_tag_valid),
      .tag_write_grant_i      (reenc_tag_grant),
      .tag_write_o            (reenc_tag),
      .mem_valid_o            (reenc_mem_valid),
      .mem_grant_i            (reenc_mem_grant),
      .mem_req_o              (reenc_mem_req),
      .rbeat_valid_i          (reenc_rbeat),
      .rbeat_i                (mem_trk_rbeat_i),
      .bresp_valid_i          (reenc_bresp),
      .bresp_i                (mem_trk_bresp_i),
      .wdata_rd_en_i          (reenc_wdata_rd_en),
      .wdata_slot_i           (reenc_slot_t'(wstream_rd_addr >> BEAT_SHIFT)),
      .wdata_beat_i           ((BEATS > 1) ? beat_idx_t'(wstream_rd_addr) : '0),
      .wdata_o                (reenc_wdata),
      .lanes_valid_o          (reenc_lanes_valid),
      .lanes_grant_i          (reenc_lanes_grant),
      .aes_valid_o            (reenc_aes_valid),
      .aes_key_o              (reenc_aes_key),
      .aes_data_o             (reenc_aes_data),
      .aes_tag_o              (reenc_aes_tag),
      .aes_valid_i            (aes_trk_valid_i),
      .aes_data_i             (aes_trk_data_i),
      .aes_tag_i              (aes_trk_tag_i),
      .ghash_want_o           (reenc_ghash_want),
      .ghash_grant_i          (reenc_ghash_grant),
      .ghash_valid_o          (reenc_ghash_valid),
      .ghash_req_o            (reenc_ghash_req),
      .ghash_valid_i          (ghash_trk_valid_i),
      .ghash_result_i         (ghash_trk_result_i),
      .fault_valid_o          (reenc_fault_valid),
      .fault_grant_i          (reenc_fault_grant),
      .fault_o                (reenc_fault),
      .crypto_turn_o          (reenc_crypto_turn),
      .mem_turn_o             (reenc_mem_turn)
  );

  assign trk_regs_reenc_commit_o = reenc_commit;

endmodule
