[gold]
read_slang --top sav_fetch_aligner rtl/common/sav_pkg.sv rtl/fetch/sav_fetch_aligner.sv
prep -top sav_fetch_aligner

[gate]
read_slang --top sav_fetch_aligner rtl/common/sav_pkg.sv build/eqy/M07/rtl/fetch/sav_fetch_aligner.sv
prep -top sav_fetch_aligner

[strategy sat]
use sat
depth 1
