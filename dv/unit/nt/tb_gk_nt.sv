// ============================================================================
// tb_gk_nt.sv : NT buffer unit testbench with its own reference model
// ============================================================================
`include "gk_defs.vh"
`timescale 1ns / 1ps

module tb_gk_nt;

  localparam int NUM_SP = `GK_NUM_SP;
  localparam int BANKS = `GK_BANKS;
  localparam int ENTRY_W = `GK_TRK_W;
  localparam int ENTRIES = `GK_NT_ENTRIES;
  localparam int SLOT_W = `GK_NT_W;
  localparam int SSADDR_W = `GK_SSADDR_W;
  localparam int BUF_W = `GK_FILL_BUF_W;
  localparam int TAG_W = `GK_PORT_TAG_W;

  // ==========================================================================
  // Design
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [BANKS*SSADDR_W-1:0] probe_ssaddr;
  logic [BANKS-1:0] probe_match;
  logic [BANKS*SLOT_W-1:0] probe_slot;
  logic [ENTRIES-1:0] state_valid, state_busy, state_changed;
  logic [BANKS-1:0] t5_match;
  logic [BANKS*SLOT_W-1:0] t5_slot;
  logic [BANKS*ENTRY_W-1:0] t5_entry;
  logic [BANKS-1:0] take_valid, take_write, take_full;
  logic [BANKS-1:0] fill_req;
  logic [BANKS*SSADDR_W-1:0] fill_ssaddr;
  logic [BANKS*4-1:0] fill_part;
  logic [BANKS-1:0] fill_write;
  logic [BANKS-1:0] fill_grant;
  logic [SLOT_W-1:0] grant_slot;
  logic grant_wb;
  logic [SSADDR_W-1:0] grant_wb_ssaddr;
  logic grant_wb_poison;
  logic hint_valid;
  logic [`GK_SECTOR_W-1:0] hint_sector;
  logic [3:0] hint_part;
  logic [BANKS-1:0] hint_ready;
  logic [SLOT_W-1:0] maint_slot;
  logic [(BANKS-1)*SLOT_W-1:0] other_slot;
  logic maint_valid;
  logic [SSADDR_W-1:0] maint_ssaddr;
  logic [3:0] maint_part;
  logic maint_dirty, maint_poison, maint_busy;
  logic maint_visit, maint_take, maint_clean, maint_inval;
  // Only bank 0 visits entries here
  logic [BANKS-1:0] view_valid, view_dirty, view_poison, view_busy;
  logic [BANKS*SSADDR_W-1:0] view_ssaddr;
  logic [BANKS*4-1:0] view_part;
  logic [BANKS-1:0] probe_sector_match;
  logic [BANKS*SLOT_W-1:0] probe_sector_slot;
  assign maint_valid  = view_valid[0];
  assign maint_dirty  = view_dirty[0];
  assign maint_poison = view_poison[0];
  assign maint_busy   = view_busy[0];
  assign maint_ssaddr = view_ssaddr[0+:SSADDR_W];
  assign maint_part   = view_part[0+:4];
  logic wc_valid, wc_ready;
  logic [BUF_W-1:0] wc_buf;
  logic [SLOT_W-1:0] wc_slot;
  logic [1:0] wc_first, wc_last;
  logic wd_valid, wd_ready;
  logic [511:0] wd_data;
  logic [63:0] wd_strb;
  logic wb_valid;
  logic [BUF_W-1:0] wb_buf;
  logic rc_valid, rc_ready;
  logic [BUF_W-1:0] rc_buf;
  logic [SLOT_W-1:0] rc_slot;
  logic ro_valid, ro_ready;
  logic [BUF_W-1:0] ro_buf;
  logic [1:0] ro_beat;
  logic [511:0] ro_data;
  logic hc_valid, hc_ready;
  logic [SLOT_W-1:0] hc_slot;
  logic [1:0] hc_port;
  logic [TAG_W-1:0] hc_tag;
  logic [1:0] hc_first, hc_last;
  logic [ENTRY_W-1:0] hc_entry;
  logic [NUM_SP-1:0] hr_valid, hr_ready;
  logic [NUM_SP*TAG_W-1:0] hr_tag;
  logic [NUM_SP*2-1:0] hr_beat;
  logic [NUM_SP*512-1:0] hr_data;
  logic [NUM_SP-1:0] hr_poison;
  logic [NUM_SP*2-1:0] hr_resp;
  logic fe_done_valid;
  logic [ENTRY_W-1:0] fe_done_entry;
  logic done_valid;
  logic [ENTRY_W-1:0] done_entry;
  logic idle;

  gk_nt_buffer #(
      .NUM_SP (NUM_SP),
      .BANKS  (BANKS),
      .ENTRY_W(ENTRY_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .probe_ssaddr   (probe_ssaddr),
      .probe_match    (probe_match),
      .probe_slot     (probe_slot),
      .state_valid    (state_valid),
      .state_busy     (state_busy),
      .state_changed  (state_changed),
      .t5_match       (t5_match),
      .t5_slot        (t5_slot),
      .t5_entry       (t5_entry),
      .take_valid     (take_valid),
      .take_write     (take_write),
      .take_full      (take_full),
      .fill_req       (fill_req),
      .fill_ssaddr    (fill_ssaddr),
      .fill_part      (fill_part),
      .fill_write     (fill_write),
      .fill_grant     (fill_grant),
      .grant_slot     (grant_slot),
      .grant_wb       (grant_wb),
      .grant_wb_ssaddr(grant_wb_ssaddr),
      .grant_wb_poison(grant_wb_poison),
      .hint_valid     (hint_valid),
      .hint_sector    (hint_sector),
      .hint_part      (hint_part),
      .hint_ready     (hint_ready),
      .probe_sector_match(probe_sector_match),
      .probe_sector_slot (probe_sector_slot),
      .maint_slot     ({other_slot, maint_slot}),
      .maint_visit    ({{(BANKS - 1){1'b0}}, maint_visit || maint_take}),
      .maint_valid    (view_valid),
      .maint_ssaddr   (view_ssaddr),
      .maint_part     (view_part),
      .maint_dirty    (view_dirty),
      .maint_poison   (view_poison),
      .maint_busy     (view_busy),
      .maint_take     ({{(BANKS - 1){1'b0}}, maint_take}),
      .maint_clean    ({{(BANKS - 1){1'b0}}, maint_clean}),
      .maint_inval    ({{(BANKS - 1){1'b0}}, maint_inval}),
      .wc_valid       (wc_valid),
      .wc_ready       (wc_ready),
      .wc_buf         (wc_buf),
      .wc_slot        (wc_slot),
      .wc_first       (wc_first),
      .wc_last        (wc_last),
      .wd_valid       (wd_valid),
      .wd_ready       (wd_ready),
      .wd_data        (wd_data),
      .wd_strb        (wd_strb),
      .wb_valid       (wb_valid),
      .wb_buf         (wb_buf),
      .rc_valid       (rc_valid),
      .rc_ready       (rc_ready),
      .rc_buf         (rc_buf),
      .rc_slot        (rc_slot),
      .ro_valid       (ro_valid),
      .ro_ready       (ro_ready),
      .ro_buf         (ro_buf),
      .ro_beat        (ro_beat),
      .ro_data        (ro_data),
      .hc_valid       (hc_valid),
      .hc_ready       (hc_ready),
      .hc_slot        (hc_slot),
      .hc_port        (hc_port),
      .hc_tag         (hc_tag),
      .hc_first       (hc_first),
      .hc_last        (hc_last),
      .hc_entry       (hc_entry),
      .hr_valid       (hr_valid),
      .hr_ready       (hr_ready),
      .hr_tag         (hr_tag),
      .hr_beat        (hr_beat),
      .hr_data        (hr_data),
      .hr_poison      (hr_poison),
      .hr_resp        (hr_resp),
      .fe_done_valid  (fe_done_valid),
      .poison_valid   (1'b0),
      .poison_slot    ('0),
      .fe_done_entry  (fe_done_entry),
      .done_valid     (done_valid),
      .done_entry     (done_entry),
      .idle           (idle)
  );

  // ==========================================================================
  // Hint table slices, one per bank as in the tag banks
  // ==========================================================================
  localparam int HINT_W = `GK_HINT_SLICE_W;
  localparam int HINTS = 1 << HINT_W;

  logic                        hint_clear;
  logic [          HINT_W-1:0] hint_clear_index;
  logic [           BANKS-1:0] update_valid;
  logic [`GK_SECTOR_W-1:0]     update_sector   [BANKS];
  logic [               3:0]   update_part     [BANKS];
  logic [           BANKS-1:0] update_nt;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_hint
    gk_tag_hint u_hint (
        .clk            (clk),
        .rst_n          (rst_n),
        .clear_valid    (hint_clear),
        .clear_index    (hint_clear_index),
        .update_valid   (update_valid[bank]),
        .update_sector  (update_sector[bank][`GK_SECTOR_W-1:2]),
        .update_part    (update_part[bank]),
        .update_nt      (update_nt[bank]),
        .displace_valid (hint_valid && (hint_sector[1:0] == 2'(bank))),
        .displace_sector(hint_sector[`GK_SECTOR_W-1:2]),
        .displace_part  (hint_part),
        .displace_ready (hint_ready[bank]),
        .probe_valid    (1'b0),
        .probe_sector   ('0),
        .probe_part     ('0),
        .probe_nt       (),
        .recheck_sector ('0),
        .recheck_part   ('0),
        .recheck_hit    (),
        .recheck_nt     ()
    );
  end

  // Slice and index of a sector, written from the specification's hash
  function automatic int hint_slot(bit [`GK_SECTOR_W-1:0] sector, bit [3:0] part);
    bit [47:0] pa = {sector, 12'h000};
    bit [9:0] index = pa[23:14] ^ pa[33:24] ^ pa[43:34] ^ {pa[47:44], part, 2'b00};
    return int'(pa[13:12]) * HINTS + int'(index);
  endfunction

  bit expected_hint[BANKS*HINTS];

  function automatic bit table_entry(int slot);
    case (slot / HINTS)
      0: return g_hint[0].u_hint.u_table.g_flop.mem[slot%HINTS];
      1: return g_hint[1].u_hint.u_table.g_flop.mem[slot%HINTS];
      2: return g_hint[2].u_hint.u_table.g_flop.mem[slot%HINTS];
      default: return g_hint[3].u_hint.u_table.g_flop.mem[slot%HINTS];
    endcase
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  typedef struct {
    bit                valid;
    bit [SSADDR_W-1:0] addr;
    bit [3:0]          part;
    bit                dirty;
    bit                poison;
    bit                pin;
    longint            stamp;
    bit [511:0]        data[4];
  } entry_t;

  entry_t model[ENTRIES];
  longint clock_count = 0;
  int errors = 0;
  int fills = 0, hits = 0, displaced = 0, written_back = 0, reads = 0, cleans = 0;
  int seed;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      if (errors <= 10) $display("ERROR [%0t] %s", $time, what);
    end
  endfunction

  // Lowest invalid entry, otherwise the least recently used unpinned one
  function automatic int model_victim();
    int chosen = -1;
    for (int slot = 0; slot < ENTRIES; slot++) if (!model[slot].valid && !model[slot].pin) return slot;
    for (int slot = 0; slot < ENTRIES; slot++)
      if (!model[slot].pin && (chosen < 0 || model[slot].stamp < model[chosen].stamp)) chosen = slot;
    return chosen;
  endfunction

  function automatic int model_find(bit [SSADDR_W-1:0] addr);
    for (int slot = 0; slot < ENTRIES; slot++)
      if (model[slot].valid && model[slot].addr == addr) return slot;
    return -1;
  endfunction

  // A subsector is looked up only in the bank of PA[13:12]
  function automatic int bank_of(bit [SSADDR_W-1:0] addr);
    return int'(addr[5:4]);
  endfunction

  // A walk visit names its entry in set bits [7:2], ssaddr bits [11:6]
  function automatic bit [SSADDR_W-1:0] walk_addr(int slot);
    bit [SSADDR_W-1:0] addr = '0;
    addr[11:6] = SLOT_W'(slot);
    return addr;
  endfunction

  // ==========================================================================
  // Drivers
  // ==========================================================================
  task automatic idle_inputs();
    probe_ssaddr = '0;
    t5_match = '0;
    t5_slot = '0;
    t5_entry = '0;
    take_valid = '0;
    take_write = '0;
    take_full = '0;
    fill_req = '0;
    fill_ssaddr = '0;
    fill_part = '0;
    fill_write = '0;
    maint_slot = '0;
    other_slot = '0;
    maint_visit = 1'b0;
    maint_take = 1'b0;
    maint_clean = 1'b0;
    maint_inval = 1'b0;
    wc_valid = 1'b0;
    wd_valid = 1'b0;
    rc_valid = 1'b0;
    hc_valid = 1'b0;
    ro_ready = 1'b1;
    hr_ready = '1;
    fe_done_valid = 1'b0;
    fe_done_entry = '0;
    hint_clear = 1'b0;
    hint_clear_index = '0;
    update_valid = '0;
    update_nt = '0;
    foreach (update_sector[bank]) update_sector[bank] = '0;
    foreach (update_part[bank]) update_part[bank] = '0;
  endtask

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
    #0.1;
  endtask

  // Whole-slot or strobed write through the store, acknowledged by buffer
  task automatic store_write(int slot, int first, int last, bit full, bit [BUF_W-1:0] buffer);
    bit [511:0] data;
    bit [63:0] strobes;
    wc_valid = 1'b1;
    wc_buf = buffer;
    wc_slot = SLOT_W'(slot);
    wc_first = 2'(first);
    wc_last = 2'(last);
    do @(posedge clk); while (!wc_ready);
    #0.1;
    wc_valid = 1'b0;
    for (int beat = first; beat <= last; beat++) begin
      for (int word = 0; word < 16; word++) data[word*32+:32] = $urandom();
      strobes = full ? '1 : {$urandom(), $urandom()};
      wd_valid = 1'b1;
      wd_data = data;
      wd_strb = strobes;
      do @(posedge clk); while (!wd_ready);
      #0.1;
      for (int lane = 0; lane < 64; lane++)
        if (strobes[lane]) model[slot].data[beat][lane*8+:8] = data[lane*8+:8];
    end
    wd_valid = 1'b0;
    while (!wb_valid) cycles(1);
    check(wb_buf == buffer, $sformatf("write of slot %0d acknowledged for buffer %0d", slot, wb_buf));
    cycles(1);
  endtask

  // Read-out of a slot into buffer 40, compared with the model's data
  task automatic store_read_out(int slot, bit [511:0] expected[4]);
    int beats = 0;
    rc_valid = 1'b1;
    rc_buf = 6'd40;
    rc_slot = SLOT_W'(slot);
    do @(posedge clk); while (!rc_ready);
    #0.1;
    rc_valid = 1'b0;
    while (beats < 4) begin
      if (ro_valid) begin
        check(ro_buf == 6'd40, "read-out buffer");
        check(ro_data == expected[ro_beat], $sformatf("read-out of slot %0d beat %0d", slot, ro_beat));
        beats++;
      end
      cycles(1);
    end
    written_back++;
  endtask

  // Read hit of beats first to last on a port, then its completion
  task automatic store_read_hit(int slot, int port, int first, int last, int entry);
    int beats = 0;
    bit seen_done = 1'b0;
    hc_valid = 1'b1;
    hc_slot = SLOT_W'(slot);
    hc_port = 2'(port);
    hc_tag = 7'(entry);
    hc_first = 2'(first);
    hc_last = 2'(last);
    hc_entry = ENTRY_W'(entry);
    do @(posedge clk); while (!hc_ready);
    #0.1;
    hc_valid = 1'b0;
    for (int wait_count = 0; wait_count < 100 && !seen_done; wait_count++) begin
      if (hr_valid[port]) begin
        automatic int beat = int'(hr_beat[port*2+:2]);
        check(beat == first + beats, $sformatf("read hit beat order, %0d after %0d", beat, beats));
        check(hr_data[port*512+:512] == model[slot].data[beat],
              $sformatf("read hit of slot %0d beat %0d", slot, beat));
        check(hr_poison[port] == model[slot].poison, "read hit poison");
        check(hr_tag[port*TAG_W+:TAG_W] == 7'(entry), "read hit tag");
        beats++;
      end
      if (done_valid) begin
        check(done_entry == ENTRY_W'(entry), "read hit completion entry");
        seen_done = 1'b1;
      end
      cycles(1);
    end
    check(seen_done && beats == last - first + 1, "read hit completed with every beat");
    reads++;
  endtask

  task automatic done(int entry, int slot);
    fe_done_valid = 1'b1;
    fe_done_entry = ENTRY_W'(entry);
    cycles(1);
    fe_done_valid = 1'b0;
    model[slot].pin = 1'b0;
    cycles(2);
  endtask

  // A read fill's tracker entry is done at its far read, and its slot stays
  // pinned until the store has written it
  task automatic entry_done(int entry);
    fe_done_valid = 1'b1;
    fe_done_entry = ENTRY_W'(entry);
    cycles(1);
    fe_done_valid = 1'b0;
    cycles(2);
  endtask

  task automatic fill_written(int slot);
    check(dut.u_tags.u_entries.pin_reg[slot], $sformatf("read fill of slot %0d unpinned before its write", slot));
    store_write(slot, 0, 3, 1'b1, BUF_W'(slot % 40));
    model[slot].pin = 1'b0;
    check(!dut.u_tags.u_entries.pin_reg[slot], $sformatf("read fill of slot %0d pinned after its write", slot));
  endtask

  // ==========================================================================
  // Operations
  // ==========================================================================
  task automatic fill(int bank, bit [SSADDR_W-1:0] addr, bit write, int entry);
    int expected = model_victim();
    int slot;
    bit [511:0] old_data[4];
    bit victim_dirty;
    fill_req[bank] = 1'b1;
    fill_ssaddr[bank*SSADDR_W+:SSADDR_W] = addr;
    fill_part[bank*4+:4] = 4'(addr[3:0]);
    fill_write[bank] = write;
    t5_entry[bank*ENTRY_W+:ENTRY_W] = ENTRY_W'(entry);
    #0.1;
    if (expected < 0) begin
      check(fill_grant == '0, "fill granted with every entry pinned");
      cycles(1);
      fill_req = '0;
      return;
    end
    check(fill_grant == BANKS'(1 << bank), $sformatf("fill of bank %0d not granted", bank));
    slot = int'(grant_slot);
    check(slot == expected, $sformatf("fill took slot %0d, model %0d", slot, expected));
    victim_dirty = model[slot].valid && (model[slot].dirty || model[slot].poison);
    check(grant_wb == victim_dirty, "victim write-back flag");
    if (victim_dirty) check(grant_wb_ssaddr == model[slot].addr, "victim address");
    cycles(1);
    fill_req = '0;
    check(hint_valid == model[slot].valid, "displaced hint");
    if (model[slot].valid) begin
      check(hint_sector == model[slot].addr[SSADDR_W-1:4], "displaced hint sector");
      displaced++;
    end
    old_data = model[slot].data;
    model[slot].pin = 1'b1;
    model[slot].stamp = ++clock_count;

    // A dirty victim keeps its address until its read-out
    if (victim_dirty) begin
      int old_bank = bank_of(model[slot].addr);
      int new_bank = bank_of(addr);
      probe_ssaddr[old_bank*SSADDR_W+:SSADDR_W] = model[slot].addr;
      #0.1;
      check(probe_match[old_bank] && probe_slot[old_bank*SLOT_W+:SLOT_W] == SLOT_W'(slot),
            "leaving entry still matched");
      check(state_busy[slot], "leaving entry busy");
      // The incoming subsector and its sector find the entry as well
      probe_ssaddr = '0;
      probe_ssaddr[new_bank*SSADDR_W+:SSADDR_W] = addr;
      #0.1;
      check(probe_match[new_bank] && probe_slot[new_bank*SLOT_W+:SLOT_W] == SLOT_W'(slot),
            "incoming subsector matched");
      check(probe_sector_match[new_bank], "incoming sector matched");
      probe_ssaddr = '0;
      store_read_out(slot, old_data);
      cycles(1);
    end
    model[slot].valid = 1'b1;
    model[slot].addr = addr;
    model[slot].dirty = write;
    model[slot].poison = 1'b0;
    if (write) begin
      store_write(slot, 0, 3, 1'b1, BUF_W'(slot % 40));
      done(entry, slot);
    end else begin
      entry_done(entry);
      fill_written(slot);
    end
    fills++;
  endtask

  task automatic hit(int bank, int slot, bit write, bit full, int entry);
    int first = $urandom_range(0, 3);
    int last = $urandom_range(first, 3);
    probe_ssaddr[bank*SSADDR_W+:SSADDR_W] = model[slot].addr;
    #0.1;
    check(probe_match[bank] && probe_slot[bank*SLOT_W+:SLOT_W] == SLOT_W'(slot), "probe of a held subsector");
    check(!state_busy[slot], "hit on a busy entry");
    t5_match[bank] = 1'b1;
    t5_slot[bank*SLOT_W+:SLOT_W] = SLOT_W'(slot);
    t5_entry[bank*ENTRY_W+:ENTRY_W] = ENTRY_W'(entry);
    take_valid[bank] = 1'b1;
    take_write[bank] = write;
    take_full[bank] = full;
    cycles(1);
    t5_match = '0;
    take_valid = '0;
    probe_ssaddr = '0;
    model[slot].pin = 1'b1;
    model[slot].stamp = ++clock_count;
    check(state_busy[slot], "hit pins its entry");
    if (write) begin
      model[slot].dirty = 1'b1;
      if (full) model[slot].poison = 1'b0;
      store_write(slot, full ? 0 : first, full ? 3 : last, full, BUF_W'(entry % 40));
      done(entry, slot);
    end else begin
      store_read_hit(slot, $urandom_range(0, NUM_SP - 1), first, last, entry);
      model[slot].pin = 1'b0;
      cycles(2);
    end
    hits++;
  endtask

  // Clean of one entry through a maintenance visit
  task automatic clean(int slot, bit inval);
    bit [511:0] old_data[4];
    bit wb;
    probe_ssaddr[0+:SSADDR_W] = walk_addr(slot);
    cycles(1);
    maint_slot = SLOT_W'(slot);
    #0.1;
    probe_ssaddr = '0;
    check(maint_valid == model[slot].valid, "maintenance view valid");
    if (!model[slot].valid) return;
    check(maint_ssaddr == model[slot].addr, "maintenance view address");
    check(maint_dirty == model[slot].dirty, "maintenance view dirty");
    wb = model[slot].dirty || model[slot].poison;
    if (!wb && !inval) return;
    maint_take = 1'b1;
    maint_clean = 1'b1;
    maint_inval = inval;
    old_data = model[slot].data;
    cycles(1);
    maint_take = 1'b0;
    if (wb) store_read_out(slot, old_data);
    cycles(2);
    model[slot].dirty = 1'b0;
    if (inval || model[slot].poison) model[slot].valid = 1'b0;
    model[slot].poison = 1'b0;
    check(state_valid[slot] == model[slot].valid, "entry after clean");
    cleans++;
  endtask

  // Maintenance takes the fill candidate in the cycle that a fill asks
  task automatic clean_race(bit [SSADDR_W-1:0] addr);
    int slot = model_victim();
    bit [511:0] old_data[4];
    bit wb;
    probe_ssaddr[0+:SSADDR_W] = walk_addr(slot);
    cycles(1);
    probe_ssaddr = '0;
    maint_slot = SLOT_W'(slot);
    fill_req[bank_of(addr)] = 1'b1;
    fill_ssaddr[bank_of(addr)*SSADDR_W+:SSADDR_W] = addr;
    fill_part[bank_of(addr)*4+:4] = 4'(addr[3:0]);
    fill_write[bank_of(addr)] = 1'b0;
    t5_entry[bank_of(addr)*ENTRY_W+:ENTRY_W] = ENTRY_W'(92);
    wb = model[slot].dirty || model[slot].poison;
    maint_take = 1'b1;
    maint_clean = 1'b1;
    maint_inval = 1'b0;
    #0.1;
    check(fill_grant == '0, "fill granted the slot that maintenance takes");
    old_data = model[slot].data;
    cycles(1);
    maint_take = 1'b0;
    fill_req = '0;
    if (wb) store_read_out(slot, old_data);
    cycles(2);
    model[slot].dirty = 1'b0;
    if (model[slot].poison) model[slot].valid = 1'b0;
    model[slot].poison = 1'b0;
    check(state_valid[slot] == model[slot].valid, "entry after clean");
    cleans++;
  endtask

  // The walk visits an entry in the cycle that another bank's lookup in T5
  // matches it. The visit must wait, and a later clean writes back the
  // lookup's write.
  task automatic visit_race(int slot, int entry);
    int bank = bank_of(model[slot].addr);
    probe_ssaddr[0+:SSADDR_W] = walk_addr(slot);
    cycles(1);
    probe_ssaddr = '0;
    maint_slot = SLOT_W'(slot);
    t5_match[bank] = 1'b1;
    t5_slot[bank*SLOT_W+:SLOT_W] = SLOT_W'(slot);
    #0.1;
    check(maint_busy, $sformatf("visit of slot %0d while bank %0d matches it", slot, bank));
    t5_match = '0;
    t5_slot = '0;
    maint_slot = '0;
    hit(bank, slot, 1'b1, 1'b0, entry);
    clean(slot, 1'b0);
  endtask

  // Bank `bank` looks up the entry's subsector at T5 in every cycle and
  // takes it with a write whenever the entry reads free, as a tag bank does.
  // The walk visits the entry every `retry` cycles from bank 0 and cleans it
  // once its visit is not busy. After the first visit has waited, the entry
  // must read busy until the walk takes it, at its first retry after the
  // write in flight is done. With `leave` set the walk stops after its
  // first visit, and the hold must lapse after HOLD_CYCLES cycles without
  // a walk visit.
  localparam int MAINT_ENTRY = `GK_TRK - 2;
  localparam int HOLD_CYCLES = 32;
  localparam int STARVE_LIMIT = 1000;

  task automatic visit_starve(int slot, int bank, int retry, bit leave, int entry);
    bit held = 1'b0;
    bit taken = 1'b0;
    bit expected_busy;
    bit visit;
    int last_visit = -1;
    int free_cycle = -1;
    int take_cycle = -1;
    int takes = 0;
    int cycle;

    probe_ssaddr[0+:SSADDR_W] = walk_addr(slot);
    cycles(1);
    for (cycle = 0; cycle < STARVE_LIMIT && !taken && !(leave && takes > 1); cycle++) begin
      // Let a write completing in this cycle update the model first
      #0.05;
      visit = (cycle % retry == 0) && (!leave || cycle == 0);
      if (held && cycle - last_visit > HOLD_CYCLES) held = 1'b0;
      expected_busy = model[slot].pin || held;
      if (held && !model[slot].pin && free_cycle < 0) free_cycle = cycle;

      t5_match[bank] = 1'b1;
      t5_slot[bank*SLOT_W+:SLOT_W] = SLOT_W'(slot);
      t5_entry[bank*ENTRY_W+:ENTRY_W] = ENTRY_W'(entry);
      if (visit) begin
        maint_slot = SLOT_W'(slot);
        maint_visit = 1'b1;
        maint_clean = 1'b1;
        maint_inval = 1'b0;
        t5_entry[0+:ENTRY_W] = ENTRY_W'(MAINT_ENTRY);
      end
      #0.1;
      check(state_busy[slot] == expected_busy,
            $sformatf("cycle %0d: entry %0d reads busy %0b, model %0b", cycle, slot,
                      state_busy[slot], expected_busy));

      // The lookup in T5 matches the entry, so the walk waits unless it holds
      // it. Both sides act on what the buffer reports, as the tag banks do.
      if (visit) begin
        check(maint_busy == (model[slot].pin || !held),
              $sformatf("cycle %0d: visit of entry %0d busy %0b, model %0b", cycle, slot,
                        maint_busy, model[slot].pin || !held));
        last_visit = cycle;
        if (!maint_busy) begin
          maint_take = 1'b1;
          taken = 1'b1;
          take_cycle = cycle;
        end else begin
          held = 1'b1;
        end
      end

      if (!state_busy[slot]) begin
        automatic int first = $urandom_range(0, 3);
        automatic int last = $urandom_range(first, 3);
        automatic bit full = $urandom_range(0, 1);
        take_valid[bank] = 1'b1;
        take_write[bank] = 1'b1;
        take_full[bank] = full;
        model[slot].pin = 1'b1;
        model[slot].dirty = 1'b1;
        if (full) model[slot].poison = 1'b0;
        model[slot].stamp = ++clock_count;
        takes++;
        fork
          begin
            cycles(1);
            store_write(slot, full ? 0 : first, full ? 3 : last, full, BUF_W'(entry % 40));
            done(entry, slot);
          end
        join_none
      end
      cycles(1);
      take_valid = '0;
      maint_visit = 1'b0;
      maint_take = 1'b0;
    end
    t5_match = '0;
    t5_slot = '0;
    t5_entry = '0;
    maint_slot = '0;
    probe_ssaddr = '0;
    check(takes > 0, "no lookup took the entry");

    $display("Entry %0d: %0d lookup takes, free at cycle %0d, taken by the walk at cycle %0d", slot,
             takes, free_cycle, take_cycle);
    if (leave || !taken) begin
      check(leave || taken, $sformatf("visit of entry %0d starved for %0d cycles", slot,
                                      STARVE_LIMIT));
      check(!leave || (!taken && takes > 1),
            $sformatf("entry %0d not taken again after its hold lapsed", slot));
      while (model[slot].pin) cycles(1);
      cycles(2);
    end else begin
      check(take_cycle - free_cycle < retry,
            $sformatf("visit of entry %0d took it %0d cycles after it was free, retry %0d", slot,
                      take_cycle - free_cycle, retry));
      check(takes == 1, $sformatf("entry %0d taken %0d times after the walk held it", slot, takes));
      store_read_out(slot, model[slot].data);
      cycles(2);
      model[slot].dirty = 1'b0;
      if (model[slot].poison) model[slot].valid = 1'b0;
      model[slot].poison = 1'b0;
      check(state_valid[slot] == model[slot].valid, "entry after the held clean");
      cleans++;
    end
    hits += takes;
  endtask

  // Two banks ask in one cycle: one grant, and the next cycle another slot
  task automatic fill_pair(bit [SSADDR_W-1:0] first_addr, bit [SSADDR_W-1:0] second_addr);
    int taken;
    fill_req = BANKS'(3);
    fill_ssaddr[0+:SSADDR_W] = first_addr;
    fill_ssaddr[SSADDR_W+:SSADDR_W] = second_addr;
    t5_entry[0+:ENTRY_W] = ENTRY_W'(90);
    t5_entry[ENTRY_W+:ENTRY_W] = ENTRY_W'(91);
    #0.1;
    check($countones(fill_grant) == 1, "one fill granted per cycle");
    taken = int'(grant_slot);
    cycles(1);
    fill_req = fill_req & ~fill_grant;
    #0.1;
    check(fill_grant != '0, "second fill granted in the next cycle");
    check(int'(grant_slot) != taken, "the same slot granted twice");
    fill_req = '0;
    cycles(2);
  endtask

  // Displacements in consecutive cycles into one hint slice while eviction
  // updates hold its write port, so the held hints queue up and the grant
  // waits for room. Every table entry is compared at the end.
  task automatic hint_burst();
    bit [SSADDR_W-1:0] addr;
    bit [SSADDR_W-1:0] wanted[BANKS];
    bit [BANKS-1:0] asking;
    int fill_count = 0;
    int withheld = 0;
    int late_slot = -1;
    int next_entry = 0;
    int owners[$];

    hint_clear = 1'b1;
    for (int index = 0; index < HINTS; index++) begin
      hint_clear_index = HINT_W'(index);
      cycles(1);
    end
    hint_clear = 1'b0;
    foreach (expected_hint[slot]) expected_hint[slot] = 1'b0;

    // Fill every entry with a subsector of a slice-0 sector, marked NT
    for (int slot = 0; slot < ENTRIES; slot++) begin
      addr = {$urandom(), $urandom()};
      addr[5:4] = 2'b00;
      fill(0, addr, 1'b0, slot % 16);
      update_valid[0] = 1'b1;
      update_sector[0] = addr[SSADDR_W-1:4];
      update_part[0] = addr[3:0];
      update_nt[0] = 1'b1;
      expected_hint[hint_slot(addr[SSADDR_W-1:4], addr[3:0])] = 1'b1;
      cycles(1);
      update_valid = '0;
    end

    // Every bank asks for a fill each cycle while slice 0 is busy with
    // updates for the first twelve cycles
    asking = '0;
    for (int cycle = 0; cycle < 40 && fill_count < 24; cycle++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (!asking[bank] && fill_count + $countones(asking) < 24) begin
          wanted[bank] = {$urandom(), $urandom()};
          wanted[bank][5:4] = 2'(bank);
          asking[bank] = 1'b1;
        end
        fill_req[bank] = asking[bank];
        fill_ssaddr[bank*SSADDR_W+:SSADDR_W] = wanted[bank];
        fill_part[bank*4+:4] = 4'(wanted[bank][3:0]);
        fill_write[bank] = 1'b0;
        t5_entry[bank*ENTRY_W+:ENTRY_W] = ENTRY_W'(16 + next_entry % 16);
      end
      update_valid[0] = cycle < 12;
      update_sector[0] = {$urandom(), $urandom()};
      update_sector[0][1:0] = 2'b00;
      update_part[0] = 4'($urandom());
      update_nt[0] = 1'b1;
      #0.1;

      // The displacement granted last cycle reaches its slice now, ahead of
      // this cycle's update
      if (late_slot >= 0) expected_hint[late_slot] = 1'b0;
      late_slot = -1;
      if (update_valid[0]) expected_hint[hint_slot(update_sector[0], update_part[0])] = 1'b1;

      if (!(&hint_ready)) begin
        check(fill_grant == '0, "fill granted over a displacement while a hint queue was full");
        withheld++;
      end
      if (fill_grant != '0) begin
        int bank = $clog2(fill_grant);
        int slot = int'(grant_slot);
        check(slot == model_victim(), $sformatf("burst fill took slot %0d, model %0d", slot,
                                                model_victim()));
        if (model[slot].valid) begin
          late_slot = hint_slot(model[slot].addr[SSADDR_W-1:4], model[slot].addr[3:0]);
          displaced++;
        end
        model[slot].valid = 1'b1;
        model[slot].addr = wanted[bank];
        model[slot].dirty = 1'b0;
        model[slot].poison = 1'b0;
        model[slot].pin = 1'b1;
        model[slot].stamp = ++clock_count;
        owners.push_back(slot);
        asking[bank] = 1'b0;
        fill_count++;
        next_entry++;
      end
      cycles(1);
    end
    fill_req = '0;
    update_valid = '0;
    if (late_slot >= 0) expected_hint[late_slot] = 1'b0;
    check(fill_count == 24, $sformatf("%0d of 24 burst fills granted", fill_count));
    check(withheld > 0, "no fill waited for hint queue room");
    cycles(8);

    // The burst's tracker entries are done, several of them reused, and
    // only the writes of the slots release the pins
    for (int entry = 16; entry < 32; entry++) begin
      fe_done_valid = 1'b1;
      fe_done_entry = ENTRY_W'(entry);
      cycles(1);
    end
    fe_done_valid = 1'b0;
    cycles(2);
    foreach (owners[index]) fill_written(owners[index]);
    fills += fill_count;
    cycles(2);

    for (int slot = 0; slot < BANKS * HINTS; slot++) begin
      check(table_entry(slot) == expected_hint[slot],
            $sformatf("hint slice %0d entry %0d is %0b, expected %0b", slot / HINTS,
                      slot % HINTS, table_entry(slot), expected_hint[slot]));
    end
    $display("Burst of %0d displacing fills with %0d cycles withheld for hint room", fill_count, withheld);
  endtask

  // Dirty displacements in consecutive cycles with no read-out: each leaving
  // entry parks its incoming subsector in a move entry, and a grant of a
  // dirty victim waits while no move entry is free
  task automatic move_burst();
    localparam int MOVES = 4;
    bit [SSADDR_W-1:0] wanted[BANKS];
    bit [SSADDR_W-1:0] old_addr[$];
    bit [SSADDR_W-1:0] new_addr[$];
    bit [511:0] old_data[8][4];
    bit [511:0] slot_data[4];
    int leaving[$];
    int next_addr = ENTRIES;
    int withheld = 0;

    for (int slot = 0; slot < ENTRIES; slot++) fill(slot % BANKS, pool[slot], 1'b1, slot % 16);

    for (int bank = 0; bank < BANKS; bank++) wanted[bank] = pool[next_addr + bank];
    next_addr += BANKS;
    for (int cycle = 0; cycle < 12; cycle++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        fill_req[bank] = 1'b1;
        fill_ssaddr[bank*SSADDR_W+:SSADDR_W] = wanted[bank];
        fill_part[bank*4+:4] = 4'(wanted[bank][3:0]);
        fill_write[bank] = 1'b0;
        t5_entry[bank*ENTRY_W+:ENTRY_W] = ENTRY_W'(16 + leaving.size());
      end
      #0.1;
      if (fill_grant != '0) begin
        int bank = $clog2(fill_grant);
        int slot = int'(grant_slot);
        check(slot == model_victim(), $sformatf("move fill took slot %0d, model %0d", slot,
                                                model_victim()));
        check(grant_wb && grant_wb_ssaddr == model[slot].addr, "dirty victim write-back");
        if (leaving.size() < 8) old_data[leaving.size()] = model[slot].data;
        leaving.push_back(slot);
        old_addr.push_back(model[slot].addr);
        new_addr.push_back(wanted[bank]);
        model[slot].pin = 1'b1;
        model[slot].stamp = ++clock_count;
        wanted[bank] = pool[next_addr + bank];
        next_addr += BANKS;
        displaced++;
      end else begin
        withheld++;
      end
      cycles(1);
    end
    fill_req = '0;
    check(leaving.size() == MOVES, $sformatf("%0d dirty displacements without a read-out, %0d moves",
                                             leaving.size(), MOVES));
    check(withheld > 0, "no grant waited for a move entry");

    // The banks of both subsectors find each leaving entry
    foreach (leaving[index]) begin
      for (int step = 0; step < 2; step++) begin
        bit [SSADDR_W-1:0] addr = step ? old_addr[index] : new_addr[index];
        int bank = bank_of(addr);
        probe_ssaddr = '0;
        probe_ssaddr[bank*SSADDR_W+:SSADDR_W] = addr;
        #0.1;
        check(probe_match[bank] && probe_slot[bank*SLOT_W+:SLOT_W] == SLOT_W'(leaving[index]),
              $sformatf("bank %0d probe of leaving slot %0d", bank, leaving[index]));
        check(probe_sector_match[bank], $sformatf("bank %0d sector probe of leaving slot %0d",
                                                  bank, leaving[index]));
      end
    end
    probe_ssaddr = '0;

    // Read-outs in reverse order, each ending one move
    for (int index = leaving.size() - 1; index >= 0; index--) begin
      slot_data = old_data[index%8];
      store_read_out(leaving[index], slot_data);
      cycles(1);
      model[leaving[index]].addr = new_addr[index];
      model[leaving[index]].dirty = 1'b0;
      model[leaving[index]].poison = 1'b0;
      probe_ssaddr[bank_of(old_addr[index])*SSADDR_W+:SSADDR_W] = old_addr[index];
      #0.1;
      check(!probe_match[bank_of(old_addr[index])],
            $sformatf("slot %0d still matches its old subsector", leaving[index]));
      probe_ssaddr = '0;
      probe_ssaddr[bank_of(new_addr[index])*SSADDR_W+:SSADDR_W] = new_addr[index];
      #0.1;
      check(probe_match[bank_of(new_addr[index])] &&
            probe_slot[bank_of(new_addr[index])*SLOT_W+:SLOT_W] == SLOT_W'(leaving[index]),
            $sformatf("slot %0d does not match its new subsector", leaving[index]));
      probe_ssaddr = '0;
    end
    foreach (leaving[index]) begin
      fe_done_valid = 1'b1;
      fe_done_entry = ENTRY_W'(16 + index);
      cycles(1);
    end
    fe_done_valid = 1'b0;
    cycles(2);
    foreach (leaving[index]) fill_written(leaving[index]);
    fills += leaving.size();
    cycles(2);
    $display("Move burst: %0d dirty displacements, %0d cycles withheld", leaving.size(), withheld);
  endtask

  // ==========================================================================
  // Payload reads
  // ==========================================================================
  // Every entry filled, the second half sharing the sectors of the first
  // half, so sector probes find two entries
  task automatic fill_sectors(bit write);
    for (int slot = 0; slot < ENTRIES; slot++) begin
      bit [SSADDR_W-1:0] addr = pool[slot%(ENTRIES/2)];
      if (slot >= ENTRIES / 2) addr[3:0] = addr[3:0] ^ 4'h9;
      fill(bank_of(addr), addr, write, slot % 16);
    end
  endtask

  // All four banks probe in one cycle, each a subsector of its own bank
  task automatic probe_banks();
    fill_sectors(1'b0);
    for (int round = 0; round < 200; round++) begin
      bit [SSADDR_W-1:0] addr[BANKS];
      for (int bank = 0; bank < BANKS; bank++) begin
        int pick = $urandom_range(0, ENTRIES / 2 - 1);
        pick = (pick & ~(BANKS - 1)) | bank;
        addr[bank] = pool[pick];
        case ($urandom_range(0, 3))
          0: addr[bank][3:0] = addr[bank][3:0] ^ 4'h9;
          1: addr[bank][3:0] = addr[bank][3:0] ^ 4'h6;
          2: addr[bank][SSADDR_W-1:12] = $urandom();
          default: ;
        endcase
        probe_ssaddr[bank*SSADDR_W+:SSADDR_W] = addr[bank];
      end
      #0.1;
      for (int bank = 0; bank < BANKS; bank++) begin
        int slot = model_find(addr[bank]);
        int sector_slot = -1;
        for (int entry = ENTRIES - 1; entry >= 0; entry--)
          if (model[entry].valid && model[entry].addr[SSADDR_W-1:4] == addr[bank][SSADDR_W-1:4])
            sector_slot = entry;
        check(probe_match[bank] == (slot >= 0), $sformatf("round %0d bank %0d probe match", round, bank));
        if (slot >= 0)
          check(probe_slot[bank*SLOT_W+:SLOT_W] == SLOT_W'(slot),
                $sformatf("round %0d bank %0d probe slot", round, bank));
        check(probe_sector_match[bank] == (sector_slot >= 0),
              $sformatf("round %0d bank %0d sector match", round, bank));
        if (sector_slot >= 0)
          check(probe_sector_slot[bank*SLOT_W+:SLOT_W] == SLOT_W'(sector_slot),
                $sformatf("round %0d bank %0d sector slot", round, bank));
      end
      cycles(1);
    end
    probe_ssaddr = '0;
  endtask

  // A walk visit of entry X at T5, its view read at T4 in the cycle in which
  // a fill was granted X. The view read the old word, so the visit must find
  // X busy, and its retry after the fill must read the new address.
  task automatic walk_same_cycle(int round);
    int slot = model_victim();
    bit [SSADDR_W-1:0] addr = pool[ENTRIES+round];
    int bank = bank_of(addr);
    probe_ssaddr[0+:SSADDR_W] = walk_addr(slot);
    fill_req[bank] = 1'b1;
    fill_ssaddr[bank*SSADDR_W+:SSADDR_W] = addr;
    fill_part[bank*4+:4] = 4'(addr[3:0]);
    fill_write[bank] = 1'b0;
    t5_entry[bank*ENTRY_W+:ENTRY_W] = ENTRY_W'(93);
    #0.1;
    check(fill_grant == BANKS'(1 << bank) && int'(grant_slot) == slot, "same-cycle fill not granted");
    check(!grant_wb, "clean victim written back");
    cycles(1);
    fill_req = '0;
    model[slot].valid = 1'b1;
    model[slot].addr = addr;
    model[slot].dirty = 1'b0;
    model[slot].poison = 1'b0;
    model[slot].pin = 1'b1;
    model[slot].stamp = ++clock_count;
    maint_slot = SLOT_W'(slot);
    maint_visit = 1'b1;
    maint_clean = 1'b1;
    maint_inval = 1'b1;
    t5_entry[0+:ENTRY_W] = ENTRY_W'(MAINT_ENTRY);
    #0.1;
    check(maint_busy, $sformatf("walk visit of entry %0d read with its grant not busy", slot));
    cycles(1);
    maint_visit = 1'b0;
    probe_ssaddr = '0;
    store_write(slot, 0, 3, 1'b1, BUF_W'(slot % 40));
    done(93, slot);
    fills++;

    // Retry: T4 read, then the visit, which invalidates the clean entry
    probe_ssaddr[0+:SSADDR_W] = walk_addr(slot);
    cycles(1);
    maint_slot = SLOT_W'(slot);
    maint_visit = 1'b1;
    #0.1;
    check(!maint_busy && maint_valid, $sformatf("walk retry of entry %0d busy", slot));
    check(maint_ssaddr == addr, $sformatf("walk retry of entry %0d read the old address", slot));
    check(maint_part == 4'(addr[3:0]), "walk retry partition");
    maint_take = 1'b1;
    cycles(1);
    maint_take = 1'b0;
    maint_visit = 1'b0;
    probe_ssaddr = '0;
    t5_entry = '0;
    model[slot].valid = 1'b0;
    cycles(2);
    check(!state_valid[slot], "entry after the walk's invalidate");
    cleans++;
  endtask

  // Slot presented to one bank's visit view
  task automatic view_slot_drive(int bank, int slot);
    if (bank == 0) maint_slot = SLOT_W'(slot);
    else other_slot[(bank-1)*SLOT_W+:SLOT_W] = SLOT_W'(slot);
  endtask

  // A sector visit of entry X whose probe at T4 met the grant of X
  task automatic sector_same_cycle(int round);
    int slot = model_victim();
    bit [SSADDR_W-1:0] old_addr = model[slot].addr;
    bit [SSADDR_W-1:0] probe = old_addr ^ 40'h5;
    bit [SSADDR_W-1:0] addr = pool[ENTRIES+round];
    int probe_bank = bank_of(old_addr);
    int bank = bank_of(addr);
    probe_ssaddr[probe_bank*SSADDR_W+:SSADDR_W] = probe;
    fill_req[bank] = 1'b1;
    fill_ssaddr[bank*SSADDR_W+:SSADDR_W] = addr;
    fill_part[bank*4+:4] = 4'(addr[3:0]);
    fill_write[bank] = 1'b0;
    t5_entry[bank*ENTRY_W+:ENTRY_W] = ENTRY_W'(94);
    #0.1;
    check(probe_sector_match[probe_bank], "sector probe of the victim");
    check(fill_grant == BANKS'(1 << bank) && int'(grant_slot) == slot, "same-cycle fill not granted");
    cycles(1);
    fill_req = '0;
    probe_ssaddr = '0;
    model[slot].valid = 1'b1;
    model[slot].addr = addr;
    model[slot].dirty = 1'b0;
    model[slot].poison = 1'b0;
    model[slot].pin = 1'b1;
    model[slot].stamp = ++clock_count;
    view_slot_drive(probe_bank, slot);
    #0.1;
    check(view_busy[probe_bank], $sformatf("bank %0d sector visit of regranted entry %0d not busy",
                                           probe_bank, slot));
    cycles(1);
    view_slot_drive(probe_bank, 0);
    store_write(slot, 0, 3, 1'b1, BUF_W'(slot % 40));
    done(94, slot);
    fills++;
  endtask

  // Visits of one entry in consecutive cycles, through the walk view and
  // through a bank's sector view
  task automatic visit_back_to_back(int slot);
    bit [SSADDR_W-1:0] addr = model[slot].addr;
    int bank = bank_of(addr);
    probe_ssaddr[0+:SSADDR_W] = walk_addr(slot);
    cycles(1);
    for (int visit = 0; visit < 3; visit++) begin
      maint_slot = SLOT_W'(slot);
      #0.1;
      check(!maint_busy && maint_valid && maint_ssaddr == addr &&
            maint_part == 4'(addr[3:0]),
            $sformatf("walk view of entry %0d, visit %0d", slot, visit));
      cycles(1);
    end
    probe_ssaddr = '0;
    maint_slot = '0;
    probe_ssaddr[bank*SSADDR_W+:SSADDR_W] = addr ^ 40'h3;
    cycles(1);
    for (int visit = 0; visit < 3; visit++) begin
      view_slot_drive(bank, slot);
      #0.1;
      check(!view_busy[bank] && view_valid[bank] &&
            view_ssaddr[bank*SSADDR_W+:SSADDR_W] == addr &&
            view_part[bank*4+:4] == 4'(addr[3:0]),
            $sformatf("bank %0d sector view of entry %0d, visit %0d", bank, slot, visit));
      cycles(1);
    end
    view_slot_drive(bank, 0);
    probe_ssaddr = '0;
    cycles(1);
  endtask

  // The victim kept as candidate for several cycles, then two fills granted
  // in consecutive cycles, the second taking the RAM's fresh read
  task automatic victim_kept();
    for (int round = 0; round < 4; round++) begin
      int first_slot;
      int second_slot;
      bit [SSADDR_W-1:0] first_addr = pool[ENTRIES+4*round];
      bit [SSADDR_W-1:0] second_addr = pool[ENTRIES+4*round+1];
      bit [511:0] first_data[4];
      bit [511:0] second_data[4];
      bit [SSADDR_W-1:0] first_old;
      bit [SSADDR_W-1:0] second_old;
      int first_bank;
      cycles(5 + round);
      fill_req = BANKS'(3);
      fill_ssaddr[0+:SSADDR_W] = first_addr;
      fill_ssaddr[SSADDR_W+:SSADDR_W] = second_addr;
      fill_part[0+:4] = 4'(first_addr[3:0]);
      fill_part[4+:4] = 4'(second_addr[3:0]);
      fill_write = '0;
      t5_entry[0+:ENTRY_W] = ENTRY_W'(90);
      t5_entry[ENTRY_W+:ENTRY_W] = ENTRY_W'(91);
      #0.1;
      check($countones(fill_grant) == 1, "one fill granted");
      first_slot = int'(grant_slot);
      first_bank = $clog2(fill_grant);
      check(first_slot == model_victim(), "kept victim");
      check(grant_wb && grant_wb_ssaddr == model[first_slot].addr, "kept victim address");
      first_data = model[first_slot].data;
      first_old = model[first_slot].addr;
      model[first_slot].pin = 1'b1;
      model[first_slot].stamp = ++clock_count;
      cycles(1);
      fill_req[first_bank] = 1'b0;
      #0.1;
      check(hint_valid && hint_sector == first_old[SSADDR_W-1:4], "kept victim hint");
      check(hint_part == first_old[3:0], "kept victim hint partition");
      check(fill_grant != '0, "second fill granted in the next cycle");
      second_slot = int'(grant_slot);
      check(second_slot == model_victim(), "fresh victim");
      check(grant_wb && grant_wb_ssaddr == model[second_slot].addr, "fresh victim address");
      second_data = model[second_slot].data;
      second_old = model[second_slot].addr;
      model[second_slot].pin = 1'b1;
      model[second_slot].stamp = ++clock_count;
      cycles(1);
      fill_req = '0;
      check(hint_valid && hint_sector == second_old[SSADDR_W-1:4], "fresh victim hint");
      check(hint_part == second_old[3:0], "fresh victim hint partition");
      store_read_out(first_slot, first_data);
      store_read_out(second_slot, second_data);
      cycles(1);
      model[first_slot].addr = first_bank == 0 ? first_addr : second_addr;
      model[second_slot].addr = first_bank == 0 ? second_addr : first_addr;
      model[first_slot].dirty = 1'b0;
      model[second_slot].dirty = 1'b0;
      fe_done_valid = 1'b1;
      fe_done_entry = ENTRY_W'(90);
      cycles(1);
      fe_done_entry = ENTRY_W'(91);
      cycles(1);
      fe_done_valid = 1'b0;
      cycles(2);
      fill_written(first_slot);
      fill_written(second_slot);
      fills += 2;
      displaced += 2;
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  bit [SSADDR_W-1:0] pool[96];

  initial begin
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    void'($urandom(seed));
    idle_inputs();
    for (int slot = 0; slot < ENTRIES; slot++) begin
      model[slot].valid = 1'b0;
      model[slot].pin = 1'b0;
      model[slot].stamp = 0;
    end
    foreach (pool[index]) begin
      pool[index] = {$urandom(), $urandom()};
      pool[index][5:4] = 2'(index % BANKS);
    end
    cycles(3);
    rst_n = 1'b1;
    cycles(3);

    if (test == "pair") begin
      for (int round = 0; round < 8; round++) begin
        fill_pair(pool[4*round], pool[4*round+1]);
        fe_done_valid = 1'b1;
        fe_done_entry = ENTRY_W'(90);
        cycles(1);
        fe_done_entry = ENTRY_W'(91);
        cycles(1);
        fe_done_valid = 1'b0;
        cycles(2);
        // The second grant is only seen, so one slot is pinned
        check($countones(state_busy) == 1, "read fill pin kept after its entry is done");
        for (int slot = 0; slot < ENTRIES; slot++)
          if (state_busy[slot]) store_write(slot, 0, 3, 1'b1, BUF_W'(slot % 40));
      end
      check(state_busy == '0, "pins released");
    end else if (test == "visit_race") begin
      for (int slot = 0; slot < ENTRIES; slot++) fill(slot % BANKS, pool[slot], 1'b1, slot);
      cycles(4);
      for (int round = 0; round < 8; round++) begin
        visit_race((round * 8 + 1 + round % (BANKS - 1)) % ENTRIES, 60 + round);
      end
    end else if (test == "visit_starve") begin
      for (int slot = 0; slot < ENTRIES; slot++) fill(slot % BANKS, pool[slot], 1'b1, slot);
      cycles(4);
      for (int round = 0; round < 9; round++) begin
        visit_starve((round * 11 + 5) % ENTRIES, 1 + round % (BANKS - 1), 4 + round, round == 8,
                     70 + round);
      end
    end else if (test == "probe_banks") begin
      probe_banks();
    end else if (test == "same_cycle") begin
      fill_sectors(1'b0);
      cycles(4);
      for (int round = 0; round < 4; round++) sector_same_cycle(4 + round);
      for (int round = 0; round < 4; round++) walk_same_cycle(round);
    end else if (test == "back_to_back") begin
      fill_sectors(1'b0);
      cycles(4);
      for (int round = 0; round < 8; round++) visit_back_to_back((round * 9 + 3) % (ENTRIES / 2));
    end else if (test == "victim_kept") begin
      fill_sectors(1'b1);
      victim_kept();
    end else if (test == "move_burst") begin
      move_burst();
    end else if (test == "hint_burst") begin
      hint_burst();
    end else if (test == "maint_race") begin
      for (int slot = 0; slot < ENTRIES; slot++) fill(slot % BANKS, pool[slot], 1'b1, slot);
      cycles(4);
      for (int round = 0; round < 4; round++) begin
        clean_race(pool[ENTRIES+round]);
        fill(bank_of(pool[ENTRIES+round]), pool[ENTRIES+round], 1'b0, 95);
      end
    end else begin
      for (int step = 0; step < 1500; step++) begin
        int choice;
        int bank;
        bit [SSADDR_W-1:0] addr;
        int slot;
        choice = $urandom_range(0, 99);
        addr = pool[$urandom_range(0, 95)];
        bank = bank_of(addr);
        slot = model_find(addr);
        if (choice < 8) begin
          clean($urandom_range(0, ENTRIES - 1), $urandom_range(0, 1));
        end else if (slot >= 0) begin
          hit(bank, slot, $urandom_range(0, 1), $urandom_range(0, 1), $urandom_range(0, 100));
        end else begin
          probe_ssaddr[bank*SSADDR_W+:SSADDR_W] = addr;
          #0.1;
          check(!probe_match[bank], "probe of an absent subsector");
          probe_ssaddr = '0;
          fill(bank, addr, $urandom_range(0, 1), $urandom_range(0, 100));
        end
      end
    end

    cycles(4);
    check(idle, "buffer idle at the end");
    $display("%0d fills, %0d displaced, %0d hits, %0d read hits, %0d read-outs, %0d cleans",
             fills, displaced, hits, reads, written_back, cleans);
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL time-out");
    $finish;
  end

endmodule
