+incdir+rtl/include
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/common/tsp_ram_tiles.sv
rtl/common/tsp_ram_1p.sv
rtl/common/tsp_secded_enc.sv
rtl/common/tsp_secded_dec.sv
rtl/slice/tsp_tag_array.sv
rtl/slice/tsp_data_array.sv
dv/unit/arrays/tb_arrays_check.sv
dv/unit/arrays/tb_arrays.sv
