// ============================================================================
// gk_fill_engine_chk.sv : buffer, record and stream checks for the fill engine
// ============================================================================
module gk_fill_engine_chk #(
    parameter int NUM_SP  = 4,
    parameter int NUM_NP  = 2,
    parameter int BANKS   = 4,
    parameter int ENTRY_W = 7,
    parameter int NEAR_AW = 29,
    parameter int BUFS    = 48,
    parameter int BUF_W   = 6,
    parameter int LIMIT   = 40,
    parameter int DSLOTS  = 48,
    parameter int CREDITS = 4,
    parameter int SLOTS   = 16,
    parameter int SLOT_W  = 4,
    parameter int SECTOR_W = 36,
    parameter int SET_W   = 13
) (
    input logic clk,
    input logic rst_n,

    // Dispatch, credits and completion
    input logic [         BANKS-1:0] fe_valid,
    input logic [ BANKS*ENTRY_W-1:0] fe_entry,
    input logic [       BANKS*4-1:0] fe_op,
    input logic [      BANKS*40-1:0] fe_ssaddr,
    input logic [         BANKS-1:0] fe_wb_valid,
    input logic [BANKS*SECTOR_W-1:0] fe_wb_sector,
    input logic [      BANKS*16-1:0] fe_wb_mask,
    input logic [         BANKS-1:0] fe_credit,
    input logic [         BANKS-1:0] fe_wait,
    input logic [         BANKS-1:0] fe_wait_credit,
    input logic                      done_valid,
    input logic [       ENTRY_W-1:0] done_entry,
    input logic                      ntr_valid,
    input logic                      ntr_ready,
    input logic [       ENTRY_W-1:0] ntr_entry,

    // Buffer table
    input logic [  BUFS-1:0] busy_reg,
    input logic [  BUFS-1:0] wb_reg,
    input logic [  BUFS-1:0] frd_pend_reg,
    input logic [  BUFS-1:0] nw_sent_reg,
    input logic [  BUFS-1:0] fwr_sent_reg,
    input logic [  BUFS-1:0] acked_reg,
    input logic [  BUFS-1:0] freeing,
    input logic [  BUFS-1:0] data_reg,
    input logic [  BUFS-1:0] link_reg,
    input logic [  BUFS-1:0] limit_reg,
    input logic [BUFS*4-1:0] op_reg,
    input logic              pop_buffer,
    input logic              issue_now,
    input logic [ BUF_W-1:0] free_low,
    input logic              rdo_take,
    input logic [ BUF_W-1:0] rdo_buf,

    // Write-back records
    input logic [         SLOTS-1:0] slot_live,
    input logic [         SLOTS-1:0] slot_tail,
    input logic [         SLOTS-1:0] slot_link_valid,
    input logic [         SLOTS-1:0] slot_resolve,
    input logic [         SLOTS-1:0] slot_freeing,
    input logic [SLOTS*SECTOR_W-1:0] slot_sector,
    input logic                      slot_alloc,
    input logic [        SLOT_W-1:0] slot_alloc_idx,
    input logic [              15:0] slot_alloc_mask,
    input logic [              15:0] slot_far       [SLOTS],
    input logic [        SLOT_W-1:0] rdo_slot,

    // Record search
    input logic [      BANKS-1:0] fsrch_valid,
    input logic [BANKS*SET_W-1:0] fsrch_set,

    // Offered queue entries and pops
    input logic [         BANKS-1:0] head_valid,
    input logic [ BANKS*ENTRY_W-1:0] head_entry,
    input logic [       BANKS*4-1:0] head_op,
    input logic [      BANKS*40-1:0] head_ssaddr,
    input logic [         BANKS-1:0] head_wb_valid,
    input logic [BANKS*SECTOR_W-1:0] head_wb_sector,
    input logic [         BANKS-1:0] pop_bank,

    // Responses naming buffers
    input logic [      NUM_NP-1:0] nb_valid,
    input logic [NUM_NP*BUF_W-1:0] nb_buf,
    input logic                    fb_valid,
    input logic [       BUF_W-1:0] fb_buf,
    input logic                    frr_valid,
    input logic                    frr_ready,
    input logic [       BUF_W-1:0] frr_buf,
    input logic [      NUM_NP-1:0] nrr_valid,
    input logic [NUM_NP*BUF_W-1:0] nrr_buf,

    // Streams
    input logic                  frd_valid,
    input logic                  frd_ready,
    input logic [     BUF_W-1:0] frd_buf,
    input logic [          39:0] frd_ssaddr,
    input logic [           1:0] frd_beat,
    input logic                  fwr_valid,
    input logic                  fwr_ready,
    input logic [     BUF_W-1:0] fwr_buf,
    input logic [          39:0] fwr_ssaddr,
    input logic                  fwd_valid,
    input logic                  fwd_ready,
    input logic [         511:0] fwd_data,
    input logic                  fwd_poison,
    input logic                  fwd_last,
    input logic                  nw_valid,
    input logic                  nw_ready,
    input logic [   NEAR_AW-1:0] nw_addr,
    input logic [     BUF_W-1:0] nw_buf,
    input logic                  nrd_valid,
    input logic                  nrd_ready,
    input logic [   NEAR_AW-1:0] nrd_addr,
    input logic [     BUF_W-1:0] nrd_buf,
    input logic [    NUM_NP-1:0] nwd_valid,
    input logic [    NUM_NP-1:0] nwd_ready,
    input logic [NUM_NP*512-1:0] nwd_data,
    input logic [ NUM_NP*64-1:0] nwd_strb,
    input logic [    NUM_NP-1:0] nwd_last,
    input logic [    NUM_SP-1:0] rd_valid,
    input logic [    NUM_SP-1:0] rd_ready,
    input logic [  NUM_SP*7-1:0] rd_tag,
    input logic [  NUM_SP*2-1:0] rd_beat,
    input logic [NUM_SP*512-1:0] rd_data,
    input logic [    NUM_SP-1:0] rd_poison,
    input logic [  NUM_SP*2-1:0] rd_resp
);

  // ==========================================================================
  // Record search
  // ==========================================================================
  // Rows are compared with the search of their own set's bank only
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_search_bank
    a_search_own_bank :
    assert property (@(posedge clk) rst_n && fsrch_valid[bank] |->
        fsrch_set[bank*SET_W+:2] == bank[1:0]);
  end

  // ==========================================================================
  // Buffer accounting
  // ==========================================================================
  // The fill limit covers fills, write-arounds and entries still waiting
  // for the read-out of their record. Write hits and full writes that wait
  // for no read-out are outside it.
  int limit_held;
  int buffers_held;
  logic [BUFS-1:0] limit_op;
  always_comb begin
    limit_held   = 0;
    buffers_held = 0;
    for (int index = 0; index < BUFS; index++) begin
      limit_op[index] = op_reg[index*4+:4] == `GK_FE_READ_FILL ||
          op_reg[index*4+:4] == `GK_FE_WRITE_FILL || op_reg[index*4+:4] == `GK_FE_WRITE_AROUND;
      limit_held += int'(data_reg[index] && !wb_reg[index] && (link_reg[index] || limit_op[index]));
      buffers_held += int'(busy_reg[index]);
    end
  end

  // The table's limit flag must follow the op of every buffer that holds data
  a_limit_flag :
  assert property (@(posedge clk) rst_n |-> ((limit_reg ^ limit_op) & data_reg & ~wb_reg) == '0);

  int expected_held;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_held <= 0;
    end else begin
      expected_held <= expected_held + int'(pop_buffer) + int'(issue_now) + int'(rdo_take) -
          $countones(freeing);
    end
  end

  a_fill_limit :
  assert property (@(posedge clk) rst_n |-> limit_held <= LIMIT);

  a_held_matches :
  assert property (@(posedge clk) rst_n |-> buffers_held == expected_held);

  a_fill_alloc_free :
  assert property (@(posedge clk) rst_n && (pop_buffer || issue_now) |-> !busy_reg[free_low]);

  a_issue_alone :
  assert property (@(posedge clk) rst_n && issue_now |-> !pop_buffer && !rdo_take);

  a_readout_alloc_free :
  assert property (@(posedge clk) rst_n && rdo_take |-> !busy_reg[rdo_buf]);

  a_alloc_distinct :
  assert property (@(posedge clk) rst_n && pop_buffer && rdo_take |-> free_low != rdo_buf);

  // ==========================================================================
  // Write-back record order
  // ==========================================================================
  // A record with an empty mask would free at once and cut its sector's
  // chain, because a successor waits only for its own link.
  a_record_mask :
  assert property (@(posedge clk) rst_n && slot_alloc |-> slot_alloc_mask != 16'd0);

  a_record_read_after_write :
  assert property (@(posedge clk) rst_n && slot_alloc && rdo_take |-> rdo_slot != slot_alloc_idx);

  a_record_free_linked :
  assert property (@(posedge clk) rst_n |-> (slot_freeing & (slot_link_valid | slot_resolve)) == '0);

  // A new record is a tail from its allocation and the old tail gives way
  // a cycle later, so records still resolving are left out
  logic tails_shared;
  always_comb begin
    tails_shared = 1'b0;
    for (int first = 0; first < SLOTS; first++) begin
      for (int second = first + 1; second < SLOTS; second++) begin
        if (slot_live[first] && slot_tail[first] && !slot_resolve[first] && slot_live[second] &&
            slot_tail[second] && !slot_resolve[second] &&
            (slot_sector[first*SECTOR_W+:SECTOR_W] == slot_sector[second*SECTOR_W+:SECTOR_W])) begin
          tails_shared = 1'b1;
        end
      end
    end
  end

  a_record_one_tail :
  assert property (@(posedge clk) rst_n |-> !tails_shared);

  // Fills and write-arounds hold a set of their own bank, which the record
  // hazard compare relies on
  genvar head_bank;
  generate
    for (head_bank = 0; head_bank < BANKS; head_bank++) begin : g_head
      wire [3:0] op = head_op[head_bank*4+:4] & 4'b0111;
      wire waits = (op == 4'd1) || (op == 4'd3) || (head_op[head_bank*4+:4] == 4'd6);

      a_head_own_bank :
      assert property (@(posedge clk) rst_n && head_valid[head_bank] && waits
                       |-> head_ssaddr[head_bank*40+4+:2] == head_bank[1:0]);

      // A far read of a subsector waits for the B of its write-back
      logic [SLOTS-1:0] far_pending;
      always_comb begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          far_pending[slot] = slot_live[slot] && slot_far[slot][head_ssaddr[head_bank*40+:4]] &&
              (slot_sector[slot*SECTOR_W+:SECTOR_W] == head_ssaddr[head_bank*40+4+:SECTOR_W]);
        end
      end

      a_pop_after_write_back :
      assert property (@(posedge clk) rst_n && pop_bank[head_bank] && waits |-> far_pending == '0);
    end
  endgenerate

  // ==========================================================================
  // Dispatch order within a bank
  // ==========================================================================
  // Each bank's dispatches are kept here in arrival order. A dispatch may
  // leave ahead of older ones only when it names none of their sectors,
  // either the sector it moves or the sector it writes back.
  typedef struct {
    logic [ENTRY_W-1:0]  entry;
    logic [3:0]          op;
    logic [39:0]         ssaddr;
    logic                wb;
    logic [SECTOR_W-1:0] wb_sector;
    logic                waits;
  } queued_t;

  queued_t queued[BANKS][$];

  function automatic bit shares_sector(queued_t first, queued_t second);
    automatic logic [SECTOR_W-1:0] first_sector = first.ssaddr[39:4];
    automatic logic [SECTOR_W-1:0] second_sector = second.ssaddr[39:4];
    return (first_sector == second_sector) || (first.wb && first.wb_sector == second_sector) ||
        (second.wb && second.wb_sector == first_sector) ||
        (first.wb && second.wb && first.wb_sector == second.wb_sector);
  endfunction

  // A write that needs only a buffer, and an older dispatch that may wait
  // for far memory
  function automatic bit near_only(queued_t item);
    automatic logic [3:0] base = item.op & 4'b0111;
    return !item.wb && (base == `GK_FE_WRITE_HIT || base == `GK_FE_WRITE_FULL);
  endfunction

  function automatic bit far_kind(queued_t item);
    automatic logic [3:0] base = item.op & 4'b0111;
    return (base == `GK_FE_READ_FILL || base == `GK_FE_WRITE_FILL || item.op == `GK_FE_WRITE_AROUND ||
            (item.wb && (base == `GK_FE_WRITE_HIT || base == `GK_FE_WRITE_FULL)));
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) queued[bank].delete();
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        automatic queued_t waiting_before[$];
        foreach (queued[bank][index])
        if (queued[bank][index].waits) waiting_before.push_back(queued[bank][index]);
        if (pop_bank[bank]) begin
          automatic queued_t popped;
          automatic int found = -1;
          popped.entry     = head_entry[bank*ENTRY_W+:ENTRY_W];
          popped.op        = head_op[bank*4+:4];
          popped.ssaddr    = head_ssaddr[bank*40+:40];
          popped.wb        = head_wb_valid[bank];
          popped.wb_sector = head_wb_sector[bank*SECTOR_W+:SECTOR_W];
          foreach (queued[bank][index]) begin
            if (found < 0 && queued[bank][index].entry == popped.entry && queued[bank][index].op == popped.op &&
                queued[bank][index].ssaddr == popped.ssaddr && queued[bank][index].wb == popped.wb &&
                (!popped.wb || queued[bank][index].wb_sector == popped.wb_sector))
              found = index;
          end
          assert (found >= 0)
          else
            $error(
                "fill engine: bank %0d popped entry %0d that was not dispatched", bank, popped.entry
            );
          if (found >= 0) begin
            for (int older = 0; older < found; older++) begin
              assert (!shares_sector(queued[bank][older], popped))
              else
                $error(
                    "fill engine: bank %0d entry %0d passed older entry %0d of its sector",
                    bank,
                    popped.entry,
                    queued[bank][older].entry
                );
            end
            queued[bank].delete(found);
          end
        end
        if (fe_valid[bank]) begin
          automatic queued_t item;
          item.entry     = fe_entry[bank*ENTRY_W+:ENTRY_W];
          item.op        = fe_op[bank*4+:4];
          item.ssaddr    = fe_ssaddr[bank*40+:40];
          item.wb        = fe_wb_valid[bank] && (fe_wb_mask[bank*16+:16] != 16'd0);
          item.wb_sector = fe_wb_sector[bank*SECTOR_W+:SECTOR_W];
          item.waits     = fe_wait[bank];
          // Checked against the queue as it was before this cycle's pop
          if (!item.waits) begin
            foreach (waiting_before[index]) begin
              assert (!shares_sector(waiting_before[index], item))
              else
                $error(
                    "fill engine: bank %0d entry %0d outside the wait class names a sector of waiting entry %0d",
                    bank,
                    item.entry,
                    waiting_before[index].entry
                );
            end
          end
          queued[bank].push_back(item);
        end
      end
    end
  end

  // A write outside the wait class that needs only a buffer, behind older
  // dispatches that may wait and share no sector with it, leaves within a
  // few cycles in which a table entry and a data slot are free and nothing
  // else takes them. The offer moves a cycle after a hold changes, and a
  // bank skips the cycle after its own pop.
  localparam int WRITE_WAIT = 16;

  int data_held;
  always_comb begin
    data_held = 0;
    for (int index = 0; index < BUFS; index++) data_held += int'(data_reg[index]);
  end

  int write_wait[BANKS];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) write_wait[bank] <= 0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        automatic bit passable = 1'b0;
        foreach (queued[bank][index]) begin
          automatic bit clear = near_only(queued[bank][index]) && !queued[bank][index].waits;
          for (int older = 0; older < index; older++) begin
            automatic queued_t ahead = queued[bank][older];
            if (!(far_kind(ahead) || ahead.waits) || shares_sector(ahead, queued[bank][index]))
              clear = 1'b0;
          end
          if (clear) passable = 1'b1;
        end
        if (pop_bank[bank] || !passable || buffers_held > BUFS - 3 || data_held > DSLOTS - 3) begin
          write_wait[bank] <= 0;
        end else if (!issue_now && !rdo_take) begin
          write_wait[bank] <= write_wait[bank] + 1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_write_wait
    a_write_not_held :
    assert property (@(posedge clk) rst_n |-> write_wait[bank] < WRITE_WAIT);
  end

  // ==========================================================================
  // Responses name a buffer waiting for them
  // ==========================================================================
  a_far_data_owner :
  assert property (@(posedge clk) rst_n && frr_valid && frr_ready
                   |-> busy_reg[frr_buf] && !wb_reg[frr_buf] && !frd_pend_reg[frr_buf]);

  // A far B ends a write-back or a write-around
  a_far_ack_owner :
  assert property (@(posedge clk) rst_n && fb_valid
                   |-> busy_reg[fb_buf] && fwr_sent_reg[fb_buf] && !acked_reg[fb_buf]);

  genvar near_port;
  generate
    for (near_port = 0; near_port < NUM_NP; near_port++) begin : g_near
      wire [BUF_W-1:0] ack_buf = nb_buf[near_port*BUF_W+:BUF_W];
      wire [BUF_W-1:0] data_buf = nrr_buf[near_port*BUF_W+:BUF_W];

      a_near_ack_owner :
      assert property (@(posedge clk) rst_n && nb_valid[near_port]
                       |-> busy_reg[ack_buf] && !wb_reg[ack_buf] && nw_sent_reg[ack_buf] &&
                           !acked_reg[ack_buf]);

      a_readout_owner :
      assert property (@(posedge clk) rst_n && nrr_valid[near_port] |-> busy_reg[data_buf] && wb_reg[data_buf]);

      a_nwd_held :
      assert property (@(posedge clk) rst_n && nwd_valid[near_port] && !nwd_ready[near_port] ##1 rst_n
                       |-> nwd_valid[near_port] &&
                           $stable(
          nwd_data[near_port*512+:512]
      ) && $stable(
          nwd_strb[near_port*64+:64]
      ) && $stable(
          nwd_last[near_port]
      ));
    end
  endgenerate

  // ==========================================================================
  // Dispatch credits and completion, once per entry
  // ==========================================================================
  // The top two entry numbers belong to the maintenance engine, which may
  // have several write-back dispatches open at once
  localparam int MAINT_FIRST = (1 << ENTRY_W) - 2;

  int credits[BANKS];
  int wait_credits[BANKS];
  int maint_open;
  logic [(1<<ENTRY_W)-1:0] open_entry;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) credits[bank] <= CREDITS;
      for (int bank = 0; bank < BANKS; bank++) wait_credits[bank] <= CREDITS - 1;
      open_entry <= '0;
      maint_open <= 0;
    end else begin
      automatic int maint_next = maint_open;
      for (int bank = 0; bank < BANKS; bank++) begin
        credits[bank] <= credits[bank] - int'(fe_valid[bank]) + int'(fe_credit[bank]);
        wait_credits[bank] <= wait_credits[bank] - int'(fe_valid[bank] && fe_wait[bank]) +
            int'(fe_wait_credit[bank]);
        if (fe_valid[bank] && fe_wait[bank]) begin
          assert (wait_credits[bank] > 0)
          else $error("fill engine: bank %0d waiting dispatch without a wait credit", bank);
        end
        assert (wait_credits[bank] <= CREDITS - 1)
        else $error("fill engine: bank %0d wait credit returned twice", bank);
        if (fe_valid[bank]) begin
          assert (credits[bank] > 0)
          else $error("fill engine: bank %0d dispatch without credit", bank);
          if (int'(fe_entry[bank*ENTRY_W+:ENTRY_W]) >= MAINT_FIRST) begin
            maint_next++;
          end else begin
            assert (!open_entry[fe_entry[bank*ENTRY_W+:ENTRY_W]])
            else $error("fill engine: entry %0d dispatched twice", fe_entry[bank*ENTRY_W+:ENTRY_W]);
            open_entry[fe_entry[bank*ENTRY_W+:ENTRY_W]] <= 1'b1;
          end
        end
        assert (credits[bank] <= CREDITS)
        else $error("fill engine: bank %0d credit returned twice", bank);
      end
      if (done_valid && (int'(done_entry) >= MAINT_FIRST)) begin
        assert (maint_next > 0)
        else $error("fill engine: done for maintenance entry %0d with none open", done_entry);
        maint_next--;
      end else if (done_valid) begin
        assert (open_entry[done_entry])
        else $error("fill engine: done for entry %0d that is not open", done_entry);
        open_entry[done_entry] <= 1'b0;
      end
      // An NT read hit is handed to the NT store, which reports it done
      if (ntr_valid && ntr_ready) begin
        open_entry[ntr_entry] <= 1'b0;
      end
      maint_open <= maint_next;
    end
  end

  // ==========================================================================
  // Streams hold valid and payload until ready
  // ==========================================================================
  a_frd_held :
  assert property (@(posedge clk) rst_n && frd_valid && !frd_ready ##1 rst_n
                   |-> frd_valid && $stable(
      frd_buf
  ) && $stable(
      frd_ssaddr
  ) && $stable(
      frd_beat
  ));

  a_fwr_held :
  assert property (@(posedge clk) rst_n && fwr_valid && !fwr_ready ##1 rst_n
                   |-> fwr_valid && $stable(
      fwr_buf
  ) && $stable(
      fwr_ssaddr
  ));

  a_fwd_held :
  assert property (@(posedge clk) rst_n && fwd_valid && !fwd_ready ##1 rst_n
                   |-> fwd_valid && $stable(
      fwd_data
  ) && $stable(
      fwd_poison
  ) && $stable(
      fwd_last
  ));

  a_nw_held :
  assert property (@(posedge clk) rst_n && nw_valid && !nw_ready ##1 rst_n |-> nw_valid && $stable(
      nw_addr
  ) && $stable(
      nw_buf
  ));

  a_nrd_held :
  assert property (@(posedge clk) rst_n && nrd_valid && !nrd_ready ##1 rst_n
                   |-> nrd_valid && $stable(
      nrd_addr
  ) && $stable(
      nrd_buf
  ));

  genvar slave_port;
  generate
    for (slave_port = 0; slave_port < NUM_SP; slave_port++) begin : g_port
      a_rd_held :
      assert property (@(posedge clk) rst_n && rd_valid[slave_port] && !rd_ready[slave_port] ##1 rst_n
                       |-> rd_valid[slave_port] &&
                           $stable(
          rd_tag[slave_port*7+:7]
      ) && $stable(
          rd_beat[slave_port*2+:2]
      ) && $stable(
          rd_data[slave_port*512+:512]
      ) && $stable(
          rd_poison[slave_port]
      ) && $stable(
          rd_resp[slave_port*2+:2]
      ));
    end
  endgenerate

endmodule

bind gk_fill_engine gk_fill_engine_chk #(
    .NUM_SP (NUM_SP),
    .NUM_NP (NUM_NP),
    .BANKS  (BANKS),
    .ENTRY_W(ENTRY_W),
    .NEAR_AW(NEAR_AW),
    .BUFS   (1 << `GK_FILL_BUF_W),
    .BUF_W  (`GK_FILL_BUF_W),
    .LIMIT  (`GK_FILL_BUF_LIMIT),
    .DSLOTS (`GK_FILL_BUFS),
    .CREDITS(`GK_FE_CREDITS),
    .SLOTS  (`GK_WB_RECORDS),
    .SLOT_W (`GK_WB_RECORD_W),
    .SECTOR_W(`GK_SECTOR_W),
    .SET_W  (SET_W)
) u_fill_engine_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .fe_valid       (fe_valid),
    .fe_entry       (fe_entry),
    .fe_op          (fe_op),
    .fe_ssaddr      (fe_ssaddr),
    .fe_wb_valid    (fe_wb_valid),
    .fe_wb_sector   (fe_wb_sector),
    .fe_wb_mask     (fe_wb_mask),
    .fe_credit      (fe_credit),
    .fe_wait        (fe_wait),
    .fe_wait_credit (fe_wait_credit),
    .done_valid     (done_valid),
    .done_entry     (done_entry),
    .ntr_valid      (ntr_valid),
    .ntr_ready      (ntr_ready),
    .ntr_entry      (ntr_entry),
    .busy_reg       (buf_busy),
    .wb_reg         (buf_wb),
    .frd_pend_reg   (buf_frd_pend),
    .nw_sent_reg    (buf_nw_sent),
    .fwr_sent_reg   (buf_fwr_sent),
    .acked_reg      (buf_acked),
    .freeing        (freeing),
    .data_reg       (buf_data),
    .link_reg       (buf_link),
    .limit_reg      (buf_limit),
    .op_reg         (buf_op),
    .issue_now      (issue_now),
    .pop_buffer     (pop_buffer),
    .free_low       (free_low),
    .rdo_take       (rdo_take),
    .rdo_buf        (rdo_buf),
    .slot_live      (wb_live),
    .slot_tail      (u_slots.tail_reg),
    .slot_link_valid(u_slots.link_valid_reg),
    .slot_resolve   (u_slots.resolve_reg),
    .slot_freeing   (u_slots.freeing),
    .slot_sector    (slot_sector),
    .slot_alloc     (slot_alloc),
    .slot_alloc_idx (slot_alloc_idx),
    .slot_alloc_mask(u_slots.alloc_mask),
    .slot_far       (u_slots.far_reg),
    .rdo_slot       (rdo_slot),
    .fsrch_valid    (fsrch_valid),
    .fsrch_set      (fsrch_set),
    .head_valid     (head_valid),
    .head_entry     (head_entry),
    .head_op        (head_op),
    .head_ssaddr    (head_ssaddr),
    .head_wb_valid  (head_wb_valid),
    .head_wb_sector (head_wb_sector),
    .pop_bank       (pop_bank),
    .nb_valid       (nb_valid),
    .nb_buf         (nb_buf),
    .fb_valid       (fb_valid),
    .fb_buf         (fb_buf),
    .frr_valid      (frr_valid),
    .frr_ready      (frr_ready),
    .frr_buf        (frr_buf),
    .nrr_valid      (nrr_valid),
    .nrr_buf        (nrr_buf),
    .frd_valid      (frd_valid),
    .frd_ready      (frd_ready),
    .frd_buf        (frd_buf),
    .frd_ssaddr     (frd_ssaddr),
    .frd_beat       (frd_beat),
    .fwr_valid      (fwr_valid),
    .fwr_ready      (fwr_ready),
    .fwr_buf        (fwr_buf),
    .fwr_ssaddr     (fwr_ssaddr),
    .fwd_valid      (fwd_valid),
    .fwd_ready      (fwd_ready),
    .fwd_data       (fwd_data),
    .fwd_poison     (fwd_poison),
    .fwd_last       (fwd_last),
    .nw_valid       (nw_valid),
    .nw_ready       (nw_ready),
    .nw_addr        (nw_addr),
    .nw_buf         (nw_buf),
    .nrd_valid      (nrd_valid),
    .nrd_ready      (nrd_ready),
    .nrd_addr       (nrd_addr),
    .nrd_buf        (nrd_buf),
    .nwd_valid      (nwd_valid),
    .nwd_ready      (nwd_ready),
    .nwd_data       (nwd_data),
    .nwd_strb       (nwd_strb),
    .nwd_last       (nwd_last),
    .rd_valid       (rd_valid),
    .rd_ready       (rd_ready),
    .rd_tag         (rd_tag),
    .rd_beat        (rd_beat),
    .rd_data        (rd_data),
    .rd_poison      (rd_poison),
    .rd_resp        (rd_resp)
);
