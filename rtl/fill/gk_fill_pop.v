// ============================================================================
// gk_fill_pop.v : dispatch queue pop and buffer choice
// ============================================================================
`include "gk_defs.vh"

module gk_fill_pop #(
    parameter BANKS   = `GK_BANKS,
    parameter WAY_W   = `GK_WAY_W,
    parameter ENTRY_W = `GK_TRK_W,
    parameter BUFS    = `GK_FILL_BUFS,
    parameter BUF_W   = `GK_FILL_BUF_W,
    parameter SLOTS   = `GK_WB_RECORDS
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Queue heads and their hazards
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
    input wire [               BANKS-1:0] slot_head_raw,
    input wire [         BANKS*SLOTS-1:0] slot_head_dep,

    // ------------------------------------------------------------------------
    // Resources
    // ------------------------------------------------------------------------
    input wire [BUFS-1:0] busy,
    input wire [BUFS-1:0] wb,
    input wire            slot_free_valid,
    input wire            rdo_take,
    input wire            pz_active,
    input wire            pz_finish,
    input wire            poison_busy,
    input wire            none_busy,
    input wire            ntr_ready,

    // ------------------------------------------------------------------------
    // Pop
    // ------------------------------------------------------------------------
    output wire [         BANKS-1:0] pop_bank,
    output wire [    `GK_BANK_W-1:0] pop_idx,
    output wire                      pop_any,
    output wire [   `GK_FE_OP_W-1:0] pop_op,
    output wire [       ENTRY_W-1:0] pop_entry,
    output wire [  `GK_SSADDR_W-1:0] pop_ssaddr,
    output wire [    `GK_BEAT_W-1:0] pop_first,
    output wire [    `GK_BEAT_W-1:0] pop_last,
    output wire [               1:0] pop_port,
    output wire [`GK_PORT_TAG_W-1:0] pop_tag,
    output wire [         WAY_W-1:0] pop_way,
    output wire [    `GK_PART_W-1:0] pop_part,
    output wire                      pop_wb,
    output wire                      pop_nt,
    output wire [      `GK_NT_W-1:0] pop_nt_slot,
    output wire                      pop_buffer,
    output wire [         SLOTS-1:0] pop_dep,
    output wire                      slot_alloc,
    output wire [         BUF_W-1:0] free_low,
    output wire                      rdo_buf_valid,
    output wire [         BUF_W-1:0] rdo_buf
);

  // ==========================================================================
  // Sizes and codes
  // ==========================================================================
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

  integer                   buffer;
  integer                   bank;

  // Hazard results belong to the head that stood in the previous cycle
  reg     [      BANKS-1:0] check_reg;
  reg     [      BANKS-1:0] raw_reg;
  reg     [BANKS*SLOTS-1:0] dep_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_reg <= {BANKS{1'b0}};
      raw_reg   <= {BANKS{1'b0}};
      dep_reg   <= {BANKS * SLOTS{1'b0}};
    end else begin
      check_reg <= head_valid & ~pop_bank;
      raw_reg   <= slot_head_raw;
      dep_reg   <= slot_head_dep;
    end
  end

  // ==========================================================================
  // Dispatch pop
  // ==========================================================================
  wire [ BUFS-1:0] free_vec = ~busy;
  wire [ BUFS-1:0] free_rev;
  wire             free_low_valid;
  wire             free_high_valid;
  wire [BUF_W-1:0] free_high_rev;
  reg  [  BUF_W:0] fill_held;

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
  assign rdo_buf_valid = free_high_valid;
  assign rdo_buf       = BUF_TOP - free_high_rev;

  always @(*) begin
    fill_held = {(BUF_W + 1) {1'b0}};
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
      fill_held = fill_held + {{BUF_W{1'b0}}, busy[buffer] && !wb[buffer]};
    end
  end

  // Read-outs take the highest free buffer and fills the lowest. When one
  // buffer is left the read-out gets it, because fills wait on read-outs.
  wire fill_buf_ok = free_low_valid && (fill_held < FILL_LIMIT) &&
      !(rdo_take && (rdo_buf == free_low));

  reg [BANKS-1:0] pop_ready;
  reg [OP_W-1:0] bank_op;
  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      bank_op = head_op[bank*OP_W+:OP_W];
      pop_ready[bank] = head_valid[bank] && check_reg[bank] &&
          (!needs_buffer(bank_op) || fill_buf_ok) && (!waits_raw(bank_op) || !raw_reg[bank]) &&
          (!head_wb_valid[bank] || slot_free_valid) &&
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

  assign pop_bank    = pop_grant;

  assign pop_any     = |pop_ready;
  assign pop_op      = head_op[pop_idx*OP_W+:OP_W];
  assign pop_entry   = head_entry[pop_idx*ENTRY_W+:ENTRY_W];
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
  assign pop_buffer  = pop_any && needs_buffer(pop_op);
  assign pop_dep     = dep_reg[pop_idx*SLOTS+:SLOTS];
  assign slot_alloc  = pop_any && pop_wb;

endmodule
