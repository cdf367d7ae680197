rtl/core/jsn_template_ram.sv
rtl/core/jsn_parity_coeff_pkg.sv
rtl/core/jsn_parity_pkg.sv
rtl/core/jsn_gf_mul.sv
rtl/core/jsn_parity_lanes.sv
rtl/core/jsn_parity_readout.sv
rtl/core/jsn_parity.sv
rtl/core/jsn_framer_hdr.sv
rtl/core/jsn_framer_align.sv
rtl/core/jsn_framer_parity.sv
rtl/core/jsn_framer.sv
