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
