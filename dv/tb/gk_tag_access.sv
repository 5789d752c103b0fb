// ============================================================================
// gk_tag_access.sv : tag and pseudo-LRU array access for error injection
// ============================================================================
// A request is posted here and served by the testbench top at the next
// falling clock edge, through hierarchical references into the RAM models.
class gk_tag_access;

  localparam int OP_READ_ROW   = 0;
  localparam int OP_FLIP_ROW   = 1;
  localparam int OP_READ_PLRU  = 2;
  localparam int OP_FLIP_PLRU  = 3;
  localparam int OP_XOR_ROW    = 4;
  localparam int MAX_ROW_BITS  = 2048;

  static bit                      pending;
  static int                      op;
  static int                      bank;
  static int                      row;
  static int                      bit_index;
  static bit [MAX_ROW_BITS-1:0]   data;
  static bit [MAX_ROW_BITS-1:0]   mask;
  static int                      row_bits;
  static int                      plru_bits;

endclass
