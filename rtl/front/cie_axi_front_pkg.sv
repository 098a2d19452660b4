// AXI front end types and beat arithmetic

package cie_axi_front_pkg;

  import cie_pkg::*;

  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned RUN_COUNT_W = 8;
  localparam int unsigned WINDOW_LINES_W = 4;

  typedef logic [LINE_OFFSET_W-1:0] line_offset_t;
  typedef logic [RUN_COUNT_W-1:0] run_count_t;
  typedef logic [WINDOW_LINES_W-1:0] window_lines_t;

  // accepted AR or AW
  typedef struct packed {
    logic write;
    axi_id_t id;
    addr_t addr;
    logic [AXI_LEN_W-1:0] len;
    logic [2:0] size;
    axi_burst_e burst;
  } axi_burst_t;

  // burst as the splitter walks it, one run per line
  typedef struct packed {
    logic write;
    axi_id_t id;
    line_addr_t line_addr;
    line_offset_t offset;
    line_offset_t first_wrap_mask;
    logic [2:0] size;
    logic error;
    logic window_wrap;
    window_lines_t window_mask;
    run_count_t runs_m1;
    line_offset_t first_beats_m1;
    line_offset_t middle_beats_m1;
    line_offset_t last_beats_m1;
  } split_burst_t;

  // reserved write run waiting for its W beats
  typedef struct packed {
    trk_idx_t  idx;
    run_desc_t desc;
  } write_run_t;

  // size in bytes minus one, saturated at a line
  function automatic line_offset_t size_mask(logic [2:0] size);
    return ~({LINE_OFFSET_W{1'b1}} << size);
  endfunction

  // byte address within the line of beat k of a run
  function automatic line_offset_t run_beat_offset(line_offset_t offset, line_offset_t wrap_mask,
                                                   logic [2:0] size, line_offset_t beat);
    line_offset_t step;
    step = beat << size;
    return (offset & ~wrap_mask) | ((offset + step) & wrap_mask);
  endfunction

  // internal beat that holds a byte address
  function automatic beat_idx_t offset_chunk(line_offset_t offset);
    return beat_idx_t'({1'b0, offset} >> BEAT_SIZE);
  endfunction

  // byte lanes of one transfer, only the first beat of a burst may start unaligned
  function automatic strb_t beat_lanes(logic [BEAT_SIZE-1:0] lane, logic [2:0] size,
                                       logic unaligned);
    logic [BEAT_SIZE-1:0] mask;
    logic [BEAT_SIZE-1:0] high;
    logic [BEAT_SIZE-1:0] start;
    mask  = ~({BEAT_SIZE{1'b1}} << size);
    high  = lane | mask;
    start = unaligned ? lane : (lane & ~mask);
    return ({STRB_W{1'b1}} << start) & ({STRB_W{1'b1}} >> (BEAT_SIZE'(STRB_W - 1) - high));
  endfunction

  // error bursts are answered without memory access
  function automatic logic burst_is_error(axi_burst_e burst, logic [AXI_LEN_W-1:0] len,
                                          logic [2:0] size, line_offset_t offset);
    logic wrap_length_ok;
    wrap_length_ok = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
    case (burst)
      AXI_BURST_INCR: return size > 3'(BEAT_SIZE);
      AXI_BURST_WRAP:
      return (size > 3'(BEAT_SIZE)) || !wrap_length_ok || ((offset & size_mask(size)) != '0);
      default: return 1'b1;
    endcase
  endfunction

  // run count and beats per run of one burst
  function automatic split_burst_t split_decode(axi_burst_t burst);
    split_burst_t split;
    line_offset_t offset;
    logic [14:0] incr_end;
    logic [10:0] wrap_bytes;
    line_offset_t wrap_window_offset;
    line_offset_t full_line_m1;

    offset = burst.addr[LINE_OFFSET_W-1:0];
    full_line_m1 = line_offset_t'(6'h3f >> burst.size);
    incr_end = (15'(burst.len) << burst.size) + 15'(offset | size_mask(burst.size));
    wrap_bytes = 11'(burst.len[3:0] + 5'd1) << burst.size;
    wrap_window_offset = offset & line_offset_t'(wrap_bytes - 11'd1);

    split.write = burst.write;
    split.id = burst.id;
    split.line_addr = burst.addr[ADDR_W-1:LINE_OFFSET_W];
    split.offset = offset;
    split.first_wrap_mask = '1;
    split.size = burst.size;
    split.error = burst_is_error(burst.burst, burst.len, burst.size, offset);
    split.window_wrap = 1'b0;
    split.window_mask = '0;
    split.middle_beats_m1 = full_line_m1;

    if (split.error) begin
      // one error run per 64 beats
      split.runs_m1 = run_count_t'(burst.len >> LINE_OFFSET_W);
      split.middle_beats_m1 = '1;
      split.last_beats_m1 = burst.len[LINE_OFFSET_W-1:0];
      split.first_beats_m1 = (split.runs_m1 == '0) ? burst.len[LINE_OFFSET_W-1:0] : '1;
    end else if (burst.burst == AXI_BURST_WRAP && wrap_bytes <= 11'(LINE_BYTES)) begin
      // wrap window inside one line
      split.runs_m1 = '0;
      split.first_beats_m1 = burst.len[LINE_OFFSET_W-1:0];
      split.last_beats_m1 = burst.len[LINE_OFFSET_W-1:0];
      if (wrap_window_offset != '0) begin
        split.first_wrap_mask = line_offset_t'(wrap_bytes - 11'd1);
      end
    end else if (burst.burst == AXI_BURST_WRAP) begin
      // wrap window over several lines, the start line is visited twice if entered mid-line
      split.window_wrap = 1'b1;
      split.window_mask = window_lines_t'((wrap_bytes >> LINE_OFFSET_W) - 11'd1);
      split.runs_m1 = run_count_t'(split.window_mask) + run_count_t'(offset != '0);
      split.first_beats_m1 = (~offset) >> burst.size;
      split.last_beats_m1 = (offset != '0) ? (offset >> burst.size) - 6'd1 : full_line_m1;
    end else begin
      split.runs_m1 = run_count_t'(incr_end >> LINE_OFFSET_W);
      split.last_beats_m1 = incr_end[LINE_OFFSET_W-1:0] >> burst.size;
      split.first_beats_m1 = (split.runs_m1 == '0) ? burst.len[LINE_OFFSET_W-1:0]
                                                   : ((~offset) >> burst.size);
    end

    return split;
  endfunction

endpackage
