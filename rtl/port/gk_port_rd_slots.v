// ============================================================================
// gk_port_rd_slots.v : reorder slot allocation and partition space
// ============================================================================
`include "gk_defs.vh"

module gk_port_rd_slots #(
    parameter NUM_PART = `GK_NUM_PART,
    parameter SLOTS    = 128,
    parameter SLOT_W   = 7,
    parameter RESERVE  = 4
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Piece sent to the tracker
    // ------------------------------------------------------------------------
    input wire                  send,
    input wire [`GK_PART_W-1:0] send_part,
    input wire [           2:0] send_need,

    // ------------------------------------------------------------------------
    // Piece whose last beat left the port
    // ------------------------------------------------------------------------
    input wire                  release_valid,
    input wire [`GK_PART_W-1:0] release_part,
    input wire [           2:0] release_need,
    input wire [  4*SLOT_W-1:0] release_slots,

    // ------------------------------------------------------------------------
    // Staged slots and space
    // ------------------------------------------------------------------------
    output wire [                    2:0] stage_count,
    output wire [           4*SLOT_W-1:0] stage_slots,
    output wire                           fill,
    output wire [             SLOT_W-1:0] fill_slot,
    output wire [NUM_PART*(SLOT_W+1)-1:0] room
);

  integer              index;

  // ==========================================================================
  // Free slots, staged four deep
  // ==========================================================================
  reg     [ SLOTS-1:0] s_free_reg;
  reg     [SLOT_W-1:0] stage_reg        [0:3];
  reg     [       2:0] stage_cnt_reg;
  reg     [SLOT_W-1:0] stage_next       [0:3];
  wire                 free_slot_valid;
  wire    [       2:0] stage_after_send;
  wire    [       1:0] stage_slot;

  gk_prio_enc #(
      .N    (SLOTS),
      .IDX_W(SLOT_W)
  ) u_slot_free (
      .in   (s_free_reg),
      .valid(free_slot_valid),
      .idx  (fill_slot)
  );

  assign stage_after_send = stage_cnt_reg - (send ? send_need : 3'd0);
  assign stage_slot       = stage_after_send[1:0];
  assign fill             = free_slot_valid && (stage_after_send < 3'd4);

  always @(*) begin
    for (index = 0; index < 4; index = index + 1) begin
      stage_next[index] = stage_reg[index];
    end
    if (send) begin
      for (index = 0; index < 4; index = index + 1) begin
        if (index + {29'd0, send_need} < 4) begin
          stage_next[index] = stage_reg[index+{29'd0, send_need}];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s_free_reg    <= {SLOTS{1'b1}};
      stage_cnt_reg <= 3'd0;
    end else begin
      stage_cnt_reg <= stage_cnt_reg - (send ? send_need : 3'd0) + (fill ? 3'd1 : 3'd0);
      if (fill) begin
        s_free_reg[fill_slot] <= 1'b0;
      end
      if (release_valid) begin
        for (index = 0; index < 4; index = index + 1) begin
          if (index < release_need) begin
            s_free_reg[release_slots[index*SLOT_W+:SLOT_W]] <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < 4; index = index + 1) begin
      stage_reg[index] <= stage_next[index];
    end
    if (fill) begin
      stage_reg[stage_slot] <= fill_slot;
    end
  end

  // A piece is applied a cycle after it is sent, so the slots it will take
  // are already left out of the count offered to the next piece
  assign stage_count = stage_after_send;
  assign stage_slots = {stage_reg[3], stage_reg[2], stage_reg[1], stage_reg[0]};

  // ==========================================================================
  // Space per partition
  // ==========================================================================
  gk_port_rd_space #(
      .NUM_PART(NUM_PART),
      .SLOTS   (SLOTS),
      .SLOT_W  (SLOT_W),
      .RESERVE (RESERVE)
  ) u_space (
      .clk          (clk),
      .rst_n        (rst_n),
      .send         (send),
      .send_part    (send_part),
      .send_need    (send_need),
      .release_valid(release_valid),
      .release_part (release_part),
      .release_need (release_need),
      .room         (room)
  );

endmodule
