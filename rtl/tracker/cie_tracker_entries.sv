// Tracker entry table and scoreboard

module cie_tracker_entries
  import cie_pkg::*;
  import cie_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // reservation and attributed request
    input logic     reserve_i,
    input trk_idx_t reserve_idx_i,
    input logic     insert_i,
    input trk_req_t insert_req_i,

    // last write beat from the front end
    input logic     wdata_done_i,
    input trk_idx_t wdata_done_idx_i,

    // write strobes from the front end
    input logic     wbeat_i,
    input trk_idx_t wbeat_idx_i,
    input logic     wbeat_partial_i,

    // memory steps
    input trk_vec_t mem_grant_i,
    input logic     mem_rbeat_i,
    input trk_idx_t mem_rbeat_idx_i,
    input logic     mem_rbeat_last_i,
    input logic     mem_rbeat_error_i,
    input logic     raw_beat_i,
    input trk_idx_t raw_beat_idx_i,
    input land_t    land_i,
    input trk_vec_t mem_bresp_sel_i,
    input logic     mem_bresp_error_i,
    input trk_vec_t mem_bresp_next_i,

    // key steps
    input trk_vec_t                  lookup_grant_i,
    input logic                      answer_i,
    input pkc_answer_t               answer_data_i,
    input trk_vec_t                  unpin_grant_i,
    input logic                      zeroize_i,
    input slot_t                     zeroize_slot_i,
    input logic        [KEY_IDS-1:0] key_ctr_valid_i,

    // crypto steps
    input trk_vec_t tweak_grant_i,
    input logic     tweak_done_i,
    input trk_idx_t tweak_done_idx_i,
    input trk_vec_t enc_grant_i,
    input logic     op_last_i,
    input trk_idx_t op_last_idx_i,
    input logic     op_last_encrypt_i,
    input logic     near_i,
    input trk_idx_t near_idx_i,

    // counter-mode steps
    input trk_vec_t         ctr_grant_i,
    input logic             ctr_answer_i,
    input ctr_answer_t      ctr_answer_data_i,
    input trk_vec_t         incr_grant_i,
    input logic             incr_answer_i,
    input ctr_incr_answer_t incr_answer_data_i,
    input trk_vec_t         tag_grant_i,
    input trk_vec_t         tag_taken_i,
    input trk_vec_t         fault_grant_i,
    input logic             ks_land_i,
    input trk_idx_t         ks_land_idx_i,
    input logic             ks_land_last_i,
    input logic             j0_i,
    input trk_idx_t         j0_idx_i,
    input data_tag_t        j0_value_i,
    input logic             hash_i,
    input trk_idx_t         hash_idx_i,
    input data_tag_t        hash_value_i,

    // re-encryption job
    input logic     reenc_idle_i,
    input logic     reenc_committing_i,
    input trk_idx_t reenc_trigger_i,
    input trk_vec_t reenc_hold_i,
    input logic     reenc_commit_i,
    input logic     reenc_fail_i,

    // response steps
    input trk_vec_t rresp_grant_i,
    input logic     rresp_done_i,
    input trk_idx_t rresp_done_idx_i,
    input logic     rresp_out_done_i,
    input trk_idx_t rresp_out_done_idx_i,
    input trk_vec_t bresp_grant_i,

    // schedule and state
    output trk_vec_t                   mem_ready_o,
    output trk_vec_t                   mem_write_o,
    output trk_vec_t                   lookup_cand_o,
    output trk_vec_t                   unpin_cand_o,
    output trk_vec_t                   tweak_cand_o,
    output trk_vec_t                   enc_cand_o,
    output trk_vec_t                   rresp_cand_o,
    output trk_vec_t                   rresp_early_o,
    output trk_vec_t                   bresp_cand_o,
    output trk_vec_t                   ctr_cand_o,
    output trk_vec_t                   incr_cand_o,
    output trk_vec_t                   tag_cand_o,
    output trk_vec_t                   fault_cand_o,
    output data_tag_t   [TRACKERS-1:0] residual_o,
    output trk_vec_t                   check_pass_o,
    output logic                       ctr_held_o,
    output major_t                     guess_major_o,
    output trk_vec_t                   entry_free_o,
    output entry_ctl_t  [TRACKERS-1:0] entry_ctl_o,
    output entry_info_t [TRACKERS-1:0] entry_info_o,
    output land_count_t [TRACKERS-1:0] land_count_o
);

  entry_ctl_t [TRACKERS-1:0] ctl_q;
  entry_ctl_t [TRACKERS-1:0] ctl_d;
  entry_info_t [TRACKERS-1:0] info_q;
  trk_vec_t mem_ready_q;
  trk_vec_t mem_ready_d;
  land_count_t [TRACKERS-1:0] land_count_q;

  line_req_t insert_req;
  logic insert_no_mem;
  logic insert_xts;
  logic insert_mem_ready;
  trk_vec_t insert_sel;

  trk_vec_t id_match;
  trk_vec_t line_match;
  trk_idx_t line_pred_idx;
  logic line_pred_read;

  trk_vec_t write_vec;
  trk_vec_t wdata_done_vec;
  trk_vec_t started_vec;
  trk_vec_t released_vec;
  trk_vec_t pred_started;
  trk_vec_t pred_released;
  trk_vec_t pred_answered;
  trk_vec_t enc_started_vec;
  trk_vec_t pred_enc_started;
  trk_vec_t enc_in_order;
  trk_vec_t answered_vec;
  trk_vec_t mem_eligible;
  trk_vec_t enc_mem_ready;

  trk_vec_t rmw_phase;
  trk_vec_t busy;
  trk_vec_t busy_mem;
  trk_vec_t busy_crypto;
  trk_vec_t finished;
  trk_vec_t zeroize_hit;
  trk_vec_t key_lost;
  trk_vec_t answer_sel;
  trk_vec_t answer_ready;
  trk_vec_t late_cand;
  trk_vec_t land_sel;
  logic land_last;
  trk_vec_t rbeat_sel;
  trk_vec_t bresp_sel;
  trk_vec_t op_last_sel;

  logic insert_ctr;
  trk_vec_t ctr_answer_sel;
  trk_vec_t incr_answer_sel;
  trk_vec_t ks_land_sel;
  trk_vec_t j0_sel;
  trk_vec_t hash_sel;
  logic ctr_answer_ok;
  logic ctr_answer_zero;
  logic incr_answer_major;
  trk_vec_t direct;
  trk_vec_t ghash_wait;
  trk_vec_t settled;
  trk_vec_t held;
  trk_vec_t fault_set;
  fault_type_e [TRACKERS-1:0] fault_kind;
  data_tag_t [TRACKERS-1:0] residual_q;
  data_tag_t [TRACKERS-1:0] residual_d;
  land_count_t [TRACKERS-1:0] hash_count_q;
  land_count_t [TRACKERS-1:0] hash_count_d;
  trk_vec_t check_now;
  trk_vec_t check_fail;
  trk_vec_t commit_sel;
  trk_vec_t fail_sel;

  logic guess_load_q;
  logic guess_load;
  trk_idx_t guess_idx_q;
  page_addr_t guess_load_page;
  logic [MAJOR_GUESSES-1:0] guess_valid_q;
  page_addr_t guess_page_q[MAJOR_GUESSES];
  major_t guess_major_q[MAJOR_GUESSES];
  page_addr_t insert_page;
  guess_slot_t insert_slot;
  logic insert_guess;
  logic guess_miss;

  logic pass_r_valid;
  trk_idx_t pass_r_idx;
  logic pass_b_valid;
  trk_idx_t pass_b_idx;
  trk_vec_t head_set;

  assign entry_ctl_o = ctl_q;
  assign entry_info_o = info_q;
  assign mem_ready_o = mem_ready_q;
  assign land_count_o = land_count_q;
  assign residual_o = residual_q;
  assign check_pass_o = check_now & ~check_fail;

  // XTS and counter-mode lines learn their key and counter state after insert.
  assign insert_req = insert_req_i.req;
  assign insert_no_mem = insert_req.desc.burst_error || insert_req_i.attr.access_fault ||
                         insert_req_i.attr.tree_closed || (insert_req_i.attr.policy == POLICY_RESERVED);
  assign insert_xts = (insert_req_i.attr.policy == POLICY_XTS) && !insert_no_mem;
  assign insert_ctr = (insert_req_i.attr.policy == POLICY_CTR) && !insert_no_mem;
  assign insert_sel = insert_i ? decode(insert_req.idx) : '0;
  assign answer_sel = answer_i ? decode(answer_data_i.idx) : '0;
  assign answer_ready = (answer_data_i.status == PKC_READY) ? answer_sel : '0;
  assign land_sel = land_i.valid ? decode(land_i.idx) : '0;
  assign land_last = (land_i.beat == beat_idx_t'(BEATS - 1));
  assign rbeat_sel = mem_rbeat_i ? decode(mem_rbeat_idx_i) : '0;
  assign bresp_sel = mem_bresp_sel_i;
  assign op_last_sel = op_last_i ? decode(op_last_idx_i) : '0;
  assign ctr_answer_sel = ctr_answer_i ? decode(ctr_answer_data_i.idx) : '0;
  assign incr_answer_sel = incr_answer_i ? decode(incr_answer_data_i.idx) : '0;
  assign ks_land_sel = ks_land_i ? decode(ks_land_idx_i) : '0;
  assign j0_sel = j0_i ? decode(j0_idx_i) : '0;
  assign hash_sel = hash_i ? decode(hash_idx_i) : '0;
  assign ctr_answer_ok = (ctr_answer_data_i.status == CTR_OK);
  assign commit_sel = reenc_commit_i ? decode(reenc_trigger_i) : '0;
  assign fail_sel = reenc_fail_i ? decode(reenc_trigger_i) : '0;
  assign ctr_answer_zero = (ctr_answer_data_i.major == '0) && (ctr_answer_data_i.minor == '0);
  assign incr_answer_major = incr_answer_i && (incr_answer_data_i.status == CTR_INCR_MAJOR);

  // A counter-mode write on the page of the last answer looks up its key at
  // once under that answer's major. A partial write confirms the major with
  // its own counter lookup, and a key taken under another one is released and
  // looked up again. A whole-line write sends no lookup and lets its
  // increment check the major instead.
  assign insert_page = page_addr_t'(insert_req.line_addr >> LINE_INDEX_W);
  assign insert_slot = guess_slot_t'(insert_page);
  assign insert_guess = insert_ctr && insert_req.write && guess_valid_q[insert_slot] &&
                        (insert_page == guess_page_q[insert_slot]);
  assign guess_miss = ctr_answer_ok && (ctr_answer_data_i.major != info_q[ctr_answer_data_i.idx].major);
  assign guess_major_o = guess_major_q[insert_slot];

  // gather flag vectors
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      write_vec[i] = ctl_q[i].write;
      wdata_done_vec[i] = ctl_q[i].wdata_done;
      started_vec[i] = ctl_q[i].started;
      released_vec[i] = ctl_q[i].released;
      answered_vec[i] = ctl_q[i].ctr_answered;
      enc_started_vec[i] = ctl_q[i].enc_started;
      direct[i] = ctl_q[i].write && ctl_q[i].major_guess && ctl_q[i].wdata_done &&
                  !ctl_q[i].partial;
    end
  end

  // A tail granted in this cycle no longer takes a successor, so the new
  // entry starts as head instead of waiting for a hand-over that has passed.
  always_comb begin
    for (int unsigned j = 0; j < TRACKERS; j++) begin
      id_match[j] = insert_i && ctl_q[j].inserted && ctl_q[j].id_tail && !ctl_q[j].picked &&
                    !rresp_grant_i[j] && !bresp_grant_i[j] &&
                    (ctl_q[j].write == insert_req.write) && (info_q[j].id == insert_req.id);
      line_match[j] = insert_i && !insert_no_mem && ctl_q[j].inserted && ctl_q[j].line_tail &&
                      !ctl_q[j].released && (info_q[j].line_addr == insert_req.line_addr);
    end
  end

  assign line_pred_idx  = encode(line_match);
  assign line_pred_read = |(line_match & ~write_vec);

  // look up the line predecessor of every entry
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      pred_started[i] = started_vec[info_q[i].line_pred];
      pred_released[i] = released_vec[info_q[i].line_pred];
      pred_answered[i] = answered_vec[info_q[i].line_pred];
      pred_enc_started[i] = enc_started_vec[info_q[i].line_pred];
    end
  end

  // An XTS write starts its encryption only behind every older write on its
  // line, because a zeroize keeps a write whose encryption has started and
  // drops one that has not. A write ahead must have started its encryption,
  // and a read ahead must have started its fetch, which it does only once
  // the older writes are done.
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      enc_in_order[i] = !ctl_q[i].line_pred_valid ||
                        (ctl_q[i].line_pred_read ? pred_started[i] : pred_enc_started[i]);
    end
  end

  // Reads to one line may overlap, so a read starts behind a read that has
  // started. A write starts only when its line has nothing older in flight.
  // An XTS read starts in the cycle its key answer arrives and computes its
  // tweak during the fetch. An XTS write asks for memory once its encryption
  // has been picked, and its W beats follow the ciphertext as it lands. A
  // partial XTS write first reads its line, then writes the merged ciphertext.
  // A counter-mode read fetches once its key is pinned and computes its
  // keystream and J0 during the fetch. A partial counter-mode write reads and
  // verifies its line first, unless its counter is (0, 0).
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      rmw_phase[i] = ctl_q[i].write && ctl_q[i].partial && !ctl_q[i].rmw_started &&
                     (ctl_q[i].xts || (ctl_q[i].ctr && !ctl_q[i].ctr_zero));
      mem_write_o[i] = ctl_q[i].write && !rmw_phase[i];
      if (!ctl_q[i].write) begin
        mem_eligible[i] = !ctl_q[i].started &&
                          (!(ctl_q[i].xts || ctl_q[i].ctr) || ctl_q[i].key_ready || answer_ready[i]) &&
                          (!ctl_q[i].line_pred_valid || (ctl_q[i].line_pred_read && pred_started[i]));
      end else if (rmw_phase[i]) begin
        mem_eligible[i] = ctl_q[i].wdata_done && !ctl_q[i].line_pred_valid &&
                          (ctl_q[i].xts ? ctl_q[i].tweak_done
                                        : (ctl_q[i].key_ready && ctl_q[i].ctr_answered));
      end else begin
        mem_eligible[i] = !ctl_q[i].started && !ctl_q[i].line_pred_valid &&
                          ((ctl_q[i].xts || ctl_q[i].ctr) ? ctl_q[i].enc_started
                                                           : ctl_q[i].wdata_done);
      end
      mem_eligible[i] = mem_eligible[i] && ctl_q[i].inserted && !ctl_q[i].no_mem;
    end
  end

  // An entry with nothing to wait for is ready in the cycle after insert.
  assign insert_mem_ready = insert_i && !insert_no_mem && !insert_xts && !insert_ctr &&
                            (line_match == '0) &&
                            (!insert_req.write || wdata_done_vec[insert_req.idx] ||
                             (wdata_done_i && (wdata_done_idx_i == insert_req.idx)));
  // An encrypted write asks for memory in the cycle after its encryption is picked.
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      enc_mem_ready[i] = enc_grant_i[i] && ctl_q[i].inserted && ctl_q[i].write && !ctl_q[i].no_mem &&
                         !rmw_phase[i] && !ctl_q[i].started && !ctl_q[i].line_pred_valid &&
                         !ctl_q[i].enc_started && (ctl_q[i].xts || ctl_q[i].incr_done);
    end
  end

  assign mem_ready_d = ((mem_eligible | enc_mem_ready) & ~mem_grant_i & ~zeroize_hit) |
                       (insert_mem_ready ? insert_sel : '0);

  // key and crypto candidates
  // A counter-mode entry looks up its counter once older writes on its line
  // are done, then its page key. A write waits for its data before its
  // counter lookup, and a write that guessed its major looks up its key
  // beside it. A read behind a read waits until that read has its counter,
  // which it took only after the older writes. A write increments only with
  // its key pinned, its counter answered and its data in, and a partial write
  // only after its read verified. The J0 goes on the side lane like a tweak,
  // the keystream on the data lanes, and a write hashes its ciphertext once
  // it has landed. A write returns its pin once its tag is computed.
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      ctr_cand_o[i] = ctl_q[i].inserted && ctl_q[i].ctr && !ctl_q[i].no_mem && !ctl_q[i].ctr_sent &&
                      !direct[i] &&
                      !reenc_hold_i[i] && !ctl_q[i].retry && key_ctr_valid_i[info_q[i].key_id] &&
                      (!ctl_q[i].write || ctl_q[i].wdata_done) &&
                      (!ctl_q[i].line_pred_valid ||
                       (!ctl_q[i].write && ctl_q[i].line_pred_read &&
                        (pred_started[i] || pred_answered[i])));
      lookup_cand_o[i] = (ctl_q[i].inserted && ctl_q[i].xts && !ctl_q[i].lookup_sent) ||
                         (insert_sel[i] && (insert_xts || (insert_guess && reenc_idle_i))) ||
                         (ctl_q[i].inserted && ctl_q[i].ctr && !ctl_q[i].no_mem &&
                          (ctl_q[i].ctr_answered || (ctl_q[i].major_guess && !reenc_hold_i[i])) &&
                          !ctl_q[i].lookup_sent && !ctl_q[i].retry);
      incr_cand_o[i] = ctl_q[i].inserted && ctl_q[i].ctr && ctl_q[i].write && !ctl_q[i].no_mem &&
                       ctl_q[i].key_ready &&
                       (ctl_q[i].ctr_answered || (direct[i] && !ctl_q[i].line_pred_valid)) &&
                       ctl_q[i].wdata_done && !ctl_q[i].incr_sent &&
                       !ctl_q[i].retry && !reenc_hold_i[i] && key_ctr_valid_i[info_q[i].key_id] &&
                       !(!reenc_idle_i && (info_q[i].minor == '1)) &&
                       !(zeroize_i && (slot_t'(info_q[i].key_id) == zeroize_slot_i)) &&
                       (!ctl_q[i].partial || ctl_q[i].ctr_zero ||
                        (ctl_q[i].tag_checked && ctl_q[i].rmw_done && ctl_q[i].ks_done));
      unpin_cand_o[i] = ctl_q[i].pinned &&
                        ((ctl_q[i].ops_done && !ctl_q[i].ctr) || finished[i] ||
                         (ctl_q[i].retry && !busy[i]) ||
                         (ctl_q[i].write && ctl_q[i].incr_done && ctl_q[i].tag_checked));
      if (ctl_q[i].ctr) begin
        tweak_cand_o[i] = ctl_q[i].inserted && !ctl_q[i].no_mem && ctl_q[i].key_ready &&
                          !ctl_q[i].tweak_issued &&
                          (!ctl_q[i].write || ctl_q[i].incr_done ||
                           (ctl_q[i].wdata_done && ctl_q[i].partial && ctl_q[i].ctr_answered &&
                            !ctl_q[i].ctr_zero && !ctl_q[i].incr_sent));
      end else begin
        tweak_cand_o[i] = ctl_q[i].inserted && !ctl_q[i].no_mem && ctl_q[i].key_ready &&
                          !ctl_q[i].tweak_issued;
      end
      late_cand[i] = ctl_q[i].inserted && !ctl_q[i].no_mem && !ctl_q[i].write && !ctl_q[i].ctr &&
                     ctl_q[i].raw_held && ctl_q[i].tweak_done && !ctl_q[i].late_started;
      enc_cand_o[i] = late_cand[i] ||
                      (ctl_q[i].inserted && !ctl_q[i].no_mem && ctl_q[i].xts && ctl_q[i].write &&
                       !ctl_q[i].enc_started && ctl_q[i].wdata_done && ctl_q[i].tweak_done &&
                       (!ctl_q[i].partial || ctl_q[i].rmw_done) && enc_in_order[i]) ||
                      (ctl_q[i].inserted && !ctl_q[i].no_mem && ctl_q[i].ctr && ctl_q[i].key_ready &&
                       !ctl_q[i].ks_issued &&
                       (!ctl_q[i].write || (ctl_q[i].wdata_done && ctl_q[i].partial &&
                                            ctl_q[i].ctr_answered && !ctl_q[i].ctr_zero &&
                                            !ctl_q[i].incr_sent))) ||
                      (ctl_q[i].inserted && ctl_q[i].ctr && ctl_q[i].incr_done &&
                       !ctl_q[i].enc_started) ||
                      (ctl_q[i].inserted && ctl_q[i].ctr && ctl_q[i].cipher_done &&
                       !ctl_q[i].hash_started);
      tag_cand_o[i] = ctl_q[i].inserted && ctl_q[i].ctr && ctl_q[i].incr_done &&
                      ctl_q[i].tag_checked && !ctl_q[i].tag_sent;
      fault_cand_o[i] = ctl_q[i].fault_pending;
    end
  end

  // An entry that gives up its memory access still waits for every answer,
  // op and memory return in flight, so that none of them reaches a later user.
  // A raw line that is failed before its late decryption starts is never decrypted.
  // A write finishes in the cycle its memory B arrives.
  // A counter-mode line also waits for its counter answers, keystream and
  // GHASH results. It finishes once its tag is checked, or for a write once
  // its tag has gone to the metadata engine.
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      ghash_wait[i] = ctl_q[i].ctr && (hash_count_q[i] != land_count_t'(BEATS)) &&
                      ((!ctl_q[i].write && ctl_q[i].started) ||
                       (ctl_q[i].write && ctl_q[i].rmw_started && !ctl_q[i].incr_done) ||
                       ctl_q[i].hash_started);
      busy_mem[i] = ctl_q[i].started && !ctl_q[i].mem_done &&
                    !(ctl_q[i].no_mem && ctl_q[i].raw_held && !ctl_q[i].late_started);
      busy_crypto[i] = (ctl_q[i].rmw_started && !ctl_q[i].rmw_done) ||
                       (ctl_q[i].xts && !ctl_q[i].key_answered) ||
                       (ctl_q[i].ctr && ctl_q[i].ctr_sent && !ctl_q[i].ctr_answered) ||
                       (ctl_q[i].ctr && ctl_q[i].lookup_sent && !ctl_q[i].key_answered) ||
                       (ctl_q[i].incr_sent && !ctl_q[i].incr_done && !ctl_q[i].retry &&
                        !ctl_q[i].no_mem) ||
                       (ctl_q[i].ks_issued && !ctl_q[i].ks_done) ||
                       (ctl_q[i].tweak_issued && !ctl_q[i].tweak_done) ||
                       (ctl_q[i].enc_started && !ctl_q[i].cipher_done) || ghash_wait[i];
      busy[i] = busy_mem[i] || busy_crypto[i];
      if (!ctl_q[i].ctr) begin
        settled[i] = 1'b1;
      end else if (ctl_q[i].write) begin
        settled[i] = !busy_crypto[i] && ctl_q[i].tag_taken;
      end else begin
        settled[i] = !busy[i] && ctl_q[i].ks_done && ctl_q[i].tweak_done &&
                     (ctl_q[i].tag_checked || ctl_q[i].error);
      end
      finished[i] = ((ctl_q[i].mem_done || bresp_sel[i]) && settled[i]) || (ctl_q[i].no_mem && !busy[i]);
    end
  end

  // A read holds its counter from its answer until its fetch is done, and a
  // write from its increment until both memory's B and the metadata engine's
  // take of its tag. The B can come first, and a tree initialization that
  // started in between would take the tag under the next tree.
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      held[i] = ctl_q[i].inserted && ctl_q[i].ctr &&
                (ctl_q[i].write ? (ctl_q[i].incr_done && !ctl_q[i].no_mem &&
                                   !(ctl_q[i].mem_done && ctl_q[i].tag_taken))
                                : (ctl_q[i].ctr_answered && !ctl_q[i].ctr_zero &&
                                   !ctl_q[i].no_mem && !ctl_q[i].mem_done));
    end
  end

  assign ctr_held_o = (held != '0);

  // A read decrypted on arrival may start its response once all of its memory
  // beats are in and its first beat lands within two cycles. The response then
  // waits for each beat to land, and is not started earlier because it would
  // hold up lines that land sooner. A counter-mode read may start once its
  // keystream and J0 are in and its first beat has landed, and its beats then
  // wait in the response queue for the tag check.
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      rresp_cand_o[i] = ctl_q[i].inserted && !ctl_q[i].write && ctl_q[i].head && !ctl_q[i].picked &&
                        finished[i];
      rresp_early_o[i] = ctl_q[i].inserted && !ctl_q[i].write && ctl_q[i].head &&
                         !ctl_q[i].picked && !ctl_q[i].no_mem && !finished[i] &&
                         ((ctl_q[i].fetched && ctl_q[i].first_near && ctl_q[i].xts) ||
                          (ctl_q[i].ctr && !ctl_q[i].error && ctl_q[i].ks_done &&
                           ctl_q[i].tweak_done && (land_count_q[i] != '0)));
      bresp_cand_o[i] = ctl_q[i].inserted && ctl_q[i].write && ctl_q[i].head && !ctl_q[i].picked &&
                        ctl_q[i].wdata_done && (finished[i] || (mem_bresp_next_i[i] && settled[i]));
      entry_free_o[i] = ctl_q[i].inserted && ctl_q[i].responded && ctl_q[i].released &&
                        !ctl_q[i].pinned && !ctl_q[i].fault_pending;
    end
  end

  // Zeroize fails reads whose data has not been released, counter-mode writes
  // that have not sent their increment and XTS writes whose encryption has not
  // started. A memory access already issued still runs out. A counter-mode
  // read started ahead of its tag check has released nothing until the check.
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      if (insert_sel[i]) begin
        zeroize_hit[i] = zeroize_i && (insert_xts || insert_ctr) &&
                         (slot_t'(insert_req_i.attr.key_id) == zeroize_slot_i);
      end else begin
        zeroize_hit[i] = zeroize_i && ctl_q[i].inserted && (ctl_q[i].xts || ctl_q[i].ctr) &&
                         (slot_t'(info_q[i].key_id) == zeroize_slot_i);
      end
      if (ctl_q[i].write && ctl_q[i].ctr) begin
        zeroize_hit[i] = zeroize_hit[i] &&
                         (!ctl_q[i].incr_sent ||
                          (ctl_q[i].overflow &&
                           !(reenc_committing_i && (reenc_trigger_i == trk_idx_t'(i)))));
      end else if (ctl_q[i].write) begin
        zeroize_hit[i] = zeroize_hit[i] && !ctl_q[i].enc_started && !enc_grant_i[i];
      end else begin
        zeroize_hit[i] = zeroize_hit[i] && !rresp_grant_i[i] &&
                         (!ctl_q[i].picked ||
                          (ctl_q[i].gated && !ctl_q[i].tag_checked && !check_pass_o[i]));
      end
    end
  end

  // A tree initialization clears every counter-mode working key before the
  // tree opens again. A read that has not sent its counter lookup and a write
  // that has not sent its increment fail once their key is gone, because a
  // later lookup would be answered from the next tree.
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      key_lost[i] = ctl_q[i].inserted && ctl_q[i].ctr && !ctl_q[i].no_mem &&
                    !key_ctr_valid_i[info_q[i].key_id] &&
                    (ctl_q[i].write ? !ctl_q[i].incr_sent : !ctl_q[i].ctr_sent);
    end
  end

  // hand the head of each ID chain to the successor of a granted entry
  always_comb begin
    pass_r_valid = 1'b0;
    pass_r_idx   = '0;
    pass_b_valid = 1'b0;
    pass_b_idx   = '0;
    for (int unsigned j = 0; j < TRACKERS; j++) begin
      if (rresp_grant_i[j] && ctl_q[j].id_succ_valid) begin
        pass_r_valid = 1'b1;
        pass_r_idx   = pass_r_idx | info_q[j].id_succ;
      end
      if (bresp_grant_i[j] && ctl_q[j].id_succ_valid) begin
        pass_b_valid = 1'b1;
        pass_b_idx   = pass_b_idx | info_q[j].id_succ;
      end
    end
    head_set = (pass_r_valid ? decode(pass_r_idx) : '0) | (pass_b_valid ? decode(pass_b_idx) : '0);
  end

  // next state of every entry
  always_comb begin
    ctl_d = ctl_q;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      // clear on reservation
      if (reserve_i && (reserve_idx_i == trk_idx_t'(i))) begin
        ctl_d[i] = '0;
      end

      // fill on insert
      if (insert_sel[i]) begin
        ctl_d[i].inserted = 1'b1;
        ctl_d[i].write = insert_req.write;
        ctl_d[i].xts = insert_xts;
        ctl_d[i].ctr = insert_ctr;
        ctl_d[i].no_mem = insert_no_mem;
        ctl_d[i].error = insert_no_mem;
        ctl_d[i].released = insert_no_mem;
        ctl_d[i].head = (id_match == '0);
        ctl_d[i].id_tail = 1'b1;
        ctl_d[i].line_tail = !insert_no_mem;
        ctl_d[i].line_pred_valid = (line_match != '0);
        ctl_d[i].line_pred_read = line_pred_read;
        ctl_d[i].major_guess = insert_guess;
      end

      // write data may complete before or after insert
      if (wbeat_i && wbeat_partial_i && (wbeat_idx_i == trk_idx_t'(i))) begin
        ctl_d[i].partial = 1'b1;
      end
      if (wdata_done_i && (wdata_done_idx_i == trk_idx_t'(i))) begin
        ctl_d[i].wdata_done = 1'b1;
      end

      // link the new entry behind its tails
      if (id_match[i]) begin
        ctl_d[i].id_tail = 1'b0;
        ctl_d[i].id_succ_valid = 1'b1;
      end
      if (line_match[i]) begin
        ctl_d[i].line_tail = 1'b0;
      end

      // key steps
      if (lookup_grant_i[i]) begin
        ctl_d[i].lookup_sent = 1'b1;
      end
      if (answer_sel[i]) begin
        ctl_d[i].key_answered = 1'b1;
        if (answer_data_i.status == PKC_READY) begin
          ctl_d[i].key_ready = 1'b1;
          ctl_d[i].pinned = 1'b1;
        end else begin
          ctl_d[i].error  = 1'b1;
          ctl_d[i].no_mem = 1'b1;
        end
      end
      if (unpin_grant_i[i]) begin
        ctl_d[i].pinned = 1'b0;
      end

      // counter steps
      if (ctr_grant_i[i]) begin
        ctl_d[i].ctr_sent = 1'b1;
      end
      if (ctr_answer_sel[i] && ctl_q[i].major_guess && guess_miss &&
          (ctl_q[i].lookup_sent || lookup_grant_i[i])) begin
        ctl_d[i].major_guess = 1'b0;
        ctl_d[i].ctr_sent = 1'b0;
        ctl_d[i].retry = 1'b1;
      end else if (ctr_answer_sel[i]) begin
        ctl_d[i].ctr_answered = 1'b1;
        ctl_d[i].major_guess  = 1'b0;
        if (!ctr_answer_ok) begin
          ctl_d[i].error  = 1'b1;
          ctl_d[i].no_mem = 1'b1;
        end else if (!ctl_q[i].write) begin
          ctl_d[i].ctr_zero = ctr_answer_zero;
          ctl_d[i].no_mem   = ctl_q[i].no_mem || ctr_answer_zero;

          // A read at (0, 0) never looks up its key, so refuse a key ID
          // without a counter-mode working key here.
          if (ctr_answer_zero && !key_ctr_valid_i[info_q[i].key_id]) begin
            ctl_d[i].error = 1'b1;
          end
        end else if (!ctl_q[i].rmw_started && !ctl_q[i].ks_issued) begin
          ctl_d[i].ctr_zero = ctr_answer_zero;
        end
      end
      if (incr_grant_i[i]) begin
        ctl_d[i].incr_sent = 1'b1;
      end
      if (incr_answer_sel[i]) begin
        case (incr_answer_data_i.status)
          CTR_INCR_OK: begin
            ctl_d[i].incr_done = 1'b1;
            ctl_d[i].tweak_issued = 1'b0;
            ctl_d[i].tweak_done = 1'b0;
            ctl_d[i].tag_checked = 1'b0;
          end
          // A block that has left the cache is looked up again, like a read.
          CTR_INCR_RETRY: begin
            ctl_d[i].retry = 1'b1;
            ctl_d[i].major_guess = 1'b0;
          end
          // Nothing was incremented. A whole-line write pins the key of the
          // answered major and increments again, and a partial write looks
          // its counter up again as it does after a RETRY.
          CTR_INCR_MAJOR: begin
            ctl_d[i].retry = 1'b1;
            ctl_d[i].major_guess = !ctl_q[i].partial;
          end
          // The job takes the write and its pin, and looks up the new page
          // key under this entry. An overflow during another job retries.
          CTR_INCR_OVERFLOW: begin
            if (reenc_idle_i) begin
              ctl_d[i].overflow = 1'b1;
              ctl_d[i].pinned = 1'b0;
              ctl_d[i].key_ready = 1'b0;
              ctl_d[i].key_answered = 1'b0;
            end else begin
              ctl_d[i].retry = 1'b1;
              ctl_d[i].major_guess = 1'b0;
            end
          end
          default: begin
            ctl_d[i].error  = 1'b1;
            ctl_d[i].no_mem = 1'b1;
          end
        endcase
      end

      // the job has committed, the write takes minor 0 of the new major
      if (commit_sel[i]) begin
        ctl_d[i].overflow = 1'b0;
        ctl_d[i].incr_done = 1'b1;
        ctl_d[i].tweak_issued = 1'b0;
        ctl_d[i].tweak_done = 1'b0;
        ctl_d[i].tag_checked = 1'b0;
      end
      if (fail_sel[i]) begin
        ctl_d[i].error  = 1'b1;
        ctl_d[i].no_mem = 1'b1;
      end

      // Look up again after a retry once the pin is returned. A partial write
      // keeps the line it has read and verified.
      if (ctl_q[i].retry && !ctl_q[i].pinned && !busy[i]) begin
        ctl_d[i].retry = 1'b0;
        ctl_d[i].ctr_sent = 1'b0;
        ctl_d[i].ctr_answered = 1'b0;
        ctl_d[i].lookup_sent = 1'b0;
        ctl_d[i].key_answered = 1'b0;
        ctl_d[i].key_ready = 1'b0;
        ctl_d[i].incr_sent = 1'b0;
      end

      // crypto steps
      if (tweak_grant_i[i]) begin
        ctl_d[i].tweak_issued = 1'b1;
      end
      if (tweak_done_i && (tweak_done_idx_i == trk_idx_t'(i)) && ctl_q[i].tweak_issued) begin
        ctl_d[i].tweak_done = 1'b1;
      end
      if (enc_grant_i[i]) begin
        if (ctl_q[i].ctr && ctl_q[i].incr_done) begin
          ctl_d[i].enc_started  = 1'b1;
          ctl_d[i].hash_started = ctl_q[i].enc_started;
        end else if (ctl_q[i].ctr) begin
          ctl_d[i].ks_issued = 1'b1;
        end else if (ctl_q[i].write) begin
          ctl_d[i].enc_started = 1'b1;
        end else begin
          ctl_d[i].late_started = 1'b1;
        end
      end
      if (ks_land_sel[i] && ks_land_last_i) begin
        ctl_d[i].ks_done = 1'b1;
      end
      if (near_i && (near_idx_i == trk_idx_t'(i)) && !ctl_q[i].write) begin
        ctl_d[i].first_near = 1'b1;
      end
      if (op_last_sel[i] && !ctl_q[i].ctr && (op_last_encrypt_i || !ctl_q[i].write)) begin
        ctl_d[i].ops_done = 1'b1;
      end

      // memory steps
      if (mem_grant_i[i]) begin
        if (rmw_phase[i]) begin
          ctl_d[i].rmw_started = 1'b1;
        end else begin
          ctl_d[i].started = 1'b1;
        end
      end
      if (raw_beat_i && (raw_beat_idx_i == trk_idx_t'(i))) begin
        ctl_d[i].raw = 1'b1;
      end
      if (rbeat_sel[i] && !ctl_q[i].write) begin
        ctl_d[i].error   = ctl_q[i].error || mem_rbeat_error_i;
        ctl_d[i].fetched = ctl_q[i].fetched || (mem_rbeat_last_i && ctl_q[i].xts && !ctl_d[i].raw);
      end
      if (land_sel[i] && land_i.raw) begin
        ctl_d[i].error = ctl_q[i].error || land_i.error;
        ctl_d[i].raw_held = ctl_q[i].raw_held || land_last;
      end
      if (land_sel[i] && !land_i.raw && !land_i.encrypt) begin
        ctl_d[i].error = ctl_q[i].error || land_i.error;
        if (ctl_q[i].write) begin
          ctl_d[i].no_mem   = ctl_q[i].no_mem || land_i.error;
          ctl_d[i].rmw_done = ctl_q[i].rmw_done || land_last;
        end else begin
          ctl_d[i].mem_done = ctl_q[i].mem_done || land_last;
        end
      end
      if (land_sel[i] && land_i.encrypt && land_last) begin
        ctl_d[i].cipher_done = 1'b1;
      end
      if (bresp_sel[i]) begin
        ctl_d[i].error = ctl_q[i].error || mem_bresp_error_i;
        ctl_d[i].mem_done = 1'b1;
      end

      // Release the line in order along its chain, so that a later write
      // never passes an older read that finished first.
      if (ctl_q[i].line_pred_valid && pred_released[i]) begin
        ctl_d[i].line_pred_valid = 1'b0;
      end
      if (ctl_q[i].inserted && finished[i] && !ctl_q[i].line_pred_valid) begin
        ctl_d[i].released = 1'b1;
      end

      // Check the tag of a fetched line once J0 and every GHASH result are in.
      // A line with a memory error is not checked.
      if (check_now[i]) begin
        ctl_d[i].tag_checked = 1'b1;
      end
      if (check_fail[i] && !ctl_q[i].error) begin
        ctl_d[i].error = 1'b1;
        if (ctl_q[i].write) begin
          ctl_d[i].no_mem = 1'b1;
        end
      end
      if (tag_grant_i[i]) begin
        ctl_d[i].tag_sent = 1'b1;
      end
      if (tag_taken_i[i]) begin
        ctl_d[i].tag_taken = 1'b1;
      end

      // fault log
      if (fault_set[i]) begin
        ctl_d[i].fault_pending = 1'b1;
      end
      if (fault_grant_i[i]) begin
        ctl_d[i].fault_pending = 1'b0;
      end

      // zeroize and lost keys
      if (zeroize_hit[i] || key_lost[i]) begin
        ctl_d[i].error  = 1'b1;
        ctl_d[i].no_mem = 1'b1;
      end

      // response steps
      if (head_set[i]) begin
        ctl_d[i].head = 1'b1;
      end
      // A counter-mode read whose response starts before its tag check is
      // answered once its last beat has left the response queue.
      if (rresp_grant_i[i]) begin
        ctl_d[i].picked = 1'b1;
        ctl_d[i].gated  = ctl_q[i].ctr && !ctl_q[i].error && !ctl_q[i].ctr_zero;
      end
      if (rresp_done_i && (rresp_done_idx_i == trk_idx_t'(i)) && !ctl_q[i].gated) begin
        ctl_d[i].responded = 1'b1;
      end
      if (rresp_out_done_i && (rresp_out_done_idx_i == trk_idx_t'(i))) begin
        ctl_d[i].responded = 1'b1;
      end
      if (bresp_grant_i[i]) begin
        ctl_d[i].picked = 1'b1;
        ctl_d[i].responded = 1'b1;
      end

      // free
      if (entry_free_o[i]) begin
        ctl_d[i].inserted = 1'b0;
      end
    end
  end

  // Fold J0 and the GHASH results into the stored tag. The check passes
  // when the sum is zero, and a write sends the sum as its tag.
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      residual_d[i]   = residual_q[i];
      hash_count_d[i] = hash_count_q[i];
      if (ctr_answer_sel[i]) begin
        residual_d[i] = ctl_q[i].write && ctl_q[i].rmw_started ? residual_q[i] :
            swap_tag(ctr_answer_data_i.tag);
      end
      if ((incr_answer_sel[i] && (incr_answer_data_i.status == CTR_INCR_OK)) || commit_sel[i]) begin
        residual_d[i]   = '0;
        hash_count_d[i] = '0;
      end
      if (j0_sel[i] && ctl_q[i].ctr && ctl_q[i].tweak_issued) begin
        residual_d[i] = residual_d[i] ^ j0_value_i;
      end
      if (hash_sel[i]) begin
        residual_d[i]   = residual_d[i] ^ hash_value_i;
        hash_count_d[i] = hash_count_d[i] + 1'b1;
      end
      check_now[i] = ctl_q[i].ctr && !ctl_q[i].tag_checked &&
                     (ctl_q[i].tweak_done || (j0_sel[i] && ctl_q[i].tweak_issued)) &&
                     !(incr_answer_sel[i] && (incr_answer_data_i.status == CTR_INCR_OK)) &&
                     !commit_sel[i] &&
                     (hash_count_d[i] == land_count_t'(BEATS));
      check_fail[i] = check_now[i] && !(ctl_q[i].write && ctl_q[i].incr_done) &&
                      (residual_d[i] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        if (reserve_i && (reserve_idx_i == trk_idx_t'(i))) begin
          hash_count_q[i] <= '0;
        end else begin
          hash_count_q[i] <= hash_count_d[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      if (ctr_answer_sel[i] || incr_answer_sel[i] || j0_sel[i] || hash_sel[i] || commit_sel[i]) begin
        residual_q[i] <= residual_d[i];
      end
    end
  end

  // Raise one fault per line, the first that hits it: a data memory error,
  // the key-wait limit or a failed tag check.
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      fault_kind[i] = FAULT_NONE;
      if ((rbeat_sel[i] && mem_rbeat_error_i) || (bresp_sel[i] && mem_bresp_error_i)) begin
        fault_kind[i] = FAULT_DATA_MEM;
      end else if ((answer_sel[i] && (answer_data_i.status == PKC_TIMEOUT)) ||
                   (ctr_answer_sel[i] && (ctr_answer_data_i.status == CTR_KEY_WAIT))) begin
        fault_kind[i] = FAULT_KEY_WAIT;
      end else if (check_fail[i] && !ctl_q[i].error) begin
        fault_kind[i] = FAULT_DATA_TAG;
      end
      fault_set[i] = ctl_q[i].inserted && (fault_kind[i] != FAULT_NONE) &&
                     !ctl_q[i].fault_pending && (info_q[i].fault == FAULT_NONE);
    end
  end

  // entry flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q <= '0;
      mem_ready_q <= '0;
    end else begin
      ctl_q <= ctl_d;
      mem_ready_q <= mem_ready_d;
    end
  end

  // Count the beats of each pass through the output buffer. Encryption and
  // late decryption start a new pass once the previous one has fully landed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        if ((reserve_i && (reserve_idx_i == trk_idx_t'(i))) ||
            (enc_grant_i[i] && (!ctl_q[i].ctr || (ctl_q[i].incr_done && !ctl_q[i].enc_started)))) begin
          land_count_q[i] <= '0;
        end else if (land_sel[i]) begin
          land_count_q[i] <= land_count_q[i] + 1'b1;
        end
      end
    end
  end

  assign guess_load_page = page_addr_t'(info_q[guess_idx_q].line_addr >> LINE_INDEX_W);
  assign guess_load = (ctr_answer_i && ctr_answer_ok) || incr_answer_major;

  // Keep the page and major of recent counter answers, one per slot. A
  // MAJOR answer in the cycle of a counter answer is not kept, because the
  // table is only a guess.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guess_load_q  <= 1'b0;
      guess_valid_q <= '0;
    end else begin
      guess_load_q <= guess_load;
      if (guess_load_q) begin
        guess_valid_q[guess_slot_t'(guess_load_page)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctr_answer_i && ctr_answer_ok) begin
      guess_idx_q <= ctr_answer_data_i.idx;
    end else if (incr_answer_major) begin
      guess_idx_q <= incr_answer_data_i.idx;
    end
    if (guess_load_q) begin
      guess_page_q[guess_slot_t'(guess_load_page)]  <= guess_load_page;
      guess_major_q[guess_slot_t'(guess_load_page)] <= info_q[guess_idx_q].major;
    end
  end

  // entry fields and links
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      if (insert_sel[i]) begin
        info_q[i].major <= guess_major_o;
        info_q[i].minor <= '0;
        info_q[i].line_addr <= insert_req.line_addr;
        info_q[i].id <= insert_req.id;
        info_q[i].key_id <= insert_req_i.attr.key_id;
        info_q[i].desc <= insert_req.desc;
        info_q[i].line_pred <= line_pred_idx;
        info_q[i].policy <= insert_req_i.attr.policy;
        info_q[i].fault <= FAULT_NONE;
        info_q[i].attributed <= !(insert_req.desc.burst_error || insert_req_i.attr.access_fault);
      end
      if (ctr_answer_sel[i]) begin
        info_q[i].major <= ctr_answer_data_i.major;
        info_q[i].minor <= ctr_answer_data_i.minor;
      end
      if (incr_answer_sel[i] && (incr_answer_data_i.status == CTR_INCR_OK)) begin
        info_q[i].minor <= incr_answer_data_i.minor;
      end
      if (incr_answer_sel[i] && (incr_answer_data_i.status == CTR_INCR_MAJOR)) begin
        info_q[i].major <= incr_answer_data_i.major;
      end
      if (commit_sel[i]) begin
        info_q[i].major <= info_q[i].major + 1'b1;
        info_q[i].minor <= '0;
      end
      if (fault_set[i]) begin
        info_q[i].fault <= fault_kind[i];
      end
      if (id_match[i]) begin
        info_q[i].id_succ <= insert_req.idx;
      end
      if (answer_sel[i]) begin
        info_q[i].pkc_entry <= answer_data_i.entry;
      end
    end
  end

endmodule
