// Metadata engine walk line store

module cie_mde_walk_lines
  import cie_pkg::*;
  import cie_mdc_pkg::*;
  import cie_mde_pkg::*;
#(
    parameter  int unsigned FETCH_ENTRIES = 4 * WALK_SLOTS,
    localparam int unsigned PICK_W        = $clog2(WALK_SLOTS),
    localparam int unsigned FETCH_IDX_W   = $clog2(FETCH_ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // rows held by each slot, per level
    input logic   [ WALK_SLOTS-1:0] clear_i,
    input logic                     issue_i,
    input logic                     issue_taker_i,
    input logic                     join_i,
    input logic   [     PICK_W-1:0] take_slot_i,
    input level_t                   take_level_i,
    input logic   [FETCH_IDX_W-1:0] take_entry_i,

    // beats of walk fetches with at least one waiter
    input logic                        rbeat_valid_i,
    input logic      [FETCH_IDX_W-1:0] rbeat_entry_i,
    input level_t                      rbeat_level_i,
    input beat_idx_t                   rbeat_beat_i,
    input data_t                       rbeat_data_i,

    // tag requests: the picked slot's request, completed from its line
    input  logic                       tag_want_i,
    input  logic          [PICK_W-1:0] tag_slot_i,
    input  level_t                     tag_level_i,
    input  page_idx_t                  tag_page_i,
    input  meta_tag_req_t              tag_req_i,
    output logic                       tag_take_o,
    output logic                       tag_req_valid_o,
    output meta_tag_req_t              tag_req_o,
    input  logic                       tag_req_ready_i,
    output logic                       child_valid_o,
    output logic          [PICK_W-1:0] child_slot_o,
    output level_t                     child_level_o,
    output node_tag_t                  child_tag_o,

    // line of the picked fill
    input  logic                    fill_want_i,
    input  logic       [PICK_W-1:0] fill_slot_i,
    input  level_t                  fill_level_i,
    output logic                    fill_ready_o,
    output line_data_t              fill_line_o
);

  localparam int unsigned LEVELS = TOP_LEVEL + 1;
  localparam int unsigned ROWS = LEVELS * WALK_SLOTS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned SUM_GROUPS = 8;
  localparam int unsigned GROUP_SUM_W = MINOR_W + 3;
  localparam int unsigned MINOR_SUM_W = MINOR_W + 6;

  typedef logic [PICK_W-1:0] pick_t;
  typedef logic [WALK_SLOTS-1:0] slot_vec_t;
  typedef logic [ROW_W-1:0] row_addr_t;

  function automatic pick_t first_free(slot_vec_t used);
    pick_t index = '0;
    for (int r = WALK_SLOTS - 1; r >= 0; r--) begin
      if (!used[r]) begin
        index = pick_t'(r);
      end
    end
    return index;
  endfunction

  function automatic row_addr_t row_addr(level_t level, pick_t row);
    return row_addr_t'(32'(level) * WALK_SLOTS + 32'(row));
  endfunction

  function automatic node_tag_t slot_tag(logic [LINE_W-1:0] line, slot_idx_t slot);
    return line[SLOT_BASE+32'(slot)*NODE_TAG_W+:NODE_TAG_W];
  endfunction

  // row tables
  logic          [     LEVELS-1:0] ref_valid_q      [   WALK_SLOTS];
  pick_t                           ref_row_q        [   WALK_SLOTS] [LEVELS];
  logic                            entry_row_valid_q[FETCH_ENTRIES];
  pick_t                           entry_row_q      [FETCH_ENTRIES];
  slot_vec_t                       used;
  pick_t                           free_row;
  logic                            join_shared;
  pick_t                           take_row;

  // RAM ports
  logic                            read_en;
  row_addr_t                       read_addr;
  line_data_t                      read_line;

  // tag stage
  logic                            tag_read_q;
  logic                            tag_sum_q;
  logic                            tag_held_q;
  meta_tag_req_t                   tag_stage_q;
  page_idx_t                       tag_page_q;
  pick_t                           tag_slot_q;
  logic          [     LINE_W-1:0] tag_line_q;
  logic          [     LINE_W-1:0] tag_line;
  level_t                          tag_level;
  level_t                          tag_level_q;
  logic                            tag_busy;
  logic          [GROUP_SUM_W-1:0] group_sum_q      [   SUM_GROUPS];
  logic          [MINOR_SUM_W-1:0] minor_sum_q;

  // fill stage
  logic                            fill_read;
  logic                            fill_valid_q;
  logic                            fill_fresh_q;
  pick_t                           fill_slot_q;
  level_t                          fill_level_q;
  line_data_t                      fill_line_q;

  // Rows of a level are shared by the slots. A slot takes a free row at its
  // fetch, and a slot that joins a fetch takes the row of that fetch, so the
  // beats of a joined fetch are written once.
  always_comb begin
    used = '0;
    for (int unsigned s = 0; s < WALK_SLOTS; s++) begin
      if (ref_valid_q[s][take_level_i]) begin
        used[ref_row_q[s][take_level_i]] = 1'b1;
      end
    end
  end

  assign free_row = first_free(used);
  assign join_shared = join_i && entry_row_valid_q[take_entry_i];
  assign take_row = join_shared ? entry_row_q[take_entry_i] : free_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < WALK_SLOTS; s++) begin
        ref_valid_q[s] <= '0;
      end
      for (int unsigned e = 0; e < FETCH_ENTRIES; e++) begin
        entry_row_valid_q[e] <= 1'b0;
      end
    end else begin
      for (int unsigned s = 0; s < WALK_SLOTS; s++) begin
        if (clear_i[s]) begin
          ref_valid_q[s] <= '0;
        end
      end
      if ((issue_i && issue_taker_i) || join_i) begin
        ref_valid_q[take_slot_i][take_level_i] <= 1'b1;
      end
      if (issue_i) begin
        entry_row_valid_q[take_entry_i] <= issue_taker_i;
      end else if (join_i) begin
        entry_row_valid_q[take_entry_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((issue_i && issue_taker_i) || join_i) begin
      ref_row_q[take_slot_i][take_level_i] <= take_row;
    end
    if (issue_i || join_i) begin
      entry_row_q[take_entry_i] <= take_row;
    end
  end

  // Line RAM, one bank per beat, so that a whole line is read in one cycle
  for (genvar b = 0; b < BEATS; b++) begin : gen_bank
    cie_ram_1r1w #(
        .WIDTH(DATA_W),
        .DEPTH(ROWS)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (rbeat_valid_i && rbeat_beat_i == beat_idx_t'(b)),
        .wr_addr_i(row_addr(rbeat_level_i, entry_row_q[rbeat_entry_i])),
        .wr_data_i(rbeat_data_i),
        .rd_en_i  (read_en),
        .rd_addr_i(read_addr),
        .rd_data_o(read_line[b*(DATA_W/SLICE_W)+:DATA_W/SLICE_W])
    );
  end

  // Read port: the line of the picked fill first, then a tag request
  assign fill_read = fill_want_i && !fill_ready_o;
  assign tag_busy = (tag_read_q && (tag_level == '0 || !tag_req_ready_i)) || tag_sum_q
      || (tag_held_q && !tag_req_ready_i);
  assign tag_take_o = tag_want_i && !fill_read && !tag_busy;
  assign read_en = fill_read || tag_take_o;
  assign read_addr = fill_read ? row_addr(
      fill_level_i, ref_row_q[fill_slot_i][fill_level_i]
  ) : row_addr(
      tag_level_i, ref_row_q[tag_slot_i][tag_level_i]
  );

  // Tag stage. A node's request leaves with the line as it is read, and a
  // block's waits two more cycles for the sum of its minors.
  assign tag_level = tag_level_q;
  assign tag_line = tag_read_q ? read_line : tag_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_read_q <= 1'b0;
      tag_sum_q  <= 1'b0;
      tag_held_q <= 1'b0;
    end else begin
      tag_read_q <= tag_take_o;
      tag_sum_q  <= tag_read_q && tag_level == '0;
      if (tag_req_valid_o && tag_req_ready_i) begin
        tag_held_q <= 1'b0;
      end
      if ((tag_read_q && tag_level != '0 && !tag_req_ready_i) || tag_sum_q) begin
        tag_held_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_take_o) begin
      tag_stage_q <= tag_req_i;
      tag_page_q  <= tag_page_i;
      tag_slot_q  <= tag_slot_i;
      tag_level_q <= tag_level_i;
    end
    if (tag_read_q) begin
      tag_line_q <= read_line;
    end
  end

  // sum of a block's 64 minors, in groups of eight and then across the groups
  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < SUM_GROUPS; g++) begin
      logic [GROUP_SUM_W-1:0] group;
      group = '0;
      for (int unsigned m = 0; m < 8; m++) begin
        group = group + GROUP_SUM_W'(tag_line[MINOR_BASE+(8*g+m)*MINOR_W+:MINOR_W]);
      end
      group_sum_q[g] <= group;
    end
    minor_sum_q <= MINOR_SUM_W'(group_sum_q[0]) + MINOR_SUM_W'(group_sum_q[1])
        + MINOR_SUM_W'(group_sum_q[2]) + MINOR_SUM_W'(group_sum_q[3])
        + MINOR_SUM_W'(group_sum_q[4]) + MINOR_SUM_W'(group_sum_q[5])
        + MINOR_SUM_W'(group_sum_q[6]) + MINOR_SUM_W'(group_sum_q[7]);
  end

  assign tag_req_valid_o = (tag_read_q && tag_level != '0) || tag_held_q;

  always_comb begin
    tag_req_o = tag_stage_q;
    tag_req_o.content = tag_line;
    if (tag_level == '0) begin
      tag_req_o.epoch = tag_line[MAJOR_W-1:0];
      tag_req_o.nonce = 16'(minor_sum_q);
    end else begin
      tag_req_o.epoch = 64'(tag_line[63:7]);
      tag_req_o.nonce = 16'(tag_line[6:0]);
    end
  end

  // slot tag of the child below a node, for the walk's next level
  assign child_valid_o = tag_read_q && tag_level != '0;
  assign child_slot_o  = tag_slot_q;
  assign child_level_o = tag_level;
  assign child_tag_o   = slot_tag(read_line, parent_slot(tag_level - 1'b1, tag_page_q));

  // Fill stage. It holds the line of one slot and level until that slot
  // lets go of its rows.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
      fill_fresh_q <= 1'b0;
    end else begin
      fill_fresh_q <= fill_read;
      if (fill_read) begin
        fill_valid_q <= 1'b1;
      end else if (clear_i[fill_slot_q]) begin
        fill_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_read) begin
      fill_slot_q  <= fill_slot_i;
      fill_level_q <= fill_level_i;
    end
    if (fill_fresh_q) begin
      fill_line_q <= read_line;
    end
  end

  assign fill_ready_o = fill_valid_q && fill_slot_q == fill_slot_i && fill_level_q == fill_level_i;
  assign fill_line_o  = fill_fresh_q ? read_line : fill_line_q;

endmodule
