rtl/predec/sav_predec_scan.sv
rtl/predec/sav_predec_decode.sv
rtl/predec/sav_predec.sv
rtl/pfe/sav_pfe_probe.sv
rtl/pfe/sav_pfe.sv
rtl/csr/sav_csr_counter.sv
rtl/csr/sav_csr.sv
