// ============================================================================
// gk_near_mem.sv : near-memory model behind one or two AXI ports
// ============================================================================
class gk_near_mem;

  virtual gk_mem_if vif          [2];
  int               num_ports;
  int               addr_bits;
  int               port_bit;

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  int               latency      = 60;
  int               wr_latency   = 60;
  int               ready_pct    = 70;
  bit               never_stall  = 1'b0;
  bit               write_first  = 1'b0;
  int               rd_err_pct   = 0;
  int               wr_err_pct   = 0;
  int               reorder_pct  = 0;
  int               fail_reads;     // SLVERR on the next reads
  int               fail_writes;    // and on the next writes
  bit               ready_after_valid;
  bit [63:0]        seed         = 64'h5eed_0000_0000_0001;
  bit               far_background;

  // --------------------------------------------------------------------------
  // Storage and statistics
  // --------------------------------------------------------------------------
  bit [511:0]       lines        [longint];
  gk_mem_burst      rd_queue     [2][$];
  gk_mem_burst      aw_queue     [2][$];
  gk_mem_burst      b_queue      [2][$];
  bit [511:0]       w_data       [2][$];
  bit [63:0]        w_strb       [2][$];
  bit               w_last       [2][$];
  longint           ar_log       [2][$];
  gk_mem_burst      rd_log       [$];
  gk_mem_burst      wr_log       [$];
  int               reads;
  int               writes;
  longint           read_beats;

  function new(int num_ports, int addr_bits, int port_bit);
    this.num_ports = num_ports;
    this.addr_bits = addr_bits;
    this.port_bit  = port_bit;
  endfunction

  // --------------------------------------------------------------------------
  // Storage access
  // --------------------------------------------------------------------------
  function bit [511:0] read_line(bit [47:0] addr);
    longint key = longint'(addr >> 6);
    bit [511:0] line;
    if (lines.exists(key)) return lines[key];
    if (!far_background) return gk_tb::pattern_line(seed, addr);
    for (int word = 0; word < 16; word++)
      line[word*32+:32] = gk_model_pkg::gk_model_far_default({addr[47:6], 6'd0} + 4 * word);
    return line;
  endfunction

  function void write_line(bit [47:0] addr, bit [511:0] data, bit [63:0] strb);
    bit [511:0] line;
    line = read_line(addr);
    for (int lane = 0; lane < 64; lane++) if (strb[lane]) line[lane*8+:8] = data[lane*8+:8];
    lines[longint'(addr>>6)] = line;
  endfunction

  function void check_addr(int port, gk_mem_burst burst);
    string problem = burst.legality();
    if (problem != "")
      gk_tb::error($sformatf("near port %0d: %s: %s", port, burst.sprint(), problem));
    for (int beat = 0; beat < burst.beats(); beat++) begin
      bit [47:0] a = burst.beat_addr(beat);
      if ((a >> addr_bits) != 0)
        gk_tb::error($sformatf("near port %0d: %s beyond the near address range", port,
                               burst.sprint()));
      if (num_ports == 2 && int'(a[port_bit]) != port)
        gk_tb::error($sformatf("near port %0d: %s belongs to the other near port", port,
                               burst.sprint()));
    end
  endfunction

  function void flush();
    for (int port = 0; port < 2; port++) begin
      rd_queue[port].delete();
      aw_queue[port].delete();
      b_queue[port].delete();
      w_data[port].delete();
      w_strb[port].delete();
      w_last[port].delete();
    end
  endfunction

  function bit ready_now();
    return never_stall || gk_tb::chance(ready_pct);
  endfunction

  task run();
    for (int port = 0; port < num_ports; port++) begin
      automatic int p = port;
      vif[p].arready = 1'b0;
      vif[p].awready = 1'b0;
      vif[p].wready  = 1'b0;
      vif[p].rvalid  = 1'b0;
      vif[p].bvalid  = 1'b0;
      fork
        serve_ar(p);
        serve_r(p);
        serve_aw(p);
        serve_w(p);
        serve_b(p);
      join_none
    end
  endtask

  // --------------------------------------------------------------------------
  // Read path
  // --------------------------------------------------------------------------
  task automatic serve_ar(int port);
    gk_mem_burst burst;
    forever begin
      @(posedge vif[port].clk);
      if (!vif[port].rst_n) begin
        vif[port].arready <= 1'b0;
        continue;
      end
      if (vif[port].arvalid && vif[port].arready) begin
        burst          = new();
        burst.port     = port;
        burst.id       = vif[port].arid;
        burst.addr     = vif[port].araddr;
        burst.len      = vif[port].arlen;
        burst.size     = vif[port].arsize;
        burst.burst    = vif[port].arburst;
        burst.t_accept = gk_tb::cycle;
        burst.t_ready  = gk_tb::cycle + latency;
        burst.resp     = gk_tb::chance(rd_err_pct) ? 2'b10 : 2'b00;
        if (fail_reads > 0) begin
          burst.resp = 2'b10;
          fail_reads--;
        end
        check_addr(port, burst);
        if (!write_first)
          for (int beat = 0; beat < burst.beats(); beat++)
            burst.data.push_back(read_line(burst.beat_addr(beat)));
        ar_log[port].push_back(gk_tb::cycle);
        rd_queue[port].push_back(burst);
        rd_log.push_back(burst);
        reads++;
      end
      vif[port].arready <= ready_now() &&
          (!ready_after_valid || (vif[port].arvalid && !vif[port].arready));
    end
  endtask

  task automatic serve_r(int port);
    gk_mem_burst burst;
    int          beat;
    burst = null;
    beat  = 0;
    forever begin
      @(posedge vif[port].clk);
      if (!vif[port].rst_n) begin
        vif[port].rvalid <= 1'b0;
        burst = null;
        continue;
      end
      if (vif[port].rvalid && vif[port].rready) begin
        beat++;
        read_beats++;
        vif[port].rvalid <= 1'b0;
        if (beat == burst.beats()) begin
          burst.t_done = gk_tb::cycle;
          burst = null;
        end
      end
      if (vif[port].rvalid && !vif[port].rready) continue;
      if (burst == null) begin
        int index = gk_mem_burst::pick(rd_queue[port], reorder_pct);
        if (index >= 0) begin
          burst = rd_queue[port][index];
          rd_queue[port].delete(index);
          beat = 0;
        end
      end
      if (burst != null && (never_stall || gk_tb::chance(ready_pct + 20))) begin
        vif[port].rvalid <= 1'b1;
        vif[port].rid    <= burst.id;
        vif[port].rdata  <= write_first ? read_line(burst.beat_addr(beat)) : burst.data[beat];
        vif[port].rresp  <= burst.resp;
        vif[port].rlast  <= (beat == burst.beats() - 1);
        vif[port].ruser  <= 1'b0;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Write path
  // --------------------------------------------------------------------------
  task automatic serve_aw(int port);
    gk_mem_burst burst;
    forever begin
      @(posedge vif[port].clk);
      if (!vif[port].rst_n) begin
        vif[port].awready <= 1'b0;
        continue;
      end
      if (vif[port].awvalid && vif[port].awready) begin
        burst          = new();
        burst.is_write = 1'b1;
        burst.port     = port;
        burst.id       = vif[port].awid;
        burst.addr     = vif[port].awaddr;
        burst.len      = vif[port].awlen;
        burst.size     = vif[port].awsize;
        burst.burst    = vif[port].awburst;
        burst.t_accept = gk_tb::cycle;
        check_addr(port, burst);
        aw_queue[port].push_back(burst);
      end
      complete_writes(port);
      vif[port].awready <= ready_now() &&
          (!ready_after_valid || (vif[port].awvalid && !vif[port].awready));
    end
  endtask

  task automatic serve_w(int port);
    forever begin
      @(posedge vif[port].clk);
      if (!vif[port].rst_n) begin
        vif[port].wready <= 1'b0;
        continue;
      end
      if (vif[port].wvalid && vif[port].wready) begin
        w_data[port].push_back(vif[port].wdata);
        w_strb[port].push_back(vif[port].wstrb);
        w_last[port].push_back(vif[port].wlast);
      end
      vif[port].wready <= ready_now() &&
          (!ready_after_valid || (vif[port].wvalid && !vif[port].wready));
    end
  endtask

  // Apply a write once its address and every data beat have arrived
  function void complete_writes(int port);
    gk_mem_burst burst;
    while (aw_queue[port].size() > 0 && w_data[port].size() >= aw_queue[port][0].beats()) begin
      burst = aw_queue[port].pop_front();
      for (int beat = 0; beat < burst.beats(); beat++) begin
        bit [511:0] data = w_data[port].pop_front();
        bit [63:0]  strb = w_strb[port].pop_front();
        bit         last = w_last[port].pop_front();
        if (last != (beat == burst.beats() - 1))
          gk_tb::error($sformatf("near port %0d: WLAST=%0d on beat %0d of %s", port, last, beat,
                                 burst.sprint()));
        if ((strb & ~burst.lane_mask(beat)) != 0)
          gk_tb::error($sformatf("near port %0d: strobe outside the beat of %s", port,
                                 burst.sprint()));
        burst.data.push_back(data);
        burst.strb.push_back(strb);
        write_line(burst.beat_addr(beat), data, strb);
      end
      burst.resp    = gk_tb::chance(wr_err_pct) ? 2'b10 : 2'b00;
      if (fail_writes > 0) begin
        burst.resp = 2'b10;
        fail_writes--;
      end
      burst.t_ready = gk_tb::cycle + (write_first ? 1 : wr_latency);
      b_queue[port].push_back(burst);
      wr_log.push_back(burst);
      writes++;
    end
  endfunction

  task automatic serve_b(int port);
    gk_mem_burst burst;
    burst = null;
    forever begin
      @(posedge vif[port].clk);
      if (!vif[port].rst_n) begin
        vif[port].bvalid <= 1'b0;
        burst = null;
        continue;
      end
      if (vif[port].bvalid && vif[port].bready) begin
        burst.t_done = gk_tb::cycle;
        burst = null;
        vif[port].bvalid <= 1'b0;
      end
      if (burst == null && gk_mem_burst::pick(b_queue[port], 0) >= 0) begin
        int index = gk_mem_burst::pick(b_queue[port], reorder_pct);
        if (index < 0) index = 0;
        burst = b_queue[port][index];
        b_queue[port].delete(index);
        vif[port].bvalid <= 1'b1;
        vif[port].bid    <= burst.id;
        vif[port].bresp  <= burst.resp;
      end
    end
  endtask

endclass
