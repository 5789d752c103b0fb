// ============================================================================
// gk_test_nt_lost_hint.sv : NT displacements from several banks in a row
// ============================================================================
// Every port fills the NT buffer at once, from a different bank, so the
// oldest entries are displaced in consecutive cycles and each displacement
// writes its sector's hint back to temporal. Misses that follow each fill
// keep the banks of the displaced entries reading and writing hints. The next miss of each displaced
// sector must then install it in the main array. A lost hint write would
// leave the hint non-temporal and send that miss to the NT buffer instead,
// which the near-memory check of the exact model catches.
class gk_test_nt_lost_hint extends gk_test;

  int          first_set     = 1700;
  int          rounds        = 4;
  int          entries       = 16;
  int          last_tag      = 99;
  int          load_set      = 1800;
  int          load          = 8;
  int          next_load_tag = 1;
  bit [47:0]   buffered       [$];
  bit [255:0]  expected_data  [longint];
  int unsigned expected_lanes [longint];

  function bit [47:0] entry_addr(int bank, int tag);
    return env.addr(first_set + bank, tag, 0, 0);
  endfunction

  // The model performs the requests one after another, and the expected
  // data is kept for the design's concurrent run
  function void predict(gk_axi_txn txn, int kind);
    int          handle;
    int          poison;
    bit [255:0]  data;
    int unsigned lanes;
    handle = gk_model_pkg::gk_model_begin(txn.port, int'(txn.part), int'(txn.id), 0,
                                          longint'(txn.addr), int'(txn.len), int'(txn.size),
                                          int'(txn.burst));
    if (handle < 0 || gk_model_pkg::gk_model_exec(handle) < 0) begin
      gk_tb::error($sformatf("model %s: %s", txn.sprint(), gk_model_pkg::gk_model_error()));
      return;
    end
    expect_kind($sformatf("set-up of %s", txn.sprint()), kind);
    void'(gk_model_pkg::gk_model_rexpect(handle, 0, data, lanes, poison));
    env.collect_far_ops();
    void'(gk_model_pkg::gk_model_done(handle));
    expected_data[txn.serial]  = data;
    expected_lanes[txn.serial] = lanes;
  endfunction

  // A partition 2 sector of the load set that the model gives a temporal
  // hint, so its miss installs it and evicts a victim
  function bit [47:0] load_sector(int bank);
    bit [47:0] sector;
    do begin
      sector = env.addr(load_set + bank, next_load_tag, 0, 0);
      next_load_tag++;
    end while (gk_model_pkg::gk_model_hint(longint'(sector), 2) != 0);
    return sector;
  endfunction

  // Each port fills the NT buffer and then misses in the bank of one of the
  // entries that the fills displace, so that bank reads and writes hints
  // while the displacement hints are written
  task automatic displace_round(int round, int skew);
    gk_axi_txn requests [4][$];
    int        rd_mark = env.far.rd_log.size();
    for (int port = 0; port < env.num_sp; port++) begin
      gk_axi_txn fill = env.make_read(port, 1, entry_addr((port + 1) % 4, 20 + round), 0, 5, 1, 5);
      int        bank = int'(buffered[port] >> 12) % 4;
      predict(fill, gk_model_pkg::GK_KIND_NT_FILL);
      requests[port].push_back(fill);
      for (int index = 0; index < load; index++) begin
        gk_axi_txn miss = env.make_read(port, 2, load_sector(bank), 0, 5, 1, 6);
        predict(miss, gk_model_pkg::GK_KIND_SECTOR_MISS);
        requests[port].push_back(miss);
      end
    end
    env.sb.enabled = 1'b0;
    fork
      begin
        for (int port = 0; port < env.num_sp; port++) begin
          automatic int p = port;
          fork
            begin
              env.wait_cycles(skew * p);
              foreach (requests[p][index]) env.master[p].send(requests[p][index]);
              foreach (requests[p][index]) env.master[p].wait_txn(requests[p][index]);
            end
          join_none
        end
        wait fork;
      end
    join
    env.sb.enabled = 1'b1;
    env.check_far_reads(rd_mark, $sformatf("displacement round %0d", round));
    for (int port = 0; port < env.num_sp; port++)
      foreach (requests[port][index]) begin
        gk_axi_txn   txn   = requests[port][index];
        bit [255:0]  data  = expected_data[txn.serial];
        int unsigned lanes = expected_lanes[txn.serial];
        for (int lane = 0; lane < 32; lane++)
          if (lanes[lane] && txn.rdata[0][lane*8+:8] != data[lane*8+:8]) begin
            gk_tb::error($sformatf("%s: byte %0d is %02h, model %02h", txn.sprint(), lane,
                                   txn.rdata[0][lane*8+:8], data[lane*8+:8]));
            break;
          end
      end
    env.wait_near_writes();

    // Each displaced sector's next miss goes to the main array
    for (int index = 0; index < env.num_sp; index++) begin
      bit [47:0] sector = buffered.pop_front();
      if (gk_model_pkg::gk_model_nt_lookup(longint'(sector)) >= 0 ||
          gk_model_pkg::gk_model_hint(longint'(sector), 1) != 0)
        gk_tb::error($sformatf("set-up: %012h should have left the NT buffer with a temporal hint",
                               sector));
      env.read(index % env.num_sp, 1, sector | 48'h200, 0, 5);
      expect_kind($sformatf("miss of %012h after its displacement", sector),
                  gk_model_pkg::GK_KIND_SECTOR_MISS);
    end
  endtask

  virtual task run();
    bring_up();
    env.exact_mode();
    env.quiet();
    foreach (env.master[port]) env.master[port].max_outstanding = 4;
    part_config(1, 0, capacity(), 1);
    env.commit();

    // Load sets full of partition 2's sectors, one per bank
    for (int bank = 0; bank < 4; bank++)
      for (int way = 0; way < env.ways; way++) env.read(0, 2, load_sector(bank), 0, 5);

    // Non-temporal hints: each sector leaves the one way unreused
    for (int bank = 0; bank < 4; bank++) begin
      for (int tag = 1; tag <= entries; tag++) env.read(0, 1, entry_addr(bank, tag), 0, 5);
      for (int round = 0; round < rounds; round++)
        env.read(0, 1, entry_addr(bank, 20 + round), 0, 5);
      env.read(0, 1, entry_addr(bank, last_tag), 0, 5);
    end

    // Sixty-four NT entries, oldest first, every other one dirty
    for (int tag = 1; tag <= entries; tag++)
      for (int bank = 0; bank < 4; bank++) begin
        if (tag % 2 == 0) env.write(bank % env.num_sp, 1, entry_addr(bank, tag), 7, 5);
        else env.read(bank % env.num_sp, 1, entry_addr(bank, tag), 0, 5);
        expect_kind("NT fill", gk_model_pkg::GK_KIND_NT_FILL);
        buffered.push_back(entry_addr(bank, tag));
      end

    for (int round = 0; round < rounds; round++) displace_round(round, round % 3);
    env.clean_and_check_image();
  endtask

endclass
