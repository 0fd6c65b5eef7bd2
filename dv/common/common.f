+incdir+dv/common
dv/common/sav_tb_pkg.sv
dv/common/sav_tb_ace_llc.sv
dv/common/sav_tb_mmu.sv
