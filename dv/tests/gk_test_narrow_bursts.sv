// ============================================================================
// gk_test_narrow_bursts.sv : narrow WRAP, FIXED and INCR bursts under races
// ============================================================================
// Every case owns a 1 KiB region of its own sector, so cases never touch the
// same bytes and every read that does not race its write has one allowed
// value. An INCR must not cross a 4 KiB boundary, so the boundary is met by
// a burst that ends on the last byte of one sector and one that starts on
// the first byte of the next.
class gk_test_narrow_bursts extends gk_test;

  localparam int BURST_FIXED  = 0;
  localparam int BURST_INCR   = 1;
  localparam int BURST_WRAP   = 2;
  localparam int REGION_BYTES = 1024;
  localparam int FIRST_SET    = 200;
  localparam int PART         = 1;

  // Subsector states before the write
  localparam int STATE_ABSENT = 0;
  localparam int STATE_CLEAN  = 1;
  localparam int STATE_DIRTY  = 2;
  localparam int STATE_MIXED  = 3;

  typedef struct {
    int        burst;
    int        size;
    int        len;
    int        region;
    int        group;
    int        pattern;
    bit [47:0] sector;
    bit [47:0] start;
    bit        full_strobes;
  } case_t;

  case_t cases [$];
  int    rounds = 4;
  int    groups;
  int    span;

  virtual function void configure();
    void'($value$plusargs("GK_ROUNDS=%d", rounds));
    for (int port = 0; port < env.num_sp; port++) begin
      env.master[port].max_outstanding = 16;
      env.master[port].rready_pct      = 70 + $urandom_range(30);
      env.master[port].bready_pct      = 70 + $urandom_range(30);
    end
    env.near.latency    = 20 + $urandom_range(40);
    env.near.wr_latency = 20 + $urandom_range(40);
    env.far.latency     = 60 + $urandom_range(100);
    env.far.wr_latency  = 60 + $urandom_range(100);
  endfunction

  // --------------------------------------------------------------------------
  // Case list
  // --------------------------------------------------------------------------
  // Start address inside the case's region, chosen by burst type and region
  function bit [47:0] start_of(int burst, int size, int len, int region, int variant,
                               bit [47:0] sector);
    int nb     = 1 << size;
    int bytes  = nb * (len + 1);
    int base   = region * REGION_BYTES;
    int offset;
    case (burst)
      BURST_WRAP: begin
        int window = bytes;
        int first;
        // Windows up to a beat sit inside one 32-byte beat at 0x60, larger
        // ones end on a subsector boundary, and 512 bytes spans two
        if (window <= 32) first = base + 256 + 'h60 + ((window <= 16) ? 'h10 : 0);
        else if (window <= 256) first = base + 512 - window;
        else first = base + 512;
        case (variant % 3)
          0: offset = first;
          1: offset = first + (window / 2 + nb) % window;
          default: offset = first + window - nb;
        endcase
      end
      BURST_FIXED: begin
        if (region == 0) offset = (variant % 2) ? nb / 2 : 0;
        else if (region == 3) offset = 4096 - nb + ((variant % 2) ? nb / 2 : 0);
        else if (variant % 2) offset = base + 512 - nb + nb / 2;
        else offset = base + 256 + 'h40;
      end
      default: begin
        int unaligned = (nb > 1 && variant % 2) ? nb / 2 : 0;
        if (region == 0) offset = unaligned;
        else if (region == 3) offset = 4096 - bytes + unaligned;
        else if (variant % 2) offset = base + 512 - (bytes / 2 & ~(nb - 1)) + unaligned;
        else offset = base + 256 + 'h40;
      end
    endcase
    return sector | 48'(offset);
  endfunction

  // Each round takes new sectors in the same sets and turns the pattern of
  // subsector states by one
  function void build_round(int round);
    int variant = 0;
    int first   = cases.size();
    for (int size = 0; size <= 5; size++) begin
      for (int len = 0; len < 16; len++) begin
        add_case(round, first, BURST_INCR, size, len, variant);
        add_case(round, first, BURST_FIXED, size, len, variant);
        variant++;
      end
      for (int wrap_len = 1; wrap_len < 16; wrap_len = wrap_len * 2 + 1)
        for (int start = 0; start < 3; start++)
          add_case(round, first, BURST_WRAP, size, wrap_len, start);
    end
    groups = (cases.size() + 3) / 4;
  endfunction

  // The region turns with the group, so every burst type meets every region
  function void add_case(int round, int first, int burst, int size, int len, int variant);
    case_t one;
    int    index = cases.size() - first;
    one.burst        = burst;
    one.size         = size;
    one.len          = len;
    one.group        = cases.size() / 4;
    one.region       = (index + index / 4) % 4;
    one.pattern      = (index / 4 + round) % 4;
    one.sector       = env.addr(FIRST_SET + index / 4, 1 + round, 0, 0);
    one.full_strobes = gk_tb::chance(50);
    one.start        = start_of(burst, size, len, one.region, variant, one.sector);
    cases.push_back(one);
  endfunction

  function int state_of(int index, int sub);
    if (cases[index].pattern == STATE_MIXED) return sub % 3;
    return cases[index].pattern;
  endfunction

  function int port_of(int index);
    return index % env.num_sp;
  endfunction

  function int other_port(int index);
    return (index + 1) % env.num_sp;
  endfunction

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  // Each subsector is read (clean) or written whole (dirty), or left absent
  task automatic set_states();
    for (int index = 0; index < cases.size(); index += 4)
      for (int sub = 0; sub < 16; sub++) begin
        bit [47:0] target = cases[index].sector | (48'(sub) << 8);
        int        port   = (index / 4 + sub) % env.num_sp;
        case (state_of(index, sub))
          STATE_CLEAN: env.master[port].send(env.make_read(port, PART, target, 7, 5, 1, sub % 4));
          STATE_DIRTY:
          env.master[port].send(env.make_write(port, PART, target, 7, 5, 1, sub % 4, 1'b1));
          default: ;
        endcase
      end
    env.wait_idle();
  endtask

  function gk_axi_txn case_txn(int index, bit is_write, int port);
    case_t one = cases[index];
    if (is_write)
      return env.make_write(port, PART, one.start, one.len, one.size, one.burst, index % 4,
                            one.full_strobes);
    return env.make_read(port, PART, one.start, one.len, one.size, one.burst, 4 + index % 4);
  endfunction

  // One maintenance operation over every sector of the test, while the
  // groups are started one after another across the length of its walk
  task automatic race_walk(int op, bit writes);
    bit [47:0] first = cases[0].sector;
    bit [47:0] last  = cases[0].sector;
    foreach (cases[index]) begin
      if (cases[index].sector < first) first = cases[index].sector;
      if (cases[index].sector > last) last = cases[index].sector;
    end
    fork
      env.maint(op, gk_model_pkg::GK_SCOPE_RANGE, PART, first, last);
      for (int group = 0; group < groups; group++) begin
        env.wait_cycles(span / groups / 2 + $urandom_range(span / groups));
        for (int index = group * 4; index < group * 4 + 4; index++) begin
          if (writes) env.master[port_of(index)].send(case_txn(index, 1'b1, port_of(index)));
          else env.master[port_of(index)].send(case_txn(index, 1'b0, port_of(index)));
        end
        env.wait_cycles($urandom_range(8));
        for (int index = group * 4; index < group * 4 + 4; index++)
          env.master[other_port(index)].send(case_txn(index, 1'b0, other_port(index)));
      end
    join
    env.wait_idle();
  endtask

  // Each case read back in its own shape and as its whole region
  task automatic read_back();
    foreach (cases[index]) begin
      bit [47:0] region = cases[index].sector | 48'(cases[index].region * REGION_BYTES);
      env.master[other_port(index)].send(case_txn(index, 1'b0, other_port(index)));
      env.master[port_of(index)].send(env.make_read(port_of(index), PART, region, 31, 5, 1,
                                                    8 + index % 4));
    end
    env.wait_idle();
  endtask

  // After a clean-invalidate and only reads since, far memory must already
  // hold the model's image, so it is compared without another clean
  task automatic check_image();
    int wrong = 0;
    for (int index = 0; index < gk_model_pkg::gk_model_touched_count(); index++) begin
      bit [47:0] base = 48'(gk_model_pkg::gk_model_touched_addr(index));
      for (int beat = 0; beat < 4; beat++) begin
        bit [47:0] line_addr = base + 48'(beat * 64);
        int        bad = gk_model_pkg::gk_model_final_check(
            longint'(line_addr), env.far.read_line(line_addr), int'(env.far.line_poison(line_addr)));
        if (bad != 0) begin
          wrong++;
          if (wrong <= 8)
            gk_tb::error($sformatf("image after the clean-invalidate: %0d bytes wrong at %012h (%s)",
                                   bad, line_addr, gk_model_pkg::gk_model_error()));
        end
      end
    end
    gk_tb::info($sformatf("image after the clean-invalidate: %0d subsectors, %0d beats wrong",
                          gk_model_pkg::gk_model_touched_count(), wrong));
  endtask

  virtual task run();
    bit plain_invalidate = 1'b1;
    span = env.sets * env.ways / 4;
    void'($value$plusargs("GK_SPAN=%d", span));
    void'($value$plusargs("GK_INVALIDATE=%d", plain_invalidate));
    bring_up();
    for (int round = 0; round < rounds; round++) build_round(round);
    gk_tb::info($sformatf("%0d cases in %0d sectors", cases.size(), groups));
    set_states();

    // Writes race a clean of their sectors and a read from another port
    race_walk(gk_model_pkg::GK_MAINT_CLEAN, 1'b1);
    read_back();

    // Reads from both ports race a clean-invalidate
    race_walk(gk_model_pkg::GK_MAINT_CLEAN_INV, 1'b0);
    check_image();

    // Every sector is clean now, so reads that race a plain invalidate have
    // one allowed value whichever side of the visit they fall. The large
    // build can leave this walk out to keep its run short.
    if (plain_invalidate) race_walk(gk_model_pkg::GK_MAINT_INVAL, 1'b0);
  endtask

endclass
