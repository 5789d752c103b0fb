// ============================================================================
// gk_nt_store.v : NT buffer data store and its sequencer
// ============================================================================
`include "gk_defs.vh"

module gk_nt_store #(
    parameter NUM_SP  = `GK_NUM_SP,
    parameter ENTRIES = `GK_NT_ENTRIES,
    parameter SLOT_W  = `GK_NT_W,
    parameter ENTRY_W = `GK_TRK_W
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Subsector writes from the fill engine
    // ------------------------------------------------------------------------
    input  wire                      wc_valid,
    output wire                      wc_ready,
    input  wire [`GK_FILL_BUF_W-1:0] wc_buf,
    input  wire [        SLOT_W-1:0] wc_slot,
    input  wire [    `GK_BEAT_W-1:0] wc_first,
    input  wire [    `GK_BEAT_W-1:0] wc_last,
    input  wire                      wd_valid,
    output wire                      wd_ready,
    input  wire [ `GK_MP_DATA_W-1:0] wd_data,
    input  wire [ `GK_MP_STRB_W-1:0] wd_strb,
    output reg                       wb_valid,
    output reg  [`GK_FILL_BUF_W-1:0] wb_buf,
    output reg  [        SLOT_W-1:0] wb_slot,

    // ------------------------------------------------------------------------
    // Write-back read-outs into fill buffers
    // ------------------------------------------------------------------------
    input  wire                      rc_valid,
    output wire                      rc_ready,
    input  wire [`GK_FILL_BUF_W-1:0] rc_buf,
    input  wire [        SLOT_W-1:0] rc_slot,
    output wire                      ro_valid,
    input  wire                      ro_ready,
    output wire [`GK_FILL_BUF_W-1:0] ro_buf,
    output wire [    `GK_BEAT_W-1:0] ro_beat,
    output wire [ `GK_MP_DATA_W-1:0] ro_data,
    output reg                       ro_done_valid,
    output reg  [        SLOT_W-1:0] ro_done_slot,

    // ------------------------------------------------------------------------
    // Read hits to the slave ports
    // ------------------------------------------------------------------------
    input  wire                             hc_valid,
    output wire                             hc_ready,
    input  wire [               SLOT_W-1:0] hc_slot,
    input  wire [                      1:0] hc_port,
    input  wire [       `GK_PORT_TAG_W-1:0] hc_tag,
    input  wire [           `GK_BEAT_W-1:0] hc_first,
    input  wire [           `GK_BEAT_W-1:0] hc_last,
    input  wire [              ENTRY_W-1:0] hc_entry,
    input  wire [              ENTRIES-1:0] entry_poison,
    output wire [               NUM_SP-1:0] hr_valid,
    input  wire [               NUM_SP-1:0] hr_ready,
    output wire [NUM_SP*`GK_PORT_TAG_W-1:0] hr_tag,
    output wire [    NUM_SP*`GK_BEAT_W-1:0] hr_beat,
    output wire [ NUM_SP*`GK_MP_DATA_W-1:0] hr_data,
    output wire [               NUM_SP-1:0] hr_poison,
    output wire [             NUM_SP*2-1:0] hr_resp,
    output reg                              hd_valid,
    output reg  [              ENTRY_W-1:0] hd_entry,
    input  wire                             hd_taken,

    output wire idle
);

  localparam DATA_W = `GK_MP_DATA_W;
  localparam STRB_W = `GK_MP_STRB_W;
  localparam BEAT_W = `GK_BEAT_W;
  localparam BUF_W = `GK_FILL_BUF_W;
  localparam TAG_W = `GK_PORT_TAG_W;
  localparam ROW_W = SLOT_W + BEAT_W;
  localparam QUEUE = 4;

  localparam [1:0] KIND_WRITE = 2'd0;
  localparam [1:0] KIND_READ_OUT = 2'd1;
  localparam [1:0] KIND_READ_HIT = 2'd2;

  integer               port;

  // ==========================================================================
  // Command queues
  // ==========================================================================
  wire                  wq_valid;
  wire                  wq_pop;
  wire    [  BUF_W-1:0] wq_buf;
  wire    [ SLOT_W-1:0] wq_slot;
  wire    [ BEAT_W-1:0] wq_first;
  wire    [ BEAT_W-1:0] wq_last;
  wire                  rq_valid;
  wire                  rq_pop;
  wire    [  BUF_W-1:0] rq_buf;
  wire    [ SLOT_W-1:0] rq_slot;
  wire                  hq_valid;
  wire                  hq_pop;
  wire    [ SLOT_W-1:0] hq_slot;
  wire    [        1:0] hq_port;
  wire    [  TAG_W-1:0] hq_tag;
  wire    [ BEAT_W-1:0] hq_first;
  wire    [ BEAT_W-1:0] hq_last;
  wire    [ENTRY_W-1:0] hq_entry;

  /* verilator lint_off PINCONNECTEMPTY */
  gk_fifo #(
      .WIDTH(BUF_W + SLOT_W + 2 * BEAT_W),
      .DEPTH(QUEUE)
  ) u_write_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wc_valid),
      .in_ready (wc_ready),
      .in_data  ({wc_buf, wc_slot, wc_first, wc_last}),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data ({wq_buf, wq_slot, wq_first, wq_last}),
      .count    ()
  );

  gk_fifo #(
      .WIDTH(BUF_W + SLOT_W),
      .DEPTH(QUEUE)
  ) u_read_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rc_valid),
      .in_ready (rc_ready),
      .in_data  ({rc_buf, rc_slot}),
      .out_valid(rq_valid),
      .out_ready(rq_pop),
      .out_data ({rq_buf, rq_slot}),
      .count    ()
  );

  gk_fifo #(
      .WIDTH(SLOT_W + 2 + TAG_W + 2 * BEAT_W + ENTRY_W),
      .DEPTH(QUEUE)
  ) u_hit_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hc_valid),
      .in_ready (hc_ready),
      .in_data  ({hc_slot, hc_port, hc_tag, hc_first, hc_last, hc_entry}),
      .out_valid(hq_valid),
      .out_ready(hq_pop),
      .out_data ({hq_slot, hq_port, hq_tag, hq_first, hq_last, hq_entry}),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  // One command at a time. Read-outs go first because fills wait on them,
  // then writes, then read hits.
  reg                busy_reg;
  reg  [        1:0] kind_reg;
  reg  [ SLOT_W-1:0] slot_reg;
  reg  [ BEAT_W-1:0] beat_reg;
  reg  [ BEAT_W-1:0] last_reg;
  reg  [  BUF_W-1:0] buf_reg;
  reg  [        1:0] port_reg;
  reg  [  TAG_W-1:0] tag_reg;
  reg  [ENTRY_W-1:0] entry_reg;
  reg                poison_reg;
  reg                issued_reg;
  reg                read_wait_reg;
  reg                out_valid_reg;
  reg  [ BEAT_W-1:0] out_beat_reg;
  reg  [ DATA_W-1:0] out_data_reg;
  reg                merge_valid_reg;
  reg  [  ROW_W-1:0] merge_row_reg;
  reg  [ DATA_W-1:0] merge_data_reg;
  reg  [ STRB_W-1:0] merge_strb_reg;
  wire [ DATA_W-1:0] ram_rdata;

  wire               start = !busy_reg && !merge_valid_reg && !hd_valid;
  assign rq_pop = start && rq_valid;
  assign wq_pop = start && !rq_valid && wq_valid;
  assign hq_pop = start && !rq_valid && !wq_valid && hq_valid;

  wire is_write = busy_reg && (kind_reg == KIND_WRITE);
  wire is_read = busy_reg && (kind_reg != KIND_WRITE);
  wire last_beat = (beat_reg == last_reg);

  // Write beats are read, merged under their strobes and written back
  assign wd_ready = is_write;
  wire write_beat = is_write && wd_valid;

  // Read beats: one in the RAM or in the output register at a time
  wire out_fire;
  wire read_issue = is_read && !issued_reg && !read_wait_reg && (!out_valid_reg || out_fire);

  wire ram_re = write_beat || read_issue;
  wire [ROW_W-1:0] ram_raddr = {slot_reg, beat_reg};

  reg [DATA_W-1:0] merged;
  integer byte_index;
  always @(*) begin
    for (byte_index = 0; byte_index < STRB_W; byte_index = byte_index + 1) begin
      merged[byte_index*8+:8] = merge_strb_reg[byte_index] ? merge_data_reg[byte_index*8+:8] :
          ram_rdata[byte_index*8+:8];
    end
  end

  gk_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (ENTRIES * `GK_BEATS),
      .ADDR_W(ROW_W)
  ) u_data (
      .clk  (clk),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (merge_valid_reg),
      .waddr(merge_row_reg),
      .wdata(merged)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg        <= 1'b0;
      kind_reg        <= KIND_WRITE;
      issued_reg      <= 1'b0;
      read_wait_reg   <= 1'b0;
      out_valid_reg   <= 1'b0;
      merge_valid_reg <= 1'b0;
      wb_valid        <= 1'b0;
      ro_done_valid   <= 1'b0;
      hd_valid        <= 1'b0;
    end else begin
      wb_valid        <= 1'b0;
      ro_done_valid   <= 1'b0;
      merge_valid_reg <= write_beat;
      if (hd_valid && hd_taken) begin
        hd_valid <= 1'b0;
      end

      if (rq_pop) begin
        busy_reg <= 1'b1;
        kind_reg <= KIND_READ_OUT;
      end else if (wq_pop) begin
        busy_reg <= 1'b1;
        kind_reg <= KIND_WRITE;
      end else if (hq_pop) begin
        busy_reg <= 1'b1;
        kind_reg <= KIND_READ_HIT;
      end

      if (write_beat && last_beat) begin
        busy_reg <= 1'b0;
        wb_valid <= 1'b1;
      end

      read_wait_reg <= read_issue;
      if (out_fire) begin
        out_valid_reg <= 1'b0;
        if (out_beat_reg == last_reg) begin
          busy_reg <= 1'b0;
          if (kind_reg == KIND_READ_OUT) begin
            ro_done_valid <= 1'b1;
          end else begin
            hd_valid <= 1'b1;
          end
        end
      end
      if (read_wait_reg) begin
        out_valid_reg <= 1'b1;
      end
      if (rq_pop || wq_pop || hq_pop) begin
        issued_reg <= 1'b0;
      end else if (read_issue && last_beat) begin
        issued_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rq_pop) begin
      slot_reg <= rq_slot;
      beat_reg <= {BEAT_W{1'b0}};
      last_reg <= {BEAT_W{1'b1}};
      buf_reg  <= rq_buf;
    end else if (wq_pop) begin
      slot_reg <= wq_slot;
      beat_reg <= wq_first;
      last_reg <= wq_last;
      buf_reg  <= wq_buf;
    end else if (hq_pop) begin
      slot_reg   <= hq_slot;
      beat_reg   <= hq_first;
      last_reg   <= hq_last;
      port_reg   <= hq_port;
      tag_reg    <= hq_tag;
      entry_reg  <= hq_entry;
      poison_reg <= entry_poison[hq_slot];
    end else if ((write_beat || read_issue) && !last_beat) begin
      beat_reg <= beat_reg + 1'b1;
    end
    if (write_beat) begin
      merge_row_reg  <= ram_raddr;
      merge_data_reg <= wd_data;
      merge_strb_reg <= wd_strb;
    end
    if (read_issue) begin
      out_beat_reg <= beat_reg;
    end
    if (read_wait_reg) begin
      out_data_reg <= ram_rdata;
    end
    if (write_beat && last_beat) begin
      wb_buf  <= buf_reg;
      wb_slot <= slot_reg;
    end
    if (out_fire && (out_beat_reg == last_reg)) begin
      ro_done_slot <= slot_reg;
      hd_entry     <= entry_reg;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  wire              out_read_out = out_valid_reg && (kind_reg == KIND_READ_OUT);
  wire              out_read_hit = out_valid_reg && (kind_reg == KIND_READ_HIT);
  reg  [NUM_SP-1:0] hr_valid_vec;

  reg               hr_ready_sel;

  always @(*) begin
    hr_ready_sel = 1'b0;
    for (port = 0; port < NUM_SP; port = port + 1) begin
      hr_valid_vec[port] = out_read_hit && (port_reg == port[1:0]);
      if (port_reg == port[1:0]) begin
        hr_ready_sel = hr_ready[port];
      end
    end
  end

  assign out_fire = (out_read_out && ro_ready) || (out_read_hit && hr_ready_sel);

  assign ro_valid = out_read_out;
  assign ro_buf   = buf_reg;
  assign ro_beat  = out_beat_reg;
  assign ro_data  = out_data_reg;

  assign hr_valid = hr_valid_vec;

  genvar gport;
  generate
    for (gport = 0; gport < NUM_SP; gport = gport + 1) begin : g_hit_out
      assign hr_tag[gport*TAG_W+:TAG_W]    = tag_reg;
      assign hr_beat[gport*BEAT_W+:BEAT_W] = out_beat_reg;
      assign hr_data[gport*DATA_W+:DATA_W] = out_data_reg;
      assign hr_poison[gport]              = poison_reg;
      assign hr_resp[gport*2+:2]           = `GK_RESP_OKAY;
    end
  endgenerate

  assign idle = !busy_reg && !merge_valid_reg && !hd_valid && !wq_valid && !rq_valid && !hq_valid;

endmodule
