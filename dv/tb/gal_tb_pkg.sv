package gal_tb_pkg;

  import gal_pkg::*;

  typedef logic [AxiAddrW-1:0] addr_t;

  longint unsigned cycle;
  int unsigned error_count;

  // sparse memory
  byte unsigned mem[addr_t];

  function automatic void mem_write8(addr_t addr, byte unsigned value);
    mem[addr] = value;
  endfunction

  function automatic byte unsigned mem_read8(addr_t addr);
    if (mem.exists(addr)) begin
      return mem[addr];
    end
    return 8'h00;
  endfunction

  function automatic void mem_fill(addr_t addr, int unsigned bytes, byte unsigned value);
    for (int unsigned i = 0; i < bytes; i++) begin
      mem_write8(addr + addr_t'(i), value);
    end
  endfunction

  // bump allocator
  addr_t alloc_next = 40'h00_1000_0000;

  function automatic addr_t alloc(int unsigned bytes, int unsigned align);
    addr_t addr;
    addr = (alloc_next + addr_t'(align - 1)) & ~addr_t'(align - 1);
    alloc_next = addr + addr_t'(bytes);
    return addr;
  endfunction

  // place a buffer so that it straddles a 4 KB boundary
  function automatic addr_t alloc_across_4k(int unsigned bytes, int unsigned align,
                                            int unsigned prior);
    addr_t addr;
    addr = ((alloc_next + 40'hFFF) & ~addr_t'(40'hFFF)) + 40'h1000 - addr_t'(prior);
    addr = addr & ~addr_t'(align - 1);
    alloc_next = addr + addr_t'(bytes);
    return addr;
  endfunction

  // bus behaviour
  typedef struct {
    int unsigned read_latency_min;
    int unsigned read_latency_max;
    int unsigned write_latency_min;
    int unsigned write_latency_max;
    int unsigned ar_ready_pct;
    int unsigned r_valid_pct;
    int unsigned aw_ready_pct;
    int unsigned w_ready_pct;
    int unsigned b_valid_pct;
    bit interleave;
    bit reorder;
  } bus_cfg_t;

  bus_cfg_t bus_cfg = '{
      read_latency_min: 4,
      read_latency_max: 40,
      write_latency_min: 2,
      write_latency_max: 30,
      ar_ready_pct: 70,
      r_valid_pct: 80,
      aw_ready_pct: 70,
      w_ready_pct: 75,
      b_valid_pct: 80,
      interleave: 1'b1,
      reorder: 1'b1
  };

  function automatic void bus_ideal();
    bus_cfg = '{
        read_latency_min: 1,
        read_latency_max: 1,
        write_latency_min: 1,
        write_latency_max: 1,
        ar_ready_pct: 100,
        r_valid_pct: 100,
        aw_ready_pct: 100,
        w_ready_pct: 100,
        b_valid_pct: 100,
        interleave: 1'b0,
        reorder: 1'b0
    };
  endfunction

  function automatic void bus_random();
    bus_cfg = '{
        read_latency_min: 4,
        read_latency_max: 40,
        write_latency_min: 2,
        write_latency_max: 30,
        ar_ready_pct: 70,
        r_valid_pct: 80,
        aw_ready_pct: 70,
        w_ready_pct: 75,
        b_valid_pct: 80,
        interleave: 1'b1,
        reorder: 1'b1
    };
  endfunction

  // error injection
  typedef struct {
    addr_t lo;
    addr_t hi;
    bit write;
    logic [1:0] resp;
  } err_range_t;

  err_range_t err_ranges[$];
  int err_read_after = -1;
  int err_write_after = -1;
  logic [1:0] err_count_resp = AXI_RESP_SLVERR;

  function automatic void err_clear();
    err_ranges.delete();
    err_read_after  = -1;
    err_write_after = -1;
  endfunction

  function automatic void err_add_range(addr_t lo, int unsigned bytes, bit write, logic [1:0] resp);
    err_range_t range;
    range.lo = lo;
    range.hi = lo + addr_t'(bytes) - 1;
    range.write = write;
    range.resp = resp;
    err_ranges.push_back(range);
  endfunction

  function automatic logic [1:0] err_lookup(addr_t lo, addr_t hi, bit write);
    foreach (err_ranges[i]) begin
      if (err_ranges[i].write == write && lo <= err_ranges[i].hi && hi >= err_ranges[i].lo) begin
        return err_ranges[i].resp;
      end
    end
    return AXI_RESP_OKAY;
  endfunction

  // A read that overlaps a held range gets no data until the range is released, and reads of
  // other IDs are returned past it, as the read channel allows.
  typedef struct {
    addr_t lo;
    addr_t hi;
  } read_hold_t;

  read_hold_t read_holds[$];

  function automatic void read_hold(addr_t lo, int unsigned bytes);
    read_holds.push_back(read_hold_t'{lo, lo + addr_t'(bytes) - 1});
  endfunction

  function automatic void read_release(addr_t lo);
    foreach (read_holds[i]) begin
      if (read_holds[i].lo == lo) begin
        read_holds.delete(i);
        return;
      end
    end
  endfunction

  function automatic bit read_held(addr_t lo, addr_t hi);
    foreach (read_holds[i]) begin
      if (lo <= read_holds[i].hi && hi >= read_holds[i].lo) return 1'b1;
    end
    return 1'b0;
  endfunction

  // write log for ordering checks
  typedef struct {
    addr_t lo;
    addr_t hi;
    longint unsigned aw_cycle;
    longint unsigned first_w_cycle;
    longint unsigned last_w_cycle;
    longint unsigned b_cycle;
    logic [1:0] resp;
  } write_rec_t;

  write_rec_t write_log[$];

  typedef struct {
    addr_t lo;
    addr_t hi;
    longint unsigned cycle;
    longint unsigned last_cycle;
  } read_rec_t;

  read_rec_t read_log[$];

  // bus statistics
  int unsigned reads_in_flight;
  int unsigned reads_in_flight_max;
  int unsigned reads_interleaved;
  int unsigned reads_reordered;
  int unsigned boundary_errors;
  int unsigned write_split_errors;
  int unsigned protocol_errors;
  int unsigned read_bursts;
  int unsigned write_bursts;

  function automatic void stats_clear();
    reads_in_flight_max = reads_in_flight;
    reads_interleaved = 0;
    reads_reordered = 0;
    read_bursts = 0;
    write_bursts = 0;
  endfunction

  // list engine handshakes, recorded by every bound gal_tb_engine_probe
  typedef enum int {
    EngineStart,
    EngineEnd,
    EngineVerdict
  } engine_event_kind_e;

  typedef struct {
    longint unsigned cycle;
    int engine;
    engine_event_kind_e kind;
    int tag;
    bit hit;
    bit aborted;
  } engine_event_t;

  engine_event_t engine_events[$];
  int engine_probes;

  // causes of the cycles of one decode, from its start to the cycle its engine can take the
  // next start
  typedef enum int {
    SplitStep,
    SplitDescent,
    SplitSched,
    SplitQueue,
    SplitVerdict,
    SplitStopTest,
    SplitStop,
    SplitLast,
    SplitOther
  } split_cause_e;

  localparam int SplitCauses = 9;
  function automatic string split_name(int cause);
    case (cause)
      SplitStep: return "list steps";
      SplitDescent: return "descent";
      SplitSched: return "schedule read";
      SplitQueue: return "report queue";
      SplitVerdict: return "verdict hand-off";
      SplitStopTest: return "stop test";
      SplitStop: return "stop to ready";
      SplitLast: return "last node to ready";
      default: return "other";
    endcase
  endfunction

  typedef struct {
    int engine;
    int tag;
    longint unsigned start_cycle;
    longint unsigned ready_cycle;
    bit stopped;
    int cycles[SplitCauses];
  } engine_split_t;

  // one entry per decode that reached its ready cycle, keyed by start cycle and engine
  engine_split_t engine_splits[longint unsigned];

  function automatic longint unsigned split_key(longint unsigned start_cycle, int engine);
    return start_cycle * 64 + longint'(engine);
  endfunction

  // runs of cycles with every verdict store entry in use, recorded by gal_tb_store_probe
  typedef struct {
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    int oldest_tag;
    int job;
    int verdicts_in;
    int next_tag;
    longint unsigned next_cycle;
  } store_full_t;

  store_full_t store_full_spans[$];
  int store_probes;
  int store_probe_faults;

  function automatic void fail(string msg);
    error_count++;
    $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic void note(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  // gaussian draw from the seeded generator
  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic int unsigned urange(int unsigned lo, int unsigned hi);
    if (hi <= lo) begin
      return lo;
    end
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

endpackage
