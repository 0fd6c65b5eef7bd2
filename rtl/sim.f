rtl/ftq/sav_ftq_checker.sv
rtl/ftq/sav_ftq_bind.sv
rtl/fetch/sav_fetch_checker.sv
rtl/fetch/sav_fetch_bind.sv
rtl/icache/sav_icache_checker.sv
rtl/icache/sav_icache_bind.sv
rtl/predec/sav_predec_checker.sv
rtl/predec/sav_predec_bind.sv
rtl/pfe/sav_pfe_checker.sv
rtl/pfe/sav_pfe_bind.sv
rtl/top/sav_xlate_arb_checker.sv
rtl/top/sav_xlate_arb_bind.sv
rtl/csr/sav_csr_checker.sv
rtl/csr/sav_csr_bind.sv
rtl/btb/sav_btb_checker.sv
rtl/btb/sav_btb_bind.sv
rtl/bpu/sav_bpu_checker.sv
rtl/bpu/sav_bpu_walk_checker.sv
rtl/bpu/sav_bpu_bind.sv
rtl/tage/sav_tage_checker.sv
rtl/tage/sav_tage_bind.sv
