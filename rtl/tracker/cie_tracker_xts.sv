// Tracker XTS datapath

module cie_tracker_xts
  import cie_pkg::*;
  import cie_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // entry state
    input entry_ctl_t  [TRACKERS-1:0] entry_ctl_i,
    input entry_info_t [TRACKERS-1:0] entry_info_i,

    // key answer, which starts an XTS tweak without a pick
    input logic     answer_valid_i,
    input logic     answer_ready_i,
    input trk_idx_t answer_idx_i,
    input pkc_idx_t answer_entry_i,

    // tweak and encryption scheduling
    input  trk_vec_t tweak_cand_i,
    output trk_vec_t tweak_grant_o,
    output logic     tweak_done_o,
    output trk_idx_t tweak_done_idx_o,
    input  trk_vec_t enc_cand_i,
    output trk_vec_t enc_grant_o,
    input  logic     enc_hold_i,
    output logic     op_last_o,
    output trk_idx_t op_last_idx_o,
    output logic     op_last_encrypt_o,

    // first lane result of a line two cycles before it lands
    output logic     near_o,
    output trk_idx_t near_idx_o,

    // memory read beats of data lines
    input logic      mem_rbeat_i,
    input trk_idx_t  mem_rbeat_idx_i,
    input beat_idx_t mem_rbeat_beat_i,
    input data_t     mem_rbeat_data_i,
    input logic      mem_rbeat_error_i,

    // read beats that arrive ahead of their tweak
    output logic     raw_beat_o,
    output trk_idx_t raw_beat_idx_o,

    // line buffers
    output logic                          in_rd_en_o,
    output buf_addr_t                     in_rd_addr_o,
    input  logic      [DATA_W+STRB_W-1:0] in_rd_data_i,
    output logic                          merge_rd_en_o,
    output buf_addr_t                     merge_rd_addr_o,
    input  data_t                         out_rd_data_i,
    output land_t                         land_o,
    output data_t                         land_data_o,
    output land_t                         direct_o,
    output data_t                         direct_data_o,

    // page-key cache banks
    output logic          trk_pkc_issue_rd_valid_o,
    output pkc_idx_t      trk_pkc_issue_rd_entry_o,
    input  key256_t       pkc_trk_issue_key_i,
    output logic          trk_pkc_data_rd_valid_o,
    output pkc_idx_t      trk_pkc_data_rd_entry_o,
    input  xts_data_key_t pkc_trk_data_key_i,
    input  ctr_data_key_t pkc_trk_ctr_data_i,

    // counter-mode keystream landings and merge reads
    output logic      ks_land_o,
    output trk_idx_t  ks_land_idx_o,
    output beat_idx_t ks_land_beat_o,
    output data_t     ks_land_data_o,
    output logic      post_rd_en_o,
    output buf_addr_t post_rd_addr_o,
    input  data_t     ks_rd_data_i,

    // GHASH data port, and the lanes and GHASH port taken in the next cycle
    output logic       trk_ghash_valid_o,
    output ghash_req_t trk_ghash_req_o,
    output logic       lanes_next_o,
    output logic       ghash_next_o,

    // AES data lanes
    // Tags are wider than the op fields, so their top bits are not read back.
    /* verilator lint_off UNUSEDSIGNAL */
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

    // AES side lane
    output logic                         trk_side_valid_o,
    output key256_t                      trk_side_key_o,
    output block_t                       trk_side_data_o,
    output logic    [AES_SIDE_TAG_W-1:0] trk_side_tag_o,
    input  logic                         side_trk_valid_i,
    input  block_t                       side_trk_data_i,
    input  logic    [AES_SIDE_TAG_W-1:0] side_trk_tag_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam beat_idx_t LAST_BEAT = beat_idx_t'(BEATS - 1);

  // Size the write hash queue to cover the lane latency, so that a write
  // stream is never held by its credit.
  localparam int unsigned HQ_DEPTH = 16;
  localparam int unsigned HQ_PTR_W = $clog2(HQ_DEPTH);
  localparam int unsigned HQ_COUNT_W = $clog2(HQ_DEPTH + 1);

  // every line holds exactly BEATS x AES_LANES blocks
  if (DATA_W != AES_LANES * 128) begin : gen_lane_check
    $error("each data beat must fill the AES data lanes");
  end

  // one GHASH op per beat
  if (GHASH_MULTS != AES_LANES) begin : gen_ghash_check
    $error("each data beat must fill the GHASH multipliers");
  end

  logic tweak_grant_valid;
  trk_idx_t tweak_grant_idx;
  logic answer_tweak;
  trk_vec_t arb_grant;
  logic arb_grant_valid;
  logic side_valid_q;
  logic side_drop_q;
  trk_idx_t side_idx_q;
  line_addr_t side_line_q;
  logic side_ctr_q;
  minor_t side_minor_q;
  block_t tweak_in;

  enc_kind_e grant_kind;
  enc_kind_e enc_kind_q;
  enc_kind_e enc_cur_kind;
  logic cpost;
  logic rbeat_ctr;
  logic iss_ctr_q;
  logic iss_ks_q;
  logic iss_cwrite_q;
  line_idx_t iss_line_q;
  minor_t iss_minor_q;
  logic post_ctr_q;
  logic post_cwrite_q;
  logic post_zero_q;
  data_t post_plain;

  logic ghash_valid_q;
  logic ghash_queue_q;
  logic ghash_queue_held_q;
  trk_idx_t ghash_idx_q;
  beat_idx_t ghash_beat_q;
  data_t ghash_data_q;
  data_t ghash_data;

  trk_vec_t key_held_q;
  trk_vec_t key_ok;
  trk_vec_t hash_vec;
  trk_vec_t ks_vec;
  trk_vec_t lane_cand;
  trk_vec_t lane_grant;
  trk_vec_t ks_cand;
  trk_vec_t ks_grant;
  logic key_rd_en;
  trk_idx_t key_rd_idx;
  key256_t ctr_key;
  trk_vec_t side_key_vec;
  logic key_bypass_q;
  key256_t side_key_q;

  logic hq_push;
  logic hq_valid;
  logic hq_go;
  logic hq_port;
  logic hq_held;
  logic hq_full;
  trk_idx_t hq_idx;
  beat_idx_t hq_beat;
  logic [HQ_PTR_W-1:0] hq_wr_ptr_q;
  logic [HQ_PTR_W-1:0] hq_rd_ptr_q;
  logic [HQ_COUNT_W-1:0] hq_reserved_q;
  // The slot credit keeps the queue from filling, so its ready and count are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic hq_ready;
  logic [HQ_COUNT_W-1:0] hq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  data_t hq_data;
  logic hpow_load_q;
  logic hpow_valid_q;
  trk_idx_t hpow_idx_q;
  ctr_data_key_t hpow_q;

  logic rbeat_powers_held;
  logic rbeat_port;
  logic powers_load_q;
  logic powers_valid_q;
  trk_idx_t powers_idx_q;
  ctr_data_key_t powers_q;
  logic ghash_held_q;
  ctr_data_key_t ghash_powers;
  logic enc_port;
  logic busy_free;
  logic fresh_free;

  logic enc_busy_q;
  trk_idx_t enc_idx_q;
  beat_idx_t enc_beat_q;
  logic enc_partial_q;
  logic enc_decrypt_q;
  logic enc_go;
  logic busy_go;
  logic fresh_go;
  trk_idx_t enc_cur_idx;
  beat_idx_t enc_cur_beat;
  logic enc_cur_partial;
  logic enc_cur_decrypt;
  logic enc_last;
  logic enc_pick_en;
  logic enc_grant_valid;
  trk_idx_t enc_grant_idx;

  logic ks_busy_q;
  trk_idx_t ks_idx_q;
  beat_idx_t ks_beat_q;
  logic ks_free;
  logic ks_go;
  logic ks_busy_go;
  logic ks_fresh_go;
  logic ks_last;
  logic ks_pick_en;
  logic ks_grant_valid;
  trk_idx_t ks_grant_idx;
  trk_idx_t ks_cur_idx;
  beat_idx_t ks_cur_beat;

  logic rbeat_xts;
  logic rbeat_raw;
  logic rbeat_decrypt;
  logic pre_valid;
  trk_idx_t pre_idx;

  logic iss_valid_q;
  logic iss_encrypt_q;
  trk_idx_t iss_idx_q;
  beat_idx_t iss_beat_q;
  logic iss_error_q;
  logic iss_late_q;
  data_t iss_data_q;
  data_t plain;
  data_t lane_source;
  block_t tweak_pre;
  block_t tweak_post;
  lane_tag_t iss_tag;

  trk_idx_t post_idx;
  beat_idx_t post_beat_q;
  // Post whitening needs only the index and beat of the tag.
  /* verilator lint_off UNUSEDSIGNAL */
  lane_tag_t post_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Landings tell keystream from the rest, and a write's ciphertext lands like XTS.
  /* verilator lint_off UNUSEDSIGNAL */
  lane_tag_t land_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decide whether a lane op of this kind may issue its beat in this cycle.
  // The post read of a counter-mode write takes the input buffer. A write
  // beat also needs a free slot in the hash queue.
  function automatic logic lanes_free(enc_kind_e kind, logic beat_in, logic beat_decrypt,
                                      logic beat_port, logic post_read, logic queue_full);
    logic port;
    logic land;
    port = (kind == ENC_XTS);
    land = (kind != ENC_CTR_KS);
    return !(beat_in && (beat_decrypt || (port && beat_port) || land)) &&
           !(post_read && (kind == ENC_XTS)) && !(queue_full && (kind == ENC_CTR_WRITE));
  endfunction

  // An XTS entry whose key answer arrives now reads its K2 in this cycle,
  // ahead of the pick. The answer comes from flops and names its entry, so
  // nothing is arbitrated. Its status is decided late in the page-key cache,
  // so it only marks the entry and cancels the side-lane op a cycle later.
  assign answer_tweak = answer_valid_i && entry_ctl_i[answer_idx_i].inserted &&
                        entry_ctl_i[answer_idx_i].xts && !entry_ctl_i[answer_idx_i].no_mem &&
                        !entry_ctl_i[answer_idx_i].tweak_issued;

  // pick one tweak per cycle
  cie_tracker_arbiter u_tweak_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (tweak_cand_i),
      .enable_i     (!answer_tweak),
      .grant_o      (arb_grant),
      .grant_valid_o(arb_grant_valid)
  );

  assign tweak_grant_valid = answer_tweak || arb_grant_valid;
  assign tweak_grant_o = answer_tweak ? (answer_ready_i ? decode(answer_idx_i) : '0) : arb_grant;
  assign tweak_grant_idx = answer_tweak ? answer_idx_i : encode(arb_grant);

  // read K2 for the granted entry
  assign trk_pkc_issue_rd_valid_o = tweak_grant_valid;
  assign trk_pkc_issue_rd_entry_o = answer_tweak ? answer_entry_i :
                                                   entry_info_i[tweak_grant_idx].pkc_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q <= 1'b0;
      side_drop_q  <= 1'b0;
    end else begin
      side_valid_q <= tweak_grant_valid;
      side_drop_q  <= answer_tweak && !answer_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tweak_grant_valid) begin
      side_idx_q   <= tweak_grant_idx;
      side_line_q  <= entry_info_i[tweak_grant_idx].line_addr;
      side_ctr_q   <= entry_ctl_i[tweak_grant_idx].ctr;
      side_minor_q <= entry_info_i[tweak_grant_idx].minor;
    end
  end

  // encrypt the line number under K2, or J0 under the page key
  assign trk_side_valid_o = side_valid_q && !side_drop_q;
  assign trk_side_key_o = pkc_trk_issue_key_i;
  assign trk_side_data_o = side_ctr_q ? ctr_block(
      line_idx_t'(side_line_q), side_minor_q, 32'd1
  ) : swap_bytes(
      block_t'(side_line_q)
  );
  assign trk_side_tag_o = AES_SIDE_TAG_W'(side_idx_q);

  // store the tweak twice, for the pre and post whitening reads
  assign tweak_in = swap_bytes(side_trk_data_i);
  assign tweak_done_o = side_trk_valid_i;
  assign tweak_done_idx_o = trk_idx_t'(side_trk_tag_i);

  cie_ram_1r1w #(
      .WIDTH(128),
      .DEPTH(TRACKERS)
  ) u_tweak_pre_buf (
      .clk_i    (clk_i),
      .wr_en_i  (side_trk_valid_i),
      .wr_addr_i(tweak_done_idx_o),
      .wr_data_i(tweak_in),
      .rd_en_i  (pre_valid),
      .rd_addr_i(pre_idx),
      .rd_data_o(tweak_pre)
  );

  cie_ram_1r1w #(
      .WIDTH(128),
      .DEPTH(TRACKERS)
  ) u_tweak_post_buf (
      .clk_i    (clk_i),
      .wr_en_i  (side_trk_valid_i),
      .wr_addr_i(tweak_done_idx_o),
      .wr_data_i(tweak_in),
      .rd_en_i  (aes_trk_post_valid_i),
      .rd_addr_i(post_idx),
      .rd_data_o(tweak_post)
  );

  // Keep the page key of each counter-mode entry from the issue-bank read of
  // its J0, so that keystream and write ops leave the data bank to the H powers.
  cie_ram_1r1w #(
      .WIDTH($bits(key256_t)),
      .DEPTH(TRACKERS)
  ) u_ctr_key_buf (
      .clk_i    (clk_i),
      .wr_en_i  (side_valid_q && side_ctr_q),
      .wr_addr_i(side_idx_q),
      .wr_data_i(pkc_trk_issue_key_i),
      .rd_en_i  (key_rd_en),
      .rd_addr_i(key_rd_idx),
      .rd_data_o(ctr_key)
  );

  // An entry's key is held from the cycle after its write until its next J0
  // is picked. A new phase clears tweak_issued, which drops the old key.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_held_q <= '0;
    end else begin
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        key_held_q[i] <= entry_ctl_i[i].tweak_issued && !tweak_grant_o[i] &&
                         (key_held_q[i] || (side_valid_q && side_ctr_q && (side_idx_q == trk_idx_t'(i))));
      end
    end
  end

  // The page key read for a J0 is also kept for one cycle, so that a write
  // op picked in the cycle of that read need not wait for the key buffer.
  // Its entry is marked in a one-hot register, which the candidates read
  // without a decode.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_key_vec <= '0;
      key_bypass_q <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < TRACKERS; i++) begin
        side_key_vec[i] <= tweak_grant_o[i] && entry_ctl_i[i].ctr;
      end
      key_bypass_q <= key_rd_en && side_key_vec[key_rd_idx];
    end
  end

  always_ff @(posedge clk_i) begin
    if (side_valid_q && side_ctr_q) begin
      side_key_q <= pkc_trk_issue_key_i;
    end
  end

  // Split the candidates. Keystream ops have a sequencer of their own, which
  // takes the lanes in cycles that the landing ops leave free. A write whose
  // ciphertext has landed is hashed from the hash queue and takes no lane,
  // so its pick is only marked. Keystream and write ops wait for their page key.
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      key_ok[i] = (key_held_q[i] || side_key_vec[i]) && entry_ctl_i[i].tweak_issued;
      hash_vec[i] = entry_ctl_i[i].ctr && entry_ctl_i[i].incr_done && entry_ctl_i[i].enc_started;
      ks_vec[i] = entry_ctl_i[i].ctr && !entry_ctl_i[i].incr_done;
      lane_cand[i] = enc_cand_i[i] && !hash_vec[i] && !ks_vec[i] &&
                     (!entry_ctl_i[i].ctr || key_ok[i]);
      ks_cand[i] = enc_cand_i[i] && ks_vec[i] && key_ok[i];
    end
  end

  assign enc_grant_o = lane_grant | ks_grant | (enc_cand_i & hash_vec);

  // Ops that land in the output buffer take the lanes only in cycles without
  // a memory read beat. Every cycle then starts at most one landing, which
  // bounds the direct landing skid. A counter-mode write reads its plaintext
  // at post time, which holds the buffer reads for that cycle. Keystream ops
  // land in their own buffer and read no line buffer, so they run beside
  // counter-mode and bypass read beats.
  assign cpost = aes_trk_post_valid_i && post_tag.cwrite;
  assign hq_full = (hq_reserved_q == HQ_COUNT_W'(HQ_DEPTH));
  assign busy_free = lanes_free(enc_kind_q, mem_rbeat_i, rbeat_decrypt, rbeat_port, cpost, hq_full);
  assign busy_go = enc_busy_q && busy_free && !enc_hold_i;
  assign enc_last = (enc_beat_q == LAST_BEAT);
  assign enc_pick_en = !enc_busy_q || (busy_go && enc_last);

  cie_tracker_arbiter u_enc_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (lane_cand),
      .enable_i     (enc_pick_en),
      .grant_o      (lane_grant),
      .grant_valid_o(enc_grant_valid)
  );

  assign enc_grant_idx = encode(lane_grant);

  // A line picked while the lanes are idle issues its first beat in the pick
  // cycle. Its buffers and tweak were written at least a cycle earlier.
  assign fresh_free = lanes_free(
      grant_kind, mem_rbeat_i, rbeat_decrypt, rbeat_port, cpost, hq_full
  );
  assign fresh_go = !enc_busy_q && enc_grant_valid && fresh_free && !enc_hold_i;
  assign enc_go = busy_go || fresh_go;
  assign enc_cur_idx = enc_busy_q ? enc_idx_q : enc_grant_idx;
  assign enc_cur_beat = enc_busy_q ? enc_beat_q : '0;
  assign enc_cur_partial = enc_busy_q ? enc_partial_q : entry_ctl_i[enc_grant_idx].partial;
  assign enc_cur_decrypt = enc_busy_q ? enc_decrypt_q : !entry_ctl_i[enc_grant_idx].write;
  assign enc_cur_kind = enc_busy_q ? enc_kind_q : grant_kind;
  assign enc_port = (enc_cur_kind == ENC_XTS);
  assign grant_kind = entry_ctl_i[enc_grant_idx].ctr ? ENC_CTR_WRITE : ENC_XTS;

  // step through the beats of the line being encrypted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_busy_q <= 1'b0;
      enc_beat_q <= '0;
    end else if (enc_pick_en) begin
      enc_busy_q <= enc_grant_valid && !(fresh_go && (LAST_BEAT == '0));
      enc_beat_q <= fresh_go ? beat_idx_t'(1) : '0;
    end else if (busy_go) begin
      enc_beat_q <= enc_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enc_grant_valid) begin
      enc_idx_q <= enc_grant_idx;
      enc_partial_q <= entry_ctl_i[enc_grant_idx].partial;
      enc_decrypt_q <= !entry_ctl_i[enc_grant_idx].write;
      enc_kind_q <= grant_kind;
    end
  end

  // keystream sequencer
  assign ks_free = !enc_go && !enc_hold_i && lanes_free(
      ENC_CTR_KS, mem_rbeat_i, rbeat_decrypt, rbeat_port, cpost, hq_full
  );
  assign ks_busy_go = ks_busy_q && ks_free;
  assign ks_last = (ks_beat_q == LAST_BEAT);
  assign ks_pick_en = !ks_busy_q || (ks_busy_go && ks_last);

  cie_tracker_arbiter u_ks_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ks_cand),
      .enable_i     (ks_pick_en),
      .grant_o      (ks_grant),
      .grant_valid_o(ks_grant_valid)
  );

  assign ks_grant_idx = encode(ks_grant);
  assign ks_fresh_go = !ks_busy_q && ks_grant_valid && ks_free;
  assign ks_go = ks_busy_go || ks_fresh_go;
  assign ks_cur_idx = ks_busy_q ? ks_idx_q : ks_grant_idx;
  assign ks_cur_beat = ks_busy_q ? ks_beat_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ks_busy_q <= 1'b0;
      ks_beat_q <= '0;
    end else if (ks_pick_en) begin
      ks_busy_q <= ks_grant_valid && !(ks_fresh_go && (LAST_BEAT == '0));
      ks_beat_q <= ks_fresh_go ? beat_idx_t'(1) : '0;
    end else if (ks_busy_go) begin
      ks_beat_q <= ks_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ks_grant_valid) begin
      ks_idx_q <= ks_grant_idx;
    end
  end

  assign key_rd_en = (enc_go && (enc_cur_kind != ENC_XTS)) || ks_go;
  assign key_rd_idx = enc_go ? enc_cur_idx : ks_cur_idx;

  // A read line whose first beat arrives before its tweak, or after the line
  // was failed, lands raw in the output buffer and is decrypted later from
  // there. Later beats follow the first beat's choice, because direct and lane
  // landings of one line would otherwise land out of order.
  assign rbeat_xts = entry_ctl_i[mem_rbeat_idx_i].xts;
  assign rbeat_ctr = entry_ctl_i[mem_rbeat_idx_i].ctr;
  assign rbeat_raw = rbeat_xts && !entry_ctl_i[mem_rbeat_idx_i].write &&
                     ((mem_rbeat_beat_i == '0) ? (!entry_ctl_i[mem_rbeat_idx_i].tweak_done ||
                                                  entry_ctl_i[mem_rbeat_idx_i].no_mem)
                                               : entry_ctl_i[mem_rbeat_idx_i].raw);
  assign rbeat_decrypt = rbeat_xts && !rbeat_raw;
  assign raw_beat_o = mem_rbeat_i && rbeat_raw;
  assign raw_beat_idx_o = mem_rbeat_idx_i;

  // Read keys, tweak and data one cycle ahead of the issue. A counter-mode
  // read beat reads its H powers for the GHASH op, unless the previous read
  // already brought the powers of its line, and so does the head of the
  // hash queue.
  assign rbeat_powers_held = powers_valid_q && (powers_idx_q == mem_rbeat_idx_i) &&
                             (mem_rbeat_beat_i != '0);
  assign rbeat_port = rbeat_decrypt || (rbeat_ctr && !rbeat_powers_held);
  assign pre_valid = (mem_rbeat_i && rbeat_port) || (enc_go && enc_port) || (hq_go && hq_port);
  always_comb begin
    if (mem_rbeat_i && rbeat_port) begin
      pre_idx = mem_rbeat_idx_i;
    end else if (enc_go && enc_port) begin
      pre_idx = enc_cur_idx;
    end else begin
      pre_idx = hq_idx;
    end
  end

  assign trk_pkc_data_rd_valid_o = pre_valid;
  assign trk_pkc_data_rd_entry_o = entry_info_i[pre_idx].pkc_entry;

  assign in_rd_en_o = enc_go && (enc_cur_kind == ENC_XTS) && !enc_cur_decrypt;
  assign in_rd_addr_o = buf_addr(enc_cur_idx, enc_cur_beat);
  assign merge_rd_en_o = enc_go && (enc_cur_kind == ENC_XTS) && (enc_cur_partial || enc_cur_decrypt);
  assign merge_rd_addr_o = buf_addr(enc_cur_idx, enc_cur_beat);

  // land bypass and raw beats directly
  assign direct_o = '{
          valid: mem_rbeat_i && !rbeat_decrypt,
          raw: rbeat_raw,
          encrypt: 1'b0,
          error: mem_rbeat_error_i,
          beat: mem_rbeat_beat_i,
          idx: mem_rbeat_idx_i
      };
  assign direct_data_o = mem_rbeat_data_i;

  // issue register
  assign lanes_next_o = (mem_rbeat_i && rbeat_decrypt) || enc_go || ks_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_valid_q <= 1'b0;
    end else begin
      iss_valid_q <= lanes_next_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_rbeat_i && rbeat_decrypt) begin
      iss_encrypt_q <= 1'b0;
      iss_late_q <= 1'b0;
      iss_ctr_q <= 1'b0;
      iss_ks_q <= 1'b0;
      iss_cwrite_q <= 1'b0;
      iss_idx_q <= mem_rbeat_idx_i;
      iss_beat_q <= mem_rbeat_beat_i;
      iss_error_q <= mem_rbeat_error_i;
      iss_data_q <= mem_rbeat_data_i;
    end else if (enc_go) begin
      iss_encrypt_q <= (enc_cur_kind != ENC_XTS) || !enc_cur_decrypt;
      iss_late_q <= (enc_cur_kind == ENC_XTS) && enc_cur_decrypt;
      iss_ctr_q <= (enc_cur_kind != ENC_XTS);
      iss_ks_q <= 1'b0;
      iss_cwrite_q <= (enc_cur_kind == ENC_CTR_WRITE);
      iss_line_q <= line_idx_t'(entry_info_i[enc_cur_idx].line_addr);
      iss_minor_q <= entry_info_i[enc_cur_idx].minor;
      iss_idx_q <= enc_cur_idx;
      iss_beat_q <= enc_cur_beat;
      iss_error_q <= 1'b0;
    end else if (ks_go) begin
      iss_encrypt_q <= 1'b1;
      iss_late_q <= 1'b0;
      iss_ctr_q <= 1'b1;
      iss_ks_q <= 1'b1;
      iss_cwrite_q <= 1'b0;
      iss_line_q <= line_idx_t'(entry_info_i[ks_cur_idx].line_addr);
      iss_minor_q <= entry_info_i[ks_cur_idx].minor;
      iss_idx_q <= ks_cur_idx;
      iss_beat_q <= ks_cur_beat;
      iss_error_q <= 1'b0;
    end
  end

  // merge new bytes over the decrypted line
  always_comb begin
    for (int unsigned b = 0; b < STRB_W; b++) begin
      plain[8*b+:8] = in_rd_data_i[b] ? in_rd_data_i[STRB_W+8*b+:8] : out_rd_data_i[8*b+:8];
    end
  end

  // late decryption takes the raw line from the output buffer
  always_comb begin
    if (iss_encrypt_q) begin
      lane_source = plain;
    end else if (iss_late_q) begin
      lane_source = out_rd_data_i;
    end else begin
      lane_source = iss_data_q;
    end
  end

  // Issue to the data lanes with the tweaks as whitening. Counter-mode ops
  // encrypt the counter blocks IV || 2 to IV || 5.
  always_comb begin
    for (int unsigned lane = 0; lane < AES_LANES; lane++) begin
      if (iss_ctr_q) begin
        trk_aes_data_o[lane] =
            ctr_block(iss_line_q, iss_minor_q, 32'(int'(iss_beat_q) * AES_LANES + lane + 2));
        trk_aes_pre_xor_o[lane] = '0;
      end else begin
        trk_aes_data_o[lane] = swap_bytes(lane_source[128*lane+:128]);
        trk_aes_pre_xor_o[lane] =
            swap_bytes(tweak_power(tweak_pre, int'(iss_beat_q) * AES_LANES + lane));
      end
    end
  end

  assign iss_tag = '{
          reenc: 1'b0,
          ks: iss_ks_q,
          cwrite: iss_cwrite_q,
          encrypt: iss_encrypt_q,
          error: iss_error_q,
          beat: iss_beat_q,
          idx: iss_idx_q
      };

  assign trk_aes_valid_o = iss_valid_q;
  assign trk_aes_decrypt_o = !iss_encrypt_q;

  always_comb begin
    if (iss_ctr_q) begin
      trk_aes_key_o = key_bypass_q ? side_key_q : ctr_key;
    end else if (iss_encrypt_q) begin
      trk_aes_key_o = pkc_trk_data_key_i.key;
    end else begin
      trk_aes_key_o = pkc_trk_data_key_i.final_pair;
    end
  end
  assign trk_aes_tag_o = AES_TAG_W'(iss_tag);

  assign op_last_o = trk_aes_valid_o && (iss_beat_q == LAST_BEAT);
  assign op_last_idx_o = iss_idx_q;
  assign op_last_encrypt_o = iss_encrypt_q;

  // post whitening, read one cycle ahead
  assign post_tag = lane_tag_t'(aes_trk_post_tag_i[$bits(lane_tag_t)-1:0]);
  assign post_idx = post_tag.idx;

  assign near_o = aes_trk_post_valid_i && !post_tag.reenc && !post_tag.encrypt &&
                  (post_tag.beat == '0);
  assign near_idx_o = post_tag.idx;

  always_ff @(posedge clk_i) begin
    if (aes_trk_post_valid_i) begin
      post_beat_q <= post_tag.beat;
      post_ctr_q <= post_tag.ks || post_tag.cwrite || post_tag.reenc;
      post_cwrite_q <= post_tag.cwrite;
      post_zero_q <= entry_ctl_i[post_idx].ctr_zero;
    end
  end

  // read the plaintext of a counter-mode write one cycle ahead of its post whitening
  assign post_rd_en_o   = cpost;
  assign post_rd_addr_o = buf_addr(post_tag.idx, post_tag.beat);

  // Merge new bytes over the decrypted line, or over zeros for a line at
  // counter (0, 0). A whole write has every strobe set.
  always_comb begin
    for (int unsigned b = 0; b < STRB_W; b++) begin
      if (in_rd_data_i[b]) begin
        post_plain[8*b+:8] = in_rd_data_i[STRB_W+8*b+:8];
      end else if (post_zero_q) begin
        post_plain[8*b+:8] = 8'h00;
      end else begin
        post_plain[8*b+:8] = out_rd_data_i[8*b+:8] ^ ks_rd_data_i[8*b+:8];
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < AES_LANES; lane++) begin
      if (post_cwrite_q) begin
        trk_aes_post_xor_o[lane] = swap_bytes(post_plain[128*lane+:128]);
      end else if (post_ctr_q) begin
        trk_aes_post_xor_o[lane] = '0;
      end else begin
        trk_aes_post_xor_o[lane] =
            swap_bytes(tweak_power(tweak_post, int'(post_beat_q) * AES_LANES + lane));
      end
    end
  end

  // land data lane results
  assign land_tag = lane_tag_t'(aes_trk_tag_i[$bits(lane_tag_t)-1:0]);

  always_comb begin
    for (int unsigned lane = 0; lane < AES_LANES; lane++) begin
      land_data_o[128*lane+:128] = swap_bytes(aes_trk_data_i[lane]);
    end
  end

  assign land_o = '{
          valid: aes_trk_valid_i && !land_tag.ks && !land_tag.reenc,
          raw: 1'b0,
          encrypt: land_tag.encrypt,
          error: land_tag.error,
          beat: land_tag.beat,
          idx: land_tag.idx
      };

  // land keystream in its own buffer
  assign ks_land_o = aes_trk_valid_i && land_tag.ks && !land_tag.reenc;
  assign ks_land_idx_o = land_tag.idx;
  assign ks_land_beat_o = land_tag.beat;
  assign ks_land_data_o = land_data_o;

  // Queue the ciphertext of counter-mode writes as it lands. A lane op takes
  // its queue slot at issue, because landings cannot wait.
  assign hq_push = aes_trk_valid_i && land_tag.cwrite && !land_tag.reenc;

  cie_fifo #(
      .WIDTH($bits(trk_idx_t) + $bits(beat_idx_t)),
      .DEPTH(HQ_DEPTH)
  ) u_hash_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (hq_push),
      .in_ready_o (hq_ready),
      .in_data_i  ({land_tag.idx, land_tag.beat}),
      .out_valid_o(hq_valid),
      .out_ready_i(hq_go),
      .out_data_o ({hq_idx, hq_beat}),
      .count_o    (hq_count)
  );

  cie_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(HQ_DEPTH)
  ) u_hash_queue_data (
      .clk_i    (clk_i),
      .wr_en_i  (hq_push),
      .wr_addr_i(hq_wr_ptr_q),
      .wr_data_i(land_data_o),
      .rd_en_i  (hq_go),
      .rd_addr_i(hq_rd_ptr_q),
      .rd_data_o(hq_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hq_wr_ptr_q   <= '0;
      hq_rd_ptr_q   <= '0;
      hq_reserved_q <= '0;
    end else begin
      if (hq_push) begin
        hq_wr_ptr_q <= hq_wr_ptr_q + 1'b1;
      end
      if (hq_go) begin
        hq_rd_ptr_q <= hq_rd_ptr_q + 1'b1;
      end
      if ((enc_go && (enc_cur_kind == ENC_CTR_WRITE)) != hq_go) begin
        hq_reserved_q <= hq_go ? hq_reserved_q - 1'b1 : hq_reserved_q + 1'b1;
      end
    end
  end

  // Send the queue head in cycles without a counter-mode read beat, and
  // fetch its powers only where the data bank is free.
  assign hq_held = hpow_valid_q && (hpow_idx_q == hq_idx) && (hq_beat != '0);
  assign hq_port = !hq_held;
  assign hq_go = hq_valid && !enc_hold_i && !(mem_rbeat_i && rbeat_ctr) &&
                 !(hq_port && ((mem_rbeat_i && rbeat_decrypt) || (enc_go && enc_port)));

  // Hash counter-mode ciphertext, read beats as they arrive and write beats
  // from the hash queue. The small build sends one block per op, and the
  // length term goes with beat 0.
  assign ghash_next_o = (mem_rbeat_i && rbeat_ctr) || hq_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghash_valid_q <= 1'b0;
    end else begin
      ghash_valid_q <= ghash_next_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_rbeat_i && rbeat_ctr) begin
      ghash_queue_q <= 1'b0;
      ghash_queue_held_q <= 1'b0;
      ghash_held_q <= rbeat_powers_held;
      ghash_idx_q <= mem_rbeat_idx_i;
      ghash_beat_q <= mem_rbeat_beat_i;
      ghash_data_q <= mem_rbeat_data_i;
    end else if (hq_go) begin
      ghash_queue_q <= 1'b1;
      ghash_queue_held_q <= hq_held;
      ghash_held_q <= 1'b0;
      ghash_idx_q <= hq_idx;
      ghash_beat_q <= hq_beat;
    end
  end

  assign ghash_data = ghash_queue_q ? hq_data : ghash_data_q;

  // Keep the H powers of the last read beat that fetched them, so that the
  // later beats of its line leave the data bank to other ops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      powers_load_q  <= 1'b0;
      powers_valid_q <= 1'b0;
      powers_idx_q   <= '0;
    end else begin
      powers_load_q <= mem_rbeat_i && rbeat_ctr && !rbeat_powers_held;
      if (mem_rbeat_i && rbeat_ctr && !rbeat_powers_held) begin
        powers_valid_q <= 1'b1;
        powers_idx_q   <= mem_rbeat_idx_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (powers_load_q) begin
      powers_q <= pkc_trk_ctr_data_i;
    end
  end

  // keep the H powers of the write line at the queue head the same way
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hpow_load_q  <= 1'b0;
      hpow_valid_q <= 1'b0;
      hpow_idx_q   <= '0;
    end else begin
      hpow_load_q <= hq_go && hq_port;
      if (hq_go && hq_port) begin
        hpow_valid_q <= 1'b1;
        hpow_idx_q   <= hq_idx;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hpow_load_q) begin
      hpow_q <= pkc_trk_ctr_data_i;
    end
  end

  always_comb begin
    if (ghash_held_q) begin
      ghash_powers = powers_q;
    end else if (ghash_queue_held_q) begin
      ghash_powers = hpow_q;
    end else begin
      ghash_powers = pkc_trk_ctr_data_i;
    end
  end

  always_comb begin
    trk_ghash_req_o = '0;
    for (int unsigned lane = 0; lane < GHASH_MULTS; lane++) begin
      trk_ghash_req_o.pair[lane].block = swap_bytes(ghash_data[128*lane+:128]);
      trk_ghash_req_o.pair[lane].power = ghash_powers.power[int'(ghash_beat_q)*AES_LANES+lane];
    end
    trk_ghash_req_o.addend = (ghash_beat_q == '0) ? ghash_powers.length_product : '0;
    trk_ghash_req_o.tag = GHASH_TAG_W'(ghash_idx_q);
  end

  assign trk_ghash_valid_o = ghash_valid_q;

endmodule
