// Counter block and node tagger

module cie_pkc_tagger
  import cie_pkg::*;
  import cie_pkc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // requests and answers in request order
    input  logic             mde_tag_req_valid_i,
    output logic             tag_mde_req_ready_o,
    input  meta_tag_req_t    mde_tag_req_i,
    output logic             tag_mde_answer_valid_o,
    output meta_tag_answer_t tag_mde_answer_o,

    // tree-derived key lookups and their pins
    output logic        tag_pkc_lookup_valid_o,
    input  logic        pkc_tag_lookup_ready_i,
    output tag_lookup_t tag_pkc_lookup_o,
    input  logic        pkc_tag_answer_valid_i,
    input  tag_slot_t   pkc_tag_answer_slot_i,
    input  pkc_status_e pkc_tag_answer_status_i,
    input  pkc_idx_t    pkc_tag_answer_entry_i,
    output logic        tag_pkc_release_valid_o,
    output pkc_idx_t    tag_pkc_release_entry_o,

    // bank reads in cycles the tracker leaves free, data one cycle after the grant
    output logic          tag_pkc_key_read_valid_o,
    input  logic          pkc_tag_key_read_ready_i,
    output logic          tag_pkc_power_read_valid_o,
    input  logic          pkc_tag_power_read_ready_i,
    output pkc_idx_t      tag_pkc_read_entry_o,
    input  key256_t       pkc_tag_key_i,
    input  ctr_data_key_t pkc_tag_powers_i,

    // E_K(J0) on the AES side lane
    output logic      tag_side_valid_o,
    input  logic      side_tag_ready_i,
    output key256_t   tag_side_key_o,
    output block_t    tag_side_data_o,
    output tag_slot_t tag_side_slot_o,
    input  logic      side_tag_valid_i,
    input  tag_slot_t side_tag_slot_i,
    input  block_t    side_tag_data_i,

    // GHASH of the content on the side port
    output logic       tag_ghash_valid_o,
    input  logic       ghash_tag_ready_i,
    output ghash_req_t tag_ghash_req_o,
    output tag_slot_t  tag_ghash_slot_o,
    input  logic       ghash_tag_valid_i,
    input  tag_slot_t  ghash_tag_slot_i,
    input  block_t     ghash_tag_hash_i
);

  localparam int unsigned LINE_BLOCKS = 4;
  localparam int unsigned OPS = LINE_BLOCKS / GHASH_MULTS;
  localparam int unsigned OP_W = (OPS > 1) ? $clog2(OPS) : 1;
  localparam int unsigned TAG_BYTES = NODE_TAG_W / 8;
  localparam logic [NODE_TAG_W-1:0] ZERO_TAG_VALUE = NODE_TAG_W'(1);

  typedef logic [OP_W-1:0] op_idx_t;
  typedef logic [TAG_SLOTS-1:0] slot_vec_t;

  typedef enum logic [2:0] {
    TAG_FREE   = 3'd0,
    TAG_LOOKUP = 3'd1,
    TAG_WAIT   = 3'd2,
    TAG_READ   = 3'd3,
    TAG_LOAD   = 3'd4,
    TAG_HASH   = 3'd5,
    TAG_DONE   = 3'd6
  } tag_state_e;

  if (OPS * GHASH_MULTS != LINE_BLOCKS) begin : gen_mults_check
    $error("GHASH_MULTS must divide the four blocks of a line");
  end
  if (2 ** TAG_SLOT_W != TAG_SLOTS) begin : gen_slots_check
    $error("TAG_SLOTS must be a power of two for the request ring");
  end

  // block j of a line, line byte i in bits 8i + 7 to 8i, block byte 0 on top
  function automatic block_t content_block(logic [LINE_W-1:0] content, int unsigned index);
    block_t block;
    for (int unsigned b = 0; b < 16; b++) begin
      block[127-8*b-:8] = content[8*(16*index+b)+:8];
    end
    return block;
  endfunction

  // J0 of a counter block or a node, 32-bit counter one
  function automatic block_t first_counter(meta_kind_e kind, logic [15:0] nonce);
    if (kind == META_NODE) begin
      return {8'h03, 1'b0, nonce[6:0], 80'h0, 32'h1};
    end
    return {8'h02, nonce, 72'h0, 32'h1};
  endfunction

  // lowest set bit of a slot vector
  function automatic tag_slot_t first_slot(slot_vec_t vector);
    tag_slot_t index = '0;
    for (int i = TAG_SLOTS - 1; i >= 0; i--) begin
      if (vector[i]) begin
        index = tag_slot_t'(i);
      end
    end
    return index;
  endfunction

  // slot state
  tag_state_e                        state_q           [TAG_SLOTS];
  meta_tag_req_t                     req_q             [TAG_SLOTS];
  pkc_idx_t                          entry_q           [TAG_SLOTS];
  slot_vec_t                         no_key_q;
  key256_t                           key_q             [TAG_SLOTS];
  ctr_data_key_t                     powers_q          [TAG_SLOTS];
  slot_vec_t                         side_need_q;
  slot_vec_t                         side_done_q;
  block_t                            first_block_q     [TAG_SLOTS];
  slot_vec_t                         ghash_need_q;
  slot_vec_t                         ghash_done_q;
  op_idx_t                           op_q              [TAG_SLOTS];
  block_t                            hash_q            [TAG_SLOTS];
  tag_slot_t                         head_q;
  tag_slot_t                         tail_q;

  // requests for the shared ports
  slot_vec_t                         lookup_vec;
  slot_vec_t                         read_vec;
  slot_vec_t                         side_vec;
  slot_vec_t                         ghash_vec;
  tag_slot_t                         lookup_pick;
  tag_slot_t                         read_pick;
  tag_slot_t                         side_pick;
  tag_slot_t                         ghash_pick;
  logic                              accept;
  logic                              lookup_grant;
  logic                              key_grant;
  logic                              power_grant;
  logic                              read_finish;
  slot_vec_t                         key_asked_q;
  slot_vec_t                         power_asked_q;
  logic                              key_load_q;
  logic                              power_load_q;
  tag_slot_t                         load_slot_q;
  logic                              side_grant;
  logic                              ghash_grant;
  logic                              answer_take;
  logic                              ghash_wait_q;
  tag_slot_t                         ghash_wait_slot_q;

  // answer
  block_t                            full_tag;
  logic             [NODE_TAG_W-1:0] tag_value;
  logic                              answer_valid_q;
  meta_tag_answer_t                  answer_q;

  always_comb begin
    for (int unsigned s = 0; s < TAG_SLOTS; s++) begin
      lookup_vec[s] = state_q[s] == TAG_LOOKUP;
      read_vec[s]   = state_q[s] == TAG_READ;
      side_vec[s]   = state_q[s] == TAG_HASH && side_need_q[s];
      ghash_vec[s]  = state_q[s] == TAG_HASH && ghash_need_q[s];
    end
  end

  assign lookup_pick = first_slot(lookup_vec);
  assign read_pick = first_slot(read_vec);
  assign side_pick = first_slot(side_vec);
  assign ghash_pick = ghash_wait_q ? ghash_wait_slot_q : first_slot(ghash_vec);

  // take requests into the ring
  assign tag_mde_req_ready_o = state_q[tail_q] == TAG_FREE;
  assign accept = mde_tag_req_valid_i && tag_mde_req_ready_o;

  // look up the key
  assign tag_pkc_lookup_valid_o = |lookup_vec;
  assign tag_pkc_lookup_o = '{
          slot: lookup_pick,
          chain: req_q[lookup_pick].chain,
          kind: req_q[lookup_pick].kind,
          object: req_q[lookup_pick].object,
          epoch: req_q[lookup_pick].epoch
      };
  assign lookup_grant = tag_pkc_lookup_valid_o && pkc_tag_lookup_ready_i;

  // Read K and the powers of one slot at a time, each bank when the tracker
  // leaves it free, then give the pin back.
  assign tag_pkc_read_entry_o = entry_q[read_pick];
  assign tag_pkc_key_read_valid_o = |read_vec && !key_asked_q[read_pick];
  assign tag_pkc_power_read_valid_o = |read_vec && !power_asked_q[read_pick];
  assign key_grant = tag_pkc_key_read_valid_o && pkc_tag_key_read_ready_i;
  assign power_grant = tag_pkc_power_read_valid_o && pkc_tag_power_read_ready_i;
  assign read_finish = |read_vec && (key_asked_q[read_pick] || key_grant)
      && (power_asked_q[read_pick] || power_grant);
  assign tag_pkc_release_valid_o = read_finish;
  assign tag_pkc_release_entry_o = entry_q[read_pick];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_asked_q <= '0;
      power_asked_q <= '0;
      key_load_q <= 1'b0;
      power_load_q <= 1'b0;
      load_slot_q <= '0;
    end else begin
      key_load_q   <= key_grant;
      power_load_q <= power_grant;
      if (|read_vec) begin
        load_slot_q <= read_pick;
      end
      for (int unsigned s = 0; s < TAG_SLOTS; s++) begin
        if (state_q[s] != TAG_READ) begin
          key_asked_q[s]   <= 1'b0;
          power_asked_q[s] <= 1'b0;
        end else if (read_pick == tag_slot_t'(s)) begin
          key_asked_q[s]   <= key_asked_q[s] || key_grant;
          power_asked_q[s] <= power_asked_q[s] || power_grant;
        end
      end
    end
  end

  // E_K(J0)
  assign tag_side_valid_o = |side_vec;
  assign tag_side_key_o = key_q[side_pick];
  assign tag_side_data_o = first_counter(req_q[side_pick].kind, req_q[side_pick].nonce);
  assign tag_side_slot_o = side_pick;
  assign side_grant = tag_side_valid_o && side_tag_ready_i;

  // Hash the content, GHASH_MULTS blocks per op. The first op adds L*H and
  // each later one the previous partial sum.
  assign tag_ghash_valid_o = |ghash_vec;
  assign tag_ghash_slot_o = ghash_pick;
  assign ghash_grant = tag_ghash_valid_o && ghash_tag_ready_i;

  // hold a refused op, the GHASH unit wants it unchanged
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghash_wait_q <= 1'b0;
      ghash_wait_slot_q <= '0;
    end else begin
      ghash_wait_q <= tag_ghash_valid_o && !ghash_tag_ready_i;
      if (tag_ghash_valid_o) begin
        ghash_wait_slot_q <= ghash_pick;
      end
    end
  end

  always_comb begin
    int unsigned index;
    tag_ghash_req_o = '0;
    for (int unsigned m = 0; m < GHASH_MULTS; m++) begin
      index = int'(op_q[ghash_pick]) * GHASH_MULTS + m;
      tag_ghash_req_o.pair[m].block = content_block(req_q[ghash_pick].content, index);
      tag_ghash_req_o.pair[m].power = powers_q[ghash_pick].power[index];
    end
    tag_ghash_req_o.addend = op_q[ghash_pick] == '0 ? powers_q[ghash_pick].length_product
                                                    : hash_q[ghash_pick];
  end

  // slot state and results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      no_key_q <= '0;
      side_need_q <= '0;
      side_done_q <= '0;
      ghash_need_q <= '0;
      ghash_done_q <= '0;
      for (int unsigned s = 0; s < TAG_SLOTS; s++) begin
        state_q[s] <= TAG_FREE;
        entry_q[s] <= '0;
        op_q[s] <= '0;
      end
    end else begin
      if (accept) begin
        tail_q <= tail_q + 1'b1;
      end
      if (answer_take) begin
        head_q <= head_q + 1'b1;
      end
      for (int unsigned s = 0; s < TAG_SLOTS; s++) begin
        unique case (state_q[s])
          TAG_FREE: begin
            if (accept && tail_q == tag_slot_t'(s)) begin
              state_q[s]  <= TAG_LOOKUP;
              no_key_q[s] <= 1'b0;
            end
          end
          TAG_LOOKUP: begin
            if (lookup_grant && lookup_pick == tag_slot_t'(s)) begin
              state_q[s] <= TAG_WAIT;
            end
          end
          // Any answer but READY becomes a no_key tag. The cache gives one
          // only when the tree key slot is not loaded or lost its W_C to a
          // zeroize or a tree initialization, or when the key-wait limit
          // passed during a health alarm.
          TAG_WAIT: begin
            if (pkc_tag_answer_valid_i && pkc_tag_answer_slot_i == tag_slot_t'(s)) begin
              entry_q[s] <= pkc_tag_answer_entry_i;
              if (pkc_tag_answer_status_i == PKC_READY) begin
                state_q[s] <= TAG_READ;
              end else begin
                state_q[s]  <= TAG_DONE;
                no_key_q[s] <= 1'b1;
              end
            end
          end
          TAG_READ: begin
            if (read_finish && read_pick == tag_slot_t'(s)) begin
              state_q[s] <= TAG_LOAD;
            end
          end
          TAG_LOAD: begin
            state_q[s] <= TAG_HASH;
            side_need_q[s] <= 1'b1;
            side_done_q[s] <= 1'b0;
            ghash_need_q[s] <= 1'b1;
            ghash_done_q[s] <= 1'b0;
            op_q[s] <= '0;
          end
          TAG_HASH: begin
            if (side_grant && side_pick == tag_slot_t'(s)) begin
              side_need_q[s] <= 1'b0;
            end
            if (side_tag_valid_i && side_tag_slot_i == tag_slot_t'(s)) begin
              side_done_q[s] <= 1'b1;
            end
            if (ghash_grant && ghash_pick == tag_slot_t'(s)) begin
              ghash_need_q[s] <= 1'b0;
            end
            if (ghash_tag_valid_i && ghash_tag_slot_i == tag_slot_t'(s)) begin
              op_q[s] <= op_q[s] + 1'b1;
              if (int'(op_q[s]) == OPS - 1) begin
                ghash_done_q[s] <= 1'b1;
              end else begin
                ghash_need_q[s] <= 1'b1;
              end
            end
            if (side_done_q[s] && ghash_done_q[s]) begin
              state_q[s] <= TAG_DONE;
            end
          end
          TAG_DONE: begin
            if (answer_take && head_q == tag_slot_t'(s)) begin
              state_q[s] <= TAG_FREE;
            end
          end
          default: begin
            state_q[s] <= TAG_FREE;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < TAG_SLOTS; s++) begin
      if (accept && tail_q == tag_slot_t'(s)) begin
        req_q[s] <= mde_tag_req_i;
      end
      if (key_load_q && load_slot_q == tag_slot_t'(s)) begin
        key_q[s] <= pkc_tag_key_i;
      end
      if (power_load_q && load_slot_q == tag_slot_t'(s)) begin
        powers_q[s] <= pkc_tag_powers_i;
      end
      if (side_tag_valid_i && side_tag_slot_i == tag_slot_t'(s)) begin
        first_block_q[s] <= side_tag_data_i;
      end
      if (ghash_tag_valid_i && ghash_tag_slot_i == tag_slot_t'(s)) begin
        hash_q[s] <= ghash_tag_hash_i;
      end
    end
  end

  // Truncate to the first seven bytes, tag byte 0 in bits 7:0 as it is stored
  // in a node, and store an all-zero tag as one.
  assign full_tag = first_block_q[head_q] ^ hash_q[head_q];

  always_comb begin
    for (int unsigned b = 0; b < TAG_BYTES; b++) begin
      tag_value[8*b+:8] = full_tag[127-8*b-:8];
    end
    if (tag_value == '0) begin
      tag_value = ZERO_TAG_VALUE;
    end
  end

  // answer the oldest request
  assign answer_take = state_q[head_q] == TAG_DONE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= 1'b0;
      answer_q <= '0;
    end else begin
      answer_valid_q <= answer_take;
      if (answer_take) begin
        answer_q.op <= req_q[head_q].op;
        answer_q.no_key <= no_key_q[head_q];
        answer_q.value <= no_key_q[head_q] ? '0 : tag_value;
      end
    end
  end

  assign tag_mde_answer_valid_o = answer_valid_q;
  assign tag_mde_answer_o = answer_q;

endmodule
