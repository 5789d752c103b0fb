// ============================================================================
// gk_tracker_lookup.v : bank arbitration and lookup registers
// ============================================================================
`include "gk_defs.vh"

module gk_tracker_lookup #(
    parameter NUM_SP  = `GK_NUM_SP,
    parameter ENTRIES = `GK_TRK,
    parameter ENTRY_W = `GK_TRK_W,
    parameter BANKS   = `GK_BANKS
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Port sub-requests with an entry number
    // ------------------------------------------------------------------------
    input  wire [               NUM_SP-1:0] eligible,
    input  wire [       NUM_SP*ENTRY_W-1:0] pick_entry,
    input  wire [               NUM_SP-1:0] sp_req_write,
    input  wire [  NUM_SP*`GK_SSADDR_W-1:0] sp_req_ssaddr,
    input  wire [    NUM_SP*`GK_PART_W-1:0] sp_req_part,
    input  wire [NUM_SP*`GK_PORT_TAG_W-1:0] sp_req_tag,
    input  wire [    NUM_SP*`GK_BEAT_W-1:0] sp_req_beat_first,
    input  wire [    NUM_SP*`GK_BEAT_W-1:0] sp_req_beat_last,
    input  wire [               NUM_SP-1:0] sp_req_full,
    output wire [         BANKS*NUM_SP-1:0] port_take,

    // ------------------------------------------------------------------------
    // Picked entry per bank, with its payload
    // ------------------------------------------------------------------------
    input  wire [               BANKS-1:0] cand_valid,
    input  wire [       BANKS*ENTRY_W-1:0] cand_entry,
    input  wire [             BANKS*2-1:0] cand_port,
    input  wire [               BANKS-1:0] cand_write,
    input  wire [  BANKS*`GK_SSADDR_W-1:0] cand_ssaddr,
    input  wire [    BANKS*`GK_PART_W-1:0] cand_part,
    input  wire [BANKS*`GK_PORT_TAG_W-1:0] cand_tag,
    input  wire [    BANKS*`GK_BEAT_W-1:0] cand_beat_first,
    input  wire [    BANKS*`GK_BEAT_W-1:0] cand_beat_last,
    input  wire [               BANKS-1:0] cand_full,
    output wire [               BANKS-1:0] cand_take,
    input  wire [             ENTRIES-1:0] entry_head,

    // ------------------------------------------------------------------------
    // Lookups to the tag banks (T1)
    // ------------------------------------------------------------------------
    output wire [               BANKS-1:0] lk_valid,
    input  wire [               BANKS-1:0] lk_ready,
    output wire [       BANKS*ENTRY_W-1:0] lk_entry,
    output wire [      BANKS*`GK_OP_W-1:0] lk_op,
    output wire [               BANKS-1:0] lk_head,
    output wire [  BANKS*`GK_SSADDR_W-1:0] lk_ssaddr,
    output wire [    BANKS*`GK_PART_W-1:0] lk_part,
    output wire [             BANKS*2-1:0] lk_port,
    output wire [BANKS*`GK_PORT_TAG_W-1:0] lk_tag,
    output wire [    BANKS*`GK_BEAT_W-1:0] lk_beat_first,
    output wire [    BANKS*`GK_BEAT_W-1:0] lk_beat_last,
    output wire [               BANKS-1:0] lk_full
);

  // ==========================================================================
  // Widths and encodings
  // ==========================================================================
  localparam SSADDR_W = `GK_SSADDR_W;
  localparam SUB_W = `GK_SUB_W;
  localparam BANK_W = `GK_BANK_W;
  localparam PART_W = `GK_PART_W;
  localparam TAG_W = `GK_PORT_TAG_W;
  localparam BEAT_W = `GK_BEAT_W;
  localparam OP_W = `GK_OP_W;
  localparam SP_IDX_W = (NUM_SP > 1) ? $clog2(NUM_SP) : 1;

  localparam CLASS_INTERNAL = 0;
  localparam CLASS_PORT = 1;
  localparam CLASSES = 2;

  // ==========================================================================
  // Lookup registers
  // ==========================================================================
  reg [         BANKS-1:0] lk_valid_reg;
  reg [ BANKS*ENTRY_W-1:0] lk_entry_reg;
  reg [    BANKS*OP_W-1:0] lk_op_reg;
  reg [         BANKS-1:0] lk_head_reg;
  reg [BANKS*SSADDR_W-1:0] lk_ssaddr_reg;
  reg [  BANKS*PART_W-1:0] lk_part_reg;
  reg [       BANKS*2-1:0] lk_port_reg;
  reg [   BANKS*TAG_W-1:0] lk_tag_reg;
  reg [  BANKS*BEAT_W-1:0] lk_first_reg;
  reg [  BANKS*BEAT_W-1:0] lk_last_reg;
  reg [         BANKS-1:0] lk_full_reg;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank

      // ----------------------------------------------------------------------
      // Requesters
      // ----------------------------------------------------------------------
      reg [NUM_SP-1:0] port_req;

      integer req_port;
      always @(*) begin
        for (req_port = 0; req_port < NUM_SP; req_port = req_port + 1) begin
          port_req[req_port] = eligible[req_port] &&
              (sp_req_ssaddr[req_port*SSADDR_W+SUB_W+:BANK_W] == bank);
        end
      end

      wire                slot_free = !lk_valid_reg[bank] || lk_ready[bank];
      wire [ CLASSES-1:0] class_req;
      wire [ CLASSES-1:0] class_grant;
      // The class grant is used one-hot
      /* verilator lint_off UNUSEDSIGNAL */
      wire                class_idx;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [  NUM_SP-1:0] port_grant;
      wire [SP_IDX_W-1:0] port_idx;

      assign class_req[CLASS_INTERNAL] = cand_valid[bank];
      assign class_req[CLASS_PORT]     = |port_req;

      gk_rr_arb #(
          .N    (CLASSES),
          .IDX_W(1)
      ) u_class_arb (
          .clk      (clk),
          .rst_n    (rst_n),
          .req      (class_req),
          .advance  (slot_free),
          .grant    (class_grant),
          .grant_idx(class_idx)
      );

      gk_rr_arb #(
          .N    (NUM_SP),
          .IDX_W(SP_IDX_W)
      ) u_port_arb (
          .clk      (clk),
          .rst_n    (rst_n),
          .req      (port_req),
          .advance  (slot_free && class_grant[CLASS_PORT]),
          .grant    (port_grant),
          .grant_idx(port_idx)
      );

      wire take_internal = slot_free && class_grant[CLASS_INTERNAL];
      wire take_port = slot_free && class_grant[CLASS_PORT];

      assign cand_take[bank]                = take_internal;
      assign port_take[bank*NUM_SP+:NUM_SP] = take_port ? port_grant : {NUM_SP{1'b0}};

      // ----------------------------------------------------------------------
      // Lookup register
      // ----------------------------------------------------------------------
      wire [ENTRY_W-1:0] internal_idx = cand_entry[bank*ENTRY_W+:ENTRY_W];
      wire [1:0] port_number = {{(2 - SP_IDX_W) {1'b0}}, port_idx};

      always @(posedge clk) begin
        if (!rst_n) begin
          lk_valid_reg[bank]                     <= 1'b0;
          lk_entry_reg[bank*ENTRY_W+:ENTRY_W]    <= {ENTRY_W{1'b0}};
          lk_op_reg[bank*OP_W+:OP_W]             <= {OP_W{1'b0}};
          lk_head_reg[bank]                      <= 1'b0;
          lk_ssaddr_reg[bank*SSADDR_W+:SSADDR_W] <= {SSADDR_W{1'b0}};
          lk_part_reg[bank*PART_W+:PART_W]       <= {PART_W{1'b0}};
          lk_port_reg[bank*2+:2]                 <= 2'd0;
          lk_tag_reg[bank*TAG_W+:TAG_W]          <= {TAG_W{1'b0}};
          lk_first_reg[bank*BEAT_W+:BEAT_W]      <= {BEAT_W{1'b0}};
          lk_last_reg[bank*BEAT_W+:BEAT_W]       <= {BEAT_W{1'b0}};
          lk_full_reg[bank]                      <= 1'b0;
        end else if (take_port) begin
          lk_valid_reg[bank] <= 1'b1;
          lk_entry_reg[bank*ENTRY_W+:ENTRY_W] <= pick_entry[port_idx*ENTRY_W+:ENTRY_W];
          lk_op_reg[bank*OP_W+:OP_W] <= sp_req_write[port_idx] ? `GK_OP_WRITE : `GK_OP_READ;
          lk_head_reg[bank] <= 1'b0;
          lk_ssaddr_reg[bank*SSADDR_W+:SSADDR_W] <= sp_req_ssaddr[port_idx*SSADDR_W+:SSADDR_W];
          lk_part_reg[bank*PART_W+:PART_W] <= sp_req_part[port_idx*PART_W+:PART_W];
          lk_port_reg[bank*2+:2] <= port_number;
          lk_tag_reg[bank*TAG_W+:TAG_W] <= sp_req_tag[port_idx*TAG_W+:TAG_W];
          lk_first_reg[bank*BEAT_W+:BEAT_W] <= sp_req_beat_first[port_idx*BEAT_W+:BEAT_W];
          lk_last_reg[bank*BEAT_W+:BEAT_W] <= sp_req_beat_last[port_idx*BEAT_W+:BEAT_W];
          lk_full_reg[bank] <= sp_req_full[port_idx];
        end else if (take_internal) begin
          lk_valid_reg[bank] <= 1'b1;
          lk_entry_reg[bank*ENTRY_W+:ENTRY_W] <= internal_idx;
          lk_op_reg[bank*OP_W+:OP_W] <= cand_write[bank] ? `GK_OP_WRITE : `GK_OP_READ;
          lk_head_reg[bank] <= entry_head[internal_idx];
          lk_ssaddr_reg[bank*SSADDR_W+:SSADDR_W] <= cand_ssaddr[bank*SSADDR_W+:SSADDR_W];
          lk_part_reg[bank*PART_W+:PART_W] <= cand_part[bank*PART_W+:PART_W];
          lk_port_reg[bank*2+:2] <= cand_port[bank*2+:2];
          lk_tag_reg[bank*TAG_W+:TAG_W] <= cand_tag[bank*TAG_W+:TAG_W];
          lk_first_reg[bank*BEAT_W+:BEAT_W] <= cand_beat_first[bank*BEAT_W+:BEAT_W];
          lk_last_reg[bank*BEAT_W+:BEAT_W] <= cand_beat_last[bank*BEAT_W+:BEAT_W];
          lk_full_reg[bank] <= cand_full[bank];
        end else if (lk_ready[bank]) begin
          lk_valid_reg[bank] <= 1'b0;
        end
      end
    end
  endgenerate

  assign lk_valid      = lk_valid_reg;
  assign lk_entry      = lk_entry_reg;
  assign lk_op         = lk_op_reg;
  assign lk_head       = lk_head_reg;
  assign lk_ssaddr     = lk_ssaddr_reg;
  assign lk_part       = lk_part_reg;
  assign lk_port       = lk_port_reg;
  assign lk_tag        = lk_tag_reg;
  assign lk_beat_first = lk_first_reg;
  assign lk_beat_last  = lk_last_reg;
  assign lk_full       = lk_full_reg;

endmodule
