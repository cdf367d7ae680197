rtl/core/jsn_template_ram.sv
rtl/core/jsn_framer_hdr.sv
rtl/core/jsn_framer_align.sv
rtl/core/jsn_framer.sv
