rtl/core/jsn_pathrate_law.sv
rtl/core/jsn_pathrate.sv
