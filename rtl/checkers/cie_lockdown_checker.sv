// Lockdown checker

// verilator lint_off SYNCASYNCNET
// The checker samples the reset synchronously to disable its properties.

module cie_lockdown_checker
  import cie_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      trk_fault_valid_i,
    input fault_type_e               trk_fault_kind_i,
    input slot_t                     trk_fault_slot_i,
    input logic                      mde_fault_valid_i,
    input fault_type_e               mde_fault_kind_i,
    input slot_t                     mde_fault_slot_i,
    input logic        [KEY_IDS-1:0] regs_flt_lock_enable_i,
    input logic        [KEY_IDS-1:0] ks_flt_locked_i,
    input logic                      flt_ks_lock_valid_o,
    input key_id_t                   flt_ks_lock_key_id_o,
    input logic        [KEY_IDS-1:0] flt_regs_locked_o
);

  // Simulation starts flops at random values and an asynchronous reset held from
  // time zero takes effect only at the first edge, so reset checks start one edge in.
  bit reset_held_q = 1'b0;

  always @(posedge clk_i) begin
    reset_held_q <= !rst_ni;
  end

  // key IDs with an enabled data tag mismatch not yet sent to the key store
  logic [KEY_IDS-1:0] owed_q;
  logic [KEY_IDS-1:0] owed_now;

  always_comb begin
    owed_now = '0;
    if (trk_fault_valid_i && (trk_fault_kind_i == FAULT_DATA_TAG)
        && (trk_fault_slot_i < slot_t'(KEY_IDS))) begin
      owed_now[key_id_t'(trk_fault_slot_i)] = 1'b1;
    end
    if (mde_fault_valid_i && (mde_fault_kind_i == FAULT_DATA_TAG)
        && (mde_fault_slot_i < slot_t'(KEY_IDS))) begin
      owed_now[key_id_t'(mde_fault_slot_i)] = 1'b1;
    end
    owed_now &= regs_flt_lock_enable_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q | owed_now;
      if (flt_ks_lock_valid_o) begin
        owed_q[flt_ks_lock_key_id_o] <= owed_now[flt_ks_lock_key_id_o];
      end
    end
  end

  // a lock only for a key ID that had an enabled mismatch
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flt_ks_lock_valid_o |-> owed_q[flt_ks_lock_key_id_o]);

  // a mismatch holds its key ID for the LOAD refusal at once
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (owed_now & ~flt_regs_locked_o & ~ks_flt_locked_i) == '0);

  assert property (@(posedge clk_i) !rst_ni && reset_held_q |->
      !flt_ks_lock_valid_o && flt_regs_locked_o == '0);

endmodule

bind cie_lockdown cie_lockdown_checker u_lockdown_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .trk_fault_valid_i     (trk_fault_valid_i),
    .trk_fault_kind_i      (trk_fault_i.kind),
    .trk_fault_slot_i      (trk_fault_i.slot),
    .mde_fault_valid_i     (mde_fault_valid_i),
    .mde_fault_kind_i      (mde_fault_i.kind),
    .mde_fault_slot_i      (mde_fault_i.slot),
    .regs_flt_lock_enable_i(regs_flt_lock_enable_i),
    .ks_flt_locked_i       (ks_flt_locked_i),
    .flt_ks_lock_valid_o   (flt_ks_lock_valid_o),
    .flt_ks_lock_key_id_o  (flt_ks_lock_key_id_o),
    .flt_regs_locked_o     (flt_regs_locked_o)
);
