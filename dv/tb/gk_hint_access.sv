// ============================================================================
// gk_hint_access.sv : hint table read-out for comparison with the model
// ============================================================================
// A request is posted here and served by the testbench top at the next
// falling clock edge. available stays clear in a testbench that has no path
// to the design's table.
class gk_hint_access;

  localparam int SLICE_ENTRIES = 1024;
  localparam int ENTRIES       = 4 * SLICE_ENTRIES;

  static bit     available;
  static bit     pending;
  static bit     entries [ENTRIES];

endclass
