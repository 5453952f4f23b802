-F ../../../rtl/ppl_prim.f
-F ../../../rtl/cmd/ppl_cmd.f
-F ../../../rtl/map/ppl_map.f
tb_map_ref_pkg.sv
tb_map.sv
-F ../../formal/map/bind.f
