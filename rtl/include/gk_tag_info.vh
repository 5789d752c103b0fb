// ============================================================================
// gk_tag_info.vh : tag bank row geometry and lookup record layout
// ============================================================================
// Included inside each tag bank stage module, which declares SET_W, WAYS
// and ENTRY_W. The bank adds INFO_W and DROW_W and passes them to the
// stages as parameters. Not every stage reads every field.
/* verilator lint_off UNUSEDPARAM */

// ============================================================================
// Row geometry
// ============================================================================
function integer check_bits;
  input integer data_bits;
  integer r;
  begin
    check_bits = 3;
    for (r = 3; r < 12; r = r + 1) begin
      if ((1 << (r - 1)) - r < data_bits) begin
        check_bits = r + 1;
      end
    end
  end
endfunction

localparam TAG_W = `GK_ADDR_W - 12 - SET_W;
localparam ROW_W = SET_W - `GK_BANK_W;
localparam ID_W = TAG_W + `GK_PART_W;
localparam ST_W = 2 * `GK_SUBS + 1;
localparam WAY_BITS = ID_W + ST_W;
localparam ID_CHK = check_bits(ID_W + 1);
localparam ST_CHK = check_bits(ST_W + `GK_PART_W);
localparam ERR_W = 15 * WAYS + 2;
localparam PLRU_W = WAYS - 1;

localparam F_VALID = ID_W;

// ============================================================================
// Lookup record carried down the pipe
// ============================================================================
localparam I_ENTRY = 0;
localparam I_OP = I_ENTRY + ENTRY_W;
localparam I_HEAD = I_OP + `GK_OP_W;
localparam I_SSADDR = I_HEAD + 1;
localparam I_PART = I_SSADDR + `GK_SSADDR_W;
localparam I_PORT = I_PART + `GK_PART_W;
localparam I_TAG = I_PORT + 2;
localparam I_FIRST = I_TAG + `GK_PORT_TAG_W;
localparam I_LAST = I_FIRST + `GK_BEAT_W;
localparam I_FULL = I_LAST + `GK_BEAT_W;
localparam I_INTERNAL = I_FULL + 1;

localparam I_SUB = I_SSADDR;
localparam I_SECTOR = I_SSADDR + `GK_SUB_W;
localparam I_ROW = I_SECTOR + `GK_BANK_W;
localparam I_SECTAG = I_SECTOR + SET_W;

localparam [1:0] SCOPE_RANGE = 2'd0;
localparam [1:0] SCOPE_PART = 2'd1;
localparam [1:0] SCOPE_ALL = 2'd2;

/* verilator lint_on UNUSEDPARAM */
