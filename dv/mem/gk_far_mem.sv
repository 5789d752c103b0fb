// ============================================================================
// gk_far_mem.sv : far-memory model with one shared data path
// ============================================================================
class gk_far_mem;

  virtual gk_mem_if vif;

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  int               latency      = 150;
  int               wr_latency   = 150;
  int               turnaround   = 8;
  int               ready_pct    = 70;
  bit               never_stall  = 1'b0;
  int               rd_err_pct   = 0;
  int               wr_err_pct   = 0;
  int               reorder_pct  = 0;
  bit               ready_after_valid;
  bit               hold_arready;
  bit               hold_bvalid;
  bit               err_lines    [longint];
  bit [3:0]         err_once     [longint];

  // --------------------------------------------------------------------------
  // Storage and statistics
  // --------------------------------------------------------------------------
  bit [511:0]       lines        [longint];
  bit               poison       [longint];
  gk_mem_burst      rd_queue     [$];
  gk_mem_burst      aw_queue     [$];
  gk_mem_burst      b_queue      [$];
  bit [511:0]       w_data       [$];
  bit [63:0]        w_strb       [$];
  bit               w_last       [$];
  bit               w_user       [$];
  gk_mem_burst      rd_log       [$];
  gk_mem_burst      wr_log       [$];
  longint           rd_bytes;
  longint           wr_bytes;
  longint           busy_cycles;
  int               turnarounds;

  // Data path state
  bit               dir_write;
  longint           idle_until;
  gk_mem_burst      r_burst;
  int               r_beat;

  function new(virtual gk_mem_if vif);
    this.vif = vif;
  endfunction

  // --------------------------------------------------------------------------
  // Image
  // --------------------------------------------------------------------------
  // Lines never written hold the reference model's background pattern
  function bit [511:0] read_line(bit [47:0] addr);
    bit [511:0] line;
    bit [ 47:0] base;
    longint     key = longint'(addr >> 6);
    if (lines.exists(key)) return lines[key];
    base = {addr[47:6], 6'd0};
    for (int word = 0; word < 16; word++)
      line[word*32+:32] = gk_model_pkg::gk_model_far_default(longint'(base) + 4 * word);
    return line;
  endfunction

  function bit [7:0] read_byte(bit [47:0] addr);
    bit [511:0] line = read_line(addr);
    return line[addr[5:0]*8+:8];
  endfunction

  function bit line_poison(bit [47:0] addr);
    longint key = longint'(addr >> 6);
    return poison.exists(key) ? poison[key] : 1'b0;
  endfunction

  function void write_line(bit [47:0] addr, bit [511:0] data, bit [63:0] strb, bit user);
    bit [511:0] line;
    if (strb == 0) return;
    line = read_line(addr);
    for (int lane = 0; lane < 64; lane++) if (strb[lane]) line[lane*8+:8] = data[lane*8+:8];
    lines[longint'(addr>>6)]  = line;
    poison[longint'(addr>>6)] = user;
  endfunction

  function void inject_error(bit [47:0] addr);
    err_lines[longint'(addr >> 6)] = 1'b1;
  endfunction

  // SLVERR on chosen 64-byte beats of the next read of one subsector
  function void inject_read_error(bit [47:0] addr, bit [3:0] beats);
    err_once[longint'(addr >> 8)] = beats;
  endfunction

  function bit [1:0] burst_resp(gk_mem_burst burst, int pct);
    for (int beat = 0; beat < burst.beats(); beat++)
      if (err_lines.exists(longint'(burst.beat_addr(beat) >> 6))) return 2'b10;
    return gk_tb::chance(pct) ? 2'b10 : 2'b00;
  endfunction

  function void check(gk_mem_burst burst);
    string problem = burst.legality();
    if (problem != "") gk_tb::error($sformatf("far port: %s: %s", burst.sprint(), problem));
  endfunction

  // Writes whose data has all arrived still complete across a reset of the
  // cache, as a real memory controller would finish them.
  function void flush();
    complete_writes();
    foreach (b_queue[index])
      if (b_queue[index].resp == 2'b00)
        for (int beat = 0; beat < b_queue[index].beats(); beat++)
          write_line(b_queue[index].beat_addr(beat), b_queue[index].data[beat],
                     b_queue[index].strb[beat], b_queue[index].poison[beat]);
    rd_queue.delete();
    aw_queue.delete();
    b_queue.delete();
    w_data.delete();
    w_strb.delete();
    w_last.delete();
    w_user.delete();
    r_burst = null;
  endfunction

  function bit ready_now();
    return never_stall || gk_tb::chance(ready_pct);
  endfunction

  task run();
    vif.arready = 1'b0;
    vif.awready = 1'b0;
    vif.wready  = 1'b0;
    vif.rvalid  = 1'b0;
    vif.bvalid  = 1'b0;
    fork
      serve_addr();
      serve_data();
      serve_b();
    join_none
  endtask

  // --------------------------------------------------------------------------
  // Address channels
  // --------------------------------------------------------------------------
  task automatic serve_addr();
    gk_mem_burst burst;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.arready <= 1'b0;
        vif.awready <= 1'b0;
        continue;
      end
      if (vif.arvalid && vif.arready) begin
        burst          = new();
        burst.id       = vif.arid;
        burst.addr     = vif.araddr;
        burst.len      = vif.arlen;
        burst.size     = vif.arsize;
        burst.burst    = vif.arburst;
        burst.t_accept = gk_tb::cycle;
        burst.t_ready  = gk_tb::cycle + latency;
        check(burst);
        burst.resp = burst_resp(burst, rd_err_pct);
        for (int beat = 0; beat < burst.beats(); beat++) begin
          bit [47:0] a   = burst.beat_addr(beat);
          longint    key = longint'(a >> 8);
          burst.data.push_back(read_line(a));
          burst.poison.push_back(line_poison(a));
          burst.beat_resp.push_back((err_once.exists(key) && err_once[key][a[7:6]]) ? 2'b10 :
                                    burst.resp);
        end
        if (err_once.exists(longint'(burst.addr >> 8))) err_once.delete(longint'(burst.addr >> 8));
        rd_queue.push_back(burst);
        rd_log.push_back(burst);
      end
      if (vif.awvalid && vif.awready) begin
        burst          = new();
        burst.is_write = 1'b1;
        burst.id       = vif.awid;
        burst.addr     = vif.awaddr;
        burst.len      = vif.awlen;
        burst.size     = vif.awsize;
        burst.burst    = vif.awburst;
        burst.t_accept = gk_tb::cycle;
        check(burst);
        aw_queue.push_back(burst);
      end
      vif.arready <= ready_now() && (!ready_after_valid || (vif.arvalid && !vif.arready)) &&
                     !hold_arready;
      vif.awready <= ready_now() && (!ready_after_valid || (vif.awvalid && !vif.awready));
    end
  endtask

  // --------------------------------------------------------------------------
  // Shared data path
  // --------------------------------------------------------------------------
  task automatic serve_data();
    bit read_work;
    bit write_work;
    bit want_write;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.rvalid <= 1'b0;
        vif.wready <= 1'b0;
        r_burst    = null;
        idle_until = 0;
        continue;
      end

      // Transfers of the cycle just ended
      if (vif.rvalid && vif.rready) begin
        r_beat++;
        rd_bytes += 64;
        if (r_beat == r_burst.beats()) begin
          r_burst.t_done = gk_tb::cycle;
          r_burst = null;
        end
      end
      if (vif.wvalid && vif.wready) begin
        w_data.push_back(vif.wdata);
        w_strb.push_back(vif.wstrb);
        w_last.push_back(vif.wlast);
        w_user.push_back(vif.wuser);
        wr_bytes += 64;
      end
      complete_writes();

      if ((vif.rvalid && vif.rready) || (vif.wvalid && vif.wready)) busy_cycles++;
      vif.wready <= 1'b0;

      // A beat already offered stays on the bus
      if (vif.rvalid && !vif.rready) continue;
      vif.rvalid <= 1'b0;

      if (r_burst == null) begin
        int index = gk_mem_burst::pick(rd_queue, reorder_pct);
        if (index >= 0) begin
          r_burst = rd_queue[index];
          rd_queue.delete(index);
          r_beat = 0;
        end
      end
      read_work  = (r_burst != null);
      write_work = vif.wvalid && !vif.wready;
      if (!write_work) write_work = vif.wvalid && vif.wready && !vif.wlast;

      // Direction and turnaround
      if (gk_tb::cycle < idle_until) continue;
      want_write = dir_write;
      if (dir_write && !write_work && read_work) want_write = 1'b0;
      if (!dir_write && !read_work && write_work) want_write = 1'b1;
      if (want_write != dir_write) begin
        dir_write  = want_write;
        idle_until = gk_tb::cycle + turnaround;
        turnarounds++;
        continue;
      end
      if (!never_stall && !gk_tb::chance(ready_pct + 20)) continue;

      if (!dir_write && read_work) begin
        vif.rvalid <= 1'b1;
        vif.rid    <= r_burst.id;
        vif.rdata  <= r_burst.data[r_beat];
        vif.ruser  <= r_burst.poison[r_beat];
        vif.rresp  <= r_burst.beat_resp[r_beat];
        vif.rlast  <= (r_beat == r_burst.beats() - 1);
      end else if (dir_write) begin
        vif.wready <= 1'b1;
      end
    end
  endtask

  function void complete_writes();
    gk_mem_burst burst;
    while (aw_queue.size() > 0 && w_data.size() >= aw_queue[0].beats()) begin
      burst = aw_queue.pop_front();
      for (int beat = 0; beat < burst.beats(); beat++) begin
        bit last = w_last.pop_front();
        burst.data.push_back(w_data.pop_front());
        burst.strb.push_back(w_strb.pop_front());
        burst.poison.push_back(w_user.pop_front());
        if (last != (beat == burst.beats() - 1))
          gk_tb::error($sformatf("far port: WLAST=%0d on beat %0d of %s", last, beat,
                                 burst.sprint()));
        if ((burst.strb[beat] & ~burst.lane_mask(beat)) != 0)
          gk_tb::error($sformatf("far port: strobe outside the beat of %s", burst.sprint()));
      end
      burst.resp    = burst_resp(burst, wr_err_pct);
      burst.t_ready = gk_tb::cycle + wr_latency;
      b_queue.push_back(burst);
      wr_log.push_back(burst);
    end
  endfunction

  // --------------------------------------------------------------------------
  // B channel, write data is committed when its response is offered
  // --------------------------------------------------------------------------
  task automatic serve_b();
    gk_mem_burst burst;
    burst = null;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.bvalid <= 1'b0;
        burst = null;
        continue;
      end
      if (vif.bvalid && vif.bready) begin
        burst.t_done = gk_tb::cycle;
        burst = null;
        vif.bvalid <= 1'b0;
      end
      // A held B also holds back the commit of its write data
      if (burst == null && !hold_bvalid && gk_mem_burst::pick(b_queue, 0) >= 0) begin
        int index = gk_mem_burst::pick(b_queue, reorder_pct);
        if (index < 0) index = 0;
        burst = b_queue[index];
        b_queue.delete(index);
        if (burst.resp == 2'b00)
          for (int beat = 0; beat < burst.beats(); beat++)
            write_line(burst.beat_addr(beat), burst.data[beat], burst.strb[beat],
                       burst.poison[beat]);
        vif.bvalid <= 1'b1;
        vif.bid    <= burst.id;
        vif.bresp  <= burst.resp;
      end
    end
  endtask

endclass
