// Region lookup checker

// verilator lint_off SYNCASYNCNET
// The checker samples the reset synchronously to disable its properties.

module cie_region_lookup_checker
  import cie_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      fe_lkp_req_valid_i,
    input line_req_t                 fe_lkp_req_i,
    input region_t     [REGIONS-1:0] regs_lkp_region_i,
    input lookup_cfg_t               regs_lkp_cfg_i,
    input logic                      mde_lkp_ctr_open_i,
    input logic                      lkp_trk_req_valid_o,
    input trk_req_t                  lkp_trk_req_o
);

  // Simulation starts flops at random values and an asynchronous reset held from
  // time zero takes effect only at the first edge, so reset checks start one edge in.
  bit reset_held_q = 1'b0;

  always @(posedge clk_i) begin
    reset_held_q <= !rst_ni;
  end

  page_addr_t request_page;
  logic region_hit;
  logic area_hit;
  logic window_hit;

  // test an address against one aligned area and its enable bit
  function automatic logic in_area(line_addr_t line_addr, addr_t base, int unsigned size_log2);
    addr_t line_mask;
    line_mask = ~((addr_t'(1) << size_log2) - 1'b1);
    return base[0] && ((addr_t'({line_addr, LINE_OFFSET_W'(0)}) & line_mask) == (base & line_mask));
  endfunction

  // recompute the area and region tests at the request
  assign request_page = fe_lkp_req_i.line_addr[LINE_ADDR_W-1-:PAGE_ADDR_W];
  assign area_hit = in_area(
      fe_lkp_req_i.line_addr, regs_lkp_cfg_i.ctr_base, CTR_AREA_LOG2
  ) || in_area(
      fe_lkp_req_i.line_addr, regs_lkp_cfg_i.tag_base, TAG_AREA_LOG2
  ) || in_area(
      fe_lkp_req_i.line_addr, regs_lkp_cfg_i.tree_base, TREE_AREA_LOG2
  );
  assign window_hit = in_area(fe_lkp_req_i.line_addr, regs_lkp_cfg_i.prot_base, PROT_WINDOW_LOG2);

  always_comb begin
    region_hit = 1'b0;
    for (int r = 0; r < REGIONS; r++) begin
      region_hit |= regs_lkp_region_i[r].enable
          && (request_page >= regs_lkp_region_i[r].base)
          && (request_page <= regs_lkp_region_i[r].limit);
    end
  end

  // fixed latency, request carried unchanged
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fe_lkp_req_valid_i |-> ##LOOKUP_STAGES
        lkp_trk_req_valid_o && (lkp_trk_req_o.req == $past(
      fe_lkp_req_i, LOOKUP_STAGES
  )));

  assert property (@(posedge clk_i) disable iff (!rst_ni) lkp_trk_req_valid_o |-> $past(
      fe_lkp_req_valid_i, LOOKUP_STAGES
  ));

  // no valid while in reset
  assert property (@(posedge clk_i) !rst_ni && reset_held_q |-> !lkp_trk_req_valid_o);

  // metadata areas always fault
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fe_lkp_req_valid_i && area_hit |-> ##LOOKUP_STAGES lkp_trk_req_o.attr.access_fault);

  // outside every area only the policy rules fault, counter mode needs the window
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fe_lkp_req_valid_i && !area_hit && window_hit |-> ##LOOKUP_STAGES
        lkp_trk_req_o.attr.access_fault == (lkp_trk_req_o.attr.policy == POLICY_RESERVED));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fe_lkp_req_valid_i && !area_hit && !window_hit |-> ##LOOKUP_STAGES
        lkp_trk_req_o.attr.access_fault
            == (lkp_trk_req_o.attr.policy inside {POLICY_CTR, POLICY_RESERVED}));

  // refuse counter mode in the window of a closed tree, and nothing else
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fe_lkp_req_valid_i && !area_hit && window_hit && !mde_lkp_ctr_open_i |-> ##LOOKUP_STAGES
        lkp_trk_req_o.attr.tree_closed == (lkp_trk_req_o.attr.policy == POLICY_CTR));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fe_lkp_req_valid_i && (area_hit || !window_hit || mde_lkp_ctr_open_i) |-> ##LOOKUP_STAGES
        !lkp_trk_req_o.attr.tree_closed);

  // unmatched lines take the default policy and key
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fe_lkp_req_valid_i && !region_hit |-> ##LOOKUP_STAGES
        (lkp_trk_req_o.attr.policy == $past(
      regs_lkp_cfg_i.default_policy, LOOKUP_STAGES
  )) && (lkp_trk_req_o.attr.key_id == $past(
      regs_lkp_cfg_i.default_key_id, LOOKUP_STAGES
  )));

endmodule

bind cie_region_lookup cie_region_lookup_checker u_region_lookup_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .fe_lkp_req_valid_i (fe_lkp_req_valid_i),
    .fe_lkp_req_i       (fe_lkp_req_i),
    .regs_lkp_region_i  (regs_lkp_region_i),
    .regs_lkp_cfg_i     (regs_lkp_cfg_i),
    .mde_lkp_ctr_open_i (mde_lkp_ctr_open_i),
    .lkp_trk_req_valid_o(lkp_trk_req_valid_o),
    .lkp_trk_req_o      (lkp_trk_req_o)
);
