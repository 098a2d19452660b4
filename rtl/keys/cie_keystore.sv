// Key store

module cie_keystore
  import cie_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // share words and commands from the register file
    input  logic              regs_ks_share_we_i,
    input  logic       [ 3:0] regs_ks_share_word_i,
    input  logic       [31:0] regs_ks_share_data_i,
    input  logic              regs_ks_cmd_valid_i,
    input  key_cmd_t          regs_ks_cmd_i,
    output ks_status_t        ks_regs_status_o,
    output logic              ks_regs_load_done_o,

    // tree state, not built yet
    input logic tree_ks_ready_i,

    // fresh bits for share refresh
    input  logic [RAND_W-1:0] rng_kst_bits_i,
    input  logic              rng_kst_valid_i,
    output logic              kst_rng_take_o,

    // masked derivation unit
    output logic                     ks_mdu_req_valid_o,
    input  logic                     mdu_ks_req_ready_i,
    output mdu_req_t                 ks_mdu_req_o,
    output key256_t  [   SHARES-1:0] ks_mdu_key_shares_o,
    output logic                     ks_mdu_abort_o,
    input  logic                     mdu_ks_work_valid_i,
    input  key256_t  [   SHARES-1:0] mdu_ks_work_shares_i,
    input  logic     [MDU_TAG_W-1:0] mdu_ks_work_tag_i,

    // derivations for the page-key cache
    input  logic                         pkc_ks_derive_valid_i,
    output logic                         ks_pkc_derive_ready_o,
    input  ks_derive_req_t               pkc_ks_derive_i,
    output gen_t           [  SLOTS-1:0] ks_pkc_gen_o,
    output logic           [KEY_IDS-1:0] ks_pkc_xts_valid_o,
    input  logic           [  SLOTS-1:0] pkc_ks_slot_pinned_i,

    // zeroize broadcast
    output logic  ks_zeroize_valid_o,
    output slot_t ks_zeroize_slot_o
);

endmodule
