// ============================================================================
// gk_test_nt_refill_displace.sv : dirty NT entry displaced as its sector refills
// ============================================================================
// Dirty X.1 and X.0 sit in the NT buffer, the oldest entries. Displacing X.1
// turns the hint of X temporal. A read of X.2 then installs X in the main
// array while a fill from another port displaces the dirty X.0, and X.0 is
// read back at once. The refill of X.0 must wait for its write-back, and far
// memory is checked after a full clean.
class gk_test_nt_refill_displace extends gk_test;

  int set = 1430;

  virtual task run();
    bit [47:0] x;
    gk_axi_txn install;
    gk_axi_txn displace;
    gk_axi_txn readback;
    bring_up();
    env.exact_mode();
    env.quiet();
    part_config(1, 0, capacity(), 1);
    env.commit();
    x = env.addr(set, 1, 0, 0);

    // NT hints for X and for tags 10 to 75, each evicted unreused in turn
    env.read(0, 1, x, 7, 5);
    for (int tag = 10; tag <= 76; tag++) env.read(0, 1, env.addr(set, tag, 0, 0), 0, 5);

    // X.1 and X.0 dirty in the NT buffer, then 62 entries on top of them
    env.write(0, 1, env.addr(set, 1, 1, 0), 7, 5, 1, 0, 1'b1);
    expect_kind("write of X.1", gk_model_pkg::GK_KIND_NT_FILL);
    env.write(0, 1, x | 48'h20, 1, 5, 1, 0, 1'b0);
    expect_kind("partial write of X.0", gk_model_pkg::GK_KIND_NT_FILL);
    for (int tag = 10; tag < 72; tag++) env.read(0, 1, env.addr(set, tag, 0, 0), 0, 5);

    // The next fill displaces X.1, and the hint of X returns to temporal
    env.read(0, 1, env.addr(set, 72, 0, 0), 0, 5);
    expect_kind("fill displacing X.1", gk_model_pkg::GK_KIND_NT_FILL);
    if (gk_model_pkg::gk_model_lookup_field(0, gk_model_pkg::GK_LF_NT_VICTIM_ADDR) !=
        longint'(env.addr(set, 1, 1, 0)))
      gk_tb::error("set-up: the fill should displace X.1");
    if (gk_model_pkg::gk_model_hint(longint'(x), 1) != 0)
      gk_tb::error("set-up: the hint of X should be temporal again");

    // X installed from port 0 while port 1 displaces X.0, then X.0 read back
    env.sb.exact = 1'b0;
    foreach (env.master[port]) env.master[port].max_outstanding = 4;
    install  = env.make_read(0, 1, env.addr(set, 1, 2, 0), 7, 5, 1, 1);
    displace = env.make_read(1 % env.num_sp, 1, env.addr(set, 73, 0, 0), 0, 5, 1, 2);
    readback = env.make_read(0, 1, x, 7, 5, 1, 3);
    fork
      env.master[0].send(install);
      env.master[1 % env.num_sp].send(displace);
      begin
        env.wait_cycles(2);
        env.master[0].send(readback);
      end
    join
    env.master[0].wait_txn(readback);
    env.master[1 % env.num_sp].wait_txn(displace);
    env.master[0].wait_txn(install);

    // X.0 again after the refill, and a write to it in the main array
    env.read(1 % env.num_sp, 1, x, 7, 5);
    env.write(0, 1, x | 48'h40, 0, 5);
    env.read(1 % env.num_sp, 1, x, 7, 5);
    env.wait_idle();
    env.clean_and_check_image();
  endtask

endclass
