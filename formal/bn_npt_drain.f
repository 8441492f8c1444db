bn_npt_drain_fv.sv
rtl/bn_pkg.sv
rtl/bn_beat_if.sv
rtl/bn_npt_alloc_if.sv
rtl/bn_cfg_if.sv
