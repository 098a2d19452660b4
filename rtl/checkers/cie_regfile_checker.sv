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
    input logic                         rng_regs_alarm_i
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
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .apb_ime_psel_i        (apb_ime_psel_i),
    .apb_ime_penable_i     (apb_ime_penable_i),
    .apb_ime_pwrite_i      (apb_ime_pwrite_i),
    .apb_ime_paddr_i       (apb_ime_paddr_i),
    .apb_ime_pwdata_i      (apb_ime_pwdata_i),
    .apb_ime_pstrb_i       (apb_ime_pstrb_i),
    .ime_apb_pready_o      (ime_apb_pready_o),
    .ime_apb_prdata_o      (ime_apb_prdata_o),
    .ime_apb_pslverr_o     (ime_apb_pslverr_o),
    .regs_lkp_region_o     (regs_lkp_region_o),
    .regs_lkp_cfg_o        (regs_lkp_cfg_o),
    .regs_ks_share_we_o    (regs_ks_share_we_o),
    .regs_ks_cmd_valid_o   (regs_ks_cmd_valid_o),
    .regs_ks_cmd_o         (regs_ks_cmd_o),
    .ks_regs_load_busy_i   (ks_regs_status_i.load_busy),
    .regs_rng_alarm_clear_o(regs_rng_alarm_clear_o),
    .rng_regs_alarm_i      (rng_regs_status_i.alarm)
);
