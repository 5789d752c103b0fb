// ============================================================================
// gk_fill_table.v : fill entry state, fields and their updates
// ============================================================================
`include "gk_defs.vh"

module gk_fill_table #(
    parameter NUM_NP = `GK_NUM_NP,
    parameter SET_W  = `GK_SET_W,
    parameter WAY_W  = `GK_WAY_W,
    parameter BUFS   = 1 << `GK_FILL_BUF_W,
    parameter BUF_W  = `GK_FILL_BUF_W,
    parameter SLOTS  = `GK_WB_RECORDS,
    parameter SLOT_W = `GK_WB_RECORD_W
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Allocation by a dispatch, a far issue or a read-out
    // ------------------------------------------------------------------------
    input wire                      alloc_valid,
    input wire [         BUF_W-1:0] free_low,
    input wire [         BUF_W-1:0] dfree_low,
    input wire [   `GK_FE_OP_W-1:0] alloc_op,
    input wire [               1:0] alloc_port,
    input wire [`GK_PORT_TAG_W-1:0] alloc_tag,
    input wire [    `GK_BEAT_W-1:0] alloc_first,
    input wire [    `GK_BEAT_W-1:0] alloc_last,
    input wire [  `GK_SSADDR_W-1:0] alloc_ssaddr,
    input wire [         WAY_W-1:0] alloc_way,
    input wire [    `GK_PART_W-1:0] alloc_part,
    input wire [        SLOT_W-1:0] alloc_slot,
    input wire [      `GK_NT_W-1:0] alloc_nt_slot,
    input wire                      alloc_link,
    input wire                      rdo_take,
    input wire [         BUF_W-1:0] rdo_buf,
    input wire [         BUF_W-1:0] rdo_dslot,
    input wire [        SLOT_W-1:0] rdo_slot,
    input wire [     `GK_SUB_W-1:0] rdo_sub,
    input wire [  `GK_SECTOR_W-1:0] rdo_sector,
    input wire [    `GK_PART_W-1:0] rdo_part,
    input wire                      rdo_poison,
    input wire [          BUFS-1:0] data_done,

    // ------------------------------------------------------------------------
    // Data arriving and issue progress
    // ------------------------------------------------------------------------
    input wire                         far_req_valid,
    input wire                         far_grant,
    input wire [            BUF_W-1:0] far_req_buf,
    input wire [       `GK_BEAT_W-1:0] far_req_beat,
    input wire                         copy_req_valid,
    input wire                         copy_grant,
    input wire [            BUF_W-1:0] copy_req_buf,
    input wire [       `GK_BEAT_W-1:0] copy_req_beat,
    input wire [           NUM_NP-1:0] nrr_valid,
    input wire [           NUM_NP-1:0] nrr_ready,
    input wire [     NUM_NP*BUF_W-1:0] nrr_buf,
    input wire [NUM_NP*`GK_BEAT_W-1:0] nrr_beat,
    input wire [         NUM_NP*2-1:0] nrr_resp,
    input wire                         far_take,
    input wire [            BUF_W-1:0] frr_buf,
    input wire [                  1:0] frr_resp,
    input wire                         frr_poison,
    input wire                         frd_load,
    input wire [            BUF_W-1:0] frd_pick,
    input wire                         copy_load,
    input wire [            BUF_W-1:0] copy_pick,
    input wire                         nw_load,
    input wire [            BUF_W-1:0] nw_pick,
    input wire                         fwr_load,
    input wire [            BUF_W-1:0] fwr_pick,
    input wire [            SLOTS-1:0] slot_rdo_busy,

    // ------------------------------------------------------------------------
    // Responses and reports
    // ------------------------------------------------------------------------
    input wire [      NUM_NP-1:0] nb_valid,
    input wire [NUM_NP*BUF_W-1:0] nb_buf,
    input wire [    NUM_NP*2-1:0] nb_resp,
    input wire                    ntb_valid,
    input wire [       BUF_W-1:0] ntb_buf,
    input wire                    fb_valid,
    input wire [       BUF_W-1:0] fb_buf,
    input wire [             1:0] fb_resp,
    input wire                    fix_clear,
    input wire [       BUF_W-1:0] fix_clear_buf,
    input wire [        BUFS-1:0] wdone_sent,
    input wire [        BUFS-1:0] done_sent,
    input wire [        BUFS-1:0] rel_sent,

    // ------------------------------------------------------------------------
    // Buffer state
    // ------------------------------------------------------------------------
    output wire [BUFS-1:0] busy,
    output wire [BUFS-1:0] wb,
    output wire [BUFS-1:0] link,
    output wire [BUFS-1:0] limit,
    output wire [BUFS-1:0] frd_pend,
    output wire [BUFS-1:0] copy_pend,
    output wire [BUFS-1:0] nw_sent,
    output wire [BUFS-1:0] fwr_sent,
    output wire [BUFS-1:0] acked,
    output wire [BUFS-1:0] err,
    output wire [BUFS-1:0] wdone_pend,
    output wire [BUFS-1:0] done_pend,
    output wire [BUFS-1:0] rel_pend,
    output wire [BUFS-1:0] fix_pend,
    output wire [BUFS-1:0] data,
    output reg  [BUFS-1:0] freeing,

    // ------------------------------------------------------------------------
    // Buffer fields, flat
    // ------------------------------------------------------------------------
    output wire [   BUFS*`GK_FE_OP_W-1:0] buf_op,
    output wire [               BUFS-1:0] buf_nt,
    output wire [             BUFS*2-1:0] buf_port,
    output wire [BUFS*`GK_PORT_TAG_W-1:0] buf_tag,
    output wire [    BUFS*`GK_BEAT_W-1:0] buf_first,
    output wire [    BUFS*`GK_BEAT_W-1:0] buf_last,
    output wire [  BUFS*`GK_SSADDR_W-1:0] buf_ssaddr,
    output wire [         BUFS*SET_W-1:0] buf_set,
    output wire [         BUFS*WAY_W-1:0] buf_way,
    output wire [               BUFS-1:0] buf_near_port,
    output wire [    BUFS*`GK_PART_W-1:0] buf_part,
    output wire [        BUFS*SLOT_W-1:0] buf_slot,
    output wire [     BUFS*`GK_BEATS-1:0] buf_need,
    output wire [     BUFS*`GK_BEATS-1:0] buf_stored,
    output wire [     BUFS*`GK_BEATS-1:0] buf_poison,
    output wire [         BUFS*BUF_W-1:0] buf_dslot,

    // ------------------------------------------------------------------------
    // Record of a finished read-out or far write
    // ------------------------------------------------------------------------
    output reg  [          NUM_NP-1:0] rdo_done_valid,
    output reg  [   NUM_NP*SLOT_W-1:0] rdo_done_slot,
    output reg  [NUM_NP*`GK_SUB_W-1:0] rdo_done_sub,
    output wire [          SLOT_W-1:0] fb_slot,
    output wire [       `GK_SUB_W-1:0] fb_sub,

    // ------------------------------------------------------------------------
    // NT fill that lost its far data
    // ------------------------------------------------------------------------
    output wire                nt_poison_valid,
    output wire [`GK_NT_W-1:0] nt_poison_slot
);

  // ==========================================================================
  // Sizes and codes
  // ==========================================================================
  localparam BEATS = `GK_BEATS;
  localparam BEAT_W = `GK_BEAT_W;
  localparam SUB_W = `GK_SUB_W;
  localparam SSADDR_W = `GK_SSADDR_W;
  localparam PART_W = `GK_PART_W;
  localparam TAG_W = `GK_PORT_TAG_W;
  localparam OP_W = `GK_FE_OP_W;

  localparam [BEATS-1:0] ALL_BEATS = {BEATS{1'b1}};

  function automatic [BEATS-1:0] beat_range;
    input [BEAT_W-1:0] first;
    input [BEAT_W-1:0] last;
    integer beat;
    begin
      beat_range = {BEATS{1'b0}};
      for (beat = 0; beat < BEATS; beat = beat + 1) begin
        beat_range[beat] = (beat >= first) && (beat <= last);
      end
    end
  endfunction

  function automatic needs_far;
    input [OP_W-1:0] op;
    begin
      needs_far = (op == `GK_FE_READ_FILL) || (op == `GK_FE_WRITE_FILL);
    end
  endfunction

  function automatic is_write;
    input [OP_W-1:0] op;
    begin
      is_write = (op == `GK_FE_WRITE_HIT) || (op == `GK_FE_WRITE_FILL) ||
          (op == `GK_FE_WRITE_FULL) || (op == `GK_FE_WRITE_AROUND);
    end
  endfunction

  // The op is kept as its main-array op, with the NT buffer bit apart
  function automatic [OP_W-1:0] base_op;
    input [OP_W-1:0] op;
    begin
      base_op = op;
      base_op[`GK_FE_NT_BIT] = 1'b0;
    end
  endfunction

  // Fills and write-arounds count against the fill limit. The flag is kept
  // beside the op so that the pop unit's count starts at a register.
  function automatic under_limit;
    input [OP_W-1:0] op;
    begin
      under_limit = (op == `GK_FE_READ_FILL) || (op == `GK_FE_WRITE_FILL) ||
          (op == `GK_FE_WRITE_AROUND);
    end
  endfunction

  wire    [    OP_W-1:0] alloc_base = base_op(alloc_op);

  integer                buffer;
  integer                port;

  // ==========================================================================
  // Buffer table
  // ==========================================================================
  reg     [    BUFS-1:0] busy_reg;
  reg     [    BUFS-1:0] wb_reg;
  reg     [    BUFS-1:0] link_reg;
  reg     [    BUFS-1:0] limit_reg;
  reg     [    BUFS-1:0] frd_pend_reg;
  reg     [    BUFS-1:0] copy_pend_reg;
  reg     [    BUFS-1:0] nw_sent_reg;
  reg     [    BUFS-1:0] fwr_sent_reg;
  reg     [    BUFS-1:0] acked_reg;
  reg     [    BUFS-1:0] err_reg;
  reg     [    BUFS-1:0] wdone_pend_reg;
  reg     [    BUFS-1:0] done_pend_reg;
  reg     [    BUFS-1:0] rel_pend_reg;
  reg     [    BUFS-1:0] fix_pend_reg;
  reg     [    BUFS-1:0] data_reg;
  reg     [    BUFS-1:0] early_reg;
  reg     [    OP_W-1:0] op_mem                         [0:BUFS-1];
  reg     [    BUFS-1:0] nt_reg;
  reg     [`GK_NT_W-1:0] nt_slot_mem                    [0:BUFS-1];
  reg     [         1:0] port_mem                       [0:BUFS-1];
  reg     [   TAG_W-1:0] tag_mem                        [0:BUFS-1];
  reg     [  BEAT_W-1:0] first_mem                      [0:BUFS-1];
  reg     [  BEAT_W-1:0] last_mem                       [0:BUFS-1];
  reg     [SSADDR_W-1:0] ssaddr_mem                     [0:BUFS-1];
  reg     [   WAY_W-1:0] way_mem                        [0:BUFS-1];
  reg     [  PART_W-1:0] part_mem                       [0:BUFS-1];
  reg     [  SLOT_W-1:0] slot_mem                       [0:BUFS-1];
  reg     [   BEATS-1:0] need_mem                       [0:BUFS-1];
  reg     [   BEATS-1:0] stored_reg                     [0:BUFS-1];
  reg     [   BEATS-1:0] poison_reg                     [0:BUFS-1];
  reg     [   BUF_W-1:0] dslot_mem                      [0:BUFS-1];


  assign busy       = busy_reg;
  assign wb         = wb_reg;
  assign link       = link_reg;
  assign limit      = limit_reg;
  assign frd_pend   = frd_pend_reg;
  assign copy_pend  = copy_pend_reg;
  assign nw_sent    = nw_sent_reg;
  assign fwr_sent   = fwr_sent_reg;
  assign acked      = acked_reg;
  assign err        = err_reg;
  assign wdone_pend = wdone_pend_reg;
  assign done_pend  = done_pend_reg;
  assign rel_pend   = rel_pend_reg;
  assign fix_pend   = fix_pend_reg;
  assign buf_nt     = nt_reg;
  assign data       = data_reg;

  genvar gtable;
  generate
    for (gtable = 0; gtable < BUFS; gtable = gtable + 1) begin : g_flat
      assign buf_op[gtable*OP_W+:OP_W]             = op_mem[gtable];
      assign buf_port[gtable*2+:2]                 = port_mem[gtable];
      assign buf_tag[gtable*TAG_W+:TAG_W]          = tag_mem[gtable];
      assign buf_first[gtable*BEAT_W+:BEAT_W]      = first_mem[gtable];
      assign buf_last[gtable*BEAT_W+:BEAT_W]       = last_mem[gtable];
      assign buf_ssaddr[gtable*SSADDR_W+:SSADDR_W] = ssaddr_mem[gtable];
      assign buf_set[gtable*SET_W+:SET_W]          = ssaddr_mem[gtable][SUB_W+:SET_W];
      assign buf_way[gtable*WAY_W+:WAY_W]          = way_mem[gtable];
      assign buf_near_port[gtable]                 = (NUM_NP > 1) && ssaddr_mem[gtable][SUB_W];
      assign buf_part[gtable*PART_W+:PART_W]       = part_mem[gtable];
      assign buf_slot[gtable*SLOT_W+:SLOT_W]       = slot_mem[gtable];
      assign buf_need[gtable*BEATS+:BEATS]         = need_mem[gtable];
      assign buf_stored[gtable*BEATS+:BEATS]       = stored_reg[gtable];
      assign buf_poison[gtable*BEATS+:BEATS]       = poison_reg[gtable];
      assign buf_dslot[gtable*BUF_W+:BUF_W]        = dslot_mem[gtable];
    end
  endgenerate

  // An NT fill poisons its entry instead of sending a tag fix-up
  assign nt_poison_valid = far_take && nt_reg[frr_buf] &&
      ((frr_resp != `GK_RESP_OKAY) || frr_poison);
  assign nt_poison_slot = nt_slot_mem[frr_buf];

  assign fb_slot = slot_mem[fb_buf];
  assign fb_sub = ssaddr_mem[fb_buf][SUB_W-1:0];

  // ==========================================================================
  // Read-out completion
  // ==========================================================================
  reg [BEATS-1:0] nrr_beat_bit;
  reg [BUF_W-1:0] nrr_buf_port;
  always @(*) begin
    for (port = 0; port < NUM_NP; port = port + 1) begin
      nrr_buf_port = nrr_buf[port*BUF_W+:BUF_W];
      nrr_beat_bit = {{(BEATS - 1) {1'b0}}, 1'b1} << nrr_beat[port*BEAT_W+:BEAT_W];
      rdo_done_valid[port] = nrr_valid[port] && nrr_ready[port] &&
          ((stored_reg[nrr_buf_port] | nrr_beat_bit) == ALL_BEATS);
      rdo_done_slot[port*SLOT_W+:SLOT_W] = slot_mem[nrr_buf_port];
      rdo_done_sub[port*SUB_W+:SUB_W] = ssaddr_mem[nrr_buf_port][SUB_W-1:0];
    end
  end

  // ==========================================================================
  // Read-out fields from the record RAM
  // ==========================================================================
  reg             rdo_late_reg;
  reg [BUF_W-1:0] rdo_late_buf_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rdo_late_reg     <= 1'b0;
      rdo_late_buf_reg <= {BUF_W{1'b0}};
    end else begin
      rdo_late_reg <= rdo_take;
      if (rdo_take) begin
        rdo_late_buf_reg <= rdo_buf;
      end
    end
  end

  // ==========================================================================
  // Buffer table update
  // ==========================================================================
  reg [ BUFS-1:0] nb_hit;
  reg [ BUFS-1:0] nb_err;
  reg [BEATS-1:0] stored_next[0:BUFS-1];
  reg [BEATS-1:0] poison_next[0:BUFS-1];
  always @(*) begin
    nb_hit = {BUFS{1'b0}};
    nb_err = {BUFS{1'b0}};
    for (port = 0; port < NUM_NP; port = port + 1) begin
      if (nb_valid[port]) begin
        nb_hit[nb_buf[port*BUF_W+:BUF_W]] = 1'b1;
        if (nb_resp[port*2+:2] != `GK_RESP_OKAY) begin
          nb_err[nb_buf[port*BUF_W+:BUF_W]] = 1'b1;
        end
      end
    end
    if (ntb_valid) begin
      nb_hit[ntb_buf] = 1'b1;
    end

    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
      freeing[buffer] = busy_reg[buffer] && acked_reg[buffer] && !fix_pend_reg[buffer] &&
          !wdone_pend_reg[buffer] &&
          !done_pend_reg[buffer] && !rel_pend_reg[buffer];
      stored_next[buffer] = stored_reg[buffer];
      poison_next[buffer] = poison_reg[buffer];
      if (far_req_valid && far_grant && (far_req_buf == buffer[BUF_W-1:0])) begin
        stored_next[buffer][far_req_beat] = 1'b1;
      end
      if (copy_req_valid && copy_grant && (copy_req_buf == buffer[BUF_W-1:0])) begin
        stored_next[buffer][copy_req_beat] = 1'b1;
      end
      for (port = 0; port < NUM_NP; port = port + 1) begin
        if (nrr_valid[port] && nrr_ready[port] && (nrr_buf[port*BUF_W+:BUF_W] == buffer[BUF_W-1:0])) begin
          stored_next[buffer][nrr_beat[port*BEAT_W+:BEAT_W]] = 1'b1;
          if (nrr_resp[port*2+:2] != `GK_RESP_OKAY) begin
            poison_next[buffer][nrr_beat[port*BEAT_W+:BEAT_W]] = 1'b1;
          end
        end
      end
      if (rdo_late_reg && rdo_poison && (rdo_late_buf_reg == buffer[BUF_W-1:0])) begin
        poison_next[buffer] = ALL_BEATS;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg       <= {BUFS{1'b0}};
      wb_reg         <= {BUFS{1'b0}};
      link_reg       <= {BUFS{1'b0}};
      limit_reg      <= {BUFS{1'b0}};
      frd_pend_reg   <= {BUFS{1'b0}};
      copy_pend_reg  <= {BUFS{1'b0}};
      nw_sent_reg    <= {BUFS{1'b0}};
      fwr_sent_reg   <= {BUFS{1'b0}};
      acked_reg      <= {BUFS{1'b0}};
      err_reg        <= {BUFS{1'b0}};
      wdone_pend_reg <= {BUFS{1'b0}};
      done_pend_reg  <= {BUFS{1'b0}};
      rel_pend_reg   <= {BUFS{1'b0}};
      fix_pend_reg   <= {BUFS{1'b0}};
      nt_reg         <= {BUFS{1'b0}};
      data_reg       <= {BUFS{1'b0}};
      early_reg      <= {BUFS{1'b0}};
      for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
        stored_reg[buffer] <= {BEATS{1'b0}};
        poison_reg[buffer] <= {BEATS{1'b0}};
      end
    end else begin
      for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
        stored_reg[buffer] <= stored_next[buffer];
        poison_reg[buffer] <= poison_next[buffer];

        // Progress
        if (link_reg[buffer] && !slot_rdo_busy[slot_mem[buffer]]) begin
          link_reg[buffer] <= 1'b0;
        end
        if (frd_load && (frd_pick == buffer[BUF_W-1:0])) begin
          frd_pend_reg[buffer] <= 1'b0;
        end
        if (copy_load && (copy_pick == buffer[BUF_W-1:0])) begin
          copy_pend_reg[buffer] <= 1'b0;
        end
        if (nw_load && (nw_pick == buffer[BUF_W-1:0])) begin
          nw_sent_reg[buffer] <= 1'b1;
        end
        if (fwr_load && (fwr_pick == buffer[BUF_W-1:0])) begin
          fwr_sent_reg[buffer] <= 1'b1;
        end
        if (far_take && (frr_buf == buffer[BUF_W-1:0]) && (frr_resp != `GK_RESP_OKAY)) begin
          err_reg[buffer] <= 1'b1;
        end
        if (far_take && (frr_buf == buffer[BUF_W-1:0]) && !nt_reg[buffer] &&
            ((frr_resp != `GK_RESP_OKAY) || frr_poison)) begin
          fix_pend_reg[buffer] <= 1'b1;
        end
        if (fix_clear && (fix_clear_buf == buffer[BUF_W-1:0])) begin
          fix_pend_reg[buffer] <= 1'b0;
        end

        // Completion
        if (nb_hit[buffer] && busy_reg[buffer] && !wb_reg[buffer]) begin
          acked_reg[buffer]    <= 1'b1;
          rel_pend_reg[buffer] <= 1'b1;
          if (is_write(op_mem[buffer])) begin
            wdone_pend_reg[buffer] <= 1'b1;
          end else if (!early_reg[buffer]) begin
            done_pend_reg[buffer] <= 1'b1;
          end
          if (nb_err[buffer]) begin
            err_reg[buffer] <= 1'b1;
          end
        end
        if (fb_valid && (fb_buf == buffer[BUF_W-1:0]) && busy_reg[buffer] && wb_reg[buffer]) begin
          acked_reg[buffer] <= 1'b1;
        end

        // A write-around ends with its far B
        if (fb_valid && (fb_buf == buffer[BUF_W-1:0]) && busy_reg[buffer] && !wb_reg[buffer]) begin
          acked_reg[buffer]      <= 1'b1;
          rel_pend_reg[buffer]   <= 1'b1;
          wdone_pend_reg[buffer] <= 1'b1;
          if (fb_resp != `GK_RESP_OKAY) begin
            err_reg[buffer] <= 1'b1;
          end
        end
        if (wdone_sent[buffer]) begin
          wdone_pend_reg[buffer] <= 1'b0;
          done_pend_reg[buffer]  <= 1'b1;
        end
        if (done_sent[buffer]) begin
          done_pend_reg[buffer] <= 1'b0;
        end
        if (rel_sent[buffer]) begin
          rel_pend_reg[buffer] <= 1'b0;
        end
        if (freeing[buffer]) begin
          busy_reg[buffer] <= 1'b0;
        end
        if (data_done[buffer] || freeing[buffer]) begin
          data_reg[buffer] <= 1'b0;
        end

        // Allocation by a dispatch or a far issue. A read fill reports its
        // tracker entry done at once, because its data reaches the slave
        // port by port tag. The buffer guards a main-array way, and an NT
        // buffer slot stays pinned until the NT store has written it.
        if (alloc_valid && (free_low == buffer[BUF_W-1:0])) begin
          early_reg[buffer]     <= (alloc_base == `GK_FE_READ_FILL);
          done_pend_reg[buffer] <= (alloc_base == `GK_FE_READ_FILL);
          busy_reg[buffer]      <= 1'b1;
          data_reg[buffer]      <= 1'b1;
          wb_reg[buffer]        <= 1'b0;
          link_reg[buffer]      <= alloc_link;
          limit_reg[buffer]     <= under_limit(alloc_base);
          nt_reg[buffer]        <= alloc_op[`GK_FE_NT_BIT];
          frd_pend_reg[buffer]  <= needs_far(alloc_base);
          copy_pend_reg[buffer] <= !needs_far(alloc_base);
          nw_sent_reg[buffer]   <= 1'b0;
          fwr_sent_reg[buffer]  <= 1'b0;
          acked_reg[buffer]     <= 1'b0;
          err_reg[buffer]       <= 1'b0;
          stored_reg[buffer]    <= {BEATS{1'b0}};
          poison_reg[buffer]    <= {BEATS{1'b0}};
        end

        // Allocation by a read-out
        if (rdo_take && (rdo_buf == buffer[BUF_W-1:0])) begin
          busy_reg[buffer]      <= 1'b1;
          data_reg[buffer]      <= 1'b1;
          wb_reg[buffer]        <= 1'b1;
          link_reg[buffer]      <= 1'b0;
          limit_reg[buffer]     <= 1'b0;
          nt_reg[buffer]        <= 1'b0;
          early_reg[buffer]     <= 1'b0;
          frd_pend_reg[buffer]  <= 1'b0;
          copy_pend_reg[buffer] <= 1'b0;
          nw_sent_reg[buffer]   <= 1'b0;
          fwr_sent_reg[buffer]  <= 1'b0;
          acked_reg[buffer]     <= 1'b0;
          err_reg[buffer]       <= 1'b0;
          stored_reg[buffer]    <= {BEATS{1'b0}};
          poison_reg[buffer]    <= {BEATS{1'b0}};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      op_mem[free_low] <= alloc_base;
      nt_slot_mem[free_low] <= alloc_nt_slot;
      port_mem[free_low] <= alloc_port;
      tag_mem[free_low] <= alloc_tag;
      first_mem[free_low] <= alloc_first;
      last_mem[free_low] <= alloc_last;
      ssaddr_mem[free_low] <= alloc_ssaddr;
      way_mem[free_low] <= alloc_way;
      part_mem[free_low] <= alloc_part;
      slot_mem[free_low] <= alloc_slot;
      need_mem[free_low] <= needs_far(alloc_base) ? ALL_BEATS : beat_range(alloc_first, alloc_last);
      dslot_mem[free_low] <= dfree_low;
    end
    if (rdo_take) begin
      op_mem[rdo_buf]     <= `GK_FE_NONE;
      ssaddr_mem[rdo_buf] <= {rdo_sector, rdo_sub};
      slot_mem[rdo_buf]   <= rdo_slot;
      need_mem[rdo_buf]   <= ALL_BEATS;
      port_mem[rdo_buf]   <= 2'd0;
      dslot_mem[rdo_buf]  <= rdo_dslot;
    end
    if (rdo_late_reg) begin
      part_mem[rdo_late_buf_reg] <= rdo_part;
    end
  end

endmodule
