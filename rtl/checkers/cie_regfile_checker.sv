// Register file checker

// verilator lint_off SYNCASYNCNET
// The checker samples the reset synchronously to disable its properties.

module cie_regfile_checker
  import cie_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         apb_ime_psel_i,
    input logic                         apb_ime_penable_i,
    input logic                         apb_ime_pwrite_i,
    input logic        [APB_ADDR_W-1:0] apb_ime_paddr_i,
    input logic        [APB_DATA_W-1:0] apb_ime_pwdata_i,
    input logic        [           3:0] apb_ime_pstrb_i,
    input logic                         ime_apb_pready_o,
    input logic        [APB_DATA_W-1:0] ime_apb_prdata_o,
    input logic                         ime_apb_pslverr_o,
    input region_t     [   REGIONS-1:0] regs_lkp_region_o,
    input lookup_cfg_t                  regs_lkp_cfg_o,
    input logic                         regs_ks_share_we_o,
    input logic                         regs_ks_cmd_valid_o,
    input key_cmd_t                     regs_ks_cmd_o,
    input logic                         ks_regs_load_busy_i,
    input logic                         regs_rng_alarm_clear_o,
    input logic                         rng_regs_alarm_i,
    input logic        [           6:0] irq_status_q,
    input logic        [           6:0] irq_enable_q,
    input logic        [           6:0] irq_event,
    input logic                         ime_irq_o,
    input logic                         fault_pop,
    input logic                         regs_mde_tree_cmd_o,
    input logic                         mde_regs_tree_init_busy_i,
    input logic                         rng_regs_startup_done_i,
    input logic                         areas_enabled,
    input logic        [   KEY_IDS-1:0] ks_regs_key_locked_i,
    input logic        [   KEY_IDS-1:0] key_locking
);

  // Simulation starts flops at random values and an asynchronous reset held from
  // time zero takes effect only at the first edge, so reset checks start one edge in.
  bit reset_held_q = 1'b0;

  always @(posedge clk_i) begin
    reset_held_q <= !rst_ni;
  end

  logic setup;
  logic access;

  assign setup  = apb_ime_psel_i && !apb_ime_penable_i;
  assign access = apb_ime_psel_i && apb_ime_penable_i;

  // requester follows the APB phases
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> access && $stable(
      {apb_ime_pwrite_i, apb_ime_paddr_i, apb_ime_pwdata_i, apb_ime_pstrb_i}
  ));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && !ime_apb_pready_o |=> access
        && $stable(
      {apb_ime_pwrite_i, apb_ime_paddr_i, apb_ime_pwdata_i, apb_ime_pstrb_i}
  ));

  // PREADY low in reset, high only in an access phase
  assert property (@(posedge clk_i) !rst_ni && reset_held_q |-> !ime_apb_pready_o && !ime_apb_pslverr_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) ime_apb_pready_o |-> access);

  assert property (@(posedge clk_i) disable iff (!rst_ni) ime_apb_pslverr_o |-> ime_apb_pready_o);

  // no wait state once out of reset
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> ime_apb_pready_o);

  // failed reads return zero
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ime_apb_pslverr_o && !apb_ime_pwrite_i |-> ime_apb_prdata_o == '0);

  // refused writes change no setting
  assert property (@(posedge clk_i) disable iff (!rst_ni) ime_apb_pslverr_o |=> $stable(
      regs_lkp_region_o
  ) && $stable(
      regs_lkp_cfg_o
  ));

  // key store and health commands come only from accepted writes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_ks_share_we_o || regs_ks_cmd_valid_o || regs_rng_alarm_clear_o |->
        ime_apb_pready_o && apb_ime_pwrite_i && !ime_apb_pslverr_o);

  assert property (@(posedge clk_i) !rst_ni && reset_held_q |->
      !regs_ks_share_we_o && !regs_ks_cmd_valid_o && !regs_rng_alarm_clear_o);

  // accepted commands are well formed, and a LOAD never overlaps another
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_ks_cmd_valid_o |-> regs_ks_cmd_o.op inside {KEY_CMD_LOAD, KEY_CMD_ZEROIZE}
        && regs_ks_cmd_o.slot <= slot_t'(KEY_IDS));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_ks_cmd_valid_o && (regs_ks_cmd_o.op == KEY_CMD_LOAD) |-> !ks_regs_load_busy_i);

  // the alarm clear only while an alarm is set
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_rng_alarm_clear_o |-> rng_regs_alarm_i);

  // interrupt line one cycle behind the status and enables
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> ime_irq_o == $past(
      |(irq_status_q & irq_enable_q)
  ));

  // an event always sets its bit, and a bit clears only by writing one to it
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_event != '0 |=> (irq_status_q & $past(
      irq_event
  )) == $past(
      irq_event
  ));

  for (genvar b = 0; b < 7; b++) begin : g_irq_bit
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        rst_ni
    ) && $fell(
        irq_status_q[b]
    ) |-> $past(
        ime_apb_pready_o && !ime_apb_pslverr_o && apb_ime_pwrite_i
            && (apb_ime_paddr_i == REG_IRQ_STATUS) && apb_ime_pwdata_i[b] && apb_ime_pstrb_i[b/8]
    ));
  end

  // one pop for each accepted FAULT_POP write with bit 0 set
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_pop == (ime_apb_pready_o && !ime_apb_pslverr_o && apb_ime_pwrite_i
        && (apb_ime_paddr_i == REG_FAULT_POP) && apb_ime_pwdata_i[0] && apb_ime_pstrb_i[0]));

  // tree command from an accepted TREE_CMD write, allowed when it was decoded
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_mde_tree_cmd_o == (ime_apb_pready_o && !ime_apb_pslverr_o && apb_ime_pwrite_i
        && (apb_ime_paddr_i == REG_TREE_CMD) && apb_ime_pwdata_i[0] && apb_ime_pstrb_i[0]));

  assert property (@(posedge clk_i) disable iff (!rst_ni) regs_mde_tree_cmd_o |-> $past(
      rng_regs_startup_done_i && !ks_regs_load_busy_i && !mde_regs_tree_init_busy_i && areas_enabled
  ));

  // no LOAD into a key ID that was locked or locking when it was decoded
  logic [KEY_IDS-1:0] locked_q;

  always_ff @(posedge clk_i) begin
    locked_q <= ks_regs_key_locked_i | key_locking;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_ks_cmd_valid_o && (regs_ks_cmd_o.op == KEY_CMD_LOAD)
        && (regs_ks_cmd_o.slot < slot_t'(KEY_IDS)) |-> !locked_q[key_id_t'(regs_ks_cmd_o.slot)]);

  // enabled regions change only by a write that disables them
  for (genvar r = 0; r < REGIONS; r++) begin : g_region
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        regs_lkp_region_o[r].enable
    ) && !$stable(
        regs_lkp_region_o[r]
    ) |-> !regs_lkp_region_o[r].enable);
  end

