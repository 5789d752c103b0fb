// ============================================================================
// gk_test_ce_approval.sv : capacity approvals beside a corrected tag error
// ============================================================================
// Only an uncorrectable tag error holds capacity approvals, so a take from
// another partition is approved at its first pass while a corrected error
// of another bank is being logged. The hold cannot be seen at the ports
// directly, so every case is run twice on sets with the same history, once
// with a corrected error in the row that a read of bank 0 looks up and
// once without, and partition B's miss in bank 1, which must take a way of
// partition A, must issue its far read the same number of cycles after its
// AR handshake in both. A refused take would replay and issue later. The
// memories answer after fixed latencies and never stall, so nothing else
// differs between the two runs of a case.
class gk_test_ce_approval extends gk_test;

  localparam int PART_A   = 1;
  localparam int PART_B   = 2;
  localparam int BASE_SET = 600;
  localparam int OFFSETS  = 6;

  int        corrected;
  int        next_tag = 1;
  int        used     [int];
  bit [47:0] resident;

  // A sector whose hint entry no other sector of the test uses, so that
  // no evicted sector's non-temporal hint sends it to the NT buffer
  function bit [47:0] fresh(int set, int part, int sub);
    bit [47:0] addr;
    int        hint;
    do begin
      addr = env.addr(set, next_tag, sub, 0);
      hint = gk_model_pkg::gk_model_hint_index(longint'(addr), part);
      next_tag++;
    end while (used.exists(hint));
    used[hint] = 1;
    return addr;
  endfunction

  virtual function void configure();
    env.quiet();
    env.near.latency    = 40;
    env.near.wr_latency = 40;
    env.far.latency     = 100;
    env.far.wr_latency  = 100;
  endfunction

  // Set S1 of bank 0 and set S2 of bank 1 for one run
  function int first_set(int run);
    return BASE_SET + 8 * run;
  endfunction

  // A sector in S1 and every way of S2 held by A, all clean
  task automatic prepare(int run);
    resident = fresh(first_set(run), PART_A, 3);
    env.read(0, PART_A, resident);
    for (int way = 0; way < env.ways; way++)
      env.read(way % env.num_sp, PART_A, fresh(first_set(run) + 1, PART_A, way % 16));
    env.wait_idle();
    env.wait_far_quiet();
    env.wait_cycles(500);
  endtask

  // Cycles from B's AR handshake to the far AR of its fill
  task automatic race(int run, int offset, bit with_error, output longint delay);
    gk_axi_txn hit;
    gk_axi_txn take;
    int        rd_mark = env.far.rd_log.size();
    bit [31:0] count;
    prepare(run);
    if (with_error) begin
      env.tag_flip(first_set(run), env.data_bit(0, WORD_IDENTITY));
      corrected++;
    end

    hit  = env.make_read(0, PART_A, resident, 0, 5, 1, 0);
    take = env.make_read(1, PART_B, fresh(first_set(run) + 1, PART_B, 5), 0, 5, 1, 1);
    env.master[0].send(hit);
    env.wait_cycles(offset);
    env.master[1].send(take);
    env.master[0].wait_txn(hit);
    env.master[1].wait_txn(take);
    env.wait_far_quiet();

    delay = -1;
    for (int index = rd_mark; index < env.far.rd_log.size(); index++)
      if (env.far.rd_log[index].addr[47:8] == take.addr[47:8])
        delay = env.far.rd_log[index].t_accept - take.t_addr;
    if (delay < 0)
      gk_tb::error($sformatf("run %0d: no far read for B's miss %s", run, take.sprint()));
    env.apb.read(gk_reg_map::REG_ERR_CE_COUNT, count);
    if (int'(count) != corrected)
      gk_tb::error($sformatf("run %0d: ERR_CE_COUNT %0d, %0d corrected errors injected", run, count,
                             corrected));
  endtask

  virtual task run();
    int differ = 0;
    bring_up();
    part_config(PART_A, 0, capacity(), all_ways());
    part_config(PART_B, 0, capacity(), all_ways());
    env.commit();

    // B's AR goes out 0 to 5 cycles after the read that finds the error
    for (int offset = 0; offset < OFFSETS; offset++) begin
      longint clean_delay;
      longint error_delay;
      race(2 * offset, offset, 1'b0, clean_delay);
      race(2 * offset + 1, offset, 1'b1, error_delay);
      gk_tb::info($sformatf("offset %0d: far read %0d cycles after B's AR without the error, %0d with it",
                            offset, clean_delay, error_delay));
      if (error_delay != clean_delay) begin
        differ++;
        gk_tb::error($sformatf("offset %0d: B's far read came %0d cycles after its AR beside a corrected error, %0d without",
                               offset, error_delay, clean_delay));
      end
    end
    $display("GK_FIGURE %-38s %8d of %0d", "takes delayed by a corrected error", differ, OFFSETS);
    env.clean_and_check_image();
  endtask

endclass
