rtl/common/sav_ram_1r1w.sv
rtl/common/sav_ram_1r1w_forward.sv
rtl/tage/sav_tage_pkg.sv
rtl/tage/sav_tage_hist.sv
rtl/tage/sav_tage_loop.sv
rtl/tage/sav_tage_table.sv
rtl/tage/sav_tage_tables.sv
rtl/tage/sav_tage_pred.sv
rtl/tage/sav_tage_update.sv
rtl/tage/sav_tage_ids.sv
rtl/tage/sav_tage.sv
