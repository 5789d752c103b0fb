// ============================================================================
// gk_nt_visit.v : NT entry views for visits at T5
// ============================================================================
`include "gk_defs.vh"

module gk_nt_visit #(
    parameter ENTRIES = `GK_NT_ENTRIES,
    parameter SLOT_W  = `GK_NT_W,
    parameter BANKS   = `GK_BANKS
) (
    input wire clk,

    // ------------------------------------------------------------------------
    // Probes at T4 and entry state
    // ------------------------------------------------------------------------
    input wire [BANKS*`GK_SSADDR_W-1:0] probe_ssaddr,
    input wire [      BANKS*SLOT_W-1:0] probe_sector_slot,
    input wire [           ENTRIES-1:0] entry_valid,
    input wire [           ENTRIES-1:0] entry_dirty,
    input wire [           ENTRIES-1:0] entry_poison,
    input wire [           ENTRIES-1:0] entry_pin,
    input wire [           ENTRIES-1:0] entry_leave,
    input wire [           ENTRIES-1:0] entry_changed,
    input wire [             BANKS-1:0] t5_match,
    input wire [      BANKS*SLOT_W-1:0] t5_slot,

    // ------------------------------------------------------------------------
    // Granted fill, written into the payload copies
    // ------------------------------------------------------------------------
    input wire                    grant_valid,
    input wire [      SLOT_W-1:0] grant_slot,
    input wire [`GK_SSADDR_W-1:0] grant_ssaddr,
    input wire [  `GK_PART_W-1:0] grant_part,

    // ------------------------------------------------------------------------
    // Visits of one entry per bank
    // ------------------------------------------------------------------------
    input  wire [      BANKS*SLOT_W-1:0] maint_slot,
    input  wire [             BANKS-1:0] maint_visit,
    input  wire                          walk_visit,
    input  wire                          hold_valid,
    input  wire [            SLOT_W-1:0] hold_slot,
    output reg  [             BANKS-1:0] maint_valid,
    output reg  [BANKS*`GK_SSADDR_W-1:0] maint_ssaddr,
    output reg  [  BANKS*`GK_PART_W-1:0] maint_part,
    output reg  [             BANKS-1:0] maint_dirty,
    output reg  [             BANKS-1:0] maint_poison,
    output reg  [             BANKS-1:0] maint_busy
);

  localparam SSADDR_W = `GK_SSADDR_W;
  localparam PART_W = `GK_PART_W;
  localparam SUB_W = `GK_SUB_W;
  localparam BANK_W = `GK_BANK_W;
  localparam PAYLOAD_W = SSADDR_W + PART_W;

  integer bank;
  genvar gbank;

  // ==========================================================================
  // Visit view
  // ==========================================================================
  // Only bank 0 visits for maintenance and a bank writes back only entries of
  // its own sets, so a lower bank wins when two visits name one entry. A
  // walk visit names its entry in the set field, which bank 0's probe
  // address carries at T4, so the walk view is read there from a copy of
  // the payload. Every bank also visits the entry that its last probe found
  // by sector, and that view takes the sector from the probe, and the
  // subsector and partition from a copy read at the probe. An entry whose
  // address changed since its read is pinned, leaving or just changed, and
  // the visit sees it busy. A visit of an entry that neither read named also
  // sees it busy. An entry matched by another bank's lookup in T5 is busy as
  // well, because that lookup may pin and write it in this cycle while the
  // visit cleans it. A held entry is the exception for the walk visit that
  // holds it, since no lookup can take it.
  localparam VIEW_W = SUB_W + PART_W;

  reg     [        SLOT_W-1:0] view_slot;
  reg                          view_held;
  reg                          view_walk;
  reg     [BANKS*SSADDR_W-1:0] probed_reg;
  reg     [  BANKS*SLOT_W-1:0] view_read_reg;
  wire    [  BANKS*VIEW_W-1:0] view_copy;
  wire    [     PAYLOAD_W-1:0] walk_view;
  reg     [        SLOT_W-1:0] walk_read_reg;
  wire    [        SLOT_W-1:0] walk_read = probe_ssaddr[SUB_W+BANK_W+:SLOT_W];
  integer                      other;

  always @(posedge clk) begin
    probed_reg    <= probe_ssaddr;
    view_read_reg <= probe_sector_slot;
    walk_read_reg <= walk_read;
  end

  gk_ram_1r1w #(
      .WIDTH    (PAYLOAD_W),
      .DEPTH    (ENTRIES),
      .ADDR_W   (SLOT_W),
      .FLOP_BITS(0)
  ) u_walk_view (
      .clk  (clk),
      .re   (1'b1),
      .raddr(walk_read),
      .rdata(walk_view),
      .we   (grant_valid),
      .waddr(grant_slot),
      .wdata({grant_ssaddr, grant_part})
  );

  // The copies sit on register-file macros, which take less area than 512
  // flops with their write decode and read multiplexer
  generate
    for (gbank = 0; gbank < BANKS; gbank = gbank + 1) begin : g_view
      gk_ram_1r1w #(
          .WIDTH    (VIEW_W),
          .DEPTH    (ENTRIES),
          .ADDR_W   (SLOT_W),
          .FLOP_BITS(0)
      ) u_copy (
          .clk  (clk),
          .re   (1'b1),
          .raddr(probe_sector_slot[gbank*SLOT_W+:SLOT_W]),
          .rdata(view_copy[gbank*VIEW_W+:VIEW_W]),
          .we   (grant_valid),
          .waddr(grant_slot),
          .wdata({grant_ssaddr[0+:SUB_W], grant_part})
      );
    end
  endgenerate

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      view_slot = maint_slot[bank*SLOT_W+:SLOT_W];
      maint_valid[bank] = entry_valid[view_slot];
      maint_dirty[bank] = entry_dirty[view_slot];
      maint_poison[bank] = entry_poison[view_slot];
      maint_busy[bank] = entry_pin[view_slot] || entry_leave[view_slot] || entry_changed[view_slot];
      if ((bank == 0) && (walk_read_reg == view_slot)) begin
        maint_ssaddr[bank*SSADDR_W+:SSADDR_W] = walk_view[PART_W+:SSADDR_W];
        maint_part[bank*PART_W+:PART_W] = walk_view[0+:PART_W];
      end else begin
        maint_ssaddr[bank*SSADDR_W+:SSADDR_W] = {
          probed_reg[bank*SSADDR_W+SUB_W+:SSADDR_W-SUB_W], view_copy[bank*VIEW_W+PART_W+:SUB_W]
        };
        maint_part[bank*PART_W+:PART_W] = view_copy[bank*VIEW_W+:PART_W];
        if (view_read_reg[bank*SLOT_W+:SLOT_W] != view_slot) begin
          maint_busy[bank] = 1'b1;
        end
      end
      view_held = hold_valid && (hold_slot == view_slot);
      view_walk = (bank == 0) && walk_visit;
      if (view_held && !view_walk) begin
        maint_busy[bank] = 1'b1;
      end
      for (other = 0; other < BANKS; other = other + 1) begin
        if ((other < bank) && maint_visit[other] &&
            (maint_slot[other*SLOT_W+:SLOT_W] == view_slot)) begin
          maint_busy[bank] = 1'b1;
        end
        if ((other != bank) && t5_match[other] && (t5_slot[other*SLOT_W+:SLOT_W] == view_slot) &&
            !(view_held && view_walk)) begin
          maint_busy[bank] = 1'b1;
        end
      end
    end
  end

endmodule
