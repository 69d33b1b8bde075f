// Assertion macros shared by every module.
`ifndef BZF_ASSERT_SVH
`define BZF_ASSERT_SVH

// Properties are sampled on clk_i and disabled while rst_ni is low. They are
// left out of synthesis and of the formal flow, which uses its own forms.
`ifndef SYNTHESIS
`define BZF_ASSERT(__name, __prop) \
  __name: assert property (@(posedge clk_i) disable iff (!rst_ni) (__prop)) \
    else $error("assertion %s failed", `"__name`");
`define BZF_ASSUME(__name, __prop) \
  __name: assume property (@(posedge clk_i) disable iff (!rst_ni) (__prop));
`define BZF_COVER(__name, __prop) \
  __name: cover property (@(posedge clk_i) disable iff (!rst_ni) (__prop));
`define BZF_ASSERT_KNOWN(__name, __sig) \
  __name: assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(__sig))) \
    else $error("assertion %s failed", `"__name`");
`define BZF_ASSERT_INIT(__name, __expr) \
  initial begin : __name \
    assert (__expr) else $fatal(1, "assertion %s failed", `"__name`"); \
  end
`else
`define BZF_ASSERT(__name, __prop)
`define BZF_ASSUME(__name, __prop)
`define BZF_COVER(__name, __prop)
`define BZF_ASSERT_KNOWN(__name, __sig)
`define BZF_ASSERT_INIT(__name, __expr)
`endif

// A valid that is held until ready, with stable payload.
`define BZF_ASSERT_HANDSHAKE(__name, __valid, __ready, __data) \
  `BZF_ASSERT(__name``_hold, (__valid) && !(__ready) |=> (__valid)) \
  `BZF_ASSERT(__name``_stable, (__valid) && !(__ready) |=> $stable(__data))

`endif
