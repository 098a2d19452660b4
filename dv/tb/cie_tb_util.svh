// Cycle count and memory contents

// Round from a quarter cycle later, so that a call at either clock edge gives that edge's cycle.
function automatic longint unsigned now_cycle();
  return longint'($floor($realtime / CLOCK_PERIOD_NS + 0.25));
endfunction

function automatic longint unsigned splitmix64(longint unsigned a);
  longint unsigned z;
  z = a + 64'h9E37_79B9_7F4A_7C15;
  z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
  z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
  return z ^ (z >> 31);
endfunction

// Return the reset contents of one DRAM line
function automatic line_t initial_line(line_addr_t line);
  line_t value;
  longint unsigned base;
  base = longint'(line) << LINE_OFFSET_W;
  for (int word = 0; word < LINE_BYTES / 8; word++) begin
    value[word*64+:64] = splitmix64(base + 8 * word);
  end
  return value;
endfunction

function automatic line_addr_t line_of(addr_t addr);
  return addr[ADDR_W-1:LINE_OFFSET_W];
endfunction

// Bus-width chunk of its line that holds a byte address
function automatic int unsigned chunk_of(addr_t addr);
  return int'(addr[LINE_OFFSET_W-1:0]) / STRB_W;
endfunction

function automatic data_t random_data();
  data_t value;
  for (int word = 0; word < DATA_W / 32; word++) begin
    value[word*32+:32] = $urandom();
  end
  return value;
endfunction

function automatic line_t random_line();
  line_t value;
  for (int word = 0; word < LINE_W / 32; word++) begin
    value[word*32+:32] = $urandom();
  end
  return value;
endfunction

function automatic data_t expand_strobes(strb_t strb);
  data_t mask;
  for (int lane = 0; lane < STRB_W; lane++) begin
    mask[lane*8+:8] = {8{strb[lane]}};
  end
  return mask;
endfunction

// Whole 16-byte blocks that hold any of the bytes
function automatic line_mask_t block_expand(line_mask_t bytes);
  line_mask_t blocks = '0;
  for (int block = 0; block < LINE_BYTES / 16; block++) begin
    if (bytes[block*16+:16] != '0) blocks[block*16+:16] = '1;
  end
  return blocks;
endfunction

// Whole 16-byte blocks all of whose bytes are set
function automatic line_mask_t block_whole(line_mask_t bytes);
  line_mask_t blocks = '0;
  for (int block = 0; block < LINE_BYTES / 16; block++) begin
    if (bytes[block*16+:16] == '1) blocks[block*16+:16] = '1;
  end
  return blocks;
endfunction

function automatic line_t xts_crypt(bit encrypt, key_t key1, key_t key2, line_addr_t line,
                                    line_t value);
  line_t result;
  if (cie_dpi_xts_line(int'(encrypt), key1, key2, 64'(line), value, result) != 0) begin
    $display("ERROR  XTS helper failed on line %09h", line);
  end
  return result;
endfunction

function automatic string resp_name(logic [1:0] resp);
  case (resp)
    2'd0: return "OKAY";
    2'd1: return "EXOKAY";
    2'd2: return "SLVERR";
    default: return "DECERR";
  endcase
endfunction

// Pass and fail bookkeeping shared by every model
class cie_report;

  static int unsigned errors;
  static longint unsigned checks;
  static int unsigned max_errors = 20;

  static function void error(string message);
    errors++;
    if (errors <= max_errors) $display("ERROR  cycle %0d: %s", now_cycle(), message);
  endfunction

  static function void check(bit condition, string message);
    checks++;
    if (!condition) error(message);
  endfunction

  static function void info(string message);
    $display("INFO   cycle %0d: %s", now_cycle(), message);
  endfunction

endclass
