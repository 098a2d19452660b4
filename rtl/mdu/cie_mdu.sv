// Masked derivation unit

module cie_mdu
  import cie_pkg::*;
  import cie_mdu_pkg::byte_t;
  import cie_mdu_pkg::word_t;
  import cie_mdu_pkg::block_idx_t;
  import cie_mdu_pkg::byte_idx_t;
  import cie_mdu_pkg::round_t;
(
    input logic clk_i,
    input logic rst_ni,

    // job request with the key as shares
    input  logic                  ks_mdu_req_valid_i,
    output logic                  mdu_ks_req_ready_o,
    input  mdu_req_t              ks_mdu_req_i,
    input  key256_t  [SHARES-1:0] ks_mdu_key_shares_i,

    // session key, recombined
    output logic         mdu_pkc_key_valid_o,
    output mdu_session_t mdu_pkc_key_o,

    // working key, as shares
    output logic                    mdu_ks_work_valid_o,
    output key256_t [   SHARES-1:0] mdu_ks_work_shares_o,
    output logic    [MDU_TAG_W-1:0] mdu_ks_work_tag_o,

    // masks
    input  logic [RAND_W-1:0] rng_mdu_bits_i,
    input  logic              rng_mdu_valid_i,
    output logic              mdu_rng_take_o,

    // abort and status
    input  logic ks_mdu_abort_i,
    input  logic rng_mdu_alarm_i,
    output logic mdu_busy_o
);

  localparam int unsigned SBOX_RAND_W = cie_mdu_pkg::SBOX_RAND_W;
  localparam int unsigned REFRESH_SLICE_W = cie_mdu_pkg::REFRESH_SLICE_W;
  localparam int unsigned REFRESH_STEPS = cie_mdu_pkg::REFRESH_STEPS;
  localparam int unsigned REFRESH_RAND_W = cie_mdu_pkg::REFRESH_RAND_W;
  localparam int unsigned SBOX_LATENCY = cie_mdu_pkg::SBOX_LATENCY;
  localparam int unsigned MAX_BLOCKS = cie_mdu_pkg::MAX_BLOCKS;
  localparam int unsigned ROUNDS = cie_mdu_pkg::ROUNDS;
  localparam byte_idx_t LAST_BYTE = byte_idx_t'(cie_mdu_pkg::BLOCK_BYTES - 1);
  localparam byte_idx_t LAST_WORD_BYTE = byte_idx_t'(cie_mdu_pkg::WORD_BYTES - 1);
  localparam round_t LAST_ROUND = round_t'(ROUNDS);
  localparam int unsigned REFRESH_STEP_W = $clog2(REFRESH_STEPS);

  // check the mask budget against the build
  if (SBOX_RAND_W > RAND_W) begin : g_sbox_rand_check
    $error("masked S-box needs %0d random bits per cycle, RAND_W is %0d", SBOX_RAND_W, RAND_W);
  end
  if (REFRESH_RAND_W > RAND_W) begin : g_refresh_rand_check
    $error("key refresh needs %0d random bits per cycle, RAND_W is %0d", REFRESH_RAND_W, RAND_W);
  end

  typedef enum logic [2:0] {
    PHASE_REFRESH = 3'd0,
    PHASE_FEED    = 3'd1,
    PHASE_DRAIN   = 3'd2
  } phase_e;

  // S-box operand in flight
  typedef struct packed {
    logic       valid;
    logic       key;
    block_idx_t block;
    byte_idx_t  index;
    round_t     round;
  } sbox_tag_t;

  typedef block_t [MAX_BLOCKS-1:0] blocks_t;

  logic stop;
  logic accept;
  logic advance;
  logic wipe;

  logic busy_q;
  phase_e phase_q;
  mdu_op_e op_q;
  block_idx_t last_block_q;
  logic [MDU_TAG_W-1:0] tag_q;
  logic [REFRESH_STEP_W-1:0] refresh_step_q;

  round_t feed_round_q;
  block_idx_t feed_block_q;
  byte_idx_t feed_index_q;
  logic feed_key_q;
  logic feed_valid;
  logic sbox_enable;

  sbox_tag_t [SBOX_LATENCY-1:0] sbox_tag_q;
  sbox_tag_t sbox_out_tag;
  logic state_write;
  logic sub_write;

  logic linear_valid_q;
  logic linear_final_q;
  block_idx_t linear_block_q;
  logic linear_step;

  logic key_update_q;
  round_t key_update_round_q;
  logic key_update_step;
  logic key_rotate;
  logic key_feed_rotate;

  logic release_derive_q;
  logic release_activate_q;
  logic final_step;

  key256_t [SHARES-1:0] key_q;
  blocks_t [SHARES-1:0] state_q;
  word_t [SHARES-1:0] sub_q;
  byte_t [SHARES-1:0] sbox_in;
  byte_t [SHARES-1:0] sbox_out;
  block_t [SHARES-1:0] linear_out;
  block_t [SHARES-1:0] next_key;
  logic [REFRESH_SLICE_W-1:0] refresh_mask[SHARES];

  blocks_t recombined;
  byte_t [SHARES-1:0] first_key_byte;

  // handshakes
  assign stop = ks_mdu_abort_i || rng_mdu_alarm_i;
  assign mdu_ks_req_ready_o = rst_ni && !busy_q && !stop;
  assign accept = ks_mdu_req_valid_i && mdu_ks_req_ready_o;
  assign advance = busy_q && rng_mdu_valid_i && !stop;
  assign mdu_rng_take_o = advance;
  assign mdu_busy_o = busy_q;

  // job steps, all gated by fresh masks
  assign feed_valid = advance && (phase_q == PHASE_FEED);
  assign sbox_out_tag = sbox_tag_q[SBOX_LATENCY-1];
  assign state_write = advance && sbox_out_tag.valid && !sbox_out_tag.key;
  assign sub_write = advance && sbox_out_tag.valid && sbox_out_tag.key;
  assign linear_step = advance && linear_valid_q;
  assign key_update_step = advance && key_update_q;
  assign final_step = linear_step && linear_final_q && (linear_block_q == last_block_q);
  assign wipe = stop || release_derive_q || release_activate_q;

  // job control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      phase_q <= PHASE_REFRESH;
      op_q <= MDU_OP_ACTIVATE;
      last_block_q <= '0;
      tag_q <= '0;
      refresh_step_q <= '0;
    end else if (stop || final_step) begin
      busy_q <= 1'b0;
    end else if (accept) begin
      busy_q <= 1'b1;
      phase_q <= PHASE_REFRESH;
      op_q <= ks_mdu_req_i.op;
      last_block_q <= ks_mdu_req_i.blocks_m1;
      tag_q <= ks_mdu_req_i.tag;
      refresh_step_q <= '0;
    end else if (advance) begin
      unique case (phase_q)
        PHASE_REFRESH: begin
          refresh_step_q <= refresh_step_q + 1'b1;
          if (refresh_step_q == REFRESH_STEP_W'(REFRESH_STEPS - 1)) begin
            phase_q <= PHASE_FEED;
          end
        end
        PHASE_FEED: begin
          if (!feed_key_q && feed_index_q == LAST_BYTE && feed_block_q == last_block_q
              && feed_round_q == LAST_ROUND) begin
            phase_q <= PHASE_DRAIN;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Feed the state bytes of every block, then the four SubWord bytes that
  // make the next round key. Round 14 needs no new key.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_round_q <= round_t'(1);
      feed_block_q <= '0;
      feed_index_q <= '0;
      feed_key_q   <= 1'b0;
    end else if (accept) begin
      feed_round_q <= round_t'(1);
      feed_block_q <= '0;
      feed_index_q <= '0;
      feed_key_q   <= 1'b0;
    end else if (feed_valid) begin
      if (feed_key_q) begin
        feed_index_q <= feed_index_q + 1'b1;
        if (feed_index_q == LAST_WORD_BYTE) begin
          feed_index_q <= '0;
          feed_key_q   <= 1'b0;
          feed_round_q <= feed_round_q + 1'b1;
        end
      end else begin
        feed_index_q <= feed_index_q + 1'b1;
        if (feed_index_q == LAST_BYTE) begin
          feed_block_q <= feed_block_q + 1'b1;
          if (feed_block_q == last_block_q) begin
            feed_block_q <= '0;
            feed_key_q   <= (feed_round_q != LAST_ROUND);
          end
        end
      end
    end
  end

  // track operands through the S-box
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sbox_tag_q <= '0;
    end else if (stop) begin
      for (int unsigned stage = 0; stage < SBOX_LATENCY; stage++) begin
        sbox_tag_q[stage].valid <= 1'b0;
      end
    end else if (advance) begin
      sbox_tag_q[0] <= '{
          valid: feed_valid,
          key: feed_key_q,
          block: feed_block_q,
          index: feed_index_q,
          round: feed_round_q
      };
      for (int unsigned stage = 1; stage < SBOX_LATENCY; stage++) begin
        sbox_tag_q[stage] <= sbox_tag_q[stage-1];
      end
    end
  end

  // schedule the linear layer and the key update after the last byte
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      linear_valid_q <= 1'b0;
      linear_final_q <= 1'b0;
      linear_block_q <= '0;
      key_update_q <= 1'b0;
      key_update_round_q <= '0;
    end else if (stop) begin
      linear_valid_q <= 1'b0;
      key_update_q   <= 1'b0;
    end else if (advance) begin
      linear_valid_q <= state_write && (sbox_out_tag.index == LAST_BYTE);
      linear_final_q <= (sbox_out_tag.round == LAST_ROUND);
      linear_block_q <= sbox_out_tag.block;
      key_update_q <= sub_write && (sbox_out_tag.index == LAST_WORD_BYTE);
      key_update_round_q <= sbox_out_tag.round + 1'b1;
    end
  end

  // Release the result for one cycle. The unit is idle by then and can take
  // the next job in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_derive_q   <= 1'b0;
      release_activate_q <= 1'b0;
    end else begin
      release_derive_q   <= final_step && !stop && (op_q == MDU_OP_DERIVE);
      release_activate_q <= final_step && !stop && (op_q == MDU_OP_ACTIVATE);
    end
  end

  // pick the S-box operand, rotating the word for even round keys, which
  // odd rounds make
  assign key_feed_rotate = feed_round_q[0];
  assign key_rotate = !key_update_round_q[0];

  // Round 1 adds the first round key on the way into the S-box, so the
  // public blocks are loaded as they are.
  always_comb begin
    for (int unsigned share = 0; share < SHARES; share++) begin
      first_key_byte[share] = key_q[share][255-8*feed_index_q-:8] &
          {8{feed_round_q == round_t'(1)}};
    end
  end

  // Feed zeros outside the feed phase, so that bubbles never carry key shares
  // before their refresh ends.
  always_comb begin
    logic [1:0] word_byte;
    word_byte = feed_index_q[1:0] + 2'(key_feed_rotate);
    for (int unsigned share = 0; share < SHARES; share++) begin
      if (feed_key_q) begin
        sbox_in[share] = key_q[share][31-8*word_byte-:8];
      end else begin
        sbox_in[share] = state_q[share][feed_block_q][127-8*feed_index_q-:8] ^
            first_key_byte[share];
      end
      sbox_in[share] &= {8{phase_q == PHASE_FEED}};
    end
  end

  // Hold the S-box while the key is refreshed, because the refresh takes the
  // same random bits and no byte is in flight then.
  assign sbox_enable = advance && (phase_q != PHASE_REFRESH);

  cie_mdu_sbox u_sbox (
      .clk_i   (clk_i),
      .enable_i(sbox_enable),
      .data_i  (sbox_in),
      .rand_i  (rng_mdu_bits_i[SBOX_RAND_W-1:0]),
      .data_o  (sbox_out)
  );

  // split refresh masks into a sharing of zero
  always_comb begin
    logic [REFRESH_SLICE_W-1:0] last_mask;
    last_mask = '0;
    for (int unsigned share = 0; share + 1 < SHARES; share++) begin
      refresh_mask[share] = rng_mdu_bits_i[REFRESH_SLICE_W*share+:REFRESH_SLICE_W];
      last_mask ^= refresh_mask[share];
    end
    refresh_mask[SHARES-1] = last_mask;
  end

  for (genvar share = 0; share < SHARES; share++) begin : g_share

    // SubWord result
    always_ff @(posedge clk_i) begin
      if (sub_write) begin
        sub_q[share][31-8*sbox_out_tag.index[1:0]-:8] <= sbox_out[share];
      end
    end

    // next round key from the window and SubWord
    always_comb begin
      word_t carry;
      carry = sub_q[share];
      if (share == 0 && key_rotate) begin
        carry[31:24] ^= cie_mdu_pkg::round_constant(key_update_round_q);
      end
      for (int unsigned word = 0; word < 4; word++) begin
        carry ^= key_q[share][255-32*word-:32];
        next_key[share][127-32*word-:32] = carry;
      end
    end

    // key window, refreshed as it is loaded
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        key_q[share] <= '0;
      end else if (accept) begin
        key_q[share] <= ks_mdu_key_shares_i[share];
      end else if (wipe) begin
        key_q[share] <= '0;
      end else if (advance && phase_q == PHASE_REFRESH) begin
        key_q[share][REFRESH_SLICE_W*refresh_step_q+:REFRESH_SLICE_W] <=
            key_q[share][REFRESH_SLICE_W*refresh_step_q+:REFRESH_SLICE_W] ^ refresh_mask[share];
      end else if (key_update_step) begin
        key_q[share] <= {key_q[share][127:0], next_key[share]};
      end
    end

    // ShiftRows, MixColumns except in round 14, AddRoundKey
    always_comb begin
      block_t shifted;
      shifted = cie_mdu_pkg::shift_rows(state_q[share][linear_block_q]);
      if (!linear_final_q) begin
        shifted = cie_mdu_pkg::mix_columns(shifted);
      end
      linear_out[share] = shifted ^ key_q[share][127:0];
    end

    // state of every block, only share 0 takes the public input
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[share] <= '0;
      end else if (accept) begin
        state_q[share] <= (share == 0) ? ks_mdu_req_i.block : '0;
      end else if (wipe) begin
        state_q[share] <= '0;
      end else if (advance) begin
        for (int unsigned block = 0; block < MAX_BLOCKS; block++) begin
          if (linear_step && linear_block_q == block_idx_t'(block)) begin
            state_q[share][block] <= linear_out[share];
          end else if (state_write && sbox_out_tag.block == block_idx_t'(block)) begin
            state_q[share][block][127-8*sbox_out_tag.index-:8] <= sbox_out[share];
          end
        end
      end
    end

  end

  // Gate every share before the recombination so that its XOR tree stays
  // quiet until the final state is released.
  always_comb begin
    recombined = '0;
    for (int unsigned share = 0; share < SHARES; share++) begin
      for (int unsigned block = 0; block < MAX_BLOCKS; block++) begin
        recombined[block] ^= state_q[share][block] & {128{release_derive_q}};
      end
    end
    for (int unsigned block = 0; block < MAX_BLOCKS; block++) begin
      if (block_idx_t'(block) > last_block_q) begin
        recombined[block] = '0;
      end
    end
  end

  // results read zero outside their valid cycle
  always_comb begin
    mdu_pkc_key_o = '{tag: tag_q & {MDU_TAG_W{release_derive_q}}, key: recombined};
    mdu_ks_work_tag_o = tag_q & {MDU_TAG_W{release_activate_q}};
    for (int unsigned share = 0; share < SHARES; share++) begin
      mdu_ks_work_shares_o[share] = {state_q[share][0], state_q[share][1]} &
          {256{release_activate_q}};
    end
  end

  assign mdu_pkc_key_valid_o = release_derive_q;
  assign mdu_ks_work_valid_o = release_activate_q;

endmodule
