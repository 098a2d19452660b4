// Region and key-ID lookup

module cie_region_lookup
  import cie_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // line requests from the front end
    input logic      fe_lkp_req_valid_i,
    input line_req_t fe_lkp_req_i,

    // settings from the register file
    input region_t     [REGIONS-1:0] regs_lkp_region_i,
    input lookup_cfg_t               regs_lkp_cfg_i,

    // tree open for counter mode
    input logic mde_lkp_ctr_open_i,

    // attributed requests to the tracker, LOOKUP_STAGES cycles later
    output logic     lkp_trk_req_valid_o,
    output trk_req_t lkp_trk_req_o
);

  // Regions are resolved in groups of four in stage 1, so that every
  // setting is sampled in one cycle and stage 2 only chooses among groups.
  localparam int unsigned GROUP_SIZE = 4;
  localparam int unsigned GROUPS = (REGIONS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned GROUP_SLOTS = GROUPS * GROUP_SIZE;

  page_addr_t request_page;
  logic [GROUP_SLOTS-1:0] region_hit;
  logic [GROUP_SLOTS-1:0] region_pick;
  line_attr_t [GROUP_SLOTS-1:0] region_attr;
  logic [GROUPS-1:0] group_hit_s1;
  line_attr_t [GROUPS-1:0] group_attr_s1;
  logic ctr_area_hit;
  logic tag_area_hit;
  logic tree_area_hit;
  logic window_hit_s1;

  logic valid_s1_q;
  line_req_t req_s1_q;
  logic [GROUPS-1:0] group_hit_s1_q;
  line_attr_t [GROUPS-1:0] group_attr_s1_q;
  line_attr_t default_attr_s1_q;
  logic area_fault_s1_q;
  logic window_hit_s1_q;
  logic tree_open_s1_q;

  logic [GROUPS-1:0] group_pick_s2;
  line_attr_t region_attr_s2;
  line_attr_t attr_s2;

  logic valid_s2_q;
  trk_req_t req_s2_q;

  // compare the page against every region
  assign request_page = fe_lkp_req_i.line_addr[LINE_ADDR_W-1-:PAGE_ADDR_W];

  for (genvar r = 0; r < GROUP_SLOTS; r++) begin : g_region
    if (r < REGIONS) begin : g_used
      assign region_hit[r] = regs_lkp_region_i[r].enable
          && (request_page >= regs_lkp_region_i[r].base)
          && (request_page <= regs_lkp_region_i[r].limit);
      assign region_attr[r] = '{
              policy: regs_lkp_region_i[r].policy,
              key_id: regs_lkp_region_i[r].key_id,
              tree_closed: 1'b0,
              access_fault: 1'b0
          };
    end else begin : g_pad
      assign region_hit[r]  = 1'b0;
      assign region_attr[r] = '0;
    end
  end

  // keep the lowest-numbered hit of each group
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic lower_hit;
      lower_hit = 1'b0;
      for (int k = 0; k < GROUP_SIZE; k++) begin
        region_pick[g*GROUP_SIZE+k] = region_hit[g*GROUP_SIZE+k] && !lower_hit;
        lower_hit = lower_hit || region_hit[g*GROUP_SIZE+k];
      end
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_hit_s1[g]  = |region_hit[g*GROUP_SIZE+:GROUP_SIZE];
      group_attr_s1[g] = '0;
      for (int k = 0; k < GROUP_SIZE; k++) begin
        group_attr_s1[g] |= region_attr[g*GROUP_SIZE+k] &
            {$bits(line_attr_t) {region_pick[g*GROUP_SIZE+k]}};
      end
    end
  end

  // check the metadata areas and the protected window
  assign ctr_area_hit = regs_lkp_cfg_i.ctr_base[0]
      && (fe_lkp_req_i.line_addr[LINE_ADDR_W-1:CTR_AREA_LOG2-LINE_OFFSET_W]
          == regs_lkp_cfg_i.ctr_base[ADDR_W-1:CTR_AREA_LOG2]);
  assign tag_area_hit = regs_lkp_cfg_i.tag_base[0]
      && (fe_lkp_req_i.line_addr[LINE_ADDR_W-1:TAG_AREA_LOG2-LINE_OFFSET_W]
          == regs_lkp_cfg_i.tag_base[ADDR_W-1:TAG_AREA_LOG2]);
  assign tree_area_hit = regs_lkp_cfg_i.tree_base[0]
      && (fe_lkp_req_i.line_addr[LINE_ADDR_W-1:TREE_AREA_LOG2-LINE_OFFSET_W]
          == regs_lkp_cfg_i.tree_base[ADDR_W-1:TREE_AREA_LOG2]);
  assign window_hit_s1 = regs_lkp_cfg_i.prot_base[0]
      && (fe_lkp_req_i.line_addr[LINE_ADDR_W-1:PROT_WINDOW_LOG2-LINE_OFFSET_W]
          == regs_lkp_cfg_i.prot_base[ADDR_W-1:PROT_WINDOW_LOG2]);

  // stage 1 registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= fe_lkp_req_valid_i;
    end
  end

  // Stage 1 data registers load every cycle and are read only behind
  // valid_s1_q, so the front end's request does not fan out to their enables.
  always_ff @(posedge clk_i) begin
    req_s1_q <= fe_lkp_req_i;
    group_hit_s1_q <= group_hit_s1;
    group_attr_s1_q <= group_attr_s1;
    default_attr_s1_q <= '{
        policy: regs_lkp_cfg_i.default_policy,
        key_id: regs_lkp_cfg_i.default_key_id,
        tree_closed: 1'b0,
        access_fault: 1'b0
    };
    area_fault_s1_q <= ctr_area_hit || tag_area_hit || tree_area_hit;
    window_hit_s1_q <= window_hit_s1;
    tree_open_s1_q <= mde_lkp_ctr_open_i;
  end

  // pick the lowest-numbered group with a hit
  always_comb begin
    logic lower_hit;
    lower_hit = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      group_pick_s2[g] = group_hit_s1_q[g] && !lower_hit;
      lower_hit = lower_hit || group_hit_s1_q[g];
    end
  end

  always_comb begin
    region_attr_s2 = '0;
    for (int g = 0; g < GROUPS; g++) begin
      region_attr_s2 |= group_attr_s1_q[g] & {$bits(line_attr_t) {group_pick_s2[g]}};
    end
  end

  // fall back to the default and apply the fault rules
  always_comb begin
    attr_s2 = (|group_hit_s1_q) ? region_attr_s2 : default_attr_s1_q;
    attr_s2.access_fault = area_fault_s1_q
        || (attr_s2.policy == POLICY_RESERVED)
        || ((attr_s2.policy == POLICY_CTR) && !window_hit_s1_q);

    // refuse counter mode on a closed tree without an access fault
    attr_s2.tree_closed = (attr_s2.policy == POLICY_CTR) && !attr_s2.access_fault && !tree_open_s1_q;
  end

  // stage 2 registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s1_q) begin
      req_s2_q <= '{req: req_s1_q, attr: attr_s2};
    end
  end

  assign lkp_trk_req_valid_o = valid_s2_q;
  assign lkp_trk_req_o = req_s2_q;

endmodule
