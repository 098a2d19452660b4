// Page-key cache

module cie_pkc
  import cie_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // lookups and pins from the tracker
    input  logic        trk_pkc_lookup_valid_i,
    output logic        pkc_trk_lookup_ready_o,
    input  pkc_lookup_t trk_pkc_lookup_i,
    output logic        pkc_trk_answer_valid_o,
    output pkc_answer_t pkc_trk_answer_o,
    input  logic        trk_pkc_release_valid_i,
    input  pkc_idx_t    trk_pkc_release_entry_i,

    // key reads, data one cycle after the read
    input  logic          trk_pkc_issue_rd_valid_i,
    input  pkc_idx_t      trk_pkc_issue_rd_entry_i,
    output key256_t       pkc_trk_issue_key_o,
    input  logic          trk_pkc_data_rd_valid_i,
    input  pkc_idx_t      trk_pkc_data_rd_entry_i,
    output xts_data_key_t pkc_trk_data_key_o,

    // derivations through the key store
    output logic                         pkc_ks_derive_valid_o,
    input  logic                         ks_pkc_derive_ready_i,
    output ks_derive_req_t               pkc_ks_derive_o,
    input  gen_t           [  SLOTS-1:0] ks_pkc_gen_i,
    input  logic           [KEY_IDS-1:0] ks_pkc_xts_valid_i,
    output logic           [  SLOTS-1:0] pkc_ks_slot_pinned_o,
    input  logic                         ks_zeroize_valid_i,
    input  slot_t                        ks_zeroize_slot_i,
    input  logic                         mdu_pkc_key_valid_i,
    input  mdu_session_t                 mdu_pkc_key_i,

    // install through the AES side lane: final round key pair of K1
    output logic    pkc_aes_side_valid_o,
    input  logic    aes_pkc_side_ready_i,
    output key256_t pkc_aes_side_key_o,
    input  logic    aes_pkc_side_done_i,
    input  key256_t aes_pkc_side_final_pair_i,

    // key-wait limit
    input logic [31:0] regs_pkc_key_wait_limit_i,
    input logic        rng_pkc_stalled_i
);

endmodule
