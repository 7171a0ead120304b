// Key of one RAM instance, bound into it by a mutant miter
module ith_formal_ram_key #(
    parameter int unsigned Key = 0
) ();
endmodule
