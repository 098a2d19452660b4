// Tracker re-encryption job

module cie_tracker_reenc
  import cie_pkg::*;
  import cie_tracker_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // entry state
    // Only the flags and fields of entries on the job's page are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input entry_ctl_t  [TRACKERS-1:0] entry_ctl_i,
    input entry_info_t [TRACKERS-1:0] entry_info_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // overflow answers and the job's hold on its page
    input  logic     overflow_i,
    input  trk_idx_t overflow_idx_i,
    output logic     idle_o,
    output logic     committing_o,
    output trk_idx_t trigger_idx_o,
    output trk_vec_t hold_o,
    output logic     commit_o,
    output logic     fail_o,
    output logic     done_o,

    // zeroize broadcast
    input logic  zeroize_i,
    input slot_t zeroize_slot_i,

    // page-key cache, each port granted in a cycle the entries leave it free
    // The key comes from the issue bank and the H powers from the data bank,
    // both read in the cycle of the grant.
    output logic          data_rd_valid_o,
    input  logic          data_rd_grant_i,
    output pkc_idx_t      data_rd_entry_o,
    input  key256_t       page_key_i,
    input  ctr_data_key_t ctr_data_i,
    output logic          release_valid_o,
    input  logic          release_grant_i,
    output pkc_idx_t      release_entry_o,
    output logic          lookup_valid_o,
    input  logic          lookup_grant_i,
    output pkc_lookup_t   lookup_o,
    input  logic          answer_valid_i,
    input  pkc_answer_t   answer_i,

    // metadata engine
    output logic                 commit_valid_o,
    input  logic                 commit_ready_i,
    output ctr_commit_t          commit_req_o,
    input  logic                 commit_answer_valid_i,
    input  ctr_commit_answer_t   commit_answer_i,
    output logic                 tag_read_valid_o,
    input  logic                 tag_read_ready_i,
    output ctr_tag_read_t        tag_read_o,
    input  logic                 tag_read_answer_valid_i,
    input  ctr_tag_read_answer_t tag_read_answer_i,
    output logic                 tag_write_valid_o,
    input  logic                 tag_write_grant_i,
    output ctr_tag_write_t       tag_write_o,

    // memory accesses of class 3, one slot each
    output logic        mem_valid_o,
    input  logic        mem_grant_i,
    output mem_req_t    mem_req_o,
    input  logic        rbeat_valid_i,
    input  mem_rbeat_t  rbeat_i,
    input  logic        bresp_valid_i,
    input  mem_bresp_t  bresp_i,
    input  logic        wdata_rd_en_i,
    input  reenc_slot_t wdata_slot_i,
    input  beat_idx_t   wdata_beat_i,
    output data_t       wdata_o,

    // AES data lanes
    // Result tags carry more bits than the job reads back.
    /* verilator lint_off UNUSEDSIGNAL */
    output logic                    lanes_valid_o,
    input  logic                    lanes_grant_i,
    output logic                    aes_valid_o,
    output key256_t                 aes_key_o,
    output block_t  [AES_LANES-1:0] aes_data_o,
    output logic    [AES_TAG_W-1:0] aes_tag_o,
    input  logic                    aes_valid_i,
    input  block_t  [AES_LANES-1:0] aes_data_i,
    input  logic    [AES_TAG_W-1:0] aes_tag_i,

    // GHASH data port
    output logic          ghash_want_o,
    input  logic          ghash_grant_i,
    output logic          ghash_valid_o,
    output ghash_req_t    ghash_req_o,
    input  logic          ghash_valid_i,
    input  ghash_result_t ghash_result_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // fault log
    output logic         fault_valid_o,
    input  logic         fault_grant_i,
    output fault_event_t fault_o,

    // turns taken from the tracker entries after a long wait
    output logic crypto_turn_o,
    output logic mem_turn_o
);

  localparam int unsigned TAG_PARTS = TAG_LINE_PARTS;
  localparam int unsigned PART_W = $clog2(TAG_PARTS);
  localparam int unsigned LINE_COUNT_W = LINE_INDEX_W + 1;
  localparam int unsigned OP_COUNT = 2 * (BEATS + 1);
  localparam int unsigned OP_W = $clog2(OP_COUNT + 1);
  localparam int unsigned SLOT_BUF_DEPTH = REENC_SLOTS * BEATS;
  localparam int unsigned SLOT_BUF_ADDR_W = $clog2(SLOT_BUF_DEPTH);

  // Keystream pairs the job may have between their first lane grant and their
  // merge into the slot buffer. Four cover the lane round trip when a line
  // takes four pairs, and two do when it takes one.
  localparam int unsigned MERGE_PAIRS = (BEATS > 1) ? 4 : 2;
  localparam int unsigned PAIR_COUNT_W = $clog2(MERGE_PAIRS + 1);

  // cycles the job waits for a shared port before the entries leave it one
  localparam int unsigned REENC_TURN_WAIT = 16;
  localparam int unsigned TURN_COUNT_W = $clog2(REENC_TURN_WAIT + 1);

  // a slot and its op kind fit the index field of a lane tag
  if (TRK_IDX_W < REENC_SLOT_W + 2) begin : gen_tag_check
    $error("lane tags cannot name a job slot and op");
  end

  typedef enum logic [3:0] {
    JOB_IDLE,
    JOB_OLD_READ,
    JOB_OLD_TAKE,
    JOB_RELEASE,
    JOB_LOOKUP,
    JOB_KEY_WAIT,
    JOB_NEW_READ,
    JOB_NEW_TAKE,
    JOB_DRAIN,
    JOB_COMMIT,
    JOB_COMMIT_WAIT,
    JOB_LINES,
    JOB_END
  } job_state_e;

  typedef enum logic [3:0] {
    SLOT_FREE,
    SLOT_TAG,
    SLOT_READ,
    SLOT_FETCH,
    SLOT_HASH_OLD,
    SLOT_CRYPT,
    SLOT_CHECK,
    SLOT_HASH_NEW,
    SLOT_HASH_WAIT,
    SLOT_WRITE,
    SLOT_FAULT
  } slot_state_e;

  typedef struct packed {
    slot_state_e state;
    line_idx_t line;
    minor_t minor;
    logic zero;
    logic error;
    fault_type_e fault;
    logic [LINE_COUNT_W-1:0] beats;
    logic [OP_W-1:0] ops;
    logic [OP_W-1:0] landed;
    logic [LINE_COUNT_W-1:0] hashes;
    logic [LINE_COUNT_W-1:0] hashed;
    logic [LINE_COUNT_W-1:0] merged;
    logic mem_sent;
    logic tag_sent;
    logic bresp_seen;
  } slot_ctl_t;

  typedef logic [REENC_SLOTS-1:0] slot_vec_t;
  typedef logic [SLOT_BUF_ADDR_W-1:0] buf_word_t;
  typedef logic [SLOT_BUF_ADDR_W-2:0] bank_word_t;

  typedef struct packed {
    reenc_slot_t slot;
    beat_idx_t beat;
    logic read;
    data_t data;
  } merge_t;

  typedef struct packed {
    reenc_slot_t slot;
    beat_idx_t beat;
    logic is_new;
  } hash_word_t;

  job_state_e state_q;
  job_state_e state_d;
  trk_idx_t trigger_q;
  page_addr_t page_q;
  major_t major_q;
  key_id_t key_id_q;
  line_idx_t trigger_line_q;
  pkc_idx_t old_entry_q;
  pkc_idx_t new_entry_q;
  key256_t old_key_q;
  key256_t new_key_q;
  ctr_data_key_t old_powers_q;
  ctr_data_key_t new_powers_q;
  logic [LINES_PER_PAGE-1:0][MINOR_W-1:0] minors_q;
  logic trigger_started_q;
  logic trigger_gone_q;

  trk_vec_t on_page;
  trk_vec_t hold_q;
  trk_vec_t inserted_vec;
  trk_vec_t inserted_q;
  trk_vec_t unsafe;
  logic drained;
  logic trigger_zeroized;
  logic trigger_failed;

  logic [PART_W:0] tag_sent_count_q;
  logic [PART_W:0] tag_answer_count_q;
  logic [TAG_PARTS-1:0] tag_error_q;
  logic [LINE_COUNT_W-1:0] next_line_q;
  line_idx_t next_line;
  logic [PART_W-1:0] next_part;
  logic next_zero;
  logic next_skip;
  logic next_ready;
  logic assign_en;
  reenc_slot_t assign_slot;
  logic [7:0][DATA_TAG_W-1:0] tag_rd_data;
  logic [2:0] tag_rd_pos_q;

  slot_ctl_t [REENC_SLOTS-1:0] slot_q;
  slot_ctl_t [REENC_SLOTS-1:0] slot_d;
  data_tag_t [REENC_SLOTS-1:0] old_sum_q;
  data_tag_t [REENC_SLOTS-1:0] new_sum_q;

  slot_vec_t free_vec;
  slot_vec_t mem_vec;
  slot_vec_t aes_vec;
  slot_vec_t ghash_vec;
  slot_vec_t tag_vec;
  slot_vec_t fault_vec;
  slot_vec_t check_done;
  slot_vec_t check_pass;
  slot_vec_t soon_vec;
  reenc_slot_t soon_slot;
  reenc_slot_t mem_slot;
  reenc_slot_t aes_slot;
  reenc_slot_t ghash_slot;
  reenc_slot_t tag_slot;
  reenc_slot_t fault_slot;
  logic lines_done;

  slot_vec_t pair_start_vec;
  reenc_op_e aes_kind;
  beat_idx_t aes_beat;
  logic aes_pair_start;
  logic lock_q;
  reenc_slot_t lock_slot_q;
  logic [PAIR_COUNT_W-1:0] pairs_q;
  logic pair_room;
  logic iss_valid_q;
  logic iss_new_q;
  line_idx_t iss_line_q;
  minor_t iss_minor_q;
  logic iss_j0_q;
  beat_idx_t iss_beat_q;
  lane_tag_t iss_tag_q;

  // The job reads only its own flag, the op index and the beat of a result tag.
  /* verilator lint_off UNUSEDSIGNAL */
  lane_tag_t land_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  reenc_slot_t land_slot;
  reenc_op_e land_kind;
  logic land_valid;
  data_t land_data;

  logic ghash_new;
  beat_idx_t ghash_beat;
  logic ghash_valid_q;
  ghash_req_t ghash_req_q;
  logic hash_valid;
  reenc_slot_t hash_slot;
  logic hash_new;

  reenc_slot_t rbeat_slot;
  reenc_slot_t bresp_slot;

  buf_word_t rbeat_word;
  buf_word_t wdata_word;
  buf_word_t merge_word;
  buf_word_t fetch_word;
  logic rbeat_bank;
  logic wdata_bank;
  logic merge_bank;
  logic fetch_bank;
  logic wdata_bank_q;
  data_t [1:0] bank_rd_data;

  data_t pad_q;
  logic pad_valid_q;
  logic merge_push;
  merge_t merge_in;
  merge_t merge_head;
  logic merge_head_valid;
  logic merge_read;
  logic merge_read_q;
  logic merge_write;
  data_t merge_value;

  hash_word_t hash_want_word;
  hash_word_t hash_target;
  hash_word_t word_tag_q;
  hash_word_t fetch_tag_q;
  logic word_valid_q;
  logic fetch_valid_q;
  data_t word_q;
  logic word_match;
  logic fetch_match;
  logic hash_ready;
  logic hash_fetch;
  logic fetch_bank_q;
  data_t hash_data;

  logic [TURN_COUNT_W-1:0] lanes_wait_q;
  logic [TURN_COUNT_W-1:0] ghash_wait_q;
  logic [TURN_COUNT_W-1:0] data_rd_wait_q;
  logic [TURN_COUNT_W-1:0] mem_wait_q;

  // pick the lowest slot of a request vector
  function automatic reenc_slot_t pick(slot_vec_t vec);
    reenc_slot_t slot;
    slot = '0;
    for (int i = REENC_SLOTS - 1; i >= 0; i--) begin
      if (vec[i]) begin
        slot = reenc_slot_t'(i);
      end
    end
    return slot;
  endfunction

  function automatic buf_word_t buf_word(reenc_slot_t slot, beat_idx_t beat);
    return buf_word_t'(int'(slot) * BEATS + int'(beat));
  endfunction

  // Lane ops of a slot in grant order. Each keystream beat goes out as an old
  // and new pair, then both J0 blocks. A line at (0, 0) starts at op BEATS + 1
  // and takes only the new keystream and J0.
  function automatic reenc_op_e op_kind(logic zero, logic [OP_W-1:0] op);
    if (zero) begin
      return (op < OP_W'(2 * BEATS + 1)) ? REENC_KS_NEW : REENC_J0_NEW;
    end else if (op < OP_W'(2 * BEATS)) begin
      return op[0] ? REENC_KS_NEW : REENC_KS_OLD;
    end
    return (op == OP_W'(2 * BEATS)) ? REENC_J0_OLD : REENC_J0_NEW;
  endfunction

  function automatic beat_idx_t op_beat(logic zero, logic [OP_W-1:0] op);
    if (zero) begin
      return (op < OP_W'(2 * BEATS + 1)) ? beat_idx_t'(op - OP_W'(BEATS + 1)) : '0;
    end
    return (op < OP_W'(2 * BEATS)) ? beat_idx_t'(op >> 1) : '0;
  endfunction

  // the op opens a keystream pair and needs room to merge it
  function automatic logic op_pair_start(logic zero, logic [OP_W-1:0] op);
    return zero ? (op_kind(zero, op) == REENC_KS_NEW) : (op_kind(zero, op) == REENC_KS_OLD);
  endfunction

  function automatic line_addr_t page_line(page_addr_t page, line_idx_t line);
    return line_addr_t'({page, line});
  endfunction

  // Entries on the page. The trigger's entry can be freed and taken by a new
  // request while the job still rewrites lines, so it is only exempt until then.
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      on_page[i] = (state_q != JOB_IDLE) && entry_ctl_i[i].inserted && entry_ctl_i[i].ctr &&
                   (page_addr_t'(entry_info_i[i].line_addr >> LINE_INDEX_W) == page_q) &&
                   ((trk_idx_t'(i) != trigger_q) || trigger_gone_q);
    end
  end

  // Wait only for the memory access of every counter value already taken on
  // the page. Requests still without one are held until the job ends.
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      if (!entry_ctl_i[i].write) begin
        unsafe[i] = entry_ctl_i[i].ctr_sent &&
                    !(entry_ctl_i[i].ctr_answered &&
                      (entry_ctl_i[i].no_mem || entry_ctl_i[i].mem_done));
      end else if (entry_ctl_i[i].incr_sent && !entry_ctl_i[i].retry) begin
        unsafe[i] = !entry_ctl_i[i].no_mem &&
                    !(entry_ctl_i[i].incr_done && entry_ctl_i[i].mem_done);
      end else begin
        unsafe[i] = !entry_ctl_i[i].no_mem &&
                    ((entry_ctl_i[i].ctr_sent && !entry_ctl_i[i].ctr_answered) ||
                     (entry_ctl_i[i].rmw_started && !entry_ctl_i[i].rmw_done));
      end
      unsafe[i] = unsafe[i] && on_page[i];
    end
  end

  assign drained = (unsafe == '0);
  // Hold the entries on the page from a register, and only while a job runs.
  // An entry inserted in the previous cycle is not in that register yet, so it
  // is held while any job runs. Entries that take a counter in the first cycle
  // of a job are counted by the drain like any other.
  always_comb begin
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      inserted_vec[i] = entry_ctl_i[i].inserted;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      inserted_q <= '0;
    end else begin
      hold_q <= on_page;
      inserted_q <= inserted_vec;
    end
  end

  assign hold_o = (state_q != JOB_IDLE) ? (hold_q | (inserted_vec & ~inserted_q)) : '0;
  assign trigger_zeroized = zeroize_i && (zeroize_slot_i == slot_t'(key_id_q));
  assign trigger_failed = entry_ctl_i[trigger_q].error || entry_ctl_i[trigger_q].no_mem;

  assign idle_o = (state_q == JOB_IDLE);
  assign committing_o = (state_q == JOB_COMMIT) || (state_q == JOB_COMMIT_WAIT) ||
                        (state_q == JOB_LINES) || (state_q == JOB_END);
  assign trigger_idx_o = trigger_q;

  // job steps
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      JOB_IDLE: begin
        if (overflow_i) begin
          state_d = JOB_OLD_READ;
        end
      end
      JOB_OLD_READ: begin
        if (data_rd_grant_i) begin
          state_d = JOB_OLD_TAKE;
        end
      end
      JOB_OLD_TAKE: state_d = JOB_RELEASE;
      JOB_RELEASE: begin
        if (release_grant_i) begin
          state_d = JOB_LOOKUP;
        end
      end
      JOB_LOOKUP: begin
        if (lookup_grant_i) begin
          state_d = JOB_KEY_WAIT;
        end
      end
      JOB_KEY_WAIT: begin
        if (answer_valid_i && (answer_i.idx == trigger_q)) begin
          state_d = (answer_i.status == PKC_READY) ? JOB_NEW_READ : JOB_END;
        end
      end
      JOB_NEW_READ: begin
        if (data_rd_grant_i) begin
          state_d = JOB_NEW_TAKE;
        end
      end
      JOB_NEW_TAKE: state_d = JOB_DRAIN;
      JOB_DRAIN: begin
        if (trigger_failed) begin
          state_d = JOB_END;
        end else if (drained && !trigger_zeroized) begin
          state_d = JOB_COMMIT;
        end
      end
      JOB_COMMIT: begin
        if (commit_ready_i) begin
          state_d = JOB_COMMIT_WAIT;
        end
      end
      JOB_COMMIT_WAIT: begin
        if (commit_answer_valid_i) begin
          state_d = (commit_answer_i.status == CTR_OK) ? JOB_LINES : JOB_END;
        end
      end
      JOB_LINES: begin
        if (lines_done) begin
          state_d = JOB_END;
        end
      end
      JOB_END: state_d = JOB_IDLE;
      default: state_d = JOB_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= JOB_IDLE;
      trigger_q <= '0;
      page_q <= '0;
      trigger_started_q <= 1'b0;
      trigger_gone_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if ((state_q == JOB_IDLE) && overflow_i) begin
        trigger_q <= overflow_idx_i;
        page_q <= page_addr_t'(entry_info_i[overflow_idx_i].line_addr >> LINE_INDEX_W);
        trigger_started_q <= 1'b0;
      end else if ((state_q == JOB_LINES) &&
                   (entry_ctl_i[trigger_q].enc_started || entry_ctl_i[trigger_q].no_mem ||
                    trigger_gone_q)) begin
        trigger_started_q <= 1'b1;
      end

      // mark the trigger's entry freed
      if ((state_q == JOB_IDLE) && overflow_i) begin
        trigger_gone_q <= 1'b0;
      end else if ((state_q != JOB_IDLE) && !entry_ctl_i[trigger_q].inserted) begin
        trigger_gone_q <= 1'b1;
      end
    end
  end

  // job fields
  always_ff @(posedge clk_i) begin
    if ((state_q == JOB_IDLE) && overflow_i) begin
      major_q <= entry_info_i[overflow_idx_i].major;
      key_id_q <= entry_info_i[overflow_idx_i].key_id;
      trigger_line_q <= line_idx_t'(entry_info_i[overflow_idx_i].line_addr);
      old_entry_q <= entry_info_i[overflow_idx_i].pkc_entry;
    end
    if (state_q == JOB_OLD_TAKE) begin
      old_key_q <= page_key_i;
      old_powers_q <= ctr_data_i;
    end
    if ((state_q == JOB_KEY_WAIT) && answer_valid_i && (answer_i.idx == trigger_q)) begin
      new_entry_q <= answer_i.entry;
    end
    if (state_q == JOB_NEW_TAKE) begin
      new_key_q <= page_key_i;
      new_powers_q <= ctr_data_i;
    end
    if ((state_q == JOB_COMMIT_WAIT) && commit_answer_valid_i) begin
      minors_q <= commit_answer_i.minors;
    end
  end

  // key steps through the tracker's ports
  assign data_rd_valid_o = (state_q == JOB_OLD_READ) || (state_q == JOB_NEW_READ);
  assign data_rd_entry_o = (state_q == JOB_OLD_READ) ? old_entry_q : new_entry_q;
  assign release_valid_o = (state_q == JOB_RELEASE);
  assign release_entry_o = old_entry_q;
  assign lookup_valid_o = (state_q == JOB_LOOKUP);
  assign lookup_o = '{
          idx: trigger_q,
          key_id: key_id_q,
          ctr: 1'b1,
          page: page_q,
          major: major_q + 1'b1
      };

  // commit and its outcome
  assign commit_valid_o = (state_q == JOB_COMMIT);
  assign commit_req_o = '{page: page_idx_t'(page_q), major: major_q};
  assign commit_o = (state_q == JOB_COMMIT_WAIT) && commit_answer_valid_i &&
                    (commit_answer_i.status == CTR_OK);
  assign fail_o = (state_q == JOB_COMMIT_WAIT) && commit_answer_valid_i &&
                  (commit_answer_i.status != CTR_OK);
  assign done_o = (state_q == JOB_END);

  // read the page's tag lines in order
  assign tag_read_valid_o = (state_q == JOB_LINES) && (tag_sent_count_q != (PART_W + 1)'(TAG_PARTS));
  assign tag_read_o = '{page: page_idx_t'(page_q), part: PART_W'(tag_sent_count_q)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_sent_count_q <= '0;
      tag_answer_count_q <= '0;
      tag_error_q <= '0;
    end else if (state_q != JOB_LINES) begin
      tag_sent_count_q <= '0;
      tag_answer_count_q <= '0;
      tag_error_q <= '0;
    end else begin
      if (tag_read_valid_o && tag_read_ready_i) begin
        tag_sent_count_q <= tag_sent_count_q + 1'b1;
      end
      if (tag_read_answer_valid_i) begin
        tag_answer_count_q <= tag_answer_count_q + 1'b1;
        tag_error_q[PART_W'(tag_answer_count_q)] <= (tag_read_answer_i.status != CTR_OK);
      end
    end
  end

  cie_ram_1r1w #(
      .WIDTH(8 * DATA_TAG_W),
      .DEPTH(TAG_PARTS)
  ) u_tag_buf (
      .clk_i    (clk_i),
      .wr_en_i  (tag_read_answer_valid_i),
      .wr_addr_i(PART_W'(tag_answer_count_q)),
      .wr_data_i(tag_read_answer_i.tags),
      .rd_en_i  (assign_en),
      .rd_addr_i(next_part),
      .rd_data_o(tag_rd_data)
  );

  // Hand the page's lines to free slots in order. The trigger's own line and
  // lines whose tag line could not be read are left alone. A line at (0, 0)
  // needs no tag.
  assign next_line = line_idx_t'(next_line_q);
  assign next_part = PART_W'(next_line >> 3);
  assign next_zero = (major_q == '0) && (minors_q[next_line] == '0);
  assign next_skip = (next_line == trigger_line_q) ||
                     (!next_zero && (tag_answer_count_q > (PART_W + 1)'(next_part)) &&
                      tag_error_q[next_part]);
  assign next_ready = next_zero || (tag_answer_count_q > (PART_W + 1)'(next_part));
  assign assign_en = (state_q == JOB_LINES) && !next_line_q[LINE_INDEX_W] && !next_skip &&
                     next_ready && (free_vec != '0);
  assign assign_slot = pick(free_vec);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_line_q <= '0;
    end else if (state_q != JOB_LINES) begin
      next_line_q <= '0;
    end else if (!next_line_q[LINE_INDEX_W] && (assign_en || next_skip)) begin
      next_line_q <= next_line_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (assign_en) begin
      tag_rd_pos_q <= next_line[2:0];
    end
  end

  assign lines_done = next_line_q[LINE_INDEX_W] && (free_vec == '1) && trigger_started_q &&
                      (tag_answer_count_q == (PART_W + 1)'(TAG_PARTS));

  // slot requests
  always_comb begin
    for (int unsigned s = 0; s < REENC_SLOTS; s++) begin
      free_vec[s] = (slot_q[s].state == SLOT_FREE);
      mem_vec[s]   = (slot_q[s].state == SLOT_READ) ||
                     ((slot_q[s].state == SLOT_WRITE) && !slot_q[s].mem_sent);
      pair_start_vec[s] = op_pair_start(slot_q[s].zero, slot_q[s].ops);
      aes_vec[s] = (slot_q[s].state == SLOT_CRYPT) && (pair_room || !pair_start_vec[s]);
      ghash_vec[s] = (slot_q[s].state == SLOT_HASH_OLD) || (slot_q[s].state == SLOT_HASH_NEW);
      tag_vec[s] = (slot_q[s].state == SLOT_WRITE) && !slot_q[s].tag_sent;
      fault_vec[s] = (slot_q[s].state == SLOT_FAULT);
      check_done[s] = (slot_q[s].landed == OP_W'(OP_COUNT)) &&
                      (slot_q[s].merged == LINE_COUNT_W'(BEATS)) &&
                      (slot_q[s].zero || (slot_q[s].hashed == LINE_COUNT_W'(BEATS)));
      check_pass[s] = slot_q[s].zero || (old_sum_q[s] == '0);
      soon_vec[s] = ((slot_q[s].state == SLOT_FETCH) && (slot_q[s].beats == LINE_COUNT_W'(BEATS)) &&
                     !slot_q[s].error) ||
                    ((slot_q[s].state == SLOT_CHECK) && check_done[s] && check_pass[s]);
    end
  end

  assign mem_slot = pick(mem_vec);
  assign aes_slot = lock_q ? lock_slot_q : pick(aes_vec);
  assign ghash_slot = pick(ghash_vec);
  assign tag_slot = pick(tag_vec);
  assign fault_slot = pick(fault_vec);
  assign soon_slot = pick(soon_vec);

  // memory requests
  assign mem_valid_o = (mem_vec != '0);
  assign mem_req_o = '{
          id: {MEM_CLASS_REENC, MEM_ID_INDEX_W'(mem_slot)},
          line_addr: page_line(page_q, slot_q[mem_slot].line),
          write: (slot_q[mem_slot].state == SLOT_WRITE)
      };

  // tags of re-encrypted lines
  assign tag_write_valid_o = (tag_vec != '0);
  assign tag_write_o = '{
          page: page_idx_t'(page_q),
          line: slot_q[tag_slot].line,
          tag: swap_tag(new_sum_q[tag_slot])
      };

  // faults of lines left as they are
  assign fault_valid_o = (fault_vec != '0);
  assign fault_o = '{
          kind: slot_q[fault_slot].fault,
          line_addr: page_line(page_q, slot_q[fault_slot].line),
          slot: slot_t'(key_id_q),
          id: '0,
          write: 1'b0,
          internal: 1'b1
      };

  // lane op of the granted slot
  assign aes_kind = op_kind(slot_q[aes_slot].zero, slot_q[aes_slot].ops);
  assign aes_beat = op_beat(slot_q[aes_slot].zero, slot_q[aes_slot].ops);
  assign aes_pair_start = pair_start_vec[aes_slot];
  assign pair_room = (pairs_q != PAIR_COUNT_W'(MERGE_PAIRS));
  assign lanes_valid_o = lock_q || (aes_vec != '0);

  // The new half of a pair is granted right after its old half, so the two
  // land next to each other and one pad register joins them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
      lock_slot_q <= '0;
    end else if (lanes_grant_i) begin
      lock_q <= (aes_kind == REENC_KS_OLD);
      lock_slot_q <= aes_slot;
    end
  end

  // count pairs from their first grant to their merge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pairs_q <= '0;
    end else if ((lanes_grant_i && aes_pair_start) != merge_write) begin
      pairs_q <= merge_write ? pairs_q - 1'b1 : pairs_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_valid_q <= 1'b0;
    end else begin
      iss_valid_q <= lanes_grant_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lanes_grant_i) begin
      iss_new_q <= (aes_kind == REENC_KS_NEW) || (aes_kind == REENC_J0_NEW);
      iss_j0_q <= (aes_kind == REENC_J0_OLD) || (aes_kind == REENC_J0_NEW);
      iss_line_q <= slot_q[aes_slot].line;
      iss_minor_q <= ((aes_kind == REENC_KS_NEW) || (aes_kind == REENC_J0_NEW)) ? '0 :
          slot_q[aes_slot].minor;
      iss_beat_q <= aes_beat;
      iss_tag_q <= '{
          reenc: 1'b1,
          ks: 1'b0,
          cwrite: 1'b0,
          encrypt: 1'b1,
          error: 1'b0,
          beat: aes_beat,
          idx: trk_idx_t'({aes_kind, aes_slot})
      };
    end
  end

  assign aes_valid_o = iss_valid_q;
  assign aes_key_o   = iss_new_q ? new_key_q : old_key_q;
  assign aes_tag_o   = AES_TAG_W'(iss_tag_q);

  always_comb begin
    for (int unsigned lane = 0; lane < AES_LANES; lane++) begin
      aes_data_o[lane] = ctr_block(iss_line_q, iss_minor_q,
                                   iss_j0_q ? 32'd1 : 32'(int'(iss_beat_q) * AES_LANES + lane + 2));
    end
  end

  // lane results of the job
  assign land_tag   = lane_tag_t'(aes_tag_i[$bits(lane_tag_t)-1:0]);
  assign land_valid = aes_valid_i && land_tag.reenc;
  assign land_slot  = reenc_slot_t'(land_tag.idx);
  assign land_kind  = reenc_op_e'(land_tag.idx[REENC_SLOT_W+:2]);

  always_comb begin
    for (int unsigned lane = 0; lane < AES_LANES; lane++) begin
      land_data[128*lane+:128] = swap_bytes(aes_data_i[lane]);
    end
  end

  // GHASH ops over the line in its slot, old ciphertext first
  assign ghash_new = (slot_q[ghash_slot].state == SLOT_HASH_NEW);
  assign ghash_beat = beat_idx_t'(slot_q[ghash_slot].hashes);
  assign hash_want_word = '{slot: ghash_slot, beat: ghash_beat, is_new: ghash_new};

  // Ask for the port only once the beat is fetched. The fetch of a beat
  // arriving now is on the buffer output for this cycle only.
  assign word_match = word_valid_q && (word_tag_q == hash_want_word);
  assign fetch_match = fetch_valid_q && (fetch_tag_q == hash_want_word);
  assign hash_ready = word_match || fetch_match;
  assign hash_data = fetch_match ? bank_rd_data[fetch_bank_q] : word_q;
  assign ghash_want_o = (ghash_vec != '0) && hash_ready;

  // Fetch the next beat of the line during a grant, else the wanted one. With
  // no line to hash, fetch the first beat of a slot that starts hashing in the
  // next cycle.
  always_comb begin
    hash_target = hash_want_word;
    if (ghash_vec == '0) begin
      hash_target = '{
          slot: soon_slot,
          beat: '0,
          is_new: (slot_q[soon_slot].state == SLOT_CHECK)
      };
    end else if (ghash_grant_i && (ghash_beat != beat_idx_t'(BEATS - 1))) begin
      hash_target.beat = ghash_beat + 1'b1;
    end
  end

  assign hash_fetch = ((ghash_vec != '0) || (soon_vec != '0)) &&
                      !(wdata_rd_en_i && (wdata_bank == fetch_bank)) &&
                      !(merge_read && (merge_bank == fetch_bank)) &&
                      !(word_valid_q && (word_tag_q == hash_target)) &&
                      !(fetch_valid_q && (fetch_tag_q == hash_target));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q  <= 1'b0;
      fetch_valid_q <= 1'b0;
    end else if (state_q != JOB_LINES) begin
      word_valid_q  <= 1'b0;
      fetch_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= hash_fetch;
      if (fetch_valid_q && !(ghash_grant_i && fetch_match)) begin
        word_valid_q <= 1'b1;
      end else if (ghash_grant_i && !fetch_match) begin
        word_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hash_fetch) begin
      fetch_tag_q  <= hash_target;
      fetch_bank_q <= fetch_bank;
    end
    if (fetch_valid_q && !(ghash_grant_i && fetch_match)) begin
      word_q <= bank_rd_data[fetch_bank_q];
      word_tag_q <= fetch_tag_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghash_valid_q <= 1'b0;
    end else begin
      ghash_valid_q <= ghash_grant_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ghash_grant_i) begin
      ghash_req_q <= '0;
      for (int unsigned lane = 0; lane < GHASH_MULTS; lane++) begin
        ghash_req_q.pair[lane].block <= swap_bytes(hash_data[128*lane+:128]);
        ghash_req_q.pair[lane].power <= ghash_new ?
            new_powers_q.power[int'(ghash_beat)*AES_LANES+lane] :
            old_powers_q.power[int'(ghash_beat)*AES_LANES+lane];
      end
      if (ghash_beat == '0) begin
        ghash_req_q.addend <= ghash_new ? new_powers_q.length_product : old_powers_q.length_product;
      end
      ghash_req_q.tag[REENC_GHASH_BIT] <= 1'b1;
      ghash_req_q.tag[REENC_SLOT_W] <= ghash_new;
      ghash_req_q.tag[REENC_SLOT_W-1:0] <= ghash_slot;
    end
  end

  assign ghash_valid_o = ghash_valid_q;
  assign ghash_req_o = ghash_req_q;

  assign hash_valid = ghash_valid_i && !ghash_result_i.side && ghash_result_i.tag[REENC_GHASH_BIT];
  assign hash_slot = reenc_slot_t'(ghash_result_i.tag[REENC_SLOT_W-1:0]);
  assign hash_new = ghash_result_i.tag[REENC_SLOT_W];

  // memory returns
  assign rbeat_slot = reenc_slot_t'(rbeat_i.id[REENC_SLOT_W-1:0]);
  assign bresp_slot = reenc_slot_t'(bresp_i.id[REENC_SLOT_W-1:0]);

  // slot steps
  always_comb begin
    slot_d = slot_q;
    for (int unsigned s = 0; s < REENC_SLOTS; s++) begin
      unique case (slot_q[s].state)
        SLOT_FREE: begin
          if (assign_en && (assign_slot == reenc_slot_t'(s))) begin
            slot_d[s] = '0;
            slot_d[s].state = SLOT_TAG;
            slot_d[s].line = next_line;
            slot_d[s].minor = minors_q[next_line];
            slot_d[s].zero = next_zero;
            slot_d[s].ops = next_zero ? OP_W'(BEATS + 1) : '0;
            slot_d[s].landed = next_zero ? OP_W'(BEATS + 1) : '0;
          end
        end
        SLOT_TAG: begin
          slot_d[s].state = slot_q[s].zero ? SLOT_CRYPT : SLOT_READ;
        end
        SLOT_READ: begin
          if (mem_grant_i && (mem_slot == reenc_slot_t'(s))) begin
            slot_d[s].state = SLOT_FETCH;
          end
        end
        SLOT_FETCH: begin
          if (slot_q[s].beats == LINE_COUNT_W'(BEATS)) begin
            slot_d[s].state = slot_q[s].error ? SLOT_FAULT : SLOT_HASH_OLD;
            slot_d[s].fault = FAULT_DATA_MEM;
          end
        end
        SLOT_HASH_OLD, SLOT_HASH_NEW: begin
          if (ghash_grant_i && (ghash_slot == reenc_slot_t'(s))) begin
            slot_d[s].hashes = slot_q[s].hashes + 1'b1;
            if (slot_q[s].hashes == LINE_COUNT_W'(BEATS - 1)) begin
              slot_d[s].state = (slot_q[s].state == SLOT_HASH_OLD) ? SLOT_CRYPT : SLOT_HASH_WAIT;
            end
          end
        end
        SLOT_CRYPT: begin
          if (lanes_grant_i && (aes_slot == reenc_slot_t'(s))) begin
            slot_d[s].ops = slot_q[s].ops + 1'b1;
            if (slot_q[s].ops == OP_W'(OP_COUNT - 1)) begin
              slot_d[s].state = SLOT_CHECK;
            end
          end
        end
        // The old tag must cancel against E(J0) and the GHASH sum.
        SLOT_CHECK: begin
          if (check_done[s]) begin
            if (check_pass[s]) begin
              slot_d[s].state  = SLOT_HASH_NEW;
              slot_d[s].hashes = '0;
              slot_d[s].hashed = '0;
            end else begin
              slot_d[s].state = SLOT_FAULT;
              slot_d[s].fault = FAULT_DATA_TAG;
            end
          end
        end
        SLOT_HASH_WAIT: begin
          if (slot_q[s].hashed == LINE_COUNT_W'(BEATS)) begin
            slot_d[s].state = SLOT_WRITE;
          end
        end
        SLOT_WRITE: begin
          if (mem_grant_i && (mem_slot == reenc_slot_t'(s))) begin
            slot_d[s].mem_sent = 1'b1;
          end
          if (tag_write_grant_i && (tag_slot == reenc_slot_t'(s))) begin
            slot_d[s].tag_sent = 1'b1;
          end
          if (slot_q[s].mem_sent && slot_q[s].tag_sent && slot_q[s].bresp_seen) begin
            slot_d[s].state = slot_q[s].error ? SLOT_FAULT : SLOT_FREE;
            slot_d[s].fault = FAULT_DATA_MEM;
          end
        end
        SLOT_FAULT: begin
          if (fault_grant_i && (fault_slot == reenc_slot_t'(s))) begin
            slot_d[s].state = SLOT_FREE;
          end
        end
        default: slot_d[s].state = SLOT_FREE;
      endcase

      // returns counted in any state
      if (rbeat_valid_i && (rbeat_slot == reenc_slot_t'(s))) begin
        slot_d[s].beats = slot_q[s].beats + 1'b1;
        slot_d[s].error = slot_q[s].error || rbeat_i.error;
      end
      if (bresp_valid_i && (bresp_slot == reenc_slot_t'(s))) begin
        slot_d[s].bresp_seen = 1'b1;
        slot_d[s].error = slot_q[s].error || bresp_i.error;
      end
      if (land_valid && (land_slot == reenc_slot_t'(s))) begin
        slot_d[s].landed = slot_q[s].landed + 1'b1;
      end
      if (hash_valid && (hash_slot == reenc_slot_t'(s))) begin
        slot_d[s].hashed = slot_q[s].hashed + 1'b1;
      end
      if (merge_write && (merge_head.slot == reenc_slot_t'(s))) begin
        slot_d[s].merged = slot_q[s].merged + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < REENC_SLOTS; s++) begin
        slot_q[s] <= '0;
        slot_q[s].state <= SLOT_FREE;
      end
    end else if (state_q != JOB_LINES) begin
      for (int unsigned s = 0; s < REENC_SLOTS; s++) begin
        slot_q[s].state <= SLOT_FREE;
      end
    end else begin
      slot_q <= slot_d;
    end
  end

  // Keystream pairs. The old half waits in the pad until the new half lands,
  // and the pair is queued for its merge into the slot buffer.
  assign merge_push = land_valid && (land_kind == REENC_KS_NEW);
  assign merge_in = '{
          slot: land_slot,
          beat: land_tag.beat,
          read: !slot_q[land_slot].zero,
          data: land_data ^ (pad_valid_q ? pad_q : '0)
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_valid_q <= 1'b0;
    end else if (land_valid && (land_kind == REENC_KS_OLD)) begin
      pad_valid_q <= 1'b1;
    end else if (merge_push) begin
      pad_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (land_valid && (land_kind == REENC_KS_OLD)) begin
      pad_q <= land_data;
    end
  end

  // Pairs are counted from their first grant, so the queue always has room.
  /* verilator lint_off PINCONNECTEMPTY */
  cie_fifo #(
      .WIDTH($bits(merge_t)),
      .DEPTH(MERGE_PAIRS)
  ) u_merge_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (merge_push),
      .in_ready_o (),
      .in_data_i  (merge_in),
      .out_valid_o(merge_head_valid),
      .out_ready_i(merge_write),
      .out_data_o (merge_head),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Merge the queue head: read the fetched ciphertext, then write it back
  // with the pair XORed in. A line at (0, 0) has no ciphertext, so its pair is
  // written as it is. A merge whose write is pushed back by a read beat reads
  // its word again.
  assign merge_value = merge_head.data ^ (merge_head.read ? bank_rd_data[merge_bank] : '0);
  assign merge_write = merge_head_valid && (!merge_head.read || merge_read_q) &&
                       !(rbeat_valid_i && (rbeat_bank == merge_bank));
  assign merge_read = merge_head_valid && merge_head.read &&
                      !(wdata_rd_en_i && (wdata_bank == merge_bank)) &&
                      !(merge_read_q && !(rbeat_valid_i && (rbeat_bank == merge_bank)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_read_q <= 1'b0;
    end else begin
      merge_read_q <= merge_read;
    end
  end

  // Two banks, even and odd words, each with one read and one write port.
  // Write data read a cycle ahead goes first on a read port, then a merge,
  // then a GHASH fetch, and memory read beats go first on a write port.
  assign rbeat_word = buf_word(rbeat_slot, rbeat_i.beat);
  assign wdata_word = buf_word(wdata_slot_i, wdata_beat_i);
  assign merge_word = buf_word(merge_head.slot, merge_head.beat);
  assign fetch_word = buf_word(hash_target.slot, hash_target.beat);
  assign rbeat_bank = rbeat_word[0];
  assign wdata_bank = wdata_word[0];
  assign merge_bank = merge_word[0];
  assign fetch_bank = fetch_word[0];

  always_ff @(posedge clk_i) begin
    if (wdata_rd_en_i) begin
      wdata_bank_q <= wdata_bank;
    end
  end

  assign wdata_o = bank_rd_data[wdata_bank_q];

  for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
    logic wr_en;
    bank_word_t wr_addr;
    data_t wr_data;
    logic rd_en;
    bank_word_t rd_addr;

    // write port
    assign wr_en = (rbeat_valid_i && (rbeat_bank == 1'(bank))) ||
                   (merge_write && (merge_bank == 1'(bank)));

    always_comb begin
      if (rbeat_valid_i && (rbeat_bank == 1'(bank))) begin
        wr_addr = bank_word_t'(rbeat_word >> 1);
        wr_data = rbeat_i.data;
      end else begin
        wr_addr = bank_word_t'(merge_word >> 1);
        wr_data = merge_value;
      end
    end

    // read port
    assign rd_en = (wdata_rd_en_i && (wdata_bank == 1'(bank))) ||
                   (merge_read && (merge_bank == 1'(bank))) ||
                   (hash_fetch && (fetch_bank == 1'(bank)));

    always_comb begin
      if (wdata_rd_en_i && (wdata_bank == 1'(bank))) begin
        rd_addr = bank_word_t'(wdata_word >> 1);
      end else if (merge_read && (merge_bank == 1'(bank))) begin
        rd_addr = bank_word_t'(merge_word >> 1);
      end else begin
        rd_addr = bank_word_t'(fetch_word >> 1);
      end
    end

    cie_ram_1r1w #(
        .WIDTH(DATA_W),
        .DEPTH(SLOT_BUF_DEPTH / 2)
    ) u_slot_buf (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(bank_rd_data[bank])
    );
  end

  // Tag sums: E(J0) and GHASH under each key. The old sum starts from the
  // stored tag, so it must end at zero.
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < REENC_SLOTS; s++) begin
      if (slot_q[s].state == SLOT_TAG) begin
        old_sum_q[s] <= swap_tag(tag_rd_data[tag_rd_pos_q]);
        new_sum_q[s] <= '0;
      end else begin
        if ((land_valid && (land_slot == reenc_slot_t'(s)) && (land_kind == REENC_J0_OLD)) ||
            (hash_valid && (hash_slot == reenc_slot_t'(s)) && !hash_new)) begin
          old_sum_q[s] <= old_sum_q[s] ^
              ((land_valid && (land_slot == reenc_slot_t'(s)) && (land_kind == REENC_J0_OLD)) ?
               aes_data_i[0][127-:TAG_HALF] : '0) ^
              ((hash_valid && (hash_slot == reenc_slot_t'(s)) && !hash_new) ?
               ghash_result_i.hash[127-:TAG_HALF] : '0);
        end
        if ((land_valid && (land_slot == reenc_slot_t'(s)) && (land_kind == REENC_J0_NEW)) ||
            (hash_valid && (hash_slot == reenc_slot_t'(s)) && hash_new)) begin
          new_sum_q[s] <= new_sum_q[s] ^
              ((land_valid && (land_slot == reenc_slot_t'(s)) && (land_kind == REENC_J0_NEW)) ?
               aes_data_i[0][127-:TAG_HALF] : '0) ^
              ((hash_valid && (hash_slot == reenc_slot_t'(s)) && hash_new) ?
               ghash_result_i.hash[127-:TAG_HALF] : '0);
        end
      end
    end
  end

  // Count the cycles each request of the job has waited. After
  // REENC_TURN_WAIT of them the entries leave the port to the job until it
  // is granted, so traffic on other pages cannot stop a job.
  function automatic logic [TURN_COUNT_W-1:0] wait_next(logic [TURN_COUNT_W-1:0] count, logic want,
                                                        logic grant);
    if (!want || grant) begin
      return '0;
    end else if (count == TURN_COUNT_W'(REENC_TURN_WAIT)) begin
      return count;
    end
    return count + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_wait_q   <= '0;
      ghash_wait_q   <= '0;
      data_rd_wait_q <= '0;
      mem_wait_q     <= '0;
    end else begin
      lanes_wait_q   <= wait_next(lanes_wait_q, lanes_valid_o, lanes_grant_i);
      ghash_wait_q   <= wait_next(ghash_wait_q, ghash_want_o, ghash_grant_i);
      data_rd_wait_q <= wait_next(data_rd_wait_q, data_rd_valid_o, data_rd_grant_i);
      mem_wait_q     <= wait_next(mem_wait_q, mem_valid_o, mem_grant_i);
    end
  end

  assign crypto_turn_o = (lanes_valid_o && (lanes_wait_q == TURN_COUNT_W'(REENC_TURN_WAIT))) ||
                         (ghash_want_o && (ghash_wait_q == TURN_COUNT_W'(REENC_TURN_WAIT))) ||
                         (data_rd_valid_o && (data_rd_wait_q == TURN_COUNT_W'(REENC_TURN_WAIT)));
  assign mem_turn_o = mem_valid_o && (mem_wait_q == TURN_COUNT_W'(REENC_TURN_WAIT));

endmodule
