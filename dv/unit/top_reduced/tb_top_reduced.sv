// The top bench on the reduced top, whose sizes come from verilator.args

module tb_top_reduced;

  timeunit 1ns; timeprecision 1ps;

  // named as the module, so that the bench's references through tb_top resolve
  tb_top tb_top ();

endmodule
