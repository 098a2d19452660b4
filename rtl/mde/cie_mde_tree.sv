// Metadata engine tree state

module cie_mde_tree
  import cie_pkg::*;
  import cie_mde_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // initialization by command or by a zeroize of the tree key slot
    input  logic         regs_mde_tree_cmd_i,
    input  logic         ks_zeroize_valid_i,
    input  slot_t        ks_zeroize_slot_i,
    input  logic         quiet_i,
    output logic         rng_epoch_req_o,
    input  logic         rng_epoch_valid_i,
    input  logic  [95:0] rng_epoch_i,

    // sticky failure and root slot writes
    input logic      tree_fail_i,
    input logic      root_write_i,
    input tree_gen_t root_generation_i,
    input slot_idx_t root_slot_i,
    input node_tag_t root_tag_i,

    // state, each from a flop of its own
    output logic             ready_o,
    output logic             failed_o,
    output logic             open_o,
    output logic             busy_o,
    output logic             drop_o,
    output logic      [95:0] epoch_o,
    output tree_gen_t        generation_o,
    output node_tag_t        root_o      [TREE_ARITY]
);

  init_state_e        init_state_q;
  init_state_e        init_state_d;
  logic               init_start;
  logic               open_d;
  logic               ready_q;
  logic               failed_q;
  logic               open_q;
  logic               busy_q;
  logic               drop_q;
  logic               epoch_req_q;
  logic        [95:0] epoch_q;
  tree_gen_t          generation_q;
  logic               root_take;
  node_tag_t          root_q       [TREE_ARITY];

  assign init_start = init_state_q == INIT_IDLE
      && (regs_mde_tree_cmd_i || (ks_zeroize_valid_i && ks_zeroize_slot_i == slot_t'(KEY_IDS)));

  // A root write of a chain that started before the last initialization is
  // dropped, as is any root write while one runs.
  assign root_take = init_state_q == INIT_IDLE && root_write_i && root_generation_i == generation_q;

  // drain, drop the cached metadata, then take a new epoch
  always_comb begin
    init_state_d = init_state_q;
    unique case (init_state_q)
      INIT_IDLE: begin
        if (init_start) begin
          init_state_d = INIT_DRAIN;
        end
      end
      INIT_DRAIN: begin
        if (quiet_i) begin
          init_state_d = INIT_DROP;
        end
      end
      INIT_DROP: init_state_d = INIT_EPOCH;
      INIT_EPOCH: begin
        if (rng_epoch_valid_i) begin
          init_state_d = INIT_IDLE;
        end
      end
      default:   init_state_d = INIT_IDLE;
    endcase
  end

  // The tree state fans out to the tracker, the page-key cache and the
  // metadata cache, so each decode is taken from a flop of its own.
  assign open_d = (init_state_q == INIT_IDLE && ready_q && !failed_q && !init_start && !tree_fail_i)
      || (init_state_q == INIT_EPOCH && rng_epoch_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_state_q <= INIT_IDLE;
      busy_q <= 1'b0;
      drop_q <= 1'b0;
      epoch_req_q <= 1'b0;
      open_q <= 1'b0;
      ready_q <= 1'b0;
      failed_q <= 1'b0;
      epoch_q <= '0;
      generation_q <= '0;
      for (int unsigned s = 0; s < TREE_ARITY; s++) begin
        root_q[s] <= '0;
      end
    end else begin
      init_state_q <= init_state_d;
      busy_q <= init_state_d != INIT_IDLE;
      drop_q <= init_state_d == INIT_DROP;
      epoch_req_q <= init_state_d == INIT_EPOCH;
      open_q <= open_d;
      if (init_start) begin
        ready_q <= 1'b0;
        generation_q <= generation_q + 1'b1;
      end
      if (init_state_q == INIT_EPOCH && rng_epoch_valid_i) begin
        epoch_q  <= rng_epoch_i;
        ready_q  <= 1'b1;
        failed_q <= 1'b0;
        for (int unsigned s = 0; s < TREE_ARITY; s++) begin
          root_q[s] <= '0;
        end
      end
      if (init_state_q == INIT_IDLE && tree_fail_i) begin
        failed_q <= 1'b1;
      end
      if (root_take) begin
        root_q[root_slot_i] <= root_tag_i;
      end
    end
  end

  assign ready_o = ready_q;
  assign failed_o = failed_q;
  assign open_o = open_q;
  assign busy_o = busy_q;
  assign drop_o = drop_q;
  assign epoch_o = epoch_q;
  assign generation_o = generation_q;
  assign rng_epoch_req_o = epoch_req_q;
  assign root_o = root_q;

endmodule
