// The coder lane bench in a build with MaxBands 16, the band count of the
// reduced top, where a group at NB 16 fills the whole bank

module tb_bpc_bands16;

  tb_bpc u_bench ();

endmodule
