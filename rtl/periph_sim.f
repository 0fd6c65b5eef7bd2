rtl/predec/sav_predec_checker.sv
rtl/predec/sav_predec_bind.sv
rtl/pfe/sav_pfe_checker.sv
rtl/pfe/sav_pfe_bind.sv
rtl/csr/sav_csr_checker.sv
rtl/csr/sav_csr_bind.sv
