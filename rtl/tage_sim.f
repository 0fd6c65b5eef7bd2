rtl/tage/sav_tage_checker.sv
rtl/tage/sav_tage_bind.sv
