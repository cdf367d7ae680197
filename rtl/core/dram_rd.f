rtl/core/jsn_dram_rd_reader.sv
rtl/core/jsn_dram_rd_buffer.sv
rtl/core/jsn_dram_rd.sv
