// ============================================================================
// gk_tb_top.sv : top-level testbench for gk_slc
// ============================================================================
`timescale 1ns / 1ps
`include "gk_defs.vh"
`include "gk_tb_util.sv"
`include "gk_axi_txn.sv"
`include "gk_mem_burst.sv"
`include "gk_axi_master.sv"
`include "gk_axi_gen.sv"
`include "gk_part_switch.sv"
`include "gk_apb_master.sv"
`include "gk_near_mem.sv"
`include "gk_far_mem.sv"
`include "gk_scoreboard.sv"
`include "gk_tag_access.sv"
`include "gk_port_log.sv"
`include "gk_hint_access.sv"
`include "gk_env.sv"
`include "gk_test.sv"
`include "gk_tests.svh"

module gk_tb_top;

  localparam int NUM_SP = `GK_NUM_SP;
  localparam int NUM_NP = `GK_NUM_NP;

  // --------------------------------------------------------------------------
  // Clock, 333 MHz
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  always #1.5 clk = ~clk;

  always @(negedge clk) gk_tb::cycle++;

  gk_ctrl_if ctrl (.clk(clk));

  // --------------------------------------------------------------------------
  // Bundles
  // --------------------------------------------------------------------------
  gk_axi_if slave_if[NUM_SP] (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  gk_mem_if near_if[NUM_NP] (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  gk_mem_if far_if (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
  gk_apb_if apb_if (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  wire [                 NUM_SP-1:0] s_awvalid;
  wire [                 NUM_SP-1:0] s_awready;
  wire [     NUM_SP*`GK_ID_W-1:0]    s_awid;
  wire [   NUM_SP*`GK_ADDR_W-1:0]    s_awaddr;
  wire [              NUM_SP*8-1:0]  s_awlen;
  wire [              NUM_SP*3-1:0]  s_awsize;
  wire [              NUM_SP*2-1:0]  s_awburst;
  wire [                 NUM_SP-1:0] s_awlock;
  wire [              NUM_SP*4-1:0]  s_awcache;
  wire [              NUM_SP*3-1:0]  s_awprot;
  wire [              NUM_SP*4-1:0]  s_awqos;
  wire [   NUM_SP*`GK_PART_W-1:0]    s_awuser;
  wire [                 NUM_SP-1:0] s_wvalid;
  wire [                 NUM_SP-1:0] s_wready;
  wire [NUM_SP*`GK_SP_DATA_W-1:0]    s_wdata;
  wire [NUM_SP*`GK_SP_STRB_W-1:0]    s_wstrb;
  wire [                 NUM_SP-1:0] s_wlast;
  wire [                 NUM_SP-1:0] s_bvalid;
  wire [                 NUM_SP-1:0] s_bready;
  wire [     NUM_SP*`GK_ID_W-1:0]    s_bid;
  wire [              NUM_SP*2-1:0]  s_bresp;
  wire [                 NUM_SP-1:0] s_arvalid;
  wire [                 NUM_SP-1:0] s_arready;
  wire [     NUM_SP*`GK_ID_W-1:0]    s_arid;
  wire [   NUM_SP*`GK_ADDR_W-1:0]    s_araddr;
  wire [              NUM_SP*8-1:0]  s_arlen;
  wire [              NUM_SP*3-1:0]  s_arsize;
  wire [              NUM_SP*2-1:0]  s_arburst;
  wire [                 NUM_SP-1:0] s_arlock;
  wire [              NUM_SP*4-1:0]  s_arcache;
  wire [              NUM_SP*3-1:0]  s_arprot;
  wire [              NUM_SP*4-1:0]  s_arqos;
  wire [   NUM_SP*`GK_PART_W-1:0]    s_aruser;
  wire [                 NUM_SP-1:0] s_rvalid;
  wire [                 NUM_SP-1:0] s_rready;
  wire [     NUM_SP*`GK_ID_W-1:0]    s_rid;
  wire [NUM_SP*`GK_SP_DATA_W-1:0]    s_rdata;
  wire [              NUM_SP*2-1:0]  s_rresp;
  wire [                 NUM_SP-1:0] s_rlast;
  wire [                 NUM_SP-1:0] s_ruser;

  wire [                 NUM_NP-1:0] n_awvalid;
  wire [                 NUM_NP-1:0] n_awready;
  wire [NUM_NP*`GK_NEAR_ID_W-1:0]    n_awid;
  wire [  NUM_NP*`GK_NEAR_AW-1:0]    n_awaddr;
  wire [              NUM_NP*8-1:0]  n_awlen;
  wire [              NUM_NP*3-1:0]  n_awsize;
  wire [              NUM_NP*2-1:0]  n_awburst;
  wire [                 NUM_NP-1:0] n_wvalid;
  wire [                 NUM_NP-1:0] n_wready;
  wire [NUM_NP*`GK_MP_DATA_W-1:0]    n_wdata;
  wire [NUM_NP*`GK_MP_STRB_W-1:0]    n_wstrb;
  wire [                 NUM_NP-1:0] n_wlast;
  wire [                 NUM_NP-1:0] n_bvalid;
  wire [                 NUM_NP-1:0] n_bready;
  wire [NUM_NP*`GK_NEAR_ID_W-1:0]    n_bid;
  wire [              NUM_NP*2-1:0]  n_bresp;
  wire [                 NUM_NP-1:0] n_arvalid;
  wire [                 NUM_NP-1:0] n_arready;
  wire [NUM_NP*`GK_NEAR_ID_W-1:0]    n_arid;
  wire [  NUM_NP*`GK_NEAR_AW-1:0]    n_araddr;
  wire [              NUM_NP*8-1:0]  n_arlen;
  wire [              NUM_NP*3-1:0]  n_arsize;
  wire [              NUM_NP*2-1:0]  n_arburst;
  wire [                 NUM_NP-1:0] n_rvalid;
  wire [                 NUM_NP-1:0] n_rready;
  wire [NUM_NP*`GK_NEAR_ID_W-1:0]    n_rid;
  wire [NUM_NP*`GK_MP_DATA_W-1:0]    n_rdata;
  wire [              NUM_NP*2-1:0]  n_rresp;
  wire [                 NUM_NP-1:0] n_rlast;

  wire [        `GK_FAR_ID_W-1:0]    f_awid;
  wire [        `GK_FAR_ID_W-1:0]    f_arid;
  wire [          `GK_ADDR_W-1:0]    f_awaddr;
  wire [          `GK_ADDR_W-1:0]    f_araddr;
  wire                               irq;

  gk_slc u_dut (
      .clk           (clk),
      .rst_n         (ctrl.rst_n),
      .s_awvalid     (s_awvalid),
      .s_awready     (s_awready),
      .s_awid        (s_awid),
      .s_awaddr      (s_awaddr),
      .s_awlen       (s_awlen),
      .s_awsize      (s_awsize),
      .s_awburst     (s_awburst),
      .s_awlock      (s_awlock),
      .s_awcache     (s_awcache),
      .s_awprot      (s_awprot),
      .s_awqos       (s_awqos),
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
      .s_arlock      (s_arlock),
      .s_arcache     (s_arcache),
      .s_arprot      (s_arprot),
      .s_arqos       (s_arqos),
      .s_aruser      (s_aruser),
      .s_rvalid      (s_rvalid),
      .s_rready      (s_rready),
      .s_rid         (s_rid),
      .s_rdata       (s_rdata),
      .s_rresp       (s_rresp),
      .s_rlast       (s_rlast),
      .s_ruser       (s_ruser),
      .m_near_awvalid(n_awvalid),
      .m_near_awready(n_awready),
      .m_near_awid   (n_awid),
      .m_near_awaddr (n_awaddr),
      .m_near_awlen  (n_awlen),
      .m_near_awsize (n_awsize),
      .m_near_awburst(n_awburst),
      .m_near_wvalid (n_wvalid),
      .m_near_wready (n_wready),
      .m_near_wdata  (n_wdata),
      .m_near_wstrb  (n_wstrb),
      .m_near_wlast  (n_wlast),
      .m_near_bvalid (n_bvalid),
      .m_near_bready (n_bready),
      .m_near_bid    (n_bid),
      .m_near_bresp  (n_bresp),
      .m_near_arvalid(n_arvalid),
      .m_near_arready(n_arready),
      .m_near_arid   (n_arid),
      .m_near_araddr (n_araddr),
      .m_near_arlen  (n_arlen),
      .m_near_arsize (n_arsize),
      .m_near_arburst(n_arburst),
      .m_near_rvalid (n_rvalid),
      .m_near_rready (n_rready),
      .m_near_rid    (n_rid),
      .m_near_rdata  (n_rdata),
      .m_near_rresp  (n_rresp),
      .m_near_rlast  (n_rlast),
      .m_far_awvalid (far_if.awvalid),
      .m_far_awready (far_if.awready),
      .m_far_awid    (f_awid),
      .m_far_awaddr  (f_awaddr),
      .m_far_awlen   (far_if.awlen),
      .m_far_awsize  (far_if.awsize),
      .m_far_awburst (far_if.awburst),
      .m_far_wvalid  (far_if.wvalid),
      .m_far_wready  (far_if.wready),
      .m_far_wdata   (far_if.wdata),
      .m_far_wstrb   (far_if.wstrb),
      .m_far_wlast   (far_if.wlast),
      .m_far_wuser   (far_if.wuser),
      .m_far_bvalid  (far_if.bvalid),
      .m_far_bready  (far_if.bready),
      .m_far_bid     (far_if.bid[`GK_FAR_ID_W-1:0]),
      .m_far_bresp   (far_if.bresp),
      .m_far_arvalid (far_if.arvalid),
      .m_far_arready (far_if.arready),
      .m_far_arid    (f_arid),
      .m_far_araddr  (f_araddr),
      .m_far_arlen   (far_if.arlen),
      .m_far_arsize  (far_if.arsize),
      .m_far_arburst (far_if.arburst),
      .m_far_rvalid  (far_if.rvalid),
      .m_far_rready  (far_if.rready),
      .m_far_rid     (far_if.rid[`GK_FAR_ID_W-1:0]),
      .m_far_rdata   (far_if.rdata),
      .m_far_rresp   (far_if.rresp),
      .m_far_rlast   (far_if.rlast),
      .m_far_ruser   (far_if.ruser),
      .s_apb_psel    (apb_if.psel),
      .s_apb_penable (apb_if.penable),
      .s_apb_pwrite  (apb_if.pwrite),
      .s_apb_paddr   (apb_if.paddr),
      .s_apb_pwdata  (apb_if.pwdata),
      .s_apb_pstrb   (apb_if.pstrb),
      .s_apb_pprot   (apb_if.pprot),
      .s_apb_pready  (apb_if.pready),
      .s_apb_prdata  (apb_if.prdata),
      .s_apb_pslverr (apb_if.pslverr),
      .irq           (irq)
  );

  assign far_if.awid   = 8'(f_awid);
  assign far_if.arid   = 8'(f_arid);
  assign far_if.awaddr = f_awaddr;
  assign far_if.araddr = f_araddr;
  assign apb_if.irq    = irq;

  // --------------------------------------------------------------------------
  // Slave port bundles onto the packed design ports
  // --------------------------------------------------------------------------
  for (genvar port = 0; port < NUM_SP; port++) begin : g_slave
    assign s_awvalid[port]                           = slave_if[port].awvalid;
    assign slave_if[port].awready                    = s_awready[port];
    assign s_awid[port*`GK_ID_W+:`GK_ID_W]           = slave_if[port].awid;
    assign s_awaddr[port*`GK_ADDR_W+:`GK_ADDR_W]     = slave_if[port].awaddr;
    assign s_awlen[port*8+:8]                        = slave_if[port].awlen;
    assign s_awsize[port*3+:3]                       = slave_if[port].awsize;
    assign s_awburst[port*2+:2]                      = slave_if[port].awburst;
    assign s_awlock[port]                            = slave_if[port].awlock;
    assign s_awcache[port*4+:4]                      = slave_if[port].awcache;
    assign s_awprot[port*3+:3]                       = slave_if[port].awprot;
    assign s_awqos[port*4+:4]                        = slave_if[port].awqos;
    assign s_awuser[port*`GK_PART_W+:`GK_PART_W]     = slave_if[port].awuser;
    assign s_wvalid[port]                            = slave_if[port].wvalid;
    assign slave_if[port].wready                     = s_wready[port];
    assign s_wdata[port*`GK_SP_DATA_W+:`GK_SP_DATA_W] = slave_if[port].wdata;
    assign s_wstrb[port*`GK_SP_STRB_W+:`GK_SP_STRB_W] = slave_if[port].wstrb;
    assign s_wlast[port]                             = slave_if[port].wlast;
    assign slave_if[port].bvalid                     = s_bvalid[port];
    assign s_bready[port]                            = slave_if[port].bready;
    assign slave_if[port].bid                        = s_bid[port*`GK_ID_W+:`GK_ID_W];
    assign slave_if[port].bresp                      = s_bresp[port*2+:2];
    assign s_arvalid[port]                           = slave_if[port].arvalid;
    assign slave_if[port].arready                    = s_arready[port];
    assign s_arid[port*`GK_ID_W+:`GK_ID_W]           = slave_if[port].arid;
    assign s_araddr[port*`GK_ADDR_W+:`GK_ADDR_W]     = slave_if[port].araddr;
    assign s_arlen[port*8+:8]                        = slave_if[port].arlen;
    assign s_arsize[port*3+:3]                       = slave_if[port].arsize;
    assign s_arburst[port*2+:2]                      = slave_if[port].arburst;
    assign s_arlock[port]                            = slave_if[port].arlock;
    assign s_arcache[port*4+:4]                      = slave_if[port].arcache;
    assign s_arprot[port*3+:3]                       = slave_if[port].arprot;
    assign s_arqos[port*4+:4]                        = slave_if[port].arqos;
    assign s_aruser[port*`GK_PART_W+:`GK_PART_W]     = slave_if[port].aruser;
    assign slave_if[port].rvalid                     = s_rvalid[port];
    assign s_rready[port]                            = slave_if[port].rready;
    assign slave_if[port].rid                        = s_rid[port*`GK_ID_W+:`GK_ID_W];
    assign slave_if[port].rdata                      = s_rdata[port*`GK_SP_DATA_W+:`GK_SP_DATA_W];
    assign slave_if[port].rresp                      = s_rresp[port*2+:2];
    assign slave_if[port].rlast                      = s_rlast[port];
    assign slave_if[port].ruser                      = s_ruser[port];
  end

  // --------------------------------------------------------------------------
  // Near-memory bundles onto the packed design ports
  // --------------------------------------------------------------------------
  for (genvar port = 0; port < NUM_NP; port++) begin : g_near
    assign near_if[port].awvalid                     = n_awvalid[port];
    assign n_awready[port]                           = near_if[port].awready;
    assign near_if[port].awid                        = n_awid[port*`GK_NEAR_ID_W+:`GK_NEAR_ID_W];
    assign near_if[port].awaddr                      = 48'(n_awaddr[port*`GK_NEAR_AW+:`GK_NEAR_AW]);
    assign near_if[port].awlen                       = n_awlen[port*8+:8];
    assign near_if[port].awsize                      = n_awsize[port*3+:3];
    assign near_if[port].awburst                     = n_awburst[port*2+:2];
    assign near_if[port].wvalid                      = n_wvalid[port];
    assign n_wready[port]                            = near_if[port].wready;
    assign near_if[port].wdata                       = n_wdata[port*`GK_MP_DATA_W+:`GK_MP_DATA_W];
    assign near_if[port].wstrb                       = n_wstrb[port*`GK_MP_STRB_W+:`GK_MP_STRB_W];
    assign near_if[port].wlast                       = n_wlast[port];
    assign near_if[port].wuser                       = 1'b0;
    assign n_bvalid[port]                            = near_if[port].bvalid;
    assign near_if[port].bready                      = n_bready[port];
    assign n_bid[port*`GK_NEAR_ID_W+:`GK_NEAR_ID_W]  = near_if[port].bid;
    assign n_bresp[port*2+:2]                        = near_if[port].bresp;
    assign near_if[port].arvalid                     = n_arvalid[port];
    assign n_arready[port]                           = near_if[port].arready;
    assign near_if[port].arid                        = n_arid[port*`GK_NEAR_ID_W+:`GK_NEAR_ID_W];
    assign near_if[port].araddr                      = 48'(n_araddr[port*`GK_NEAR_AW+:`GK_NEAR_AW]);
    assign near_if[port].arlen                       = n_arlen[port*8+:8];
    assign near_if[port].arsize                      = n_arsize[port*3+:3];
    assign near_if[port].arburst                     = n_arburst[port*2+:2];
    assign n_rvalid[port]                            = near_if[port].rvalid;
    assign near_if[port].rready                      = n_rready[port];
    assign n_rid[port*`GK_NEAR_ID_W+:`GK_NEAR_ID_W]  = near_if[port].rid;
    assign n_rdata[port*`GK_MP_DATA_W+:`GK_MP_DATA_W] = near_if[port].rdata;
    assign n_rresp[port*2+:2]                        = near_if[port].rresp;
    assign n_rlast[port]                             = near_if[port].rlast;
  end

  // --------------------------------------------------------------------------
  // Test plan cover points
  // --------------------------------------------------------------------------
  // A gate-level build has a unit netlist in place of its RTL, so the cover
  // points and the array access below, which read signals inside the units,
  // are left out of it.
`ifndef GK_GATES
  gk_coverage u_coverage (
      .clk  (clk),
      .rst_n(ctrl.rst_n)
  );
`endif

  // --------------------------------------------------------------------------
  // Virtual interface handles
  // --------------------------------------------------------------------------
  virtual gk_axi_if slave_vif[4];
  virtual gk_mem_if near_vif [2];

  for (genvar port = 0; port < NUM_SP; port++) begin : g_slave_vif
    initial slave_vif[port] = slave_if[port];
  end
  for (genvar port = 0; port < NUM_NP; port++) begin : g_near_vif
    initial near_vif[port] = near_if[port];
  end

  // --------------------------------------------------------------------------
  // Tag and pseudo-LRU arrays, for error injection
  // --------------------------------------------------------------------------
`ifndef GK_GATES
  // The bound RAM checker keeps its own copy of the array, so a flipped bit
  // is copied there as well.
`define GK_TAG_ARRAYS(BANK) \
      BANK: begin \
        gk_tag_access::row_bits  = $bits(u_dut.g_bank[BANK].u_bank.u_front.u_row_ram.g_flop.mem[0]); \
        gk_tag_access::plru_bits = $bits(u_dut.g_bank[BANK].u_bank.u_front.u_plru_ram.g_flop.mem[0]); \
        case (gk_tag_access::op) \
          gk_tag_access::OP_FLIP_ROW: begin \
            u_dut.g_bank[BANK].u_bank.u_front.u_row_ram.g_flop.mem[gk_tag_access::row][gk_tag_access::bit_index] = \
                ~u_dut.g_bank[BANK].u_bank.u_front.u_row_ram.g_flop.mem[gk_tag_access::row][gk_tag_access::bit_index]; \
            u_dut.g_bank[BANK].u_bank.u_front.u_row_ram.u_lib_ram_1rw_chk.shadow[gk_tag_access::row] = \
                u_dut.g_bank[BANK].u_bank.u_front.u_row_ram.g_flop.mem[gk_tag_access::row]; \
          end \
          gk_tag_access::OP_XOR_ROW: begin \
            u_dut.g_bank[BANK].u_bank.u_front.u_row_ram.g_flop.mem[gk_tag_access::row] = \
                u_dut.g_bank[BANK].u_bank.u_front.u_row_ram.g_flop.mem[gk_tag_access::row] ^ \
                gk_tag_access::mask[$bits(u_dut.g_bank[BANK].u_bank.u_front.u_row_ram.g_flop.mem[0])-1:0]; \
            u_dut.g_bank[BANK].u_bank.u_front.u_row_ram.u_lib_ram_1rw_chk.shadow[gk_tag_access::row] = \
                u_dut.g_bank[BANK].u_bank.u_front.u_row_ram.g_flop.mem[gk_tag_access::row]; \
          end \
          gk_tag_access::OP_FLIP_PLRU: begin \
            u_dut.g_bank[BANK].u_bank.u_front.u_plru_ram.g_flop.mem[gk_tag_access::row][gk_tag_access::bit_index] = \
                ~u_dut.g_bank[BANK].u_bank.u_front.u_plru_ram.g_flop.mem[gk_tag_access::row][gk_tag_access::bit_index]; \
            u_dut.g_bank[BANK].u_bank.u_front.u_plru_ram.u_lib_ram_1r1w_chk.shadow[gk_tag_access::row] = \
                u_dut.g_bank[BANK].u_bank.u_front.u_plru_ram.g_flop.mem[gk_tag_access::row]; \
          end \
          default: ; \
        endcase \
        if (gk_tag_access::op == gk_tag_access::OP_READ_PLRU || \
            gk_tag_access::op == gk_tag_access::OP_FLIP_PLRU) \
          gk_tag_access::data = gk_tag_access::MAX_ROW_BITS'(u_dut.g_bank[BANK].u_bank.u_front.u_plru_ram.g_flop.mem[gk_tag_access::row]); \
        else \
          gk_tag_access::data = gk_tag_access::MAX_ROW_BITS'(u_dut.g_bank[BANK].u_bank.u_front.u_row_ram.g_flop.mem[gk_tag_access::row]); \
      end

  always @(negedge clk)
    if (gk_tag_access::pending) begin
      case (gk_tag_access::bank)
        `GK_TAG_ARRAYS(0)
        `GK_TAG_ARRAYS(1)
        `GK_TAG_ARRAYS(2)
        `GK_TAG_ARRAYS(3)
        default: ;
      endcase
      gk_tag_access::pending = 1'b0;
    end
`undef GK_TAG_ARRAYS

  // --------------------------------------------------------------------------
  // Hint table
  // --------------------------------------------------------------------------
  // Each bank's slice of the hint table is a one-bit flop array, and SLICE
  // is always a literal
`define GK_HINT_BIT(SLICE, INDEX) \
      u_dut.g_bank[SLICE].u_bank.u_front.u_hint.u_table.g_flop.mem[INDEX]
  initial gk_hint_access::available = 1'b1;

  always @(negedge clk)
    if (gk_hint_access::pending) begin
      for (int index = 0; index < gk_hint_access::SLICE_ENTRIES; index++) begin
        gk_hint_access::entries[index] = 1'(`GK_HINT_BIT(0, index));
        gk_hint_access::entries[gk_hint_access::SLICE_ENTRIES+index] = 1'(`GK_HINT_BIT(1, index));
        gk_hint_access::entries[2*gk_hint_access::SLICE_ENTRIES+index] = 1'(`GK_HINT_BIT(2, index));
        gk_hint_access::entries[3*gk_hint_access::SLICE_ENTRIES+index] = 1'(`GK_HINT_BIT(3, index));
      end
      gk_hint_access::pending = 1'b0;
    end
`undef GK_HINT_BIT
`endif

  // --------------------------------------------------------------------------
  // Port events by clock edge
  // --------------------------------------------------------------------------
  // Read in a module process, so every value is the one before the edge
  logic irq_before;

  always @(posedge clk) begin
    gk_port_log::edge_count++;
    if (gk_port_log::enabled) begin
      if (apb_if.psel && apb_if.penable && apb_if.pready && apb_if.pwrite)
        gk_port_log::apb_write_edge[apb_if.paddr] = gk_port_log::edge_count;
      if (far_if.rvalid && far_if.rready) gk_port_log::far_r_edges.push_back(gk_port_log::edge_count);
      if (far_if.wvalid && far_if.wready) gk_port_log::far_w_edges.push_back(gk_port_log::edge_count);
      if (irq === 1'b1 && irq_before !== 1'b1)
        gk_port_log::irq_rise_edges.push_back(gk_port_log::edge_count);
    end
    irq_before = irq;
  end

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  gk_env  env;
  gk_test test;
  string  test_name;
  int     seed;
  int     timeout_cycles;
  int     mean_quantum;

  initial begin
    ctrl.rst_n = 1'b0;
    if (!$value$plusargs("GK_TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("GK_SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("GK_TIMEOUT=%d", timeout_cycles)) timeout_cycles = 2000000;
    if (!$value$plusargs("GK_QUANTUM=%d", mean_quantum)) mean_quantum = 64;
    if ($test$plusargs("GK_VERBOSE")) gk_tb::verbose = 1;
    void'($urandom(seed));
    #1;

    env = new(
`ifdef GK_BUILD_SMALL
        1'b1,
`else
        1'b0,
`endif
        NUM_SP, NUM_NP, `GK_NUM_PART, `GK_WAYS, `GK_WAY_W, `GK_SET_W, ctrl);
    env.seed = seed;
    env.build(slave_vif, near_vif, far_if, apb_if, mean_quantum);
    void'($value$plusargs("GK_WATCHDOG=%d", env.watchdog_limit));
    void'($value$plusargs("GK_MAINT_LIMIT=%d", env.maint_limit));

    test = gk_make_test(test_name);
    if (test == null) begin
      $display("GK_RESULT FAIL unknown test %s", test_name);
      $fatal(1, "unknown test");
    end
    test.env  = env;
    test.name = test_name;
    gk_tb::info($sformatf("test %s, %s build, seed %0d", test_name,
                          env.small_build ? "small" : "large", seed));
    test.configure();
    env.start();
    test.run();
    env.end_of_test();
    if (test_name inside {"worked_sequences", "o4_nt_pin", "l3_nt_displace_write",
                          "m1_nt_read_write", "nt_refill_displace", "nt_all_busy",
                          "rc2_hint_recover", "random_traffic", "nt_lost_hint"})
      env.check_hint_table(1'b0);
    env.sb.report();
    if (gk_tb::errors == 0) begin
      $display("GK_RESULT PASS %s", test_name);
      $finish;
    end else begin
      $display("GK_RESULT FAIL %s with %0d errors", test_name, gk_tb::errors);
      $fatal(1, "test failed");
    end
  end

  always @(negedge clk)
    if (gk_tb::cycle > longint'(timeout_cycles)) begin
      $display("GK_RESULT FAIL %s timed out at %0d cycles", test_name, timeout_cycles);
      $fatal(1, "timeout");
    end

endmodule
