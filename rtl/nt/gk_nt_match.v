// ============================================================================
// gk_nt_match.v : compare keys and probes of one group of NT entries
// ============================================================================
`include "gk_defs.vh"

module gk_nt_match #(
    parameter SLOT_W  = `GK_NT_W,
    parameter BANKS   = `GK_BANKS,
    parameter GROUP   = 32,
    parameter GROUP_W = 5,
    parameter BASE    = 0
) (
    input wire clk,

    // ------------------------------------------------------------------------
    // Probes at T4, answered in the same cycle
    // ------------------------------------------------------------------------
    input  wire [BANKS*`GK_SSADDR_W-1:0] probe_ssaddr,
    input  wire [             GROUP-1:0] entry_valid,
    output wire [             BANKS-1:0] group_match,
    output wire [      BANKS*SLOT_W-1:0] group_slot,
    output wire [             BANKS-1:0] group_sector_match,
    output wire [      BANKS*SLOT_W-1:0] group_sector_slot,

    // ------------------------------------------------------------------------
    // Grant of an entry
    // ------------------------------------------------------------------------
    input wire                    grant_valid,
    input wire [      SLOT_W-1:0] grant_slot,
    input wire [`GK_SSADDR_W-1:0] grant_ssaddr
);

  localparam SSADDR_W = `GK_SSADDR_W;
  localparam SUB_W = `GK_SUB_W;
  localparam [SLOT_W-1:0] SLOT_NONE = {SLOT_W{1'b0}};
  localparam integer BASE_I = BASE;
  localparam [SLOT_W-1:0] BASE_SLOT = BASE_I[SLOT_W-1:0];
  localparam TOP_W = SLOT_W - GROUP_W;
  localparam [TOP_W-1:0] GROUP_TOP = BASE_SLOT[SLOT_W-1:GROUP_W];

  integer slot;
  integer bank;

  // ==========================================================================
  // Compare keys
  // ==========================================================================
  // The flops hold only the address, which changes only at a grant
  reg [SSADDR_W-1:0] addr_reg[0:GROUP-1];

  wire grant_here = grant_valid && (grant_slot[SLOT_W-1:GROUP_W] == GROUP_TOP);

  always @(posedge clk) begin
    if (grant_here) begin
      addr_reg[grant_slot[GROUP_W-1:0]] <= grant_ssaddr;
    end
  end

  // ==========================================================================
  // Probes
  // ==========================================================================
  // One sector comparator per entry and bank also gates the subsector
  // compare
  reg [BANKS*GROUP-1:0] probe_hits;
  reg [BANKS*GROUP-1:0] sector_hits;
  reg [   SSADDR_W-1:0] probe_addr;
  reg                   same_sector;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      probe_addr = probe_ssaddr[bank*SSADDR_W+:SSADDR_W];
      for (slot = 0; slot < GROUP; slot = slot + 1) begin
        same_sector = entry_valid[slot] &&
            (addr_reg[slot][SSADDR_W-1:SUB_W] == probe_addr[SSADDR_W-1:SUB_W]);
        sector_hits[bank*GROUP+slot] = same_sector;
        probe_hits[bank*GROUP+slot] = same_sector &&
            (addr_reg[slot][SUB_W-1:0] == probe_addr[SUB_W-1:0]);
      end
    end
  end

  // A subsector is held by at most one entry, so its slot is the OR of the
  // matching slot numbers. The sector match takes the lowest matching entry.
  genvar gbank;
  generate
    for (gbank = 0; gbank < BANKS; gbank = gbank + 1) begin : g_probe
      wire               sector_match;
      wire [GROUP_W-1:0] sector_index;

      gk_prio_enc #(
          .N    (GROUP),
          .IDX_W(GROUP_W)
      ) u_sector_enc (
          .in   (sector_hits[gbank*GROUP+:GROUP]),
          .valid(sector_match),
          .idx  (sector_index)
      );

      reg     [SLOT_W-1:0] hit_slot;
      integer              index;

      always @(*) begin
        hit_slot = SLOT_NONE;
        for (index = 0; index < GROUP; index = index + 1) begin
          if (probe_hits[gbank*GROUP+index]) begin
            hit_slot = hit_slot | (BASE_SLOT + index[SLOT_W-1:0]);
          end
        end
      end

      assign group_match[gbank] = |probe_hits[gbank*GROUP+:GROUP];
      assign group_slot[gbank*SLOT_W+:SLOT_W] = hit_slot;
      assign group_sector_match[gbank] = sector_match;
      assign group_sector_slot[gbank*SLOT_W+:SLOT_W] = {GROUP_TOP, sector_index};
    end
  endgenerate

endmodule
