// ============================================================================
// gk_fill_forward.v : far data, write data copies and read forwarding
// ============================================================================
`include "gk_defs.vh"

module gk_fill_forward #(
    parameter NUM_SP  = `GK_NUM_SP,
    parameter ENTRY_W = `GK_TRK_W,
    parameter BUFS    = `GK_FILL_BUFS,
    parameter BUF_W   = `GK_FILL_BUF_W
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Buffer tables
    // ------------------------------------------------------------------------
    input wire [   BUFS*`GK_FE_OP_W-1:0] buf_op,
    input wire [             BUFS*2-1:0] buf_port,
    input wire [BUFS*`GK_PORT_TAG_W-1:0] buf_tag,
    input wire [    BUFS*`GK_BEAT_W-1:0] buf_first,
    input wire [    BUFS*`GK_BEAT_W-1:0] buf_last,

    // ------------------------------------------------------------------------
    // Copy work
    // ------------------------------------------------------------------------
    input  wire [ BUFS-1:0] copy_pend,
    output wire             copy_load,
    output wire [BUF_W-1:0] copy_pick,

    // ------------------------------------------------------------------------
    // Far read data
    // ------------------------------------------------------------------------
    input  wire                     frr_valid,
    output wire                     frr_ready,
    input  wire [        BUF_W-1:0] frr_buf,
    input  wire [   `GK_BEAT_W-1:0] frr_beat,
    input  wire [`GK_MP_DATA_W-1:0] frr_data,
    input  wire                     frr_poison,
    input  wire [              1:0] frr_resp,
    output wire                     far_take,

    // ------------------------------------------------------------------------
    // Store writes
    // ------------------------------------------------------------------------
    output wire                                   far_req_valid,
    output wire [                 `GK_BEAT_W-1:0] far_req_beat,
    output wire [                      BUF_W-1:0] far_req_buf,
    output wire [`GK_MP_DATA_W+`GK_MP_STRB_W-1:0] far_req_word,
    input  wire                                   far_grant,
    output wire                                   copy_req_valid,
    output wire [                 `GK_BEAT_W-1:0] copy_req_beat,
    output wire [                      BUF_W-1:0] copy_req_buf,
    output wire [`GK_MP_DATA_W+`GK_MP_STRB_W-1:0] copy_req_word,
    input  wire                                   copy_grant,

    // ------------------------------------------------------------------------
    // Write data buffers
    // ------------------------------------------------------------------------
    output wire [               NUM_SP-1:0] wdb_rd_valid,
    output wire [NUM_SP*`GK_PORT_TAG_W-1:0] wdb_rd_tag,
    output wire [    NUM_SP*`GK_BEAT_W-1:0] wdb_rd_beat,
    input  wire [ NUM_SP*`GK_MP_DATA_W-1:0] wdb_rd_data,
    input  wire [ NUM_SP*`GK_MP_STRB_W-1:0] wdb_rd_strb,

    // ------------------------------------------------------------------------
    // Poison reads
    // ------------------------------------------------------------------------
    input  wire                      pz_load,
    input  wire [               1:0] pz_load_port,
    input  wire [`GK_PORT_TAG_W-1:0] pz_load_tag,
    input  wire [    `GK_BEAT_W-1:0] pz_load_first,
    input  wire [    `GK_BEAT_W-1:0] pz_load_last,
    input  wire [       ENTRY_W-1:0] pz_load_entry,
    output wire                      pz_active,
    output wire                      pz_finish,
    output wire [       ENTRY_W-1:0] pz_finish_entry,

    // ------------------------------------------------------------------------
    // Read data to the slave ports
    // ------------------------------------------------------------------------
    output wire [               NUM_SP-1:0] rd_valid,
    input  wire [               NUM_SP-1:0] rd_ready,
    output wire [NUM_SP*`GK_PORT_TAG_W-1:0] rd_tag,
    output wire [    NUM_SP*`GK_BEAT_W-1:0] rd_beat,
    output wire [ NUM_SP*`GK_MP_DATA_W-1:0] rd_data,
    output wire [               NUM_SP-1:0] rd_poison,
    output wire [             NUM_SP*2-1:0] rd_resp,

    output wire idle
);

  localparam TAG_W = `GK_PORT_TAG_W;
  localparam OP_W = `GK_FE_OP_W;
  localparam BEAT_W = `GK_BEAT_W;
  localparam DATA_W = `GK_MP_DATA_W;
  localparam STRB_W = `GK_MP_STRB_W;
  localparam WORD_W = DATA_W + STRB_W;
  localparam [BEAT_W-1:0] BEAT_ONE = 1;

  integer              port;

  // ==========================================================================
  // Copy from the write data buffers
  // ==========================================================================
  reg                  copy_active_reg;
  reg     [ BUF_W-1:0] copy_buf_reg;
  reg     [       1:0] copy_port_reg;
  reg     [ TAG_W-1:0] copy_tag_reg;
  reg     [BEAT_W-1:0] copy_beat_reg;
  reg     [BEAT_W-1:0] copy_last_reg;
  reg                  copy_flight_reg;
  reg     [ BUF_W-1:0] copy_flight_buf_reg;
  reg     [BEAT_W-1:0] copy_flight_beat_reg;
  reg     [       1:0] copy_flight_port_reg;
  wire    [  BUFS-1:0] copy_pick_grant;

  gk_rr_arb #(
      .N    (BUFS),
      .IDX_W(BUF_W)
  ) u_copy_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (copy_pend),
      .advance  (copy_load),
      .grant    (copy_pick_grant),
      .grant_idx(copy_pick)
  );

  assign copy_load = !copy_active_reg && (|copy_pick_grant);

  // Copied beats wait here for their store write
  localparam COPY_DEPTH = 3;
  localparam [1:0] COPY_TOP = COPY_DEPTH - 1;
  localparam [1:0] COPY_ONE = 1;
  reg  [       1:0] cq_count_reg;
  reg  [       1:0] cq_wr_reg;
  reg  [       1:0] cq_rd_reg;
  reg  [ BUF_W-1:0] cq_buf_mem                                                     [0:COPY_DEPTH-1];
  reg  [BEAT_W-1:0] cq_beat_mem                                                    [0:COPY_DEPTH-1];
  reg  [WORD_W-1:0] cq_word_mem                                                    [0:COPY_DEPTH-1];
  wire [       2:0] cq_committed = {1'b0, cq_count_reg} + {2'b00, copy_flight_reg};
  wire              copy_issue = copy_active_reg && (cq_committed < COPY_DEPTH);
  wire              cq_valid = (cq_count_reg != 2'd0);
  wire              cq_pop = cq_valid && copy_grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_active_reg      <= 1'b0;
      copy_buf_reg         <= {BUF_W{1'b0}};
      copy_port_reg        <= 2'd0;
      copy_tag_reg         <= {TAG_W{1'b0}};
      copy_beat_reg        <= {BEAT_W{1'b0}};
      copy_last_reg        <= {BEAT_W{1'b0}};
      copy_flight_reg      <= 1'b0;
      copy_flight_buf_reg  <= {BUF_W{1'b0}};
      copy_flight_beat_reg <= {BEAT_W{1'b0}};
      copy_flight_port_reg <= 2'd0;
      cq_count_reg         <= 2'd0;
      cq_wr_reg            <= 2'd0;
      cq_rd_reg            <= 2'd0;
    end else begin
      if (copy_load) begin
        copy_active_reg <= 1'b1;
        copy_buf_reg    <= copy_pick;
        copy_port_reg   <= buf_port[copy_pick*2+:2];
        copy_tag_reg    <= buf_tag[copy_pick*TAG_W+:TAG_W];
        copy_beat_reg   <= buf_first[copy_pick*BEAT_W+:BEAT_W];
        copy_last_reg   <= buf_last[copy_pick*BEAT_W+:BEAT_W];
      end else if (copy_issue) begin
        copy_beat_reg <= copy_beat_reg + BEAT_ONE;
        if (copy_beat_reg == copy_last_reg) begin
          copy_active_reg <= 1'b0;
        end
      end

      copy_flight_reg <= copy_issue;
      if (copy_issue) begin
        copy_flight_buf_reg  <= copy_buf_reg;
        copy_flight_beat_reg <= copy_beat_reg;
        copy_flight_port_reg <= copy_port_reg;
      end

      if (copy_flight_reg) begin
        cq_wr_reg <= (cq_wr_reg == COPY_TOP) ? 2'd0 : cq_wr_reg + COPY_ONE;
      end
      if (cq_pop) begin
        cq_rd_reg <= (cq_rd_reg == COPY_TOP) ? 2'd0 : cq_rd_reg + COPY_ONE;
      end
      case ({
        copy_flight_reg, cq_pop
      })
        2'b10:   cq_count_reg <= cq_count_reg + COPY_ONE;
        2'b01:   cq_count_reg <= cq_count_reg - COPY_ONE;
        default: cq_count_reg <= cq_count_reg;
      endcase
    end
  end

  always @(posedge clk) begin
    if (copy_flight_reg) begin
      cq_buf_mem[cq_wr_reg] <= copy_flight_buf_reg;
      cq_beat_mem[cq_wr_reg] <= copy_flight_beat_reg;
      cq_word_mem[cq_wr_reg] <= {
        wdb_rd_strb[copy_flight_port_reg*STRB_W+:STRB_W],
        wdb_rd_data[copy_flight_port_reg*DATA_W+:DATA_W]
      };
    end
  end

  // ==========================================================================
  // Far read data
  // ==========================================================================
  // A far beat sits in one register until it is stored and, for a read
  // fill, forwarded. A write fill reads the write data of the same beat as
  // the far beat is taken and merges it under the strobes on the next cycle.
  reg              f1_valid_reg;
  reg [ BUF_W-1:0] f1_buf_reg;
  reg [BEAT_W-1:0] f1_beat_reg;
  reg [DATA_W-1:0] f1_data_reg;
  reg              f1_poison_reg;
  reg [       1:0] f1_resp_reg;
  reg              f1_fwd_reg;
  reg              f1_stored_reg;
  reg              f1_merge_reg;
  reg [       1:0] f1_port_reg;
  reg [ TAG_W-1:0] f1_tag_reg;
  reg              pz_hold_reg;
  reg [       1:0] pz_port_reg;

  // Port numbers are two bits wide in both builds
  reg [       3:0] rd_ready_any;
  always @(*) begin
    rd_ready_any = 4'd0;
    for (port = 0; port < NUM_SP; port = port + 1) begin
      rd_ready_any[port] = rd_ready[port];
    end
  end

  wire [OP_W-1:0] f0_op = buf_op[frr_buf*OP_W+:OP_W];
  wire f0_in_range = (frr_beat >= buf_first[frr_buf*BEAT_W+:BEAT_W]) && (frr_beat <= buf_last[frr_buf*BEAT_W+:BEAT_W]);
  wire f0_fwd = frr_valid && (f0_op == `GK_FE_READ_FILL) && f0_in_range;
  wire f0_merge = frr_valid && (f0_op == `GK_FE_WRITE_FILL) && f0_in_range;
  wire [1:0] f0_port = buf_port[frr_buf*2+:2];
  wire f0_port_free = !(copy_issue && (copy_port_reg == f0_port));

  wire f1_present = f1_valid_reg && f1_fwd_reg && !(pz_hold_reg && (pz_port_reg == f1_port_reg));
  wire f1_fwd_done = !f1_fwd_reg || (f1_present && rd_ready_any[f1_port_reg]);
  wire f1_store_done = f1_stored_reg || far_grant;
  wire f1_finish = f1_valid_reg && f1_fwd_done && f1_store_done;
  wire f1_free = !f1_valid_reg || f1_finish;

  assign frr_ready = f1_free && (!f0_merge || f0_port_free);
  wire f0_take = frr_valid && frr_ready;

  assign far_take = f0_take;

  reg [DATA_W-1:0] f1_merged;
  integer byte_index;
  always @(*) begin
    f1_merged = f1_data_reg;
    if (f1_merge_reg) begin
      for (byte_index = 0; byte_index < STRB_W; byte_index = byte_index + 1) begin
        if (wdb_rd_strb[f1_port_reg*STRB_W+byte_index]) begin
          f1_merged[byte_index*8+:8] = wdb_rd_data[f1_port_reg*DATA_W+byte_index*8+:8];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_reg  <= 1'b0;
      f1_fwd_reg    <= 1'b0;
      f1_stored_reg <= 1'b0;
      f1_merge_reg  <= 1'b0;
    end else if (f0_take) begin
      f1_valid_reg  <= 1'b1;
      f1_fwd_reg    <= f0_fwd;
      f1_stored_reg <= 1'b0;
      f1_merge_reg  <= f0_merge;
    end else begin
      if (f1_finish) begin
        f1_valid_reg <= 1'b0;
      end
      if (f1_fwd_done) begin
        f1_fwd_reg <= 1'b0;
      end
      if (f1_store_done) begin
        f1_stored_reg <= 1'b1;
      end
      f1_merge_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (f0_take) begin
      f1_buf_reg    <= frr_buf;
      f1_beat_reg   <= frr_beat;
      f1_data_reg   <= frr_data;
      f1_poison_reg <= frr_poison;
      f1_resp_reg   <= frr_resp;
      f1_port_reg   <= f0_port;
      f1_tag_reg    <= buf_tag[frr_buf*TAG_W+:TAG_W];
    end else begin
      f1_data_reg <= f1_merged;
    end
  end

  // ==========================================================================
  // Write data buffer reads
  // ==========================================================================
  reg [       NUM_SP-1:0] wdb_valid_out;
  reg [ NUM_SP*TAG_W-1:0] wdb_tag_out;
  reg [NUM_SP*BEAT_W-1:0] wdb_beat_out;
  always @(*) begin
    for (port = 0; port < NUM_SP; port = port + 1) begin
      wdb_valid_out[port]               = 1'b0;
      wdb_tag_out[port*TAG_W+:TAG_W]    = copy_tag_reg;
      wdb_beat_out[port*BEAT_W+:BEAT_W] = copy_beat_reg;
      if (copy_issue && (copy_port_reg == port[1:0])) begin
        wdb_valid_out[port] = 1'b1;
      end else if (f0_take && f0_merge && (f0_port == port[1:0])) begin
        wdb_valid_out[port]               = 1'b1;
        wdb_tag_out[port*TAG_W+:TAG_W]    = buf_tag[frr_buf*TAG_W+:TAG_W];
        wdb_beat_out[port*BEAT_W+:BEAT_W] = frr_beat;
      end
    end
  end

  assign wdb_rd_valid = wdb_valid_out;
  assign wdb_rd_tag   = wdb_tag_out;
  assign wdb_rd_beat  = wdb_beat_out;

  // ==========================================================================
  // Poison reads
  // ==========================================================================
  reg pz_active_reg;
  reg pz_finish_reg;
  reg [ENTRY_W-1:0] pz_entry_reg;
  reg [TAG_W-1:0] pz_tag_reg;
  reg [BEAT_W-1:0] pz_beat_reg;
  reg [BEAT_W-1:0] pz_last_reg;

  wire pz_present = pz_active_reg &&
      (pz_hold_reg || !(f1_valid_reg && f1_fwd_reg && (f1_port_reg == pz_port_reg)));
  wire pz_accept = pz_present && rd_ready_any[pz_port_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      pz_active_reg <= 1'b0;
      pz_hold_reg   <= 1'b0;
      pz_finish_reg <= 1'b0;
      pz_port_reg   <= 2'd0;
      pz_entry_reg  <= {ENTRY_W{1'b0}};
      pz_tag_reg    <= {TAG_W{1'b0}};
      pz_beat_reg   <= {BEAT_W{1'b0}};
      pz_last_reg   <= {BEAT_W{1'b0}};
    end else begin
      pz_hold_reg   <= pz_present && !rd_ready_any[pz_port_reg];
      pz_finish_reg <= 1'b0;
      if (pz_load) begin
        pz_active_reg <= 1'b1;
        pz_port_reg   <= pz_load_port;
        pz_entry_reg  <= pz_load_entry;
        pz_tag_reg    <= pz_load_tag;
        pz_beat_reg   <= pz_load_first;
        pz_last_reg   <= pz_load_last;
      end else if (pz_accept) begin
        pz_beat_reg <= pz_beat_reg + BEAT_ONE;
        if (pz_beat_reg == pz_last_reg) begin
          pz_active_reg <= 1'b0;
          pz_finish_reg <= 1'b1;
        end
      end
    end
  end

  assign pz_active       = pz_active_reg;
  assign pz_finish       = pz_finish_reg;
  assign pz_finish_entry = pz_entry_reg;

  // ==========================================================================
  // Read data to the slave ports
  // ==========================================================================
  reg [       NUM_SP-1:0] rd_valid_out;
  reg [ NUM_SP*TAG_W-1:0] rd_tag_out;
  reg [NUM_SP*BEAT_W-1:0] rd_beat_out;
  reg [NUM_SP*DATA_W-1:0] rd_data_out;
  reg [       NUM_SP-1:0] rd_poison_out;
  reg [     NUM_SP*2-1:0] rd_resp_out;
  always @(*) begin
    for (port = 0; port < NUM_SP; port = port + 1) begin
      rd_valid_out[port]               = 1'b0;
      rd_tag_out[port*TAG_W+:TAG_W]    = f1_tag_reg;
      rd_beat_out[port*BEAT_W+:BEAT_W] = f1_beat_reg;
      rd_data_out[port*DATA_W+:DATA_W] = f1_data_reg;
      rd_poison_out[port]              = f1_poison_reg || (f1_resp_reg != `GK_RESP_OKAY);
      rd_resp_out[port*2+:2]           = f1_resp_reg;
      if (f1_present && (f1_port_reg == port[1:0])) begin
        rd_valid_out[port] = 1'b1;
      end else if (pz_present && (pz_port_reg == port[1:0])) begin
        rd_valid_out[port]               = 1'b1;
        rd_tag_out[port*TAG_W+:TAG_W]    = pz_tag_reg;
        rd_beat_out[port*BEAT_W+:BEAT_W] = pz_beat_reg;
        rd_data_out[port*DATA_W+:DATA_W] = {DATA_W{1'b0}};
        rd_poison_out[port]              = 1'b1;
        rd_resp_out[port*2+:2]           = `GK_RESP_OKAY;
      end
    end
  end

  assign rd_valid = rd_valid_out;
  assign rd_tag = rd_tag_out;
  assign rd_beat = rd_beat_out;
  assign rd_data = rd_data_out;
  assign rd_poison = rd_poison_out;
  assign rd_resp = rd_resp_out;

  // ==========================================================================
  // Store requests
  // ==========================================================================
  assign far_req_valid = f1_valid_reg && !f1_stored_reg;
  assign far_req_beat = f1_beat_reg;
  assign far_req_buf = f1_buf_reg;
  assign far_req_word = {{STRB_W{1'b1}}, f1_merged};
  assign copy_req_valid = cq_valid;
  assign copy_req_beat = cq_beat_mem[cq_rd_reg];
  assign copy_req_buf = cq_buf_mem[cq_rd_reg];
  assign copy_req_word = cq_word_mem[cq_rd_reg];

  assign idle = !f1_valid_reg && !copy_active_reg && !copy_flight_reg && !cq_valid && !pz_active_reg &&
      !pz_finish_reg;

endmodule
