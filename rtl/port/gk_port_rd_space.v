// ============================================================================
// gk_port_rd_space.v : reorder space per partition
// ============================================================================
`include "gk_defs.vh"

module gk_port_rd_space #(
    parameter NUM_PART = `GK_NUM_PART,
    parameter SLOTS    = 128,
    parameter SLOT_W   = 7,
    parameter RESERVE  = 4
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Slots taken and given back
    // ------------------------------------------------------------------------
    input wire                  send,
    input wire [`GK_PART_W-1:0] send_part,
    input wire [           2:0] send_need,
    input wire                  release_valid,
    input wire [`GK_PART_W-1:0] release_part,
    input wire [           2:0] release_need,

    output wire [NUM_PART*(SLOT_W+1)-1:0] room
);

  localparam SHARED = SLOTS - RESERVE * NUM_PART;
  localparam PART_IDX_W = (NUM_PART > 8) ? 4 : 3;
  localparam COUNT_W = SLOT_W + 1;

  integer index;
  genvar part;

  function automatic [COUNT_W-1:0] above_reserve;
    input [COUNT_W-1:0] used;
    begin
      above_reserve = (used > RESERVE) ? (used - RESERVE) : {COUNT_W{1'b0}};
    end
  endfunction

  function automatic [COUNT_W-1:0] reserve_left;
    input [COUNT_W-1:0] used;
    begin
      reserve_left = (used < RESERVE) ? (RESERVE - used) : {COUNT_W{1'b0}};
    end
  endfunction

  // ==========================================================================
  // Space per partition
  // ==========================================================================
  reg  [COUNT_W-1:0] used_reg        [0:NUM_PART-1];
  reg  [COUNT_W-1:0] shared_used_reg;
  wire [COUNT_W-1:0] rsv_left_send;
  wire [COUNT_W-1:0] shared_take;
  wire [COUNT_W-1:0] shared_give;
  wire [COUNT_W-1:0] release_used;
  wire [COUNT_W-1:0] same_new;

  assign rsv_left_send = reserve_left(used_reg[send_part[PART_IDX_W-1:0]]);
  assign shared_take = ({5'd0, send_need} > rsv_left_send) ? ({5'd0, send_need} - rsv_left_send)
                                                           : {COUNT_W{1'b0}};
  assign release_used = used_reg[release_part[PART_IDX_W-1:0]];
  assign shared_give = (release_used > RESERVE)
                       ? (((release_used - RESERVE) < {5'd0, release_need})
                          ? (release_used - RESERVE) : {5'd0, release_need})
                       : {COUNT_W{1'b0}};
  assign same_new = release_used + {5'd0, send_need} - {5'd0, release_need};

  always @(posedge clk) begin
    if (!rst_n) begin
      shared_used_reg <= {COUNT_W{1'b0}};
      for (index = 0; index < NUM_PART; index = index + 1) begin
        used_reg[index] <= {(SLOT_W + 1) {1'b0}};
      end
    end else begin
      for (index = 0; index < NUM_PART; index = index + 1) begin
        used_reg[index] <= used_reg[index]
            + ((send && send_part == index[`GK_PART_W-1:0]) ? {5'd0, send_need} : {COUNT_W{1'b0}})
            - ((release_valid && release_part == index[`GK_PART_W-1:0])
               ? {5'd0, release_need} : {COUNT_W{1'b0}});
      end
      // Shared use is the sum over partitions of their use above the reserve
      if (send && release_valid && send_part == release_part) begin
        shared_used_reg <= shared_used_reg + above_reserve(same_new) - above_reserve(release_used);
      end else begin
        shared_used_reg <= shared_used_reg + (send ? shared_take : {COUNT_W{1'b0}})
                           - (release_valid ? shared_give : {COUNT_W{1'b0}});
      end
    end
  end

  // The piece being applied is charged to every partition, because it takes
  // at most its own size from the shared part and from the reserve of its
  // partition together
  wire [COUNT_W-1:0] pending = send ? {5'd0, send_need} : {COUNT_W{1'b0}};

  generate
    for (part = 0; part < NUM_PART; part = part + 1) begin : g_room
      wire [COUNT_W-1:0] free = reserve_left(used_reg[part]) + (SHARED - shared_used_reg);

      assign room[part*COUNT_W+:COUNT_W] = (free > pending) ? (free - pending) : {COUNT_W{1'b0}};
    end
  endgenerate

endmodule
