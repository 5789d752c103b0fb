// ============================================================================
// gk_port_wr.v : write intake, split, write data buffer and B order
// ============================================================================
`include "gk_defs.vh"

module gk_port_wr #(
    parameter NUM_PART = `GK_NUM_PART
) (
    input wire clk,
    input wire rst_n,
    input wire init_busy,

    // ------------------------------------------------------------------------
    // AXI4 AW, W and B
    // ------------------------------------------------------------------------
    input  wire                     s_awvalid,
    output wire                     s_awready,
    input  wire [     `GK_ID_W-1:0] s_awid,
    input  wire [   `GK_ADDR_W-1:0] s_awaddr,
    input  wire [              7:0] s_awlen,
    input  wire [              2:0] s_awsize,
    input  wire [              1:0] s_awburst,
    input  wire [   `GK_PART_W-1:0] s_awuser,
    input  wire                     s_wvalid,
    output wire                     s_wready,
    input  wire [`GK_SP_DATA_W-1:0] s_wdata,
    input  wire [`GK_SP_STRB_W-1:0] s_wstrb,
    input  wire                     s_wlast,
    output wire                     s_bvalid,
    input  wire                     s_bready,
    output wire [     `GK_ID_W-1:0] s_bid,
    output wire [              1:0] s_bresp,

    // ------------------------------------------------------------------------
    // Configuration and tracker status
    // ------------------------------------------------------------------------
    input  wire [NUM_PART*`GK_WEIGHT_W-1:0] cfg_weight,
    input  wire [             NUM_PART-1:0] port_ok,
    output wire [             NUM_PART-1:0] want,

    // ------------------------------------------------------------------------
    // Sub-request candidate
    // ------------------------------------------------------------------------
    output wire                      cand_valid,
    input  wire                      cand_take,
    output wire [  `GK_SSADDR_W-1:0] cand_ssaddr,
    output wire [    `GK_PART_W-1:0] cand_part,
    output wire [`GK_PORT_TAG_W-1:0] cand_tag,
    output wire [    `GK_BEAT_W-1:0] cand_beat_first,
    output wire [    `GK_BEAT_W-1:0] cand_beat_last,
    output wire                      cand_full,

    // ------------------------------------------------------------------------
    // Write data buffer read port and completion
    // ------------------------------------------------------------------------
    input  wire                      wdb_rd_valid,
    input  wire [`GK_PORT_TAG_W-1:0] wdb_rd_tag,
    input  wire [    `GK_BEAT_W-1:0] wdb_rd_beat,
    output wire [ `GK_MP_DATA_W-1:0] wdb_rd_data,
    output wire [ `GK_MP_STRB_W-1:0] wdb_rd_strb,
    input  wire                      wdone_valid,
    input  wire [`GK_PORT_TAG_W-1:0] wdone_tag,
    input  wire [               1:0] wdone_resp,

    output wire idle
);

  // ========================================================================
  // Sizes
  // ========================================================================
  localparam BURSTS = 16;
  localparam BURST_W = 4;
  localparam SLOTS = 32;
  localparam SLOT_W = 5;
  localparam RESERVE = 1;
  localparam SHARED = SLOTS - RESERVE * NUM_PART;
  localparam PART_IDX_W = (NUM_PART > 8) ? 4 : 3;
  localparam CNT_W = 6;
  localparam AW_W = `GK_ID_W + `GK_ADDR_W + 8 + 3 + 2 + `GK_PART_W;
  localparam [`GK_PART_W:0] NUM_PART_V = NUM_PART;

  // Request fields of a queued piece, in a RAM on a register-file macro in
  // synthesis, which the default flop limit would leave in flops
  localparam HEAD_W = `GK_SSADDR_W + 2 * `GK_BEAT_W;
  localparam TABLE_FLOP_BITS = 1024;

  integer index;
  genvar part;
  genvar burst;

  // ========================================================================
  // AW intake
  // ========================================================================
  wire                  aw_valid;
  wire                  aw_pop;
  wire                  aw_in_ready;
  wire [      AW_W-1:0] aw_data;
  wire [  `GK_ID_W-1:0] aw_id;
  wire [`GK_ADDR_W-1:0] aw_addr;
  wire [           7:0] aw_len;
  wire [           2:0] aw_size;
  wire [           1:0] aw_burst;
  wire [`GK_PART_W-1:0] aw_part;
  wire [           1:0] aw_count;

  assign s_awready = aw_in_ready && !init_busy;

  gk_fifo #(
      .WIDTH(AW_W),
      .DEPTH(2),
      .CNT_W(2)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_awvalid && !init_busy),
      .in_ready (aw_in_ready),
      .in_data  ({s_awid, s_awaddr, s_awlen, s_awsize, s_awburst, s_awuser}),
      .out_valid(aw_valid),
      .out_ready(aw_pop),
      .out_data (aw_data),
      .count    (aw_count)
  );

  assign {aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_part} = aw_data;

  // ========================================================================
  // W boundary register
  // ========================================================================
  // W is offered only while an AW is queued whose last beat has not yet
  // entered the slice, so no beat is taken ahead of its AW. Ready is made
  // from registers alone.
  localparam W_W = `GK_SP_DATA_W + `GK_SP_STRB_W + 1;

  wire                     w_valid;
  wire                     w_slice_ready;
  wire [`GK_SP_DATA_W-1:0] w_data;
  wire [`GK_SP_STRB_W-1:0] w_strb;
  wire                     w_last;
  wire                     w_second_valid;
  wire [          W_W-1:0] w_second_data;
  wire [              1:0] w_lasts_held;
  wire                     w_open;
  wire                     beat_ok;

  // Only the last bit of the beat behind the head is read
  wire                     unused_second = ^w_second_data[W_W-1:1];

  assign w_lasts_held = {1'b0, w_valid && w_last} + {1'b0, w_second_valid && w_second_data[0]};
  assign w_open       = !init_busy && (aw_count > w_lasts_held);
  assign s_wready     = w_slice_ready && w_open;

  gk_reg_slice #(
      .WIDTH(W_W)
  ) u_w_slice (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (s_wvalid && w_open),
      .in_ready    (w_slice_ready),
      .in_data     ({s_wdata, s_wstrb, s_wlast}),
      .out_valid   (w_valid),
      .out_ready   (beat_ok),
      .out_data    ({w_data, w_strb, w_last}),
      .second_valid(w_second_valid),
      .second_data (w_second_data)
  );

  // ========================================================================
  // Tables
  // ========================================================================
  reg  [    BURSTS-1:0] b_valid_reg;
  reg  [    BURSTS-1:0] b_err_reg;
  reg  [    BURSTS-1:0] b_split_done_reg;
  reg  [  `GK_ID_W-1:0] b_id_reg         [0:BURSTS-1];
  reg  [     CNT_W-1:0] b_pieces_reg     [0:BURSTS-1];
  reg  [     CNT_W-1:0] b_done_reg       [0:BURSTS-1];
  reg  [     CNT_W-1:0] b_unsent_reg     [0:BURSTS-1];
  reg  [           1:0] b_resp_reg       [0:BURSTS-1];
  wire [    BURSTS-1:0] b_sent_all;
  wire [    BURSTS-1:0] b_complete;

  // Pieces, one per write data buffer slot
  reg  [     SLOTS-1:0] p_valid_reg;
  reg  [   BURST_W-1:0] p_burst_reg      [ 0:SLOTS-1];
  reg  [`GK_PART_W-1:0] p_part_reg       [ 0:SLOTS-1];
  reg  [    SLOT_W-1:0] p_lnext_reg      [ 0:SLOTS-1];
  reg  [   BURST_W-1:0] p_lburst_reg     [ 0:SLOTS-1];

  generate
    for (burst = 0; burst < BURSTS; burst = burst + 1) begin : g_burst
      assign b_sent_all[burst] = b_split_done_reg[burst] && (b_unsent_reg[burst] == 0);
      assign b_complete[burst] = b_valid_reg[burst] && b_split_done_reg[burst]
                                       && (b_done_reg[burst] == b_pieces_reg[burst]);
    end
  endgenerate

  // ========================================================================
  // Free entries and write buffer reservation
  // ========================================================================
  wire               b_free_valid;
  wire [BURST_W-1:0] b_free_idx;
  wire               s_free_valid;
  wire [ SLOT_W-1:0] s_free_idx;
  reg  [   SLOT_W:0] used_reg        [0:NUM_PART-1];
  reg  [   SLOT_W:0] shared_used_reg;

  gk_prio_enc #(
      .N    (BURSTS),
      .IDX_W(BURST_W)
  ) u_burst_free (
      .in   (~b_valid_reg),
      .valid(b_free_valid),
      .idx  (b_free_idx)
  );

  gk_prio_enc #(
      .N    (SLOTS),
      .IDX_W(SLOT_W)
  ) u_slot_free (
      .in   (~p_valid_reg),
      .valid(s_free_valid),
      .idx  (s_free_idx)
  );

  // ========================================================================
  // Split of W beats into pieces
  // ========================================================================
  // A piece ends at a subsector boundary or where a WRAP burst wraps, so the
  // 32-byte chunks of a piece are visited in increasing order and never
  // revisited; beats to the same chunk merge in the staging register.
  reg                   sp_busy_reg;
  reg  [   BURST_W-1:0] sp_burst_reg;
  reg  [          11:0] sp_off_reg;
  reg                   sp_in_piece_reg;
  reg  [    SLOT_W-1:0] sp_slot_reg;
  reg  [`GK_BEAT_W-1:0] sp_first_reg;
  reg  [    HEAD_W-1:0] done_head_reg;
  wire [`GK_BEAT_W-1:0] piece_first;

  wire                  aw_err;
  wire [   BURST_W-1:0] cur_burst;
  wire [          11:0] cur_off;
  wire [          11:0] size_bytes;
  wire [          11:0] off_aligned;
  wire [          12:0] wrap_bytes;
  wire [          11:0] wrap_base;
  wire [          12:0] next_raw;
  wire [          11:0] next_off;
  wire                  wraps;
  wire                  piece_end;
  wire                  piece_new;
  wire                  beat_fire;
  wire                  burst_start;
  wire                  slot_room;
  wire [    SLOT_W-1:0] beat_slot;
  wire [           2:0] beat_chunk;
  wire [    BURSTS-1:0] same_id;
  wire [PART_IDX_W-1:0] aw_pidx;

  assign aw_err = ({1'b0, aw_part} >= NUM_PART_V);
  assign aw_pidx = aw_part[PART_IDX_W-1:0];
  assign cur_burst = sp_busy_reg ? sp_burst_reg : b_free_idx;
  assign cur_off = sp_busy_reg ? sp_off_reg : aw_addr[11:0];
  assign size_bytes = 12'd1 << aw_size;
  assign off_aligned = cur_off & ~(size_bytes - 12'd1);
  assign wrap_bytes = {1'b0, size_bytes} * ({5'd0, aw_len} + 13'd1);
  assign wrap_base = cur_off & ~(wrap_bytes[11:0] - 12'd1);
  assign next_raw = {1'b0, off_aligned} + {1'b0, size_bytes};
  assign wraps = (aw_burst == `GK_BURST_WRAP) && (next_raw == {1'b0, wrap_base} + wrap_bytes);
  assign next_off = (aw_burst == `GK_BURST_FIXED) ? cur_off : (wraps ? wrap_base : next_raw[11:0]);
  assign piece_end = w_last || wraps || (next_off[11:8] != cur_off[11:8]);
  assign piece_new = !sp_in_piece_reg;
  assign slot_room = s_free_valid && ((used_reg[aw_pidx] < RESERVE) || (shared_used_reg < SHARED));
  assign beat_slot = piece_new ? s_free_idx : sp_slot_reg;
  assign beat_chunk = cur_off[7:5];
  assign piece_first = piece_new ? cur_off[7:6] : sp_first_reg;

  // W is taken only after its AW, and a new piece needs a buffer slot
  assign beat_ok     = aw_valid && !init_busy
                         && (sp_busy_reg || b_free_valid)
                         && (aw_err || !piece_new || slot_room);
  assign beat_fire = w_valid && beat_ok;
  assign burst_start = beat_fire && !sp_busy_reg;
  assign aw_pop = beat_fire && w_last;

  generate
    for (burst = 0; burst < BURSTS; burst = burst + 1) begin : g_same
      assign same_id[burst] = b_valid_reg[burst] && (b_id_reg[burst] == aw_id);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      sp_busy_reg     <= 1'b0;
      sp_in_piece_reg <= 1'b0;
    end else if (beat_fire) begin
      sp_busy_reg     <= !w_last;
      sp_in_piece_reg <= !aw_err && !piece_end;
    end
  end

  always @(posedge clk) begin
    if (beat_fire) begin
      sp_burst_reg <= cur_burst;
      sp_off_reg   <= next_off;
      sp_slot_reg  <= beat_slot;
      sp_first_reg <= piece_first;
    end
  end

  // The request fields of a piece are complete at its last beat, and the
  // piece is done in the next cycle, when the staging register is flushed
  always @(posedge clk) begin
    if (beat_fire && !aw_err && piece_end) begin
      done_head_reg <= {aw_addr[`GK_ADDR_W-1:12], cur_off[11:8], piece_first, cur_off[7:6]};
    end
  end

  // ========================================================================
  // Staging chunk and write data buffer
  // ========================================================================
  wire              piece_done;
  wire [SLOT_W-1:0] done_slot;
  wire              st_valid;
  wire [SLOT_W-1:0] send_idx;
  wire              send_queued;

  gk_port_wr_data #(
      .SLOTS (SLOTS),
      .SLOT_W(SLOT_W)
  ) u_data (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat_fire    (beat_fire),
      .aw_err       (aw_err),
      .piece_new    (piece_new),
      .piece_end    (piece_end),
      .free_slot    (s_free_idx),
      .beat_slot    (beat_slot),
      .beat_chunk   (beat_chunk),
      .s_wdata      (w_data),
      .s_wstrb      (w_strb),
      .staging_valid(st_valid),
      .piece_done   (piece_done),
      .done_slot    (done_slot),
      .send_idx     (send_idx),
      .send_queued  (send_queued),
      .send_full    (cand_full),
      .wdb_rd_valid (wdb_rd_valid),
      .wdb_rd_tag   (wdb_rd_tag),
      .wdb_rd_beat  (wdb_rd_beat),
      .wdb_rd_data  (wdb_rd_data),
      .wdb_rd_strb  (wdb_rd_strb)
  );

  // ========================================================================
  // Links to the previous burst of the same ID
  // ========================================================================
  // A tail bit marks the youngest burst of each ID. A new burst links to that
  // tail and waits for it alone, because the tail waited in turn for the
  // burst before it. A burst releases its successor's send once it has sent
  // every piece and is no longer waiting itself, so an error burst, which
  // has no pieces, passes the wait along. B waits for the previous burst's B.
  reg  [ BURSTS-1:0] tail_reg;
  reg  [BURST_W-1:0] prev_reg      [0:BURSTS-1];
  reg  [ BURSTS-1:0] wait_send_reg;
  reg  [ BURSTS-1:0] wait_b_reg;
  wire [ BURSTS-1:0] prev_hit;
  wire               prev_valid;
  wire [BURST_W-1:0] prev_idx;
  wire [ BURSTS-1:0] send_released;
  wire [ BURSTS-1:0] prev_released;

  assign prev_hit      = same_id & tail_reg;
  assign send_released = b_sent_all & ~wait_send_reg;

  gk_prio_enc #(
      .N    (BURSTS),
      .IDX_W(BURST_W)
  ) u_prev (
      .in   (prev_hit),
      .valid(prev_valid),
      .idx  (prev_idx)
  );

  generate
    for (burst = 0; burst < BURSTS; burst = burst + 1) begin : g_prev
      assign prev_released[burst] = send_released[prev_reg[burst]];
    end
  endgenerate

  // ========================================================================
  // Partition queues and arbitration
  // ========================================================================
  reg  [  NUM_PART-1:0] q_busy_reg;
  reg  [    SLOT_W-1:0] q_head_reg     [0:NUM_PART-1];
  reg  [    SLOT_W-1:0] q_tail_reg     [0:NUM_PART-1];
  reg  [   BURST_W-1:0] q_burst_reg    [0:NUM_PART-1];

  // The head's request fields sit in a register per queue. When a queued
  // head leaves, its successor's fields are read from the candidate RAM in
  // that cycle and stand in for the register for one cycle.
  reg  [    HEAD_W-1:0] q_fields_reg   [0:NUM_PART-1];
  reg                   fetch_reg;
  reg  [PART_IDX_W-1:0] fetch_part_reg;
  wire                  fetch;
  wire [    HEAD_W-1:0] fetch_head;
  wire [    HEAD_W-1:0] send_head;
  wire [  NUM_PART-1:0] head_from_done;

  wire [  NUM_PART-1:0] eligible;
  wire [PART_IDX_W-1:0] grant_idx;
  wire [`GK_PART_W-1:0] grant_part;
  wire                  send_fire;
  wire                  send_new;
  wire                  done_enqueue;
  wire [`GK_PART_W-1:0] done_part;
  wire                  done_sendable;
  wire [   BURST_W-1:0] done_burst;
  wire [    BURSTS-1:0] b_send_clear;

  assign done_part     = p_part_reg[done_slot];
  assign done_burst    = p_burst_reg[done_slot];
  assign done_sendable = b_send_clear[done_burst];

  assign b_send_clear  = ~wait_send_reg;

  // Each queue head keeps its piece's burst, so the arbiter reads no table
  // entry. A piece linked behind the tail leaves its burst in the tail's
  // entry for the time it becomes the head.
  generate
    for (part = 0; part < NUM_PART; part = part + 1) begin : g_elig
      wire from_done = !q_busy_reg[part] && piece_done && (done_part == part);
      wire sendable = q_busy_reg[part] ? b_send_clear[q_burst_reg[part]] : done_sendable;
      assign want[part] = (q_busy_reg[part] || from_done) && sendable;
      assign head_from_done[part] = done_enqueue && (done_part == part)
                                    && (!q_busy_reg[part] || (send_fire && !send_new && grant_idx == part
                                                              && q_head_reg[part] == q_tail_reg[part]));
      assign eligible[part] = want[part] && port_ok[part];
    end
  endgenerate

  gk_wrr_arb #(
      .N       (NUM_PART),
      .IDX_W   (PART_IDX_W),
      .WEIGHT_W(`GK_WEIGHT_W)
  ) u_part_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (eligible),
      .weight   (cfg_weight),
      .advance  (send_fire),
      .grant    (),
      .grant_idx(grant_idx)
  );

  assign grant_part   = {{(`GK_PART_W - PART_IDX_W) {1'b0}}, grant_idx};
  assign send_fire    = (|eligible) && cand_take;
  assign send_new     = send_fire && !q_busy_reg[grant_idx];
  assign send_idx     = q_busy_reg[grant_idx] ? q_head_reg[grant_idx] : done_slot;
  assign done_enqueue = piece_done && !send_new;

  // A finished piece queued behind another is linked from the tail
  wire [PART_IDX_W-1:0] done_pidx = done_part[PART_IDX_W-1:0];
  wire                  link_valid;
  wire [    SLOT_W-1:0] link_idx;

  assign link_valid = done_enqueue && q_busy_reg[done_pidx]
                      && !(send_fire && !send_new && grant_idx == done_pidx
                           && q_head_reg[done_pidx] == q_tail_reg[done_pidx]);
  assign link_idx = q_tail_reg[done_pidx];
  assign send_queued = q_busy_reg[grant_idx];

  // A queued head that leaves with a successor behind it fetches the
  // successor's fields. The successor was written and linked at least a
  // cycle earlier, so the read never meets the write of the same entry.
  assign fetch = send_fire && !send_new && (q_head_reg[grant_idx] != q_tail_reg[grant_idx]);
  assign send_head = !q_busy_reg[grant_idx] ? done_head_reg
                   : (fetch_reg && fetch_part_reg == grant_idx) ? fetch_head
                   : q_fields_reg[grant_idx];

  gk_ram_1r1w #(
      .WIDTH    (HEAD_W),
      .DEPTH    (SLOTS),
      .ADDR_W   (SLOT_W),
      .FLOP_BITS(TABLE_FLOP_BITS)
  ) u_head_ram (
      .clk  (clk),
      .re   (fetch),
      .raddr(p_lnext_reg[send_idx]),
      .rdata(fetch_head),
      .we   (piece_done),
      .waddr(done_slot),
      .wdata(done_head_reg)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_reg <= 1'b0;
    end else begin
      fetch_reg <= fetch;
    end
  end

  // A head taken from a done piece wins over the fetched fields, which
  // belong to a head sent in the same cycle
  always @(posedge clk) begin
    if (fetch) begin
      fetch_part_reg <= grant_idx;
    end
    for (index = 0; index < NUM_PART; index = index + 1) begin
      if (head_from_done[index]) begin
        q_fields_reg[index] <= done_head_reg;
      end else if (fetch_reg && fetch_part_reg == index[PART_IDX_W-1:0]) begin
        q_fields_reg[index] <= fetch_head;
      end
    end
  end

  // ========================================================================
  // B order
  // ========================================================================
  wire [ BURSTS-1:0] b_eligible;
  wire [BURST_W-1:0] b_pick;
  reg                bout_valid_reg;
  reg  [BURST_W-1:0] bout_burst_reg;
  wire               bout_load;
  wire               bout_fire;

  generate
    for (burst = 0; burst < BURSTS; burst = burst + 1) begin : g_belig
      assign b_eligible[burst] = b_complete[burst] && !wait_b_reg[burst]
                                       && !(bout_valid_reg && bout_burst_reg == burst);
    end
  endgenerate

  gk_rr_arb #(
      .N    (BURSTS),
      .IDX_W(BURST_W)
  ) u_b_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (b_eligible & {BURSTS{bout_load}}),
      .advance  (bout_load && |b_eligible),
      .grant    (),
      .grant_idx(b_pick)
  );

  assign bout_fire = s_bvalid && s_bready;
  assign bout_load = !bout_valid_reg || bout_fire;
  assign s_bvalid  = bout_valid_reg;
  assign s_bid     = b_id_reg[bout_burst_reg];
  assign s_bresp   = b_err_reg[bout_burst_reg] ? `GK_RESP_SLVERR : b_resp_reg[bout_burst_reg];

  // ========================================================================
  // Control state
  // ========================================================================
  wire [   BURST_W-1:0] wdone_burst;
  wire [`GK_PART_W-1:0] wdone_part;
  wire [   BURST_W-1:0] send_burst;

  wire                  take_slot = beat_fire && !aw_err && piece_new;

  assign wdone_burst = p_burst_reg[wdone_tag[SLOT_W-1:0]];
  assign wdone_part  = p_part_reg[wdone_tag[SLOT_W-1:0]];
  assign send_burst  = q_busy_reg[grant_idx] ? q_burst_reg[grant_idx] : done_burst;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg      <= {BURSTS{1'b0}};
      b_split_done_reg <= {BURSTS{1'b0}};
      p_valid_reg      <= {SLOTS{1'b0}};
      q_busy_reg       <= {NUM_PART{1'b0}};
      bout_valid_reg   <= 1'b0;
      shared_used_reg  <= {(SLOT_W + 1) {1'b0}};
      for (index = 0; index < NUM_PART; index = index + 1) begin
        used_reg[index] <= {(SLOT_W + 1) {1'b0}};
      end
      tail_reg      <= {BURSTS{1'b0}};
      wait_send_reg <= {BURSTS{1'b0}};
      wait_b_reg    <= {BURSTS{1'b0}};
      for (index = 0; index < BURSTS; index = index + 1) begin
        b_pieces_reg[index] <= {CNT_W{1'b0}};
        b_done_reg[index]   <= {CNT_W{1'b0}};
        b_unsent_reg[index] <= {CNT_W{1'b0}};
      end
    end else begin
      // Bursts
      if (burst_start) begin
        b_valid_reg[b_free_idx] <= 1'b1;
      end
      for (index = 0; index < BURSTS; index = index + 1) begin
        if (burst_start && b_free_idx == index[BURST_W-1:0]) begin
          b_split_done_reg[index] <= w_last;
          b_pieces_reg[index]     <= {{(CNT_W - 1) {1'b0}}, !aw_err && piece_new};
          b_done_reg[index]       <= {CNT_W{1'b0}};
          b_unsent_reg[index]     <= {{(CNT_W - 1) {1'b0}}, !aw_err && piece_new};
        end else begin
          if (beat_fire && w_last && sp_burst_reg == index[BURST_W-1:0]) begin
            b_split_done_reg[index] <= 1'b1;
          end
          b_pieces_reg[index] <= b_pieces_reg[index]
                        + {{(CNT_W-1){1'b0}}, beat_fire && !aw_err && piece_new
                                              && cur_burst == index[BURST_W-1:0]};
          b_done_reg[index] <= b_done_reg[index]
                        + {{(CNT_W-1){1'b0}}, wdone_valid && wdone_burst == index[BURST_W-1:0]};
          b_unsent_reg[index] <= b_unsent_reg[index]
                        + {{(CNT_W-1){1'b0}}, beat_fire && !aw_err && piece_new
                                              && cur_burst == index[BURST_W-1:0]}
                        - {{(CNT_W-1){1'b0}}, send_fire && send_burst == index[BURST_W-1:0]};
        end

        // Waits end when the previous burst releases or leaves
        if (prev_released[index]) begin
          wait_send_reg[index] <= 1'b0;
        end
        if (bout_fire && prev_reg[index] == bout_burst_reg) begin
          wait_send_reg[index] <= 1'b0;
          wait_b_reg[index]    <= 1'b0;
        end
      end
      if (burst_start) begin
        tail_reg <= (tail_reg & ~prev_hit) | ({{(BURSTS - 1) {1'b0}}, 1'b1} << b_free_idx);
        wait_send_reg[b_free_idx] <= |(prev_hit & ~send_released);
        wait_b_reg[b_free_idx] <= prev_valid && !(bout_fire && bout_burst_reg == prev_idx);
      end
      if (bout_fire) begin
        b_valid_reg[bout_burst_reg] <= 1'b0;
      end

      // Pieces
      if (beat_fire && !aw_err && piece_new) begin
        p_valid_reg[s_free_idx] <= 1'b1;
      end
      if (wdone_valid) begin
        p_valid_reg[wdone_tag[SLOT_W-1:0]] <= 1'b0;
      end

      // Buffer reservation
      for (index = 0; index < NUM_PART; index = index + 1) begin
        used_reg[index] <= used_reg[index]
                    + {{SLOT_W{1'b0}}, beat_fire && !aw_err && piece_new && aw_part == index[`GK_PART_W-1:0]}
                    - {{SLOT_W{1'b0}}, wdone_valid && wdone_part == index[`GK_PART_W-1:0]};
      end
      // Shared use is the sum over partitions of their use above the reserve
      if (!(take_slot && wdone_valid && aw_part == wdone_part)) begin
        shared_used_reg <= shared_used_reg
                    + {{SLOT_W{1'b0}}, take_slot && used_reg[aw_pidx] >= RESERVE}
                    - {{SLOT_W{1'b0}}, wdone_valid && used_reg[wdone_part[PART_IDX_W-1:0]] > RESERVE};
      end

      // Partition queues
      for (index = 0; index < NUM_PART; index = index + 1) begin
        if (send_fire && !send_new && grant_part == index[`GK_PART_W-1:0]
                    && q_head_reg[index] == q_tail_reg[index]) begin
          q_busy_reg[index] <= 1'b0;
        end
        if (done_enqueue && done_part == index[`GK_PART_W-1:0]) begin
          q_busy_reg[index] <= 1'b1;
        end
      end

      if (bout_load) begin
        bout_valid_reg <= |b_eligible;
      end
    end
  end

  // ========================================================================
  // Table payloads
  // ========================================================================
  always @(posedge clk) begin
    if (burst_start) begin
      prev_reg[b_free_idx]   <= prev_idx;
      b_id_reg[b_free_idx]   <= aw_id;
      b_err_reg[b_free_idx]  <= aw_err;
      b_resp_reg[b_free_idx] <= `GK_RESP_OKAY;
    end
    if (wdone_valid && wdone_resp[1]) begin
      b_resp_reg[wdone_burst] <= `GK_RESP_SLVERR;
    end

    if (beat_fire && !aw_err && piece_new) begin
      p_burst_reg[s_free_idx] <= cur_burst;
      p_part_reg[s_free_idx]  <= aw_part;
    end

    for (index = 0; index < NUM_PART; index = index + 1) begin
      if (send_fire && !send_new && grant_part == index[`GK_PART_W-1:0]) begin
        q_head_reg[index]  <= p_lnext_reg[send_idx];
        q_burst_reg[index] <= p_lburst_reg[send_idx];
      end
      if (done_enqueue && done_part == index[`GK_PART_W-1:0]) begin
        if (!q_busy_reg[index] || (send_fire && !send_new && grant_part == index[`GK_PART_W-1:0]
                                           && q_head_reg[index] == q_tail_reg[index])) begin
          q_head_reg[index]  <= done_slot;
          q_burst_reg[index] <= done_burst;
        end
        q_tail_reg[index] <= done_slot;
      end
    end
    if (link_valid) begin
      p_lnext_reg[link_idx]  <= done_slot;
      p_lburst_reg[link_idx] <= done_burst;
    end

    if (bout_load && |b_eligible) begin
      bout_burst_reg <= b_pick;
    end
  end

  assign cand_valid = |eligible;
  assign cand_tag = {{(`GK_PORT_TAG_W - SLOT_W) {1'b0}}, send_idx};
  assign cand_part = grant_part;
  assign {cand_ssaddr, cand_beat_first, cand_beat_last} = send_head;

  assign idle = !aw_valid && !(|b_valid_reg) && !st_valid;

endmodule