endmodule

bind cie_regfile cie_regfile_checker u_regfile_checker (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .apb_ime_psel_i           (apb_ime_psel_i),
    .apb_ime_penable_i        (apb_ime_penable_i),
    .apb_ime_pwrite_i         (apb_ime_pwrite_i),
    .apb_ime_paddr_i          (apb_ime_paddr_i),
    .apb_ime_pwdata_i         (apb_ime_pwdata_i),
    .apb_ime_pstrb_i          (apb_ime_pstrb_i),
    .ime_apb_pready_o         (ime_apb_pready_o),
    .ime_apb_prdata_o         (ime_apb_prdata_o),
    .ime_apb_pslverr_o        (ime_apb_pslverr_o),
    .regs_lkp_region_o        (regs_lkp_region_o),
    .regs_lkp_cfg_o           (regs_lkp_cfg_o),
    .regs_ks_share_we_o       (regs_ks_share_we_o),
    .regs_ks_cmd_valid_o      (regs_ks_cmd_valid_o),
    .regs_ks_cmd_o            (regs_ks_cmd_o),
    .ks_regs_load_busy_i      (ks_regs_status_i.load_busy),
    .regs_rng_alarm_clear_o   (regs_rng_alarm_clear_o),
    .rng_regs_alarm_i         (rng_regs_status_i.alarm),
    .irq_status_q             (irq_status_q),
    .irq_enable_q             (irq_enable_q),
    .irq_event                (irq_event),
    .ime_irq_o                (ime_irq_o),
    .fault_pop                (fault_pop),
    .regs_mde_tree_cmd_o      (regs_mde_tree_cmd_o),
    .mde_regs_tree_init_busy_i(mde_regs_tree_init_busy_i),
    .rng_regs_startup_done_i  (rng_regs_status_i.startup_done),
    .areas_enabled            (areas_enabled),
    .ks_regs_key_locked_i     (ks_regs_status_i.key_locked),
    .key_locking              (key_locking)
);
