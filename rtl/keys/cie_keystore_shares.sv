// Working key share RAMs

module cie_keystore_shares
  import cie_pkg::*;
#(
    parameter  int unsigned ENTRIES = 2 * SLOTS,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // activation results, written at once
    input logic                  ks_work_valid_i,
    input logic    [ENTRY_W-1:0] ks_work_entry_i,
    input key256_t [ SHARES-1:0] ks_work_shares_i,

    // derivation reads, data two cycles after the grant
    input  logic                  ks_read_valid_i,
    input  logic    [ENTRY_W-1:0] ks_read_entry_i,
    output logic                  ks_read_grant_o,
    output key256_t [ SHARES-1:0] ks_read_shares_o,
    input  logic                  ks_read_hold_i,

    // entries holding a key or being loaded
    input logic [ENTRIES-1:0] ks_entry_live_i,

    // fresh bits for the refresh
    input  logic [RAND_W-1:0] rng_kst_bits_i,
    input  logic              rng_kst_valid_i,
    output logic              kst_rng_take_o
);

  localparam int unsigned KEY_W = 256;
  localparam int unsigned MASK_W = (SHARES - 1) * KEY_W;
  localparam int unsigned MASK_WORDS = MASK_W / RAND_W;
  localparam int unsigned MASK_COUNT_W = $clog2(MASK_WORDS + 1);
  localparam logic [ENTRY_W-1:0] LAST_ENTRY = ENTRY_W'(ENTRIES - 1);

  if (MASK_W % RAND_W != 0) begin : g_mask_check
    $error("refresh mask of %0d bits is not a multiple of RAND_W %0d", MASK_W, RAND_W);
  end

  logic [MASK_W-1:0] mask_q;
  logic [MASK_COUNT_W-1:0] mask_count_q;
  logic mask_full;
  logic mask_used;

  logic [ENTRY_W-1:0] walk_entry_q;
  logic walk_issue_q;
  logic walk_read_q;
  logic walk_keep_q;
  logic walk_busy;
  logic walk_live;
  logic walk_step;

  logic [ENTRIES-1:0] dirty_q;
  logic work_dirty_q;
  logic [ENTRY_W-1:0] work_entry_q;
  logic [ENTRIES-1:0] stale;
  logic [ENTRIES-1:0] stale_q;
  logic wipe_valid;
  logic [ENTRIES-1:0] stale_below;
  logic [ENTRIES-1:0] wipe_first;
  logic [ENTRY_W-1:0] wipe_entry;
  logic [ENTRIES-1:0] wipe_onehot;

  logic ram_enable;
  logic ram_write;
  logic [ENTRY_W-1:0] ram_entry;
  key256_t [SHARES-1:0] ram_write_shares;
  logic ram_enable_q;
  logic ram_write_q;
  logic [ENTRY_W-1:0] ram_entry_q;
  key256_t [SHARES-1:0] ram_write_shares_q;
  key256_t [SHARES-1:0] ram_read_shares;
  key256_t [SHARES-1:0] refreshed;

  logic refresh_read;
  logic refresh_write;
  logic wipe_write;

  // gather the refresh mask
  assign mask_full = (mask_count_q == MASK_COUNT_W'(MASK_WORDS));
  assign kst_rng_take_o = rng_kst_valid_i && !mask_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_count_q <= '0;
    end else if (mask_used) begin
      mask_count_q <= '0;
    end else if (kst_rng_take_o) begin
      mask_count_q <= mask_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (kst_rng_take_o) begin
      mask_q <= {mask_q[MASK_W-RAND_W-1:0], rng_kst_bits_i};
    end
  end

  // Share i < SHARES-1 takes mask word i and the last share takes their sum,
  // so the shares keep their XOR and no two shares meet.
  always_comb begin
    key256_t last_mask;
    last_mask = '0;
    for (int unsigned share = 0; share + 1 < SHARES; share++) begin
      refreshed[share] = ram_read_shares[share] ^ mask_q[KEY_W*share+:KEY_W];
      last_mask ^= mask_q[KEY_W*share+:KEY_W];
    end
    refreshed[SHARES-1] = ram_read_shares[SHARES-1] ^ last_mask;
  end

  // Pick the lowest stale entry to wipe from a register, because the live
  // bits are decoded from the LOAD state of every slot. An entry that turns
  // live in the cycle of its wipe is zeroed long before its activation result
  // is written, so the late view is safe.
  assign stale = dirty_q & ~ks_entry_live_i;
  assign wipe_valid = |stale_q;

  // Find the lowest stale entry through a prefix OR of log2(ENTRIES) levels.
  // A scan from the top entry down is mapped to a chain through every entry.
  always_comb begin
    stale_below = stale_q;
    for (int unsigned shift = 1; shift < ENTRIES; shift = shift * 2) begin
      stale_below = stale_below | (stale_below << shift);
    end
    wipe_first = stale_q & ~(stale_below << 1);
    wipe_entry = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (wipe_first[entry]) begin
        wipe_entry = wipe_entry | ENTRY_W'(entry);
      end
    end
    wipe_onehot = wipe_write ? wipe_first : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else begin
      stale_q <= stale & ~wipe_onehot;
    end
  end

  // Share the port in this order: activation result, the write half of a
  // refresh, a derivation read, a wipe, the read half of a refresh. The read
  // data is held for the derivation request, so nothing else may touch the
  // port while ks_read_hold_i is high. An activation result cannot arrive
  // then, because the masked unit is idle while the request waits.
  //
  // The port is registered in front of the RAMs, so read data arrives two
  // cycles after the choice. A refresh keeps the port for both cycles, and an
  // activation result in the first one cancels its write half, which would
  // otherwise put the older shares back.
  assign walk_live = ks_entry_live_i[walk_entry_q];
  assign walk_busy = walk_issue_q || walk_read_q;
  assign refresh_write = walk_read_q && walk_keep_q && walk_live && !ks_work_valid_i;
  assign ks_read_grant_o = ks_read_valid_i && !ks_read_hold_i && !ks_work_valid_i && !walk_busy;
  assign wipe_write = wipe_valid && !ks_read_hold_i && !ks_work_valid_i && !walk_busy
      && !ks_read_valid_i;
  assign refresh_read = mask_full && walk_live && !ks_read_hold_i && !ks_work_valid_i
      && !walk_busy && !ks_read_valid_i && !wipe_valid;
  assign mask_used = refresh_write;

  // A refresh whose write loses the port is read again later with the same mask.
  assign walk_step = refresh_write || !walk_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_entry_q <= '0;
      walk_issue_q <= 1'b0;
      walk_read_q  <= 1'b0;
      walk_keep_q  <= 1'b0;
    end else begin
      walk_issue_q <= refresh_read;
      walk_read_q  <= walk_issue_q;
      walk_keep_q  <= walk_issue_q && walk_live && !ks_work_valid_i;
      if (walk_step) begin
        walk_entry_q <= (walk_entry_q == LAST_ENTRY) ? '0 : walk_entry_q + 1'b1;
      end
    end
  end

  // Mark an activation result's entry a cycle after its write is chosen, to
  // keep the LOAD slot off the dirty bits. The entry is live in the cycle of
  // the result, so the wipe pick of the next cycle cannot hold it, and a later
  // wipe sees the mark.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_dirty_q <= 1'b0;
      work_entry_q <= '0;
    end else begin
      work_dirty_q <= ks_work_valid_i;
      if (ks_work_valid_i) begin
        work_entry_q <= ks_work_entry_i;
      end
    end
  end

  // Entries that may still hold key material. The RAMs keep their contents
  // through a reset, so every entry is wiped once after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q <= '1;
    end else begin
      if (wipe_write) begin
        dirty_q[wipe_entry] <= 1'b0;
      end
      if (work_dirty_q) begin
        dirty_q[work_entry_q] <= 1'b1;
      end
      if (refresh_write) begin
        dirty_q[walk_entry_q] <= 1'b1;
      end
    end
  end

  // drive the port
  always_comb begin
    ram_enable = 1'b1;
    ram_write = 1'b1;
    ram_entry = walk_entry_q;
    ram_write_shares = '0;
    if (ks_work_valid_i) begin
      ram_entry = ks_work_entry_i;
      ram_write_shares = ks_work_shares_i;
    end else if (refresh_write) begin
      ram_write_shares = refreshed;
    end else if (ks_read_grant_o) begin
      ram_write = 1'b0;
      ram_entry = ks_read_entry_i;
    end else if (wipe_write) begin
      ram_entry = wipe_entry;
    end else if (refresh_read) begin
      ram_write = 1'b0;
    end else begin
      ram_enable = 1'b0;
      ram_write  = 1'b0;
    end
  end

  // Register the port, because its address and enables fan out to every
  // macro of the share RAMs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_enable_q <= 1'b0;
      ram_write_q  <= 1'b0;
      ram_entry_q  <= '0;
    end else begin
      ram_enable_q <= ram_enable;
      ram_write_q  <= ram_write;
      ram_entry_q  <= ram_entry;
    end
  end

  // Load the write data in every cycle, without an enable on its wide
  // register, so that it holds zeros between writes.
  always_ff @(posedge clk_i) begin
    ram_write_shares_q <= ram_write_shares;
  end

  // one RAM per share
  for (genvar share = 0; share < SHARES; share++) begin : g_share
    cie_ram_1p #(
        .WIDTH(KEY_W),
        .DEPTH(ENTRIES)
    ) u_ram (
        .clk_i    (clk_i),
        .en_i     (ram_enable_q),
        .wr_i     (ram_write_q),
        .addr_i   (ram_entry_q),
        .wr_data_i(ram_write_shares_q[share]),
        .rd_data_o(ram_read_shares[share])
    );
  end

  assign ks_read_shares_o = ram_read_shares;

endmodule
