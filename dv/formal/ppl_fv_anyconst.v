module ppl_fv_anyconst (
    output [63:0] value
);

  (* anyconst *) reg [63:0] held;

  assign value = held;

endmodule
