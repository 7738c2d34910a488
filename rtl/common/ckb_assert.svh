// Assertion macros shared by every module.
`ifndef CKB_ASSERT_SVH
`define CKB_ASSERT_SVH

`ifndef SYNTHESIS
`define CKB_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");
`define CKB_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");
`define CKB_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));
`define CKB_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (!$isunknown(sig))) \
    else $error("%m: %s", `"name`");
// valid held until ready, payload stable while held
`define CKB_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name``_hold: assert property (@(posedge clk) disable iff (!rst_n) \
    (valid && !ready) |=> valid) else $error("%m: %s", `"name`"); \
  name``_stable: assert property (@(posedge clk) disable iff (!rst_n) \
    (valid && !ready) |=> $stable(payload)) else $error("%m: %s", `"name`");
`else
`define CKB_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define CKB_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define CKB_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define CKB_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define CKB_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`endif

`endif
