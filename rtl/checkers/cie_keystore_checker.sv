// Key store checker

// verilator lint_off SYNCASYNCNET
// The checker samples the reset synchronously to disable its properties.

module cie_keystore_checker
  import cie_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         regs_ks_cmd_valid_i,
    input logic                         mde_ks_tree_init_i,
    input logic           [       95:0] mde_ks_epoch_i,
    input logic                         flt_ks_lock_valid_i,
    input key_id_t                      flt_ks_lock_key_id_i,
    // verilator lint_off UNUSEDSIGNAL
    // The slot of the last LOAD needs no property of its own.
    input ks_status_t                   ks_regs_status_o,
    // verilator lint_on UNUSEDSIGNAL
    input logic                         ks_regs_load_done_o,
    input logic                         kst_rng_take_o,
    input logic                         rng_kst_valid_i,
    input logic                         ks_mdu_req_valid_o,
    input logic                         mdu_ks_req_ready_i,
    input mdu_op_e                      ks_mdu_req_op_i,
    input slot_t                        ks_mdu_req_slot_i,
    input block_t         [        1:0] ks_mdu_req_block_i,
    input key256_t        [ SHARES-1:0] ks_mdu_key_shares_o,
    input logic                         ks_mdu_abort_o,
    input logic                         mdu_ks_work_valid_i,
    input logic                         pkc_ks_derive_valid_i,
    input logic                         ks_pkc_derive_ready_o,
    input ks_derive_req_t               pkc_ks_derive_i,
    input gen_t           [  SLOTS-1:0] ks_pkc_gen_o,
    input logic           [KEY_IDS-1:0] ks_pkc_xts_valid_o,
    input logic           [  SLOTS-1:0] pkc_ks_slot_pinned_i,
    input logic                         ks_zeroize_valid_o,
    input slot_t                        ks_zeroize_slot_o
);

  // Simulation starts flops at random values and an asynchronous reset held from
  // time zero takes effect only at the first edge, so reset checks start one edge in.
  bit reset_held_q = 1'b0;

  logic accept;
  logic job_open_q;
  slot_t job_slot_q;
  logic [SLOTS-1:0] busy;
  logic [KEY_IDS-1:0] lock_seen_q;
  logic lock_broadcast;
  logic cmd_valid_q;
  key_id_t zeroize_key;

  always @(posedge clk_i) begin
    reset_held_q <= !rst_ni;
  end

  assign accept = ks_mdu_req_valid_o && mdu_ks_req_ready_i;
  assign busy   = {ks_regs_status_o.tree_key_busy, ks_regs_status_o.key_busy};

  // follow the job from acceptance until the unit is ready again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q <= 1'b0;
      job_slot_q <= '0;
    end else if (accept) begin
      job_open_q <= 1'b1;
      job_slot_q <= (ks_mdu_req_op_i == MDU_OP_ACTIVATE) ? ks_mdu_req_slot_i : pkc_ks_derive_i.slot;
    end else if (mdu_ks_req_ready_i) begin
      job_open_q <= 1'b0;
    end
  end

  // A lock is broadcast in a cycle that follows no key command.
  assign lock_broadcast = ks_zeroize_valid_o && !cmd_valid_q;
  assign zeroize_key = key_id_t'(ks_zeroize_slot_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
    end else begin
      cmd_valid_q <= regs_ks_cmd_valid_i;
    end
  end

  // follow lock requests until their zeroize is broadcast
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_seen_q <= '0;
    end else begin
      for (int key = 0; key < KEY_IDS; key++) begin
        if (flt_ks_lock_valid_i && (flt_ks_lock_key_id_i == key_id_t'(key))) begin
          lock_seen_q[key] <= 1'b1;
        end else if (lock_broadcast && (ks_zeroize_slot_o == slot_t'(key))) begin
          lock_seen_q[key] <= 1'b0;
        end
      end
    end
  end

  // no request, take or broadcast in reset
  assert property (@(posedge clk_i) !rst_ni && reset_held_q |->
      !ks_mdu_req_valid_o && !ks_pkc_derive_ready_o && !ks_zeroize_valid_o && !ks_mdu_abort_o
      && !ks_regs_load_done_o);

  // generations held at zero and no tree initialization in reset
  assert property (@(posedge clk_i) !rst_ni && reset_held_q |->
      ks_pkc_gen_o == '0 && !mde_ks_tree_init_i);

  // a zeroize names a slot that exists
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ks_zeroize_valid_o |-> ks_zeroize_slot_o < slot_t'(SLOTS));

  // no request while a job runs
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_open_q |-> !ks_mdu_req_valid_o);

  // activation results only for a job that was accepted
  assert property (@(posedge clk_i) disable iff (!rst_ni) mdu_ks_work_valid_i |-> job_open_q);

  // shares stay quiet without a request
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ks_mdu_req_valid_o |-> ks_mdu_key_shares_o == '0);

  // fresh bits taken only when offered
  assert property (@(posedge clk_i) disable iff (!rst_ni) kst_rng_take_o |-> rng_kst_valid_i);

  // abort only for the running job's slot with its zeroize, or on a tree initialization
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ks_mdu_abort_o |-> job_open_q
        && ((ks_zeroize_valid_o && (job_slot_q == ks_zeroize_slot_o)) || $past(
      mde_ks_tree_init_i
  )));

  // zeroize broadcast lasts exactly one cycle and follows a command
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ks_zeroize_valid_o |=> !ks_zeroize_valid_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) ks_zeroize_valid_o |-> $past(
      regs_ks_cmd_valid_i
  ) || ((ks_zeroize_slot_o < slot_t'(KEY_IDS)) && lock_seen_q[zeroize_key]));

  // a lock zeroizes its key ID and sets its lock flag
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lock_broadcast |-> (ks_zeroize_slot_o < slot_t'(KEY_IDS))
        && ks_regs_status_o.key_locked[zeroize_key]);

  // the flag clears only by a zeroize command of its key ID
  for (genvar key = 0; key < KEY_IDS; key++) begin : g_lock
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        ks_regs_status_o.key_locked[key]
    ) && !ks_regs_status_o.key_locked[key] |-> ks_zeroize_valid_o && !lock_broadcast &&
        (ks_zeroize_slot_o == slot_t'(key)));

    // Key commands take at least two APB cycles, so a lock waits a few cycles at most.
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
        lock_seen_q[key]
    ) |-> ##[1:4*KEY_IDS] !lock_seen_q[key]);
  end

  // a tree initialization ends every counter-mode key and a running LOAD
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      mde_ks_tree_init_i
  ) && !$past(
      regs_ks_cmd_valid_i
  ) |-> (ks_regs_status_o.key_ctr_valid == '0) && !ks_regs_status_o.tree_key_valid &&
      !ks_regs_status_o.load_busy);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mde_ks_tree_init_i && ks_regs_status_o.load_busy |=> ks_regs_load_done_o
        && ks_regs_status_o.load_aborted);

  // counter-mode activations carry the tree epoch
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ks_mdu_req_valid_o && (ks_mdu_req_op_i == MDU_OP_ACTIVATE)
        && (ks_mdu_req_block_i[0][127:120] == 8'h01) |->
      (ks_mdu_req_block_i[0][95:0] == mde_ks_epoch_i)
          && (ks_mdu_req_block_i[1][95:0] == mde_ks_epoch_i));

  // a zeroized slot has the busy bit set
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ks_zeroize_valid_o |-> busy[ks_zeroize_slot_o]);

  // a LOAD ends with its done pulse
  assert property (@(posedge clk_i) disable iff (!rst_ni) ks_regs_status_o.load_busy && !$past(
      ks_regs_status_o.load_busy
  ) |-> $past(
      regs_ks_cmd_valid_i
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      ks_regs_status_o.load_busy
  ) && !ks_regs_status_o.load_busy |-> ks_regs_load_done_o);

  // derivation requests are held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pkc_ks_derive_valid_i && !ks_pkc_derive_ready_o |=> pkc_ks_derive_valid_i
        && $stable(
      pkc_ks_derive_i
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ks_pkc_derive_ready_o |-> pkc_ks_derive_valid_i);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic zeroize_hit;

    assign zeroize_hit = ks_zeroize_valid_o && (ks_zeroize_slot_o == slot_t'(slot));

    // generation advances by one on every zeroize and tree initialization, never otherwise
    assert property (@(posedge clk_i) disable iff (!rst_ni) zeroize_hit || $past(
        mde_ks_tree_init_i
    ) |-> ks_pkc_gen_o[slot] == gen_t'($past(
        ks_pkc_gen_o[slot]
    ) + 1'b1));

    assert property (@(posedge clk_i) disable iff (!rst_ni) !zeroize_hit && !$past(
        mde_ks_tree_init_i
    ) |-> $stable(
        ks_pkc_gen_o[slot]
    ));

    // busy holds while the cache still pins an older generation
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy[slot] && pkc_ks_slot_pinned_i[slot] |=> busy[slot]);

    // valid bits clear on zeroize
    if (slot < KEY_IDS) begin : g_data
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        zeroize_hit |-> !ks_pkc_xts_valid_o[slot] && !ks_regs_status_o.key_valid[slot]
            && !ks_regs_status_o.key_ctr_valid[slot]);

      // XTS working keys survive a tree initialization
      assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
          mde_ks_tree_init_i
      ) && !zeroize_hit |-> $stable(
          ks_pkc_xts_valid_o[slot]
      ));
    end else begin : g_tree
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        zeroize_hit |-> !ks_regs_status_o.tree_key_valid);
    end
  end

