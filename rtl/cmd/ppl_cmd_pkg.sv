package ppl_cmd_pkg;

  import ppl_pkg::*;

  // admission requests to the energy unit
  localparam int unsigned ADM_KIND_W = $bits(adm_kind_e);
  localparam int unsigned ADM_AMOUNT_W = 16;

  // trim chunks, in records
  localparam int unsigned CHUNK_W = 16;

  // descriptor fields kept past the check stage
  localparam int unsigned OPCODE_W = $bits(host_op_e);
  localparam int unsigned OPERAND_W = 32;

endpackage
