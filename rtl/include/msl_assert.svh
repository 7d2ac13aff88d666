// Assertion macros shared by every module
`ifndef MSL_ASSERT_SVH
`define MSL_ASSERT_SVH

// Synthesis and the formal front end see none of these. SymbiYosys properties are
// written as immediate asserts under `ifdef FORMAL in the modules that carry them.
`ifndef SYNTHESIS

// Concurrent property, checked on every rising clock edge outside reset
`define MSL_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s failed", `"name`");

// Signal must never be X or Z outside reset
`define MSL_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `MSL_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Valid/ready handshake: payload and valid hold until accepted
`define MSL_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  `MSL_ASSERT(name``_valid_hold, (valid) && !(ready) |=> (valid), clk, rst_n) \
  `MSL_ASSERT(name``_payload_hold, (valid) && !(ready) |=> $stable(payload), clk, rst_n)

// At most one bit set
`define MSL_ASSERT_ONEHOT0(name, sig, clk, rst_n) \
  `MSL_ASSERT(name, $onehot0(sig), clk, rst_n)

// Coverage point
`define MSL_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define MSL_ASSERT(name, prop, clk, rst_n)
`define MSL_ASSERT_KNOWN(name, sig, clk, rst_n)
`define MSL_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define MSL_ASSERT_ONEHOT0(name, sig, clk, rst_n)
`define MSL_COVER(name, prop, clk, rst_n)

`endif

`endif