endmodule

bind cie_keystore cie_keystore_checker u_keystore_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .regs_ks_cmd_valid_i  (regs_ks_cmd_valid_i),
    .mde_ks_tree_init_i   (mde_ks_tree_init_i),
    .mde_ks_epoch_i       (mde_ks_epoch_i),
    .flt_ks_lock_valid_i  (flt_ks_lock_valid_i),
    .flt_ks_lock_key_id_i (flt_ks_lock_key_id_i),
    .ks_regs_status_o     (ks_regs_status_o),
    .ks_regs_load_done_o  (ks_regs_load_done_o),
    .kst_rng_take_o       (kst_rng_take_o),
    .rng_kst_valid_i      (rng_kst_valid_i),
    .ks_mdu_req_valid_o   (ks_mdu_req_valid_o),
    .mdu_ks_req_ready_i   (mdu_ks_req_ready_i),
    .ks_mdu_req_op_i      (ks_mdu_req_o.op),
    .ks_mdu_req_slot_i    (ks_mdu_req_o.tag[SLOT_W-1:0]),
    .ks_mdu_req_block_i   (ks_mdu_req_o.block[1:0]),
    .ks_mdu_key_shares_o  (ks_mdu_key_shares_o),
    .ks_mdu_abort_o       (ks_mdu_abort_o),
    .mdu_ks_work_valid_i  (mdu_ks_work_valid_i),
    .pkc_ks_derive_valid_i(pkc_ks_derive_valid_i),
    .ks_pkc_derive_ready_o(ks_pkc_derive_ready_o),
    .pkc_ks_derive_i      (pkc_ks_derive_i),
    .ks_pkc_gen_o         (ks_pkc_gen_o),
    .ks_pkc_xts_valid_o   (ks_pkc_xts_valid_o),
    .pkc_ks_slot_pinned_i (pkc_ks_slot_pinned_i),
    .ks_zeroize_valid_o   (ks_zeroize_valid_o),
    .ks_zeroize_slot_o    (ks_zeroize_slot_o)
);
