// ============================================================================
// gk_scoreboard.sv : slave-port responses checked against the reference model
// ============================================================================
class gk_scoreboard;

  bit     enabled       = 1'b1;
  bit     exact         = 1'b0;
  int     reads_checked;
  int     writes_checked;
  int     beats_checked;
  int     beats_ambiguous;
  int     bad_beats;

  // --------------------------------------------------------------------------
  // Request start, before the address handshake
  // --------------------------------------------------------------------------
  virtual function void request_start(gk_axi_txn txn);
    int handle;
    if (!enabled) return;
    handle = gk_model_pkg::gk_model_begin(txn.port, int'(txn.part), int'(txn.id),
                                          int'(txn.is_write), longint'(txn.addr), int'(txn.len),
                                          int'(txn.size), int'(txn.burst));
    if (handle < 0) begin
      gk_tb::error($sformatf("model refused %s: %s", txn.sprint(), gk_model_pkg::gk_model_error()));
      return;
    end
    txn.handle = handle;
    if (txn.is_write)
      for (int beat = 0; beat < txn.beats(); beat++)
        if (gk_model_pkg::gk_model_wbeat(handle, beat, txn.wdata[beat], txn.wstrb[beat]) < 0)
          gk_tb::error($sformatf("model refused beat %0d of %s: %s", beat, txn.sprint(),
                                 gk_model_pkg::gk_model_error()));
    if (exact) begin
      txn.pieces = gk_model_pkg::gk_model_exec(handle);
      if (txn.pieces < 0)
        gk_tb::error($sformatf("model exec of %s: %s", txn.sprint(), gk_model_pkg::gk_model_error()));
    end
  endfunction

  function void read_accepted(gk_axi_txn txn);
  endfunction

  function void write_accepted(gk_axi_txn txn);
  endfunction

  // --------------------------------------------------------------------------
  // Read data, checked beat by beat as it arrives
  // --------------------------------------------------------------------------
  virtual function void read_beat(gk_axi_txn txn, int beat);
    int          bad;
    int          unique_value;
    int          resp;
    bit [255:0]  expected;
    int unsigned lanes;
    int          poison;
    if (!enabled || txn.handle < 0 || beat >= txn.beats()) return;
    beats_checked++;
    bad  = gk_model_pkg::gk_model_rcheck(txn.handle, beat, txn.rdata[beat], int'(txn.ruser[beat]));
    resp = gk_model_pkg::gk_model_rresp(txn.handle, beat);
    if (bad != 0) begin
      bad_beats++;
      unique_value = gk_model_pkg::gk_model_rexpect(txn.handle, beat, expected, lanes, poison);
      gk_tb::error($sformatf(
                   "%s beat %0d: %0d bytes or poison wrong\n  seen     %064h poison %0d\n  expected %064h poison %0d lanes %08h%s",
                   txn.sprint(), beat, bad, txn.rdata[beat], txn.ruser[beat], expected, poison,
                   lanes, (unique_value == 1) ? "" : " (newest of several allowed)"));
    end
    if (resp >= 0 && int'(txn.rresp[beat]) != resp)
      gk_tb::error($sformatf("%s beat %0d: RRESP %0d, expected %0d", txn.sprint(), beat,
                             txn.rresp[beat], resp));
  endfunction

  virtual function void read_done(gk_axi_txn txn);
    if (!enabled || txn.handle < 0) return;
    reads_checked++;
    void'(gk_model_pkg::gk_model_done(txn.handle));
  endfunction

  virtual function void write_done(gk_axi_txn txn);
    int resp;
    if (!enabled || txn.handle < 0) return;
    writes_checked++;
    resp = gk_model_pkg::gk_model_resp(txn.handle);
    if (resp >= 0 && int'(txn.bresp) != resp)
      gk_tb::error($sformatf("%s: BRESP %0d, expected %0d", txn.sprint(), txn.bresp, resp));
    void'(gk_model_pkg::gk_model_done(txn.handle));
  endfunction

  function void report();
    gk_tb::info($sformatf("scoreboard: %0d reads, %0d writes, %0d beats checked, %0d wrong",
                          reads_checked, writes_checked, beats_checked, bad_beats));
  endfunction

endclass
