rtl/common/sav_pkg.sv
rtl/common/sav_rst_sync.sv
rtl/common/sav_ram_1p.sv
rtl/common/sav_ram_1r1w.sv
rtl/common/sav_ram_1r1w_forward.sv
rtl/common/sav_ram_2r1w.sv
rtl/ftq/sav_ftq.sv
rtl/fetch/sav_fetch_aligner.sv
rtl/fetch/sav_fetch.sv
rtl/icache/sav_icache_pkg.sv
rtl/icache/sav_icache_arrays.sv
rtl/icache/sav_icache_mshr.sv
rtl/icache/sav_icache_pb.sv
rtl/icache/sav_icache_fill.sv
rtl/icache/sav_icache_snoop.sv
rtl/icache/sav_icache_fetchq.sv
rtl/icache/sav_icache_walk.sv
rtl/icache/sav_icache_lookup.sv
rtl/icache/sav_icache_move.sv
rtl/icache/sav_icache.sv
rtl/predec/sav_predec_scan.sv
rtl/predec/sav_predec_decode.sv
rtl/predec/sav_predec.sv
rtl/pfe/sav_pfe_probe.sv
rtl/pfe/sav_pfe.sv
rtl/csr/sav_csr_counter.sv
rtl/csr/sav_csr.sv
rtl/tage/sav_tage_pkg.sv
rtl/tage/sav_tage_hist.sv
rtl/tage/sav_tage_loop.sv
rtl/tage/sav_tage_table.sv
rtl/tage/sav_tage_tables.sv
rtl/tage/sav_tage_pred.sv
rtl/tage/sav_tage_update.sv
rtl/tage/sav_tage_ids.sv
rtl/tage/sav_tage.sv
rtl/bpu/sav_bpu_pkg.sv
rtl/btb/sav_btb_far.sv
rtl/btb/sav_btb_wq.sv
rtl/btb/sav_btb.sv
rtl/bpu/sav_bpu_gshare.sv
rtl/bpu/sav_bpu_ras.sv
rtl/bpu/sav_bpu_walk.sv
rtl/bpu/sav_bpu_train.sv
rtl/bpu/sav_bpu_pred.sv
rtl/bpu/sav_bpu.sv
rtl/top/sav_xlate_arb.sv
rtl/top/sav_top.sv
