// Bank number of a stuck RAM, bound into each instance by the M06 miter
module ith_mutant_m06_bank #(
    parameter int unsigned Bank = 0
) ();
endmodule
