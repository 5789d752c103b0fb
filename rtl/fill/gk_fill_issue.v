// ============================================================================
// gk_fill_issue.v : far reads, near writes and far writes of the entries
// ============================================================================
`include "gk_defs.vh"

module gk_fill_issue #(
    parameter NUM_NP   = `GK_NUM_NP,
    parameter NUM_PART = `GK_NUM_PART,
    parameter SET_W   = `GK_SET_W,
    parameter WAY_W   = `GK_WAY_W,
    parameter NEAR_AW = `GK_NEAR_AW,
    parameter BUFS    = 1 << `GK_FILL_BUF_W,
    parameter BUF_W   = `GK_FILL_BUF_W,
    parameter SLOTS   = `GK_WB_RECORDS,
    parameter SLOT_W  = `GK_WB_RECORD_W,
    parameter JOBS    = 4,
    parameter JOB_W   = 2
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Buffer table
    // ------------------------------------------------------------------------
    input wire [            BUFS-1:0] busy,
    input wire [            BUFS-1:0] wb,
    input wire [            BUFS-1:0] link,
    input wire [            BUFS-1:0] frd_pend,
    input wire [            BUFS-1:0] copy_pend,
    input wire [            BUFS-1:0] nw_sent,
    input wire [            BUFS-1:0] fwr_sent,
    input wire [BUFS*`GK_FE_OP_W-1:0] buf_op,
    input wire [            BUFS-1:0] buf_nt,
    input wire [            BUFS-1:0] buf_near_port,
    input wire [ BUFS*`GK_PART_W-1:0] buf_part,
    input wire [     BUFS*SLOT_W-1:0] buf_slot,
    input wire [  BUFS*`GK_BEATS-1:0] buf_need,
    input wire [  BUFS*`GK_BEATS-1:0] buf_stored,
    input wire [  BUFS*`GK_BEATS-1:0] buf_poison,

    // ------------------------------------------------------------------------
    // Issue fields, written when a buffer is allocated
    // ------------------------------------------------------------------------
    input wire                    alloc_valid,
    input wire [       BUF_W-1:0] alloc_buf,
    input wire [ `GK_FE_OP_W-1:0] alloc_op,
    input wire [`GK_SSADDR_W-1:0] alloc_ssaddr,
    input wire [  `GK_BEAT_W-1:0] alloc_first,
    input wire [  `GK_BEAT_W-1:0] alloc_last,
    input wire [       WAY_W-1:0] alloc_way,
    input wire [  `GK_PART_W-1:0] alloc_part,
    input wire [    `GK_NT_W-1:0] alloc_nt_slot,
    input wire                    rdo_take,
    input wire [       BUF_W-1:0] rdo_buf,
    input wire [`GK_SSADDR_W-1:0] rdo_ssaddr,

    // ------------------------------------------------------------------------
    // Write-back records and data store room
    // ------------------------------------------------------------------------
    input wire [           SLOTS-1:0] slot_dep_clear,
    input wire [NUM_NP*(JOB_W+1)-1:0] nwd_jobs,
    input wire [             JOB_W:0] fwd_jobs,

    // ------------------------------------------------------------------------
    // Far reads
    // ------------------------------------------------------------------------
    output wire                    frd_valid,
    input  wire                    frd_ready,
    output wire [       BUF_W-1:0] frd_buf,
    output wire [`GK_SSADDR_W-1:0] frd_ssaddr,
    output wire [  `GK_BEAT_W-1:0] frd_beat,
    output wire [  `GK_PART_W-1:0] frd_part,
    output wire                    frd_load,
    output wire [       BUF_W-1:0] frd_pick,

    // ------------------------------------------------------------------------
    // Near writes
    // ------------------------------------------------------------------------
    output wire                  nw_valid,
    input  wire                  nw_ready,
    output wire [   NEAR_AW-1:0] nw_addr,
    output wire [     BUF_W-1:0] nw_buf,
    output wire [`GK_BEAT_W-1:0] nw_beat_first,
    output wire [`GK_BEAT_W-1:0] nw_beat_last,
    output wire                  nw_nt,
    output wire [  `GK_NT_W-1:0] nw_slot,
    output wire                  nw_port,
    output wire                  nw_accept,
    output wire                  nw_load,
    output wire [     BUF_W-1:0] nw_pick,

    // ------------------------------------------------------------------------
    // Far writes
    // ------------------------------------------------------------------------
    output wire                    fwr_valid,
    input  wire                    fwr_ready,
    output wire [       BUF_W-1:0] fwr_buf,
    output wire [`GK_SSADDR_W-1:0] fwr_ssaddr,
    output wire [  `GK_PART_W-1:0] fwr_part,
    output wire [  `GK_BEAT_W-1:0] fwr_first,
    output wire [  `GK_BEAT_W-1:0] fwr_last,
    output wire [   `GK_BEATS-1:0] fwr_poison,
    output wire                    fwr_accept,
    output wire                    fwr_load,
    output wire [       BUF_W-1:0] fwr_pick,

    // ------------------------------------------------------------------------
    // Far scheduler: writes waiting for issue and their grants
    // ------------------------------------------------------------------------
    output wire [  NUM_PART-1:0] fq_wr_work,
    output wire                  fq_wr_room,
    output wire [       BUF_W:0] fq_wr_waiting,
    input  wire                  fq_grant_valid,
    input  wire                  fq_grant_write,
    input  wire [`GK_PART_W-1:0] fq_grant_part
);

  // ==========================================================================
  // Sizes and codes
  // ==========================================================================
  localparam BEATS = `GK_BEATS;
  localparam BEAT_W = `GK_BEAT_W;
  localparam SUB_W = `GK_SUB_W;
  localparam SSADDR_W = `GK_SSADDR_W;
  localparam PART_W = `GK_PART_W;
  localparam OP_W = `GK_FE_OP_W;

  localparam [BEATS-1:0] ALL_BEATS = {BEATS{1'b1}};
  localparam integer BEAT_MAX = BEATS - 1;
  localparam [BEAT_W-1:0] BEAT_TOP = BEAT_MAX[BEAT_W-1:0];

  integer              buffer;
  integer              port;
  integer              part;

  // ==========================================================================
  // Buffer fields
  // ==========================================================================
  wire    [  OP_W-1:0] op_of    [0:BUFS-1];
  wire    [PART_W-1:0] part_of  [0:BUFS-1];
  wire    [SLOT_W-1:0] slot_of  [0:BUFS-1];
  wire    [ BEATS-1:0] need_of  [0:BUFS-1];
  wire    [ BEATS-1:0] stored_of[0:BUFS-1];
  wire    [ BEATS-1:0] poison_of[0:BUFS-1];

  genvar gbuf;
  generate
    for (gbuf = 0; gbuf < BUFS; gbuf = gbuf + 1) begin : g_field
      assign op_of[gbuf]     = buf_op[gbuf*OP_W+:OP_W];
      assign part_of[gbuf]   = buf_part[gbuf*PART_W+:PART_W];
      assign slot_of[gbuf]   = buf_slot[gbuf*SLOT_W+:SLOT_W];
      assign need_of[gbuf]   = buf_need[gbuf*BEATS+:BEATS];
      assign stored_of[gbuf] = buf_stored[gbuf*BEATS+:BEATS];
      assign poison_of[gbuf] = buf_poison[gbuf*BEATS+:BEATS];
    end
  endgenerate

  // ==========================================================================
  // Issue field RAMs
  // ==========================================================================
  // Each pick reads its own RAM in the cycle it loads, and the RAM output
  // stands for the request until the next load. A buffer is picked only
  // after a state bit set by its allocation, so a row is never read in the
  // cycle that writes it. Read-outs keep their far write address apart from
  // the fills, so each RAM takes one write per cycle.
  localparam FRD_W = SSADDR_W + BEAT_W + PART_W;
  localparam NW_W = SET_W + SUB_W + WAY_W + 2 * BEAT_W + 1 + `GK_NT_W;
  localparam FWR_W = SSADDR_W + 2 * BEAT_W;
  localparam FIELD_FLOP_BITS = 1024;

  wire [OP_W-1:0] alloc_base = alloc_op & ~({{(OP_W - 1) {1'b0}}, 1'b1} << `GK_FE_NT_BIT);
  wire alloc_partial = (alloc_base == `GK_FE_WRITE_HIT) || (alloc_base == `GK_FE_WRITE_FULL);
  wire [BEAT_W-1:0] alloc_nw_first = alloc_partial ? alloc_first : {BEAT_W{1'b0}};
  wire [BEAT_W-1:0] alloc_nw_last = alloc_partial ? alloc_last : BEAT_TOP;

  wire [FRD_W-1:0] frd_word;
  wire [NW_W-1:0] nw_word;
  wire [FWR_W-1:0] fwr_fill_word;
  wire [SSADDR_W-1:0] fwr_rdo_ssaddr;

  gk_ram_1r1w #(
      .WIDTH    (FRD_W),
      .DEPTH    (BUFS),
      .ADDR_W   (BUF_W),
      .FLOP_BITS(FIELD_FLOP_BITS)
  ) u_frd_fields (
      .clk  (clk),
      .re   (frd_load),
      .raddr(frd_pick),
      .rdata(frd_word),
      .we   (alloc_valid),
      .waddr(alloc_buf),
      .wdata({alloc_ssaddr, alloc_first, alloc_part})
  );

  gk_ram_1r1w #(
      .WIDTH    (NW_W),
      .DEPTH    (BUFS),
      .ADDR_W   (BUF_W),
      .FLOP_BITS(FIELD_FLOP_BITS)
  ) u_nw_fields (
      .clk(clk),
      .re(nw_load),
      .raddr(nw_pick),
      .rdata(nw_word),
      .we(alloc_valid),
      .waddr(alloc_buf),
      .wdata({
        alloc_ssaddr[SUB_W+:SET_W],
        alloc_ssaddr[SUB_W-1:0],
        alloc_way,
        alloc_nw_first,
        alloc_nw_last,
        alloc_op[`GK_FE_NT_BIT],
        alloc_nt_slot
      })
  );

  gk_ram_1r1w #(
      .WIDTH    (FWR_W),
      .DEPTH    (BUFS),
      .ADDR_W   (BUF_W),
      .FLOP_BITS(FIELD_FLOP_BITS)
  ) u_fwr_fields (
      .clk  (clk),
      .re   (fwr_load),
      .raddr(fwr_pick),
      .rdata(fwr_fill_word),
      .we   (alloc_valid),
      .waddr(alloc_buf),
      .wdata({alloc_ssaddr, alloc_first, alloc_last})
  );

  gk_ram_1r1w #(
      .WIDTH    (SSADDR_W),
      .DEPTH    (BUFS),
      .ADDR_W   (BUF_W),
      .FLOP_BITS(FIELD_FLOP_BITS)
  ) u_rdo_fields (
      .clk  (clk),
      .re   (fwr_load),
      .raddr(fwr_pick),
      .rdata(fwr_rdo_ssaddr),
      .we   (rdo_take),
      .waddr(rdo_buf),
      .wdata(rdo_ssaddr)
  );

  // ==========================================================================
  // Far read issue
  // ==========================================================================
  reg              frd_valid_reg;
  reg  [BUF_W-1:0] frd_buf_reg;
  wire [ BUFS-1:0] frd_grant;

  gk_rr_arb #(
      .N    (BUFS),
      .IDX_W(BUF_W)
  ) u_frd_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (frd_pend),
      .advance  (frd_load),
      .grant    (frd_grant),
      .grant_idx(frd_pick)
  );

  assign frd_load = (|frd_grant) && (!frd_valid_reg || frd_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      frd_valid_reg <= 1'b0;
      frd_buf_reg   <= {BUF_W{1'b0}};
    end else if (frd_load) begin
      frd_valid_reg <= 1'b1;
      frd_buf_reg   <= frd_pick;
    end else if (frd_ready) begin
      frd_valid_reg <= 1'b0;
    end
  end

  assign frd_valid = frd_valid_reg;
  assign frd_buf = frd_buf_reg;
  assign {frd_ssaddr, frd_beat, frd_part} = frd_word;

  // ==========================================================================
  // Near writes
  // ==========================================================================
  reg                 nw_valid_reg;
  reg  [   BUF_W-1:0] nw_buf_reg;
  reg  [  NUM_NP-1:0] nw_room;
  reg  [    BUFS-1:0] nw_ready_vec;
  wire [    BUFS-1:0] nw_grant;
  wire [   SET_W-1:0] nw_set;
  wire [   SUB_W-1:0] nw_sub;
  wire [   WAY_W-1:0] nw_way;
  wire [  BEAT_W-1:0] nw_first;
  wire [  BEAT_W-1:0] nw_last;
  wire                nw_to_nt;
  wire [`GK_NT_W-1:0] nw_nt_slot;

  assign {nw_set, nw_sub, nw_way, nw_first, nw_last, nw_to_nt, nw_nt_slot} = nw_word;

  wire nw_port_now = !nw_to_nt && (NUM_NP > 1) && nw_set[0];

  always @(*) begin
    for (port = 0; port < NUM_NP; port = port + 1) begin
      nw_room[port] = ({1'b0, nwd_jobs[port*(JOB_W+1)+:JOB_W+1]} +
                       {{JOB_W{1'b0}}, nw_valid_reg && (nw_port_now == port[0])}) < JOBS;
    end
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
      nw_ready_vec[buffer] = busy[buffer] && !wb[buffer] && !nw_sent[buffer] &&
          (op_of[buffer] != `GK_FE_WRITE_AROUND) &&
          ((stored_of[buffer] & need_of[buffer]) == need_of[buffer]) &&
          !frd_pend[buffer] && !copy_pend[buffer] &&
          !link[buffer] &&
          nw_room[buf_nt[buffer]?1'b0 : buf_near_port[buffer]];
    end
  end

  gk_rr_arb #(
      .N    (BUFS),
      .IDX_W(BUF_W)
  ) u_nw_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (nw_ready_vec),
      .advance  (nw_load),
      .grant    (nw_grant),
      .grant_idx(nw_pick)
  );

  assign nw_load = (|nw_grant) && (!nw_valid_reg || nw_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      nw_valid_reg <= 1'b0;
      nw_buf_reg   <= {BUF_W{1'b0}};
    end else if (nw_load) begin
      nw_valid_reg <= 1'b1;
      nw_buf_reg   <= nw_pick;
    end else if (nw_ready) begin
      nw_valid_reg <= 1'b0;
    end
  end

  assign nw_valid      = nw_valid_reg;
  assign nw_addr       = {nw_set, nw_way, nw_sub, nw_first, 6'd0};
  assign nw_buf        = nw_buf_reg;
  assign nw_beat_first = nw_first;
  assign nw_beat_last  = nw_last;
  assign nw_port       = nw_port_now;
  assign nw_nt         = nw_to_nt;
  assign nw_slot       = nw_nt_slot;
  assign nw_accept     = nw_valid_reg && nw_ready;

  // ==========================================================================
  // Far writes
  // ==========================================================================
  reg fwr_valid_reg;
  reg [BUF_W-1:0] fwr_buf_reg;
  reg [PART_W-1:0] fwr_part_reg;
  reg [BEATS-1:0] fwr_poison_reg;
  wire fwd_room = ({1'b0, fwd_jobs} + {{JOB_W{1'b0}}, fwr_valid_reg}) < JOBS;
  reg [BUFS-1:0] fwr_ready_vec;
  wire [BUFS-1:0] fwr_grant;
  reg [BUFS-1:0] fwr_cand;
  reg [NUM_PART-1:0] wr_work_next;
  reg [NUM_PART-1:0] wr_work_reg;
  reg [BUF_W:0] wr_waiting_next;
  reg [BUF_W:0] wr_waiting_reg;
  wire wr_grant = fq_grant_valid && fq_grant_write;

  // Write-backs and write-arounds ready for far issue, by partition. A
  // write-back belongs to the partition of its record.
  always @(*) begin
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
      fwr_cand[buffer] = busy[buffer] && !fwr_sent[buffer] &&
          ((wb[buffer] && (stored_of[buffer] == ALL_BEATS) && slot_dep_clear[slot_of[buffer]]) ||
           (!wb[buffer] && (op_of[buffer] == `GK_FE_WRITE_AROUND) && !copy_pend[buffer] &&
            ((stored_of[buffer] & need_of[buffer]) == need_of[buffer])));
      fwr_ready_vec[buffer] = fwr_cand[buffer] && wr_grant && (part_of[buffer] == fq_grant_part);
    end
  end

  // The registered copies leave out the one picked this cycle, so a grant
  // always finds a write of its partition. The count is taken over every
  // candidate and less one for a grant, because a count of the candidates
  // left after the pick put the far scheduler's grant, the write arbiter
  // and the adder tree in one cycle.
  wire [BUF_W:0] cand_count;

  gk_popcount #(
      .N    (BUFS),
      .CNT_W(BUF_W + 1)
  ) u_cand_count (
      .in   (fwr_cand),
      .count(cand_count)
  );

  always @(*) begin
    wr_work_next = {NUM_PART{1'b0}};
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
      if (fwr_cand[buffer] && !fwr_grant[buffer]) begin
        for (part = 0; part < NUM_PART; part = part + 1) begin
          if (part_of[buffer] == part[PART_W-1:0]) begin
            wr_work_next[part] = 1'b1;
          end
        end
      end
    end
    wr_waiting_next = cand_count - {{BUF_W{1'b0}}, |fwr_ready_vec};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_work_reg    <= {NUM_PART{1'b0}};
      wr_waiting_reg <= {(BUF_W + 1) {1'b0}};
    end else begin
      wr_work_reg    <= wr_work_next;
      wr_waiting_reg <= wr_waiting_next;
    end
  end

  assign fq_wr_work    = wr_work_reg;
  assign fq_wr_waiting = wr_waiting_reg;
  assign fq_wr_room    = fwd_room && (!fwr_valid_reg || fwr_ready);

  gk_rr_arb #(
      .N    (BUFS),
      .IDX_W(BUF_W)
  ) u_fwr_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (fwr_ready_vec),
      .advance  (fwr_load),
      .grant    (fwr_grant),
      .grant_idx(fwr_pick)
  );

  assign fwr_load = |fwr_grant;

  // A write-around sends its own beats. A read-out buffer holds its
  // record's address, partition and poison since the read-out was taken.
  wire fwr_around = !wb[fwr_pick];
  reg  fwr_around_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fwr_valid_reg  <= 1'b0;
      fwr_around_reg <= 1'b0;
      fwr_buf_reg    <= {BUF_W{1'b0}};
      fwr_part_reg   <= {PART_W{1'b0}};
      fwr_poison_reg <= {BEATS{1'b0}};
    end else if (fwr_load) begin
      fwr_valid_reg  <= 1'b1;
      fwr_around_reg <= fwr_around;
      fwr_buf_reg    <= fwr_pick;
      fwr_part_reg   <= part_of[fwr_pick];
      fwr_poison_reg <= fwr_around ? {BEATS{1'b0}} : poison_of[fwr_pick];
    end else if (fwr_ready) begin
      fwr_valid_reg <= 1'b0;
    end
  end

  wire [SSADDR_W-1:0] fwr_fill_ssaddr;
  wire [  BEAT_W-1:0] fwr_fill_first;
  wire [  BEAT_W-1:0] fwr_fill_last;

  assign {fwr_fill_ssaddr, fwr_fill_first, fwr_fill_last} = fwr_fill_word;

  assign fwr_valid = fwr_valid_reg;
  assign fwr_buf = fwr_buf_reg;
  assign fwr_ssaddr = fwr_around_reg ? fwr_fill_ssaddr : fwr_rdo_ssaddr;
  assign fwr_part = fwr_part_reg;
  assign fwr_poison = fwr_poison_reg;
  assign fwr_first = fwr_around_reg ? fwr_fill_first : {BEAT_W{1'b0}};
  assign fwr_last = fwr_around_reg ? fwr_fill_last : BEAT_TOP;
  assign fwr_accept = fwr_valid_reg && fwr_ready;

endmodule
