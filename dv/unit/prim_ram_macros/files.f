+define+PPL_SRAM_MACROS
-F ../../../rtl/ppl_prim.f
-F ../../../rtl/ppl_sram_models.f
../prim_ram/tb_prim_ram.sv
tb_prim_ram_macros.sv
