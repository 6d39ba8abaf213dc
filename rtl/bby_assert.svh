// Assertion macros, empty in synthesis

`ifndef BBY_ASSERT_SVH
`define BBY_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent checks and cover points
//
// Every check samples on the rising clock edge and is off while the active-low
// reset is asserted. A check that must also hold through reset passes 1'b1 as
// its reset.
`define BBY_ASSERT(name, property_expression, clock = clk_i, reset_n = rst_ni) \
  name : assert property (@(posedge clock) disable iff (!(reset_n)) property_expression);

`define BBY_ASSERT_MESSAGE(name, property_expression, message, clock = clk_i, reset_n = rst_ni) \
  name : assert property (@(posedge clock) disable iff (!(reset_n)) property_expression) \
  else $error("%s", message);

`define BBY_COVER(name, property_expression, clock = clk_i, reset_n = rst_ni) \
  name : cover property (@(posedge clock) disable iff (!(reset_n)) property_expression);

// Parameter checks at time zero
`define BBY_ASSERT_INIT(name, condition, message) \
  initial begin : name \
    assert (condition) \
    else $fatal(1, "%s", message); \
  end

`else

`define BBY_ASSERT(name, property_expression, clock = clk_i, reset_n = rst_ni)
`define BBY_ASSERT_MESSAGE(name, property_expression, message, clock = clk_i, reset_n = rst_ni)
`define BBY_COVER(name, property_expression, clock = clk_i, reset_n = rst_ni)
`define BBY_ASSERT_INIT(name, condition, message)

`endif

`endif
