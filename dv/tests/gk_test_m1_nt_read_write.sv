// ============================================================================
// gk_test_m1_nt_read_write.sv : NT read hit, then a full write of the slot
// ============================================================================
// Counterexample M1 of the message model. X.0 is held dirty in the NT buffer.
// Port 0 reads X.0 and port 1 writes all of X.0 one cycle later. The read is
// decided first and must return the data held before the write.
class gk_test_m1_nt_read_write extends gk_test;

  int set = 1420;

  virtual task run();
    bit [47:0] x;
    bit [47:0] y;
    gk_axi_txn first;
    gk_axi_txn read;
    gk_axi_txn write;
    int        wrong = 0;
    bring_up();
    env.exact_mode();
    env.quiet();
    part_config(1, 0, capacity(), 1);
    env.commit();
    x = env.addr(set, 1, 0, 0);
    y = env.addr(set, 2, 0, 0);

    // X leaves the main array unreused, so its next miss fills the NT buffer
    env.read(0, 1, x, 7, 5);
    env.read(0, 1, y, 7, 5);
    first = env.make_write(0, 1, x, 7, 5, 1, 0, 1'b1);
    env.run_txn(first);
    expect_kind("full write of X.0", gk_model_pkg::GK_KIND_NT_FILL);
    env.read(0, 1, x | 48'h40, 0, 5);
    expect_kind("read of X.0", gk_model_pkg::GK_KIND_NT_HIT);

    // Read and full write of X.0 in consecutive cycles from two ports
    env.sb.exact = 1'b0;
    foreach (env.master[port]) env.master[port].max_outstanding = 4;
    read  = env.make_read(0, 1, x, 7, 5, 1, 1);
    write = env.make_write(1 % env.num_sp, 1, x, 7, 5, 1, 2, 1'b1);
    fork
      env.master[0].send(read);
      begin
        env.wait_cycles(1);
        env.master[1 % env.num_sp].send(write);
      end
    join
    env.master[0].wait_txn(read);
    env.master[1 % env.num_sp].wait_txn(write);

    for (int beat = 0; beat < read.beats(); beat++)
      if (read.rdata[beat] != first.wdata[beat]) wrong++;
    if (wrong != 0) gk_tb::error($sformatf("the read of X.0 returned %0d beats not held before the write", wrong));
    else gk_tb::info("the read of X.0 returned the data held before the write");

    env.read(0, 1, x, 7, 5);
    env.wait_idle();
    env.clean_and_check_image();
  endtask

endclass
