[tasks]
hist_fold_prove fold_default hist proof
hist_fold8_prove fold_smallest hist proof
hist_restore_prove restore_short hist proof
hist_full_restore_prove restore_full hist proof
hist_cover hist_reach hist cover
loop_restore_prove loop_small loop proof
loop_restore8_prove loop_eight loop proof
loop_cover loop_small loop cover

[options]
proof: mode prove
proof: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
fold_default: read_slang -DFORMAL -DFORMAL_SKIP_RESTORE --top sav_tage_hist_formal -G FullLengths=1 -G Slack=40 -G IndexWidth=10 sav_tage_pkg.sv sav_tage_hist.sv sav_tage_hist_formal.sv
fold_smallest: read_slang -DFORMAL -DFORMAL_SKIP_RESTORE --top sav_tage_hist_formal -G FullLengths=1 -G Slack=16 -G IndexWidth=8 sav_tage_pkg.sv sav_tage_hist.sv sav_tage_hist_formal.sv
restore_short: read_slang -DFORMAL -DFORMAL_SKIP_FOLD --top sav_tage_hist_formal -G Slack=40 sav_tage_pkg.sv sav_tage_hist.sv sav_tage_hist_formal.sv
restore_full: read_slang -DFORMAL -DFORMAL_SKIP_FOLD --top sav_tage_hist_formal -G FullLengths=1 -G Slack=4 sav_tage_pkg.sv sav_tage_hist.sv sav_tage_hist_formal.sv
hist_reach: read_slang -DFORMAL --top sav_tage_hist_formal sav_tage_pkg.sv sav_tage_hist.sv sav_tage_hist_formal.sv
loop_small: read_slang -DFORMAL --top sav_tage_loop_formal -G IdCount=4 sav_tage_pkg.sv sav_tage_loop.sv sav_tage_loop_formal.sv
loop_eight: read_slang -DFORMAL --top sav_tage_loop_formal -G IdCount=8 sav_tage_pkg.sv sav_tage_loop.sv sav_tage_loop_formal.sv
hist: prep -top sav_tage_hist_formal
loop: prep -top sav_tage_loop_formal

[files]
../rtl/tage/sav_tage_pkg.sv
../rtl/tage/sav_tage_hist.sv
../rtl/tage/sav_tage_loop.sv
sav_tage_hist_formal.sv
sav_tage_loop_formal.sv
