// Metadata cache

module cie_mdc
  import cie_pkg::*;
  import cie_mdc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // counter blocks and tree nodes
    input  logic               eng_mdc_lookup_valid_i,
    input  mdc_lookup_t        eng_mdc_lookup_i,
    output logic               mdc_eng_lookup_valid_o,
    output mdc_lookup_answer_t mdc_eng_lookup_o,
    input  logic               eng_mdc_release_valid_i,
    input  mdc_line_t          eng_mdc_release_line_i,
    input  logic               eng_mdc_update_valid_i,
    output logic               mdc_eng_update_ready_o,
    input  mdc_update_t        eng_mdc_update_i,
    output logic               mdc_eng_update_answer_valid_o,
    output mdc_update_answer_t mdc_eng_update_answer_o,
    input  logic               eng_mdc_read_valid_i,
    output logic               mdc_eng_read_ready_o,
    input  mdc_read_t          eng_mdc_read_i,
    output logic               mdc_eng_read_answer_valid_o,
    output mdc_read_answer_t   mdc_eng_read_answer_o,
    input  logic               eng_mdc_fill_valid_i,
    output logic               mdc_eng_fill_ready_o,
    input  mdc_fill_t          eng_mdc_fill_i,
    input  logic               eng_mdc_fill_clean_only_i,
    input  logic               eng_mdc_refuse_held_i,
    output logic               mdc_eng_evict_valid_o,
    input  logic               eng_mdc_evict_ready_i,
    output mdc_evict_t         mdc_eng_evict_o,
    output logic               mdc_eng_fill_refused_o,
    output logic               mdc_eng_fill_blocked_o,
    input  logic               eng_mdc_invalidate_i,

    // data tags
    input  logic           eng_mdc_tag_write_valid_i,
    output logic           mdc_eng_tag_write_ready_o,
    input  ctr_tag_write_t eng_mdc_tag_write_i,
    input  logic           eng_mdc_tag_fill_valid_i,
    output logic           mdc_eng_tag_fill_ready_o,
    input  tag_fill_t      eng_mdc_tag_fill_i,
    input  logic           eng_mdc_tag_lookup_valid_i,
    output logic           mdc_eng_tag_lookup_ready_o,
    input  tag_lookup_t    eng_mdc_tag_lookup_i,
    output logic           mdc_eng_tag_answer_valid_o,
    output tag_answer_t    mdc_eng_tag_answer_o,
    output logic           mdc_eng_tag_writeback_valid_o,
    input  logic           eng_mdc_tag_writeback_ready_i,
    output tag_writeback_t mdc_eng_tag_writeback_o,
    input  logic           eng_mdc_tag_ack_valid_i,
    input  tag_hold_idx_t  eng_mdc_tag_ack_entry_i,
    input  logic           eng_mdc_tag_invalidate_i
);

  cie_mdc_lines u_lines (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .eng_mdc_lookup_valid_i       (eng_mdc_lookup_valid_i),
      .eng_mdc_lookup_i             (eng_mdc_lookup_i),
      .mdc_eng_lookup_valid_o       (mdc_eng_lookup_valid_o),
      .mdc_eng_lookup_o             (mdc_eng_lookup_o),
      .eng_mdc_release_valid_i      (eng_mdc_release_valid_i),
      .eng_mdc_release_line_i       (eng_mdc_release_line_i),
      .eng_mdc_update_valid_i       (eng_mdc_update_valid_i),
      .mdc_eng_update_ready_o       (mdc_eng_update_ready_o),
      .eng_mdc_update_i             (eng_mdc_update_i),
      .mdc_eng_update_answer_valid_o(mdc_eng_update_answer_valid_o),
      .mdc_eng_update_answer_o      (mdc_eng_update_answer_o),
      .eng_mdc_read_valid_i         (eng_mdc_read_valid_i),
      .mdc_eng_read_ready_o         (mdc_eng_read_ready_o),
      .eng_mdc_read_i               (eng_mdc_read_i),
      .mdc_eng_read_answer_valid_o  (mdc_eng_read_answer_valid_o),
      .mdc_eng_read_answer_o        (mdc_eng_read_answer_o),
      .eng_mdc_fill_valid_i         (eng_mdc_fill_valid_i),
      .mdc_eng_fill_ready_o         (mdc_eng_fill_ready_o),
      .eng_mdc_fill_i               (eng_mdc_fill_i),
      .eng_mdc_fill_clean_only_i    (eng_mdc_fill_clean_only_i),
      .eng_mdc_refuse_held_i        (eng_mdc_refuse_held_i),
      .mdc_eng_evict_valid_o        (mdc_eng_evict_valid_o),
      .eng_mdc_evict_ready_i        (eng_mdc_evict_ready_i),
      .mdc_eng_evict_o              (mdc_eng_evict_o),
      .mdc_eng_fill_refused_o       (mdc_eng_fill_refused_o),
      .mdc_eng_fill_blocked_o       (mdc_eng_fill_blocked_o),
      .eng_mdc_invalidate_i         (eng_mdc_invalidate_i)
  );

  cie_mdc_tags u_tags (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .eng_mdc_tag_write_valid_i    (eng_mdc_tag_write_valid_i),
      .mdc_eng_tag_write_ready_o    (mdc_eng_tag_write_ready_o),
      .eng_mdc_tag_write_i          (eng_mdc_tag_write_i),
      .eng_mdc_tag_fill_valid_i     (eng_mdc_tag_fill_valid_i),
      .mdc_eng_tag_fill_ready_o     (mdc_eng_tag_fill_ready_o),
      .eng_mdc_tag_fill_i           (eng_mdc_tag_fill_i),
      .eng_mdc_tag_lookup_valid_i   (eng_mdc_tag_lookup_valid_i),
      .mdc_eng_tag_lookup_ready_o   (mdc_eng_tag_lookup_ready_o),
      .eng_mdc_tag_lookup_i         (eng_mdc_tag_lookup_i),
      .mdc_eng_tag_answer_valid_o   (mdc_eng_tag_answer_valid_o),
      .mdc_eng_tag_answer_o         (mdc_eng_tag_answer_o),
      .mdc_eng_tag_writeback_valid_o(mdc_eng_tag_writeback_valid_o),
      .eng_mdc_tag_writeback_ready_i(eng_mdc_tag_writeback_ready_i),
      .mdc_eng_tag_writeback_o      (mdc_eng_tag_writeback_o),
      .eng_mdc_tag_ack_valid_i      (eng_mdc_tag_ack_valid_i),
      .eng_mdc_tag_ack_entry_i      (eng_mdc_tag_ack_entry_i),
      .eng_mdc_tag_invalidate_i     (eng_mdc_tag_invalidate_i)
  );

endmodule
