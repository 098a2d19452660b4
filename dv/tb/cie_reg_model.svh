// Register shadow for line outcomes

class cie_reg_model;

  bit [1:0] default_policy;
  bit [7:0] default_key_id;
  bit [31:0] region_base[REGIONS];
  bit [31:0] region_limit[REGIONS];
  bit [31:0] region_cfg[REGIONS];
  bit [ADDR_W-1:0] ctr_base;
  bit [ADDR_W-1:0] tag_base;
  bit [ADDR_W-1:0] tree_base;
  bit [ADDR_W-1:0] prot_base;

  // XTS keys as the test has loaded them, either while a load or a zeroize is undecided
  typedef enum bit [1:0] {
    KEY_NONE,
    KEY_EITHER,
    KEY_READY
  } key_state_e;
  key_state_e key_state[KEY_IDS];
  key_t key1[KEY_IDS];
  key_t key2[KEY_IDS];

  // Fault log entry as FAULT_DATA0 and FAULT_DATA1 show it
  localparam bit [3:0] FAULT_DATA_MEMORY = 4'd6;
  localparam bit [3:0] FAULT_KEY_WAIT = 4'd8;
  typedef struct packed {
    line_addr_t line;
    bit [7:0] id;
    bit [6:0] slot;
    bit write;
    bit [3:0] kind;
  } fault_t;

  function new();
    reset();
  endfunction

  function void reset();
    default_policy = POLICY_BYPASS;
    default_key_id = '0;
    foreach (region_cfg[index]) begin
      region_base[index]  = '0;
      region_limit[index] = '0;
      region_cfg[index]   = '0;
    end
    ctr_base  = '0;
    tag_base  = '0;
    tree_base = '0;
    prot_base = '0;
    foreach (key_state[index]) key_state[index] = KEY_NONE;
  endfunction

  // Derive the XTS pair of a master key and hold it for the slot
  function void set_key(int unsigned slot, key_t master);
    if (cie_dpi_xts_key_pair(master, key1[slot], key2[slot]) != 0) begin
      $display("ERROR  XTS key pair of slot %0d not computed", slot);
    end
  endfunction

  // Track a register write that the engine accepted
  function void write(bit [APB_ADDR_W-1:0] address, bit [31:0] data);
    if (address >= REG_REGION_BASE) begin
      int unsigned offset = 32'(address - REG_REGION_BASE);
      int unsigned index = offset / REG_REGION_STRIDE;
      int unsigned field = offset % REG_REGION_STRIDE;
      if (index < REGIONS) begin
        case (field)
          0: region_base[index] = data;
          4: region_limit[index] = data;
          8: region_cfg[index] = data;
          default: ;
        endcase
      end
      return;
    end
    case (address)
      REG_DEFAULT_POLICY: begin
        default_policy = data[1:0];
        default_key_id = data[15:8];
      end
      REG_CTR_BASE_LO: ctr_base[31:0] = data;
      REG_CTR_BASE_HI: ctr_base[ADDR_W-1:32] = data[ADDR_W-33:0];
      REG_TAG_BASE_LO: tag_base[31:0] = data;
      REG_TAG_BASE_HI: tag_base[ADDR_W-1:32] = data[ADDR_W-33:0];
      REG_TREE_BASE_LO: tree_base[31:0] = data;
      REG_TREE_BASE_HI: tree_base[ADDR_W-1:32] = data[ADDR_W-33:0];
      REG_PROT_BASE_LO: prot_base[31:0] = data;
      REG_PROT_BASE_HI: prot_base[ADDR_W-1:32] = data[ADDR_W-33:0];
      default: ;
    endcase
  endfunction

  static function bit in_area(bit [ADDR_W-1:0] base, int unsigned size_log2, line_addr_t line);
    bit [ADDR_W-1:0] address;
    bit [ADDR_W-1:0] mask;
    if (!base[0]) return 1'b0;
    address = {line, {LINE_OFFSET_W{1'b0}}};
    mask = '1;
    mask = mask << size_log2;
    return (address & mask) == (base & mask);
  endfunction

  function bit in_metadata(line_addr_t line);
    return in_area(ctr_base, CTR_AREA_LOG2, line) || in_area(tag_base, TAG_AREA_LOG2, line) ||
        in_area(tree_base, TREE_AREA_LOG2, line);
  endfunction

  // Policy of a line, lowest matching region first
  function bit [1:0] policy(line_addr_t line);
    bit [31:0] page;
    page = 32'(line >> (PAGE_OFFSET_W - LINE_OFFSET_W));
    for (int index = 0; index < REGIONS; index++) begin
      if (region_cfg[index][0] && page >= region_base[index] && page <= region_limit[index]) begin
        return region_cfg[index][5:4];
      end
    end
    return default_policy;
  endfunction

  function bit [7:0] key_id(line_addr_t line);
    bit [31:0] page;
    page = 32'(line >> (PAGE_OFFSET_W - LINE_OFFSET_W));
    for (int index = 0; index < REGIONS; index++) begin
      if (region_cfg[index][0] && page >= region_base[index] && page <= region_limit[index]) begin
        return region_cfg[index][15:8];
      end
    end
    return default_key_id;
  endfunction

  function bit xts(line_addr_t line);
    return !in_metadata(line) && policy(line) == POLICY_XTS;
  endfunction

  function bit xts_ready(line_addr_t line);
    return xts(line) && key_state[key_id(line)] == KEY_READY;
  endfunction

  function bit either(line_addr_t line);
    return xts(line) && key_state[key_id(line)] == KEY_EITHER;
  endfunction

  static function bit [31:0] fault_data0(fault_t fault);
    return {fault.line[25:0], 6'd0};
  endfunction

  static function bit [31:0] fault_data1(fault_t fault);
    return {1'b1, 3'b000, fault.kind, fault.write, fault.slot, fault.id, fault.line[33:26]};
  endfunction

  function fault_t fault_entry(line_addr_t line, bit [7:0] id, bit write, bit [3:0] kind);
    fault_t fault;
    fault.line = line;
    fault.id = id;
    fault.slot = 7'(key_id(line));
    fault.write = write;
    fault.kind = kind;
    return fault;
  endfunction

  // Lookup refusals that count in no policy counter
  function bit access_fault(line_addr_t line);
    if (in_metadata(line)) return 1'b1;
    if (policy(line) == POLICY_RESERVED) return 1'b1;
    return policy(line) == POLICY_CTR && !in_area(prot_base, PROT_WINDOW_LOG2, line);
  endfunction

  // Counter mode is not modelled, so only bypass lines and XTS lines with a key reach memory
  function bit refused(line_addr_t line);
    if (in_metadata(line)) return 1'b1;
    if (policy(line) == POLICY_XTS) return key_state[key_id(line)] == KEY_NONE;
    return policy(line) != POLICY_BYPASS;
  endfunction

endclass

// Interrupt output, copied from the top every cycle
class cie_irq_line;
  static bit level;
endclass
