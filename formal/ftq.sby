[tasks]
ftq8_prove depth8 prove
ftq16_prove depth16 prove
ftq8_cover depth8 cover
ftq8_tail_rule_prove tailrule prove

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
tailrule: read_slang -DFORMAL -DFORMAL_COMMIT_TO_TAIL --top sav_ftq_formal -G FtqDepth=8 sav_pkg.sv sav_ftq.sv sav_ftq_checker.sv sav_ftq_bind.sv sav_ftq_formal.sv
depth8: read_slang -DFORMAL --top sav_ftq_formal -G FtqDepth=8 sav_pkg.sv sav_ftq.sv sav_ftq_checker.sv sav_ftq_bind.sv sav_ftq_formal.sv
depth16: read_slang -DFORMAL --top sav_ftq_formal -G FtqDepth=16 sav_pkg.sv sav_ftq.sv sav_ftq_checker.sv sav_ftq_bind.sv sav_ftq_formal.sv
prep -top sav_ftq_formal

[files]
../rtl/common/sav_pkg.sv
../rtl/ftq/sav_ftq.sv
../rtl/ftq/sav_ftq_checker.sv
../rtl/ftq/sav_ftq_bind.sv
sav_ftq_formal.sv
