+incdir+rtl
rtl/rlb_pkg.sv
rtl/rlb_cfg_if.sv
rtl/rlb_ctl_if.sv
rtl/rlb_scan_if.sv
rtl/rlb_comp_if.sv
rtl/rlb_sig_if.sv
rtl/rlb_mask_if.sv
rtl/rlb_pattern_gen.sv
rtl/rlb_ram_sp.sv
rtl/rlb_compactor.sv
rtl/rlb_misr.sv
dv/formal/rlb_formal_ring.sv
dv/formal/rlb_formal_response.sv
