// Tracker types and helpers

package cie_tracker_pkg;

  import cie_pkg::*;

  // line buffers hold BEATS words per entry
  localparam int unsigned BUF_DEPTH = TRACKERS * BEATS;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int unsigned BEAT_SHIFT = $clog2(BEATS);

  // memory write indices waiting for their beats
  localparam int unsigned WRITE_QUEUE_DEPTH = 8;

  typedef logic [TRACKERS-1:0] trk_vec_t;
  typedef logic [BUF_ADDR_W-1:0] buf_addr_t;

  // control flags of one entry, reset
  typedef struct packed {
    logic inserted;
    logic write;
    logic no_mem;
    logic error;
    logic wdata_done;
    logic started;
    logic mem_done;
    logic released;
    logic head;
    logic picked;
    logic responded;
    logic id_tail;
    logic id_succ_valid;
    logic line_tail;
    logic line_pred_valid;
    logic line_pred_read;
  } entry_ctl_t;

  // request fields and links of one entry, qualified by the flags
  typedef struct packed {
    line_addr_t line_addr;
    axi_id_t id;
    run_desc_t desc;
    trk_idx_t id_succ;
    trk_idx_t line_pred;
  } entry_info_t;

  // read response fields carried beside the line data
  typedef struct packed {
    axi_id_t id;
    logic error;
    run_desc_t desc;
  } rresp_side_t;

  function automatic buf_addr_t buf_addr(trk_idx_t idx, beat_idx_t beat);
    buf_addr_t addr;
    addr = buf_addr_t'(idx) << BEAT_SHIFT;
    if (BEATS > 1) begin
      addr = addr | buf_addr_t'(beat);
    end
    return addr;
  endfunction

  function automatic trk_vec_t first_one(trk_vec_t vec);
    return vec & (~vec + trk_vec_t'(1));
  endfunction

  function automatic trk_idx_t encode(trk_vec_t onehot);
    trk_idx_t idx;
    idx = '0;
    for (int unsigned i = 0; i < TRACKERS; i++) begin
      if (onehot[i]) begin
        idx = idx | trk_idx_t'(i);
      end
    end
    return idx;
  endfunction

  function automatic trk_vec_t decode(trk_idx_t idx);
    return trk_vec_t'(1) << idx;
  endfunction

endpackage
