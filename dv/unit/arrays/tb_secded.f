+incdir+rtl/include
rtl/pkg/tsp_pkg.sv
rtl/common/tsp_secded_enc.sv
rtl/common/tsp_secded_dec.sv
dv/unit/arrays/tb_secded_check.sv
dv/unit/arrays/tb_secded.sv
