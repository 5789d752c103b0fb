// ============================================================================
// gk_axi_master.sv : AXI4 master agent for one slave port
// ============================================================================
typedef class gk_scoreboard;

class gk_axi_master;

  virtual gk_axi_if vif;
  int               port;
  gk_scoreboard     sb;

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  int               addr_gap_max    = 2;
  int               w_gap_pct       = 10;
  int               rready_pct      = 80;
  int               bready_pct      = 80;
  int               max_outstanding = 48;
  bit               ready_after_valid;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  gk_axi_txn        ar_pending      [$];
  gk_axi_txn        aw_pending      [$];
  gk_axi_txn        w_pending       [$];
  gk_axi_txn        rd_inflight     [int][$];
  gk_axi_txn        wr_inflight     [int][$];
  int               outstanding;
  int               reads_done;
  longint           r_beats;
  int               writes_done;
  longint           last_progress;
  longint           ar_times        [$];
  longint           read_latency    [$];
  int               epoch;

  function new(virtual gk_axi_if vif, int port);
    this.vif  = vif;
    this.port = port;
  endfunction

  // --------------------------------------------------------------------------
  // Test interface
  // --------------------------------------------------------------------------
  task automatic send(gk_axi_txn txn);
    while (outstanding >= max_outstanding) @(posedge vif.clk);
    txn.port     = port;
    txn.t_queued = gk_tb::cycle;
    outstanding++;
    if (txn.is_write) begin
      aw_pending.push_back(txn);
      w_pending.push_back(txn);
    end else begin
      ar_pending.push_back(txn);
    end
  endtask

  task automatic wait_txn(gk_axi_txn txn);
    int my_epoch = epoch;
    while (!txn.done && epoch == my_epoch) @(posedge vif.clk);
  endtask

  task automatic execute(gk_axi_txn txn);
    send(txn);
    wait_txn(txn);
  endtask

  task automatic wait_idle();
    while (outstanding != 0) @(posedge vif.clk);
  endtask

  // Read latency from the AR handshake to the last beat, at a percentile
  function longint latency_percentile(int percent);
    longint sorted[$];
    int     index;
    if (read_latency.size() == 0) return 0;
    sorted = read_latency;
    sorted.sort();
    index = (sorted.size() * percent + 99) / 100 - 1;
    return sorted[(index < 0) ? 0 : index];
  endfunction

  // Drop everything in flight, used when reset is asserted under traffic
  function void flush();
    ar_pending.delete();
    aw_pending.delete();
    w_pending.delete();
    rd_inflight.delete();
    wr_inflight.delete();
    outstanding = 0;
    epoch++;
  endfunction

  function void set_quiet_backpressure();
    addr_gap_max = 0;
    w_gap_pct    = 0;
    rready_pct   = 100;
    bready_pct   = 100;
  endfunction

  task run();
    vif.arvalid = 1'b0;
    vif.awvalid = 1'b0;
    vif.wvalid  = 1'b0;
    vif.rready  = 1'b0;
    vif.bready  = 1'b0;
    fork
      drive_ar();
      drive_aw();
      drive_w();
      take_r();
      take_b();
    join_none
  endtask

  // --------------------------------------------------------------------------
  // AR channel
  // --------------------------------------------------------------------------
  task automatic drive_ar();
    gk_axi_txn current;
    int        gap;
    current = null;
    gap     = 0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.arvalid <= 1'b0;
        current = null;
        gap     = 0;
        continue;
      end
      if (current != null && vif.arvalid && vif.arready) begin
        current.t_addr = gk_tb::cycle;
        ar_times.push_back(gk_tb::cycle);
        rd_inflight[current.id].push_back(current);
        gk_tb::debug($sformatf("port %0d: AR %s", port, current.sprint()));
        if (sb != null) sb.read_accepted(current);
        current = null;
        vif.arvalid <= 1'b0;
        gap = $urandom_range(addr_gap_max);
      end
      if (current == null && gap > 0) begin
        gap--;
      end else if (current == null && ar_pending.size() > 0) begin
        current = ar_pending.pop_front();
        if (sb != null) sb.request_start(current);
        vif.arvalid <= 1'b1;
        vif.arid    <= current.id;
        vif.araddr  <= current.addr;
        vif.arlen   <= current.len;
        vif.arsize  <= current.size;
        vif.arburst <= current.burst;
        vif.arlock  <= current.lock;
        vif.arcache <= 4'($urandom());
        vif.arprot  <= 3'($urandom());
        vif.arqos   <= 4'($urandom());
        vif.aruser  <= current.part;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // AW channel
  // --------------------------------------------------------------------------
  task automatic drive_aw();
    gk_axi_txn current;
    int        gap;
    current = null;
    gap     = 0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.awvalid <= 1'b0;
        current = null;
        gap     = 0;
        continue;
      end
      if (current != null && vif.awvalid && vif.awready) begin
        current.t_addr = gk_tb::cycle;
        wr_inflight[current.id].push_back(current);
        gk_tb::debug($sformatf("port %0d: AW %s", port, current.sprint()));
        if (sb != null) sb.write_accepted(current);
        current = null;
        vif.awvalid <= 1'b0;
        gap = $urandom_range(addr_gap_max);
      end
      if (current == null && gap > 0) begin
        gap--;
      end else if (current == null && aw_pending.size() > 0) begin
        current = aw_pending.pop_front();
        if (sb != null) sb.request_start(current);
        vif.awvalid <= 1'b1;
        vif.awid    <= current.id;
        vif.awaddr  <= current.addr;
        vif.awlen   <= current.len;
        vif.awsize  <= current.size;
        vif.awburst <= current.burst;
        vif.awlock  <= current.lock;
        vif.awcache <= 4'($urandom());
        vif.awprot  <= 3'($urandom());
        vif.awqos   <= 4'($urandom());
        vif.awuser  <= current.part;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // W channel
  // --------------------------------------------------------------------------
  task automatic drive_w();
    gk_axi_txn current;
    int        beat;
    current = null;
    beat    = 0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.wvalid <= 1'b0;
        current = null;
        continue;
      end
      if (current != null && vif.wvalid && vif.wready) begin
        beat++;
        vif.wvalid <= 1'b0;
        if (beat == current.beats()) begin
          current.t_wlast = gk_tb::cycle;
          current = null;
        end
      end
      if (current == null && w_pending.size() > 0) begin
        current = w_pending.pop_front();
        beat    = 0;
      end
      if (current != null && !(vif.wvalid && !vif.wready) && !gk_tb::chance(w_gap_pct)) begin
        vif.wvalid <= 1'b1;
        vif.wdata  <= current.wdata[beat];
        vif.wstrb  <= current.wstrb[beat];
        vif.wlast  <= (beat == current.beats() - 1);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // R channel
  // --------------------------------------------------------------------------
  task automatic take_r();
    gk_axi_txn txn;
    int        id;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.rready <= 1'b0;
        continue;
      end
      if (vif.rvalid && vif.rready) begin
        id            = int'(vif.rid);
        last_progress = gk_tb::cycle;
        r_beats++;
        if (!rd_inflight.exists(id) || rd_inflight[id].size() == 0) begin
          gk_tb::error($sformatf("port %0d: R beat with ID %02h and no read outstanding", port, id));
        end else begin
          txn = rd_inflight[id][0];
          if (txn.rdata.size() == 0) txn.t_first = gk_tb::cycle;
          txn.rdata.push_back(vif.rdata);
          txn.rresp.push_back(vif.rresp);
          txn.ruser.push_back(vif.ruser);
          if (sb != null) sb.read_beat(txn, txn.rdata.size() - 1);
          if (vif.rlast != (txn.rdata.size() == txn.beats()))
            gk_tb::error($sformatf("port %0d: RLAST=%0d on beat %0d of %s", port, vif.rlast,
                                   txn.rdata.size() - 1, txn.sprint()));
          if (vif.rlast || txn.rdata.size() == txn.beats()) begin
            void'(rd_inflight[id].pop_front());
            txn.t_done = gk_tb::cycle;
            txn.done   = 1'b1;
            read_latency.push_back(txn.t_done - txn.t_addr);
            outstanding--;
            reads_done++;
            gk_tb::debug($sformatf("port %0d: R done %s", port, txn.sprint()));
            if (sb != null) sb.read_done(txn);
          end
        end
      end
      vif.rready <= gk_tb::chance(rready_pct) &&
          (!ready_after_valid || (vif.rvalid && !vif.rready));
    end
  endtask

  // --------------------------------------------------------------------------
  // B channel
  // --------------------------------------------------------------------------
  task automatic take_b();
    gk_axi_txn txn;
    int        id;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.bready <= 1'b0;
        continue;
      end
      if (vif.bvalid && vif.bready) begin
        id            = int'(vif.bid);
        last_progress = gk_tb::cycle;
        if (!wr_inflight.exists(id) || wr_inflight[id].size() == 0) begin
          gk_tb::error($sformatf("port %0d: B with ID %02h and no write outstanding", port, id));
        end else begin
          txn = wr_inflight[id].pop_front();
          if (txn.t_wlast == 0)
            gk_tb::error($sformatf("port %0d: B before the last W beat of %s", port, txn.sprint()));
          txn.bresp  = vif.bresp;
          txn.t_done = gk_tb::cycle;
          txn.done   = 1'b1;
          outstanding--;
          writes_done++;
          gk_tb::debug($sformatf("port %0d: B done %s", port, txn.sprint()));
          if (sb != null) sb.write_done(txn);
        end
      end
      vif.bready <= gk_tb::chance(bready_pct) &&
          (!ready_after_valid || (vif.bvalid && !vif.bready));
    end
  endtask

endclass
