bn_ord_drain_fv.sv
rtl/bn_pkg.sv
rtl/bn_beat_if.sv
rtl/bn_hdr_if.sv
rtl/bn_slot_if.sv
rtl/bn_ingress_if.sv
rtl/bn_egress_if.sv
rtl/bn_npt_alloc_if.sv
rtl/bn_cfg_if.sv
