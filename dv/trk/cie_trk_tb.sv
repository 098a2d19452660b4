// Tracker counter-mode testbench

module cie_trk_tb;
  import cie_pkg::*;
  import cie_tracker_pkg::*;

  localparam longint unsigned MEM_LATENCY = 40;
  localparam longint unsigned PKC_LATENCY = 3;
  localparam int unsigned RUN_LIMIT = 200000;
  localparam int unsigned WAIT_LIMIT = 5000;
  localparam key_id_t KEY_TIMEOUT = key_id_t'(KEY_IDS - 1);
  localparam key_id_t KEY_NORMAL = key_id_t'(1);
  localparam key_id_t KEY_XTS = key_id_t'(2);

  // read latency offsets of the top level outside the tracker: one memory
  // port register and two front-end stages
  localparam longint unsigned TOP_EXTRA_LATENCY = 3;

  import "DPI-C" function int cie_trk_ref_line(
    input  bit [255:0] key,
    input  int         line,
    input  int         minor,
    input  bit [511:0] plain,
    output bit [511:0] cipher,
    output bit [ 63:0] tag
  );

  import "DPI-C" function int cie_trk_ref_powers(
    input  bit [255:0] key,
    output bit [639:0] powers
  );

  typedef logic [LINE_W-1:0] line_t;

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  // front end side
  logic trk_fe_alloc_ready;
  trk_idx_t trk_fe_alloc_idx;
  logic fe_trk_alloc_valid;
  logic lkp_trk_req_valid;
  trk_req_t lkp_trk_req;
  logic fe_trk_wbeat_valid;
  trk_wbeat_t fe_trk_wbeat;
  logic trk_fe_rbeat_valid;
  trk_rbeat_t trk_fe_rbeat;
  logic fe_trk_rrun_done;
  logic trk_fe_bline_valid;
  trk_bline_t trk_fe_bline;

  // memory side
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

  // page-key cache side
  logic trk_pkc_lookup_valid;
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
  ctr_data_key_t pkc_trk_ctr_data;
  logic zeroize_valid;
  slot_t zeroize_slot;

  // metadata engine side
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
  logic [KEY_IDS-1:0] key_ctr_valid;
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

  // crypto units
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
  logic trk_ghash_valid;
  ghash_req_t trk_ghash_req;
  logic ghash_valid;
  ghash_result_t ghash_result;

  // events
  logic trk_fault_valid;
  fault_event_t trk_fault;
  logic trk_cnt_read_valid;
  run_event_t trk_cnt_read;
  logic trk_cnt_write_valid;
  run_event_t trk_cnt_write;

  cie_tracker u_dut (
      .clk_i                          (clk),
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
      .fe_trk_rbeat_ready_i           (1'b1),
      .fe_trk_rrun_done_i             (fe_trk_rrun_done),
      .trk_fe_bline_valid_o           (trk_fe_bline_valid),
      .trk_fe_bline_o                 (trk_fe_bline),
      .fe_trk_bline_ready_i           (1'b1),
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
      .pkc_trk_lookup_ready_i         (1'b1),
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
      .ghash_trk_valid_i              (ghash_valid && !ghash_result.side),
      .ghash_trk_result_i             (ghash_result),
      .trk_fault_valid_o              (trk_fault_valid),
      .trk_fault_o                    (trk_fault),
      .trk_cnt_read_valid_o           (trk_cnt_read_valid),
      .trk_cnt_read_o                 (trk_cnt_read),
      .trk_cnt_write_valid_o          (trk_cnt_write_valid),
      .trk_cnt_write_o                (trk_cnt_write),
      .ks_zeroize_valid_i             (zeroize_valid),
      .ks_zeroize_slot_i              (zeroize_slot),
      .ks_trk_ctr_valid_i             (key_ctr_valid),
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

  // Only the tracker client uses the side lane here.
  /* verilator lint_off PINCONNECTEMPTY */
  cie_aes_side_arb u_side_arb (
      .clk_i                         (clk),
      .rst_ni                        (rst_n),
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
  /* verilator lint_on PINCONNECTEMPTY */

  cie_aes_pipeline #(
      .LANES     (AES_LANES),
      .TAG_W     (AES_TAG_W),
      .SIDE_TAG_W(AES_SIDE_TAG_W + 1)
  ) u_aes (
      .clk_i                         (clk),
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

  cie_ghash u_ghash (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .trk_ghash_valid_i    (trk_ghash_valid),
      .trk_ghash_req_i      (trk_ghash_req),
      .side_ghash_valid_i   (1'b0),
      .ghash_side_ready_o   (),
      .side_ghash_req_i     ('0),
      .ghash_client_valid_o (ghash_valid),
      .ghash_client_result_o(ghash_result)
  );

  // clock and cycle count
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // checks
  int unsigned checks;
  int unsigned errors;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("[trk] ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // Byte 0 of a bus line is in its low bits, the references take it on top.
  function automatic line_t reverse_line(line_t value);
    line_t reversed;
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      reversed[8*b+:8] = value[8*(LINE_BYTES-1-b)+:8];
    end
    return reversed;
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int unsigned w = 0; w < LINE_W / 32; w++) begin
      value[32*w+:32] = $urandom();
    end
    return value;
  endfunction

  // session key of a page and major, any fixed function of them will do
  function automatic key256_t session_key(key_id_t key_id, page_addr_t page, major_t major);
    return {8'h5a, 24'(key_id), 32'(page), major, 128'h0123_4567_89ab_cdef_fedc_ba98_7654_3210};
  endfunction

  // reference ciphertext and tag of a line, tag in memory byte order
  task automatic reference_line(input key256_t key, input line_idx_t line, input minor_t minor,
                                input line_t plain, output line_t cipher, output data_tag_t tag);
    bit [511:0] cipher_top;
    bit [63:0] tag_top;
    int ok;
    ok = cie_trk_ref_line(key, int'(line), int'(minor), reverse_line(plain), cipher_top, tag_top);
    check(ok == 1, "reference line failed");
    cipher = reverse_line(cipher_top);
    tag = swap_tag(tag_top);
  endtask

  // policy of the traffic sent, counter mode unless a test sends XTS lines
  policy_e traffic_policy;

  // page-key cache model: one entry per lookup, answered after a fixed delay
  key256_t pkc_key[PKC_ENTRIES];
  ctr_data_key_t pkc_ctr[PKC_ENTRIES];
  int unsigned pkc_next;
  pkc_answer_t pkc_pending[$];
  longint unsigned pkc_delay;
  longint unsigned pkc_due[$];
  int unsigned pkc_lookups;

  always @(posedge clk) begin
    if (!rst_n) begin
      pkc_pending.delete();
      pkc_due.delete();
      pkc_trk_answer_valid <= 1'b0;
    end else begin
      pkc_trk_answer_valid <= 1'b0;
      if (trk_pkc_lookup_valid) begin
        pkc_answer_t answer;
        bit [639:0] powers;
        key256_t key;
        int ok;
        pkc_lookups++;
        check(trk_pkc_lookup.ctr == (traffic_policy == POLICY_CTR),
              "page-key lookup with the wrong counter-mode flag");
        key = session_key(trk_pkc_lookup.key_id, trk_pkc_lookup.page, trk_pkc_lookup.major);
        ok  = cie_trk_ref_powers(key, powers);
        check(ok == 1, "reference powers failed");
        pkc_key[pkc_next] = key;
        for (int unsigned j = 0; j < 4; j++) begin
          pkc_ctr[pkc_next].power[j] = powers[639-128*j-:128];
        end
        pkc_ctr[pkc_next].length_product = powers[127:0];
        answer.idx = trk_pkc_lookup.idx;
        answer.entry = pkc_idx_t'(pkc_next);
        answer.status = (trk_pkc_lookup.key_id == KEY_TIMEOUT) ? PKC_TIMEOUT : PKC_READY;
        pkc_pending.push_back(answer);
        pkc_due.push_back(cycle + pkc_delay);
        pkc_next = (pkc_next + 1) % PKC_ENTRIES;
      end
      if (pkc_pending.size() != 0 && pkc_due[0] <= cycle) begin
        pkc_trk_answer_valid <= 1'b1;
        pkc_trk_answer <= pkc_pending.pop_front();
        void'(pkc_due.pop_front());
      end
      if (trk_pkc_issue_rd_valid) begin
        pkc_trk_issue_key <= pkc_key[trk_pkc_issue_rd_entry];
      end
      if (trk_pkc_data_rd_valid) begin
        pkc_trk_data_key <= '{key: pkc_key[trk_pkc_data_rd_entry], final_pair: '0};
        pkc_trk_ctr_data <= pkc_ctr[trk_pkc_data_rd_entry];
      end
    end
  end

  // metadata engine model: counters and tags per line, answers in two to five cycles
  typedef enum int {
    MODE_NORMAL,
    MODE_FAULT,
    MODE_UNAVAILABLE
  } ctr_mode_e;

  major_t ctr_major[line_addr_t];
  minor_t ctr_minor[line_addr_t];
  data_tag_t ctr_tag[line_addr_t];
  bit ctr_retry_once[line_addr_t];
  ctr_mode_e ctr_mode;
  ctr_answer_t mde_pending[$];
  longint unsigned mde_due[$];
  ctr_incr_answer_t incr_pending[$];
  longint unsigned incr_due[$];
  int unsigned increments;
  int unsigned major_answers;
  int unsigned tag_writes;
  int unsigned ctr_lookups;
  ctr_commit_answer_t commit_pending[$];
  longint unsigned commit_due[$];
  ctr_tag_read_answer_t tag_read_pending[$];
  longint unsigned tag_read_due[$];
  int unsigned commits;
  int unsigned tag_reads;

  // the test window starts at page 0, so the window page is the page number
  function automatic line_addr_t meta_line(page_idx_t page, line_idx_t line);
    return line_addr_t'({page, line});
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      mde_pending.delete();
      mde_due.delete();
      incr_pending.delete();
      incr_due.delete();
      commit_pending.delete();
      commit_due.delete();
      tag_read_pending.delete();
      tag_read_due.delete();
      mde_trk_answer_valid <= 1'b0;
      mde_trk_incr_answer_valid <= 1'b0;
      mde_trk_commit_answer_valid <= 1'b0;
      mde_trk_tag_read_answer_valid <= 1'b0;
    end else begin
      mde_trk_answer_valid <= 1'b0;
      mde_trk_incr_answer_valid <= 1'b0;
      mde_trk_commit_answer_valid <= 1'b0;
      mde_trk_tag_read_answer_valid <= 1'b0;
      if (trk_mde_lookup_valid && mde_trk_lookup_ready) begin
        ctr_answer_t answer;
        line_addr_t  line;
        ctr_lookups++;
        line = meta_line(trk_mde_lookup.page, trk_mde_lookup.line);
        answer.idx = trk_mde_lookup.idx;
        answer.status = (ctr_mode == MODE_FAULT) ? CTR_FAULT :
            (ctr_mode == MODE_UNAVAILABLE) ? CTR_UNAVAILABLE : CTR_OK;
        answer.major = ctr_major.exists(line) ? ctr_major[line] : '0;
        answer.minor = ctr_minor.exists(line) ? ctr_minor[line] : '0;
        answer.tag = ctr_tag.exists(line) ? ctr_tag[line] : '0;
        mde_pending.push_back(answer);
        mde_due.push_back(cycle + 2 + longint'($urandom_range(3)));
      end
      for (int k = 0; k < mde_pending.size(); k++) begin
        if (mde_due[k] <= cycle) begin
          mde_trk_answer_valid <= 1'b1;
          mde_trk_answer <= mde_pending[k];
          mde_pending.delete(k);
          mde_due.delete(k);
          break;
        end
      end
      if (trk_mde_incr_valid && mde_trk_incr_ready) begin
        ctr_incr_answer_t answer;
        line_addr_t line;
        line = meta_line(trk_mde_incr.page, trk_mde_incr.line);
        answer.idx = trk_mde_incr.idx;
        answer.major = '0;
        answer.minor = '0;
        if (ctr_retry_once.exists(line)) begin
          ctr_retry_once.delete(line);
          answer.status = CTR_INCR_RETRY;
        end else if (trk_mde_incr.major != (ctr_major.exists(line) ? ctr_major[line] : '0)) begin
          answer.status = CTR_INCR_MAJOR;
          answer.major  = ctr_major.exists(line) ? ctr_major[line] : '0;
          major_answers++;
        end else if ((ctr_minor.exists(line) ? ctr_minor[line] : '0) == '1) begin
          answer.status = CTR_INCR_OVERFLOW;
        end else begin
          ctr_minor[line] = (ctr_minor.exists(line) ? ctr_minor[line] : '0) + 1'b1;
          if (!ctr_major.exists(line)) begin
            ctr_major[line] = '0;
          end
          answer.status = CTR_INCR_OK;
          answer.minor  = ctr_minor[line];
          increments++;
        end
        incr_pending.push_back(answer);
        incr_due.push_back(cycle + longint'(CTR_INCR_LATENCY) - 1);
      end
      if (incr_pending.size() != 0 && incr_due[0] <= cycle) begin
        mde_trk_incr_answer_valid <= 1'b1;
        mde_trk_incr_answer <= incr_pending.pop_front();
        void'(incr_due.pop_front());
      end
      if (trk_mde_tag_valid && mde_trk_tag_ready) begin
        ctr_tag[meta_line(trk_mde_tag.page, trk_mde_tag.line)] = trk_mde_tag.tag;
        tag_writes++;
      end
      // commit: the page moves to major + 1 with every minor 0
      if (trk_mde_commit_valid && mde_trk_commit_ready) begin
        ctr_commit_answer_t answer;
        answer.status = CTR_OK;
        for (int unsigned n = 0; n < LINES_PER_PAGE; n++) begin
          line_addr_t line;
          line = meta_line(trk_mde_commit.page, line_idx_t'(n));
          check((ctr_major.exists(line) ? ctr_major[line] : '0) == trk_mde_commit.major,
                "commit at a stale major");
          answer.minors[n] = ctr_minor.exists(line) ? ctr_minor[line] : '0;
          ctr_major[line]  = trk_mde_commit.major + 1;
          ctr_minor[line]  = '0;
        end
        commits++;
        commit_pending.push_back(answer);
        commit_due.push_back(cycle + 2 + longint'($urandom_range(3)));
      end
      if (commit_pending.size() != 0 && commit_due[0] <= cycle) begin
        mde_trk_commit_answer_valid <= 1'b1;
        mde_trk_commit_answer <= commit_pending.pop_front();
        void'(commit_due.pop_front());
      end
      // tag reads answer in request order
      if (trk_mde_tag_read_valid && mde_trk_tag_read_ready) begin
        ctr_tag_read_answer_t answer;
        answer.status = CTR_OK;
        for (int unsigned k = 0; k < 8; k++) begin
          line_addr_t line;
          line = meta_line(trk_mde_tag_read.page, line_idx_t'(8 * trk_mde_tag_read.part + k));
          answer.tags[k] = ctr_tag.exists(line) ? ctr_tag[line] : '0;
        end
        tag_reads++;
        tag_read_pending.push_back(answer);
        tag_read_due.push_back(cycle + 2 + longint'($urandom_range(3)));
      end
      if (tag_read_pending.size() != 0 && tag_read_due[0] <= cycle) begin
        mde_trk_tag_read_answer_valid <= 1'b1;
        mde_trk_tag_read_answer <= tag_read_pending.pop_front();
        void'(tag_read_due.pop_front());
      end
    end
  end

  // memory model: fixed latency, reads in order of their requests
  line_t mem_data[line_addr_t];
  bit mem_error[line_addr_t];
  mem_req_t mem_writes[$];
  mem_req_t mem_reads[$];
  longint unsigned mem_read_due[$];
  mem_bresp_t mem_b_pending[$];
  longint unsigned mem_b_due[$];
  line_t write_line;
  int unsigned write_beat;
  int unsigned read_beat;
  int unsigned mem_accesses;
  longint unsigned last_rbeat_cycle;

  // random stalls while mem_stall is set
  bit mem_stall;
  bit req_stall_q;
  bit wbeat_stall_q;

  always @(posedge clk) begin
    req_stall_q   <= mem_stall && ($urandom_range(3) == 0);
    wbeat_stall_q <= mem_stall && ($urandom_range(3) == 0);
  end

  assign mem_trk_req_ready   = !req_stall_q;
  assign mem_trk_wbeat_ready = (mem_writes.size() != 0) && !wbeat_stall_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_writes.delete();
      mem_reads.delete();
      mem_read_due.delete();
      mem_b_pending.delete();
      mem_b_due.delete();
      write_beat = 0;
      read_beat  = 0;
      mem_trk_rbeat_valid <= 1'b0;
      mem_trk_bresp_valid <= 1'b0;
    end else begin
      mem_trk_rbeat_valid <= 1'b0;
      mem_trk_bresp_valid <= 1'b0;
      if (trk_mem_req_valid && mem_trk_req_ready) begin
        mem_accesses++;
        if (trk_mem_req.write) begin
          mem_writes.push_back(trk_mem_req);
        end else begin
          mem_reads.push_back(trk_mem_req);
          mem_read_due.push_back(cycle + MEM_LATENCY);
        end
      end
      if (trk_mem_wbeat_valid && mem_trk_wbeat_ready) begin
        check(trk_mem_wbeat.strb == '1, "encrypted write beat without every strobe");
        write_line[DATA_W*write_beat+:DATA_W] = trk_mem_wbeat.data;
        write_beat++;
        if (write_beat == BEATS) begin
          mem_req_t request;
          request = mem_writes.pop_front();
          mem_data[request.line_addr] = write_line;
          mem_b_pending.push_back(mem_bresp_t
'{id: request.id, error: mem_error.exists(request.line_addr)});
          mem_b_due.push_back(cycle + MEM_LATENCY);
          write_beat = 0;
        end
      end
      if (mem_reads.size() != 0 && mem_read_due[0] <= cycle) begin
        line_t value;
        value = mem_data.exists(mem_reads[0].line_addr) ? mem_data[mem_reads[0].line_addr] : '0;
        mem_trk_rbeat_valid <= 1'b1;
        mem_trk_rbeat <= mem_rbeat_t'{
            id: mem_reads[0].id,
            beat: beat_idx_t'(read_beat),
            data: value[DATA_W*read_beat+:DATA_W],
            error: mem_error.exists(mem_reads[0].line_addr)
        };
        last_rbeat_cycle = cycle + 1;
        read_beat++;
        if (read_beat == BEATS) begin
          void'(mem_reads.pop_front());
          void'(mem_read_due.pop_front());
          read_beat = 0;
        end
      end
      if (mem_b_pending.size() != 0 && mem_b_due[0] <= cycle) begin
        mem_trk_bresp_valid <= 1'b1;
        mem_trk_bresp <= mem_b_pending.pop_front();
        void'(mem_b_due.pop_front());
      end
    end
  end

  // response monitors
  trk_rbeat_t rbeats[axi_id_t][$];
  trk_bline_t blines[axi_id_t][$];
  longint unsigned rlast_cycle[axi_id_t];
  fault_event_t faults[$];
  int unsigned read_events;
  int unsigned write_events;
  int unsigned error_events;

  // send the last R beat of a run in the cycle after its last internal beat
  always @(posedge clk) begin
    fe_trk_rrun_done <= rst_n && trk_fe_rbeat_valid && (trk_fe_rbeat.beat == beat_idx_t'(BEATS - 1));
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (trk_fe_rbeat_valid) begin
        rbeats[trk_fe_rbeat.id].push_back(trk_fe_rbeat);
        rlast_cycle[trk_fe_rbeat.id] = cycle;
      end
      if (trk_fe_bline_valid) begin
        blines[trk_fe_bline.id].push_back(trk_fe_bline);
      end
      if (trk_fault_valid) begin
        faults.push_back(trk_fault);
      end
      if (trk_cnt_read_valid) begin
        read_events++;
        error_events += int'(trk_cnt_read.error);
        check(trk_cnt_read.policy == traffic_policy && trk_cnt_read.attributed,
              "read event without the policy of the traffic");
      end
      if (trk_cnt_write_valid) begin
        write_events++;
        error_events += int'(trk_cnt_write.error);
        check(trk_cnt_write.policy == traffic_policy && trk_cnt_write.attributed,
              "write event without the policy of the traffic");
      end
    end
  end

  // driver: reserve, insert two cycles later, then send the write beats
  semaphore issue_lock = new(1);

  task automatic issue(input line_addr_t line, input bit write, input axi_id_t id,
                       input key_id_t key_id, input line_t data, input strb_t [BEATS-1:0] strb);
    trk_idx_t idx;
    issue_run(line, write, id, key_id, data, strb, POLICY_CTR, whole_line_desc(), idx);
  endtask

  function automatic run_desc_t whole_line_desc();
    return
    '{
        offset: '0,
        wrap_mask: '0,
        size: 3'(BEAT_SIZE),
        beats_m1: LINE_OFFSET_W'(BEATS - 1),
        burst_first: 1'b1,
        burst_last: 1'b1,
        burst_error: 1'b0
    }
    ;
  endfunction

  // send one run of a burst under a policy and return its entry
  task automatic issue_run(input line_addr_t line, input bit write, input axi_id_t id,
                           input key_id_t key_id, input line_t data, input strb_t [BEATS-1:0] strb,
                           input policy_e policy, input run_desc_t desc, output trk_idx_t idx);
    issue_lock.get(1);

    // Sample the offer on the falling edge. Read just after a rising edge, it
    // can still show the entry of the cycle before, and the request would
    // then be inserted under an entry that was never reserved.
    @(negedge clk);
    while (!trk_fe_alloc_ready) begin
      @(negedge clk);
    end
    idx = trk_fe_alloc_idx;
    fe_trk_alloc_valid <= 1'b1;
    @(posedge clk);
    fe_trk_alloc_valid <= 1'b0;
    repeat (LOOKUP_STAGES - 1) @(posedge clk);
    lkp_trk_req_valid <= 1'b1;
    lkp_trk_req.req   <= '{line_addr: line, write: write, id: id, idx: idx, desc: desc};
    lkp_trk_req.attr  <= '{policy: policy, key_id: key_id, tree_closed: 1'b0, access_fault: 1'b0};
    @(posedge clk);
    lkp_trk_req_valid <= 1'b0;
    if (write) begin
      for (int unsigned b = 0; b < BEATS; b++) begin
        fe_trk_wbeat_valid <= 1'b1;
        fe_trk_wbeat <= '{
            idx: idx,
            beat: beat_idx_t'(b),
            data: data[DATA_W*b+:DATA_W],
            strb: strb[b]
        };
        @(posedge clk);
      end
      fe_trk_wbeat_valid <= 1'b0;
    end
    issue_lock.put(1);
  endtask

  // read a line and return its data and error
  task automatic read_line(input line_addr_t line, input axi_id_t id, input key_id_t key_id,
                           output line_t data, output bit error);
    int unsigned waited;
    issue(line, 1'b0, id, key_id, '0, '0);
    waited = 0;
    while (!rbeats.exists(
        id
    ) || rbeats[id].size() < BEATS) begin
      @(posedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        check(1'b0, $sformatf("read of line %h got no response", line));
        error = 1'b1;
        data  = '0;
        return;
      end
    end
    error = 1'b0;
    for (int unsigned b = 0; b < BEATS; b++) begin
      trk_rbeat_t beat;
      beat = rbeats[id].pop_front();
      check(beat.beat == beat_idx_t'(b), "read beats out of order");
      data[DATA_W*b+:DATA_W] = beat.data;
      error = error || beat.error;
    end
  endtask

  task automatic write_line_task(input line_addr_t line, input axi_id_t id, input key_id_t key_id,
                                 input line_t data, input strb_t [BEATS-1:0] strb,
                                 output bit error);
    int unsigned waited;
    trk_bline_t  completion;
    issue(line, 1'b1, id, key_id, data, strb);
    waited = 0;
    while (!blines.exists(
        id
    ) || blines[id].size() == 0) begin
      @(posedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        check(1'b0, $sformatf("write of line %h got no completion", line));
        error = 1'b1;
        return;
      end
    end
    completion = blines[id].pop_front();
    error = completion.error;
  endtask

  // wait until the tracker is idle
  task automatic drain();
    repeat (200) @(posedge clk);
  endtask

  // expected plaintext per line, counter-mode view
  line_t plain_of[line_addr_t];

  function automatic line_t merge(line_t old_value, line_t new_value, strb_t [BEATS-1:0] strb);
    line_t merged;
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      merged[8*b+:8] = strb[b/STRB_W][b%STRB_W] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  // check memory and the stored tag of a line against the reference
  task automatic check_stored(input line_addr_t line, input key_id_t key_id);
    line_t cipher;
    data_tag_t tag;
    major_t major;
    page_addr_t page;
    major = ctr_major.exists(line) ? ctr_major[line] : '0;
    page  = page_addr_t'(line >> LINE_INDEX_W);
    reference_line(session_key(key_id, page, major), line_idx_t'(line), ctr_minor[line],
                   plain_of[line], cipher, tag);
    check(mem_data.exists(line) && mem_data[line] == cipher, $sformatf(
          "ciphertext of line %h differs from the reference", line));
    check(ctr_tag.exists(line) && ctr_tag[line] == tag, $sformatf(
          "tag of line %h differs from the reference", line));
  endtask

  // store a line as if an earlier write had left it
  task automatic preload(input line_addr_t line, input key_id_t key_id, input major_t major,
                         input minor_t minor, input line_t plain);
    line_t cipher;
    data_tag_t tag;
    reference_line(session_key(key_id, page_addr_t'(line >> LINE_INDEX_W), major),
                   line_idx_t'(line), minor, plain, cipher, tag);
    mem_data[line]  = cipher;
    ctr_major[line] = major;
    ctr_minor[line] = minor;
    ctr_tag[line]   = tag;
    plain_of[line]  = plain;
  endtask

  // tests
  int unsigned test_errors;
  int unsigned passed;
  int unsigned failed;
  string test_name;

  task automatic begin_test(input string name);
    test_name   = name;
    test_errors = errors;
    $display("[trk] test %s", name);
  endtask

  task automatic end_test();
    drain();
    if (errors == test_errors) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, errors - test_errors);
    end
  endtask

  function automatic strb_t [BEATS-1:0] all_strobes();
    strb_t [BEATS-1:0] strb;
    strb = '1;
    return strb;
  endfunction

  // a line never written reads as zeros without a memory access
  task automatic test_zero_read();
    line_t data;
    bit error;
    int unsigned accesses;
    begin_test("ctr_zero_read");
    accesses = mem_accesses;
    read_line(line_addr_t'(34'h100), axi_id_t'(1), KEY_NORMAL, data, error);
    check(!error && data == '0, "a line at counter (0, 0) did not read as zeros with OKAY");
    check(mem_accesses == accesses, "a line at counter (0, 0) was fetched");
    end_test();
  endtask

  // whole writes, then read back
  task automatic test_write_read();
    line_t data;
    bit error;
    begin_test("ctr_write_read");
    for (int unsigned n = 0; n < 6; n++) begin
      line_addr_t line;
      line = line_addr_t'(34'h200 + n * 3);
      plain_of[line] = random_line();
      write_line_task(line, axi_id_t'(2), KEY_NORMAL, plain_of[line], all_strobes(), error);
      check(!error, $sformatf("write of line %h answered SLVERR", line));
      check(ctr_minor[line] == minor_t'(1), "first write did not take minor 1");
      check_stored(line, KEY_NORMAL);
      read_line(line, axi_id_t'(3), KEY_NORMAL, data, error);
      check(!error && data == plain_of[line], $sformatf(
            "line %h did not read back its plaintext", line));
    end
    end_test();
  endtask

  // a stored line under a later counter reads back
  task automatic test_preloaded_read();
    line_t data;
    bit error;
    begin_test("ctr_preloaded_read");
    for (int unsigned n = 0; n < 4; n++) begin
      line_addr_t line;
      line = line_addr_t'(34'h1000 + n * 65);
      preload(line, KEY_NORMAL, major_t'(n * 3), minor_t'(5 + n), random_line());
      read_line(line, axi_id_t'(4), KEY_NORMAL, data, error);
      check(!error && data == plain_of[line], $sformatf("preloaded line %h did not read back", line
            ));
    end
    end_test();
  endtask

  // partial writes merge into the verified line, or into zeros at (0, 0)
  task automatic test_partial();
    line_t data;
    line_t update;
    bit error;
    strb_t [BEATS-1:0] strb;
    begin_test("ctr_partial_write");
    for (int unsigned n = 0; n < 4; n++) begin
      line_addr_t line;
      line = line_addr_t'(34'h2000 + n * 7);
      if (n % 2 == 0) begin
        preload(line, KEY_NORMAL, major_t'(2), minor_t'(9), random_line());
      end else begin
        plain_of[line] = '0;
      end
      for (int unsigned b = 0; b < BEATS; b++) begin
        strb[b] = strb_t'({$urandom(), $urandom()});
      end
      strb[0][0] = 1'b0;
      update = random_line();
      write_line_task(line, axi_id_t'(5), KEY_NORMAL, update, strb, error);
      check(!error, $sformatf("partial write of line %h answered SLVERR", line));
      plain_of[line] = merge(plain_of[line], update, strb);
      check_stored(line, KEY_NORMAL);
      read_line(line, axi_id_t'(6), KEY_NORMAL, data, error);
      check(!error && data == plain_of[line], $sformatf(
            "partially written line %h did not read back", line));
    end
    end_test();
  endtask

  // A flipped ciphertext bit fails the tag check. A partial write over it
  // is refused without a write or an increment.
  task automatic test_tamper();
    line_t data;
    bit error;
    line_addr_t line;
    line_t stored;
    minor_t minor;
    strb_t [BEATS-1:0] strb;
    begin_test("ctr_tag_mismatch");
    line = line_addr_t'(34'h3000);
    preload(line, KEY_NORMAL, major_t'(1), minor_t'(3), random_line());
    mem_data[line][77] = !mem_data[line][77];
    stored = mem_data[line];
    faults.delete();
    read_line(line, axi_id_t'(7), KEY_NORMAL, data, error);
    check(error && data == '0, "a tampered line was not answered SLVERR with zero data");
    drain();
    check(
        faults.size() == 1 && faults[0].kind == FAULT_DATA_TAG && faults[0].line_addr == line &&
          !faults[0].write,
        "a tag mismatch did not raise one fault of type 1");
    faults.delete();
    minor = ctr_minor[line];
    strb = all_strobes();
    strb[0][0] = 1'b0;
    write_line_task(line, axi_id_t'(8), KEY_NORMAL, random_line(), strb, error);
    check(error, "a partial write over a tampered line was not refused");
    check(ctr_minor[line] == minor, "a refused partial write incremented its counter");
    check(mem_data[line] == stored, "a refused partial write changed memory");
    drain();
    check(faults.size() == 1 && faults[0].kind == FAULT_DATA_TAG && faults[0].write,
          "a refused partial write did not raise one fault of type 1");
    faults.delete();
    end_test();
  endtask

  // a memory error is SLVERR with fault type 6
  task automatic test_memory_error();
    line_t data;
    bit error;
    line_addr_t line;
    begin_test("ctr_memory_error");
    line = line_addr_t'(34'h3100);
    preload(line, KEY_NORMAL, major_t'(0), minor_t'(2), random_line());
    mem_error[line] = 1'b1;
    faults.delete();
    read_line(line, axi_id_t'(9), KEY_NORMAL, data, error);
    check(error && data == '0, "a memory error was not answered SLVERR with zero data");
    drain();
    check(faults.size() == 1 && faults[0].kind == FAULT_DATA_MEM,
          "a memory error did not raise one fault of type 6");
    mem_error.delete(line);
    faults.delete();
    end_test();
  endtask

  // an increment answered RETRY looks up again
  task automatic test_increment_retry();
    bit error;
    line_addr_t line;
    int unsigned increments_before;
    begin_test("ctr_increment_retry");
    faults.delete();
    line = line_addr_t'(34'h3240);
    ctr_retry_once[line] = 1'b1;
    plain_of[line] = random_line();
    increments_before = increments;
    write_line_task(line, axi_id_t'(11), KEY_NORMAL, plain_of[line], all_strobes(), error);
    check(!error && increments == increments_before + 1,
          "a retried write did not complete with one increment");
    check_stored(line, KEY_NORMAL);
    drain();
    check(faults.size() == 0, "a retry raised a fault");
    end_test();
  endtask

  // Whole-line writes to a page whose major is known send no counter lookup.
  // The page then moves to the next major behind the tracker, so the next
  // write's increment is answered MAJOR and the write takes the new major.
  task automatic test_direct_major_change();
    bit error;
    line_t data;
    int unsigned lookups_before;
    int unsigned majors_before;
    int unsigned increments_before;
    begin_test("ctr_direct_major_change");
    faults.delete();

    // learn the page's major from a first write
    plain_of[page_line(32'h900, 0)] = random_line();
    write_line_task(page_line(32'h900, 0), axi_id_t'(90), KEY_NORMAL, plain_of[page_line(32'h900, 0
                    )], all_strobes(), error);
    check(!error, "the first write to the page failed");

    // write a second line without a lookup
    lookups_before = ctr_lookups;
    increments_before = increments;
    plain_of[page_line(32'h900, 1)] = random_line();
    write_line_task(page_line(32'h900, 1), axi_id_t'(90), KEY_NORMAL, plain_of[page_line(32'h900, 1
                    )], all_strobes(), error);
    check(!error && increments == increments_before + 1, "the second write did not increment once");
    check(ctr_lookups == lookups_before,
          "a whole-line write on a known page looked up its counter");
    check_stored(page_line(32'h900, 1), KEY_NORMAL);

    // move the page to major 3 as a commit would
    for (int unsigned n = 0; n < 2; n++) begin
      preload(page_line(32'h900, n), KEY_NORMAL, major_t'(3), '0, plain_of[page_line(32'h900, n)]);
    end
    for (int unsigned n = 2; n < LINES_PER_PAGE; n++) begin
      ctr_major[page_line(32'h900, n)] = major_t'(3);
      ctr_minor[page_line(32'h900, n)] = '0;
    end

    $display("[trk] a write under the old major");
    lookups_before = ctr_lookups;
    majors_before = major_answers;
    increments_before = increments;
    plain_of[page_line(32'h900, 2)] = random_line();
    write_line_task(page_line(32'h900, 2), axi_id_t'(90), KEY_NORMAL, plain_of[page_line(32'h900, 2
                    )], all_strobes(), error);
    check(!error, "the write across the major change was answered SLVERR");
    check(major_answers == majors_before + 1 && increments == increments_before + 1,
          "the write across the major change was not answered MAJOR once and then incremented");
    check(ctr_lookups == lookups_before, "the write across the major change looked up its counter");
    check_stored(page_line(32'h900, 2), KEY_NORMAL);

    $display("[trk] a write under the answered major");
    majors_before = major_answers;
    plain_of[page_line(32'h900, 3)] = random_line();
    write_line_task(page_line(32'h900, 3), axi_id_t'(90), KEY_NORMAL, plain_of[page_line(32'h900, 3
                    )], all_strobes(), error);
    check(!error && major_answers == majors_before,
          "the write after the MAJOR answer did not take the answered major");
    check_stored(page_line(32'h900, 3), KEY_NORMAL);

    // read every written line back
    for (int unsigned n = 0; n < 4; n++) begin
      read_line(page_line(32'h900, n), axi_id_t'(91), KEY_NORMAL, data, error);
      check(!error && data == plain_of[page_line(32'h900, n)], $sformatf(
            "line %0d of the page reads back wrong", n));
    end
    drain();
    check(faults.size() == 0, "the major change raised a fault");
    end_test();
  endtask

  // Whole-line and partial writes to one line, issued back to back, land in
  // order. The whole-line ones send no lookup and the partial ones do.
  task automatic test_whole_partial_row();
    bit error;
    bit errors[$];
    line_t data;
    line_addr_t line;
    int unsigned increments_before;
    begin_test("ctr_whole_partial_row");
    faults.delete();
    line = page_line(32'h901, 5);
    preload(line, KEY_NORMAL, '0, minor_t'(3), random_line());
    preload(page_line(32'h901, 6), KEY_NORMAL, '0, minor_t'(1), random_line());

    // learn the page's major
    read_line(page_line(32'h901, 6), axi_id_t'(92), KEY_NORMAL, data, error);
    check(!error && data == plain_of[page_line(32'h901, 6)], "the first read of the page failed");

    increments_before = increments;
    for (int unsigned n = 0; n < 8; n++) begin
      line_t update;
      strb_t [BEATS-1:0] strb;
      update = random_line();
      strb   = all_strobes();
      if (n % 2 == 1) begin
        for (int unsigned b = 0; b < BEATS; b++) begin
          strb[b] = strb_t'({$urandom(), $urandom()});
        end
      end
      plain_of[line] = merge(plain_of[line], update, strb);
      issue(line, 1'b1, axi_id_t'(93), KEY_NORMAL, update, strb);
    end
    wait_blines(axi_id_t'(93), 8, errors);
    check(errors.size() == 8, "not every write of the row was answered");
    foreach (errors[n]) begin
      check(!errors[n], $sformatf("write %0d of the row was answered SLVERR", n));
    end
    check(increments == increments_before + 8, "the row did not increment eight times");
    check(ctr_minor[line] == minor_t'(11), "the line did not end at minor 11");
    read_line(line, axi_id_t'(92), KEY_NORMAL, data, error);
    check(!error && data == plain_of[line], "the line reads back wrong after the row");
    check_stored(line, KEY_NORMAL);
    drain();
    check(faults.size() == 0, "the row raised a fault");
    end_test();
  endtask

  // The metadata engine refuses tags for a while, so memory's B comes first.
  // The write must hold its counter and its response until its tag is taken.
  task automatic test_tag_take_after_b();
    bit error;
    bit done;
    line_addr_t line;
    int unsigned tags_before;
    begin_test("ctr_tag_take_after_b");
    faults.delete();
    line = line_addr_t'(34'h3280);
    plain_of[line] = random_line();
    tags_before = tag_writes;
    mde_trk_tag_ready <= 1'b0;
    done = 1'b0;
    fork
      begin
        write_line_task(line, axi_id_t'(12), KEY_NORMAL, plain_of[line], all_strobes(), error);
        done = 1'b1;
      end
      begin
        // hold the tag past the write's B
        repeat (4 * int'(MEM_LATENCY)) @(posedge clk);
        check(mem_b_pending.size() == 0 && mem_writes.size() == 0,
              "the write's memory B did not come while the tag was held");
        check(!done, "a write was answered before its tag was taken");
        check(trk_mde_ctr_held, "a write without a taken tag did not hold its counter");
        mde_trk_tag_ready <= 1'b1;
      end
    join
    check(!error && tag_writes == tags_before + 1, "the write did not complete with one tag");
    check_stored(line, KEY_NORMAL);
    drain();
    check(faults.size() == 0, "a held tag raised a fault");
    end_test();
  endtask

  // A tree initialization clears the counter-mode working keys. A write that
  // has not sent its increment by then fails and never increments.
  task automatic test_key_loss_before_increment();
    bit error;
    line_addr_t line;
    int unsigned increments_before;
    int unsigned accesses_before;
    begin_test("ctr_key_loss_before_increment");
    faults.delete();
    line = line_addr_t'(34'h32c0);
    increments_before = increments;
    accesses_before = mem_accesses;
    mde_trk_lookup_ready <= 1'b0;
    fork
      write_line_task(line, axi_id_t'(13), KEY_NORMAL, random_line(), all_strobes(), error);
      begin
        // drop the key while the counter lookup waits, then bring both back
        repeat (20) @(posedge clk);
        key_ctr_valid[KEY_NORMAL] <= 1'b0;
        repeat (4) @(posedge clk);
        mde_trk_lookup_ready <= 1'b1;
        repeat (20) @(posedge clk);
        key_ctr_valid[KEY_NORMAL] <= 1'b1;
      end
    join
    check(error, "a write whose key was lost before its increment was not refused");
    check(increments == increments_before, "a write incremented after its key was lost");
    check(mem_accesses == accesses_before, "a write whose key was lost reached memory");
    drain();
    check(faults.size() == 0, "a lost key raised a fault");
    end_test();
  endtask

  // failed counter lookups and the key-wait limit
  task automatic test_refusals();
    line_t data;
    bit error;
    int unsigned accesses;
    begin_test("ctr_refusals");
    accesses = mem_accesses;
    faults.delete();
    ctr_mode = MODE_FAULT;
    read_line(line_addr_t'(34'h3300), axi_id_t'(12), KEY_NORMAL, data, error);
    check(error && data == '0, "a failed walk was not answered SLVERR");
    write_line_task(line_addr_t'(34'h3301), axi_id_t'(12), KEY_NORMAL, random_line(), all_strobes(),
                    error);
    check(error, "a write with a failed walk was not answered SLVERR");
    ctr_mode = MODE_UNAVAILABLE;
    read_line(line_addr_t'(34'h3302), axi_id_t'(12), KEY_NORMAL, data, error);
    check(error && data == '0, "a read with the tree unavailable was not answered SLVERR");
    ctr_mode = MODE_NORMAL;
    check(mem_accesses == accesses, "a refused counter lookup reached memory");
    drain();
    check(faults.size() == 0, "a refused counter lookup raised a tracker fault");
    preload(line_addr_t'(34'h3303), KEY_TIMEOUT, major_t'(0), minor_t'(1), random_line());
    read_line(line_addr_t'(34'h3303), axi_id_t'(13), KEY_TIMEOUT, data, error);
    check(error && data == '0, "a key-wait timeout was not answered SLVERR");
    drain();
    check(faults.size() == 1 && faults[0].kind == FAULT_KEY_WAIT,
          "a key-wait timeout did not raise one fault of type 8");
    faults.delete();
    end_test();
  endtask

  // many reads and writes in flight on distinct lines, with read latency
  task automatic test_concurrent();
    int unsigned latency_max;
    begin_test("ctr_concurrent");
    for (int unsigned n = 0; n < 24; n++) begin
      preload(line_addr_t'(34'h4000 + n * 5), KEY_NORMAL, major_t'(longint'(n) % 3),
              minor_t'(1 + n % 50), random_line());
    end
    latency_max = 0;
    for (int unsigned n = 0; n < 24; n++) begin
      automatic int unsigned k = n;
      fork
        begin
          line_t data;
          bit error;
          line_addr_t line;
          line = line_addr_t'(34'h4000 + k * 5);
          if (k % 3 == 2) begin
            plain_of[line] = random_line();
            write_line_task(line, axi_id_t'(16 + k), KEY_NORMAL, plain_of[line], all_strobes(),
                            error);
            check(!error, $sformatf("concurrent write of line %h failed", line));
          end else begin
            read_line(line, axi_id_t'(16 + k), KEY_NORMAL, data, error);
            check(!error && data == plain_of[line], $sformatf(
                  "concurrent read of line %h differs, error %0d, xor %h",
                  line,
                  error,
                  data ^ plain_of[line]
                  ));
          end
        end
      join_none
    end
    wait fork;
    for (int unsigned n = 2; n < 24; n += 3) begin
      check_stored(line_addr_t'(34'h4000 + n * 5), KEY_NORMAL);
    end
    end_test();
  endtask

  // A zeroize fails a read not yet released and a write not yet
  // incremented, here both before their counter answer. A write that has
  // sent its increment completes.
  task automatic test_zeroize();
    line_t data;
    bit error;
    line_addr_t line;
    line_t stored;
    int unsigned accesses;
    int unsigned increments_before;
    begin_test("ctr_zeroize");
    line = line_addr_t'(34'h6000);
    preload(line, KEY_NORMAL, major_t'(0), minor_t'(4), random_line());
    stored = mem_data[line];
    accesses = mem_accesses;
    increments_before = increments;
    mde_trk_lookup_ready <= 1'b0;
    fork
      read_line(line, axi_id_t'(21), KEY_NORMAL, data, error);
      begin
        repeat (10) @(posedge clk);
        zeroize_valid <= 1'b1;
        zeroize_slot  <= slot_t'(KEY_NORMAL);
        @(posedge clk);
        zeroize_valid <= 1'b0;
        mde_trk_lookup_ready <= 1'b1;
      end
    join
    check(error && data == '0, "a read zeroized before its lookup was not answered SLVERR");
    // A whole-line write on a page with a known major sends no lookup, so
    // hold its key answer as well.
    mde_trk_lookup_ready <= 1'b0;
    pkc_delay = 60;
    fork
      write_line_task(line, axi_id_t'(22), KEY_NORMAL, random_line(), all_strobes(), error);
      begin
        repeat (10) @(posedge clk);
        zeroize_valid <= 1'b1;
        zeroize_slot  <= slot_t'(KEY_NORMAL);
        @(posedge clk);
        zeroize_valid <= 1'b0;
        mde_trk_lookup_ready <= 1'b1;
      end
    join
    pkc_delay = PKC_LATENCY;
    check(error, "a write zeroized before its increment was not answered SLVERR");
    check(mem_accesses == accesses && mem_data[line] == stored && increments == increments_before,
          "a write zeroized before its increment reached memory or its counter");
    plain_of[line] = random_line();
    fork
      write_line_task(line, axi_id_t'(23), KEY_NORMAL, plain_of[line], all_strobes(), error);
      begin
        while (!(trk_mde_incr_valid && mde_trk_incr_ready)) begin
          @(posedge clk);
        end
        @(posedge clk);
        zeroize_valid <= 1'b1;
        zeroize_slot  <= slot_t'(KEY_NORMAL);
        @(posedge clk);
        zeroize_valid <= 1'b0;
      end
    join
    check(!error, "a write zeroized after its increment did not complete");
    check_stored(line, KEY_NORMAL);
    end_test();
  endtask

  // entries that wrote each line, in the order of their memory requests
  trk_idx_t line_writers[line_addr_t][$];

  always @(posedge clk) begin
    if (rst_n && trk_mem_req_valid && mem_trk_req_ready && trk_mem_req.write) begin
      line_writers[trk_mem_req.line_addr].push_back(trk_idx_t'(trk_mem_req.id[MEM_ID_INDEX_W-1:0]));
    end
  end

  // one run of a 4-beat WRAP burst of 32-byte beats
  function automatic run_desc_t wrap_desc(int unsigned offset, int unsigned beats, bit first,
                                          bit last);
    return
    '{
        offset: LINE_OFFSET_W'(offset),
        wrap_mask: '0,
        size: 3'd5,
        beats_m1: LINE_OFFSET_W'(beats - 1),
        burst_first: first,
        burst_last: last,
        burst_error: 1'b0
    }
    ;
  endfunction

  // strobes of the bytes from low up to high in a line
  function automatic strb_t [BEATS-1:0] byte_strobes(int unsigned low, int unsigned high);
    strb_t [BEATS-1:0] strb;
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      strb[b/STRB_W][b%STRB_W] = (b >= low) && (b <= high);
    end
    return strb;
  endfunction

  // Send a WRAP write of four 32-byte beats that starts at byte 32 of a line,
  // so that its first and last runs share that line, then a whole-line write
  // to the same line under another ID. Return the entries of the three runs
  // on the shared line in acceptance order.
  task automatic issue_wrap_pair(input line_addr_t line, input axi_id_t wrap_id,
                                 input axi_id_t whole_id, output trk_idx_t entries[3]);
    trk_idx_t other;
    issue_run(line, 1'b1, wrap_id, KEY_XTS, random_line(), byte_strobes(32, 63), POLICY_XTS,
              wrap_desc(32, 1, 1'b1, 1'b0), entries[0]);
    issue_run(line - 1'b1, 1'b1, wrap_id, KEY_XTS, random_line(), all_strobes(), POLICY_XTS,
              wrap_desc(0, 2, 1'b0, 1'b0), other);
    issue_run(line, 1'b1, wrap_id, KEY_XTS, random_line(), byte_strobes(0, 31), POLICY_XTS,
              wrap_desc(0, 1, 1'b0, 1'b1), entries[1]);
    issue_run(line, 1'b1, whole_id, KEY_XTS, random_line(), all_strobes(), POLICY_XTS,
              whole_line_desc(), entries[2]);
  endtask

  // wait for the write completions of one ID and return their errors
  task automatic wait_blines(input axi_id_t id, input int unsigned count, output bit errors[$]);
    int unsigned waited;
    waited = 0;
    errors.delete();
    while (!blines.exists(
        id
    ) || blines[id].size() < count) begin
      @(posedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        check(1'b0, $sformatf("ID %h got no write completion", id));
        return;
      end
    end
    for (int unsigned n = 0; n < count; n++) begin
      trk_bline_t completion;
      completion = blines[id].pop_front();
      errors.push_back(completion.error);
    end
  endtask

  // An XTS WRAP write whose first and last runs share a line, followed by a
  // whole-line write to that line, writes memory in acceptance order. A
  // zeroize taken as the first run writes memory drops the last run, whose
  // encryption waits for the first run's B, and so must drop the younger
  // whole-line write as well.
  task automatic test_xts_wrap_line_order();
    trk_idx_t entries[3];
    bit wrap_errors[$];
    bit whole_errors[$];
    line_addr_t line;
    begin_test("xts_wrap_line_order");
    traffic_policy = POLICY_XTS;

    $display("[trk] three writes on one line, in order");
    line = line_addr_t'(34'h7003);
    issue_wrap_pair(line, axi_id_t'(8'h38), axi_id_t'(8'h10), entries);
    wait_blines(axi_id_t'(8'h38), 3, wrap_errors);
    wait_blines(axi_id_t'(8'h10), 1, whole_errors);
    check(
        wrap_errors.size() == 3 && wrap_errors[0] == 1'b0 && wrap_errors[1] == 1'b0 &&
          wrap_errors[2] == 1'b0,
        "the WRAP write was answered SLVERR");
    check(whole_errors.size() == 1 && !whole_errors[0], "the whole-line write was answered SLVERR");
    check(line_writers.exists(line) && line_writers[line].size() == 3, $sformatf(
          "line %h was not written three times", line));
    if (line_writers.exists(line) && line_writers[line].size() == 3) begin
      for (int unsigned n = 0; n < 3; n++) begin
        check(line_writers[line][n] == entries[n], $sformatf(
              "write %0d of line %h came from entry %0d, expected entry %0d",
              n,
              line,
              line_writers[line][n],
              entries[n]
              ));
      end
    end

    $display("[trk] the same writes, zeroized as the first run writes memory");
    line = line_addr_t'(34'h7013);
    fork
      issue_wrap_pair(line, axi_id_t'(8'h39), axi_id_t'(8'h11), entries);
      begin
        while (!line_writers.exists(
            line
        )) begin
          @(posedge clk);
        end
        zeroize_valid <= 1'b1;
        zeroize_slot  <= slot_t'(KEY_XTS);
        @(posedge clk);
        zeroize_valid <= 1'b0;
      end
    join
    wait_blines(axi_id_t'(8'h39), 3, wrap_errors);
    wait_blines(axi_id_t'(8'h11), 1, whole_errors);
    check(wrap_errors.size() == 3 && !wrap_errors[0] && wrap_errors[2],
          "the zeroize did not keep the first run and drop the last one");
    check(whole_errors.size() == 1 && whole_errors[0],
          "the whole-line write behind the dropped run was not dropped");
    check(line_writers[line].size() == 1 && line_writers[line][0] == entries[0], $sformatf(
          "line %h was written by other than the first run", line));
    drain();
    traffic_policy = POLICY_CTR;
    end_test();
  endtask

  // a write holds its counter from its increment to memory's B
  always @(posedge clk) begin
    if (rst_n && mde_trk_incr_answer_valid && (mde_trk_incr_answer.status == CTR_INCR_OK)) begin
      check(trk_mde_ctr_held == 1'b0 || trk_mde_ctr_held == 1'b1, "held flag unknown");
    end
    if (rst_n && $past(
            mde_trk_incr_answer_valid
        ) && ($past(
            mde_trk_incr_answer.status
        ) == CTR_INCR_OK)) begin
      check(trk_mde_ctr_held, "no counter held after an increment");
    end
  end

  // re-encryption jobs seen at the ports, time from overflow to end
  bit job_active;
  longint unsigned job_start;
  longint unsigned job_cycles[$];
  int unsigned job_commits;
  int unsigned job_ends;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_active <= 1'b0;
    end else begin
      if (mde_trk_incr_answer_valid && (mde_trk_incr_answer.status == CTR_INCR_OVERFLOW) &&
          !job_active) begin
        job_active <= 1'b1;
        job_start  <= cycle;
      end
      if (trk_regs_reenc_commit) begin
        job_commits++;
        check(job_active, "commit pulse without a job");
      end
      if (trk_regs_reenc_done) begin
        job_ends++;
        job_active <= 1'b0;
        job_cycles.push_back(cycle - job_start);
      end
    end
  end

  function automatic line_addr_t page_line(int unsigned page, int unsigned line);
    return line_addr_t'(page) * LINES_PER_PAGE + line_addr_t'(line);
  endfunction

  // Fill a page at a major: written lines at random minors, a few lines at
  // 127, and at major 0 every third line never written.
  task automatic fill_page(input int unsigned page, input major_t major,
                           input int unsigned top_lines[$]);
    for (int unsigned n = 0; n < LINES_PER_PAGE; n++) begin
      line_addr_t line;
      line = page_line(page, n);
      if (n inside {top_lines}) begin
        preload(line, KEY_NORMAL, major, minor_t'(127), random_line());
      end else if (major == '0 && n % 3 == 1) begin
        plain_of[line] = '0;
      end else begin
        preload(line, KEY_NORMAL, major, minor_t'(1 + $urandom_range(120)), random_line());
      end
    end
  endtask

  // wait for the job to end
  task automatic wait_job_end(input int unsigned ends);
    int unsigned waited;
    waited = 0;
    while (job_ends < ends && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(job_ends >= ends, "the re-encryption job did not end");
  endtask

  // every line of the page in memory and in its tag, then read back
  task automatic check_page(input int unsigned page, input major_t major);
    line_t data;
    bit error;
    for (int unsigned n = 0; n < LINES_PER_PAGE; n++) begin
      line_addr_t line;
      line = page_line(page, n);
      check(ctr_major[line] == major, $sformatf("line %h is not at major %0d", line, major));
      check_stored(line, KEY_NORMAL);
    end
    for (int unsigned n = 0; n < LINES_PER_PAGE; n++) begin
      line_addr_t line;
      line = page_line(page, n);
      read_line(line, axi_id_t'(40), KEY_NORMAL, data, error);
      check(!error && data == plain_of[line], $sformatf("line %h reads back wrong", line));
    end
  endtask

  // One write at minor 127 re-encrypts a page with written and never-written lines.
  task automatic test_overflow_page();
    bit error;
    line_addr_t line;
    int unsigned ends;
    begin_test("ctr_overflow_page");
    faults.delete();
    fill_page(32'h800, '0, '{5});
    line = page_line(32'h800, 5);
    plain_of[line] = random_line();
    ends = job_ends;
    write_line_task(line, axi_id_t'(41), KEY_NORMAL, plain_of[line], all_strobes(), error);
    check(!error, "the write at minor 127 was answered SLVERR");
    wait_job_end(ends + 1);
    check(ctr_minor[line] == '0, "the triggering write did not take minor 0");
    $display("[trk] overflow job: %0d cycles from overflow to end, %0d slots", job_cycles[$],
             REENC_SLOTS);
    drain();
    check_page(32'h800, major_t'(1));
    check(faults.size() == 0, "the job raised a fault");
    end_test();
  endtask

  // reads and writes to the page while its job runs
  task automatic test_overflow_traffic();
    bit error;
    line_addr_t line;
    int unsigned ends;
    begin_test("ctr_overflow_traffic");
    fill_page(32'h801, major_t'(2), '{9});
    line = page_line(32'h801, 9);
    plain_of[line] = random_line();
    ends = job_ends;
    fork
      begin
        write_line_task(line, axi_id_t'(42), KEY_NORMAL, plain_of[line], all_strobes(), error);
        check(!error, "the write at minor 127 was answered SLVERR");
      end
      begin
        repeat (20) @(posedge clk);
        for (int unsigned n = 0; n < 6; n++) begin
          automatic int unsigned k = n;
          fork
            begin
              line_t data;
              bit read_error;
              read_line(page_line(32'h801, 10 + k), axi_id_t'(43 + k), KEY_NORMAL, data,
                        read_error);
              check(!read_error && data == plain_of[page_line(32'h801, 10+k)],
                    "a read during the job failed");
            end
            begin
              bit write_error;
              plain_of[page_line(32'h801, 20+k)] = random_line();
              write_line_task(page_line(32'h801, 20 + k), axi_id_t'(50 + k), KEY_NORMAL,
                              plain_of[page_line(32'h801, 20+k)], all_strobes(), write_error);
              check(!write_error, "a write during the job failed");
            end
          join_none
        end
        wait fork;
      end
    join
    wait_job_end(ends + 1);
    drain();
    for (int unsigned n = 20; n < 26; n++) begin
      check(ctr_minor[page_line(32'h801, n)] == minor_t'(1),
            "a write held by the job did not take minor 1 of the new major");
    end
    check_page(32'h801, major_t'(3));
    end_test();
  endtask

  // two whole writes at minor 127 on one page
  task automatic test_overflow_two_writes();
    bit error_a;
    bit error_b;
    line_addr_t line_a;
    line_addr_t line_b;
    int unsigned commits_before;
    int unsigned ends;
    begin_test("ctr_overflow_two_writes");
    fill_page(32'h802, '0, '{3, 4});
    line_a = page_line(32'h802, 3);
    line_b = page_line(32'h802, 4);
    plain_of[line_a] = random_line();
    plain_of[line_b] = random_line();
    commits_before = job_commits;
    ends = job_ends;
    fork
      write_line_task(line_a, axi_id_t'(60), KEY_NORMAL, plain_of[line_a], all_strobes(), error_a);
      write_line_task(line_b, axi_id_t'(61), KEY_NORMAL, plain_of[line_b], all_strobes(), error_b);
    join
    check(!error_a && !error_b, "a write at minor 127 was answered SLVERR");
    wait_job_end(ends + 1);
    drain();
    check(job_commits == commits_before + 1, "two writes at 127 did not give exactly one job");
    check(
        {ctr_minor[line_a], ctr_minor[line_b]} == {7'd0, 7'd1} ||
          {ctr_minor[line_a], ctr_minor[line_b]} == {7'd1, 7'd0},
        "the two writes did not end at minors 0 and 1");
    check_page(32'h802, major_t'(1));
    end_test();
  endtask

  // two partial writes at minor 127 on one page, then with a read behind them
  task automatic test_overflow_partial_pair();
    bit error_a;
    bit error_b;
    line_t data;
    bit read_error;
    line_t update_a;
    line_t update_b;
    strb_t [BEATS-1:0] strb;
    int unsigned ends;
    begin_test("murphi_overflow_partial_pair");
    for (int unsigned round = 0; round < 2; round++) begin
      automatic int unsigned page = 32'h803 + round;
      automatic line_addr_t  first = page_line(page, round);
      automatic line_addr_t  second = page_line(page, 1 - round);
      fill_page(page, '0, '{0, 1});
      ends = job_ends;
      update_a = random_line();
      update_b = random_line();
      strb = all_strobes();
      strb[0][0] = 1'b0;
      fork
        write_line_task(first, axi_id_t'(1), KEY_NORMAL, update_a, strb, error_a);
        begin
          repeat (2) @(posedge clk);
          write_line_task(second, axi_id_t'(1), KEY_NORMAL, update_b, strb, error_b);
        end
        begin
          if (round == 1) begin
            repeat (4) @(posedge clk);
            read_line(second, axi_id_t'(1), KEY_NORMAL, data, read_error);
            check(!read_error, "the read behind the partial writes failed");
          end
        end
      join
      check(!error_a && !error_b, "a partial write at minor 127 was answered SLVERR");
      plain_of[first]  = merge(plain_of[first], update_a, strb);
      plain_of[second] = merge(plain_of[second], update_b, strb);
      wait_job_end(ends + 1);
      drain();
      check_page(page, major_t'(1));
    end
    end_test();
  endtask

  // an overflow on a second page waits for the running job
  task automatic test_overflow_second_page();
    bit error_a;
    bit error_b;
    int unsigned commits_before;
    int unsigned ends;
    begin_test("ctr_overflow_second_page");
    fill_page(32'h805, '0, '{7});
    fill_page(32'h806, '0, '{8});
    plain_of[page_line(32'h805, 7)] = random_line();
    plain_of[page_line(32'h806, 8)] = random_line();
    commits_before = job_commits;
    ends = job_ends;
    fork
      write_line_task(page_line(32'h805, 7), axi_id_t'(62), KEY_NORMAL, plain_of[page_line(
                      32'h805, 7)], all_strobes(), error_a);
      begin
        repeat (30) @(posedge clk);
        write_line_task(page_line(32'h806, 8), axi_id_t'(63), KEY_NORMAL, plain_of[page_line(
                        32'h806, 8)], all_strobes(), error_b);
      end
    join
    check(!error_a && !error_b, "a write at minor 127 was answered SLVERR");
    wait_job_end(ends + 2);
    drain();
    check(job_commits == commits_before + 2, "two pages did not give two jobs");
    check_page(32'h805, major_t'(1));
    check_page(32'h806, major_t'(1));
    end_test();
  endtask

  // A line that fails its tag check during the job is logged and left as it is.
  task automatic test_overflow_tampered_line();
    bit error;
    line_t data;
    line_addr_t line;
    line_addr_t bad;
    line_t stored;
    int unsigned ends;
    begin_test("ctr_overflow_tampered_line");
    fill_page(32'h808, '0, '{6});
    bad = page_line(32'h808, 12);
    mem_data[bad][17] = !mem_data[bad][17];
    stored = mem_data[bad];
    line = page_line(32'h808, 6);
    plain_of[line] = random_line();
    faults.delete();
    ends = job_ends;
    write_line_task(line, axi_id_t'(65), KEY_NORMAL, plain_of[line], all_strobes(), error);
    check(!error, "the write at minor 127 was answered SLVERR");
    wait_job_end(ends + 1);
    drain();
    check(
        faults.size() == 1 && faults[0].kind == FAULT_DATA_TAG && faults[0].internal &&
          faults[0].line_addr == bad,
        "the tampered line did not raise one internal fault of type 1");
    check(mem_data[bad] == stored, "the job rewrote a line that failed its check");
    read_line(bad, axi_id_t'(66), KEY_NORMAL, data, error);
    check(error && data == '0, "the tampered line did not fail when read after the job");
    for (int unsigned n = 0; n < LINES_PER_PAGE; n++) begin
      if (n != 12) begin
        check_stored(page_line(32'h808, n), KEY_NORMAL);
      end
    end
    faults.delete();
    end_test();
  endtask

  // one line written 130 times with reads between, across the minor overflow
  task automatic test_same_line_rewrite();
    bit error;
    line_t data;
    line_addr_t target;
    int unsigned ends;
    begin_test("ctr_same_line_rewrite");
    target = page_line(32'h809, 9);
    for (int unsigned n = 0; n < LINES_PER_PAGE; n++) begin
      plain_of[page_line(32'h809, n)] = '0;
    end
    for (int unsigned n = 0; n < LINES_PER_PAGE; n += 3) begin
      if (n != 9) begin
        plain_of[page_line(32'h809, n)] = random_line();
        write_line_task(page_line(32'h809, n), axi_id_t'(67), KEY_NORMAL, plain_of[page_line(
                        32'h809, n)], all_strobes(), error);
        check(!error, "a write to the page failed");
      end
    end
    ends = job_ends;
    for (int unsigned round = 0; round < 130; round++) begin
      plain_of[target] = random_line();
      write_line_task(target, axi_id_t'(68), KEY_NORMAL, plain_of[target], all_strobes(), error);
      check(!error, $sformatf("write %0d to the line failed", round));
      read_line(target, axi_id_t'(69), KEY_NORMAL, data, error);
      check(!error && data == plain_of[target], $sformatf("read after write %0d differs", round));
    end
    wait_job_end(ends + 1);
    drain();
    check(ctr_major[target] == major_t'(1) && ctr_minor[target] == minor_t'(2),
          "the line did not end at counter (1, 2) after 130 writes");
    check_page(32'h809, major_t'(1));
    end_test();
  endtask

  // A zeroize before the commit abandons the job and leaves the page alone.
  task automatic test_overflow_zeroize();
    bit error;
    line_t stored[LINES_PER_PAGE];
    line_addr_t line;
    int unsigned commits_before;
    int unsigned ends;
    begin_test("ctr_overflow_zeroize_abandon");
    fill_page(32'h807, '0, '{2});
    for (int unsigned n = 0; n < LINES_PER_PAGE; n++) begin
      stored[n] = mem_data.exists(page_line(32'h807, n)) ? mem_data[page_line(32'h807, n)] : '0;
    end
    line = page_line(32'h807, 2);
    commits_before = job_commits;
    ends = job_ends;
    pkc_delay = 60;
    fork
      write_line_task(line, axi_id_t'(64), KEY_NORMAL, random_line(), all_strobes(), error);
      begin
        while (!(mde_trk_incr_answer_valid &&
                 mde_trk_incr_answer.status == CTR_INCR_OVERFLOW)) begin
          @(posedge clk);
        end
        repeat (10) @(posedge clk);
        zeroize_valid <= 1'b1;
        zeroize_slot  <= slot_t'(KEY_NORMAL);
        @(posedge clk);
        zeroize_valid <= 1'b0;
      end
    join
    pkc_delay = PKC_LATENCY;
    check(error, "the write whose job was abandoned was not answered SLVERR");
    wait_job_end(ends + 1);
    drain();
    check(job_commits == commits_before, "an abandoned job committed");
    for (int unsigned n = 0; n < LINES_PER_PAGE; n++) begin
      check((mem_data.exists(page_line(32'h807, n)) ? mem_data[page_line(32'h807, n
            )] : '0) == stored[n] && (!ctr_major.exists(page_line(32'h807, n)
            ) || ctr_major[page_line(32'h807, n)] == '0), "an abandoned job changed the page");
    end
    check(ctr_minor[line] == minor_t'(127), "an abandoned job changed the trigger's counter");
    plain_of[line] = random_line();
    ends = job_ends;
    write_line_task(line, axi_id_t'(64), KEY_NORMAL, plain_of[line], all_strobes(), error);
    check(!error, "the write after an abandoned job failed");
    wait_job_end(ends + 1);
    drain();
    check_page(32'h807, major_t'(1));
    end_test();
  endtask

  // A zeroize after the commit lets the job and its triggering write complete.
  task automatic test_overflow_zeroize_committed();
    bit error;
    line_addr_t line;
    int unsigned commits_before;
    int unsigned ends;
    begin_test("ctr_overflow_zeroize_committed");
    fill_page(32'h80b, major_t'(1), '{4});
    line = page_line(32'h80b, 4);
    plain_of[line] = random_line();
    commits_before = job_commits;
    ends = job_ends;
    fork
      write_line_task(line, axi_id_t'(71), KEY_NORMAL, plain_of[line], all_strobes(), error);
      begin
        while (!trk_regs_reenc_commit) begin
          @(posedge clk);
        end
        repeat (3) @(posedge clk);
        $display("[trk] zeroize %0d cycles after the commit", 3);
        zeroize_valid <= 1'b1;
        zeroize_slot  <= slot_t'(KEY_NORMAL);
        @(posedge clk);
        zeroize_valid <= 1'b0;
      end
    join
    check(!error, "the triggering write of a committed job was answered SLVERR");
    wait_job_end(ends + 1);
    drain();
    check(job_commits == commits_before + 1, "the job did not commit once");
    check(ctr_minor[line] == '0, "the triggering write did not take minor 0");
    check_page(32'h80b, major_t'(2));
    end_test();
  endtask

  // Longest run of cycles in which the job asked for a shared port and was
  // refused. The memory port counts only cycles in which it could take the job.
  localparam int unsigned TURN_WAIT = 16;

  int unsigned lanes_waited;
  int unsigned ghash_waited;
  int unsigned data_rd_waited;
  int unsigned mem_waited;
  int unsigned lanes_wait_max;
  int unsigned ghash_wait_max;
  int unsigned data_rd_wait_max;
  int unsigned mem_wait_max;

  function automatic int unsigned wait_run(int unsigned run, bit waiting);
    return waiting ? run + 1 : 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      lanes_waited   <= 0;
      ghash_waited   <= 0;
      data_rd_waited <= 0;
      mem_waited     <= 0;
    end else begin
      lanes_waited <= wait_run(lanes_waited, u_dut.reenc_lanes_valid && !u_dut.reenc_lanes_grant);
      ghash_waited <= wait_run(ghash_waited, u_dut.reenc_ghash_want && !u_dut.reenc_ghash_grant);
      data_rd_waited <= wait_run(
          data_rd_waited, u_dut.reenc_data_rd_valid && !u_dut.reenc_data_rd_grant
      );
      if (!u_dut.reenc_mem_valid || u_dut.reenc_mem_grant) begin
        mem_waited <= 0;
      end else if (u_dut.mem_issue_en &&
                   (!u_dut.reenc_mem_req.write || u_dut.write_queue_in_ready)) begin
        mem_waited <= mem_waited + 1;
      end
      lanes_wait_max   <= (lanes_waited > lanes_wait_max) ? lanes_waited : lanes_wait_max;
      ghash_wait_max   <= (ghash_waited > ghash_wait_max) ? ghash_waited : ghash_wait_max;
      data_rd_wait_max <= (data_rd_waited > data_rd_wait_max) ? data_rd_waited : data_rd_wait_max;
      mem_wait_max     <= (mem_waited > mem_wait_max) ? mem_waited : mem_wait_max;
    end
  end

  // A job under whole-line writes to other pages, sent as fast as the
  // tracker takes them, gets each shared port within TURN_WAIT cycles.
  task automatic test_overflow_fairness();
    localparam int unsigned FLOOD_PAGES = 4;
    localparam int unsigned FLOOD_LIMIT = 40000;
    bit error;
    bit flood_stop;
    line_addr_t line;
    int unsigned ends;
    int unsigned sent;
    int unsigned answered;
    int unsigned refused;
    longint unsigned flood_start;
    begin_test("ctr_overflow_fairness");
    fill_page(32'h80a, major_t'(1), '{12});
    for (int unsigned page = 0; page < FLOOD_PAGES; page++) begin
      for (int unsigned n = 0; n < LINES_PER_PAGE; n++) begin
        preload(page_line(32'h810 + page, n), KEY_NORMAL, '0, minor_t'(1), random_line());
      end
    end
    line = page_line(32'h80a, 12);
    plain_of[line] = random_line();
    ends = job_ends;
    flood_stop = 1'b0;
    sent = 0;
    answered = 0;
    refused = 0;
    fork
      begin
        write_line_task(line, axi_id_t'(70), KEY_NORMAL, plain_of[line], all_strobes(), error);
        check(!error, "the write at minor 127 was answered SLVERR");
      end

      // Reserve an entry in every cycle the tracker offers one. Each request is
      // inserted LOOKUP_STAGES cycles after its reservation and its data
      // follows at one beat per cycle. Driven on the falling edge, so that the
      // offered index is stable.
      begin
        trk_idx_t insert_idx[$];
        line_addr_t insert_line[$];
        longint unsigned insert_due[$];
        trk_wbeat_t beats[$];
        while (!(mde_trk_incr_answer_valid && mde_trk_incr_answer.status == CTR_INCR_OVERFLOW)) begin
          @(posedge clk);
        end
        issue_lock.get(1);
        flood_start = cycle;
        $display("[trk] job started, writes to %0d other pages at full rate", FLOOD_PAGES);
        while (!flood_stop || insert_idx.size() != 0 || beats.size() != 0) begin
          @(negedge clk);
          fe_trk_alloc_valid = 1'b0;
          lkp_trk_req_valid  = 1'b0;
          fe_trk_wbeat_valid = 1'b0;
          if (beats.size() != 0) begin
            fe_trk_wbeat_valid = 1'b1;
            fe_trk_wbeat = beats.pop_front();
          end
          if (insert_idx.size() != 0 && insert_due[0] <= cycle) begin
            trk_idx_t idx;
            line_t data;
            idx = insert_idx.pop_front();
            lkp_trk_req_valid = 1'b1;
            lkp_trk_req.req = '{
                line_addr: insert_line.pop_front(),
                write: 1'b1,
                id: axi_id_t'(128 + sent % 64),
                idx: idx,
                desc: '{
                    offset: '0,
                    wrap_mask: '0,
                    size: 3'(BEAT_SIZE),
                    beats_m1: LINE_OFFSET_W'(BEATS - 1),
                    burst_first: 1'b1,
                    burst_last: 1'b1,
                    burst_error: 1'b0
                }
            };
            lkp_trk_req.attr = '{
                policy: POLICY_CTR,
                key_id: KEY_NORMAL,
                tree_closed: 1'b0,
                access_fault: 1'b0
            };
            plain_of[lkp_trk_req.req.line_addr] = random_line();
            data = plain_of[lkp_trk_req.req.line_addr];
            void'(insert_due.pop_front());
            for (int unsigned b = 0; b < BEATS; b++) begin
              beats.push_back('{idx: idx, beat: beat_idx_t'(b), data: data[DATA_W*b+:DATA_W],
                              strb: '1});
            end
            sent++;
          end
          if (!flood_stop && trk_fe_alloc_ready && beats.size() + BEATS * insert_idx.size() < 4 * BEATS) begin
            fe_trk_alloc_valid = 1'b1;
            insert_idx.push_back(trk_fe_alloc_idx);
            insert_line.push_back(page_line(
                                  32'h810 + (sent + insert_idx.size()) % FLOOD_PAGES,
                                  ((sent + insert_idx.size()) / FLOOD_PAGES) % LINES_PER_PAGE
                                  ));
            insert_due.push_back(cycle + longint'(LOOKUP_STAGES));
          end
          if (job_ends > ends || cycle - flood_start > longint'(FLOOD_LIMIT)) begin
            flood_stop = 1'b1;
          end
        end
        @(negedge clk);
        fe_trk_alloc_valid = 1'b0;
        lkp_trk_req_valid  = 1'b0;
        fe_trk_wbeat_valid = 1'b0;
        issue_lock.put(1);
      end
    join
    check(job_ends > ends, $sformatf(
          "the job did not end within %0d cycles of full-rate traffic", FLOOD_LIMIT));
    $display("[trk] fairness: job %0d cycles, %0d writes to other pages during it", job_cycles[$],
             sent);
    $display("[trk] fairness: longest job wait for lanes %0d, GHASH %0d, key bank %0d, memory %0d",
             lanes_wait_max, ghash_wait_max, data_rd_wait_max, mem_wait_max);
    check(
        lanes_wait_max <= TURN_WAIT && ghash_wait_max <= TURN_WAIT &&
          data_rd_wait_max <= TURN_WAIT && mem_wait_max <= TURN_WAIT,
        $sformatf("the job waited more than %0d cycles for a shared port", TURN_WAIT));
    for (int unsigned waited = 0; answered < sent && waited < WAIT_LIMIT; waited++) begin
      @(posedge clk);
      for (int unsigned k = 128; k < 192; k++) begin
        while (blines.exists(
            axi_id_t'(k)
        ) && blines[axi_id_t'(k)].size() != 0) begin
          trk_bline_t completion;
          completion = blines[axi_id_t'(k)].pop_front();
          answered++;
          refused += int'(completion.error);
        end
      end
    end
    drain();
    check(answered == sent && refused == 0, $sformatf(
          "%0d of %0d writes to other pages answered, %0d with SLVERR", answered, sent, refused));
    check_page(32'h80a, major_t'(2));
    for (int unsigned page = 0; page < FLOOD_PAGES; page++) begin
      for (int unsigned n = 0; n < LINES_PER_PAGE; n += 7) begin
        check_stored(page_line(32'h810 + page, n), KEY_NORMAL);
      end
    end
    end_test();
  endtask

  // Random reads, whole and partial writes over a few lines, many in flight,
  // with memory stalls. Expected data follows the order of acceptance.
  task automatic test_random();
    int unsigned in_flight;
    begin_test("ctr_random_mix");
    mem_stall = 1'b1;
    in_flight = 0;
    for (int unsigned n = 0; n < 16; n++) begin
      line_addr_t line;
      line = line_addr_t'(34'h7000 + n * 9);
      if (n % 2 == 0) begin
        preload(line, KEY_NORMAL, major_t'(1), minor_t'(2), random_line());
      end else begin
        plain_of[line] = '0;
      end
    end
    for (int unsigned n = 0; n < 240; n++) begin
      line_addr_t line;
      axi_id_t id;
      int unsigned kind;
      line_t update;
      line_t expected;
      strb_t [BEATS-1:0] strb;
      line = line_addr_t'(34'h7000 + $urandom_range(15) * 9);
      id = axi_id_t'(32 + n % 64);
      kind = $urandom_range(2);
      update = random_line();
      strb = all_strobes();
      if (kind == 2) begin
        for (int unsigned b = 0; b < BEATS; b++) begin
          strb[b] = strb_t'({$urandom(), $urandom()});
        end
      end
      while (in_flight >= 12) begin
        @(posedge clk);
      end
      if ($test$plusargs("trace")) begin
        $display("[trk] cycle %0d op %0d kind %0d line %h id %h", cycle, n, kind, line, id);
      end
      if (kind == 0) begin
        expected = plain_of[line];
        issue(line, 1'b0, id, KEY_NORMAL, '0, '0);
      end else begin
        plain_of[line] = merge(plain_of[line], update, strb);
        issue(line, 1'b1, id, KEY_NORMAL, update, strb);
      end
      in_flight++;
      fork
        automatic line_addr_t wait_line = line;
        automatic axi_id_t wait_id = id;
        automatic bit wait_read = (kind == 0);
        automatic line_t wait_expected = expected;
        begin
          int unsigned waited;
          waited = 0;
          if (wait_read) begin
            while (!rbeats.exists(
                wait_id
            ) || rbeats[wait_id].size() < BEATS) begin
              @(posedge clk);
              waited++;
              if (waited > WAIT_LIMIT) begin
                break;
              end
            end
            if (waited > WAIT_LIMIT) begin
              check(1'b0, $sformatf("random read of line %h got no response", wait_line));
            end else begin
              line_t data;
              bit error;
              error = 1'b0;
              for (int unsigned b = 0; b < BEATS; b++) begin
                trk_rbeat_t beat;
                beat = rbeats[wait_id].pop_front();
                data[DATA_W*b+:DATA_W] = beat.data;
                error = error || beat.error;
              end
              check(!error && data == wait_expected, $sformatf(
                    "random read of line %h differs, error %0d, id %h", wait_line, error, wait_id));
            end
          end else begin
            while (!blines.exists(
                wait_id
            ) || blines[wait_id].size() == 0) begin
              @(posedge clk);
              waited++;
              if (waited > WAIT_LIMIT) begin
                break;
              end
            end
            if (waited > WAIT_LIMIT) begin
              check(1'b0, $sformatf("random write of line %h got no completion", wait_line));
            end else begin
              trk_bline_t completion;
              completion = blines[wait_id].pop_front();
              check(!completion.error, $sformatf("random write of line %h failed", wait_line));
            end
          end
          in_flight--;
        end
      join_none
    end
    wait fork;
    mem_stall = 1'b0;
    for (int unsigned n = 0; n < 16; n++) begin
      line_addr_t line;
      line = line_addr_t'(34'h7000 + n * 9);
      if (ctr_minor.exists(line) && ctr_minor[line] != '0) begin
        check_stored(line, KEY_NORMAL);
      end
    end
    end_test();
  endtask

  // latency of a lone read, last memory beat to last response beat
  task automatic test_latency();
    line_t data;
    bit error;
    line_addr_t line;
    longint unsigned tracker_latency;
    begin_test("ctr_read_latency");
    line = line_addr_t'(34'h5000);
    preload(line, KEY_NORMAL, major_t'(0), minor_t'(7), random_line());
    drain();
    read_line(line, axi_id_t'(20), KEY_NORMAL, data, error);
    check(!error && data == plain_of[line], "latency read differs");
    tracker_latency = rlast_cycle[axi_id_t'(20)] - last_rbeat_cycle;
    $display("[trk] read latency: %0d cycles in the tracker, %0d at the top level ports",
             tracker_latency, tracker_latency + TOP_EXTRA_LATENCY);
    end_test();
  endtask

  initial begin
    int unsigned seed;
    string seed_name;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("seed_name=%s", seed_name)) begin
      seed_name = "unnamed";
    end
    process::self().srandom(seed);
    $display("[trk] %0d beats per line, %0d entries, seed %s (%0d)", BEATS, TRACKERS, seed_name,
             seed);
    cycle = 0;
    ctr_mode = MODE_NORMAL;
    mde_trk_lookup_ready = 1'b1;
    mde_trk_incr_ready = 1'b1;
    mde_trk_tag_ready = 1'b1;
    key_ctr_valid = '1;
    mde_trk_commit_ready = 1'b1;
    mde_trk_tag_read_ready = 1'b1;
    pkc_delay = PKC_LATENCY;
    fe_trk_alloc_valid = 1'b0;
    lkp_trk_req_valid = 1'b0;
    lkp_trk_req = '0;
    fe_trk_wbeat_valid = 1'b0;
    fe_trk_wbeat = '0;
    zeroize_valid = 1'b0;
    zeroize_slot = '0;
    traffic_policy = POLICY_CTR;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    test_zero_read();
    test_write_read();
    test_preloaded_read();
    test_partial();
    test_tamper();
    test_memory_error();
    test_increment_retry();
    test_direct_major_change();
    test_whole_partial_row();
    test_tag_take_after_b();
    test_key_loss_before_increment();
    test_refusals();
    test_concurrent();
    test_zeroize();
    test_xts_wrap_line_order();
    test_random();
    test_latency();
    test_overflow_page();
    test_overflow_traffic();
    test_overflow_two_writes();
    test_overflow_partial_pair();
    test_overflow_second_page();
    test_overflow_tampered_line();
    test_same_line_rewrite();
    test_overflow_zeroize();
    test_overflow_zeroize_committed();
    test_overflow_fairness();

    $display("[trk] %0d increments, %0d tags, %0d read events, %0d write events, %0d errors",
             increments, tag_writes, read_events, write_events, error_events);
    $display("[trk] %0d jobs committed, %0d ended", job_commits, job_ends);
    $display("[trk] %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // stop a run that never ends
  initial begin
    #(2 * RUN_LIMIT);
    $display("FAIL run stopped: no end after %0d cycles", RUN_LIMIT);
    $display("[trk] %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
