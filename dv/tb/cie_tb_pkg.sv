// Testbench models and tests

// Testbench arithmetic mixes address, int and longint widths freely, so width
// warnings are off for this package only.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

package cie_tb_pkg;

  timeunit 1ns; timeprecision 1ps;

  import cie_pkg::*;

  localparam real CLOCK_PERIOD_NS = 2.222;
  localparam int unsigned DRAM_LATENCY = 45;
  localparam string BUILD_NAME = (DATA_W == 512) ? "large" : "small";

  // channel rate is 8 beats every 9 cycles in both builds
  localparam int unsigned CHANNEL_BEATS = 8;
  localparam int unsigned CHANNEL_CYCLES = 9;
  localparam real CHANNEL_LINES_PER_CYCLE = real'(CHANNEL_BEATS) / real'(CHANNEL_CYCLES * BEATS);

  typedef bit [LINE_W-1:0] line_t;
  typedef bit [LINE_BYTES-1:0] line_mask_t;
  typedef bit [255:0] key_t;

  // XTS from the C model's OpenSSL code, for the testbench's own expectations
  import "DPI-C" function int cie_dpi_xts_key_pair(
    input  key_t master,
    output key_t key1,
    output key_t key2
  );
  import "DPI-C" function int cie_dpi_xts_line(
    input int encrypt,
    input key_t key1,
    input key_t key2,
    input longint unsigned line_addr,
    input line_t in_line,
    output line_t out_line
  );

  // Counter mode from the C model, for the testbench's own expectations and the nonce set
  typedef bit [95:0] epoch_t;
  typedef bit [63:0] tag_t;
  import "DPI-C" function int cie_dpi_tree_epoch_known(output epoch_t epoch);
  import "DPI-C" function longint unsigned cie_dpi_nonce_count();
  import "DPI-C" function longint unsigned cie_dpi_ctr_unchecked();
  import "DPI-C" function longint unsigned cie_dpi_ctr_jobs();
  import "DPI-C" function int cie_dpi_ctr_counter(
    input longint unsigned line_addr,
    output longint unsigned major,
    output int minor
  );
  import "DPI-C" function int cie_dpi_ctr_working_key(
    input  key_t   master,
    input  epoch_t epoch,
    output key_t   working
  );
  import "DPI-C" function int cie_dpi_ctr_line_seal(
    input key_t data_key,
    input longint unsigned line_addr,
    input longint unsigned major,
    input int minor,
    input line_t plain,
    output line_t cipher,
    output tag_t tag
  );

  // Raw entropy bit, random unless a test holds it stuck
  class cie_entropy;
    static bit stuck;
    static bit stuck_value;
  endclass

  // Scoreboard totals, copied from its outputs every cycle
  class cie_scoreboard_totals;
    static int unsigned responses;
    static int unsigned rbeats;
    static int unsigned mem_wbeats;
  endclass

  // Derivation unit activity, counted every cycle from the unit's ports. The counts are
  // also kept as they stood at the last LLC response, so that a stream's share ends there.
  class cie_mdu_activity;
    static longint unsigned busy_cycles;
    static longint unsigned jobs;
    static longint unsigned session_keys;
    static longint unsigned busy_at_response;
    static longint unsigned jobs_at_response;
    static longint unsigned keys_at_response;
  endclass

  `include "cie_tb_util.svh"
  `include "cie_axi_txn.svh"
  `include "cie_reg_model.svh"
  `include "cie_dram_model.svh"
  `include "cie_llc_master.svh"
  `include "cie_apb_master.svh"
  `include "cie_env.svh"
  `include "cie_tests.svh"

endpackage

// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
