+incdir+rtl/include
-f rtl/tsp_slice.f
dv/unit/slice_smoke/tb_slice_smoke.sv
