// Page-key cache testbench

module cie_pkc_tb
  import cie_pkg::*;
  import cie_pkc_pkg::*;
#(
    parameter int unsigned RESERVE = TREE_RESERVE
);

  localparam int unsigned DATA_KEYS = 4;
  localparam int unsigned PAGES = 4;
  localparam int unsigned MAJORS = 2;
  localparam int unsigned TAG_PAGES = 6;
  localparam int unsigned TAG_EPOCHS = 2;
  localparam int unsigned DERIVE_LATENCY = 40;
  localparam int unsigned CYCLE_LIMIT = 400000;
  localparam int unsigned TIMEOUT_ANSWER_CYCLES = 256;
  localparam int unsigned DRAIN_LIMIT = 20000;
  localparam int unsigned LANE_LATENCY = cie_aes_pkg::AES_LATENCY;
  localparam int unsigned UPPER_KEYS = 6;
  localparam int unsigned CHURN_LOOKUPS = 2 * PKC_ENTRIES;
  localparam int unsigned CHURN_ROUNDS = 4;
  localparam int unsigned CHURN_DERIVE_LATENCY = 4;

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [4*128-1:0] four_blocks_t;

  import "DPI-C" function int cie_pkc_ref_encrypt(
    input  bit [255:0] key,
    input  bit [127:0] in,
    output bit [127:0] out
  );

  import "DPI-C" function int cie_pkc_ref_kdf(
    input  bit     [255:0] working_key,
    input  int             domain,
    input  longint         object,
    input  longint         epoch,
    input  int             blocks,
    output bit     [511:0] out
  );

  import "DPI-C" function int cie_pkc_ref_powers(
    input  bit [255:0] key,
    output bit [639:0] out
  );

  import "DPI-C" function int cie_pkc_ref_block_tag(
    input  bit     [255:0] tree_key,
    input  longint         page,
    input  bit     [511:0] line,
    output longint         tag
  );

  import "DPI-C" function int cie_pkc_ref_node_tag(
    input  bit     [255:0] tree_key,
    input  int             level,
    input  longint         index,
    input  bit     [511:0] line,
    output longint         tag
  );

  // a lookup waiting for its answer, then for its bank check
  typedef struct {
    bit busy;
    bit ctr;
    key_id_t key_id;
    page_addr_t page;
    major_t major;
    pkc_status_e expect_status;
    bit answered;
    longint unsigned asked;
    longint unsigned stalled_before;
  } lookup_t;

  typedef struct {
    trk_idx_t idx;
    pkc_idx_t entry;
  } check_t;

  typedef struct {
    logic [META_TAG_OP_W-1:0] op;
    bit key_valid;
    logic [NODE_TAG_W-1:0] value;
    longint unsigned stalled_before;
  } tag_expect_t;

  typedef struct {
    longint unsigned due;
    logic [MDU_TAG_W-1:0] tag;
    block_t [3:0] key;
  } job_t;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int unsigned seed;
  string seed_name;
  int unsigned passed;
  int unsigned failed;

  // key store state as the cache sees it
  key256_t working_xts[SLOTS];
  key256_t working_ctr[SLOTS];
  logic [KEY_IDS-1:0] xts_valid;
  logic [SLOTS-1:0] ctr_valid;
  gen_t [SLOTS-1:0] gen;
  job_t jobs[$];
  int unsigned xts_derivations[KEY_IDS];
  int unsigned derivations;
  int unsigned misses;

  // tracker side
  lookup_t lookups[TRACKERS];
  check_t checks[$];
  check_t reading;
  bit reading_valid;
  check_t checking;
  bit checking_valid;
  tag_expect_t tag_expects[$];

  // traffic switches
  bit lookups_on;
  logic stalled;
  logic stalled_q;
  logic [31:0] wait_limit;
  int unsigned key_offset;
  bit neighbours_on;
  int unsigned lookups_left;
  int unsigned tags_left;
  int unsigned ctr_percent;
  int unsigned answers;
  int unsigned page_span;
  int unsigned derive_latency;
  longint unsigned result_cycle;
  int unsigned job_gap_max;
  logic derive_valid_q;
  bit derive_hold;
  bit recording;
  pkc_tag_t issued[$];
  meta_key_req_t prefetches[$];
  meta_tag_req_t directed_tags[$];
  pkc_lookup_t directed_lookups[$];
  bit release_hold;
  bit lookup_claimed[TRACKERS];
  bit tags_by_op;
  longint unsigned stalled_cycles;
  int unsigned timeouts;
  longint unsigned timeout_wait_min;
  longint unsigned timeout_wait_max;
  longint unsigned ready_wait_max;
  int unsigned bank_checks;
  int unsigned tag_answers;
  int unsigned no_key_tags;

  // DUT ports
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
  ctr_data_key_t pkc_trk_ctr_data;
  logic pkc_ks_derive_valid;
  logic ks_pkc_derive_ready;
  ks_derive_req_t pkc_ks_derive;
  logic [SLOTS-1:0] pkc_ks_slot_pinned;
  logic ks_zeroize_valid;
  slot_t ks_zeroize_slot;
  logic mdu_pkc_key_valid;
  mdu_session_t mdu_pkc_key;
  logic mde_tree_init;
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
  logic pkc_ghash_valid;
  logic ghash_pkc_ready;
  ghash_req_t pkc_ghash_req;
  logic ghash_valid;
  ghash_result_t ghash_result;
  logic mde_tag_req_valid;
  logic tag_mde_req_ready;
  meta_tag_req_t mde_tag_req;
  logic tag_mde_answer_valid;
  meta_tag_answer_t tag_mde_answer;
  logic pkc_cnt_key_miss;
  logic mde_key_req_valid;
  logic key_mde_req_ready;
  meta_key_req_t mde_key_req;

  // busy neighbours on the side lane and the GHASH data port
  logic trk_side_valid;
  key256_t trk_side_key;
  block_t trk_side_data;
  logic side_trk_valid;
  block_t side_trk_data;
  logic [AES_SIDE_TAG_W-1:0] side_trk_tag;
  logic trk_ghash_valid;
  ghash_req_t trk_ghash_req;
  int unsigned trk_side_issued;
  int unsigned trk_side_back;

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

  // clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  cie_pkc #(
      .RESERVE(RESERVE)
  ) u_pkc (
      .clk_i                    (clk),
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
      .pkc_ks_derive_valid_o    (pkc_ks_derive_valid),
      .ks_pkc_derive_ready_i    (ks_pkc_derive_ready),
      .pkc_ks_derive_o          (pkc_ks_derive),
      .ks_pkc_gen_i             (gen),
      .ks_pkc_xts_valid_i       (xts_valid),
      .ks_pkc_ctr_valid_i       (ctr_valid),
      .pkc_ks_slot_pinned_o     (pkc_ks_slot_pinned),
      .ks_zeroize_valid_i       (ks_zeroize_valid),
      .ks_zeroize_slot_i        (ks_zeroize_slot),
      .mdu_pkc_key_valid_i      (mdu_pkc_key_valid),
      .mdu_pkc_key_i            (mdu_pkc_key),
      .mde_tree_init_i          (mde_tree_init),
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
      .pkc_ghash_valid_o        (pkc_ghash_valid),
      .ghash_pkc_ready_i        (ghash_pkc_ready),
      .pkc_ghash_req_o          (pkc_ghash_req),
      .ghash_pkc_valid_i        (ghash_valid && ghash_result.side),
      .ghash_pkc_result_i       (ghash_result),
      .mde_tag_req_valid_i      (mde_tag_req_valid),
      .tag_mde_req_ready_o      (tag_mde_req_ready),
      .mde_tag_req_i            (mde_tag_req),
      .mde_key_req_valid_i      (mde_key_req_valid),
      .mde_key_req_i            (mde_key_req),
      .key_mde_req_ready_o      (key_mde_req_ready),
      .tag_mde_answer_valid_o   (tag_mde_answer_valid),
      .tag_mde_answer_o         (tag_mde_answer),
      .regs_pkc_key_wait_limit_i(wait_limit),
      .rng_pkc_stalled_i        (stalled),
      .pkc_cnt_key_miss_o       (pkc_cnt_key_miss)
  );

  cie_aes_side_arb u_side_arb (
      .clk_i                         (clk),
      .rst_ni                        (rst_n),
      .trk_side_valid_i              (trk_side_valid),
      .trk_side_key_i                (trk_side_key),
      .trk_side_data_i               (trk_side_data),
      .trk_side_tag_i                ('0),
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

  // side lane of the real pipeline, data lanes idle
  cie_aes_pipeline #(
      .LANES     (1),
      .TAG_W     (1),
      .SIDE_TAG_W(AES_SIDE_TAG_W + 1)
  ) u_aes (
      .clk_i                         (clk),
      .rst_ni                        (rst_n),
      .trk_aes_valid_i               (1'b0),
      .trk_aes_decrypt_i             (1'b0),
      .trk_aes_key_i                 ('0),
      .trk_aes_data_i                ('0),
      .trk_aes_pre_xor_i             ('0),
      .trk_aes_tag_i                 ('0),
      .aes_trk_post_valid_o          (),
      .aes_trk_post_tag_o            (),
      .trk_aes_post_xor_i            ('0),
      .aes_trk_valid_o               (),
      .aes_trk_data_o                (),
      .aes_trk_tag_o                 (),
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
      .side_ghash_valid_i   (pkc_ghash_valid),
      .ghash_side_ready_o   (ghash_pkc_ready),
      .side_ghash_req_i     (pkc_ghash_req),
      .ghash_client_valid_o (ghash_valid),
      .ghash_client_result_o(ghash_result)
  );

  function automatic key256_t random_key();
    key256_t key;
    for (int w = 0; w < 8; w++) begin
      key[32*w+:32] = $urandom;
    end
    return key;
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int w = 0; w < LINE_W / 32; w++) begin
      line[32*w+:32] = $urandom;
    end
    return line;
  endfunction

  task automatic report(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0d: %s", cycle, what);
    end
  endtask

  // behavioural key store: take derivations, answer with the working key's blocks
  always @(posedge clk) begin
    ks_pkc_derive_ready <= !derive_hold && ($urandom % 4) != 0;
    mdu_pkc_key_valid   <= 1'b0;
    if (rst_n && pkc_ks_derive_valid && ks_pkc_derive_ready) begin
      ks_derive_req_t request;
      bit fresh;
      request = pkc_ks_derive;
      if (recording) begin
        issued.push_back('{slot: request.slot, domain: request.job.block[0][127:120],
                         object: request.job.block[0][111:64], epoch: request.job.block[0][63:0],
                         gen: '0});
      end
      fresh = request.gen == gen[request.slot] && (request.xts
          ? request.slot < KEY_IDS && xts_valid[request.slot] : ctr_valid[request.slot]);
      if (fresh) begin
        job_t job;
        job.due = cycle + derive_latency + ($urandom % 20);
        job.tag = request.job.tag;
        job.key = '0;
        for (int j = 0; j <= int'(request.job.blocks_m1); j++) begin
          void'(cie_pkc_ref_encrypt(
              request.xts ? working_xts[request.slot] : working_ctr[request.slot],
              request.job.block[j],
              job.key[j]
          ));
        end
        jobs.push_back(job);
        derivations++;
        if (request.xts) begin
          xts_derivations[request.slot]++;
        end
      end
    end
    // a health alarm drops the job in the masked unit
    stalled_q <= stalled;
    if (stalled_q && !stalled) begin
      jobs.delete();
    end
    // longest gap from a result to the next request while keys are queued
    derive_valid_q <= pkc_ks_derive_valid;
    if (recording && pkc_ks_derive_valid && !derive_valid_q && result_cycle != 0) begin
      if (int'(cycle - result_cycle) > job_gap_max) begin
        job_gap_max = int'(cycle - result_cycle);
      end
    end
    if (!stalled && jobs.size() != 0 && jobs[0].due <= cycle) begin
      job_t job;
      job = jobs.pop_front();
      result_cycle = cycle + 1;
      mdu_pkc_key_valid <= 1'b1;
      mdu_pkc_key <= '{tag: job.tag, key: job.key};
    end
    if (rst_n && pkc_cnt_key_miss) begin
      misses++;
    end
  end

  // Count stalled cycles with a nonblocking update, so that every block reads
  // the same count in a cycle and a key wait is the difference of two reads.
  always @(posedge clk) begin
    stalled_cycles <= stalled_cycles + longint'(rst_n && stalled);
  end

  // neighbours that load the side lane and the GHASH data port
  always @(posedge clk) begin
    trk_side_valid <= rst_n && neighbours_on && ($urandom % 5) == 0;
    trk_side_key <= random_key();
    trk_side_data <= block_t'(random_key());
    trk_ghash_valid <= rst_n && ($urandom % 4) == 0;
    trk_ghash_req <= '0;
    if (rst_n && trk_side_valid) begin
      trk_side_issued++;
    end
    if (side_trk_valid) begin
      trk_side_back++;
    end
  end

  // tracker lookups
  always @(posedge clk) begin
    trk_pkc_lookup_valid <= 1'b0;
    if (rst_n && trk_pkc_lookup_valid && pkc_trk_lookup_ready) begin
      lookup_t lookup;
      lookup.busy = 1'b1;
      lookup.ctr = trk_pkc_lookup.ctr;
      lookup.key_id = trk_pkc_lookup.key_id;
      lookup.page = trk_pkc_lookup.page;
      lookup.major = trk_pkc_lookup.major;
      lookup.expect_status = (lookup.ctr ? ctr_valid[lookup.key_id] : xts_valid[lookup.key_id])
          ? PKC_READY : PKC_NO_KEY;
      lookup.answered = 1'b0;
      lookup.asked = cycle;
      lookup.stalled_before = stalled_cycles;
      lookups[trk_pkc_lookup.idx] = lookup;
      lookup_claimed[trk_pkc_lookup.idx] = 1'b0;
      if (lookups_left != 0) begin
        lookups_left--;
      end
    end
    if (rst_n && trk_pkc_lookup_valid && !pkc_trk_lookup_ready) begin
      trk_pkc_lookup_valid <= 1'b1;
    end else if (rst_n && directed_lookups.size() != 0) begin
      trk_pkc_lookup_valid <= 1'b1;
      trk_pkc_lookup <= directed_lookups.pop_front();
    end else if (rst_n && lookups_on && lookups_left != 0 && ($urandom % 3) == 0) begin
      int unsigned idx;
      idx = $urandom % TRACKERS;
      if (!lookups[idx].busy && !(trk_pkc_lookup_valid && trk_pkc_lookup.idx == trk_idx_t'(idx)))
          begin
        trk_pkc_lookup_valid <= 1'b1;
        trk_pkc_lookup.idx <= trk_idx_t'(idx);
        trk_pkc_lookup.key_id <= key_id_t'($urandom % DATA_KEYS);
        trk_pkc_lookup.ctr <= ($urandom % 100) < ctr_percent;
        trk_pkc_lookup.page <= page_addr_t'(28'h0ABC_000 + $urandom % page_span);
        trk_pkc_lookup.major <= major_t'(64'h1234_5678_0000_0000 + key_offset + $urandom % MAJORS);
      end
    end
  end

  // answers: a READY one is checked against the banks, then released
  always @(posedge clk) begin
    trk_pkc_issue_rd_valid <= 1'b0;
    trk_pkc_data_rd_valid  <= 1'b0;
    trk_pkc_release_valid  <= 1'b0;
    if (rst_n && pkc_trk_answer_valid) begin
      lookup_t lookup;
      longint unsigned key_wait;
      pkc_status_e expect_status;
      lookup = lookups[pkc_trk_answer.idx];
      answers++;
      report(lookup.busy, $sformatf("answer for idle tracker %0d", pkc_trk_answer.idx));
      report(!lookup.answered, $sformatf("second answer for tracker %0d", pkc_trk_answer.idx));
      lookups[pkc_trk_answer.idx].answered = 1'b1;

      // a READY lookup times out once its stalled cycles exceed the limit
      key_wait = stalled_cycles - lookup.stalled_before;
      expect_status = lookup.expect_status;
      if (expect_status == PKC_READY && key_wait > longint'(wait_limit)) begin
        expect_status = PKC_TIMEOUT;
      end
      report(pkc_trk_answer.status == expect_status, $sformatf(
             "tracker %0d status %s after %0d stalled cycles, expected %s",
             pkc_trk_answer.idx,
             pkc_trk_answer.status.name(),
             key_wait,
             expect_status.name()
             ));

      // bound the answer of a time-out and the wait of a key
      if (pkc_trk_answer.status == PKC_TIMEOUT) begin
        timeouts++;
        if (key_wait < timeout_wait_min) begin
          timeout_wait_min = key_wait;
        end
        if (key_wait > timeout_wait_max) begin
          timeout_wait_max = key_wait;
        end
        report(key_wait <= longint'(wait_limit) + TIMEOUT_ANSWER_CYCLES, $sformatf(
               "tracker %0d timed out after %0d stalled cycles, limit %0d and %0d to answer",
               pkc_trk_answer.idx,
               key_wait,
               wait_limit,
               TIMEOUT_ANSWER_CYCLES
               ));
      end else if (pkc_trk_answer.status == PKC_READY) begin
        longint unsigned ready_wait;
        ready_wait = cycle - lookup.asked - key_wait;
        if (ready_wait > ready_wait_max) begin
          ready_wait_max = ready_wait;
        end
        report(ready_wait <= KEY_WAIT_BOUND, $sformatf(
               "tracker %0d waited %0d cycles outside a stall for its key, bound %0d",
               pkc_trk_answer.idx,
               ready_wait,
               KEY_WAIT_BOUND
               ));
      end
      if (pkc_trk_answer.status == PKC_READY) begin
        checks.push_back('{idx: pkc_trk_answer.idx, entry: pkc_trk_answer.entry});
      end else begin
        lookups[pkc_trk_answer.idx].busy = 1'b0;
      end
    end
    if (checking_valid) begin
      lookup_t lookup;
      bit [511:0] derived;
      bit [639:0] powers;
      lookup = lookups[checking.idx];
      if (lookup.ctr) begin
        void'(cie_pkc_ref_kdf(
            working_ctr[lookup.key_id],
            'h10,
            longint'(lookup.page),
            longint'(lookup.major),
            2,
            derived
        ));
        void'(cie_pkc_ref_powers(derived[511:256], powers));
        report(pkc_trk_issue_key == derived[511:256], $sformatf(
               "tracker %0d counter-mode K %h, expected %h",
               checking.idx,
               pkc_trk_issue_key,
               derived[511:256]
               ));
        report(
            pkc_trk_ctr_data == powers, $sformatf(
            "tracker %0d H powers and L*H %h, expected %h", checking.idx, pkc_trk_ctr_data, powers
            ));
      end else begin
        void'(cie_pkc_ref_kdf(working_xts[lookup.key_id], 'h11, 0, 0, 4, derived));
        report(pkc_trk_issue_key == derived[255:0], $sformatf("tracker %0d XTS K2", checking.idx));
        report(pkc_trk_data_key.key == derived[511:256], $sformatf(
               "tracker %0d XTS K1", checking.idx));
      end
      bank_checks++;
      trk_pkc_release_valid <= 1'b1;
      trk_pkc_release_entry <= checking.entry;
      lookups[checking.idx].busy = 1'b0;
    end
    checking_valid <= reading_valid;
    checking <= reading;
    reading_valid <= 1'b0;
    // reads of other tracker entries keep either bank busy at random
    if (rst_n && neighbours_on && ($urandom % 3) == 0) begin
      trk_pkc_issue_rd_valid <= 1'b1;
      trk_pkc_issue_rd_entry <= pkc_idx_t'($urandom % PKC_ENTRIES);
    end
    if (rst_n && neighbours_on && ($urandom % 3) == 0) begin
      trk_pkc_data_rd_valid <= 1'b1;
      trk_pkc_data_rd_entry <= pkc_idx_t'($urandom % PKC_ENTRIES);
    end
    if (checks.size() != 0 && !reading_valid && !release_hold && ($urandom % 2) == 0) begin
      reading = checks.pop_front();
      reading_valid <= 1'b1;
      trk_pkc_issue_rd_valid <= 1'b1;
      trk_pkc_issue_rd_entry <= reading.entry;
      trk_pkc_data_rd_valid <= 1'b1;
      trk_pkc_data_rd_entry <= reading.entry;
    end
  end

  // tag requests and their expected answers
  always @(posedge clk) begin
    if (rst_n && mde_tag_req_valid && tag_mde_req_ready) begin
      tag_expect_t expected;
      longint tag;
      expected.op = mde_tag_req.op;
      expected.key_valid = ctr_valid[KEY_IDS];
      expected.stalled_before = stalled_cycles;
      if (mde_tag_req.kind == META_BLOCK) begin
        void'(cie_pkc_ref_block_tag(working_ctr[KEY_IDS], longint'(mde_tag_req.object),
                                    mde_tag_req.content, tag));
      end else begin
        void'(cie_pkc_ref_node_tag(
            working_ctr[KEY_IDS],
            int'(mde_tag_req.object >> 40),
            longint'(mde_tag_req.object[39:0]),
            mde_tag_req.content,
            tag
        ));
      end
      expected.value = tag[NODE_TAG_W-1:0];
      tag_expects.push_back(expected);
      mde_tag_req_valid <= 1'b0;
      if (tags_left != 0) begin
        tags_left--;
      end
    end
    if (rst_n && directed_tags.size() != 0 && !(mde_tag_req_valid && !tag_mde_req_ready)) begin
      mde_tag_req <= directed_tags.pop_front();
      mde_tag_req_valid <= 1'b1;
    end else if (rst_n && tags_left != 0 && !(mde_tag_req_valid && !tag_mde_req_ready)
        && ($urandom % 6) == 0) begin
      meta_tag_req_t request;
      line_t content;
      content = random_line();
      request.op = META_TAG_OP_W'($urandom);
      request.chain = 1'($urandom);
      if ($urandom % 2) begin
        int unsigned sum;
        request.kind = META_BLOCK;
        content[63:0] = 64'h0000_0001_0000_0000 + 64'(key_offset + $urandom % TAG_EPOCHS);
        sum = 0;
        for (int n = 0; n < LINES_PER_PAGE; n++) begin
          sum += int'(content[64+7*n+:7]);
        end
        request.object = 48'($urandom % TAG_PAGES);
        request.epoch  = content[63:0];
        request.nonce  = 16'(sum);
      end else begin
        logic [63:0] version;
        request.kind = META_NODE;
        version = 64'((key_offset + $urandom % TAG_EPOCHS) * 128 + $urandom % 128);
        content[63:0] = version;
        request.object = {8'(1 + $urandom % 3), 40'($urandom % TAG_PAGES)};
        request.epoch = version >> 7;
        request.nonce = 16'(version[6:0]);
      end
      request.content = content;
      mde_tag_req <= request;
      mde_tag_req_valid <= 1'b1;
    end
    if (rst_n && tag_mde_answer_valid) begin
      int found;
      tag_answers++;

      // take the oldest request, or the one with the answer's op
      found = tag_expects.size() != 0 ? 0 : -1;
      if (tags_by_op) begin
        found = -1;
        foreach (tag_expects[t]) begin
          if (found < 0 && tag_expects[t].op == tag_mde_answer.op) begin
            found = t;
          end
        end
      end
      if (found < 0) begin
        report(1'b0, $sformatf("tag answer op %0d without a request", tag_mde_answer.op));
      end else begin
        tag_expect_t expected;
        longint unsigned key_wait;
        bit no_key;
        logic [NODE_TAG_W-1:0] value;
        expected = tag_expects[found];
        tag_expects.delete(found);
        key_wait = stalled_cycles - expected.stalled_before;
        no_key = !expected.key_valid || key_wait > longint'(wait_limit);
        value = no_key ? '0 : expected.value;
        report(
            tag_mde_answer.op == expected.op && tag_mde_answer.no_key == no_key
               && tag_mde_answer.value == value,
            $sformatf(
            "tag answer op %0d no_key %0d value %h after %0d stalled cycles, expected op %0d no_key %0d value %h",
            tag_mde_answer.op,
            tag_mde_answer.no_key,
            tag_mde_answer.value,
            key_wait,
            expected.op,
            no_key,
            value
            ));
        if (expected.key_valid && tag_mde_answer.no_key) begin
          report(key_wait <= longint'(wait_limit) + TIMEOUT_ANSWER_CYCLES, $sformatf(
                 "tag op %0d timed out after %0d stalled cycles, limit %0d and %0d to answer",
                 tag_mde_answer.op,
                 key_wait,
                 wait_limit,
                 TIMEOUT_ANSWER_CYCLES
                 ));
        end
        if (no_key) begin
          no_key_tags++;
        end
      end
    end
  end

  // prefetches in the order they were queued
  always @(posedge clk) begin
    if (rst_n && mde_key_req_valid && key_mde_req_ready) begin
      mde_key_req_valid <= 1'b0;
    end
    if (rst_n && prefetches.size() != 0 && !(mde_key_req_valid && !key_mde_req_ready)) begin
      mde_key_req <= prefetches.pop_front();
      mde_key_req_valid <= 1'b1;
    end
  end

  // a tree node at level and index, with its version, as a tag request and as a prefetch
  function automatic meta_tag_req_t node_tag(int unsigned level, int unsigned index,
                                             logic [63:0] version, bit chain);
    meta_tag_req_t request;
    line_t content;
    content = random_line();
    content[63:0] = version;
    request.chain = chain;
    request.op = META_TAG_OP_W'(index);
    request.kind = META_NODE;
    request.object = {8'(level), 40'(index)};
    request.epoch = version >> 7;
    request.nonce = 16'(version[6:0]);
    request.content = content;
    return request;
  endfunction

  function automatic meta_key_req_t node_key(int unsigned level, int unsigned index,
                                             logic [63:0] version, bit chain);
    return
    '{chain: chain, kind: META_NODE, object: {8'(level), 40'(index)}, epoch: version >> 7}
    ;
  endfunction

  function automatic bit same_node(pkc_tag_t derived, meta_key_req_t key);
    return derived.slot == TREE_SLOT && derived.domain == DOMAIN_CTR_NODE
        && derived.object == key.object && derived.epoch == key.epoch;
  endfunction

  // keys still waiting inside the cache, which the ports do not show
  function automatic bit deriving();
    return u_pkc.entry_need_q != '0 || u_pkc.u_derive.derive_valid_q
        || u_pkc.u_derive.outstanding_q || u_pkc.install_busy_q
        || u_pkc.u_queue.candidate_valid_q || u_pkc.candidate_valid
        || u_pkc.u_queue.push_valid_q;
  endfunction

  // wait for the cache to go quiet with nothing held back
  task automatic settle(string name);
    longint unsigned start;
    start = cycle;
    do begin
      @(posedge clk);
    end while (!(quiet() && !deriving() && prefetches.size() == 0 && !mde_key_req_valid &&
                 directed_tags.size() == 0) && cycle - start < DRAIN_LIMIT);
    report(quiet() && !deriving(), $sformatf("%s did not drain in %0d cycles", name, DRAIN_LIMIT));
    repeat (LANE_LATENCY + 20) @(posedge clk);
  endtask

  // Hold the unit, queue normal keys and chain keys, then check the order in
  // which they are issued: oldest first, chain keys ahead, and an order key
  // after at most CHAIN_RUN chain keys. A chain prefetch of a queued order
  // key moves it ahead.
  task automatic queue_order();
    meta_key_req_t order_keys[5];
    meta_key_req_t chain_keys[3];
    meta_key_req_t expected[$];
    logic [63:0] version;
    $display("[pkc] derivation queue order");
    version = 64'h0000_0C00_0000_0000 + 64'(key_offset) * 128;
    foreach (order_keys[k]) order_keys[k] = node_key(1, 100 + k, version, 1'b0);
    foreach (chain_keys[k]) chain_keys[k] = node_key(1, 200 + k, version, 1'b1);
    issued.delete();
    recording   = 1'b1;
    derive_hold = 1'b1;
    foreach (order_keys[k]) prefetches.push_back(order_keys[k]);
    foreach (chain_keys[k]) prefetches.push_back(chain_keys[k]);
    prefetches.push_back(node_key(1, 104, version, 1'b1));
    repeat (40) @(posedge clk);
    derive_hold = 1'b0;
    result_cycle = 0;
    job_gap_max = 0;
    expected = '{
        order_keys[0],
        chain_keys[0],
        chain_keys[1],
        chain_keys[2],
        order_keys[1],
        order_keys[4],
        order_keys[2],
        order_keys[3]
    };
    settle("derivation queue order");
    recording = 1'b0;
    report(issued.size() == expected.size(), $sformatf(
           "%0d derivations issued for %0d queued keys", issued.size(), expected.size()));
    foreach (expected[k]) begin
      if (k < issued.size()) begin
        report(same_node(issued[k], expected[k]), $sformatf(
               "derivation %0d was node %h, expected %h", k, issued[k].object, expected[k].object));
      end
    end
    $display("[pkc] derivation queue order: %0d derivations checked", issued.size());
    $display("[pkc] longest gap from a result to the next request: %0d cycles", job_gap_max);
    report(job_gap_max != 0 && job_gap_max <= 64, $sformatf(
           "gap of %0d cycles from a result to the next request, allowance 64", job_gap_max));
  endtask

  // Prefetch a key, prefetch it again while it waits and send its tag op:
  // one derivation serves all three, and a later prefetch finds it cached.
  task automatic prefetch_join();
    logic [63:0] version;
    int unsigned derived_before;
    $display("[pkc] prefetch joins");
    version = 64'h0000_0D00_0000_0000 + 64'(key_offset) * 128 + 5;
    derived_before = derivations;
    derive_hold = 1'b1;
    prefetches.push_back(node_key(1, 300, version, 1'b0));
    prefetches.push_back(node_key(1, 300, version, 1'b1));
    directed_tags.push_back(node_tag(1, 300, version, 1'b0));
    repeat (40) @(posedge clk);
    derive_hold = 1'b0;
    settle("prefetch joins");
    prefetches.push_back(node_key(1, 300, version, 1'b0));
    directed_tags.push_back(node_tag(1, 300, version + 1, 1'b1));
    settle("prefetch of a cached key");
    report(derivations == derived_before + 1, $sformatf(
           "%0d derivations for one prefetched key, expected 1", derivations - derived_before));
    $display("[pkc] prefetch joins: %0d derivation for two prefetches and two tag ops",
             derivations - derived_before);
  endtask

  // Derive the keys of upper tree levels, churn the cache with more page
  // keys than it holds, then tag the same nodes again.
  task automatic upper_reservation();
    logic [63:0] version;
    int unsigned derived_before;
    int unsigned churn_start;
    $display("[pkc] upper tree keys through page-key churn, %0d reserved entries", RESERVE);
    version = 64'h0000_0E00_0000_0000 + 64'(key_offset) * 128 + 9;
    for (int k = 0; k < int'(UPPER_KEYS); k++) begin
      directed_tags.push_back(node_tag(2 + k / 2, 400 + k, version, 1'b0));
    end
    settle("upper tree keys");
    // key IDs 1 and 2 get their W_C back, so three key IDs churn the cache
    ctr_valid[1] = 1'b1;
    ctr_valid[2] = 1'b1;
    ctr_percent = 100;
    page_span = 4 * PKC_ENTRIES;
    derive_latency = CHURN_DERIVE_LATENCY;
    churn_start = derivations;
    for (int round = 0; round < int'(CHURN_ROUNDS); round++) begin
      run_traffic("page-key churn", CHURN_LOOKUPS, 0);
    end
    $display("[pkc] page-key churn: %0d derivations", derivations - churn_start);
    report(derivations - churn_start >= 2 * PKC_ENTRIES, $sformatf(
           "churn of %0d derivations cannot turn the cache over twice", derivations - churn_start));
    derive_latency = DERIVE_LATENCY;
    page_span = PAGES;
    derived_before = derivations;
    for (int k = 0; k < int'(UPPER_KEYS); k++) begin
      directed_tags.push_back(node_tag(2 + k / 2, 400 + k, version + 1, 1'b0));
    end
    settle("upper tree keys after the churn");
    $display("[pkc] upper tree keys derived again after %0d page-key lookups: %0d of %0d",
             CHURN_ROUNDS * CHURN_LOOKUPS, derivations - derived_before, UPPER_KEYS);
    report(derivations == derived_before, $sformatf(
           "%0d of %0d upper tree keys derived again after the churn",
           derivations - derived_before,
           UPPER_KEYS
           ));
  endtask

  // a counter block's key and a tag op under it, the nonce the sum of the minors
  function automatic meta_key_req_t block_key(int unsigned page, logic [63:0] major, bit chain);
    return '{chain: chain, kind: META_BLOCK, object: 48'(page), epoch: major};
  endfunction

  function automatic meta_tag_req_t block_tag(int unsigned page, logic [63:0] major, bit chain);
    meta_tag_req_t request;
    line_t content;
    int unsigned sum;
    content = random_line();
    content[63:0] = major;
    sum = 0;
    for (int n = 0; n < LINES_PER_PAGE; n++) begin
      sum += int'(content[64+7*n+:7]);
    end
    request.chain = chain;
    request.op = META_TAG_OP_W'(page);
    request.kind = META_BLOCK;
    request.object = 48'(page);
    request.epoch = major;
    request.nonce = 16'(sum);
    request.content = content;
    return request;
  endfunction

  // Hold the masked unit while every tracker asks for a page key of its own
  // and every walk and chain slot asks for two tree keys (a counter block and
  // a level-1 node), each followed by its tag op. Every request must be taken
  // while the unit is held, every tracker keeps its pin until all answers are
  // in, and each key is derived exactly once.
  task automatic pin_room();
    localparam int unsigned SLOT_KEYS = 2 * (WALK_SLOTS + CHAIN_SLOTS);
    localparam int unsigned ROOM_WAIT = 2000;
    logic [63:0] major;
    logic [63:0] version;
    int unsigned derived_before;
    int unsigned pinned;
    int unsigned waiting;
    longint unsigned start;
    $display(
        "[pkc] pin room: %0d trackers, %0d walk slots, %0d chain slots, %0d entries, %0d reserved",
        TRACKERS, WALK_SLOTS, CHAIN_SLOTS, PKC_ENTRIES, RESERVE);
    major = 64'h0000_0F00_0000_0000 + 64'(key_offset);
    version = 64'h0000_0F80_0000_0000 + 64'(key_offset) * 128 + 3;
    derived_before = derivations;
    derive_hold = 1'b1;
    release_hold = 1'b1;

    // queue the tracker lookups, the slot keys and their tag ops
    for (int i = 0; i < int'(TRACKERS); i++) begin
      directed_lookups.push_back('{idx: trk_idx_t'(i), key_id: key_id_t'(0), ctr: 1'b1,
                                 page: page_addr_t'(28'h0F00_000 + i), major: major_t'(major)});
    end
    for (int k = 0; k < int'(SLOT_KEYS) / 2; k++) begin
      bit chain;
      chain = k >= int'(WALK_SLOTS);
      prefetches.push_back(block_key(500 + k, major, chain));
      prefetches.push_back(node_key(1, 500 + k, version, chain));
      directed_tags.push_back(block_tag(500 + k, major, chain));
      directed_tags.push_back(node_tag(1, 500 + k, version, chain));
    end

    // wait until every request is inside the cache
    start = cycle;
    do begin
      @(posedge clk);
    end while ((directed_lookups.size() != 0 || trk_pkc_lookup_valid || prefetches.size() != 0 ||
                mde_key_req_valid || u_pkc.u_tagger.tag_mde_req_ready_o) &&
               cycle - start < ROOM_WAIT);
    repeat (8) @(posedge clk);
    pinned  = $countones(u_pkc.entry_pinned);
    waiting = $countones(u_pkc.entry_valid_q & ~u_pkc.entry_ready_q);
    $display("[pkc] pin room: %0d entries pinned and %0d waiting for a key after %0d cycles",
             pinned, waiting, cycle - start);
    report(prefetches.size() == 0 && !mde_key_req_valid, $sformatf(
           "%0d of %0d slot keys still held back while the unit was held",
           prefetches.size() + int'(mde_key_req_valid),
           SLOT_KEYS
           ));
    report(directed_lookups.size() == 0 && !trk_pkc_lookup_valid,
           "tracker lookups still waiting while the unit was held");
    report(pinned == TRACKERS + TAG_SLOTS, $sformatf(
           "%0d entries pinned, expected %0d", pinned, TRACKERS + TAG_SLOTS));
    report(waiting == TRACKERS + SLOT_KEYS, $sformatf(
           "%0d entries waiting for a key, expected %0d", waiting, TRACKERS + SLOT_KEYS));

    // derive everything, then count the pins held at once
    derive_hold = 1'b0;
    start = cycle;
    do begin
      @(posedge clk);
    end while ((checks.size() < TRACKERS || directed_tags.size() != 0 || tag_expects.size() != 0) &&
               cycle - start < DRAIN_LIMIT);
    pinned = $countones(u_pkc.entry_pinned);
    $display("[pkc] pin room: %0d tracker pins held at once, %0d derivations", checks.size(),
             derivations - derived_before);
    report(checks.size() == TRACKERS, $sformatf(
           "%0d of %0d trackers answered READY", checks.size(), TRACKERS));
    report(pinned == TRACKERS, $sformatf("%0d entries pinned, expected %0d", pinned, TRACKERS));
    report(derivations - derived_before == TRACKERS + SLOT_KEYS, $sformatf(
           "%0d derivations for %0d keys", derivations - derived_before, TRACKERS + SLOT_KEYS));
    release_hold = 1'b0;
    settle("pin room");
  endtask

  function automatic bit quiet();
    for (int i = 0; i < TRACKERS; i++) begin
      if (lookups[i].busy) begin
        return 1'b0;
      end
    end
    return lookups_left == 0 && tags_left == 0 && tag_expects.size() == 0
        && (stalled || jobs.size() == 0)
        && checks.size() == 0 && !reading_valid && !checking_valid && !trk_pkc_lookup_valid && !mde_tag_req_valid
        && !pkc_ks_derive_valid;
  endfunction

  task automatic run_traffic(string name, int unsigned lookup_count, int unsigned tag_count);
    longint unsigned start;
    $display("[pkc] %s: %0d lookups, %0d tag requests", name, lookup_count, tag_count);
    lookups_left = lookup_count;
    tags_left = tag_count;
    lookups_on = 1'b1;
    start = cycle;
    do begin
      @(posedge clk);
    end while (!quiet() && cycle - start < DRAIN_LIMIT);
    report(quiet(), $sformatf("%s did not drain in %0d cycles", name, DRAIN_LIMIT));
    repeat (20) @(posedge clk);
    lookups_on = 1'b0;
    $display("[pkc] %s: done at cycle %0d, %0d answers, %0d bank checks, %0d tag answers", name,
             cycle, answers, bank_checks, tag_answers);
  endtask

  // zeroize a slot as the key store does: broadcast and new generation together
  task automatic zeroize(slot_t slot);
    ks_zeroize_valid <= 1'b1;
    ks_zeroize_slot <= slot;
    gen[slot] <= gen[slot] + 1'b1;
    if (slot < KEY_IDS) begin
      xts_valid[slot] <= 1'b0;
    end
    ctr_valid[slot] <= 1'b0;
    @(posedge clk);
    ks_zeroize_valid <= 1'b0;
  endtask

  initial begin
    int unsigned xts_before[KEY_IDS];
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("seed_name=%s", seed_name)) begin
      seed_name = "default";
    end
    void'($urandom(seed));
    $display("[pkc] seed %s (%0d), %0d entries, %0d trackers, %0d GHASH multipliers", seed_name,
             seed, PKC_ENTRIES, TRACKERS, GHASH_MULTS);

    rst_n = 1'b0;
    cycle = 0;
    passed = 0;
    failed = 0;
    derivations = 0;
    misses = 0;
    trk_side_issued = 0;
    trk_side_back = 0;
    lookups_on = 1'b0;
    neighbours_on = 1'b1;
    lookups_left = 0;
    tags_left = 0;
    ctr_percent = 80;
    stalled = 1'b0;
    stalled_q = 1'b0;
    wait_limit = 32'hFFFF_FFFF;
    key_offset = 0;
    reading_valid = 1'b0;
    checking_valid = 1'b0;
    mde_tag_req_valid = 1'b0;
    mde_tag_req = '0;
    mde_tree_init = 1'b0;
    ks_zeroize_valid = 1'b0;
    ks_zeroize_slot = '0;
    trk_pkc_lookup = '0;
    page_span = PAGES;
    derive_latency = DERIVE_LATENCY;
    derive_valid_q = 1'b0;
    result_cycle = 0;
    job_gap_max = 0;
    derive_hold = 1'b0;
    recording = 1'b0;
    release_hold = 1'b0;
    mde_key_req_valid = 1'b0;
    mde_key_req = '0;
    trk_pkc_release_entry = '0;
    trk_pkc_issue_rd_entry = '0;
    trk_pkc_data_rd_entry = '0;
    mdu_pkc_key = '0;
    gen = '0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      working_xts[s] = random_key();
      working_ctr[s] = random_key();
    end
    for (int k = 0; k < int'(KEY_IDS); k++) begin
      xts_derivations[k] = 0;
    end
    for (int i = 0; i < int'(TRACKERS); i++) begin
      lookups[i].busy   = 1'b0;
      lookup_claimed[i] = 1'b0;
    end
    tags_by_op = 1'b0;
    stalled_cycles = 0;
    timeouts = 0;
    timeout_wait_min = '1;
    timeout_wait_max = 0;
    ready_wait_max = 0;
    xts_valid = '0;
    ctr_valid = '0;
    for (int k = 0; k < int'(DATA_KEYS); k++) begin
      xts_valid[k] = 1'b1;
      ctr_valid[k] = k != 3;
    end
    ctr_valid[KEY_IDS] = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // keys of every kind, key ID 3 without W_C
    run_traffic("mixed lookups and tags", 600, 80);
    report(misses == derivations, $sformatf(
           "%0d misses counted for %0d derivations", misses, derivations));

    // Tree initialization: XTS pairs stay, counter-mode keys go. XTS lookups
    // alone derived_before and after it keep every pair installed, because the small
    // build can evict them under the mixed traffic.
    ctr_percent = 0;
    run_traffic("XTS pairs derived_before the tree initialization", 60, 0);
    $display("[pkc] tree initialization");
    for (int k = 0; k < int'(KEY_IDS); k++) begin
      xts_before[k] = xts_derivations[k];
    end
    mde_tree_init <= 1'b1;
    @(posedge clk);
    mde_tree_init <= 1'b0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      gen[s] <= gen[s] + 1'b1;
      working_ctr[s] = random_key();
    end
    ctr_valid <= '0;
    repeat (10) @(posedge clk);

    // the tree key comes back, key ID 0 is reloaded (a zeroize first), the others keep W_X only
    ctr_valid[KEY_IDS] <= 1'b1;
    zeroize(slot_t'(0));
    working_xts[0] = random_key();
    xts_valid[0] <= 1'b1;
    ctr_valid[0] <= 1'b1;
    repeat (4) @(posedge clk);
    run_traffic("XTS pairs after the tree initialization", 60, 0);
    for (int k = 1; k < int'(DATA_KEYS); k++) begin
      report(xts_derivations[k] == xts_before[k], $sformatf(
             "key ID %0d derived its XTS pair again after the tree initialization", k));
    end
    report(xts_derivations[0] == xts_before[0] + 1, $sformatf(
           "key ID 0 derived its XTS pair %0d times after its reload",
           xts_derivations[0] - xts_before[0]
           ));
    ctr_percent = 50;
    run_traffic("after the tree initialization", 400, 40);

    // zeroize of the tree key: tags answer no_key
    $display("[pkc] tree key zeroize");
    zeroize(KEY_IDS);
    repeat (4) @(posedge clk);
    no_key_tags = 0;
    run_traffic("tags without the tree key", 100, 20);
    report(no_key_tags == 20, $sformatf("%0d of 20 tag requests answered no_key", no_key_tags));

    // key-wait limit: fresh keys during a stall time out, then derive once it ends
    $display("[pkc] key-wait limit");
    working_ctr[KEY_IDS] = random_key();
    ctr_valid[KEY_IDS] <= 1'b1;
    key_offset  = 16;
    ctr_percent = 100;
    wait_limit <= 32'd60;
    stalled <= 1'b1;
    repeat (4) @(posedge clk);
    no_key_tags = 0;
    run_traffic("fresh keys through a stall", 120, 16);
    report(no_key_tags == 16, $sformatf("%0d of 16 tag requests timed out", no_key_tags));
    stalled <= 1'b0;
    wait_limit <= 32'hFFFF_FFFF;
    repeat (4) @(posedge clk);
    run_traffic("the same keys after the stall", 200, 30);

    // derivation queue, prefetches and the reserved share
    key_offset = 32;
    queue_order();
    prefetch_join();
    upper_reservation();
    pin_room();
    chain_queue_repeat();
    upper_victim_share();
    prefetch_hold();
    time_out_fill();

    neighbours_on = 1'b0;
    repeat (LANE_LATENCY + 2) @(posedge clk);
    report(trk_side_issued == trk_side_back, $sformatf(
           "%0d tracker side ops issued, %0d came back", trk_side_issued, trk_side_back));
    $display("[pkc] %0d derivations, %0d misses, %0d answers, %0d bank checks, %0d tag answers",
             derivations, misses, answers, bank_checks, tag_answers);
    if (failed == 0) begin
      $display("[pkc] %0d passed", passed);
      $display("PASS pkc");
    end else begin
      $display("[pkc] %0d passed, %0d failed", passed, failed);
      $display("FAIL pkc");
    end
    $finish;
  end

  // stop a hung run
  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) begin
      $display("FAIL pkc: cycle limit %0d reached", CYCLE_LIMIT);
      $finish;
    end
  end

  // Prefetches the interface lets wait without a pin, 40 in the large build
  // and 18 in the small one, and more by the entries taken off the reserved share.
  localparam int unsigned PREFETCH_HOLD = ((PKC_ENTRIES >= 128) ? 40 : 18) + TREE_RESERVE - RESERVE;
  localparam int unsigned HOLD_CYCLES = 200;
  localparam int unsigned PAGE_LOOKUPS = 60;

  // page keys that tracker lookups asked for, by phase
  int unsigned page_phase = 0;
  bit page_first[bit [127:0]];
  bit page_again[bit [127:0]];
  int unsigned prefetches_taken = 0;

  // record page-key lookups and count prefetch handshakes
  always @(posedge clk) begin
    if (rst_n && trk_pkc_lookup_valid && pkc_trk_lookup_ready && trk_pkc_lookup.ctr
        && ctr_valid[trk_pkc_lookup.key_id]) begin
      bit [127:0] page_key;
      page_key = {32'(trk_pkc_lookup.key_id), 32'(trk_pkc_lookup.page), 64'(trk_pkc_lookup.major)};
      if (page_phase == 1) begin
        page_first[page_key] = 1'b1;
      end else if (page_phase == 2) begin
        page_again[page_key] = 1'b1;
      end
    end
    if (rst_n && mde_key_req_valid && key_mde_req_ready) begin
      prefetches_taken++;
    end
  end

  function automatic bit was_issued(meta_key_req_t key);
    foreach (issued[k]) begin
      if (same_node(issued[k], key)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // derivation request waiting at the key store for this key
  function automatic bit asking_for(meta_key_req_t key);
    pkc_tag_t asked;
    asked = '{
        slot: pkc_ks_derive.slot,
        domain: pkc_ks_derive.job.block[0][127:120],
        object: pkc_ks_derive.job.block[0][111:64],
        epoch: pkc_ks_derive.job.block[0][63:0],
        gen: '0
    };
    return pkc_ks_derive_valid && same_node(asked, key);
  endfunction

  // Restart the cache empty, so that the next case knows where each key
  // lands. Stop the neighbours' side ops first, because the reset drops any
  // still in the lane.
  task automatic restart_cache();
    neighbours_on = 1'b0;
    repeat (LANE_LATENCY + 20) @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    neighbours_on = 1'b1;
  endtask

  // Ask again for a chain key that waits in the chain queue, in every cycle
  // while the key ahead of it is checked, then withdraw both and give their
  // entries to new order keys. The new keys must still be derived in the
  // order they were asked for, so no stale chain queue place may survive.
  task automatic chain_queue_repeat();
    logic [63:0] version;
    meta_key_req_t first_chain;
    meta_key_req_t second_chain;
    meta_key_req_t repeated;
    meta_key_req_t order_key;
    meta_key_req_t fresh[3];
    meta_key_req_t derived[$];
    $display("[pkc] chain key asked for again while the chain key ahead of it is checked");
    restart_cache();
    version = 64'h0000_0F00_0000_0000 + 64'(key_offset) * 128;
    first_chain = node_key(1, 500, version, 1'b1);
    second_chain = node_key(1, 501, version, 1'b1);
    repeated = node_key(1, 502, version, 1'b1);
    order_key = node_key(1, 503, version, 1'b0);
    foreach (fresh[k]) fresh[k] = node_key(1, 510 + k, version + 128, 1'b0);

    // queue three chain keys and an order key behind the held unit
    issued.delete();
    recording   = 1'b1;
    derive_hold = 1'b1;
    prefetches.push_back(first_chain);
    prefetches.push_back(second_chain);
    prefetches.push_back(repeated);
    prefetches.push_back(order_key);
    repeat (20) @(posedge clk);

    // repeat the third chain key until the second one is issued
    derive_hold = 1'b0;
    for (int c = 0; c < int'(DRAIN_LIMIT) && !was_issued(second_chain); c++) begin
      if (prefetches.size() < 2) begin
        prefetches.push_back(repeated);
      end
      @(posedge clk);
    end
    prefetches.delete();
    report(was_issued(second_chain), "second chain key never issued");

    // hold the unit once the third chain key is issued, so the order key waits
    for (int c = 0; c < int'(DRAIN_LIMIT) && !was_issued(repeated); c++) begin
      @(posedge clk);
    end
    derive_hold = 1'b1;
    report(was_issued(repeated), "repeated chain key never issued");
    for (int c = 0; c < int'(DRAIN_LIMIT) && !asking_for(order_key); c++) begin
      @(posedge clk);
    end
    report(asking_for(order_key), "order key not asked for after three chain keys");

    // withdraw every tree key, then reuse the freed entries for order keys
    zeroize(slot_t'(KEY_IDS));
    working_ctr[KEY_IDS] = random_key();
    ctr_valid[KEY_IDS] <= 1'b1;
    repeat (4) @(posedge clk);
    foreach (fresh[k]) prefetches.push_back(fresh[k]);
    repeat (20) @(posedge clk);
    issued.delete();
    derive_hold = 1'b0;
    settle("order keys after the chain key repeat");
    recording = 1'b0;

    // check the order keys' turn
    foreach (issued[k]) begin
      foreach (fresh[f]) begin
        if (same_node(issued[k], fresh[f])) begin
          derived.push_back(fresh[f]);
        end
      end
    end
    report(derived.size() == 3, $sformatf("%0d of 3 order keys derived", derived.size()));
    foreach (derived[k]) begin
      report(derived[k] == fresh[k], $sformatf(
             "order key %0d derived as number %0d", derived[k].object[39:0] - 510, k));
    end
    $display("[pkc] chain key repeat: %0d order keys derived in turn", derived.size());
  endtask

  // Fill the reserved share with installed upper tree keys, which all
  // count as used, beside page keys in the shared entries, and ask for one
  // upper key more. It must take a reserved entry, so the page keys stay.
  task automatic upper_victim_share();
    logic [63:0] version;
    int unsigned derived_before;
    int unsigned expected;
    $display("[pkc] upper tree key with the reserved share full of used keys, %0d reserved entries",
             RESERVE);
    restart_cache();
    version = 64'h0000_1000_0000_0000 + 64'(key_offset) * 128;

    // cache page keys in the lowest shared entries
    ctr_percent = 100;
    page_span = 1;
    page_first.delete();
    page_again.delete();
    page_phase = 1;
    run_traffic("page keys beside the reserved share", PAGE_LOOKUPS, 0);
    page_phase = 0;

    // install one upper key per reserved entry, then one more
    for (int k = 0; k < int'(RESERVE); k++) begin
      prefetches.push_back(node_key(2 + k % 2, 600 + k, version, 1'b0));
    end
    settle("upper tree keys in the reserved share");
    prefetches.push_back(node_key(3, 700, version, 1'b0));
    settle("one upper tree key more");

    // ask for the same page keys again
    derived_before = derivations;
    page_phase = 2;
    run_traffic("the same page keys again", PAGE_LOOKUPS, 0);
    page_phase = 0;
    expected   = 0;
    foreach (page_again[key]) begin
      if (!page_first.exists(key)) begin
        expected++;
      end
    end
    $display("[pkc] upper tree key: %0d page keys asked for, %0d derived again, %0d new",
             page_first.size(), derivations - derived_before, expected);
    report(derivations - derived_before == expected, $sformatf(
           "%0d page keys derived again after an upper tree key took an entry, %0d were new",
           derivations - derived_before,
           expected
           ));
    page_span = PAGES;
  endtask

  // Offer prefetches one at a time behind the held unit, each once the last
  // has settled into the waiting count. Exactly PREFETCH_HOLD are taken,
  // and the next one waits until the keys are derived.
  task automatic prefetch_hold();
    logic [63:0] version;
    int unsigned taken;
    int unsigned offered;
    bit held;
    $display("[pkc] prefetches while keys wait without a pin, limit %0d", PREFETCH_HOLD);
    restart_cache();
    version = 64'h0000_1100_0000_0000 + 64'(key_offset) * 128;
    derive_hold = 1'b1;
    taken = 0;
    held = 1'b0;
    while (!held && taken <= PREFETCH_HOLD) begin
      offered = prefetches_taken;
      prefetches.push_back(node_key(1, 800 + taken, version, 1'b0));
      for (int c = 0; c < int'(HOLD_CYCLES) && prefetches_taken == offered; c++) begin
        @(posedge clk);
      end
      if (prefetches_taken == offered) begin
        held = 1'b1;
      end else begin
        taken++;
        repeat (10) @(posedge clk);
      end
    end
    $display("[pkc] prefetch limit: %0d taken, the next one %0s", taken,
             held ? "held back" : "taken as well");
    report(held && taken == PREFETCH_HOLD, $sformatf(
           "%0d prefetches taken before the port held back, limit %0d", taken, PREFETCH_HOLD));
    derive_hold = 1'b0;
    settle("prefetches after the hold");
  endtask

  localparam int unsigned FILL_WAIT_LIMIT = 300;
  localparam int unsigned FILL_KEY_IDS = 3;
  localparam int unsigned FILL_TAG_INDEX = 900;

  // requests of the time-out fill, each under a key of its own
  int unsigned fill_lookups = 0;
  int unsigned fill_tags = 0;

  // give a free tracker a lookup for a new page
  task automatic fill_lookup(logic [63:0] major);
    int unsigned first;
    first = $urandom % TRACKERS;
    for (int n = 0; n < int'(TRACKERS); n++) begin
      int unsigned idx;
      idx = (first + n) % TRACKERS;
      if (!lookups[idx].busy && !lookup_claimed[idx]) begin
        lookup_claimed[idx] = 1'b1;
        directed_lookups.push_back(
            '{idx: trk_idx_t'(idx), key_id: key_id_t'(fill_lookups % FILL_KEY_IDS), ctr: 1'b1,
            page: page_addr_t'(28'h0E10_000 + fill_lookups), major: major_t'(major)});
        fill_lookups++;
        return;
      end
    end
  endtask

  // send a tag op for a new counter block or level-1 node, walk and chain in turn
  task automatic fill_tag(logic [63:0] major, logic [63:0] version);
    meta_tag_req_t request;
    if (fill_tags % 2 == 0) begin
      request = block_tag(FILL_TAG_INDEX + fill_tags, major, fill_tags % 4 == 2);
    end else begin
      request = node_tag(1, FILL_TAG_INDEX + fill_tags, version, fill_tags % 4 == 3);
    end
    request.op = META_TAG_OP_W'(fill_tags);
    directed_tags.push_back(request);
    fill_tags++;
  endtask

  function automatic int unsigned busy_trackers();
    int unsigned count;
    count = 0;
    for (int i = 0; i < int'(TRACKERS); i++) begin
      if (lookups[i].busy || lookup_claimed[i]) begin
        count++;
      end
    end
    return count;
  endfunction

  // Stall derivation as a health alarm does and time out more keys than the
  // cache has entries, each lookup and tag op under a key of its own, so
  // that the timed-out keys fill the cache and wait without a pin. Then give
  // every tracker and tagger slot a new key while those keys still wait, end
  // the stall, and check that each waiting request is answered with its own key.
  task automatic time_out_fill();
    logic [63:0] major;
    logic [63:0] version;
    int unsigned tags_before;
    int unsigned answers_before;
    int unsigned checks_before;
    int unsigned timeouts_before;
    int unsigned timed_out;
    int unsigned taken;
    int unsigned shown;
    longint unsigned longest;
    longint unsigned start;
    $display("[pkc] time_out_fill: key-wait limit %0d, %0d entries, %0d trackers, %0d tagger slots",
             FILL_WAIT_LIMIT, PKC_ENTRIES, TRACKERS, TAG_SLOTS);
    restart_cache();
    major = 64'h0000_1200_0000_0000 + 64'(key_offset);
    version = 64'h0000_1280_0000_0000 + 64'(key_offset) * 128 + 5;
    fill_lookups = 0;
    fill_tags = 0;
    tags_before = tag_answers;
    timeouts_before = timeouts;
    no_key_tags = 0;
    timeout_wait_min = '1;
    timeout_wait_max = 0;
    tags_by_op = 1'b1;

    // stall derivation under a short key-wait limit
    wait_limit <= FILL_WAIT_LIMIT;
    stalled <= 1'b1;
    repeat (4) @(posedge clk);

    // keep every tracker and tagger slot on new keys until enough have timed out
    start = cycle;
    shown = 0;
    while (timeouts - timeouts_before + no_key_tags <= PKC_ENTRIES && cycle - start < DRAIN_LIMIT)
        begin
      fill_lookup(major);
      if (fill_tags - (tag_answers - tags_before) < TAG_SLOTS) begin
        fill_tag(major, version);
      end
      @(posedge clk);
      if (timeouts - timeouts_before + no_key_tags >= shown + TRACKERS) begin
        shown = timeouts - timeouts_before + no_key_tags;
        $display(
            "[pkc] time_out_fill: %0d keys timed out by cycle %0d, %0d lookups and %0d tag ops sent",
            shown, cycle, fill_lookups, fill_tags);
      end
    end

    // let the requests still waiting time out as well
    do begin
      @(posedge clk);
    end while ((busy_trackers() != 0 || fill_tags != tag_answers - tags_before) &&
               cycle - start < DRAIN_LIMIT);
    timed_out = timeouts - timeouts_before + no_key_tags;
    $display(
        "[pkc] time_out_fill: %0d keys timed out (%0d lookups, %0d tag ops) by cycle %0d, after %0d to %0d stalled cycles",
        timed_out, timeouts - timeouts_before, no_key_tags, cycle, timeout_wait_min,
        timeout_wait_max);
    report(busy_trackers() == 0 && fill_tags == tag_answers - tags_before, $sformatf(
           "%0d lookups and %0d tag ops unanswered %0d cycles into the stall",
           busy_trackers(),
           fill_tags - (tag_answers - tags_before),
           cycle - start
           ));
    report(timed_out == fill_lookups + fill_tags, $sformatf(
           "%0d of %0d requests timed out during the stall", timed_out, fill_lookups + fill_tags));
    report(timed_out > PKC_ENTRIES, $sformatf(
           "only %0d keys timed out, not more than the %0d entries", timed_out, PKC_ENTRIES));

    // new keys for every tracker and tagger slot while the timed-out keys wait
    answers_before = answers;
    checks_before = bank_checks;
    tags_before = tag_answers;
    ready_wait_max = 0;
    for (int i = 0; i < int'(TRACKERS); i++) begin
      fill_lookup(major);
    end
    for (int t = 0; t < int'(TAG_SLOTS); t++) begin
      fill_tag(major, version);
    end
    start = cycle;
    do begin
      @(posedge clk);
      taken = 0;
      for (int i = 0; i < int'(TRACKERS); i++) begin
        if (lookups[i].busy) begin
          taken++;
        end
      end
    end while ((taken != TRACKERS || tag_expects.size() != TAG_SLOTS) &&
               cycle - start < FILL_WAIT_LIMIT / 2);
    longest = 0;
    for (int i = 0; i < int'(TRACKERS); i++) begin
      if (lookups[i].busy && stalled_cycles - lookups[i].stalled_before > longest) begin
        longest = stalled_cycles - lookups[i].stalled_before;
      end
    end
    $display(
        "[pkc] time_out_fill: %0d lookups and %0d tag ops taken in %0d cycles, longest wait %0d stalled cycles",
        taken, tag_expects.size(), cycle - start, longest);
    report(taken == TRACKERS && tag_expects.size() == TAG_SLOTS, $sformatf(
           "%0d of %0d lookups and %0d of %0d tag ops taken while timed-out keys waited",
           taken,
           TRACKERS,
           tag_expects.size(),
           TAG_SLOTS
           ));

    // end the stall and let every key derive
    stalled <= 1'b0;
    start = cycle;
    do begin
      @(posedge clk);
    end while ((answers - answers_before != TRACKERS || tag_answers - tags_before != TAG_SLOTS ||
                checks.size() != 0 || reading_valid || checking_valid) &&
               cycle - start < KEY_WAIT_BOUND);
    $display(
        "[pkc] time_out_fill: %0d lookups answered, %0d keys checked, %0d tag ops answered by cycle %0d, longest wait after the stall %0d cycles, bound %0d",
        answers - answers_before, bank_checks - checks_before, tag_answers - tags_before, cycle,
        ready_wait_max, KEY_WAIT_BOUND);
    report(answers - answers_before == TRACKERS, $sformatf(
           "%0d of %0d waiting lookups answered after the stall", answers - answers_before, TRACKERS
           ));
    report(bank_checks - checks_before == TRACKERS, $sformatf(
           "%0d of %0d waiting lookups answered READY and checked",
           bank_checks - checks_before,
           TRACKERS
           ));
    report(
        tag_answers - tags_before == TAG_SLOTS, $sformatf(
        "%0d of %0d waiting tag ops answered after the stall", tag_answers - tags_before, TAG_SLOTS
        ));
    report(timeouts - timeouts_before + no_key_tags == timed_out, $sformatf(
           "%0d of the requests sent after the fill timed out",
           timeouts - timeouts_before + no_key_tags - timed_out
           ));
    wait_limit <= 32'hFFFF_FFFF;
    settle("time_out_fill");
    report($countones(u_pkc.entry_pinned) == 0, $sformatf(
           "%0d entries still pinned after every answer", $countones(u_pkc.entry_pinned)));
    tags_by_op = 1'b0;
    $display("[pkc] time_out_fill: done at cycle %0d", cycle);
  endtask


endmodule
