module tb_prim_ram_macros;

  tb_prim_ram #(.NAME("tb_prim_ram_macros")) bench ();

endmodule
