# Reset value of the anchored index. The log writer reads the index only in its space tracker and
# only with its valid, so the anchor and the space tracker are compared together, with the index,
# its valid and the first-cycle reset of the harness left unmatched. The CRC is the same block in
# both and is compared at its pins.

[gold]
read_slang @GOLD@/rtl/ppl_pkg.sv @GOLD@/rtl/jrnl/ppl_jrnl_pkg.sv @GOLD@/rtl/prim/ppl_crc32c.sv @GOLD@/rtl/jrnl/ppl_jrnl_counter.sv @GOLD@/rtl/jrnl/ppl_jrnl_space.sv @GOLD@/rtl/jrnl/ppl_jrnl_anchor.sv @GOLD@/dv/mutants/equiv/ppl_jrnl_anchor_space.sv --top ppl_jrnl_anchor_space --ignore-assertions --keep-hierarchy
blackbox ppl_crc32c*
prep -top ppl_jrnl_anchor_space -flatten

[gate]
read_slang @GATE@/rtl/ppl_pkg.sv @GATE@/rtl/jrnl/ppl_jrnl_pkg.sv @GATE@/rtl/prim/ppl_crc32c.sv @GATE@/rtl/jrnl/ppl_jrnl_counter.sv @GATE@/rtl/jrnl/ppl_jrnl_space.sv @GATE@/rtl/jrnl/ppl_jrnl_anchor.sv @GATE@/dv/mutants/equiv/ppl_jrnl_anchor_space.sv --top ppl_jrnl_anchor_space --ignore-assertions --keep-hierarchy
blackbox ppl_crc32c*
prep -top ppl_jrnl_anchor_space -flatten

[match *]
gold-nomatch *anchored_index*
gate-nomatch *anchored_index*
gold-nomatch *anchored_valid*
gate-nomatch *anchored_valid*
gold-nomatch *started_q*
gate-nomatch *started_q*
gold-nomatch *reset_n*
gate-nomatch *reset_n*

[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
xprop off
engine smtbmc yices
