[gold]
read_slang --top sav_tage_update -G IdCount=16 -G TaggedEntries=512 -G AgingPeriodLog2=10 rtl/tage/sav_tage_pkg.sv rtl/common/sav_ram_1r1w.sv rtl/macros/fakeregfile_32x46.sv rtl/macros/fakeregfile_64x64.sv rtl/macros/fakeregfile_128x64.sv rtl/tage/sav_tage_update.sv
prep -top sav_tage_update

[gate]
read_slang --top sav_tage_update -G IdCount=16 -G TaggedEntries=512 -G AgingPeriodLog2=10 rtl/tage/sav_tage_pkg.sv rtl/common/sav_ram_1r1w.sv rtl/macros/fakeregfile_32x46.sv rtl/macros/fakeregfile_64x64.sv rtl/macros/fakeregfile_128x64.sv build/eqy/M36/rtl/tage/sav_tage_update.sv
prep -top sav_tage_update

[strategy sat]
use sat
depth 1
