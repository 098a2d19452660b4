// Tracker types and helpers

package cie_tracker_pkg;

  import cie_pkg::*;

  // line buffers hold BEATS words per entry
  localparam int unsigned BUF_DEPTH = TRACKERS * BEATS;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int unsigned BEAT_SHIFT = $clog2(BEATS);

  // Memory write indices waiting for their beats. XTS writes wait here for
  // their ciphertext, about 12 cycles at up to one line per cycle.
  localparam int unsigned WRITE_QUEUE_DEPTH = 16;

  // Pages whose last write major is kept for early key lookups, one slot per
  // value of the low page bits
  localparam int unsigned MAJOR_GUESSES = 16;

  typedef logic [$clog2(MAJOR_GUESSES)-1:0] guess_slot_t;

  // Write counter lookups in a row that may pass a waiting read
  localparam int unsigned READ_LOOKUP_TURN = 4;
  localparam int unsigned READ_LOOKUP_TURN_W = $clog2(READ_LOOKUP_TURN + 1);

  // Read runs past their first internal beat whose last R beat has not left.
  // The front end holds one line and two R beats, so at most three wait.
  localparam int unsigned RRUN_QUEUE_DEPTH = 4;

  typedef logic [TRACKERS-1:0] trk_vec_t;
  typedef logic [BUF_ADDR_W-1:0] buf_addr_t;

  // XTS blocks of one line, in order
  localparam int unsigned LINE_BLOCKS = LINE_W / 128;

  // Direct landings wait behind AES landings, which come from lane events at
  // most AES_LATENCY + 1 cycles old, so the skid holds at most that many beats.
  // One more slot lets it take a beat while full and sending one.
  localparam int unsigned SKID_DEPTH = cie_aes_pkg::AES_LATENCY + 2;

  // beats of a line landed in the output buffer
  localparam int unsigned LAND_COUNT_W = $clog2(BEATS + 1);

  typedef logic [LAND_COUNT_W-1:0] land_count_t;

  // control flags of one entry, reset
  typedef struct packed {
    logic inserted;
    logic write;
    logic xts;
    logic no_mem;
    logic error;
    logic wdata_done;
    logic partial;
    logic started;
    logic mem_done;
    logic released;
    logic head;
    logic picked;
    logic responded;
    logic id_tail;
    logic id_succ_valid;
    logic line_tail;
    logic line_pred_valid;
    logic line_pred_read;
    logic lookup_sent;
    logic key_answered;
    logic key_ready;
    logic pinned;
    logic tweak_issued;
    logic tweak_done;
    logic raw;
    logic raw_held;
    logic late_started;
    logic rmw_started;
    logic rmw_done;
    logic enc_started;
    logic cipher_done;
    logic ops_done;
    logic fetched;
    logic first_near;
    logic ctr;
    logic ctr_sent;
    logic ctr_answered;
    logic major_guess;
    logic ctr_zero;
    logic incr_sent;
    logic incr_done;
    logic retry;
    logic ks_issued;
    logic ks_done;
    logic hash_started;
    logic tag_checked;
    logic tag_sent;
    logic tag_taken;
    logic fault_pending;
    logic gated;
    logic overflow;
  } entry_ctl_t;

  // request fields and links of one entry, qualified by the flags
  typedef struct packed {
    line_addr_t line_addr;
    axi_id_t id;
    key_id_t key_id;
    pkc_idx_t pkc_entry;
    run_desc_t desc;
    trk_idx_t id_succ;
    trk_idx_t line_pred;
    policy_e policy;
    logic attributed;
    major_t major;
    minor_t minor;
    fault_type_e fault;
  } entry_info_t;

  // op carried through the data lanes, counter-mode keystream to its own buffer
  typedef struct packed {
    logic reenc;
    logic ks;
    logic cwrite;
    logic encrypt;
    logic error;
    beat_idx_t beat;
    trk_idx_t idx;
  } lane_tag_t;

  // beat written into the output buffer
  typedef struct packed {
    logic valid;
    logic raw;
    logic encrypt;
    logic error;
    beat_idx_t beat;
    trk_idx_t idx;
  } land_t;

  // read response fields carried beside the line data
  typedef struct packed {
    axi_id_t id;
    logic error;
    run_desc_t desc;
    logic attributed;
    policy_e policy;
    logic gated;
    trk_idx_t idx;
  } rresp_side_t;

  // write completion with its counter fields
  typedef struct packed {
    logic attributed;
    policy_e policy;
    trk_bline_t line;
  } bline_event_t;

  // counter-mode lane op kinds
  typedef enum logic [1:0] {
    ENC_XTS = 2'd0,
    ENC_CTR_KS = 2'd1,
    ENC_CTR_WRITE = 2'd2,
    ENC_CTR_HASH = 2'd3
  } enc_kind_e;

  // tag bits of one line, first eight bytes of E(J0) XOR GHASH
  localparam int unsigned TAG_HALF = 64;

  // re-encryption job slots and the lane op kinds of one slot
  localparam int unsigned REENC_SLOT_W = $clog2(REENC_SLOTS);

  typedef logic [REENC_SLOT_W-1:0] reenc_slot_t;

  typedef enum logic [1:0] {
    REENC_KS_OLD = 2'd0,
    REENC_KS_NEW = 2'd1,
    REENC_J0_OLD = 2'd2,
    REENC_J0_NEW = 2'd3
  } reenc_op_e;

  // GHASH ops of the job carry this tag bit, tracker entries never set it
  localparam int unsigned REENC_GHASH_BIT = GHASH_TAG_W - 1;

  function automatic buf_addr_t buf_addr(trk_idx_t idx, beat_idx_t beat);
    buf_addr_t addr;
    addr = buf_addr_t'(idx) << BEAT_SHIFT;
    if (BEATS > 1) begin
      addr = addr | buf_addr_t'(beat);
    end
    return addr;
  endfunction

  // Swap the bytes of a block. Pipeline blocks hold byte 0 in the top bits,
  // while bus words and the XTS tweak arithmetic hold byte 0 in the low bits.
  function automatic block_t swap_bytes(block_t value);
    block_t swapped;
    for (int unsigned b = 0; b < 16; b++) begin
      swapped[8*b+:8] = value[8*(15-b)+:8];
    end
    return swapped;
  endfunction

  // multiply a tweak by alpha^power, IEEE 1619 byte order
  function automatic block_t tweak_power(block_t tweak, int unsigned power);
    block_t value;
    value = tweak;
    for (int unsigned k = 0; k < LINE_BLOCKS - 1; k++) begin
      if (k < power) begin
        value = {value[126:0], 1'b0} ^ (value[127] ? 128'h87 : 128'h0);
      end
    end
    return value;
  endfunction

  // Build a counter block IV || count in pipeline byte order. The IV is 01,
  // line index, minor and nine zero bytes.
  function automatic block_t ctr_block(line_idx_t line, minor_t minor, logic [31:0] count);
    return {8'h01, 2'b00, line, 1'b0, minor, 72'h0, count};
  endfunction

  // Convert eight tag bytes between pipeline order (byte 0 on top) and memory
  // order (byte 0 in bits 7:0).
  function automatic data_tag_t swap_tag(data_tag_t value);
    data_tag_t swapped;
    for (int unsigned b = 0; b < 8; b++) begin
      swapped[8*b+:8] = value[8*(7-b)+:8];
    end
    return swapped;
  endfunction

  // OR of each bit with every bit below it, in log2(TRACKERS) levels
  function automatic trk_vec_t prefix_or(trk_vec_t vec);
    trk_vec_t result;
    result = vec;
    for (int unsigned shift = 1; shift < TRACKERS; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  // Find the lowest set bit through the prefix OR. The form vec & (~vec + 1)
  // is mapped to a ripple carry chain across every entry.
  function automatic trk_vec_t first_one(trk_vec_t vec);
    return vec & ~(prefix_or(vec) << 1);
  endfunction

  // bits above a one-hot vector
  function automatic trk_vec_t above_one(trk_vec_t onehot);
    return prefix_or(onehot) << 1;
  endfunction

  function automatic trk_idx_t encode(trk_vec_t onehot);
    trk_idx_t idx;
    idx = '0;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      if (onehot[i]) begin
        idx = idx | trk_idx_t'(i);
      end
    end
    return idx;
  endfunction

  function automatic trk_vec_t decode(trk_idx_t idx);
    return trk_vec_t'(1) << idx;
  endfunction

endpackage
