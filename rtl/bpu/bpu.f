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
