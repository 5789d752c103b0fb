// ============================================================================
// gk_fill_pop.v : dispatch pop, far fill queue and entry choice
// ============================================================================
`include "gk_defs.vh"

module gk_fill_pop #(
    parameter NUM_PART = `GK_NUM_PART,
    parameter ENTRIES  = `GK_TRK,
    parameter BANKS    = `GK_BANKS,
    parameter SET_W    = `GK_SET_W,
    parameter WAYS     = `GK_WAYS,
    parameter WAY_W    = `GK_WAY_W,
    parameter ENTRY_W  = `GK_TRK_W,
    parameter BUFS     = 1 << `GK_FILL_BUF_W,
    parameter BUF_W    = `GK_FILL_BUF_W,
    parameter DSLOTS   = `GK_FILL_BUFS,
    parameter SLOT_W   = `GK_WB_RECORD_W
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Offered queue entries and their holds
    // ------------------------------------------------------------------------
    input wire [               BANKS-1:0] head_valid,
    input wire [       BANKS*ENTRY_W-1:0] head_entry,
    input wire [   BANKS*`GK_FE_OP_W-1:0] head_op,
    input wire [  BANKS*`GK_SSADDR_W-1:0] head_ssaddr,
    input wire [    BANKS*`GK_PART_W-1:0] head_part,
    input wire [             BANKS*2-1:0] head_port,
    input wire [BANKS*`GK_PORT_TAG_W-1:0] head_tag,
    input wire [    BANKS*`GK_BEAT_W-1:0] head_first,
    input wire [    BANKS*`GK_BEAT_W-1:0] head_last,
    input wire [         BANKS*WAY_W-1:0] head_way,
    input wire [               BANKS-1:0] head_wb_valid,
    input wire [      BANKS*`GK_NT_W-1:0] head_nt_slot,
    input wire [               BANKS-1:0] head_raw,
    input wire [               BANKS-1:0] raw_wait,

    // ------------------------------------------------------------------------
    // Far-memory holds for the queues' offers
    // ------------------------------------------------------------------------
    output wire hold_limit,
    output wire hold_record,

    // ------------------------------------------------------------------------
    // Resources
    // ------------------------------------------------------------------------
    input wire [  BUFS-1:0] busy,
    input wire [  BUFS-1:0] wb,
    input wire [  BUFS-1:0] data,
    input wire [  BUFS-1:0] link,
    input wire [  BUFS-1:0] limit,
    input wire              dfree_low_valid,
    input wire [ BUF_W-1:0] dfree_low,
    input wire              dfree_high_valid,
    input wire [ BUF_W-1:0] rdo_dslot,
    input wire [   BUF_W:0] dfree_count,
    input wire              slot_free_valid,
    input wire [SLOT_W-1:0] slot_alloc_idx,
    input wire              rdo_take,
    input wire              pz_active,
    input wire              pz_finish,
    input wire              poison_busy,
    input wire              none_busy,
    input wire              ntr_ready,

    // ------------------------------------------------------------------------
    // Far scheduler: fills waiting for issue and their grants
    // ------------------------------------------------------------------------
    output wire [  NUM_PART-1:0] fq_rd_work,
    output wire                  fq_rd_room,
    output wire                  fq_force,
    input  wire                  fq_grant_valid,
    input  wire                  fq_grant_write,
    input  wire [`GK_PART_W-1:0] fq_grant_part,

    // ------------------------------------------------------------------------
    // Pop
    // ------------------------------------------------------------------------
    output wire [         BANKS-1:0] pop_bank,
    output wire [    `GK_BANK_W-1:0] pop_idx,
    output wire                      pop_any,
    output wire [   `GK_FE_OP_W-1:0] pop_op,
    output wire [       ENTRY_W-1:0] pop_entry,
    output wire [    `GK_BEAT_W-1:0] pop_first,
    output wire [    `GK_BEAT_W-1:0] pop_last,
    output wire [               1:0] pop_port,
    output wire [`GK_PORT_TAG_W-1:0] pop_tag,
    output wire                      pop_nt,
    output wire [      `GK_NT_W-1:0] pop_nt_slot,
    output wire                      pop_buffer,
    output wire                      slot_alloc,
    output wire [         BUF_W-1:0] free_low,
    output wire                      rdo_buf_valid,
    output wire [         BUF_W-1:0] rdo_buf,

    // ------------------------------------------------------------------------
    // Entry allocation by a buffered pop or a far issue
    // ------------------------------------------------------------------------
    output wire                      issue_now,
    output wire                      alloc_valid,
    output wire [   `GK_FE_OP_W-1:0] alloc_op,
    output wire [       ENTRY_W-1:0] alloc_entry,
    output wire [               1:0] alloc_port,
    output wire [`GK_PORT_TAG_W-1:0] alloc_tag,
    output wire [    `GK_BEAT_W-1:0] alloc_first,
    output wire [    `GK_BEAT_W-1:0] alloc_last,
    output wire [  `GK_SSADDR_W-1:0] alloc_ssaddr,
    output wire [         WAY_W-1:0] alloc_way,
    output wire [    `GK_PART_W-1:0] alloc_part,
    output wire [        SLOT_W-1:0] alloc_slot,
    output wire                      alloc_link,
    output wire [      `GK_NT_W-1:0] alloc_nt_slot,

    // ------------------------------------------------------------------------
    // Record search and status
    // ------------------------------------------------------------------------
    input  wire [    BANKS*SET_W-1:0] srch_set,
    input  wire [BANKS*`GK_SUB_W-1:0] srch_sub,
    output wire [     BANKS*WAYS-1:0] pend_busy_ways,
    output wire [     BANKS*WAYS-1:0] pend_busy_sub,
    output wire                       pend_idle
);

  // ==========================================================================
  // Sizes and codes
  // ==========================================================================
  localparam SUB_W = `GK_SUB_W;
  localparam SSADDR_W = `GK_SSADDR_W;
  localparam BEAT_W = `GK_BEAT_W;
  localparam PART_W = `GK_PART_W;
  localparam TAG_W = `GK_PORT_TAG_W;
  localparam OP_W = `GK_FE_OP_W;
  localparam [BUF_W:0] FILL_LIMIT = `GK_FILL_BUF_LIMIT;

  // An NT buffer op moves data as the main-array op in its low bits does
  function automatic [OP_W-1:0] base_op;
    input [OP_W-1:0] op;
    begin
      base_op = op;
      base_op[`GK_FE_NT_BIT] = 1'b0;
    end
  endfunction

  function automatic needs_buffer;
    input [OP_W-1:0] op;
    begin
      needs_buffer = (base_op(op) == `GK_FE_READ_FILL) || (base_op(op) == `GK_FE_WRITE_HIT) ||
          (base_op(op) == `GK_FE_WRITE_FILL) || (base_op(op) == `GK_FE_WRITE_FULL) ||
          (op == `GK_FE_WRITE_AROUND);
    end
  endfunction

  function automatic needs_far;
    input [OP_W-1:0] op;
    begin
      needs_far = (base_op(op) == `GK_FE_READ_FILL) || (base_op(op) == `GK_FE_WRITE_FILL);
    end
  endfunction

  // A write-around waits for a far write batch and shares the fill limit
  function automatic under_limit;
    input [OP_W-1:0] op;
    begin
      under_limit = (base_op(op) == `GK_FE_READ_FILL) || (base_op(op) == `GK_FE_WRITE_FILL) ||
          (op == `GK_FE_WRITE_AROUND);
    end
  endfunction

  // Far reads and write-arounds wait for a live write-back of their subsector
  function automatic waits_raw;
    input [OP_W-1:0] op;
    begin
      waits_raw = (base_op(op) == `GK_FE_READ_FILL) || (base_op(op) == `GK_FE_WRITE_FILL) ||
          (op == `GK_FE_WRITE_AROUND);
    end
  endfunction

  // A write-back by maintenance, from near memory or from the NT buffer
  function automatic is_none;
    input [OP_W-1:0] op;
    begin
      is_none = (op == `GK_FE_NONE) || (op == `GK_FE_NT_CLEAN);
    end
  endfunction

  integer             bank;
  integer             buffer;

  // A popped record is live a cycle later, so a bank that has popped skips
  // one cycle before its hazard results count again
  reg     [BANKS-1:0] check_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_reg <= {BANKS{1'b0}};
    end else begin
      check_reg <= ~pop_bank;
    end
  end

  // ==========================================================================
  // Dispatch pop
  // ==========================================================================
  // Table entries outnumber the data slots, so an entry can keep guarding
  // its way after its data has left. Fills take the lowest free entry and
  // slot, read-outs the highest.
  wire [ BUFS-1:0] free_vec = ~busy;
  wire [ BUFS-1:0] free_rev;
  wire             free_low_valid;
  wire             free_high_valid;
  wire [BUF_W-1:0] free_high_rev;
  wire [  BUF_W:0] limit_held;
  wire [  BUF_W:0] wb_held;
  wire [  BUF_W:0] free_count;

  genvar gbuf;
  generate
    for (gbuf = 0; gbuf < BUFS; gbuf = gbuf + 1) begin : g_free_rev
      assign free_rev[gbuf] = free_vec[BUFS-1-gbuf];
    end
  endgenerate

  gk_prio_enc #(
      .N    (BUFS),
      .IDX_W(BUF_W)
  ) u_free_low (
      .in   (free_vec),
      .valid(free_low_valid),
      .idx  (free_low)
  );

  gk_prio_enc #(
      .N    (BUFS),
      .IDX_W(BUF_W)
  ) u_free_high (
      .in   (free_rev),
      .valid(free_high_valid),
      .idx  (free_high_rev)
  );

  localparam integer BUF_MAX = BUFS - 1;
  localparam [BUF_W-1:0] BUF_TOP = BUF_MAX[BUF_W-1:0];
  assign rdo_buf_valid = free_high_valid && dfree_high_valid && !issue_now;
  assign rdo_buf       = BUF_TOP - free_high_rev;

  // Fills, write-arounds and entries that wait for a read-out share the fill
  // limit, which keeps the other data slots for read-outs. Other buffered
  // pops need only near memory to finish, so they take any free slot.
  reg [BUFS-1:0] limited;
  always @(*) begin
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
      limited[buffer] = data[buffer] && !wb[buffer] && (link[buffer] || limit[buffer]);
    end
  end

  gk_popcount #(
      .N    (BUFS),
      .CNT_W(BUF_W + 1)
  ) u_limit_held (
      .in   (limited),
      .count(limit_held)
  );

  gk_popcount #(
      .N    (BUFS),
      .CNT_W(BUF_W + 1)
  ) u_wb_held (
      .in   (data & wb),
      .count(wb_held)
  );

  gk_popcount #(
      .N    (BUFS),
      .CNT_W(BUF_W + 1)
  ) u_free_count (
      .in   (free_vec),
      .count(free_count)
  );

  // A fill issued by the far scheduler is placed in the cycle after its
  // grant and has both tables to itself then. Pops that count under the
  // limit stop one slot short of it, so the placement always has its slot.
  wire pop_buf_ok = free_low_valid && dfree_low_valid && !issue_now &&
      !(rdo_take && ((rdo_buf == free_low) || (rdo_dslot == dfree_low)));
  wire limit_ok = limit_held < FILL_LIMIT - 1'b1;

  assign hold_limit  = !limit_ok;
  assign hold_record = !slot_free_valid;

  reg [BANKS-1:0] pop_ready;
  reg [ OP_W-1:0] bank_op;
  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      bank_op = head_op[bank*OP_W+:OP_W];
      pop_ready[bank] = head_valid[bank] && check_reg[bank] &&
          (!needs_buffer(bank_op) || needs_far(bank_op) ||
           (pop_buf_ok && (limit_ok || !(head_wb_valid[bank] || under_limit(bank_op))))) &&
          (!waits_raw(bank_op) || !head_raw[bank]) && (!head_wb_valid[bank] || slot_free_valid) &&
          ((bank_op != `GK_FE_POISON_READ) || (!pz_active && !pz_finish && !poison_busy)) &&
          (!is_none(bank_op) || !none_busy) && ((bank_op != `GK_FE_NT_READ_HIT) || ntr_ready);
    end
  end

  wire [BANKS-1:0] pop_grant;

  gk_rr_arb #(
      .N    (BANKS),
      .IDX_W(`GK_BANK_W)
  ) u_pop_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (pop_ready),
      .advance  (1'b1),
      .grant    (pop_grant),
      .grant_idx(pop_idx)
  );

  assign pop_bank  = pop_grant;

  assign pop_any   = |pop_ready;
  assign pop_op    = head_op[pop_idx*OP_W+:OP_W];
  assign pop_entry = head_entry[pop_idx*ENTRY_W+:ENTRY_W];
  wire [SSADDR_W-1:0] pop_ssaddr;
  wire [   WAY_W-1:0] pop_way;
  wire [  PART_W-1:0] pop_part;
  wire                pop_wb;

  assign pop_ssaddr  = head_ssaddr[pop_idx*SSADDR_W+:SSADDR_W];
  assign pop_first   = head_first[pop_idx*BEAT_W+:BEAT_W];
  assign pop_last    = head_last[pop_idx*BEAT_W+:BEAT_W];
  assign pop_port    = head_port[pop_idx*2+:2];
  assign pop_tag     = head_tag[pop_idx*TAG_W+:TAG_W];
  assign pop_way     = head_way[pop_idx*WAY_W+:WAY_W];
  assign pop_part    = head_part[pop_idx*PART_W+:PART_W];
  assign pop_wb      = head_wb_valid[pop_idx];
  assign pop_nt      = pop_op[`GK_FE_NT_BIT];
  assign pop_nt_slot = head_nt_slot[pop_idx*`GK_NT_W+:`GK_NT_W];
  assign pop_buffer  = pop_any && needs_buffer(pop_op) && !needs_far(pop_op);
  assign slot_alloc  = pop_any && pop_wb;

  // ==========================================================================
  // Fills waiting for far issue
  // ==========================================================================
  localparam PEND_W = 1 + 1 + `GK_NT_W + 2 + TAG_W + 2 * BEAT_W + SSADDR_W + WAY_W + PART_W +
      SLOT_W + 1;

  wire [  PEND_W-1:0] pend_out;
  wire [ ENTRY_W-1:0] pend_entry;
  wire                pend_write_fill;
  wire                pend_nt;
  wire [`GK_NT_W-1:0] pend_nt_slot;
  wire [         1:0] pend_port;
  wire [   TAG_W-1:0] pend_tag;
  wire [  BEAT_W-1:0] pend_first;
  wire [  BEAT_W-1:0] pend_last;
  wire [SSADDR_W-1:0] pend_ssaddr;
  wire [   WAY_W-1:0] pend_way;
  wire [  PART_W-1:0] pend_part;
  wire [  SLOT_W-1:0] pend_slot;
  wire                pend_link;
  wire                pop_pending = pop_any && needs_far(pop_op);

  gk_fill_pending #(
      .NUM_PART(NUM_PART),
      .ENTRIES (ENTRIES),
      .ENTRY_W (ENTRY_W),
      .BANKS   (BANKS),
      .SET_W   (SET_W),
      .WAYS    (WAYS),
      .WAY_W   (WAY_W),
      .DATA_W  (PEND_W)
  ) u_pending (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(pop_pending),
      .push_entry(pop_entry),
      .push_part(pop_part),
      .push_set(pop_ssaddr[SUB_W+:SET_W]),
      .push_sub(pop_ssaddr[SUB_W-1:0]),
      .push_way(pop_way),
      .push_guard(!pop_nt),
      .push_data({
        base_op(pop_op) == `GK_FE_WRITE_FILL,
        pop_nt,
        pop_nt_slot,
        pop_port,
        pop_tag,
        pop_first,
        pop_last,
        pop_ssaddr,
        pop_way,
        pop_part,
        slot_alloc_idx,
        pop_wb
      }),
      .part_valid(fq_rd_work),
      .pop_valid(fq_grant_valid && !fq_grant_write),
      .pop_part(fq_grant_part),
      .out_valid(issue_now),
      .out_entry(pend_entry),
      .out_data(pend_out),
      .srch_set(srch_set),
      .srch_sub(srch_sub),
      .busy_ways(pend_busy_ways),
      .busy_sub(pend_busy_sub),
      .idle(pend_idle)
  );

  assign {pend_write_fill, pend_nt, pend_nt_slot, pend_port, pend_tag, pend_first, pend_last, pend_ssaddr, pend_way,
          pend_part, pend_slot, pend_link} = pend_out;

  // Room for one more issue counts the placement still due from a grant of
  // the previous cycle and the two entries a pop and a read-out may take.
  assign fq_rd_room = ({1'b0, limit_held} + {{(BUF_W + 1) {1'b0}}, issue_now} < {1'b0, FILL_LIMIT}) &&
      (free_count >= 3) && (dfree_count >= 3);

  // ==========================================================================
  // Entry allocation
  // ==========================================================================
  assign alloc_valid = pop_buffer || issue_now;
  assign alloc_op = !issue_now ? pop_op :
      ((pend_write_fill ? `GK_FE_WRITE_FILL : `GK_FE_READ_FILL) |
       ({{(OP_W - 1) {1'b0}}, pend_nt} << `GK_FE_NT_BIT));
  assign alloc_entry = issue_now ? pend_entry : pop_entry;
  assign alloc_port = issue_now ? pend_port : pop_port;
  assign alloc_tag = issue_now ? pend_tag : pop_tag;
  assign alloc_first = issue_now ? pend_first : pop_first;
  assign alloc_last = issue_now ? pend_last : pop_last;
  assign alloc_ssaddr = issue_now ? pend_ssaddr : pop_ssaddr;
  assign alloc_way = issue_now ? pend_way : pop_way;
  assign alloc_part = issue_now ? pend_part : pop_part;
  assign alloc_slot = issue_now ? pend_slot : slot_alloc_idx;
  assign alloc_link = issue_now ? pend_link : pop_wb;
  assign alloc_nt_slot = issue_now ? pend_nt_slot : pop_nt_slot;

  // ==========================================================================
  // Forced write batch
  // ==========================================================================
  // Forced when the read-out slots are all held, or when a fill or a
  // write-around waits behind a write-back record.
  reg force_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      force_reg <= 1'b0;
    end else begin
      force_reg <= (|raw_wait) || (wb_held >= DSLOTS - FILL_LIMIT);
    end
  end

  assign fq_force = force_reg;

endmodule
