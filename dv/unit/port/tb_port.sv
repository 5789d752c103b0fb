// ============================================================================
// tb_port.sv : slave port unit testbench
// ============================================================================
`include "gk_defs.vh"

/* verilator lint_off DECLFILENAME */
package tb_port_pkg;

  typedef class burst_c;

  // ==========================================================================
  // Piece of a burst within one subsector
  // ==========================================================================
  class piece_c;
    burst_c      owner;
    int          index;
    bit [39:0]   ssaddr;
    bit [1:0]    beat_first;
    bit [1:0]    beat_last;
    bit          full;
    int          last_beat;
    bit [2047:0] wdata;
    bit [255:0]  wstrb;
    bit [6:0]    tag;
    bit          sent;

    // read return
    bit [511:0]  rdata   [4];
    bit [1:0]    rresp   [4];
    bit          poison  [4];
    bit          returned[4];
    int          rsp_left;
    int          r_left;

    // write completion
    int          wdb_next;
    bit          merged;
    bit [1:0]    wresp;
    bit          done;
  endclass

  // ==========================================================================
  // AXI burst with its expected pieces and data
  // ==========================================================================
  class burst_c;
    int          serial;
    bit          write;
    bit [7:0]    id;
    bit [47:0]   addr;
    bit [7:0]    len;
    bit [2:0]    size;
    bit [1:0]    kind;
    bit [3:0]    part;
    bit          bad;
    bit [47:0]   beat_addr [$];
    bit [31:0]   lanes     [$];
    int          beat_piece[$];
    bit [255:0]  wdata     [$];
    bit [31:0]   wstrb     [$];
    bit [255:0]  rexp      [$];
    longint      wbeat_cycle[$];
    piece_c      pieces    [$];
    bit          addr_done;
    int          pieces_sent;
    int          pieces_done;
    int          rbeats;
    longint      ar_cycle;
    longint      first_take;
    bit [63:0]   footprint [bit [41:0]];
  endclass

  class rsp_item_c;
    piece_c p;
    int     beat;
    longint due;
  endclass

  class wdone_item_c;
    piece_c p;
    longint due;
    bit [1:0] resp;
  endclass

endpackage
/* verilator lint_on DECLFILENAME */

module tb_port;

  import tb_port_pkg::*;

  // ==========================================================================
  // Build constants
  // ==========================================================================
  localparam int NUM_PART   = `GK_NUM_PART;
  localparam int WEIGHT_W   = `GK_WEIGHT_W;
  localparam int TAGS       = `GK_PORT_TAGS;
  localparam int WATCHDOG   = 20000;
  localparam int MAX_ERRORS = 20;

  localparam bit [1:0] BURST_FIXED = `GK_BURST_FIXED;
  localparam bit [1:0] BURST_INCR  = `GK_BURST_INCR;
  localparam bit [1:0] BURST_WRAP  = `GK_BURST_WRAP;
  localparam bit [1:0] RESP_OKAY   = `GK_RESP_OKAY;
  localparam bit [1:0] RESP_SLVERR = `GK_RESP_SLVERR;
  localparam bit [1:0] RESP_DECERR = `GK_RESP_DECERR;

  // ==========================================================================
  // Clock, reset and DUT signals
  // ==========================================================================
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                               rst_n;
  logic                               init_busy;

  logic                               s_awvalid;
  logic                               s_awready;
  logic [`GK_ID_W-1:0]                s_awid;
  logic [`GK_ADDR_W-1:0]              s_awaddr;
  logic [7:0]                         s_awlen;
  logic [2:0]                         s_awsize;
  logic [1:0]                         s_awburst;
  logic [`GK_PART_W-1:0]              s_awuser;
  logic                               s_wvalid;
  logic                               s_wready;
  logic [`GK_SP_DATA_W-1:0]           s_wdata;
  logic [`GK_SP_STRB_W-1:0]           s_wstrb;
  logic                               s_wlast;
  logic                               s_bvalid;
  logic                               s_bready;
  logic [`GK_ID_W-1:0]                s_bid;
  logic [1:0]                         s_bresp;
  logic                               s_arvalid;
  logic                               s_arready;
  logic [`GK_ID_W-1:0]                s_arid;
  logic [`GK_ADDR_W-1:0]              s_araddr;
  logic [7:0]                         s_arlen;
  logic [2:0]                         s_arsize;
  logic [1:0]                         s_arburst;
  logic [`GK_PART_W-1:0]              s_aruser;
  logic                               s_rvalid;
  logic                               s_rready;
  logic [`GK_ID_W-1:0]                s_rid;
  logic [`GK_SP_DATA_W-1:0]           s_rdata;
  logic [1:0]                         s_rresp;
  logic                               s_rlast;
  logic                               s_ruser;

  logic [NUM_PART*WEIGHT_W-1:0]       cfg_weight;
  logic [NUM_PART-1:0]                alloc_ok;
  logic [NUM_PART-1:0]                want;
  logic                               load_valid;
  logic [`GK_PART_W-1:0]              load_part;

  logic                               req_valid;
  logic                               req_ready;
  logic                               req_write;
  logic [`GK_SSADDR_W-1:0]            req_ssaddr;
  logic [`GK_PART_W-1:0]              req_part;
  logic [`GK_PORT_TAG_W-1:0]          req_tag;
  logic [`GK_BEAT_W-1:0]              req_beat_first;
  logic [`GK_BEAT_W-1:0]              req_beat_last;
  logic                               req_full;

  logic                               rsp_valid;
  logic                               rsp_ready;
  logic [`GK_PORT_TAG_W-1:0]          rsp_tag;
  logic [`GK_BEAT_W-1:0]              rsp_beat;
  logic [`GK_MP_DATA_W-1:0]           rsp_data;
  logic                               rsp_poison;
  logic [1:0]                         rsp_resp;

  logic                               wdb_rd_valid;
  logic [`GK_PORT_TAG_W-1:0]          wdb_rd_tag;
  logic [`GK_BEAT_W-1:0]              wdb_rd_beat;
  logic [`GK_MP_DATA_W-1:0]           wdb_rd_data;
  logic [`GK_MP_STRB_W-1:0]           wdb_rd_strb;
  logic                               wdone_valid;
  logic [`GK_PORT_TAG_W-1:0]          wdone_tag;
  logic [1:0]                         wdone_resp;

  logic                               idle;

  gk_slave_port #(
      .NUM_PART(NUM_PART)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_busy     (init_busy),
      .s_awvalid     (s_awvalid),
      .s_awready     (s_awready),
      .s_awid        (s_awid),
      .s_awaddr      (s_awaddr),
      .s_awlen       (s_awlen),
      .s_awsize      (s_awsize),
      .s_awburst     (s_awburst),
      .s_awuser      (s_awuser),
      .s_wvalid      (s_wvalid),
      .s_wready      (s_wready),
      .s_wdata       (s_wdata),
      .s_wstrb       (s_wstrb),
      .s_wlast       (s_wlast),
      .s_bvalid      (s_bvalid),
      .s_bready      (s_bready),
      .s_bid         (s_bid),
      .s_bresp       (s_bresp),
      .s_arvalid     (s_arvalid),
      .s_arready     (s_arready),
      .s_arid        (s_arid),
      .s_araddr      (s_araddr),
      .s_arlen       (s_arlen),
      .s_arsize      (s_arsize),
      .s_arburst     (s_arburst),
      .s_aruser      (s_aruser),
      .s_rvalid      (s_rvalid),
      .s_rready      (s_rready),
      .s_rid         (s_rid),
      .s_rdata       (s_rdata),
      .s_rresp       (s_rresp),
      .s_rlast       (s_rlast),
      .s_ruser       (s_ruser),
      .cfg_weight    (cfg_weight),
      .port_ok       (alloc_ok),
      .want          (want),
      .load_valid    (load_valid),
      .load_part     (load_part),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req_write     (req_write),
      .req_ssaddr    (req_ssaddr),
      .req_part      (req_part),
      .req_tag       (req_tag),
      .req_beat_first(req_beat_first),
      .req_beat_last (req_beat_last),
      .req_full      (req_full),
      .rsp_valid     (rsp_valid),
      .rsp_ready     (rsp_ready),
      .rsp_tag       (rsp_tag),
      .rsp_beat      (rsp_beat),
      .rsp_data      (rsp_data),
      .rsp_poison    (rsp_poison),
      .rsp_resp      (rsp_resp),
      .wdb_rd_valid  (wdb_rd_valid),
      .wdb_rd_tag    (wdb_rd_tag),
      .wdb_rd_beat   (wdb_rd_beat),
      .wdb_rd_data   (wdb_rd_data),
      .wdb_rd_strb   (wdb_rd_strb),
      .wdone_valid   (wdone_valid),
      .wdone_tag     (wdone_tag),
      .wdone_resp    (wdone_resp),
      .idle          (idle)
  );

  // ==========================================================================
  // Test knobs
  // ==========================================================================
  int unsigned ar_pct         = 80;
  int unsigned aw_pct         = 80;
  int unsigned w_pct          = 80;
  int unsigned rready_pct     = 80;
  int unsigned bready_pct     = 80;
  int unsigned req_ready_pct  = 70;
  int unsigned stall_pct      = 0;
  int unsigned rsp_pct        = 80;
  int unsigned rsp_lat_max    = 40;
  int unsigned wdb_pct        = 70;
  int unsigned wdone_lat_max  = 40;
  int unsigned err_pct        = 2;
  int unsigned poison_pct     = 2;
  int unsigned alloc_off_rate = 300;
  int unsigned alloc_on_rate  = 20;
  bit          hold_rready    = 1'b0;
  bit          hold_req_ready = 1'b0;
  bit          hold_rsp       = 1'b0;
  bit          rsp_young_first = 1'b0;
  bit          alloc_random   = 1'b1;
  bit          use_decerr     = 1'b1;
  bit          trace          = 1'b0;
  bit          allow_swap     = 1'b0;
  bit          bound_mode     = 1'b0;
  bit [15:0]   alloc_force    = '1;

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================
  longint      cycle;
  longint      last_progress;
  int          errors;
  int          serial;
  string       test_name;
  int unsigned seed;

  burst_c      inflight  [$];
  burst_c      ar_q      [$];
  burst_c      aw_q      [$];
  burst_c      w_q       [$];
  burst_c      rid_q     [256][$];
  burst_c      bid_q     [256][$];
  burst_c      rd_unsent [256][$];
  burst_c      wr_unsent [256][$];
  piece_c      rd_pq     [16][$];
  piece_c      wr_pq     [16][$];
  piece_c      rd_tag_busy[TAGS];
  piece_c      wr_tag_busy[TAGS];
  rsp_item_c   rsp_pend  [$];
  piece_c      wr_pend   [$];
  wdone_item_c wdone_pend[$];
  int          req_log   [$];
  int          stat_kind [4];
  int          stat_pieces[2];
  int          stat_full;
  int          stat_bad;
  int          stat_narrow;

  bit [511:0]  far_img   [bit [41:0]];
  bit [511:0]  ref_img   [bit [41:0]];

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  // Every process draws from its own stream, selected on entry, so the
  // stimulus of a seed does not depend on the order the processes run in.
  localparam int STREAMS = 9;
  bit [63:0] rng_state[STREAMS];
  int        rng_stream;

  function automatic int unsigned rnd32();
    bit [63:0] x = rng_state[rng_stream];
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    rng_state[rng_stream] = x;
    return x[31:0];
  endfunction

  function automatic int unsigned rnd(int unsigned n);
    return (n == 0) ? 0 : rnd32() % n;
  endfunction

  function automatic bit chance(int unsigned pct);
    return rnd(100) < pct;
  endfunction

  function automatic bit [255:0] rnd256();
    bit [255:0] v;
    for (int i = 0; i < 8; i++) v[i*32+:32] = rnd32();
    return v;
  endfunction

  // ==========================================================================
  // Error reporting
  // ==========================================================================
  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR %0t cycle %0d: %s", $time, cycle, msg);
    if (errors == MAX_ERRORS) $display("ERROR limit reached, further errors counted only");
  endfunction

  // ==========================================================================
  // Memory images
  // ==========================================================================
  // Bytes never written hold a fixed function of their address, shared by
  // the tracker stand-in image and the expected image.
  function automatic bit [511:0] seed_block(bit [41:0] blk);
    bit [511:0] v;
    bit [31:0]  h;
    for (int i = 0; i < 16; i++) begin
      h = blk[31:0] * 32'h9E3779B1 ^ {22'd0, blk[41:32]} * 32'h85EBCA6B ^ i * 32'hC2B2AE35;
      h = h ^ (h >> 15);
      v[i*32+:32] = h * 32'h27D4EB2F;
    end
    return v;
  endfunction

  function automatic bit [511:0] far_get(bit [41:0] blk);
    return far_img.exists(blk) ? far_img[blk] : seed_block(blk);
  endfunction

  function automatic bit [511:0] ref_get(bit [41:0] blk);
    return ref_img.exists(blk) ? ref_img[blk] : seed_block(blk);
  endfunction

  function automatic bit [511:0] merge(bit [511:0] old, bit [511:0] data, bit [63:0] strb);
    for (int i = 0; i < 64; i++) if (strb[i]) old[i*8+:8] = data[i*8+:8];
    return old;
  endfunction

  // ==========================================================================
  // Burst planning
  // ==========================================================================
  function automatic bit [31:0] lane_mask(bit [47:0] a, int unsigned nbytes);
    bit [47:0] aligned = a & ~(48'(nbytes) - 48'd1);
    int        lo = int'(a[4:0]);
    int        hi = int'(aligned[4:0]) + int'(nbytes) - 1;
    bit [31:0] m = '0;
    for (int l = lo; l <= hi; l++) m[l] = 1'b1;
    return m;
  endfunction

  // Split into pieces at each subsector change and where a WRAP burst
  // returns to the bottom of its window, so every piece starts at its
  // critical beat.
  function automatic void plan_burst(burst_c b);
    int unsigned nbytes = 1 << b.size;
    bit [47:0]   total = 48'(b.len + 1) * 48'(nbytes);
    bit [47:0]   aligned = b.addr & ~(48'(nbytes) - 48'd1);
    bit [47:0]   wrap_lo = b.addr & ~(total - 48'd1);
    bit [47:0]   a;
    bit [47:0]   prev;
    bit [31:0]   m;
    bit [63:0]   bm;
    piece_c      p;

    b.bad = (int'(b.part) >= NUM_PART);
    for (int n = 0; n <= int'(b.len); n++) begin
      case (b.kind)
        BURST_FIXED: a = b.addr;
        BURST_WRAP:  a = wrap_lo + ((b.addr - wrap_lo + 48'(n) * 48'(nbytes)) % total);
        default:     a = (n == 0) ? b.addr : aligned + 48'(n) * 48'(nbytes);
      endcase
      m  = lane_mask(a, nbytes);
      bm = a[5] ? {m, 32'd0} : {32'd0, m};
      b.beat_addr.push_back(a);
      b.lanes.push_back(m);
      if (b.footprint.exists(a[47:6])) b.footprint[a[47:6]] |= bm;
      else b.footprint[a[47:6]] = bm;

      if (!b.bad) begin
        if (n == 0 || a[47:8] != prev[47:8] || (b.kind == BURST_WRAP && a < prev)) begin
          p            = new;
          p.owner      = b;
          p.index      = b.pieces.size();
          p.ssaddr     = a[47:8];
          p.beat_first = a[7:6];
          p.beat_last  = a[7:6];
          b.pieces.push_back(p);
        end
        if (a[7:6] < p.beat_first) p.beat_first = a[7:6];
        if (a[7:6] > p.beat_last) p.beat_last = a[7:6];
        p.last_beat = n;
        p.r_left++;
        b.beat_piece.push_back(p.index);
      end
      prev = a;
    end
  endfunction

  // Strobe modes: all valid lanes, random, sparse, none
  function automatic void fill_write(burst_c b, int mode);
    bit [31:0]  s;
    bit [255:0] d;
    piece_c     p;
    int         off;
    for (int n = 0; n <= int'(b.len); n++) begin
      d = rnd256();
      case (mode)
        0:       s = b.lanes[n];
        1:       s = b.lanes[n] & rnd32();
        2:       s = b.lanes[n] & rnd32() & rnd32() & rnd32();
        default: s = chance(50) ? 32'd0 : b.lanes[n];
      endcase
      b.wdata.push_back(d);
      b.wstrb.push_back(s);
      if (!b.bad) begin
        p   = b.pieces[b.beat_piece[n]];
        off = int'(b.beat_addr[n][7:5]) * 32;
        for (int l = 0; l < 32; l++) begin
          if (s[l]) begin
            p.wstrb[off+l]       = 1'b1;
            p.wdata[(off+l)*8+:8] = d[l*8+:8];
          end
        end
      end
    end
    foreach (b.pieces[i]) b.pieces[i].full = &b.pieces[i].wstrb;
  endfunction

  function automatic burst_c make_burst(bit write, bit [7:0] id, bit [47:0] addr, int len,
                                        int size, bit [1:0] kind, int part, int strb_mode);
    burst_c b = new;
    b.write = write;
    b.id    = id;
    b.addr  = addr;
    b.len   = 8'(len);
    b.size  = 3'(size);
    b.kind  = kind;
    b.part  = 4'(part);
    plan_burst(b);
    if (write) fill_write(b, strb_mode);
    return b;
  endfunction

  // ==========================================================================
  // Random burst generator
  // ==========================================================================
  bit [35:0]   hot_sectors[8];
  bit [7:0]    id_pool    [8];
  int unsigned id_count    = 4;
  int unsigned write_pct   = 50;
  int unsigned switch_pct  = 10;
  int unsigned bad_pct     = 0;
  int unsigned hot_pct     = 70;
  int unsigned max_inflight = 32;
  int          cur_part;

  function automatic int pick_part();
    if (chance(switch_pct)) begin
      if (NUM_PART < 16 && chance(bad_pct)) cur_part = NUM_PART + int'(rnd(16 - NUM_PART));
      else cur_part = int'(rnd(NUM_PART));
    end
    return cur_part;
  endfunction

  function automatic burst_c random_burst();
    bit        write = chance(write_pct);
    bit [7:0]  id = chance(10) ? 8'(rnd32()) : id_pool[rnd(id_count)];
    int        part = pick_part();
    bit [47:0] base;
    bit [47:0] addr;
    bit [1:0]  kind;
    int        size;
    int        len;
    int        nbytes;
    int        max_beats;
    int        sel;

    bit [31:0] r0 = rnd32();
    bit [31:0] r1 = rnd32();

    if (chance(hot_pct)) base = {hot_sectors[rnd(8)], 12'd0};
    else base = {r0[15:0], r1[19:0], 12'd0};

    sel = int'(rnd(100));
    if (write && sel < 15) begin
      // whole-subsector writes give full pieces
      size = 5;
      len  = 8 * (1 << rnd(4)) - 1;
      addr = base | {36'd0, 4'(rnd(16)), 8'd0};
      len  = (len > 127) ? 127 : len;
      max_beats = (4096 - int'(addr[11:0])) / 32;
      if (len + 1 > max_beats) len = max_beats - 1;
      return make_burst(write, id, addr, len, size, BURST_INCR, part, 0);
    end

    sel  = int'(rnd(100));
    kind = (sel < 70) ? BURST_INCR : (sel < 90) ? BURST_WRAP : BURST_FIXED;
    size = chance(50) ? 5 : int'(rnd(5));
    nbytes = 1 << size;
    addr = base | {36'd0, 12'(rnd(4096))};

    case (kind)
      BURST_WRAP: begin
        len  = (2 << rnd(4)) - 1;
        addr = addr & ~(48'(nbytes) - 48'd1);
      end
      BURST_FIXED: begin
        len = int'(rnd(16));
      end
      default: begin
        sel = int'(rnd(100));
        len = (sel < 60) ? int'(rnd(8)) : (sel < 85) ? 8 + int'(rnd(24)) : 32 + int'(rnd(224));
        if (chance(60)) addr = addr & ~(48'(nbytes) - 48'd1);
        max_beats = (4096 - (int'(addr[11:0]) & ~(nbytes - 1))) / nbytes;
        if (len + 1 > max_beats) len = max_beats - 1;
      end
    endcase
    return make_burst(write, id, addr, len, size, kind, part, int'(rnd(4)));
  endfunction

  // ==========================================================================
  // Issue and completion bookkeeping
  // ==========================================================================
  // Reads never overlap a write in flight, and writes overlap only writes of
  // the same ID, so every expected byte is exact.
  function automatic bit conflicts(burst_c b);
    burst_c o;
    if (b.bad) return 1'b0;
    foreach (inflight[i]) begin
      o = inflight[i];
      if (o.bad) continue;
      if (!b.write && !o.write) continue;
      if (b.write && o.write && b.id == o.id) continue;
      foreach (b.footprint[blk]) begin
        if (o.footprint.exists(blk) && (o.footprint[blk] & b.footprint[blk]) != 0) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void commit(burst_c b);
    bit [511:0] blk;
    b.serial = serial++;
    if (!b.write && !b.bad) begin
      for (int n = 0; n <= int'(b.len); n++) begin
        blk = ref_get(b.beat_addr[n][47:6]);
        b.rexp.push_back(b.beat_addr[n][5] ? blk[511:256] : blk[255:0]);
      end
    end
    inflight.push_back(b);
    if (b.write) begin
      aw_q.push_back(b);
      w_q.push_back(b);
    end else begin
      ar_q.push_back(b);
    end
    last_progress = cycle;
  endfunction

  function automatic void retire(burst_c b);
    bit [63:0]  m;
    bit [511:0] d;
    if (trace) $display("trace %0d done burst %0d ID %0h%s", cycle, b.serial, b.id, b.bad ? " (out of range)" : "");
    if (b.write && !b.bad) begin
      for (int n = 0; n <= int'(b.len); n++) begin
        m = b.beat_addr[n][5] ? {b.wstrb[n], 32'd0} : {32'd0, b.wstrb[n]};
        d = b.beat_addr[n][5] ? {b.wdata[n], 256'd0} : {256'd0, b.wdata[n]};
        ref_img[b.beat_addr[n][47:6]] = merge(ref_get(b.beat_addr[n][47:6]), d, m);
      end
    end
    foreach (inflight[i]) begin
      if (inflight[i] == b) begin
        inflight.delete(i);
        break;
      end
    end
  endfunction

  function automatic void addr_accepted(burst_c b);
    if (trace)
      $display("trace %0d %s burst %0d ID %0h part %0d addr %h len %0d size %0d kind %0d pieces %0d", cycle,
               b.write ? "AW" : "AR", b.serial, b.id, b.part, b.addr, b.len, b.size, b.kind, b.pieces.size());
    b.addr_done = 1'b1;
    b.ar_cycle  = cycle;
    stat_kind[b.kind]++;
    stat_pieces[b.write] += b.pieces.size();
    foreach (b.pieces[i]) if (b.write && b.pieces[i].full) stat_full++;
    if (b.bad) stat_bad++;
    if (b.size < 5) stat_narrow++;
    if (b.write) bid_q[b.id].push_back(b);
    else rid_q[b.id].push_back(b);
    if (!b.bad) begin
      foreach (b.pieces[i]) begin
        if (b.write) wr_pq[b.part].push_back(b.pieces[i]);
        else rd_pq[b.part].push_back(b.pieces[i]);
      end
      if (b.write) wr_unsent[b.id].push_back(b);
      else rd_unsent[b.id].push_back(b);
    end
    last_progress = cycle;
  endfunction

  function automatic void free_read_tag(piece_c p);
    if (p.rsp_left == 0 && rd_tag_busy[p.tag] == p) rd_tag_busy[p.tag] = null;
  endfunction

  // ==========================================================================
  // Cycle counter and global checks
  // ==========================================================================
  logic rst_q = 1'b1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_q <= rst_n;

    if (init_busy && (s_arready || s_awready || s_wready))
      fail($sformatf("READY during init_busy (ar %0b aw %0b w %0b)", s_arready, s_awready, s_wready));

    if (!rst_n && !rst_q) begin
      if (s_arready || s_awready || s_wready || s_rvalid || s_bvalid || req_valid)
        fail("VALID or READY output high during reset");
    end

    if (rst_n && inflight.size() > 0 && cycle - last_progress > longint'(WATCHDOG)) begin
      fail($sformatf("no progress for %0d cycles with %0d bursts in flight", WATCHDOG, inflight.size()));
      dump_state();
      finish_test();
    end
  end

  // ==========================================================================
  // AXI master: AR channel
  // ==========================================================================
  burst_c ar_cur;

  always @(posedge clk) begin
    rng_stream = 1;
    if (!rst_n) begin
      s_arvalid <= 1'b0;
      ar_cur = null;
    end else begin
      if (s_arvalid && s_arready) begin
        addr_accepted(ar_cur);
        ar_cur = null;
      end
      if (ar_cur == null && ar_q.size() > 0 && chance(ar_pct)) begin
        ar_cur = ar_q.pop_front();
        s_araddr  <= ar_cur.addr;
        s_arid    <= ar_cur.id;
        s_arlen   <= ar_cur.len;
        s_arsize  <= ar_cur.size;
        s_arburst <= ar_cur.kind;
        s_aruser  <= ar_cur.part;
      end
      s_arvalid <= (ar_cur != null);
    end
    rng_stream = 0;
  end

  // ==========================================================================
  // AXI master: AW and W channels
  // ==========================================================================
  burst_c aw_cur;
  burst_c w_cur;
  int     w_beat;

  always @(posedge clk) begin
    rng_stream = 2;
    if (!rst_n) begin
      s_awvalid <= 1'b0;
      s_wvalid  <= 1'b0;
      aw_cur = null;
      w_cur  = null;
    end else begin
      if (s_awvalid && s_awready) begin
        addr_accepted(aw_cur);
        aw_cur = null;
      end
      if (aw_cur == null && aw_q.size() > 0 && chance(aw_pct)) begin
        aw_cur = aw_q.pop_front();
        s_awaddr  <= aw_cur.addr;
        s_awid    <= aw_cur.id;
        s_awlen   <= aw_cur.len;
        s_awsize  <= aw_cur.size;
        s_awburst <= aw_cur.kind;
        s_awuser  <= aw_cur.part;
      end
      s_awvalid <= (aw_cur != null);

      // W beats may be presented ahead of their AW, as AXI allows
      if (s_wvalid && s_wready) begin
        if (!w_cur.addr_done) fail($sformatf("W beat of burst %0d accepted before its AW", w_cur.serial));
        w_cur.wbeat_cycle.push_back(cycle);
        last_progress = cycle;
        w_beat++;
        if (w_beat > int'(w_cur.len)) begin
          w_q.delete(0);
          w_cur = null;
        end
      end
      if (w_cur == null && w_q.size() > 0) begin
        w_cur  = w_q[0];
        w_beat = 0;
      end
      if (w_cur != null && (s_wvalid && !s_wready || chance(w_pct))) begin
        s_wvalid <= 1'b1;
        s_wdata  <= w_cur.wdata[w_beat];
        s_wstrb  <= w_cur.wstrb[w_beat];
        s_wlast  <= (w_beat == int'(w_cur.len));
      end else begin
        s_wvalid <= 1'b0;
      end
    end
    rng_stream = 0;
  end

  // ==========================================================================
  // R channel check
  // ==========================================================================
  logic                     r_hold;
  logic [`GK_ID_W-1:0]      r_hold_id;
  logic [`GK_SP_DATA_W-1:0] r_hold_data;
  logic [1:0]               r_hold_resp;
  logic                     r_hold_last;
  logic                     r_hold_user;

  always @(posedge clk) begin
    burst_c     b;
    piece_c     p;
    int         n;
    int         k;
    bit [1:0]   exp_resp;
    bit [31:0]  m;
    rng_stream = 3;
    if (!rst_n) begin
      s_rready <= 1'b0;
      r_hold   <= 1'b0;
    end else begin
      if (r_hold && (!s_rvalid || s_rid != r_hold_id || s_rdata != r_hold_data ||
                     s_rresp != r_hold_resp || s_rlast != r_hold_last || s_ruser != r_hold_user))
        fail("R beat changed or withdrawn before RREADY");
      r_hold      <= s_rvalid && !s_rready;
      r_hold_id   <= s_rid;
      r_hold_data <= s_rdata;
      r_hold_resp <= s_rresp;
      r_hold_last <= s_rlast;
      r_hold_user <= s_ruser;

      if (s_rvalid && s_rready) begin
        last_progress = cycle;
        if (trace) $display("trace %0d R ID %0h resp %0d last %0b", cycle, s_rid, s_rresp, s_rlast);
        if (rid_q[s_rid].size() == 0) begin
          fail($sformatf("R beat for ID %0h with no read outstanding", s_rid));
        end else begin
          b = rid_q[s_rid][0];
          n = b.rbeats;
          if (s_rlast != (n == int'(b.len)))
            fail($sformatf("burst %0d ID %0h: RLAST %0b on beat %0d of %0d", b.serial, b.id, s_rlast, n,
                           b.len + 1));
          if (b.bad) begin
            if (s_rresp != RESP_SLVERR || s_rdata != '0 || s_ruser != 1'b0)
              fail($sformatf("burst %0d partition %0d out of range: R resp %0d user %0b data nonzero %0b",
                             b.serial, b.part, s_rresp, s_ruser, s_rdata != '0));
          end else begin
            p = b.pieces[b.beat_piece[n]];
            k = int'(b.beat_addr[n][7:6]);
            if (!p.sent || !p.returned[k]) begin
              fail($sformatf("burst %0d beat %0d returned before its 64-byte beat %0d reached the port",
                             b.serial, n, k));
            end else begin
              exp_resp = (p.rresp[k] == RESP_OKAY) ? RESP_OKAY : RESP_SLVERR;
              if (s_rresp != exp_resp)
                fail($sformatf("burst %0d beat %0d: RRESP %0d, expected %0d (rsp_resp %0d)", b.serial, n,
                               s_rresp, exp_resp, p.rresp[k]));
              if (p.rresp[k] == RESP_OKAY && s_ruser != p.poison[k])
                fail($sformatf("burst %0d beat %0d: RUSER %0b, expected %0b", b.serial, n, s_ruser,
                               p.poison[k]));
              if (p.rresp[k] == RESP_OKAY && !p.poison[k]) begin
                m = b.lanes[n];
                for (int l = 0; l < 32; l++) begin
                  if (m[l] && s_rdata[l*8+:8] != b.rexp[n][l*8+:8]) begin
                    fail($sformatf("burst %0d ID %0h addr %h beat %0d lane %0d: data %h, expected %h",
                                   b.serial, b.id, b.beat_addr[n], n, l, s_rdata[l*8+:8],
                                   b.rexp[n][l*8+:8]));
                    break;
                  end
                end
              end
            end
            p.r_left--;
            free_read_tag(p);
          end
          b.rbeats++;
          if (b.rbeats > int'(b.len)) begin
            void'(rid_q[s_rid].pop_front());
            retire(b);
          end
        end
      end

      s_rready <= !hold_rready && chance(rready_pct);
    end
    rng_stream = 0;
  end

  // ==========================================================================
  // B channel check
  // ==========================================================================
  logic                b_hold;
  logic [`GK_ID_W-1:0] b_hold_id;
  logic [1:0]          b_hold_resp;

  always @(posedge clk) begin
    burst_c   b;
    bit [1:0] exp_resp;
    rng_stream = 4;
    if (!rst_n) begin
      s_bready <= 1'b0;
      b_hold   <= 1'b0;
    end else begin
      if (b_hold && (!s_bvalid || s_bid != b_hold_id || s_bresp != b_hold_resp))
        fail("B changed or withdrawn before BREADY");
      b_hold      <= s_bvalid && !s_bready;
      b_hold_id   <= s_bid;
      b_hold_resp <= s_bresp;

      if (s_bvalid && s_bready) begin
        last_progress = cycle;
        if (trace) $display("trace %0d B ID %0h resp %0d", cycle, s_bid, s_bresp);
        if (bid_q[s_bid].size() == 0) begin
          fail($sformatf("B for ID %0h with no write outstanding", s_bid));
        end else begin
          b = bid_q[s_bid].pop_front();
          if (b.wbeat_cycle.size() != int'(b.len) + 1 || b.wbeat_cycle[$] >= cycle)
            fail($sformatf("burst %0d: B before its last W beat", b.serial));
          if (b.bad) begin
            exp_resp = RESP_SLVERR;
          end else begin
            exp_resp = RESP_OKAY;
            if (b.pieces_done != b.pieces.size())
              fail($sformatf("burst %0d ID %0h: B with %0d of %0d pieces complete", b.serial, b.id,
                             b.pieces_done, b.pieces.size()));
            foreach (b.pieces[i]) if (b.pieces[i].wresp != RESP_OKAY) exp_resp = RESP_SLVERR;
          end
          if (s_bresp != exp_resp)
            fail($sformatf("burst %0d ID %0h partition %0d: BRESP %0d, expected %0d", b.serial, b.id,
                           b.part, s_bresp, exp_resp));
          retire(b);
        end
      end

      s_bready <= chance(bready_pct);
    end
    rng_stream = 0;
  end

  // ==========================================================================
  // Tracker stand-in: sub-request intake
  // ==========================================================================
  logic                       req_go;
  logic                       req_hold;
  logic [`GK_SSADDR_W-1:0]    req_hold_ssaddr;
  logic [`GK_PART_W-1:0]      req_hold_part;
  logic                       req_hold_write;
  logic [`GK_PORT_TAG_W-1:0]  req_hold_tag;
  logic [3:0]                 req_hold_beats;
  logic                       req_hold_full;
  logic [NUM_PART-1:0]        alloc_q;
  logic [NUM_PART-1:0]        alloc_q2;
  longint                     alloc_low_since[NUM_PART];
  bit                         req_same;
  bit [7:0]                   req_key;
  longint                     req_shown[bit [7:0]];
  int                         stall_left;

  assign req_ready = req_go;

  // ==========================================================================
  // Reserved-tracker bound at the port
  // ==========================================================================
  // In bound mode a partition's token follows its want bit one cycle later,
  // as the pool gives it when the reserve has room for every wanting port,
  // and the request is taken once every BANK_WAIT cycles. The wait runs
  // from the cycle in which a piece of p is at the head of its queue (want
  // is registered, so one cycle is added) to the acceptance of a piece of p.
  localparam int BANK_WAIT = 3 * `GK_NUM_SP + 1;
  int          bound_phase;
  int unsigned bound_wait   [NUM_PART];
  int unsigned bound_worst  [NUM_PART];

  always @(posedge clk) begin
    for (int part = 0; part < NUM_PART; part++) begin
      if (!rst_n || !bound_mode || !want[part] ||
          (req_valid && req_ready && int'(req_part) == part)) begin
        bound_wait[part] <= 0;
      end else begin
        bound_wait[part] <= bound_wait[part] + 1;
        if (bound_wait[part] + 2 > bound_worst[part]) bound_worst[part] <= bound_wait[part] + 2;
      end
    end
  end


  function automatic void take_piece();
    piece_c     p;
    burst_c     b;
    rsp_item_c  it;
    int         part = int'(req_part);

    if (part >= NUM_PART) begin
      fail($sformatf("sub-request for partition %0d outside the build", part));
      return;
    end
    if ((req_write ? wr_pq[part].size() : rd_pq[part].size()) == 0) begin
      fail($sformatf("unexpected %s piece ssaddr %h partition %0d", req_write ? "write" : "read",
                     req_ssaddr, part));
      return;
    end
    if (req_write) p = wr_pq[part].pop_front();
    else p = rd_pq[part].pop_front();
    b = p.owner;

    // piece shape
    if (req_ssaddr != p.ssaddr || req_beat_first != p.beat_first || req_beat_last != p.beat_last ||
        (req_write && req_full != p.full))
      fail($sformatf("burst %0d piece %0d: got ssaddr %h beats %0d..%0d full %0b, expected %h %0d..%0d %0b",
                     b.serial, p.index, req_ssaddr, req_beat_first, req_beat_last, req_full, p.ssaddr,
                     p.beat_first, p.beat_last, p.full));
    if (req_beat_first > req_beat_last) fail("piece with beat_first above beat_last");

    // same-ID order across partition queues
    if (req_write) begin
      if (wr_unsent[b.id].size() == 0 || wr_unsent[b.id][0] != b)
        fail($sformatf("write burst %0d ID %0h partition %0d left ahead of older write burst %0d (partition %0d)",
                       b.serial, b.id, b.part, wr_unsent[b.id][0].serial, wr_unsent[b.id][0].part));
    end else begin
      if (rd_unsent[b.id].size() == 0 || rd_unsent[b.id][0] != b)
        fail($sformatf("read burst %0d ID %0h partition %0d left ahead of older read burst %0d (partition %0d)",
                       b.serial, b.id, b.part, rd_unsent[b.id][0].serial, rd_unsent[b.id][0].part));
    end
    if (b.pieces_sent == 0) b.first_take = cycle;
    b.pieces_sent++;
    if (b.pieces_sent == b.pieces.size()) begin
      if (req_write) begin
        foreach (wr_unsent[b.id][i]) if (wr_unsent[b.id][i] == b) begin wr_unsent[b.id].delete(i); break; end
      end else begin
        foreach (rd_unsent[b.id][i]) if (rd_unsent[b.id][i] == b) begin rd_unsent[b.id].delete(i); break; end
      end
    end

    p.sent = 1'b1;
    p.tag  = req_tag;
    if (trace) $display("trace %0d piece burst %0d piece %0d tag %0d", cycle, b.serial, p.index, req_tag);
    req_log.push_back(part);

    if (req_write) begin
      if (b.wbeat_cycle.size() <= p.last_beat || b.wbeat_cycle[p.last_beat] >= req_shown[{1'b1, req_tag}])
        fail($sformatf("write burst %0d piece %0d requested before its data was in the buffer", b.serial,
                       p.index));
      if (wr_tag_busy[req_tag] != null) fail($sformatf("write tag %0d reused while in use", req_tag));
      wr_tag_busy[req_tag] = p;
      wr_pend.push_back(p);
    end else begin
      if (rd_tag_busy[req_tag] != null)
        fail($sformatf("read tag %0d reused while burst %0d piece %0d has %0d data beats and %0d R beats left",
                       req_tag, rd_tag_busy[req_tag].owner.serial, rd_tag_busy[req_tag].index,
                       rd_tag_busy[req_tag].rsp_left, rd_tag_busy[req_tag].r_left));
      rd_tag_busy[req_tag] = p;
      for (int k = int'(p.beat_first); k <= int'(p.beat_last); k++) begin
        p.rdata[k] = far_get({p.ssaddr, 2'(k)});
        it      = new;
        it.p    = p;
        it.beat = k;
        it.due  = cycle + 1 + longint'(rnd(rsp_lat_max + 1));
        rsp_pend.push_back(it);
        p.rsp_left++;
      end
    end
  endfunction

  always @(posedge clk) begin
    rng_stream = 5;
    if (!rst_n) begin
      req_go     <= 1'b0;
      req_hold   <= 1'b0;
      req_shown.delete();
      alloc_ok   <= '1;
      alloc_q    <= '1;
      alloc_q2   <= '1;
      stall_left = 0;
    end else begin
      // a presented request stays until taken
      req_same = req_ssaddr == req_hold_ssaddr && req_part == req_hold_part && req_write == req_hold_write &&
                 req_tag == req_hold_tag && {req_beat_first, req_beat_last} == req_hold_beats &&
                 req_full == req_hold_full;
      if (req_hold && !allow_swap) begin
        if (!req_valid) begin
          fail("sub-request withdrawn before req_ready");
        end else if (!req_same) begin
          fail({$sformatf("sub-request changed before req_ready: %s ssaddr %h part %0d tag %0d beats %0d..%0d",
                          req_write ? "write" : "read", req_ssaddr, req_part, req_tag, req_beat_first,
                          req_beat_last),
                $sformatf(", was %s %h part %0d tag %0d beats %0d..%0d", req_hold_write ? "write" : "read",
                          req_hold_ssaddr, req_hold_part, req_hold_tag, req_hold_beats[3:2],
                          req_hold_beats[1:0])});
        end
      end
      // a piece is loaded only under its partition's token
      if (load_valid && (int'(load_part) >= NUM_PART || !alloc_ok[load_part]))
        fail($sformatf("piece of partition %0d loaded without a token", load_part));
      if (int'(req_part) >= NUM_PART && req_valid)
        fail($sformatf("sub-request for partition %0d outside the build", req_part));
      req_key = {req_write, req_tag};
      if (req_valid && !req_shown.exists(req_key)) begin
        req_shown[req_key] = cycle;
      end

      req_hold        <= req_valid && !req_ready;
      req_hold_ssaddr <= req_ssaddr;
      req_hold_part   <= req_part;
      req_hold_write  <= req_write;
      req_hold_tag    <= req_tag;
      req_hold_beats  <= {req_beat_first, req_beat_last};
      req_hold_full   <= req_full;

      if (trace && req_valid)
        $display("trace %0d req %s ssaddr %h part %0d tag %0d beats %0d..%0d full %0b ready %0b alloc %h",
                 cycle, req_write ? "W" : "R", req_ssaddr, req_part, req_tag, req_beat_first, req_beat_last,
                 req_full, req_ready, alloc_ok);
      if (req_valid && req_ready) begin
        last_progress = cycle;
        take_piece();
        req_shown.delete({req_write, req_tag});
      end

      // acceptance and stalls
      if (stall_left > 0) stall_left--;
      else if (chance(stall_pct)) stall_left = 20 + int'(rnd(300));
      req_go <= !hold_req_ready && stall_left == 0 && chance(req_ready_pct);
      // Worst-case bank: the port's request wins once every BANK_WAIT cycles
      if (bound_mode) begin
        bound_phase = (bound_phase + 1) % BANK_WAIT;
        req_go <= (bound_phase == 0);
      end

      // allocation permission per partition
      alloc_q  <= alloc_ok;
      alloc_q2 <= alloc_q;
      for (int i = 0; i < NUM_PART; i++) if (alloc_q[i] && !alloc_ok[i]) alloc_low_since[i] = cycle;
      for (int i = 0; i < NUM_PART; i++) begin
        if (bound_mode) alloc_ok[i] <= want[i];
        else if (!alloc_random) alloc_ok[i] <= alloc_force[i];
        else if (alloc_ok[i] && rnd(alloc_off_rate) == 0) alloc_ok[i] <= 1'b0;
        else if (!alloc_ok[i] && rnd(alloc_on_rate) == 0) alloc_ok[i] <= 1'b1;
      end
    end
    rng_stream = 0;
  end

  // ==========================================================================
  // Data return stand-in
  // ==========================================================================
  rsp_item_c rsp_cur;

  always @(posedge clk) begin
    int        due[$];
    int        pick;
    bit [1:0]  resp;
    bit        pois;
    rng_stream = 6;
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp_cur = null;
    end else begin
      if (rsp_valid && rsp_ready) begin
        last_progress = cycle;
        if (trace)
          $display("trace %0d rsp tag %0d beat %0d burst %0d piece %0d resp %0d poison %0b", cycle, rsp_tag, rsp_beat,
                   rsp_cur.p.owner.serial, rsp_cur.p.index, rsp_resp, rsp_poison);
        rsp_cur.p.returned[rsp_cur.beat] = 1'b1;
        rsp_cur.p.rsp_left--;
        free_read_tag(rsp_cur.p);
        rsp_cur = null;
      end
      if (rsp_cur == null && !hold_rsp && chance(rsp_pct)) begin
        due.delete();
        foreach (rsp_pend[i]) if (rsp_pend[i].due <= cycle) due.push_back(i);
        if (due.size() > 0) begin
          pick = due[rnd(due.size())];
          if (rsp_young_first)
            foreach (due[i]) if (rsp_pend[due[i]].p.owner.serial > rsp_pend[pick].p.owner.serial) pick = due[i];
          rsp_cur = rsp_pend[pick];
          rsp_pend.delete(pick);
          resp = RESP_OKAY;
          if (chance(err_pct)) resp = (use_decerr && chance(30)) ? RESP_DECERR : RESP_SLVERR;
          pois = chance(poison_pct);
          rsp_cur.p.rresp[rsp_cur.beat]  = resp;
          rsp_cur.p.poison[rsp_cur.beat] = pois;
          rsp_tag    <= rsp_cur.p.tag;
          rsp_beat   <= 2'(rsp_cur.beat);
          rsp_resp   <= resp;
          rsp_poison <= pois;
          rsp_data   <= (pois || resp != RESP_OKAY) ? {rnd256(), rnd256()} : rsp_cur.p.rdata[rsp_cur.beat];
        end
      end
      rsp_valid <= (rsp_cur != null);
    end
    rng_stream = 0;
  end

  // ==========================================================================
  // Write completer stand-in
  // ==========================================================================
  logic   rd_pend;
  piece_c rd_pend_p;
  int     rd_pend_k;
  piece_c rd_next_p;
  int     rd_next_k;

  function automatic void check_wdb_beat(piece_c p, int k);
    bit [511:0] exp_data = p.wdata[k*512+:512];
    bit [63:0]  exp_strb = p.wstrb[k*64+:64];
    wdone_item_c it;
    if (wdb_rd_strb !== exp_strb)
      fail($sformatf("burst %0d piece %0d beat %0d: write buffer strobes %h, expected %h", p.owner.serial,
                     p.index, k, wdb_rd_strb, exp_strb));
    for (int i = 0; i < 64; i++) begin
      if (exp_strb[i] && wdb_rd_data[i*8+:8] !== exp_data[i*8+:8]) begin
        fail($sformatf("burst %0d piece %0d beat %0d byte %0d: write buffer data %h, expected %h",
                       p.owner.serial, p.index, k, i, wdb_rd_data[i*8+:8], exp_data[i*8+:8]));
        break;
      end
    end
    far_img[{p.ssaddr, 2'(k)}] = merge(far_get({p.ssaddr, 2'(k)}), wdb_rd_data, wdb_rd_strb);
    if (k == int'(p.beat_last)) begin
      p.merged = 1'b1;
      foreach (wr_pend[i]) if (wr_pend[i] == p) begin wr_pend.delete(i); break; end
      it      = new;
      it.p    = p;
      it.due  = cycle + longint'(rnd(wdone_lat_max + 1));
      it.resp = RESP_OKAY;
      if (chance(err_pct)) it.resp = (use_decerr && chance(30)) ? RESP_DECERR : RESP_SLVERR;
      wdone_pend.push_back(it);
    end
  endfunction

  always @(posedge clk) begin
    int  cand[$];
    bit  older;
    int  pick;
    rng_stream = 7;
    if (!rst_n) begin
      wdb_rd_valid <= 1'b0;
      rd_pend = 1'b0;
    end else begin
      // registered read: data belongs to the request of the previous cycle
      if (rd_pend) check_wdb_beat(rd_pend_p, rd_pend_k);
      rd_pend   = wdb_rd_valid;
      rd_pend_p = rd_next_p;
      rd_pend_k = rd_next_k;

      // pieces to one subsector are merged in the order the tracker took them
      wdb_rd_valid <= 1'b0;
      if (chance(wdb_pct)) begin
        cand.delete();
        foreach (wr_pend[i]) begin
          if (wr_pend[i].wdb_next > int'(wr_pend[i].beat_last)) continue;
          older = 1'b0;
          for (int j = 0; j < i; j++) if (wr_pend[j].ssaddr == wr_pend[i].ssaddr) older = 1'b1;
          if (!older) cand.push_back(i);
        end
        if (cand.size() > 0) begin
          pick = cand[rnd(cand.size())];
          rd_next_p = wr_pend[pick];
          if (rd_next_p.wdb_next < int'(rd_next_p.beat_first)) rd_next_p.wdb_next = int'(rd_next_p.beat_first);
          rd_next_k = rd_next_p.wdb_next;
          rd_next_p.wdb_next++;
          wdb_rd_valid <= 1'b1;
          wdb_rd_tag   <= rd_next_p.tag;
          wdb_rd_beat  <= 2'(rd_next_k);
        end
      end
    end
    rng_stream = 0;
  end

  wdone_item_c wdone_cur;

  always @(posedge clk) begin
    int due[$];
    int pick;
    rng_stream = 8;
    if (!rst_n) begin
      wdone_valid <= 1'b0;
      wdone_cur = null;
    end else begin
      if (wdone_valid) begin
        last_progress = cycle;
        wdone_cur.p.done  = 1'b1;
        wdone_cur.p.wresp = wdone_cur.resp;
        wdone_cur.p.owner.pieces_done++;
        if (wr_tag_busy[wdone_cur.p.tag] == wdone_cur.p) wr_tag_busy[wdone_cur.p.tag] = null;
        wdone_cur = null;
      end
      wdone_valid <= 1'b0;
      due.delete();
      foreach (wdone_pend[i]) if (wdone_pend[i].due <= cycle) due.push_back(i);
      if (due.size() > 0) begin
        pick      = due[rnd(due.size())];
        wdone_cur = wdone_pend[pick];
        wdone_pend.delete(pick);
        wdone_valid <= 1'b1;
        wdone_tag   <= wdone_cur.p.tag;
        wdone_resp  <= wdone_cur.resp;
      end
    end
    rng_stream = 0;
  end

  // ==========================================================================
  // Test control helpers
  // ==========================================================================
  function automatic void set_weight(int part, int weight);
    cfg_weight[part*WEIGHT_W+:WEIGHT_W] = WEIGHT_W'(weight);
  endfunction

  function automatic void dump_state();
    $display("state: inflight %0d ar_q %0d aw_q %0d w_q %0d rsp_pend %0d wr_pend %0d wdone_pend %0d",
             inflight.size(), ar_q.size(), aw_q.size(), w_q.size(), rsp_pend.size(), wr_pend.size(),
             wdone_pend.size());
    for (int i = 0; i < NUM_PART; i++) begin
      if (rd_pq[i].size() > 0 || wr_pq[i].size() > 0)
        $display("  partition %0d: %0d read and %0d write pieces not requested", i, rd_pq[i].size(),
                 wr_pq[i].size());
    end
    foreach (inflight[i]) begin
      if (i >= 8 && inflight[i].rbeats == 0 && inflight[i].pieces_sent == inflight[i].pieces.size()) continue;
      $write("  burst %0d %s ID %0h part %0d addr %h len %0d size %0d burst %0d:", inflight[i].serial,
             inflight[i].write ? "W" : "R", inflight[i].id, inflight[i].part, inflight[i].addr,
             inflight[i].len, inflight[i].size, inflight[i].kind);
      $display(" addr_done %0b sent %0d/%0d done %0d rbeats %0d", inflight[i].addr_done,
               inflight[i].pieces_sent, inflight[i].pieces.size(),
               inflight[i].pieces_done, inflight[i].rbeats);
    end
  endfunction

  function automatic void flush_tb();
    inflight.delete();
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    for (int i = 0; i < 256; i++) begin
      rid_q[i].delete();
      bid_q[i].delete();
      rd_unsent[i].delete();
      wr_unsent[i].delete();
    end
    for (int i = 0; i < 16; i++) begin
      rd_pq[i].delete();
      wr_pq[i].delete();
    end
    for (int i = 0; i < TAGS; i++) begin
      rd_tag_busy[i] = null;
      wr_tag_busy[i] = null;
    end
    rsp_pend.delete();
    wr_pend.delete();
    wdone_pend.delete();
    // Writes cut by reset may have reached memory in part, so the expected
    // image restarts from the stand-in image.
    ref_img = far_img;
  endfunction

  int reset_count;

  // Reset and init_busy change on the falling edge, away from the sampling edge
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n     = 1'b0;
    init_busy = 1'b1;
    reset_count++;
    repeat (cycles) @(negedge clk);
    flush_tb();
    rst_n = 1'b1;
    fork
      begin
        automatic int walk = 4 + int'(rnd(300));
        automatic int mine = reset_count;
        repeat (walk) @(negedge clk);
        if (mine == reset_count) init_busy = 1'b0;
      end
    join_none
  endtask

  task automatic issue(burst_c b);
    while (conflicts(b) || inflight.size() >= max_inflight) @(posedge clk);
    commit(b);
  endtask

  task automatic drain(int limit);
    int waited = 0;
    while (inflight.size() > 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (inflight.size() > 0) begin
      fail($sformatf("%0d bursts still in flight after %0d cycles", inflight.size(), limit));
      dump_state();
    end
  endtask

  task automatic run_random(int count);
    burst_c b;
    int     dropped;
    for (int i = 0; i < count; i++) begin
      b = random_burst();
      dropped = 0;
      while ((conflicts(b) || inflight.size() >= max_inflight) && dropped < 200) begin
        @(posedge clk);
        dropped++;
      end
      if (dropped < 200) commit(b);
      if (chance(5)) repeat (rnd(50)) @(posedge clk);
    end
  endtask

  function automatic void finish_test();
    $display("bursts: %0d INCR %0d WRAP %0d FIXED, %0d narrow, %0d out of range", stat_kind[1], stat_kind[2],
             stat_kind[0], stat_narrow, stat_bad);
    $display("pieces: %0d read, %0d write (%0d full)", stat_pieces[0], stat_pieces[1], stat_full);
    if (errors == 0) $display("PASS tb_port %s seed %0d cycles %0d bursts %0d", test_name, seed, cycle, serial);
    else $display("FAIL tb_port %s seed %0d: %0d errors", test_name, seed, errors);
    $finish;
  endfunction

  task automatic end_checks();
    repeat (30) @(posedge clk);
    if (!idle) fail("idle low with no traffic left");
    for (int i = 0; i < 16; i++) begin
      if (rd_pq[i].size() > 0 || wr_pq[i].size() > 0)
        fail($sformatf("partition %0d: pieces never requested", i));
    end
    if (rsp_pend.size() > 0 || wr_pend.size() > 0 || wdone_pend.size() > 0)
      fail("stand-in work left over at the end");
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  // Nine same-ID reads, each in its own partition, issued while the tracker
  // and R channel are stalled. The youngest partitions get the highest
  // weights. Small builds use an out-of-range partition as the ninth.
  task automatic case_review9();
    burst_c b;
    bit [7:0] id = 8'h5A;
    int parts[9];
    for (int v = 0; v < 6; v++) begin
      for (int i = 0; i < 9; i++) begin
        parts[i] = (i < NUM_PART) ? i : 9;
        if (i < NUM_PART) set_weight(i, 1 + i);
      end
      hold_req_ready = 1'b1;
      hold_rready    = (v % 2 == 0);
      alloc_random   = 1'b0;
      alloc_force    = (v >= 2) ? 16'hFFFE : 16'hFFFF;
      for (int i = 0; i < 9; i++) begin
        // 1 KiB reads in the first variants, 4 KiB in the later ones
        if (v < 4) b = make_burst(0, id, {16'h03A0, 20'(v * 64 + i), 12'd0} | 48'(i * 64), 31, 5,
                                  BURST_INCR, parts[i], 0);
        else b = make_burst(0, id, {16'h03A1, 20'(v * 64 + i), 12'd0}, 127, 5, BURST_INCR, parts[i], 0);
        issue(b);
        if (i == 4) begin
          b = make_burst(0, 8'h11, {16'h03A2, 20'(v), 12'd0}, 127, 5, BURST_INCR, 3, 0);
          issue(b);
        end
      end
      repeat (150 + rnd(150)) @(posedge clk);
      hold_req_ready = 1'b0;
      repeat (50 + rnd(100)) @(posedge clk);
      alloc_force = '1;
      repeat (rnd(100)) @(posedge clk);
      hold_rready = 1'b0;
      drain(WATCHDOG);
    end
  endtask

  // Same-ID writes to one address in two partitions, the younger one with
  // the higher weight and the older one held back by alloc_ok, then a read.
  task automatic case_o2();
    burst_c    b;
    bit [47:0] x;
    int        len;
    int        older_part = 2;
    int        younger_part = 5;
    set_weight(older_part, 1);
    set_weight(younger_part, 15);
    alloc_random = 1'b0;
    for (int v = 0; v < 24; v++) begin
      x   = {16'h0B0B, 20'(v), 12'(rnd(16) * 256)};
      len = (v % 3 == 0) ? 0 : (v % 3 == 1) ? 7 : 23;
      if (len == 23) x[11:0] = 12'd0;
      alloc_force = '1;
      alloc_force[older_part] = (v % 4 != 3) ? 1'b0 : 1'b1;
      issue(make_burst(1, 8'h03, x, len, 5, BURST_INCR, older_part, 0));
      issue(make_burst(1, 8'h03, x, len, 5, BURST_INCR, younger_part, v % 2));
      // unrelated traffic keeps the younger partition busy
      issue(make_burst(1, 8'h44, x + 48'h10_0000, 7, 5, BURST_INCR, younger_part, 0));
      repeat (60 + rnd(60)) @(posedge clk);
      alloc_force[older_part] = 1'b1;
      drain(WATCHDOG);
      issue(make_burst(0, 8'h07, x, len, 5, BURST_INCR, int'(rnd(NUM_PART)), 0));
      drain(WATCHDOG);
    end
  endtask

  // Weighted round robin: four partitions with weights 1 to 4, each with a
  // 4 KiB read waiting, then the tracker opens and every piece is accepted
  // at once. Any 20 consecutive grants cover two rounds.
  task automatic case_wrr();
    int count[4];
    int first;
    alloc_random   = 1'b0;
    alloc_force    = '1;
    rsp_lat_max    = 2;
    rsp_pct        = 100;
    rready_pct     = 100;
    err_pct        = 0;
    poison_pct     = 0;
    for (int v = 0; v < 3; v++) begin
      for (int i = 0; i < NUM_PART; i++) set_weight(i, 1);
      for (int i = 0; i < 4; i++) set_weight(i, (v == 2) ? 4 - i : 1 + i);
      hold_req_ready = 1'b1;
      for (int i = 0; i < 4; i++)
        issue(make_burst(0, 8'(16 + i), {16'h0C0C, 20'(v * 4 + i), 12'd0}, 127, 5, BURST_INCR, i, 0));
      while (ar_q.size() > 0 || ar_cur != null) @(posedge clk);
      repeat (40) @(posedge clk);
      req_ready_pct  = 100;
      first          = req_log.size();
      hold_req_ready = 1'b0;
      while (req_log.size() < first + 21) @(posedge clk);
      // the first grant may have been chosen before the tracker stalled
      count = '{default: 0};
      for (int g = first + 1; g < first + 21; g++) count[req_log[g]]++;
      for (int i = 0; i < 4; i++) begin
        automatic int w = (v == 2) ? 4 - i : 1 + i;
        if (count[i] < 2 * w - 1 || count[i] > 2 * w + 1)
          fail($sformatf("weighted round robin: partition %0d weight %0d got %0d of 20 grants", i, w,
                         count[i]));
      end
      drain(WATCHDOG);
    end
  endtask

  // Every partition keeps reads and writes waiting while the request is
  // taken only once every BANK_WAIT cycles. The worst wait of each
  // partition must stay within 2 * (G_p + 2) * BANK_WAIT + 2 cycles, where
  // G_p is the sum of max(weight, 1) over the other partitions.
  task automatic case_bound();
    int weights[NUM_PART];
    int limit;
    int others;
    rsp_lat_max  = 2;
    rsp_pct      = 100;
    rready_pct   = 100;
    bready_pct   = 100;
    w_pct        = 100;
    err_pct      = 0;
    poison_pct   = 0;
    max_inflight = 64;
    while (init_busy) @(posedge clk);
    for (int v = 0; v < 3; v++) begin
      for (int i = 0; i < NUM_PART; i++) begin
        weights[i] = (v == 0) ? 15 : (v == 1) ? 1 : 1 + int'(rnd(15));
        set_weight(i, weights[i]);
        bound_worst[i] = 0;
      end
      bound_mode = 1'b1;
      for (int round = 0; round < 6; round++) begin
        for (int i = 0; i < NUM_PART; i++) begin
          issue(make_burst(0, 8'(i), {16'h0D0D, 20'(v * 256 + round * 16 + i), 12'd0}, 7, 5,
                           BURST_INCR, i, 0));
          issue(make_burst(1, 8'(64 + i), {16'h0E0E, 20'(v * 256 + round * 16 + i), 12'd0}, 7, 5,
                           BURST_INCR, i, 0));
        end
      end
      drain(WATCHDOG);
      bound_mode = 1'b0;
      for (int i = 0; i < NUM_PART; i++) begin
        others = 0;
        for (int j = 0; j < NUM_PART; j++) if (j != i) others += (weights[j] > 0) ? weights[j] : 1;
        limit = 2 * (others + 2) * BANK_WAIT + 2;
        $display("bound: variant %0d partition %0d worst wait %0d cycles, bound %0d", v, i,
                 bound_worst[i], limit);
        if (bound_worst[i] > limit)
          fail($sformatf("partition %0d waited %0d cycles against a bound of %0d", i,
                         bound_worst[i], limit));
        if (bound_worst[i] == 0) fail($sformatf("partition %0d never waited", i));
      end
    end
  endtask

  // Reorder buffer full with bursts of different IDs. R data of different
  // IDs may interleave, so R must never wait on a burst whose next piece
  // needs space that only other IDs can free. The first variants fill the
  // buffer from two 4 KiB reads, with R or the first burst's data held.
  task automatic case_rob_full();
    bit [7:0] id_a;
    bit [7:0] id_b;
    int       part_a;
    int       part_b;
    while (init_busy) @(posedge clk);
    for (int v = 0; v < 8; v++) begin
      id_a   = (v % 2 == 0) ? 8'(v + 1) : 8'(200 - v);
      id_b   = (v % 2 == 0) ? 8'(200 - v) : 8'(v + 1);
      part_a = v % NUM_PART;
      part_b = (v + 1 + v / 2) % NUM_PART;
      // even variants stall R, odd ones hold the data of the first burst back
      hold_rready     = (v % 2 == 0);
      hold_rsp        = (v % 2 == 1);
      rsp_young_first = (v % 2 == 1);
      issue(make_burst(0, id_a, {16'h0E0E, 20'(v * 2), 12'd0}, 127, 5, BURST_INCR, part_a, 0));
      repeat (150) @(posedge clk);
      issue(make_burst(0, id_b, {16'h0E0E, 20'(v * 2 + 1), 12'd0}, 127, 5, BURST_INCR, part_b, 0));
      if (v >= 4) issue(make_burst(0, id_a, {16'h0E0F, 20'(v), 12'd0}, 63, 5, BURST_INCR, part_b, 0));
      repeat (200) @(posedge clk);
      hold_rready = 1'b0;
      hold_rsp    = 1'b0;
      drain(WATCHDOG);
    end

    // Partition 0 reserve held by three slots of completed data (ID 1), the
    // shared space taken by IDs 3 and 4, then ID 2 in partition 0 with a
    // one-slot first piece and a three-slot second piece. Its data comes
    // back first, so R starts on it before the older data is complete.
    for (int v = 0; v < 4; v++) begin
      hold_rsp        = 1'b1;
      rsp_young_first = 1'b1;
      issue(make_burst(0, 8'd3, {16'h0E10, 20'(v), 12'd0}, 127, 5, BURST_INCR, 1, 0));
      repeat (100) @(posedge clk);
      issue(make_burst(0, 8'd1, {16'h0E11, 20'(v), 12'd0}, 5, 5, BURST_INCR, 0, 0));
      issue(make_burst(0, 8'd4, {16'h0E12, 20'(v), 12'd0}, 127, 5, BURST_INCR, 2, 0));
      repeat (100) @(posedge clk);
      issue(make_burst(0, 8'd2, {16'h0E13, 20'(v), 12'h0C0}, 7, 5, BURST_INCR, 0, 0));
      repeat (100) @(posedge clk);
      hold_rsp = 1'b0;
      drain(WATCHDOG);
      rsp_young_first = 1'b0;
    end
  endtask

  // Out-of-range partition bursts, behind older same-ID bursts still in
  // flight and ahead of same-ID bursts that need more than the whole reorder
  // (or write data) buffer. Only the small build has such partitions.
  task automatic case_badpart();
    bit [7:0]  id;
    bit [47:0] x;
    bit        write;
    bit [47:0] bad;
    bit [1:0]  kind;
    int        size;
    int        len;
    if (NUM_PART >= 16) begin
      fail("the build has no partition ID out of range");
      return;
    end
    rsp_lat_max   = 150;
    wdone_lat_max = 150;
    for (int v = 0; v < 18; v++) begin
      id    = 8'(v * 37 + 5);
      write = (v % 3 == 2);
      x     = {16'h0D0D, 20'(v), 12'd0};
      kind = (v % 3 == 0) ? BURST_FIXED : (v % 3 == 1) ? BURST_INCR : BURST_WRAP;
      size = 5 - v % 4;
      len  = (kind == BURST_WRAP) ? 7 : 3 + v;
      bad  = x + 48'h8000_0000 + ((kind == BURST_WRAP) ? 48'h40 : 48'(v * 8 + 24));
      // older same-ID bursts still in flight in the later variants
      if (v >= 6) begin
        for (int i = 0; i < 1 + v % 3; i++)
          issue(make_burst(write, id, x + 48'h4000 + 48'(i) * 48'h100, 7, 5, BURST_INCR, v % NUM_PART, 0));
      end
      issue(make_burst(write, id, bad, len, size, kind, NUM_PART + v % (16 - NUM_PART), 0));
      for (int i = 0; i < 3; i++)
        issue(make_burst(write, id, x + 48'(i) * 48'h1000, 127, 5, BURST_INCR, (v + i / 2) % NUM_PART, 0));
      drain(WATCHDOG);
    end

    // an error write and an error read of one ID together, behind older reads
    for (int v = 0; v < 8; v++) begin
      id = 8'(v + 100);
      if (v >= 4) begin
        for (int k = 0; k < 2; k++)
          issue(make_burst(0, id, {16'h0D11, 20'(v * 4 + k), 12'd0}, 15, 5, BURST_INCR, int'(rnd(NUM_PART)), 0));
      end
      issue(make_burst(1, id, {16'h0D12, 20'(v), 12'h100}, 15, 5, BURST_INCR, NUM_PART + int'(rnd(16 - NUM_PART)),
                       0));
      issue(make_burst(0, id, {16'h0D13, 20'(v), 12'h9F8}, 11, 5, (v % 2 == 0) ? BURST_FIXED : BURST_INCR,
                       NUM_PART + int'(rnd(16 - NUM_PART)), 0));
      issue(make_burst(0, id, {16'h0D14, 20'(v), 12'd0}, 14, 0, BURST_INCR, int'(rnd(NUM_PART)), 0));
      drain(WATCHDOG);
    end

    // several IDs at once: older reads, back-to-back error bursts, younger reads
    for (int v = 0; v < 8; v++) begin
      for (int i = 0; i < 4; i++)
        for (int k = 0; k < 2; k++)
          issue(make_burst(0, 8'(v * 4 + i), {16'h0D0E, 20'(v * 16 + i * 4 + k), 12'd0}, 7 + 8 * k, 5,
                           BURST_INCR, int'(rnd(NUM_PART)), 0));
      for (int i = 0; i < 4; i++)
        issue(make_burst(0, 8'(v * 4 + i), {16'h0D0F, 20'(v * 4 + i), 12'h9F8}, 11, 5,
                         (i % 2 == 0) ? BURST_FIXED : BURST_INCR, NUM_PART + int'(rnd(16 - NUM_PART)), 0));
      for (int i = 0; i < 4; i++)
        issue(make_burst(0, 8'(v * 4 + i), {16'h0D10, 20'(v * 4 + i), 12'd0}, 31, 5, BURST_INCR,
                         int'(rnd(NUM_PART)), 0));
      drain(WATCHDOG);
    end
  endtask

  // Piece payload tables. The tracker is held until one partition's queue
  // is long and then takes a piece every cycle, so queued heads are read
  // back to back. More pieces of that partition are split into entries freed
  // a cycle or two earlier while the queue drains, and one-piece reads with
  // data returned at once make the output sequencer read entries that are
  // reused right after it has finished with them.
  task automatic case_tables();
    int part;
    int len;
    alloc_random  = 1'b0;
    alloc_force   = '1;
    ar_pct        = 100;
    rsp_pct       = 100;
    rsp_lat_max   = 2;
    rready_pct    = 100;
    max_inflight  = 64;
    req_ready_pct = 100;
    while (init_busy) @(posedge clk);
    for (int v = 0; v < 16; v++) begin
      part = v % NUM_PART;

      // queue built up behind a stalled tracker
      hold_req_ready = 1'b1;
      for (int i = 0; i < 14; i++) begin
        len = (i % 3 == 0) ? 1 : (i % 3 == 1) ? 7 : 3;
        issue(make_burst(0, 8'(i % 4), {16'h0A0A, 20'(v * 16 + i), 12'(i % 16 * 256)}, len, 5,
                         BURST_INCR, part, 0));
      end
      repeat (40) @(posedge clk);
      hold_req_ready = 1'b0;

      // new pieces while the queue drains, a third of them in its partition
      for (int i = 0; i < 32; i++) begin
        issue(make_burst(0, 8'(4 + i % 4), {16'h0A0B, 20'(v * 32 + i), 12'(i % 16 * 256)},
                         (i % 2 == 0) ? 1 : 0, 5, BURST_INCR, (i % 3 == 0) ? part : int'(rnd(NUM_PART)),
                         0));
      end
      drain(WATCHDOG);

      // a 4 KiB read of sixteen pieces beside single-beat reads of one ID
      issue(make_burst(0, 8'h20, {16'h0A0C, 20'(v), 12'd0}, 127, 5, BURST_INCR, part, 0));
      for (int i = 0; i < 16; i++) begin
        issue(make_burst(0, 8'h21, {16'h0A0D, 20'(v * 16 + i), 12'(i * 256 + 64)}, 0, 5, BURST_INCR,
                         (part + 1) % NUM_PART, 0));
      end
      drain(WATCHDOG);
    end
  endtask

  // Reads of one or two 64-byte blocks from other partitions load in
  // consecutive cycles while one four-block read waits. Its first piece must
  // be taken within the specification's bound T_p, plus 17 cycles for the
  // split of an AR ahead of it and the step to the head of its queue,
  // counted from its AR handshake. The later variants mix in writes of
  // other partitions and a 1 KiB read of four-block pieces.
  // The stream process reads this flag, which a forked process would see only
  // as a copy if it were a local of the task
  bit stage_stream;

  task automatic case_stage();
    burst_c    waiting;
    bit [47:0] addr;
    int        part;
    int        others;
    int        limit;
    int        waited;
    alloc_random  = 1'b0;
    alloc_force   = '1;
    ar_pct        = 100;
    aw_pct        = 100;
    w_pct         = 100;
    rsp_pct       = 100;
    rsp_lat_max   = 2;
    rready_pct    = 100;
    bready_pct    = 100;
    req_ready_pct = 100;
    err_pct       = 0;
    poison_pct    = 0;
    max_inflight  = 44;
    while (init_busy) @(posedge clk);
    for (int v = 0; v < 4; v++) begin
      for (int i = 0; i < NUM_PART; i++) set_weight(i, (v == 3) ? 1 + int'(rnd(15)) : 1);
      part   = (v % 2 == 0) ? 0 : NUM_PART - 1;
      others = 0;
      for (int j = 0; j < NUM_PART; j++) if (j != part) others += (cfg_weight[j*WEIGHT_W+:WEIGHT_W] > 0) ? int'(cfg_weight[j*WEIGHT_W+:WEIGHT_W]) : 1;
      limit = 2 * (others + 2) * BANK_WAIT + 2 + 17;

      stage_stream = 1'b1;
      fork
        begin
          automatic int n = 0;
          automatic int q;
          automatic bit [47:0] a;
          while (stage_stream) begin
            q = (part + 1 + n % 3) % NUM_PART;
            a = {16'h0F0F, 20'(v * 4096 + n % 4096), 12'(n % 16 * 256)};
            if (v >= 2 && n % 5 == 4)
              issue(make_burst(1, 8'(32 + q), {16'h0F0E, a[31:0]}, 1, 5, BURST_INCR, q, 0));
            else if (n % 8 == 7)
              issue(make_burst(0, 8'(16 + q), a | 48'(32 + 64 * (n / 8 % 3)), 1, 5, BURST_INCR, q, 0));
            else
              issue(make_burst(0, 8'(16 + q), a | 48'(64 * (n / 8 % 4)), 0, 5, BURST_INCR, q, 0));
            n++;
          end
        end
      join_none

      repeat (200) @(posedge clk);
      addr    = {16'h0F10, 20'(v), 12'd0};
      waiting = make_burst(0, 8'h05, addr, (v == 1) ? 31 : 7, 5, BURST_INCR, part, 0);
      issue(waiting);
      waited = 0;
      while (waiting.pieces_sent < waiting.pieces.size() && waited < 4000) begin
        @(posedge clk);
        waited++;
      end
      stage_stream = 1'b0;
      while (waiting.pieces_sent == 0) @(posedge clk);
      $display("stage: variant %0d partition %0d first piece taken %0d cycles after AR, bound %0d", v,
               part, waiting.first_take - waiting.ar_cycle, limit);
      if (waiting.first_take - waiting.ar_cycle > longint'(limit))
        fail($sformatf("four-block read of partition %0d taken %0d cycles after its AR, bound %0d", part,
                       waiting.first_take - waiting.ar_cycle, limit));
      if (waited >= 4000) fail($sformatf("read of partition %0d not sent while the stream ran", part));
      drain(WATCHDOG);
    end
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  initial begin
    int n;
    int resets;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("bursts=%d", n)) n = 2000;
    void'($value$plusargs("err_pct=%d", err_pct));
    void'($value$plusargs("poison_pct=%d", poison_pct));
    void'($value$plusargs("max_inflight=%d", max_inflight));
    void'($value$plusargs("write_pct=%d", write_pct));
    void'($value$plusargs("rready_pct=%d", rready_pct));
    use_decerr = !$test$plusargs("no_decerr");
    trace      = $test$plusargs("trace");
    allow_swap = $test$plusargs("allow_req_swap");
    rng_stream = 0;
    for (int i = 0; i < STREAMS; i++) begin
      rng_state[i] = {32'h1234_5678 ^ seed, (seed + 32'(i) * 32'h7F4A_7C15) * 32'h9E37_79B9 + 32'd1};
      rng_stream   = i;
      repeat (4) void'(rnd32());
    end
    rng_stream = 0;

    errors        = 0;
    serial        = 0;
    cycle         = 0;
    last_progress = 0;
    cur_part      = 0;
    for (int i = 0; i < 8; i++) hot_sectors[i] = {4'd0, rnd32()};
    for (int i = 0; i < 8; i++) id_pool[i] = 8'(rnd32());
    for (int i = 0; i < NUM_PART; i++) set_weight(i, 1 + int'(rnd(15)));

    reset_count = 0;
    rst_n       = 1'b0;
    init_busy   = 1'b1;
    apply_reset(4 + int'(rnd(4)));

    case (test_name)
      "random": begin
        id_count     = 4;
        bad_pct      = 5;
        run_random(n);
      end
      "stress": begin
        id_count       = 2;
        bad_pct        = 10;
        hot_pct        = 95;
        switch_pct     = 30;
        max_inflight   = 64;
        ar_pct         = 100;
        aw_pct         = 100;
        w_pct          = 95;
        rready_pct     = 40;
        bready_pct     = 40;
        req_ready_pct  = 40;
        stall_pct      = 1;
        rsp_lat_max    = 200;
        wdone_lat_max  = 200;
        alloc_off_rate = 40;
        alloc_on_rate  = 10;
        err_pct        = 5;
        poison_pct     = 5;
        run_random(n);
      end
      "reset": begin
        bad_pct = 5;
        resets  = 3;
        for (int r = 0; r < resets; r++) begin
          run_random(n / (resets + 1));
          repeat (rnd(40)) @(posedge clk);
          apply_reset(1 + int'(rnd(5)));
          // a request waits in the first cycle after reset
          commit(random_burst());
        end
        run_random(n / (resets + 1));
      end
      "errmap": begin
        // response mapping only: many error and poison returns, no other stress
        err_pct    = 40;
        poison_pct = 20;
        bad_pct    = 0;
        run_random(n / 4);
      end
      "review9": begin
        err_pct    = 0;
        poison_pct = 0;
        case_review9();
      end
      "o2": begin
        err_pct    = 0;
        poison_pct = 0;
        case_o2();
      end
      "wrr": case_wrr();
      "bound": case_bound();
      "rob_full": begin
        err_pct    = 0;
        poison_pct = 0;
        rready_pct = 100;
        case_rob_full();
      end
      "tables": begin
        err_pct    = 0;
        poison_pct = 0;
        case_tables();
      end
      "stage": case_stage();
      "badpart": begin
        err_pct    = 0;
        poison_pct = 0;
        case_badpart();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    drain(200000);
    end_checks();
    finish_test();
  end

  initial begin
    #100ms;
    fail("simulation time limit");
    finish_test();
  end

endmodule
