// ============================================================================
// gk_maint_scoreboard.sv : scoreboard for traffic under invalidates and errors
// ============================================================================
// The reference model cannot follow an invalidate or a far error under
// concurrent traffic. Sectors whose tag is at or above volatile_tag are kept
// out of the model and checked here against every value a byte may hold:
// its far-memory value at the last synchronization and every value written
// since. While an invalidate outside that region runs, every read is checked
// the same way, and the test brings the model back at the next quiescent
// point. These sets are wider than what the specification allows, so they
// catch corrupted data but not a stale value taken from an earlier write.
class gk_maint_scoreboard extends gk_scoreboard;

  gk_far_mem        far;
  int               num_parts;
  int               set_bits;
  longint           volatile_tag;
  bit               window_open;

  // --------------------------------------------------------------------------
  // Allowed values since the last synchronization
  // --------------------------------------------------------------------------
  bit [511:0]       base_lines      [longint];
  byte unsigned     written         [longint][$];
  bit               poison_possible [longint];
  bit               error_possible  [longint];

  // --------------------------------------------------------------------------
  // Pieces sent per partition since the counters were last cleared
  // --------------------------------------------------------------------------
  longint           pieces          [];
  int               bad_part_bursts;
  int               shadow_beats;
  int               shadow_bad;
  int               slverr_unpoisoned;

  function new(gk_far_mem far, int num_parts, int set_bits, longint volatile_tag);
    super.new();
    this.far          = far;
    this.num_parts    = num_parts;
    this.set_bits     = set_bits;
    this.volatile_tag = volatile_tag;
    pieces            = new[num_parts];
  endfunction

  function bit is_volatile(bit [47:0] addr);
    return longint'(addr >> (12 + set_bits)) >= volatile_tag;
  endfunction

  // Piece split of the specification's section on pieces
  static function int piece_count(gk_axi_txn txn);
    int count = 1;
    if (txn.burst == 2'b00) return 1;
    for (int beat = 1; beat < txn.beats(); beat++) begin
      bit [47:0] here = txn.beat_addr(beat);
      bit [47:0] prev = txn.beat_addr(beat - 1);
      if (here[47:8] != prev[47:8] || here < prev) count++;
    end
    return count;
  endfunction

  function void clear_pieces();
    foreach (pieces[part]) pieces[part] = 0;
    bad_part_bursts = 0;
  endfunction

  // Far errors may poison this subsector until the next synchronization
  function void mark_error(bit [47:0] addr);
    poison_possible[longint'(addr >> 8)] = 1'b1;
    error_possible[longint'(addr >> 8)]  = 1'b1;
  endfunction

  // An uncorrectable tag error may poison this subsector until the next
  // synchronization, with no error response
  function void mark_poison(bit [47:0] addr);
    poison_possible[longint'(addr >> 8)] = 1'b1;
  endfunction

  // Quiescent point after a whole-cache clean-invalidate: far memory holds
  // the only value of every byte
  function void sync();
    base_lines = far.lines;
    written.delete();
    poison_possible.delete();
    error_possible.delete();
    foreach (far.poison[key]) if (far.poison[key]) poison_possible[key >> 2] = 1'b1;
    window_open = 1'b0;
  endfunction

  function byte unsigned base_byte(bit [47:0] addr);
    longint     key = longint'(addr >> 6);
    bit [511:0] line;
    if (base_lines.exists(key)) line = base_lines[key];
    else
      for (int word = 0; word < 16; word++)
        line[word*32+:32] = gk_model_pkg::gk_model_far_default(longint'({addr[47:6], 6'd0}) +
                                                               4 * word);
    return line[addr[5:0]*8+:8];
  endfunction

  function bit allowed(bit [47:0] addr, byte unsigned value);
    longint key = longint'(addr);
    if (value == base_byte(addr)) return 1'b1;
    if (written.exists(key))
      foreach (written[key][index])
        if (written[key][index] == value) return 1'b1;
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Scoreboard hooks
  // --------------------------------------------------------------------------
  virtual function void request_start(gk_axi_txn txn);
    bit good_part = int'(txn.part) < num_parts;
    if (good_part) pieces[txn.part] += piece_count(txn);
    else bad_part_bursts++;
    if (txn.is_write && good_part)
      for (int beat = 0; beat < txn.beats(); beat++)
        for (int lane = 0; lane < 32; lane++)
          if (txn.wstrb[beat][lane])
            written[longint'(txn.lane_addr(beat, lane))].push_back(txn.wdata[beat][lane*8+:8]);
    if (!is_volatile(txn.addr)) super.request_start(txn);
  endfunction

  virtual function void read_beat(gk_axi_txn txn, int beat);
    if (!is_volatile(txn.addr) && !window_open) begin
      super.read_beat(txn, beat);
      return;
    end
    if (txn.handle >= 0)
      void'(gk_model_pkg::gk_model_rcheck(txn.handle, beat, txn.rdata[beat],
                                          int'(txn.ruser[beat])));
    shadow_read_beat(txn, beat);
  endfunction

  virtual function void read_done(gk_axi_txn txn);
    if (!is_volatile(txn.addr)) super.read_done(txn);
  endfunction

  virtual function void write_done(gk_axi_txn txn);
    bit error_ok = 1'b0;
    if (!is_volatile(txn.addr)) begin
      super.write_done(txn);
      return;
    end
    if (int'(txn.part) >= num_parts) begin
      if (txn.bresp != 2'b10)
        gk_tb::error($sformatf("%s: BRESP %0d for a partition outside the build", txn.sprint(),
                               txn.bresp));
      return;
    end
    for (int beat = 0; beat < txn.beats(); beat++)
      if (error_possible.exists(longint'(txn.beat_addr(beat) >> 8))) error_ok = 1'b1;
    if (txn.bresp != 2'b00 && !(txn.bresp == 2'b10 && error_ok))
      gk_tb::error($sformatf("%s: BRESP %0d with no far error on its subsectors", txn.sprint(),
                             txn.bresp));
  endfunction

  // --------------------------------------------------------------------------
  // Check of one beat against the allowed values
  // --------------------------------------------------------------------------
  function void shadow_read_beat(gk_axi_txn txn, int beat);
    bit [31:0] lanes = txn.lane_mask(beat);
    bit [47:0] addr  = txn.beat_addr(beat);
    longint    sub   = longint'(addr >> 8);
    int        bad   = 0;
    if (beat >= txn.beats()) return;
    shadow_beats++;
    if (int'(txn.part) >= num_parts) begin
      if (txn.rresp[beat] != 2'b10 || txn.ruser[beat] != 1'b0)
        gk_tb::error($sformatf("%s beat %0d: RRESP %0d RUSER %0d for a partition outside the build",
                               txn.sprint(), beat, txn.rresp[beat], txn.ruser[beat]));
      for (int lane = 0; lane < 32; lane++)
        if (lanes[lane] && txn.rdata[beat][lane*8+:8] != 8'h00) bad++;
    end else if (txn.ruser[beat]) begin
      if (!poison_possible.exists(sub))
        gk_tb::error($sformatf("%s beat %0d: poison on a subsector that no far error or poisoned line reached",
                               txn.sprint(), beat));
      if (txn.rresp[beat] == 2'b10 && !error_possible.exists(sub))
        gk_tb::error($sformatf("%s beat %0d: SLVERR with no far read error on its subsector",
                               txn.sprint(), beat));
    end else if (txn.rresp[beat] == 2'b10 && error_possible.exists(sub)) begin
      slverr_unpoisoned++;
      if (slverr_unpoisoned == 1)
        gk_tb::info($sformatf("%s beat %0d: SLVERR without poison after a far read error",
                              txn.sprint(), beat));
    end else begin
      if (txn.rresp[beat] != 2'b00)
        gk_tb::error($sformatf("%s beat %0d: RRESP %0d without poison", txn.sprint(), beat,
                               txn.rresp[beat]));
      for (int lane = 0; lane < 32; lane++)
        if (lanes[lane] && !allowed(txn.lane_addr(beat, lane), txn.rdata[beat][lane*8+:8])) bad++;
    end
    if (bad != 0) begin
      shadow_bad++;
      gk_tb::error($sformatf("%s beat %0d: %0d bytes match no value written since the last quiescent point\n  seen %064h",
                             txn.sprint(), beat, bad, txn.rdata[beat]));
    end
  endfunction

  // Far image of every byte written since the last synchronization, after a
  // whole-cache clean with no traffic
  function int check_far_image(bit volatile_only);
    int wrong = 0;
    foreach (written[key]) begin
      bit [47:0] addr = 48'(key);
      if (volatile_only && !is_volatile(addr)) continue;
      if (far.line_poison(addr) && poison_possible.exists(key >> 8)) continue;
      if (far.line_poison(addr) || !allowed(addr, far.read_byte(addr))) begin
        wrong++;
        if (wrong <= 8)
          gk_tb::error($sformatf("far image: byte %012h holds %02h%s, no value written to it",
                                 addr, far.read_byte(addr), far.line_poison(addr) ? " poisoned" : ""));
      end
    end
    return wrong;
  endfunction

endclass
