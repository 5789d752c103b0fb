// ============================================================================
// gk_defs.vh : build parameters and field widths
// ============================================================================
`ifndef GK_DEFS_VH
`define GK_DEFS_VH

// ----------------------------------------------------------------------------
// Build selection
// ----------------------------------------------------------------------------
`ifdef GK_BUILD_SMALL
  `define GK_NUM_SP         2
  `define GK_NUM_NP         1
  `define GK_NUM_PART       8
  `define GK_WAYS           8
  `define GK_WAY_W          3
  `ifdef GK_PNR_SETS
    `define GK_SET_W        8
  `else
    `define GK_SET_W        11
  `endif
  `define GK_TRK            32
  `define GK_TRK_W          5
`else
  `define GK_NUM_SP         4
  `define GK_NUM_NP         2
  `define GK_NUM_PART       16
  `define GK_WAYS           16
  `define GK_WAY_W          4
  `define GK_SET_W          13
  `define GK_TRK            128
  `define GK_TRK_W          7
`endif

// ----------------------------------------------------------------------------
// Fixed geometry
// ----------------------------------------------------------------------------
`define GK_ADDR_W           48
`define GK_ID_W             8
`define GK_PART_W           4
`define GK_SP_DATA_W        256
`define GK_SP_STRB_W        32
`define GK_MP_DATA_W        512
`define GK_MP_STRB_W        64
`define GK_BYTE_W           8
`define GK_SUB_W            4
`define GK_SUBS             16
`define GK_BEAT_W           2
`define GK_BEATS            4
`define GK_BANKS            4
`define GK_BANK_W           2
`define GK_ROW_W            (`GK_SET_W - `GK_BANK_W)
`define GK_TAG_W            (`GK_ADDR_W - 12 - `GK_SET_W)
`define GK_SECTOR_W         (`GK_ADDR_W - 12)
`define GK_SSADDR_W         (`GK_ADDR_W - 8)
`define GK_NEAR_AW          (`GK_SET_W + `GK_WAY_W + 12)
`define GK_NEAR_ID_W        8
`define GK_FAR_ID_W         6
`define GK_APB_AW           16
`define GK_APB_DW           32

// ----------------------------------------------------------------------------
// Shared resources
// ----------------------------------------------------------------------------
`define GK_FILL_BUFS        48
`define GK_FILL_BUF_W       6
`define GK_FILL_BUF_LIMIT   40
`define GK_NT_ENTRIES       64
`define GK_NT_W             6
`define GK_HINT_ENTRIES     4096
`define GK_HINT_SLICE_W     10
`define GK_WB_RECORDS       16
`define GK_WB_RECORD_W      4
`define GK_PORT_TAG_W       7
`define GK_PORT_TAGS        128

// ----------------------------------------------------------------------------
// AXI encodings
// ----------------------------------------------------------------------------
`define GK_BURST_FIXED      2'b00
`define GK_BURST_INCR       2'b01
`define GK_BURST_WRAP       2'b10
`define GK_RESP_OKAY        2'b00
`define GK_RESP_EXOKAY      2'b01
`define GK_RESP_SLVERR      2'b10
`define GK_RESP_DECERR      2'b11

// ----------------------------------------------------------------------------
// Lookup operations
// ----------------------------------------------------------------------------
`define GK_OP_W             3
`define GK_OP_READ          3'd0
`define GK_OP_WRITE         3'd1
`define GK_OP_CLEAN         3'd2
`define GK_OP_INVAL         3'd3
`define GK_OP_CLEAN_INVAL   3'd4
`define GK_OP_FIXUP         3'd5

// ----------------------------------------------------------------------------
// Lookup decisions presented to the tracker at T6
// ----------------------------------------------------------------------------
`define GK_DEC_W            2
`define GK_DEC_STREAM       2'd0
`define GK_DEC_DISPATCH     2'd1
`define GK_DEC_CHAIN        2'd2
`define GK_DEC_REPLAY       2'd3
`define GK_RPL_W            2
`define GK_RPL_RESOURCE     2'd0
`define GK_RPL_INFLIGHT     2'd1
`define GK_RPL_CAPACITY     2'd2

// ----------------------------------------------------------------------------
// Fill and eviction engine operations
// ----------------------------------------------------------------------------
`define GK_FE_OP_W          4
`define GK_FE_NONE          4'd0
`define GK_FE_READ_FILL     4'd1
`define GK_FE_WRITE_HIT     4'd2
`define GK_FE_WRITE_FILL    4'd3
`define GK_FE_WRITE_FULL    4'd4
`define GK_FE_POISON_READ   4'd5
`define GK_FE_WRITE_AROUND  4'd6

// NT buffer ops: bit 3 set, low bits give the main-array op with the same data flow
`define GK_FE_NT_BIT        3
`define GK_FE_NT_READ_HIT   4'd8
`define GK_FE_NT_READ_FILL  4'd9
`define GK_FE_NT_WRITE_HIT  4'd10
`define GK_FE_NT_WRITE_FILL 4'd11
`define GK_FE_NT_WRITE_FULL 4'd12
`define GK_FE_NT_CLEAN      4'd15

// ----------------------------------------------------------------------------
// Dispatch credits per bank
// ----------------------------------------------------------------------------
`define GK_NR_CREDITS       8
`define GK_FE_CREDITS       4
`define GK_FE_WAIT_CREDITS  3
`define GK_CREDIT_W         4

// ----------------------------------------------------------------------------
// Configuration fields
// ----------------------------------------------------------------------------
`define GK_OCC_W            (`GK_SET_W + `GK_WAY_W + 1)
`define GK_RESERVE_W        8
`define GK_WEIGHT_W         4
`define GK_SHARE_W          8
`define GK_ERR_KIND_W       3

`endif
