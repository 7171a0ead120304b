// Assertion macros, compiled out for synthesis

`ifndef ITH_ASSERT_SVH
`define ITH_ASSERT_SVH

`ifdef SYNTHESIS
`define ITH_ASSERT(__name, __prop, __clk = clk_i, __rst_n = rst_ni)
`define ITH_ASSERT_KNOWN(__name, __sig, __clk = clk_i, __rst_n = rst_ni)
`define ITH_ASSERT_INIT(__name, __expr)
`define ITH_COVER(__name, __prop, __clk = clk_i, __rst_n = rst_ni)
`else
`define ITH_ASSERT(__name, __prop, __clk = clk_i, __rst_n = rst_ni) \
  __name: assert property (@(posedge __clk) disable iff (!__rst_n) (__prop)) \
    else $error("assertion %m failed");
`define ITH_ASSERT_KNOWN(__name, __sig, __clk = clk_i, __rst_n = rst_ni) \
  __name: assert property (@(posedge __clk) disable iff (!__rst_n) (!$isunknown(__sig))) \
    else $error("assertion %m failed: unknown value");
`define ITH_ASSERT_INIT(__name, __expr) \
  initial begin : __name \
    assert (__expr) else $fatal(1, "parameter check %m failed"); \
  end
`define ITH_COVER(__name, __prop, __clk = clk_i, __rst_n = rst_ni) \
  __name: cover property (@(posedge __clk) disable iff (!__rst_n) (__prop));
`endif

// A valid held until ready, with a stable payload
`define ITH_ASSERT_HANDSHAKE(__name, __valid, __ready, __payload, __clk = clk_i, __rst_n = rst_ni) \
  `ITH_ASSERT(__name``_hold, (__valid) && !(__ready) |=> (__valid), __clk, __rst_n) \
  `ITH_ASSERT(__name``_stable, (__valid) && !(__ready) |=> $stable(__payload), __clk, __rst_n)

`endif
