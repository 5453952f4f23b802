-F ../../rtl/ppl_top.f
+incdir+.
../model/ppl_model.c
../model/ppl_log.c
../model/ppl_energy.c
../model/ppl_crc32c.c
../model/ppl_gc.c
ppl_tb_regs_pkg.sv
ppl_sys_if.sv
ppl_cmd_if.sv
ppl_cpl_if.sv
ppl_axi_if.sv
ppl_flash_if.sv
ppl_apb_if.sv
ppl_power_if.sv
ppl_tb_pkg.sv
ppl_tb_cover.sv
tb.sv
-F ../formal/sim.f
