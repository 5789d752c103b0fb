// ============================================================================
// gk_tag_bank_chk.sv : tag bank pipeline and credit assertions
// ============================================================================
`include "gk_defs.vh"

module gk_tag_bank_chk #(
    parameter WAYS     = `GK_WAYS,
    parameter WAY_W    = `GK_WAY_W,
    parameter ENTRY_W  = `GK_TRK_W,
    parameter WAY_BITS = 60,
    parameter DROW_W   = 961,
    parameter ROW_W    = 11
) (
    input logic clk,
    input logic rst_n,
    input logic init_busy,

    input logic                lk_valid,
    input logic                lk_ready,
    input logic [ ENTRY_W-1:0] lk_entry,
    input logic [`GK_OP_W-1:0] lk_op,

    input logic                    dec_valid,
    input logic [     ENTRY_W-1:0] dec_entry,
    input logic [   `GK_DEC_W-1:0] dec_kind,
    input logic                    nr_valid,
    input logic                    fe_valid,
    input logic [ `GK_FE_OP_W-1:0] fe_op,
    input logic [`GK_SSADDR_W-1:0] fe_ssaddr,
    input logic [       WAY_W-1:0] fe_way,
    input logic                    cap_req_valid,
    input logic                    cap_grant,

    input logic [`GK_CREDIT_W-1:0] nr_credits,
    input logic [`GK_CREDIT_W-1:0] fe_credits,
    input logic                    spend_nr,
    input logic                    spend_fe,
    input logic [`GK_CREDIT_W-1:0] wait_credits,
    input logic                    spend_wait,
    input logic                    fe_wait,
    input logic                    fe_wb_valid,

    input logic              install,
    input logic              victim_busy,
    input logic [  WAYS-1:0] wait_ways,
    input logic [ WAY_W-1:0] victim_way,
    input logic              t5_valid,
    input logic              t5_internal,
    input logic [DROW_W-1:0] t5_row,
    input logic [DROW_W-1:0] t5_row_next,
    input logic [ WAY_W-1:0] t5_way,
    input logic              t5_way_change,
    input logic              t5_maint,
    input logic              t6_maint,
    input logic              t6_flush,
    input logic              t6_row_write,

    input logic              t3_snoop,
    input logic [DROW_W-1:0] t3_patched,
    input logic              t3_lost,
    input logic              t4_snoop,
    input logic [DROW_W-1:0] t4_patched,
    input logic              t4_lost,
    input logic              t5_snoop,
    input logic              t5_lost,

    input logic               t5_is_holder,
    input logic [  ROW_W-1:0] t5_set_row,
    input logic [ENTRY_W-1:0] t5_entry,
    input logic               t5_touch,
    input logic               t5_waits,
    input logic               t5_keeps,
    input logic               t5_errors,
    input logic               lock_valid,
    input logic [  ROW_W-1:0] lock_row,
    input logic [  WAY_W-1:0] lock_way,
    input logic [ENTRY_W-1:0] lock_entry,

    input logic queue_push,
    input logic queue_room,
    input logic err_load,
    input logic err_busy,

    input logic                  cap_asked,
    input logic                  drop_valid,
    input logic [`GK_PART_W-1:0] drop_part,
    input logic                  notice_valid,
    input logic [`GK_PART_W-1:0] notice_part,
    input logic                  notice_any
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Credits
  // ==========================================================================
  a_nr_credit_range :
  assert property (nr_credits <= `GK_NR_CREDITS);
  a_fe_credit_range :
  assert property (fe_credits <= `GK_FE_CREDITS);
  a_nr_spend_has_credit :
  assert property (spend_nr |-> nr_credits != 0);
  a_fe_spend_has_credit :
  assert property (spend_fe |-> fe_credits != 0);
  a_cap_req_has_credit :
  assert property (cap_req_valid |-> fe_credits != 0);

  // Wait credits, returned with the dispatch credit of a waiting entry
  a_wait_credit_range :
  assert property (wait_credits <= `GK_FE_WAIT_CREDITS);
  a_wait_spend_has_credit :
  assert property (spend_wait |-> spend_fe && (wait_credits != 0));
  a_wait_credit_spare :
  assert property (fe_credits <= wait_credits + 1'b1);

  // Fills, write-arounds and write-backs are always in the wait class
  logic [`GK_FE_OP_W-1:0] fe_base;
  logic                   far_dispatch;
  assign fe_base = fe_op & ~(`GK_FE_OP_W'(1) << `GK_FE_NT_BIT);
  assign far_dispatch = fe_wb_valid || (fe_base == `GK_FE_READ_FILL) ||
      (fe_base == `GK_FE_WRITE_FILL) || (fe_op == `GK_FE_WRITE_AROUND);

  a_far_dispatch_waits :
  assert property (fe_valid && far_dispatch |-> fe_wait);

  // ==========================================================================
  // One decision per lookup, five cycles after the handshake
  // ==========================================================================
  a_decision_follows :
  assert property (lk_valid && lk_ready |-> ##5 dec_valid && (dec_entry == $past(lk_entry, 5)));
  a_decision_has_lookup :
  assert property (dec_valid |-> $past(lk_valid && lk_ready, 5));
  a_port_ops_only :
  assert property (lk_valid && lk_ready |-> lk_op inside {`GK_OP_READ, `GK_OP_WRITE});
  a_no_lookup_in_walk :
  assert property (init_busy |-> !lk_ready);

  // ==========================================================================
  // Dispatch outputs match the decision
  // ==========================================================================
  a_stream_is_nr :
  assert property (dec_valid |-> ((dec_kind == `GK_DEC_STREAM) == nr_valid));
  a_dispatch_is_fe :
  assert property (dec_valid |-> ((dec_kind == `GK_DEC_DISPATCH) == (fe_valid && !t6_flush)));
  // A write-back of a buffered subsector ahead of an install is sent while
  // the lookup itself replays
  a_flush_replays :
  assert property (t6_flush |-> fe_valid && dec_valid && (dec_kind == `GK_DEC_REPLAY));
  a_dispatch_needs_lookup :
  assert property (nr_valid || (fe_valid && !t6_maint) |-> dec_valid);
  a_install_granted :
  assert property (install |-> cap_req_valid && cap_grant);

  // ==========================================================================
  // Victims and forwarding
  // ==========================================================================
  // An install never takes a busy way or one chosen from a stale view
  a_victim_not_busy :
  assert property (install |-> !victim_busy);

  // Nor a way whose main-array fill had not been issued at its search
  logic [WAYS-1:0] t5_wait_ways;
  always_ff @(posedge clk) t5_wait_ways <= wait_ways;

  a_victim_not_waiting :
  assert property (install |-> !t5_wait_ways[victim_way]);

  // The row written at T6 is the forwarded row with at most the action way
  // changed, and the set poison flag changed only by a poison clear
  logic [DROW_W-1:0] way_field;
  always_comb begin
    way_field = '0;
    way_field[t5_way*WAY_BITS+:WAY_BITS] = {WAY_BITS{1'b1}};
  end

  a_row_from_forwarded :
  assert property (
      t5_valid |-> ((t5_row_next ^ t5_row) & ~way_field & {1'b0, {(DROW_W - 1) {1'b1}}}) == '0);
  // A fix-up poisons one subsector of the way it names, as a maintenance
  // visit changes its way, with no change of the sector held there
  a_way_change_flagged :
  assert property (
      t5_valid && !t5_way_change && !t5_maint |->
      ((t5_row_next ^ t5_row) & {1'b0, {(DROW_W - 1) {1'b1}}}) == '0);
  a_flag_by_clear_only :
  assert property (t5_valid && !t5_internal |-> t5_row_next[DROW_W-1] == t5_row[DROW_W-1]);

  // A younger lookup of the set that applies the patch of the row written by
  // T6 holds exactly that row, unless its own read showed a lost word
  logic [DROW_W-1:0] t6_row_check;
  always_ff @(posedge clk) t6_row_check <= t5_row_next;

  a_patch_exact_t3 :
  assert property (t6_row_write && t3_snoop && !t3_lost |-> t3_patched == t6_row_check);
  a_patch_exact_t4 :
  assert property (t6_row_write && t4_snoop && !t4_lost |-> t4_patched == t6_row_check);
  a_patch_exact_t5 :
  assert property (t6_row_write && t5_snoop && !t5_lost |-> t5_row == t6_row_check);

  // ==========================================================================
  // Victim lock
  // ==========================================================================
  // While a miss holds the lock, no other lookup places into the locked
  // way, dispatches on it or streams from it
  a_lock_exclusive :
  assert property (
      t5_valid && !t5_internal && t5_touch && lock_valid && (t5_set_row == lock_row) &&
      (t5_way == lock_way) |-> t5_is_holder);

  // No lookup decided under the lock dispatches a main-array fill on the
  // locked way but the holder, so a locked way gains no unissued fill
  logic             t5_lock_valid;
  logic [ROW_W-1:0] t5_lock_row;
  logic [WAY_W-1:0] t5_lock_way;
  logic             t5_was_holder;
  always_ff @(posedge clk) begin
    t5_lock_valid <= lock_valid;
    t5_lock_row   <= lock_row;
    t5_lock_way   <= lock_way;
    t5_was_holder <= t5_valid && !t5_internal && t5_is_holder;
  end

  a_lock_no_new_fill :
  assert property (
      fe_valid && (fe_op inside {`GK_FE_READ_FILL, `GK_FE_WRITE_FILL}) && t5_lock_valid &&
      (fe_ssaddr[`GK_SUB_W+`GK_BANK_W+:ROW_W] == t5_lock_row) && (fe_way == t5_lock_way) |->
      t5_was_holder);

  // A miss that waits always leaves a lock behind it
  a_wait_leaves_lock :
  assert property (t5_valid && !t5_internal && t5_waits |=> lock_valid);

  // Only the holder's own decision ends the lock or moves it to another way
  logic [ENTRY_W+ROW_W+WAY_W-1:0] lock_state;
  logic                           lock_decided;
  assign lock_state   = {lock_entry, lock_row, lock_way};
  assign lock_decided = t5_valid && !t5_internal && t5_is_holder;

  a_lock_held_until_decided :
  assert property (lock_valid && !lock_decided |=> lock_valid && $stable(lock_state));

  // ==========================================================================
  // Waiters and the wait bound
  // ==========================================================================
  // Waiters are kept here from the T5 decisions alone. The turn and wait
  // limits use B from +GK_WAIT_BUSY (default 65,536 cycles) and every tracker
  // entry for N. Turns with a maintenance or fix-up lookup, a tag error, or
  // a holder replay for capacity, credit, NT flush or ECC are outside the
  // specification's conditions and are counted in excused_turns instead.
  localparam int ENTRIES = 1 << ENTRY_W;

  int                   wait_busy;
  longint               turn_limit;
  longint               cycle;
  logic                 waiter        [ENTRIES];
  longint               wait_start    [ENTRIES];
  int                   turns_seen    [ENTRIES];
  logic                 wait_excused  [ENTRIES];
  longint               turn_start;
  logic                 turn_excused;
  int                   excused_turns;
  logic   [ENTRY_W-1:0] expected_next;
  logic                 expected_any;

  initial begin
    wait_busy = 65536;
    void'($value$plusargs("GK_WAIT_BUSY=%d", wait_busy));
    turn_limit = 2 * (longint'(wait_busy) + 64 + 8 * ENTRIES);
  end

  logic t5_port;
  logic join_now;
  logic leave_now;
  logic release_now;
  logic excuse_now;
  assign t5_port = t5_valid && !t5_internal;
  assign join_now = t5_port && t5_waits && lock_valid && !t5_is_holder;
  assign leave_now = t5_port && !t5_keeps;
  assign release_now = lock_decided && !t5_keeps;
  assign excuse_now  = (t5_valid && t5_internal) || (t5_valid && t5_errors) ||
      (lock_decided && t5_keeps && !t5_waits);

  // Next waiter after the holder in rotating entry order
  always_comb begin
    expected_any  = 1'b0;
    expected_next = '0;
    for (int step = 1; step <= ENTRIES; step++) begin
      int candidate;
      candidate = (int'(lock_entry) + step) % ENTRIES;
      if (!expected_any && waiter[candidate]) begin
        expected_any  = 1'b1;
        expected_next = candidate[ENTRY_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle         <= 0;
      turn_start    <= 0;
      turn_excused  <= 1'b0;
      excused_turns <= 0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        waiter[entry]       <= 1'b0;
        turns_seen[entry]   <= 0;
        wait_excused[entry] <= 1'b0;
      end
    end else begin
      cycle <= cycle + 1;

      // First wait of a miss, as waiter or as the holder of a free lock
      if (join_now && !waiter[t5_entry]) begin
        waiter[t5_entry]       <= 1'b1;
        wait_start[t5_entry]   <= cycle;
        turns_seen[t5_entry]   <= 0;
        wait_excused[t5_entry] <= turn_excused || excuse_now;
      end
      if (t5_port && t5_waits && !lock_valid) begin
        turn_start   <= cycle;
        turn_excused <= excuse_now;
      end else if (excuse_now) begin
        turn_excused <= 1'b1;
      end

      // Handed on or freed by the holder's last decision
      if (release_now) begin
        if (turn_excused || excuse_now) excused_turns <= excused_turns + 1;
        turn_start   <= cycle;
        turn_excused <= 1'b0;
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (waiter[entry]) begin
            turns_seen[entry] <= turns_seen[entry] + 1;
            if (turn_excused || excuse_now) wait_excused[entry] <= 1'b1;
          end
        end
        if (expected_any) waiter[expected_next] <= 1'b0;
      end
      if (leave_now && !lock_decided) waiter[t5_entry] <= 1'b0;
    end
  end

  // The lock passes to the next waiter in rotating order, and is free only
  // when nobody waits
  a_handoff_order :
  assert property (release_now |=> lock_valid == $past(
      expected_any
  ) && (!lock_valid || (lock_entry == $past(
      expected_next
  ))));

  a_waiter_has_holder :
  assert property (expected_any |-> lock_valid);

  // Every turn ends within its limit
  a_turn_bound :
  assert property (lock_valid && !turn_excused |-> cycle - turn_start <= turn_limit);

  // A waiter holds the lock after the turns of the other waiters, one each,
  // and its wait is checked at every turn change and when it leaves
  always_ff @(posedge clk) begin
    if (rst_n && release_now) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (waiter[entry] && !wait_excused[entry] && !turn_excused && !excuse_now)
          a_wait_bound :
          assert (cycle - wait_start[entry] <= (longint'(turns_seen[entry]) + 1) * turn_limit)
          else
            $error(
                "entry %0d waited %0d cycles over %0d turns, limit %0d per turn",
                entry,
                cycle - wait_start[entry],
                turns_seen[entry] + 1,
                turn_limit
            );
      end
    end
  end

  // ==========================================================================
  // One turn per entry while a miss waits
  // ==========================================================================
  // Kept from the T5 decisions and the lock alone, apart from the hand-off
  // model above. A miss waits from its first waiting decision until a
  // decision that does not keep it. The rotating order lets every other
  // tracker entry hold the lock at most once in that time, however many new
  // misses wait behind it, so a second turn of one entry is an error.
  logic               in_wait       [ENTRIES];
  logic [ENTRIES-1:0] turns_of      [ENTRIES];
  int                 turns_before  [ENTRIES];
  logic               lock_valid_q;
  logic               release_q;
  logic               turn_begins;
  int                 waits_checked;
  int                 most_turns;

  assign turn_begins = lock_valid && (!lock_valid_q || release_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_valid_q  <= 1'b0;
      release_q     <= 1'b0;
      waits_checked <= 0;
      most_turns    <= 0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        in_wait[entry]      <= 1'b0;
        turns_of[entry]     <= '0;
        turns_before[entry] <= 0;
      end
    end else begin
      lock_valid_q <= lock_valid;
      release_q    <= release_now;

      // New turn, checked against every miss that waits
      if (turn_begins) begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (in_wait[entry] && (entry != int'(lock_entry))) begin
            a_one_turn_per_entry :
            assert (!turns_of[entry][lock_entry])
            else
              $error(
                  "entry %0d holds the victim lock a second time while entry %0d waits",
                  lock_entry,
                  entry
              );
            turns_of[entry][lock_entry] <= 1'b1;
            turns_before[entry]         <= turns_before[entry] + 1;
          end
        end
      end

      // First wait, counting the turn already running
      if (t5_port && t5_waits && !in_wait[t5_entry]) begin
        in_wait[t5_entry]      <= 1'b1;
        turns_of[t5_entry]     <= '0;
        turns_before[t5_entry] <= 0;
        if (lock_valid && (lock_entry != t5_entry)) begin
          turns_of[t5_entry][lock_entry] <= 1'b1;
          turns_before[t5_entry]         <= 1;
        end
      end else if (leave_now && in_wait[t5_entry]) begin
        in_wait[t5_entry] <= 1'b0;
        waits_checked     <= waits_checked + 1;
        if (turns_before[t5_entry] > most_turns) most_turns <= turns_before[t5_entry];
      end
    end
  end

  final begin
    if (waits_checked != 0)
      $display(
          "%m: %0d waiting misses checked for one turn per entry, at most %0d turns before one",
          waits_checked,
          most_turns
      );
  end

  // ==========================================================================
  // Row queue and error reports
  // ==========================================================================
  a_queue_room :
  assert property (queue_push |-> queue_room);
  a_err_drain_free :
  assert property (err_load |-> !err_busy);

  // ==========================================================================
  // Drop announcements
  // ==========================================================================
  // A drop lands one cycle after its announcement, or for an ECC drop while
  // the announcement of any partition has been held since the cycle before
  logic                  notice_reg;
  logic [`GK_PART_W-1:0] notice_part_reg;
  logic                  notice_any_reg;
  always_ff @(posedge clk) begin
    notice_reg      <= notice_valid;
    notice_part_reg <= notice_part;
    notice_any_reg  <= notice_any;
  end

  a_drop_announced :
  assert property (drop_valid |-> (notice_reg && (notice_part_reg == drop_part)) ||
                   (notice_any && notice_any_reg));
  a_announce_alone :
  assert property (!(notice_valid && cap_asked));

endmodule

bind gk_tag_bank gk_tag_bank_chk #(
    .WAYS    (WAYS),
    .WAY_W   (WAY_W),
    .ENTRY_W (ENTRY_W),
    .WAY_BITS(WAY_BITS),
    .DROW_W  (DROW_W),
    .ROW_W   (ROW_W)
) u_tag_bank_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_busy    (init_busy),
    .lk_valid     (lk_valid),
    .lk_ready     (lk_ready),
    .lk_entry     (lk_entry),
    .lk_op        (lk_op),
    .dec_valid    (dec_valid),
    .dec_entry    (dec_entry),
    .dec_kind     (dec_kind),
    .nr_valid     (nr_valid),
    .fe_valid     (fe_valid),
    .fe_op        (fe_op),
    .fe_ssaddr    (fe_ssaddr),
    .fe_way       (fe_way),
    .cap_req_valid(u_resolve.decide_cap_want),
    .cap_grant    (u_resolve.cap_use),
    .nr_credits   (u_resolve.nr_credits_reg),
    .fe_credits   (u_resolve.fe_credits_reg),
    .spend_nr     (u_resolve.decide_stream),
    .spend_fe     (u_resolve.decide_dispatch),
    .wait_credits (u_resolve.wait_credits_reg),
    .spend_wait   (u_resolve.decide_dispatch && u_resolve.decide_waits),
    .fe_wait      (fe_wait),
    .fe_wb_valid  (fe_wb_valid),
    .install      (u_resolve.decide_cap_want && u_resolve.cap_use),
    .victim_busy  (u_resolve.t5_victim_busy_reg || u_resolve.t5_view_stale_reg),
    .wait_ways    (fsrch_wait_ways),
    .victim_way   (u_compare.t5_victim_way_reg),
    .t5_valid     (t5_valid_reg),
    .t5_internal  (t5_info_reg[I_INTERNAL]),
    .t5_row       (u_resolve.t5_set_row),
    .t5_row_next  (u_resolve.decide_row),
    .t5_way       (u_resolve.decide_way),
    .t5_way_change(u_resolve.decide_way_change),
    .t5_maint     (u_resolve.decide_maint || u_resolve.u_decide.fixup),
    .t6_maint     (t6_valid_reg && u_resolve.t6_maint_reg),
    .t6_flush     (t6_valid_reg && u_resolve.t6_flush_reg),
    .t6_row_write (t6_valid_reg && t6_row_write_reg),
    .t3_snoop     (u_compare.t3_valid && u_compare.t3_snoop),
    .t3_patched   (u_compare.t3_set_row),
    .t3_lost      (u_compare.t3_lost),
    .t4_snoop     (u_compare.t4_valid_reg && u_compare.t4_snoop),
    .t4_patched   (u_compare.t4_set_row),
    .t4_lost      (u_compare.t4_lost),
    .t5_snoop     (t5_valid_reg && u_resolve.t5_snoop),
    .t5_lost      (u_resolve.t5_snoop_lost),
    .t5_is_holder (u_resolve.t5_holder),
    .t5_set_row   (t5_info_reg[I_ROW+:ROW_W]),
    .t5_entry     (t5_info_reg[I_ENTRY+:ENTRY_W]),
    .t5_touch     (u_resolve.u_decide.touch),
    .t5_waits     (u_resolve.t5_waits),
    .t5_keeps     (u_resolve.t5_keeps),
    .t5_errors    (u_resolve.t5_has_errors),
    .lock_valid   (u_resolve.lock_valid_reg),
    .lock_row     (u_resolve.lock_row_reg),
    .lock_way     (u_resolve.lock_way_reg),
    .lock_entry   (u_resolve.lock_entry_reg),
    .queue_push   (u_front.push_valid),
    .queue_room   (u_front.u_queue.match_found || u_front.u_queue.free_found),
    .err_load     (t6_valid_reg && t6_err_load_reg),
    .err_busy     (err_busy),
    .cap_asked    (cap_req_valid),
    .drop_valid   (cap_drop_valid),
    .drop_part    (cap_drop_part),
    .notice_valid (cap_announce_valid),
    .notice_part  (cap_announce_part),
    .notice_any   (cap_announce_any)
);
