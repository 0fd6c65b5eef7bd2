rtl/common/sav_pkg.sv
rtl/common/sav_rst_sync.sv
rtl/common/sav_ram_1p.sv
rtl/common/sav_ram_1r1w.sv
rtl/ftq/sav_ftq.sv
rtl/fetch/sav_fetch.sv
rtl/icache/sav_icache.sv
rtl/predec/sav_predec.sv
rtl/bpu/sav_bpu.sv
rtl/pfe/sav_pfe.sv
rtl/csr/sav_csr.sv
rtl/top/sav_xlate_arb.sv
rtl/top/sav_top.sv
