[tasks]
hist_fold_prove fold_default
hist_fold8_prove fold_smallest
hist_restore_prove restore_short
hist_full_restore_prove restore_full
hist_cover cover

[options]
~cover: mode prove
~cover: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
fold_default: read_slang -DFORMAL -DFORMAL_SKIP_RESTORE --top sav_tage_hist_formal -G FullLengths=1 -G Slack=40 -G IndexWidth=10 sav_tage_pkg.sv sav_tage_hist.sv sav_tage_hist_formal.sv
fold_smallest: read_slang -DFORMAL -DFORMAL_SKIP_RESTORE --top sav_tage_hist_formal -G FullLengths=1 -G Slack=16 -G IndexWidth=8 sav_tage_pkg.sv sav_tage_hist.sv sav_tage_hist_formal.sv
restore_short: read_slang -DFORMAL -DFORMAL_SKIP_FOLD --top sav_tage_hist_formal -G Slack=40 sav_tage_pkg.sv sav_tage_hist.sv sav_tage_hist_formal.sv
restore_full: read_slang -DFORMAL -DFORMAL_SKIP_FOLD --top sav_tage_hist_formal -G FullLengths=1 -G Slack=4 sav_tage_pkg.sv sav_tage_hist.sv sav_tage_hist_formal.sv
cover: read_slang -DFORMAL --top sav_tage_hist_formal sav_tage_pkg.sv sav_tage_hist.sv sav_tage_hist_formal.sv
prep -top sav_tage_hist_formal

[files]
../rtl/tage/sav_tage_pkg.sv
../rtl/tage/sav_tage_hist.sv
sav_tage_hist_formal.sv
