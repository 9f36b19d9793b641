// Assertion macros shared by every module
`ifndef HND_ASSERT_SVH
`define HND_ASSERT_SVH

// Concurrent assertions are left out of synthesis and of the formal front end
`ifndef SYNTHESIS
`define HND_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("assertion %m failed");

`define HND_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("assumption %m failed");

`define HND_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

// A valid held until its ready, with stable payload
`define HND_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name``_hold: assert property (@(posedge clk) disable iff (!rst_n) \
    ((valid) && !(ready)) |=> (valid)) \
    else $error("assertion %m failed: valid dropped before ready"); \
  name``_stable: assert property (@(posedge clk) disable iff (!rst_n) \
    ((valid) && !(ready)) |=> $stable(payload)) \
    else $error("assertion %m failed: payload changed before ready");

`define HND_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sig)) \
    else $error("assertion %m failed: unknown value");

`define HND_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sig)) \
    else $error("assertion %m failed: more than one bit set");
`else
`define HND_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define HND_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define HND_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define HND_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define HND_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define HND_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`endif

`endif
