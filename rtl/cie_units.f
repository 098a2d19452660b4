rtl/pkg/cie_pkg.sv
rtl/lib/cie_sync.sv
rtl/lib/cie_reset_sync.sv
rtl/lib/cie_ram_1r1w.sv
rtl/lib/cie_ram_1p.sv
rtl/lib/cie_fifo.sv
rtl/rng/cie_rng_pkg.sv
rtl/rng/cie_rng_health.sv
rtl/rng/cie_rng_pool.sv
rtl/rng/cie_rng_trivium.sv
rtl/rng/cie_rng_drbg.sv
rtl/rng/cie_rng.sv
rtl/mdu/cie_mdu_pkg.sv
rtl/mdu/cie_mdu_dom_mul.sv
rtl/mdu/cie_mdu_sbox.sv
rtl/mdu/cie_mdu.sv
rtl/aes/cie_aes_pkg.sv
rtl/aes/cie_aes_round.sv
rtl/aes/cie_aes_key_step.sv
rtl/aes/cie_aes_stage.sv
rtl/aes/cie_aes_pipeline.sv
rtl/aes/cie_aes_side_arb.sv
rtl/front/cie_axi_front_pkg.sv
rtl/front/cie_axi_front_split.sv
rtl/front/cie_axi_front_wdata.sv
rtl/front/cie_axi_front_rdata.sv
rtl/front/cie_axi_front_bresp.sv
rtl/front/cie_axi_front.sv
rtl/regs/cie_fault_log.sv
rtl/regs/cie_lockdown.sv
rtl/regs/cie_counters.sv
rtl/regs/cie_regfile.sv
rtl/regs/cie_region_lookup.sv
rtl/keys/cie_keystore_shares.sv
rtl/keys/cie_keystore.sv
rtl/pkc/cie_pkc_pkg.sv
rtl/pkc/cie_pkc_waiters.sv
rtl/pkc/cie_pkc_tagger.sv
rtl/pkc/cie_pkc_queue.sv
rtl/pkc/cie_pkc_derive.sv
rtl/pkc/cie_pkc.sv
rtl/tracker/cie_tracker_pkg.sv
rtl/tracker/cie_tracker_arbiter.sv
rtl/tracker/cie_tracker_pick.sv
rtl/tracker/cie_tracker_alloc.sv
rtl/tracker/cie_tracker_stream.sv
rtl/tracker/cie_tracker_entries.sv
rtl/tracker/cie_tracker_xts.sv
rtl/tracker/cie_tracker_reenc.sv
rtl/tracker/cie_tracker_land.sv
rtl/tracker/cie_tracker.sv
rtl/mem/cie_mem_port.sv
rtl/ghash/cie_ghash.sv
rtl/mdc/cie_mdc_pkg.sv
rtl/mdc/cie_mdc_lines.sv
rtl/mdc/cie_mdc_tags.sv
rtl/mdc/cie_mdc.sv
rtl/mde/cie_mde_pkg.sv
rtl/mde/cie_mde_mem.sv
rtl/mde/cie_mde_walk_lines.sv
rtl/mde/cie_mde_walk_levels.sv
rtl/mde/cie_mde_walk.sv
rtl/mde/cie_mde_walks.sv
rtl/mde/cie_mde_chain.sv
rtl/mde/cie_mde_evb_entries.sv
rtl/mde/cie_mde_evb.sv
rtl/mde/cie_mde_job.sv
rtl/mde/cie_mde_tree.sv
rtl/mde/cie_mde_lookup.sv
rtl/mde/cie_mde.sv
rtl/top/cie_top.sv
