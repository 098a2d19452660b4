// Key store

module cie_keystore
  import cie_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // share words and commands from the register file
    input  logic              regs_ks_share_we_i,
    input  logic       [ 3:0] regs_ks_share_word_i,
    input  logic       [31:0] regs_ks_share_data_i,
    input  logic              regs_ks_cmd_valid_i,
    input  key_cmd_t          regs_ks_cmd_i,
    output ks_status_t        ks_regs_status_o,
    output logic              ks_regs_load_done_o,

    // tree state and control from the metadata engine
    input logic        tree_ks_ready_i,
    input logic        mde_ks_tree_init_i,
    input logic [95:0] mde_ks_epoch_i,

    // key ID locks from the fault log
    input logic    flt_ks_lock_valid_i,
    input key_id_t flt_ks_lock_key_id_i,

    // fresh bits for share refresh
    input  logic [RAND_W-1:0] rng_kst_bits_i,
    input  logic              rng_kst_valid_i,
    output logic              kst_rng_take_o,

    // masked derivation unit
    output logic                     ks_mdu_req_valid_o,
    input  logic                     mdu_ks_req_ready_i,
    output mdu_req_t                 ks_mdu_req_o,
    output key256_t  [   SHARES-1:0] ks_mdu_key_shares_o,
    output logic                     ks_mdu_abort_o,
    input  logic                     mdu_ks_work_valid_i,
    input  key256_t  [   SHARES-1:0] mdu_ks_work_shares_i,
    input  logic     [MDU_TAG_W-1:0] mdu_ks_work_tag_i,

    // derivations for the page-key cache
    input  logic                         pkc_ks_derive_valid_i,
    output logic                         ks_pkc_derive_ready_o,
    input  ks_derive_req_t               pkc_ks_derive_i,
    output gen_t           [  SLOTS-1:0] ks_pkc_gen_o,
    output logic           [KEY_IDS-1:0] ks_pkc_xts_valid_o,
    input  logic           [  SLOTS-1:0] pkc_ks_slot_pinned_i,

    // zeroize broadcast
    output logic  ks_zeroize_valid_o,
    output slot_t ks_zeroize_slot_o
);

  localparam int unsigned ENTRIES = 2 * SLOTS;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned KEY_W = 256;
  localparam int unsigned LOADED_SHARES = 2;
  localparam slot_t TREE_SLOT = slot_t'(KEY_IDS);

  typedef enum logic [1:0] {
    LOAD_IDLE  = 2'd0,
    LOAD_ISSUE = 2'd1,
    LOAD_WAIT  = 2'd2
  } load_state_e;

  // activation tag, the generation makes a late result stale
  typedef struct packed {
    logic  ctr;
    gen_t  gen;
    slot_t slot;
  } work_tag_t;

  localparam int unsigned WORK_TAG_W = $bits(work_tag_t);

  if (WORK_TAG_W > MDU_TAG_W) begin : g_tag_check
    $error("activation tag needs %0d bits, MDU_TAG_W is %0d", WORK_TAG_W, MDU_TAG_W);
  end
  if (ENTRY_W != SLOT_W + 1) begin : g_entry_check
    $error("share RAM entry is {slot, ctr}, ENTRY_W %0d must be SLOT_W + 1", ENTRY_W);
  end

  function automatic block_t activation_block(logic ctr, logic index, logic [95:0] epoch);
    if (ctr) begin
      return {8'h01, 7'b0, index, 16'h0, epoch};
    end
    return {8'h02, 7'b0, index, 112'h0};
  endfunction

  // share registers and the key of the running LOAD
  key256_t [LOADED_SHARES-1:0] share_q;
  key256_t [LOADED_SHARES-1:0] load_key_q;

  // slot state
  logic [SLOTS-1:0] key_valid_q;
  logic [SLOTS-1:0] ctr_valid_q;
  logic [SLOTS-1:0] busy_q;
  gen_t [SLOTS-1:0] gen_q;

  // key ID locks
  logic [KEY_IDS-1:0] lock_pending_q;
  logic [KEY_IDS-1:0] locked_q;

  // zeroize broadcast and its settle stage
  logic zeroize_valid_q;
  slot_t zeroize_slot_q;
  logic settle_valid_q;
  slot_t settle_slot_q;

  // LOAD
  load_state_e load_state_q;
  slot_t load_slot_q;
  logic load_ctr_q;
  logic load_need_ctr_q;
  logic load_aborted_q;
  logic load_done_q;

  // masked unit request and the job behind it
  logic pending_q;
  logic pending_activate_q;
  slot_t pending_slot_q;
  logic read_wait_q;
  logic job_active_q;
  slot_t job_slot_q;
  logic abort_q;

  logic cmd_load;
  logic tree_load_refused;
  logic cmd_zeroize;
  slot_t cmd_slot;
  logic cmd_wipe;
  logic lock_apply;
  key_id_t lock_key;
  logic zeroize_now;
  slot_t zeroize_slot;
  logic withdraw_late;
  logic load_abort;
  logic load_running;

  logic issue_open;
  logic load_issue;
  logic derive_try;
  logic derive_fresh;
  logic derive_read;
  logic derive_issue;
  logic derive_drop;
  logic derive_ready_q;
  ks_derive_req_t derive;
  logic accept;
  logic withdraw;
  logic job_active_d;
  slot_t job_slot_d;

  work_tag_t load_tag;
  logic work_hit;
  logic load_next_ctr;
  logic load_finish;
  logic load_dropped;

  logic read_grant;
  key256_t [SHARES-1:0] read_shares;
  logic [ENTRIES-1:0] entry_live;
  mdu_req_t activation_req;

  // decode commands
  assign cmd_slot = regs_ks_cmd_i.slot;
  // A LOAD into the tree key slot while it holds a key is refused, because it
  // would change every node key within one tree epoch.
  assign tree_load_refused = (cmd_slot == TREE_SLOT) && ctr_valid_q[TREE_SLOT];
  assign cmd_load = regs_ks_cmd_valid_i && (regs_ks_cmd_i.op == KEY_CMD_LOAD) && !tree_load_refused;
  assign cmd_zeroize = regs_ks_cmd_valid_i && (regs_ks_cmd_i.op == KEY_CMD_ZEROIZE);
  assign load_running = (load_state_q != LOAD_IDLE);

  // A LOAD into a slot that holds a key zeroizes it first.
  assign cmd_wipe = cmd_zeroize || (cmd_load && (key_valid_q[cmd_slot] || ctr_valid_q[cmd_slot]));

  // A lock waits for a cycle without a key command, so one zeroize runs at a
  // time and a LOAD accepted beside the lock is aborted by it.
  assign lock_apply = (lock_pending_q != '0) && !regs_ks_cmd_valid_i;

  always_comb begin
    lock_key = '0;
    for (int key = KEY_IDS - 1; key >= 0; key--) begin
      if (lock_pending_q[key]) begin
        lock_key = key_id_t'(key);
      end
    end
  end

  assign zeroize_now = cmd_wipe || lock_apply;
  assign zeroize_slot = lock_apply ? slot_t'(lock_key) : cmd_slot;
  assign load_abort = load_running
      && ((zeroize_now && (zeroize_slot == load_slot_q)) || mde_ks_tree_init_i);

  // hold lock requests, a command zeroize of the key ID clears its lock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_pending_q <= '0;
      locked_q <= '0;
    end else begin
      for (int key = 0; key < KEY_IDS; key++) begin
        if (flt_ks_lock_valid_i && (flt_ks_lock_key_id_i == key_id_t'(key))) begin
          lock_pending_q[key] <= 1'b1;
        end else if (lock_apply && (lock_key == key_id_t'(key))) begin
          lock_pending_q[key] <= 1'b0;
        end
        if (lock_apply && (lock_key == key_id_t'(key))) begin
          locked_q[key] <= 1'b1;
        end else if (cmd_zeroize && (cmd_slot == slot_t'(key))) begin
          locked_q[key] <= 1'b0;
        end
      end
    end
  end

  // share words, byte 4i of the key in bits 7:0 of word i
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_q <= '0;
    end else if (cmd_load) begin
      share_q <= '0;
    end else if (regs_ks_share_we_i) begin
      share_q[regs_ks_share_word_i[3]][KEY_W-1-32*regs_ks_share_word_i[2:0]-:32] <= {
        regs_ks_share_data_i[7:0],
        regs_ks_share_data_i[15:8],
        regs_ks_share_data_i[23:16],
        regs_ks_share_data_i[31:24]
      };
    end
  end

  // The master key lives only for the activation.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_key_q <= '0;
    end else if (cmd_load) begin
      load_key_q <= share_q;
    end else if (load_finish || load_abort) begin
      load_key_q <= '0;
    end
  end

  // choose the next job while the masked unit is idle, LOAD first
  assign derive = pkc_ks_derive_i;
  assign issue_open = !pending_q && mdu_ks_req_ready_i;
  assign load_issue = issue_open && (load_state_q == LOAD_ISSUE) && !load_abort;
  assign derive_try = issue_open && (load_state_q != LOAD_ISSUE) && pkc_ks_derive_valid_i
      && !derive_ready_q;
  assign derive_fresh = (derive.gen == gen_q[derive.slot])
      && (derive.xts ? key_valid_q[derive.slot] : ctr_valid_q[derive.slot])
      && !mde_ks_tree_init_i;
  assign derive_read = derive_try && derive_fresh;
  assign derive_issue = derive_read && read_grant;

  // stale requests are taken and dropped, the cache sees the generation change
  assign derive_drop = derive_try && !derive_fresh;

  // A derivation read in the cycle of a zeroize of its slot is withdrawn
  // in the next cycle, which keeps the key command off the share RAM port.
  assign withdraw_late = !pending_activate_q && zeroize_valid_q
      && (zeroize_slot_q == pending_slot_q);

  // request stage
  assign accept = ks_mdu_req_valid_o && mdu_ks_req_ready_i;
  assign withdraw = pending_q
      && ((zeroize_now && (zeroize_slot == pending_slot_q)) || withdraw_late || mde_ks_tree_init_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      pending_activate_q <= 1'b0;
      pending_slot_q <= '0;
    end else if (accept || withdraw) begin
      pending_q <= 1'b0;
    end else if (load_issue) begin
      pending_q <= 1'b1;
      pending_activate_q <= 1'b1;
      pending_slot_q <= load_slot_q;
    end else if (derive_issue) begin
      pending_q <= 1'b1;
      pending_activate_q <= 1'b0;
      pending_slot_q <= derive.slot;
    end
  end

  assign load_tag = '{ctr: load_ctr_q, gen: gen_q[load_slot_q], slot: load_slot_q};

  always_comb begin
    activation_req = '0;
    activation_req.op = MDU_OP_ACTIVATE;
    activation_req.blocks_m1 = 2'd1;
    activation_req.block[0] = activation_block(load_ctr_q, 1'b0, mde_ks_epoch_i);
    activation_req.block[1] = activation_block(load_ctr_q, 1'b1, mde_ks_epoch_i);
    activation_req.tag = MDU_TAG_W'(load_tag);
  end

  // The share RAM port is registered, so the shares of a derivation read
  // arrive a cycle after the request is set up.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q <= 1'b0;
    end else begin
      read_wait_q <= derive_issue;
    end
  end

  // Shares stay at zero outside a request, so no key share toggles the bus
  // while nothing is offered.
  assign ks_mdu_req_valid_o = pending_q && !withdraw_late && !read_wait_q;
  assign ks_mdu_req_o = pending_activate_q ? activation_req : derive.job;

  always_comb begin
    ks_mdu_key_shares_o = '0;
    if (ks_mdu_req_valid_o && pending_activate_q) begin
      for (int unsigned share = 0; share < LOADED_SHARES; share++) begin
        ks_mdu_key_shares_o[share] = load_key_q[share];
      end
    end else if (ks_mdu_req_valid_o) begin
      ks_mdu_key_shares_o = read_shares;
    end
  end

  // Answer the cache from a register to keep the masked unit's ready and the
  // cache's request off each other's ports. The request is still offered in
  // the cycle of the answer, so it is not tried again then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      derive_ready_q <= 1'b0;
    end else begin
      derive_ready_q <= derive_drop || (accept && !pending_activate_q);
    end
  end

  assign ks_pkc_derive_ready_o = derive_ready_q;

  // Follow the running job. The key store is the only requester, so the
  // masked unit being ready again means the job has ended, with its result
  // or dropped by an abort or an alarm.
  assign job_active_d = accept || (job_active_q && !mdu_ks_req_ready_i);
  assign job_slot_d = accept ? pending_slot_q : job_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_active_q <= 1'b0;
      job_slot_q <= '0;
      abort_q <= 1'b0;
    end else begin
      job_active_q <= job_active_d;
      job_slot_q <= job_slot_d;
      abort_q <= job_active_d
          && ((zeroize_now && (job_slot_d == zeroize_slot)) || mde_ks_tree_init_i);
    end
  end

  assign ks_mdu_abort_o = abort_q;

  // activation results and the LOAD steps
  assign work_hit = (load_state_q == LOAD_WAIT) && mdu_ks_work_valid_i
      && (mdu_ks_work_tag_i == MDU_TAG_W'(load_tag));
  assign load_next_ctr = !load_ctr_q && load_need_ctr_q;
  assign load_finish = work_hit && !load_next_ctr && !load_abort;

  // An activation dropped by a health alarm starts again once the unit is back.
  assign load_dropped = (load_state_q == LOAD_WAIT) && job_active_q && mdu_ks_req_ready_i
      && !mdu_ks_work_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_state_q <= LOAD_IDLE;
      load_slot_q <= '0;
      load_ctr_q <= 1'b0;
      load_need_ctr_q <= 1'b0;
      load_aborted_q <= 1'b0;
      load_done_q <= 1'b0;
    end else begin
      load_done_q <= load_finish || load_abort;
      if (load_abort) begin
        load_state_q   <= LOAD_IDLE;
        load_aborted_q <= 1'b1;
      end else if (cmd_load) begin
        load_state_q <= LOAD_ISSUE;
        load_slot_q <= cmd_slot;
        load_ctr_q <= (cmd_slot == TREE_SLOT);
        load_need_ctr_q <= tree_ks_ready_i || (cmd_slot == TREE_SLOT);
      end else begin
        unique case (load_state_q)
          LOAD_ISSUE: begin
            if (load_issue) begin
              load_state_q <= LOAD_WAIT;
            end
          end
          LOAD_WAIT: begin
            if (work_hit && load_next_ctr) begin
              load_state_q <= LOAD_ISSUE;
              load_ctr_q   <= 1'b1;
            end else if (work_hit) begin
              load_state_q   <= LOAD_IDLE;
              load_aborted_q <= 1'b0;
            end else if (load_dropped) begin
              load_state_q <= LOAD_ISSUE;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Slot state. A zeroize or a tree initialization overrides a LOAD
  // finishing in the same cycle, and both together advance the generation once.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic zeroize_hit;
    logic finish_hit;
    logic settling;

    assign zeroize_hit = zeroize_now && (zeroize_slot == slot_t'(slot));
    assign finish_hit = load_finish && (load_slot_q == slot_t'(slot));
    assign settling = (zeroize_valid_q && (zeroize_slot_q == slot_t'(slot)))
        || (settle_valid_q && (settle_slot_q == slot_t'(slot)));

    // The tree slot has no XTS working key.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        key_valid_q[slot] <= 1'b0;
        ctr_valid_q[slot] <= 1'b0;
        gen_q[slot] <= '0;
      end else if (zeroize_hit) begin
        key_valid_q[slot] <= 1'b0;
        ctr_valid_q[slot] <= 1'b0;
        gen_q[slot] <= gen_q[slot] + 1'b1;
      end else if (mde_ks_tree_init_i) begin
        ctr_valid_q[slot] <= 1'b0;
        gen_q[slot] <= gen_q[slot] + 1'b1;
      end else if (finish_hit) begin
        key_valid_q[slot] <= (slot_t'(slot) != TREE_SLOT);
        ctr_valid_q[slot] <= load_need_ctr_q;
      end
    end

    // The cache raises its pin flag a cycle or two after the broadcast, so
    // busy holds through the settle stages before it looks at the flag.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q[slot] <= 1'b0;
      end else if (zeroize_hit) begin
        busy_q[slot] <= 1'b1;
      end else if (!settling && !pkc_ks_slot_pinned_i[slot]) begin
        busy_q[slot] <= 1'b0;
      end
    end

    // entries of the running LOAD count as live, so they are refreshed and not wiped
    assign entry_live[2*slot] = key_valid_q[slot]
        || (load_running && (load_slot_q == slot_t'(slot)) && (slot_t'(slot) != TREE_SLOT));
    assign entry_live[2*slot+1] = ctr_valid_q[slot]
        || (load_running && (load_slot_q == slot_t'(slot)) && load_need_ctr_q);
  end

  // zeroize broadcast, one cycle after the command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zeroize_valid_q <= 1'b0;
      zeroize_slot_q  <= '0;
      settle_valid_q  <= 1'b0;
      settle_slot_q   <= '0;
    end else begin
      zeroize_valid_q <= zeroize_now;
      settle_valid_q  <= zeroize_valid_q;
      if (zeroize_now) begin
        zeroize_slot_q <= zeroize_slot;
      end
      if (zeroize_valid_q) begin
        settle_slot_q <= zeroize_slot_q;
      end
    end
  end

  assign ks_zeroize_valid_o = zeroize_valid_q;
  assign ks_zeroize_slot_o  = zeroize_slot_q;

  // working key shares
  cie_keystore_shares #(
      .ENTRIES(ENTRIES)
  ) u_shares (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ks_work_valid_i (work_hit),
      .ks_work_entry_i (ENTRY_W'({load_slot_q, load_ctr_q})),
      .ks_work_shares_i(mdu_ks_work_shares_i),
      .ks_read_valid_i (derive_read),
      .ks_read_entry_i (ENTRY_W'({derive.slot, !derive.xts})),
      .ks_read_grant_o (read_grant),
      .ks_read_shares_o(read_shares),
      .ks_read_hold_i  (pending_q && !pending_activate_q),
      .ks_entry_live_i (entry_live),
      .rng_kst_bits_i  (rng_kst_bits_i),
      .rng_kst_valid_i (rng_kst_valid_i),
      .kst_rng_take_o  (kst_rng_take_o)
  );

  // state toward the cache and software
  assign ks_pkc_gen_o = gen_q;
  assign ks_pkc_xts_valid_o = key_valid_q[KEY_IDS-1:0];

  assign ks_regs_status_o = '{
          key_valid: key_valid_q[KEY_IDS-1:0],
          key_ctr_valid: ctr_valid_q[KEY_IDS-1:0],
          key_locked: locked_q,
          key_busy: busy_q[KEY_IDS-1:0],
          tree_key_valid: ctr_valid_q[KEY_IDS],
          tree_key_busy: busy_q[KEY_IDS],
          load_busy: load_running,
          load_aborted: load_aborted_q,
          load_slot: load_slot_q
      };
  assign ks_regs_load_done_o = load_done_q;

endmodule
