// Assertion macros shared by every module
`ifndef TN_ASSERT_SVH
`define TN_ASSERT_SVH

`ifndef SYNTHESIS

// Property holds on every enabled edge outside reset
`define TN_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Implication held outside reset
`define TN_ASSERT_IMPL(name, ante, cons, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (ante) |-> (cons));

// A valid that is not taken stays up with its payload unchanged
`define TN_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload)));

// Signal carries no X or Z outside reset
`define TN_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig));

// Known whenever qualified
`define TN_ASSERT_KNOWN_IF(name, qual, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (qual) |-> !$isunknown(sig));

// At most one bit set
`define TN_ASSERT_ONEHOT0(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) $onehot0(sig));

// Cover point
`define TN_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define TN_ASSERT(name, prop, clk, rst_n)
`define TN_ASSERT_IMPL(name, ante, cons, clk, rst_n)
`define TN_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define TN_ASSERT_KNOWN(name, sig, clk, rst_n)
`define TN_ASSERT_KNOWN_IF(name, qual, sig, clk, rst_n)
`define TN_ASSERT_ONEHOT0(name, sig, clk, rst_n)
`define TN_COVER(name, prop, clk, rst_n)

`endif

`endif
