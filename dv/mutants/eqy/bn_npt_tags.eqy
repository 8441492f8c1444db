# bn_npt_tags against a copy with one mutant row applied (mutant/bn_npt_tags.sv)

[gold]
read_slang --top bn_npt_tags_eqy -G NUM_TAGS=8 rtl/bn_pkg.sv rtl/bn_npt_alloc_if.sv rtl/bn_npt_tags.sv dv/mutants/eqy/bn_npt_tags_eqy.sv
prep -top bn_npt_tags_eqy
memory_map

[gate]
read_slang --top bn_npt_tags_eqy -G NUM_TAGS=8 rtl/bn_pkg.sv rtl/bn_npt_alloc_if.sv mutant/bn_npt_tags.sv dv/mutants/eqy/bn_npt_tags_eqy.sv
prep -top bn_npt_tags_eqy
memory_map

[strategy sat]
use sat
depth 2
