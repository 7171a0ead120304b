// Two flops of neighbouring units, alone and joined, for port_hold.tcl
module port_hold_out (
    input  clk_i,
    input  data_i,
    output data_o
);
  DFFHQNx1_ASAP7_75t_R u_flop (
      .CLK(clk_i),
      .D  (data_i),
      .QN (data_o)
  );
endmodule

module port_hold_in (
    input  clk_i,
    input  data_i,
    output data_o
);
  DFFHQNx1_ASAP7_75t_R u_flop (
      .CLK(clk_i),
      .D  (data_i),
      .QN (data_o)
  );
endmodule

module port_hold_joined (
    input  clk_i,
    input  data_i,
    output data_o
);
  wire link;

  DFFHQNx1_ASAP7_75t_R u_launch (
      .CLK(clk_i),
      .D  (data_i),
      .QN (link)
  );

  DFFHQNx1_ASAP7_75t_R u_capture (
      .CLK(clk_i),
      .D  (link),
      .QN (data_o)
  );
endmodule
