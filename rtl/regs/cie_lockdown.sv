// Key ID lockdown on data tag mismatches

module cie_lockdown
  import cie_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // fault sources, of which only the type and slot matter here
    // verilator lint_off UNUSEDSIGNAL
    input logic         trk_fault_valid_i,
    input fault_event_t trk_fault_i,
    input logic         mde_fault_valid_i,
    input fault_event_t mde_fault_i,
    // verilator lint_on UNUSEDSIGNAL

    // settings and key state
    input logic  [KEY_IDS-1:0] regs_flt_lock_enable_i,
    input logic  [KEY_IDS-1:0] ks_flt_locked_i,
    input logic                regs_flt_zeroize_valid_i,
    input slot_t               regs_flt_zeroize_slot_i,

    // lock commands to the key store
    output logic    flt_ks_lock_valid_o,
    output key_id_t flt_ks_lock_key_id_o,

    // key IDs locked or about to be, for the LOAD refusal
    output logic [KEY_IDS-1:0] flt_regs_locked_o
);

  localparam int unsigned LEVELS = $clog2(KEY_IDS);

  logic [KEY_IDS-1:0] mismatch;
  logic [KEY_IDS-1:0] request;
  logic [KEY_IDS-1:0] pending_q;
  logic [KEY_IDS-1:0] locked_q;
  logic [KEY_IDS-1:0] grant;
  logic [KEY_IDS-1:0] issued;
  logic [KEY_IDS-1:0] zeroized;
  logic [LEVELS:0][KEY_IDS-1:0] node_valid;
  key_id_t [LEVELS:0][KEY_IDS-1:0] node_key_id;
  logic pick_valid;
  key_id_t pick;
  logic lock_valid_q;
  key_id_t lock_key_id_q;

  // data tag mismatches per key ID, from either source
  for (genvar k = 0; k < KEY_IDS; k++) begin : g_key
    assign mismatch[k] = (trk_fault_valid_i && (trk_fault_i.kind == FAULT_DATA_TAG)
        && (trk_fault_i.slot == slot_t'(k))) || (mde_fault_valid_i
        && (mde_fault_i.kind == FAULT_DATA_TAG) && (mde_fault_i.slot == slot_t'(k)));
    assign zeroized[k] = regs_flt_zeroize_valid_i && (regs_flt_zeroize_slot_i == slot_t'(k));
    assign issued[k] = lock_valid_q && (lock_key_id_q == key_id_t'(k));
  end

  // A key ID already locked is not locked again, so a burst of mismatches
  // on one key gives one lock and one interrupt.
  assign request = mismatch & regs_flt_lock_enable_i & ~locked_q & ~ks_flt_locked_i;

  // pick the lowest waiting key ID through a tree of pairwise choices
  always_comb begin
    node_valid  = '0;
    node_key_id = '0;
    for (int k = 0; k < KEY_IDS; k++) begin
      node_valid[0][k]  = pending_q[k];
      node_key_id[0][k] = key_id_t'(k);
    end
    for (int level = 1; level <= LEVELS; level++) begin
      for (int n = 0; n < (KEY_IDS >> level); n++) begin
        node_valid[level][n] = node_valid[level-1][2*n] || node_valid[level-1][2*n+1];
        node_key_id[level][n] = node_valid[level-1][2*n]
            ? node_key_id[level-1][2*n] : node_key_id[level-1][2*n+1];
      end
    end
  end

  assign pick_valid = node_valid[LEVELS][0];
  assign pick = node_key_id[LEVELS][0];

  assign grant = pick_valid ? (KEY_IDS'(1) << pick) : '0;

  // The local lock bit covers the cycles before the key store shows
  // KEY_LOCKED. A zeroize clears it only once the lock has left for the key
  // store, because a lock issued after the zeroize locks the key again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      locked_q <= '0;
      lock_valid_q <= 1'b0;
      lock_key_id_q <= '0;
    end else begin
      pending_q <= (pending_q & ~grant) | request;
      locked_q <= request | (locked_q & ~(zeroized & ~pending_q & ~issued));
      lock_valid_q <= pick_valid;
      if (pick_valid) begin
        lock_key_id_q <= pick;
      end
    end
  end

  assign flt_ks_lock_valid_o = lock_valid_q;
  assign flt_ks_lock_key_id_o = lock_key_id_q;
  assign flt_regs_locked_o = locked_q | request;

endmodule
