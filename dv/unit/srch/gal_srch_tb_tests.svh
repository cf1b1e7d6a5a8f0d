// job building
// the stand-in engine leaves random bits above A in its payload, which the record must clear
logic [AxiAddrW-1:0] next_addr = 40'h10_0000_0000;

typedef struct {
  logic [CceIdxW-1:0] start_cce;
  logic [7:0] agg_level;
} cand_t;

typedef struct {
  logic [AxiAddrW-1:0] addr;
  int unsigned llr_count;
  int unsigned a;
} hyp_expect_t;

function automatic logic [AxiAddrW-1:0] take_addr(int unsigned bytes);
  logic [AxiAddrW-1:0] addr;
  addr = next_addr;
  next_addr = next_addr + AxiAddrW'(((bytes + 4095) / 4096 + 1) * 4096);
  return addr;
endfunction

function automatic logic [PlanKeyW-1:0] plan_key(logic [AxiAddrW-1:0] addr, int unsigned llr_count,
                                                 int unsigned a);
  return {addr, EW'(llr_count), DciAW'(a)};
endfunction

// abandonment threshold of one code: bits 31:16 when E < N and they are not 0, else bits 15:0
function automatic logic [AbandonW-1:0] rule_threshold(logic [ThresholdW-1:0] field,
                                                       int unsigned e, int unsigned n_log2);
  if (e < (1 << n_log2) && field[31:16] != '0) return field[31:16];
  return field[15:0];
endfunction

function automatic logic [PayloadW-1:0] random_payload();
  logic [PayloadW-1:0] payload;
  for (int i = 0; i < PayloadW; i += 32) begin
    payload[i+:32] = $urandom();
  end
  return payload;
endfunction

function automatic gal_job_t decode_job(int unsigned ring, int unsigned a, int unsigned e,
                                        int unsigned list_log2, int unsigned rnti_count,
                                        logic [AxiAddrW-1:0] src, logic [AxiAddrW-1:0] dst);
  gal_job_t job;
  job = '0;
  job.desc.opcode = OP_DECODE;
  job.desc.list_log2 = 8'(list_log2);
  job.desc.rnti_count = 8'(rnti_count);
  job.desc.tag = $urandom();
  job.desc.src_addr = 64'(src);
  job.desc.dst_addr = 64'(dst);
  job.desc.e_len = 16'(e);
  job.desc.a_len = 16'(a);
  for (int r = 0; r < int'(rnti_count); r++) begin
    job.desc.rnti[r] = 16'($urandom());
  end
  job.ring = RingIdxW'(ring);
  job.slot = SlotW'($urandom());
  return job;
endfunction

function automatic gal_job_t search_job(int unsigned ring, int unsigned size0, int unsigned size1,
                                        int unsigned cce_count, int unsigned cand_count,
                                        int unsigned rnti_count, logic [AxiAddrW-1:0] src,
                                        logic [AxiAddrW-1:0] dst, logic [AxiAddrW-1:0] cand);
  gal_job_t job;
  job = '0;
  job.desc.opcode = OP_SEARCH;
  job.desc.list_log2 = 8'd3;
  job.desc.rnti_count = 8'(rnti_count);
  job.desc.tag = $urandom();
  job.desc.src_addr = 64'(src);
  job.desc.dst_addr = 64'(dst);
  job.desc.cand_addr = 64'(cand);
  job.desc.a_len = 16'(size0);
  job.desc.size1 = 16'(size1);
  job.desc.cce_count = 16'(cce_count);
  job.desc.cand_count = 16'(cand_count);
  for (int r = 0; r < int'(rnti_count); r++) begin
    job.desc.rnti[r] = 16'($urandom());
  end
  job.ring = RingIdxW'(ring);
  job.slot = SlotW'($urandom());
  return job;
endfunction

function automatic void write_list(logic [AxiAddrW-1:0] addr, cand_t list[$]);
  foreach (list[i]) begin
    mem[addr+AxiAddrW'(4*i)]   = list[i].start_cce;
    mem[addr+AxiAddrW'(4*i+1)] = list[i].agg_level;
    mem[addr+AxiAddrW'(4*i+2)] = 8'h00;
    mem[addr+AxiAddrW'(4*i+3)] = 8'h00;
  end
endfunction

function automatic void plan(logic [AxiAddrW-1:0] addr, int unsigned llr_count, int unsigned a,
                             bit hit, int unsigned rnti_index, int unsigned abs_metric,
                             int unsigned delay);
  verdict_plan[plan_key(addr, llr_count, a)] = '{hit, rnti_index, abs_metric, random_payload(),
                                                 delay};
endfunction

function automatic gal_hit_t expected_record(
    gal_job_t job, logic [AxiAddrW-1:0] addr, int unsigned llr_count, int unsigned a,
    int unsigned cand_index, int unsigned start_cce, int unsigned agg_level);
  verdict_plan_t p;
  gal_hit_t record;
  p = verdict_plan[plan_key(addr, llr_count, a)];
  record = '0;
  for (int i = 0; i < PayloadW; i++) record.payload[i] = (i < int'(a)) ? p.payload[i] : 1'b0;
  record.agg_level = 8'(agg_level);
  record.start_cce = 8'(start_cce);
  record.cand_index = 16'(cand_index);
  record.a_len = 8'(a);
  record.rnti_index = 8'(p.rnti_index);
  record.rnti = job.desc.rnti[p.rnti_index];
  record.abs_metric = 32'(p.abs_metric);
  return record;
endfunction

// checks
function automatic void check(bit condition, string what);
  if (!condition) begin
    $display("ERROR at cycle %0d: %s", cycle, what);
    failures++;
  end
endfunction

function automatic void check_record(logic [AxiAddrW-1:0] addr, gal_hit_t record, string what);
  for (int i = 0; i < HitBytes; i++) begin
    if (!mem.exists(addr + AxiAddrW'(i)) || mem[addr+AxiAddrW'(i)] !== record[8*i+:8]) begin
      $display("ERROR: %s byte %0d at %h is %h, expected %h", what, i, addr + AxiAddrW'(i),
               mem.exists(addr + AxiAddrW'(i)) ? mem[addr+AxiAddrW'(i)] : 8'hxx, record[8*i+:8]);
      failures++;
      return;
    end
  end
endfunction

function automatic void check_done(int unsigned index, int unsigned ring, gal_status_e status,
                                   int unsigned hit_count, string what);
  if (index >= dones.size()) begin
    $display("ERROR: %s has no done", what);
    failures++;
    return;
  end
  if (dones[index].ring != RingIdxW'(ring) || dones[index].status != status ||
        dones[index].hit_count != HitCountW'(hit_count)) begin
    $display("ERROR: %s done ring %0d status %s hits %0d, expected ring %0d status %s hits %0d",
             what, dones[index].ring, dones[index].status.name(), dones[index].hit_count, ring,
             status.name(), hit_count);
    failures++;
  end
endfunction

function automatic int count_writes(logic [AxiAddrW-1:0] low, logic [AxiAddrW-1:0] high);
  int n = 0;
  foreach (write_addrs[i]) if (write_addrs[i] >= low && write_addrs[i] < high) n++;
  return n;
endfunction

function automatic int count_gathers(logic [AxiAddrW-1:0] low, logic [AxiAddrW-1:0] high);
  int n = 0;
  foreach (gathers[i]) if (gathers[i].addr >= low && gathers[i].addr < high) n++;
  return n;
endfunction

function automatic int count_starts(logic [AxiAddrW-1:0] low, logic [AxiAddrW-1:0] high);
  int n = 0;
  foreach (start_keys[i]) begin
    logic [AxiAddrW-1:0] addr;
    addr = start_keys[i][PlanKeyW-1-:AxiAddrW];
    if (addr >= low && addr < high) n++;
  end
  return n;
endfunction

// the build of a hypothesis, found by its tag, as a parked build can leave behind later ones
function automatic int build_index(int unsigned fill_index);
  if (fill_index < fills.size()) begin
    for (int i = builds.size() - 1; i >= 0; i--) begin
      if (builds[i].build.ctx.tag == fills[fill_index].fill.tag &&
          builds[i].build.buffer == fills[fill_index].fill.buffer) begin
        return i;
      end
    end
  end
  return -1;
endfunction

function automatic gal_hyp_ctx_t build_of_fill(int unsigned fill_index);
  int i = build_index(fill_index);
  return (i < 0) ? '0 : builds[i].build.ctx;
endfunction

function automatic void report(string name, int unsigned failures_before);
  if (failures == failures_before) begin
    $display("TEST %s PASS", name);
  end else begin
    $display("TEST %s FAIL (%0d errors)", name, failures - failures_before);
  end
endfunction

// host drive
// jobs are driven from one process so that back-to-back jobs keep valid high
gal_job_t job_queue[$];
int unsigned jobs_taken;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    host_srch_job_valid <= 1'b0;
    host_srch_job <= '0;
    jobs_taken <= 0;
  end else begin
    if (host_srch_job_valid && srch_host_job_ready) begin
      host_srch_job_valid <= 1'b0;
      jobs_taken <= jobs_taken + 1;
    end
    if ((!host_srch_job_valid || srch_host_job_ready) && job_queue.size() > 0) begin
      host_srch_job_valid <= 1'b1;
      host_srch_job <= job_queue.pop_front();
    end
  end
end

task automatic push_job(gal_job_t job);
  int unsigned target = jobs_taken + job_queue.size() + (host_srch_job_valid ? 1 : 0) + 1;
  job_queue.push_back(job);
  while (jobs_taken < target) @(posedge clk);
endtask

function automatic void dump_state();
  $display(
      "state: jobs %b/%b %0d/%0d/%0d gen %s code %b/%b ready %b pairs %b/%b/%b/%b engine %b hit %s",
      u_dut.job_valid_q, u_dut.job_issued_q, u_dut.job_head_q, u_dut.job_issue_q, u_dut.job_tail_q,
      u_dut.u_front.gen_state_q.name(), u_dut.u_front.code_full_q, u_dut.u_front.code_have_rsp_q,
      u_dut.u_front.ready_full_q, u_dut.u_front.pair_busy_q, u_dut.u_front.pair_filled_q,
      u_dut.u_front.pair_built_q, u_dut.u_front.pair_running_q, u_dut.u_front.engine_busy_q,
      u_dut.u_hit.state_q.name());
endfunction

task automatic wait_dones(int unsigned count, string what);
  longint unsigned limit;
  limit = cycle + 100000;
  while (dones.size() < count) begin
    @(posedge clk);
    if (cycle > limit) begin
      $display("TEST %s FAIL (only %0d of %0d dones)", what, dones.size(), count);
      dump_state();
      $fatal(1, "done timeout");
    end
  end
endtask

task automatic wait_cycles(int unsigned count);
  repeat (count) @(posedge clk);
endtask

// clean decodes and field mapping
task automatic test_decode_basic();
  int unsigned errors_before = failures;
  int unsigned first = dones.size();
  int unsigned gathers_first = gathers.size();
  logic [AxiAddrW-1:0] src_a = take_addr(512), dst_a = take_addr(32);
  logic [AxiAddrW-1:0] src_b = take_addr(512), dst_b = take_addr(32);
  gal_job_t job_a = decode_job(0, 40, 432, 3, 2, src_a, dst_a);
  gal_job_t job_b = decode_job(1, 20, 100, 0, 1, src_b, dst_b);
  job_a.desc.threshold = 32'h5500_5600;
  plan(src_a, 432, 40, 1, 1, 1234, 200);
  plan(src_b, 100, 20, 0, 0, 0, 50);
  push_job(job_a);
  push_job(job_b);
  wait_dones(first + 2, "srch_decode_basic");
  check_done(first, 0, STATUS_OK, 1, "hit decode");
  check_done(first + 1, 1, STATUS_OK, 0, "no-hit decode");
  check_record(dst_a, expected_record(job_a, src_a, 432, 40, 0, 0, 0), "decode record");
  check(count_writes(dst_b, dst_b + 4096) == 0, "no record for a decode without hit");
  check(gathers.size() == gathers_first + 2, "one gather per decode");
  for (int i = 0; i < 2; i++) begin
    gal_job_t job = (i == 0) ? job_a : job_b;
    gather_seen_t g = gathers[gathers_first+i];
    gal_fill_req_t f = fills[gathers_first+i].fill;
    gal_hyp_ctx_t c = builds[gathers_first+i].build.ctx;
    gal_code_rsp_t code = code_of(job.desc.a_len[7:0], job.desc.e_len[EW-1:0]);
    check(
        g.addr == job.desc.src_addr[AxiAddrW-1:0] && !g.cce_mode &&
            g.llr_count == int'(job.desc.e_len),
        "contiguous gather of E bytes at src_addr");
    check(f.e == job.desc.e_len[EW-1:0] && f.n_log2 == code.n_log2 && f.mode == code.mode,
          "fill carries E, N and mode");
    check(builds[gathers_first+i].build.buffer == f.buffer && c.tag == f.tag,
          "fill and build into one pair with one tag");
    check(
        c.k == DciKW'(job.desc.a_len + 24) && c.a == job.desc.a_len[7:0] &&
            c.e == job.desc.e_len[EW-1:0] && c.n_log2 == code.n_log2 && c.mode == code.mode &&
            c.rnti == job.desc.rnti && c.rnti_count == job.desc.rnti_count[2:0] &&
            c.list_log2 == job.desc.list_log2[1:0] &&
            c.threshold == rule_threshold(job.desc.threshold, job.desc.e_len, code.n_log2),
        "build context fields");
  end
  check(fills[gathers_first+1].fill.tag == fills[gathers_first].fill.tag + 1,
        "hypothesis tags increment");
  check(fills[gathers_first+1].fill.buffer != fills[gathers_first].fill.buffer,
        "second job goes to the other pair");
  report("srch_decode_basic", errors_before);
endtask

// front end of job n+1 runs during the decode of job n
task automatic test_decode_overlap();
  int unsigned errors_before = failures;
  int unsigned jobs = 6;
  int unsigned first = dones.size();
  int unsigned gathers_first = gathers.size();
  int unsigned engine_followers = 0;
  int unsigned pair_followers = 0;
  int unsigned early_starts = 0;
  int unsigned early_refills = 0;
  longint min_overlap = 1 << 30;
  longint max_gap = 0;
  gal_job_t job[$];
  logic [AxiAddrW-1:0] src[$], dst[$];
  for (int n = 0; n < int'(jobs); n++) begin
    src.push_back(take_addr(512));
    dst.push_back(take_addr(32));
    job.push_back(decode_job(n % RingCount, 40, 432, 3, 4, src[n], dst[n]));
    plan(src[n], 432, 40, n % 2, n % 4, 100 + n, 300);
  end
  for (int n = 0; n < int'(jobs); n++) push_job(job[n]);
  wait_dones(first + jobs, "srch_decode_overlap");
  for (int n = 0; n < int'(jobs); n++) begin
    check_done(first + n, n % RingCount, STATUS_OK, n % 2, $sformatf("overlap job %0d", n));
    if (n % 2 == 1) begin
      check_record(dst[n], expected_record(job[n], src[n], 432, 40, 0, 0, 0), $sformatf(
                   "overlap record %0d", n));
    end
  end
  // each job is compared with the previous job on its engine and on its pair
  for (int n = 1; n < int'(jobs); n++) begin
    gal_fill_req_t fill = fills[gathers_first+n].fill;
    int prev_engine = -1;
    int prev_pair = -1;
    longint overlap = longint'(verdict_cycle_of[fills[gathers_first+n-1].fill.tag]) -
          longint'(gathers[gathers_first+n].cycle);
    if (overlap < min_overlap) min_overlap = overlap;
    for (int m = 0; m < n; m++) begin
      gal_fill_req_t earlier = fills[gathers_first+m].fill;
      if (int'(earlier.buffer) / PairsPerEngine == int'(fill.buffer) / PairsPerEngine) begin
        prev_engine = m;
      end
      if (earlier.buffer == fill.buffer) prev_pair = m;
    end
    if (prev_engine >= 0) begin
      logic [HypTagW-1:0] tag = fills[gathers_first+prev_engine].fill.tag;
      longint gap = longint'(start_cycle_of[fill.tag]) - longint'(end_cycle_of[tag]);
      engine_followers++;
      if (gap > max_gap) max_gap = gap;
      if (start_cycle_of[fill.tag] < verdict_cycle_of[tag]) early_starts++;
    end
    // the llrs of a pair are free from the end event of its previous decode
    if (prev_pair >= 0) begin
      logic [HypTagW-1:0] tag = fills[gathers_first+prev_pair].fill.tag;
      pair_followers++;
      check(gathers[gathers_first+n].cycle > end_cycle_of[tag], $sformatf(
            "overlap job %0d gathered before the end of job %0d on its pair", n, prev_pair));
      if (gathers[gathers_first+n].cycle < verdict_cycle_of[tag]) early_refills++;
    end
  end
  $display(
      "overlap: gather of job n+1 at least %0d cycles before the verdict of job n, engine idle %0d after an end, %0d of %0d starts before the engine's previous verdict, %0d of %0d pairs refilled before their verdict",
      min_overlap, max_gap, early_starts, engine_followers, early_refills, pair_followers);
  check(min_overlap > 0, "front end of the next job overlaps the decode");
  check(early_starts > 0, "a start is taken while the engine's previous verdict is still due");
  // with a pair per job slot or more, a decode job is only taken once an earlier one has
  // completed, so the refill is checked by the search of srch_search_engines instead
  if (PairCount < SrchJobSlots) begin
    check(early_refills > 0, "a pair is refilled while its previous verdict is still due");
  end
  report("srch_decode_overlap", errors_before);
endtask

task automatic test_gather_error();
  int unsigned errors_before = failures;
  int unsigned first = dones.size();
  logic [AxiAddrW-1:0] src_a = take_addr(512), dst_a = take_addr(32);
  logic [AxiAddrW-1:0] src_b = take_addr(512), dst_b = take_addr(32);
  gal_job_t job_a = decode_job(2, 60, 300, 2, 1, src_a, dst_a);
  gal_job_t job_b = decode_job(2, 60, 300, 2, 1, src_b, dst_b);
  plan(src_a, 300, 60, 1, 0, 77, 100);
  plan(src_b, 300, 60, 1, 0, 78, 100);
  gather_err_plan[src_a] = 1;
  push_job(job_a);
  push_job(job_b);
  wait_dones(first + 2, "srch_gather_error");
  check_done(first, 2, STATUS_BUS_ERR, 0, "gather error");
  check(count_starts(src_a, src_a + 4096) == 0, "no decode after a gather error");
  check(count_writes(dst_a, dst_a + 4096) == 0, "no record after a gather error");
  check_done(first + 1, 2, STATUS_OK, 1, "decode after a gather error");
  check_record(dst_b, expected_record(job_b, src_b, 300, 60, 0, 0, 0), "record after error");
  report("srch_gather_error", errors_before);
endtask

task automatic test_write_error();
  int unsigned errors_before = failures;
  int unsigned first = dones.size();
  logic [AxiAddrW-1:0] src_a = take_addr(512), dst_a = take_addr(32);
  gal_job_t job_a = decode_job(3, 12, 36, 0, 1, src_a, dst_a);
  plan(src_a, 36, 12, 1, 0, 5, 40);
  write_err_plan[dst_a] = 1;
  push_job(job_a);
  wait_dones(first + 1, "srch_write_error");
  check_done(first, 3, STATUS_BUS_ERR, 1, "record write error");
  report("srch_write_error", errors_before);
endtask

task automatic test_bad_code();
  int unsigned errors_before = failures;
  int unsigned first = dones.size();
  logic [AxiAddrW-1:0] src_a = take_addr(512), dst_a = take_addr(32);
  gal_job_t job_a = decode_job(0, 99, 200, 1, 1, src_a, dst_a);
  code_invalid_plan[99] = 1;
  push_job(job_a);
  wait_dones(first + 1, "srch_bad_code");
  code_invalid_plan.delete(99);
  check_done(first, 0, STATUS_BAD_DESC, 0, "invalid code");
  check(count_gathers(src_a, src_a + 4096) == 0, "no gather for an invalid code");
  report("srch_bad_code", errors_before);
endtask

// a follow-up decode after each abort must complete normally
task automatic follow_up(string name);
  int unsigned first = dones.size();
  logic [AxiAddrW-1:0] src_a = take_addr(512), dst_a = take_addr(32);
  gal_job_t job_a = decode_job(0, 33, 333, 3, 3, src_a, dst_a);
  plan(src_a, 333, 33, 1, 2, 999, 60);
  push_job(job_a);
  wait_dones(first + 1, name);
  check_done(first, 0, STATUS_OK, 1, {name, " follow-up"});
  check_record(dst_a, expected_record(job_a, src_a, 333, 33, 0, 0, 0), {name, " follow-up"});
endtask

task automatic test_abort_gather();
  int unsigned errors_before = failures;
  int unsigned first = dones.size();
  int unsigned gathers_first = gathers.size();
  logic [AxiAddrW-1:0] src_a = take_addr(512), dst_a = take_addr(32);
  gal_job_t job_a = decode_job(2, 40, 432, 3, 1, src_a, dst_a);
  plan(src_a, 432, 40, 1, 0, 1, 100);
  fill_delay_min = 300;
  fill_delay_max = 300;
  push_job(job_a);
  while (gathers.size() == gathers_first) @(posedge clk);
  wait_cycles(10);
  host_srch_abort[2] <= 1'b1;
  wait_dones(first + 1, "srch_abort_gather");
  host_srch_abort[2] <= 1'b0;
  fill_delay_min = 4;
  fill_delay_max = 40;
  check_done(first, 2, STATUS_ABORTED, 0, "abort during gather");
  check(count_starts(src_a, src_a + 4096) == 0, "no decode after abort during gather");
  check(count_writes(dst_a, dst_a + 4096) == 0, "no record after abort during gather");
  follow_up("srch_abort_gather");
  report("srch_abort_gather", errors_before);
endtask

// one long decode on every engine, then a job loaded behind them and aborted before it starts
task automatic test_abort_staged();
  int unsigned errors_before = failures;
  int unsigned first = dones.size();
  int unsigned builds_first = build_done_count;
  int unsigned fills_first = fill_done_count;
  logic [AxiAddrW-1:0] src_a[EngineCount], dst_a[EngineCount];
  gal_job_t job_a[EngineCount];
  logic [AxiAddrW-1:0] src_b = take_addr(512), dst_b = take_addr(32);
  gal_job_t job_b = decode_job(3, 50, 400, 3, 1, src_b, dst_b);
  int unsigned running = 0;
  for (int e = 0; e < EngineCount; e++) begin
    src_a[e] = take_addr(512);
    dst_a[e] = take_addr(32);
    job_a[e] = decode_job(0, 40, 432, 3, 1, src_a[e], dst_a[e]);
    plan(src_a[e], 432, 40, 1, 0, 321 + e, 800);
  end
  plan(src_b, 400, 50, 1, 0, 322, 100);
  for (int e = 0; e < EngineCount; e++) push_job(job_a[e]);
  push_job(job_b);
  while (build_done_count < builds_first + EngineCount + 1 ||
         fill_done_count < fills_first + EngineCount + 1) begin
    @(posedge clk);
  end
  wait_cycles(5);
  for (int e = 0; e < EngineCount; e++) running += count_starts(src_a[e], src_a[e] + 4096);
  check(running == EngineCount && count_starts(src_b, src_b + 4096) == 0,
        "last job is staged while every engine decodes");
  host_srch_abort[3] <= 1'b1;
  wait_dones(first + EngineCount + 1, "srch_abort_staged");
  host_srch_abort[3] <= 1'b0;
  for (int e = 0; e < EngineCount; e++) begin
    check_done(first + e, 0, STATUS_OK, 1, "decode beside a staged abort");
    check_record(dst_a[e], expected_record(job_a[e], src_a[e], 432, 40, 0, 0, 0),
                 "record beside abort");
  end
  check_done(first + EngineCount, 3, STATUS_ABORTED, 0, "abort while staged");
  check(count_starts(src_b, src_b + 4096) == 0, "a staged job that is aborted never starts");
  follow_up("srch_abort_staged");
  report("srch_abort_staged", errors_before);
endtask

task automatic test_abort_decode();
  int unsigned errors_before = failures;
  int unsigned first = dones.size();
  int unsigned starts_first = start_cycles.size();
  int unsigned aborts_first = abort_seen_count;
  logic [AxiAddrW-1:0] src_a = take_addr(512), dst_a = take_addr(32);
  gal_job_t job_a = decode_job(1, 40, 432, 3, 1, src_a, dst_a);
  plan(src_a, 432, 40, 1, 0, 3, 500);
  push_job(job_a);
  while (start_cycles.size() == starts_first) @(posedge clk);
  wait_cycles(20);
  host_srch_abort[1] <= 1'b1;
  wait_dones(first + 1, "srch_abort_decode");
  host_srch_abort[1] <= 1'b0;
  check_done(first, 1, STATUS_ABORTED, 0, "abort during decode");
  check(abort_seen_count == aborts_first + 1, "engine abort raised during the decode");
  check(done_cycles[first] < start_cycles[starts_first] + 400,
        "aborted decode ends before its planned time");
  check(count_writes(dst_a, dst_a + 4096) == 0, "no record after abort during decode");
  follow_up("srch_abort_decode");
  report("srch_abort_decode", errors_before);
endtask

task automatic test_abort_write();
  int unsigned errors_before = failures;
  int unsigned first = dones.size();
  int unsigned writes_first = write_addrs.size();
  logic [AxiAddrW-1:0] src_a = take_addr(512), dst_a = take_addr(32);
  gal_job_t job_a = decode_job(2, 40, 432, 3, 1, src_a, dst_a);
  plan(src_a, 432, 40, 1, 0, 4, 50);
  write_rsp_delay = 200;
  push_job(job_a);
  while (write_addrs.size() == writes_first) @(posedge clk);
  wait_cycles(5);
  host_srch_abort[2] <= 1'b1;
  wait_dones(first + 1, "srch_abort_write");
  host_srch_abort[2] <= 1'b0;
  write_rsp_delay = 3;
  check_done(first, 2, STATUS_ABORTED, 1, "abort with the record write in flight");
  check_record(dst_a, expected_record(job_a, src_a, 432, 40, 0, 0, 0), "record in flight");
  check(done_cycles[first] > write_cycles[writes_first] + 200,
        "done waits for the record write response");
  follow_up("srch_abort_write");
  report("srch_abort_write", errors_before);
endtask

task automatic test_abort_at_accept();
  int unsigned errors_before = failures;
  int unsigned first = dones.size();
  logic [AxiAddrW-1:0] src_a = take_addr(512), dst_a = take_addr(32);
  gal_job_t job_a = decode_job(3, 40, 432, 3, 1, src_a, dst_a);
  plan(src_a, 432, 40, 1, 0, 4, 50);
  host_srch_abort[3] <= 1'b1;
  push_job(job_a);
  wait_dones(first + 1, "srch_abort_at_accept");
  host_srch_abort[3] <= 1'b0;
  check_done(first, 3, STATUS_ABORTED, 0, "job taken while its ring aborts");
  check(count_gathers(src_a, src_a + 4096) == 0, "a job taken while aborting never runs");
  follow_up("srch_abort_at_accept");
  report("srch_abort_at_accept", errors_before);
endtask

// search reference: hypotheses in candidate order, then the hits the rules keep
function automatic void search_expect(gal_job_t job, cand_t list[$], ref hyp_expect_t hyps[$],
                                      ref gal_hit_t hits[$]);
  int unsigned size0 = job.desc.a_len;
  int unsigned size1 = job.desc.size1;
  logic [AxiAddrW-1:0] src = job.desc.src_addr[AxiAddrW-1:0];
  hyps.delete();
  hits.delete();
  foreach (list[i]) begin
    bit duplicate = 0;
    int unsigned e = CceLlrs * list[i].agg_level;
    int unsigned sizes[$];
    bit have_best = 0;
    gal_hit_t best;
    logic [AxiAddrW-1:0] addr = src + AxiAddrW'(CceBytes * list[i].start_cce);
    for (int j = 0; j < i; j++) begin
      if (list[j].start_cce == list[i].start_cce && list[j].agg_level == list[i].agg_level) begin
        duplicate = 1;
      end
    end
    if (duplicate) continue;
    if (size0 + 24 <= e) sizes.push_back(size0);
    if (size1 != 0 && size1 != size0 && size1 + 24 <= e) sizes.push_back(size1);
    foreach (sizes[s]) begin
      verdict_plan_t p;
      hyps.push_back('{addr, e, sizes[s]});
      p = verdict_plan.exists(plan_key(addr, e, sizes[s])) ?
          verdict_plan[plan_key(addr, e, sizes[s])] : '{0, 0, 0, '0, 10};
      if (p.hit && (!have_best || p.abs_metric < best.abs_metric)) begin
        have_best = 1;
        best = expected_record(job, addr, e, sizes[s], i, list[i].start_cce, list[i].agg_level);
      end
    end
    if (have_best) begin
      bit repeat_hit = 0;
      foreach (hits[h]) begin
        if (hits[h].start_cce == best.start_cce && hits[h].a_len == best.a_len &&
              hits[h].rnti == best.rnti) begin
          repeat_hit = 1;
        end
      end
      if (!repeat_hit) hits.push_back(best);
    end
  end
endfunction

task automatic run_search(string name, gal_job_t job, cand_t list[$]);
  int unsigned first = dones.size();
  int unsigned gathers_first = gathers.size();
  hyp_expect_t hyps[$];
  gal_hit_t hits[$];
  logic [AxiAddrW-1:0] dst = job.desc.dst_addr[AxiAddrW-1:0];
  search_expect(job, list, hyps, hits);
  push_job(job);
  wait_dones(first + 1, name);
  check_done(first, job.ring, STATUS_OK, hits.size(), name);
  check(gathers.size() - gathers_first == hyps.size(), $sformatf(
        "%s: %0d gathers, expected %0d", name, gathers.size() - gathers_first, hyps.size()));
  foreach (hyps[h]) begin
    if (gathers_first + h < gathers.size()) begin
      gather_seen_t g = gathers[gathers_first+h];
      gal_code_rsp_t code = code_of(DciAW'(hyps[h].a), EW'(hyps[h].llr_count));
      check(
          g.addr == hyps[h].addr && g.cce_mode && g.llr_count == hyps[h].llr_count &&
              build_index(gathers_first + h) >= 0 &&
              build_of_fill(gathers_first + h).a == DciAW'(hyps[h].a),
          $sformatf(
          "%s: hypothesis %0d gathers %h/%0d size %0d, expected %h/%0d size %0d",
          name,
          h,
          g.addr,
          g.llr_count,
          build_of_fill(gathers_first + h).a,
          hyps[h].addr,
          hyps[h].llr_count,
          hyps[h].a
          ));
      check(build_of_fill(gathers_first + h).threshold ==
                rule_threshold(job.desc.threshold, hyps[h].llr_count, code.n_log2),
            $sformatf("%s: hypothesis %0d (E %0d, N %0d) threshold %h of field %h", name, h,
                      hyps[h].llr_count, 1 << code.n_log2,
                      build_of_fill(gathers_first + h).threshold, job.desc.threshold));
    end
  end
  check(count_writes(dst, dst + 4096) == hits.size(), $sformatf("%s: hit writes", name));
  foreach (hits[h]) begin
    check_record(dst + AxiAddrW'(HitBytes * h), hits[h], $sformatf("%s hit %0d", name, h));
  end
endtask

task automatic test_search_basic();
  int unsigned errors_before = failures;
  logic [AxiAddrW-1:0] src = take_addr(128 * 64), dst = take_addr(64 * 32);
  logic [AxiAddrW-1:0] cand = take_addr(256);
  cand_t list[$];
  gal_job_t job;
  list = '{
      '{0, 8},
      '{8, 1},
      '{0, 8},
      '{0, 16},
      '{16, 4},
      '{20, 4},
      '{24, 2},
      '{32, 16},
      '{40, 1},
      '{41, 1}
  };
  write_list(cand, list);
  job = search_job(1, 40, 100, 64, list.size(), 2, src, dst, cand);
  job.desc.threshold = 32'hFFFF;
  // candidate 0 hits at size 40, candidate 3 repeats that hit at a nested level
  plan(src + 0, 864, 40, 1, 1, 500, 80);
  plan(src + 0, 864, 100, 0, 0, 0, 80);
  plan(src + 128 * 8, 108, 40, 0, 0, 0, 30);
  plan(src + 0, 1728, 40, 1, 1, 450, 80);
  plan(src + 0, 1728, 100, 0, 0, 0, 80);
  // both sizes pass: the lower metric wins, and a tie keeps the first size
  plan(src + 128 * 16, 432, 40, 1, 0, 300, 60);
  plan(src + 128 * 16, 432, 100, 1, 1, 299, 60);
  plan(src + 128 * 20, 432, 40, 1, 0, 250, 60);
  plan(src + 128 * 20, 432, 100, 1, 1, 250, 60);
  plan(src + 128 * 24, 216, 40, 0, 0, 0, 40);
  plan(src + 128 * 24, 216, 100, 1, 0, 1000, 40);
  plan(src + 128 * 32, 1728, 40, 0, 0, 0, 90);
  plan(src + 128 * 32, 1728, 100, 0, 0, 0, 90);
  plan(src + 128 * 40, 108, 40, 1, 0, 10, 30);
  plan(src + 128 * 41, 108, 40, 1, 1, 10, 30);
  run_search("srch_search_basic", job, list);
  report("srch_search_basic", errors_before);
endtask

task automatic test_search_sizes();
  int unsigned errors_before = failures;
  logic [AxiAddrW-1:0] src = take_addr(128 * 64), dst = take_addr(64 * 32);
  logic [AxiAddrW-1:0] cand = take_addr(256);
  cand_t list[$];
  gal_job_t job;
  list = '{'{4, 2}, '{6, 2}, '{8, 1}};
  write_list(cand, list);
  job = search_job(0, 30, 30, 9, list.size(), 1, src, dst, cand);
  plan(src + 128 * 4, 216, 30, 1, 0, 7, 30);
  plan(src + 128 * 6, 216, 30, 0, 0, 0, 30);
  plan(src + 128 * 8, 108, 30, 1, 0, 8, 30);
  run_search("srch_search_sizes", job, list);
  // a second size that fits nowhere leaves only the first
  list = '{'{0, 1}, '{1, 1}};
  cand = take_addr(256);
  dst  = take_addr(64 * 32);
  write_list(cand, list);
  job = search_job(2, 20, 120, 2, list.size(), 1, src, dst, cand);
  plan(src, 108, 20, 1, 0, 9, 30);
  plan(src + 128, 108, 20, 0, 0, 0, 30);
  run_search("srch_search_sizes", job, list);
  // no size fits any candidate, so nothing is decoded
  list = '{'{0, 1}, '{5, 1}};
  cand = take_addr(256);
  dst = take_addr(64 * 32);
  write_list(cand, list);
  job = search_job(1, 100, 0, 8, list.size(), 1, src, dst, cand);
  run_search("srch_search_sizes", job, list);
  report("srch_search_sizes", errors_before);
endtask

// both threshold halves set, hypotheses of both modes: at sizes 40 and 57 the stand-in gives
// E < N for (40, 108), (57, 216) and (57, 432), and E >= N for the others
task automatic test_search_threshold();
  int unsigned errors_before = failures;
  logic [ThresholdW-1:0] fields[2] = '{32'h3A5C_6D21, 32'h0000_6D21};
  for (int f = 0; f < 2; f++) begin
    logic [AxiAddrW-1:0] src = take_addr(128 * 64), dst = take_addr(64 * 32);
    logic [AxiAddrW-1:0] cand = take_addr(256);
    int unsigned gathers_first = gathers.size();
    int unsigned shortened = 0;
    int unsigned repeated = 0;
    cand_t list[$];
    hyp_expect_t hyps[$];
    gal_hit_t hits[$];
    gal_job_t job;
    list = '{'{0, 1}, '{2, 2}, '{4, 4}, '{8, 8}, '{1, 1}};
    write_list(cand, list);
    job = search_job(3, 40, 57, 32, list.size(), 1, src, dst, cand);
    job.desc.threshold = fields[f];
    foreach (list[i]) begin
      plan(src + AxiAddrW'(128 * list[i].start_cce), 108 * list[i].agg_level, 40, i == 1, 0, 5,
           30);
      plan(src + AxiAddrW'(128 * list[i].start_cce), 108 * list[i].agg_level, 57, 0, 0, 0, 30);
    end
    search_expect(job, list, hyps, hits);
    run_search("srch_search_threshold", job, list);
    foreach (hyps[h]) begin
      int unsigned n = 1 << code_of(DciAW'(hyps[h].a), EW'(hyps[h].llr_count)).n_log2;
      if (hyps[h].llr_count < n) shortened++;
      else repeated++;
      if (build_index(gathers_first + h) >= 0) begin
        logic [AbandonW-1:0] want = (hyps[h].llr_count < n && f == 0) ? fields[f][31:16] :
            fields[f][15:0];
        check(build_of_fill(gathers_first + h).threshold == want, $sformatf(
              "srch_search_threshold field %h: hypothesis %0d (A %0d, E %0d, N %0d) gets %h",
              fields[f], h, hyps[h].a, hyps[h].llr_count, n,
              build_of_fill(gathers_first + h).threshold));
      end
    end
    check(shortened >= 3 && repeated >= 3, $sformatf(
          "srch_search_threshold: %0d hypotheses with E < N and %0d with E >= N", shortened,
          repeated));
  end
  report("srch_search_threshold", errors_before);
endtask

task automatic bad_search(string name, cand_t list[$], int unsigned cce_count, bit list_error);
  int unsigned first = dones.size();
  logic [AxiAddrW-1:0] src = take_addr(128 * 64), dst = take_addr(64 * 32);
  logic [AxiAddrW-1:0] cand = take_addr(256);
  gal_job_t job;
  write_list(cand, list);
  if (list_error) list_err_plan[cand] = 1;
  job = search_job(1, 40, 0, cce_count, list.size(), 1, src, dst, cand);
  foreach (list[i])
    plan(src + AxiAddrW'(128 * list[i].start_cce), 108 * list[i].agg_level, 40, 1, 0, 1, 20);
  push_job(job);
  wait_dones(first + 1, name);
  check_done(first, 1, list_error ? STATUS_BUS_ERR : STATUS_BAD_DESC, 0, name);
  check(count_gathers(src, src + 128 * 64) == 0, {name, ": nothing decoded"});
endtask

task automatic test_search_bad_list();
  int unsigned errors_before = failures;
  bad_search("bad aggregation level", '{'{0, 4}, '{4, 3}}, 16, 0);
  bad_search("aggregation level 32", '{'{0, 32}}, 64, 0);
  bad_search("aggregation level 0", '{'{0, 1}, '{1, 1}, '{2, 1}, '{3, 1}, '{4, 0}}, 64, 0);
  bad_search("candidate past the CCE count", '{'{0, 2}, '{14, 4}}, 17, 0);
  bad_search("list read error", '{'{0, 2}, '{2, 2}}, 16, 1);
  follow_up("srch_search_bad_list");
  report("srch_search_bad_list", errors_before);
endtask

task automatic test_search_abort();
  int unsigned errors_before = failures;
  int unsigned first = dones.size();
  int unsigned starts_first = start_cycles.size();
  logic [AxiAddrW-1:0] src = take_addr(128 * 64), dst = take_addr(64 * 32);
  logic [AxiAddrW-1:0] cand = take_addr(256);
  cand_t list[$];
  gal_job_t job;
  int unsigned writes;
  for (int i = 0; i < 12; i++) list.push_back('{CceIdxW'(4 * i), 4});
  write_list(cand, list);
  job = search_job(2, 40, 0, 64, list.size(), 1, src, dst, cand);
  foreach (list[i]) plan(src + AxiAddrW'(128 * list[i].start_cce), 432, 40, 1, 0, i, 150);
  push_job(job);
  while (start_cycles.size() < starts_first + 4) @(posedge clk);
  host_srch_abort[2] <= 1'b1;
  wait_dones(first + 1, "srch_search_abort");
  host_srch_abort[2] <= 1'b0;
  writes = count_writes(dst, dst + 4096);
  check_done(first, 2, STATUS_ABORTED, writes, "abort during a search");
  // at the fourth start at most two decodes per engine are running or still due a verdict
  check(writes >= 4 - 2 * int'(EngineCount) && writes <= 4, $sformatf(
        "hits before the abort: %0d", writes));
  check(count_starts(src, src + 128 * 64) == 4, "search stops at the abort");
  for (int h = 0; h < writes; h++) begin
    check_record(dst + AxiAddrW'(HitBytes * h), expected_record(
                 job, src + AxiAddrW'(128 * 4 * h), 432, 40, h, 4 * h, 4), "hit before the abort");
  end
  follow_up("srch_search_abort");
  report("srch_search_abort", errors_before);
endtask

// abort raised a few cycles after the verdict of a hit: the record is either written whole
// and counted, or not written at all
task automatic test_abort_verdict();
  int unsigned errors_before = failures;
  for (int offset = 0; offset < 8; offset++) begin
    int unsigned first = dones.size();
    int unsigned verdicts_first = verdict_cycles.size();
    logic [AxiAddrW-1:0] src_a = take_addr(512), dst_a = take_addr(32);
    gal_job_t job_a = decode_job(1, 40, 432, 3, 1, src_a, dst_a);
    int writes;
    plan(src_a, 432, 40, 1, 0, 4, 50);
    push_job(job_a);
    while (verdict_cycles.size() == verdicts_first) @(posedge clk);
    wait_cycles(offset);
    host_srch_abort[1] <= 1'b1;
    wait_dones(first + 1, "srch_abort_verdict");
    host_srch_abort[1] <= 1'b0;
    writes = count_writes(dst_a, dst_a + 4096);
    check_done(first, 1, STATUS_ABORTED, writes, $sformatf(
               "abort %0d cycles after the verdict", offset));
    if (writes != 0) begin
      check_record(dst_a, expected_record(job_a, src_a, 432, 40, 0, 0, 0),
                   "record written before the abort");
    end
    if (offset == 0) check(writes == 0, "abort in the verdict cycle writes no record");
  end
  follow_up("srch_abort_verdict");
  report("srch_abort_verdict", errors_before);
endtask

// a full candidate list of 64 entries
task automatic test_search_full();
  int unsigned errors_before = failures;
  logic [AxiAddrW-1:0] src = take_addr(128 * 64), dst = take_addr(64 * 32);
  logic [AxiAddrW-1:0] cand = take_addr(256);
  cand_t list[$];
  gal_job_t job;
  for (int i = 0; i < CandListMax; i++) list.push_back('{CceIdxW'(63 - i), 1});
  write_list(cand, list);
  job = search_job(3, 20, 84, 64, list.size(), 4, src, dst, cand);
  foreach (list[i]) begin
    plan(src + AxiAddrW'(128 * list[i].start_cce), 108, 20, (i % 5) == 0, i % 4, i, 20);
    plan(src + AxiAddrW'(128 * list[i].start_cce), 108, 84, (i % 7) == 0, i % 4, i + 1, 20);
  end
  run_search("srch_search_full", job, list);
  report("srch_search_full", errors_before);
endtask

task automatic test_search_abort_list();
  int unsigned errors_before = failures;
  int unsigned first = dones.size();
  logic [AxiAddrW-1:0] src = take_addr(128 * 64), dst = take_addr(64 * 32);
  logic [AxiAddrW-1:0] cand = take_addr(256);
  cand_t list[$];
  gal_job_t job;
  for (int i = 0; i < CandListMax; i++) list.push_back('{CceIdxW'(i), 1});
  write_list(cand, list);
  job = search_job(0, 40, 0, 64, list.size(), 1, src, dst, cand);
  foreach (list[i]) plan(src + AxiAddrW'(128 * list[i].start_cce), 108, 40, 1, 0, i, 20);
  read_beat_percent = 5;
  push_job(job);
  while (!read_active) @(posedge clk);
  wait_cycles(3);
  check(read_active, "abort falls inside the list read");
  host_srch_abort[0] <= 1'b1;
  wait_dones(first + 1, "srch_search_abort_list");
  host_srch_abort[0] <= 1'b0;
  read_beat_percent = 60;
  check_done(first, 0, STATUS_ABORTED, 0, "abort during the list read");
  check(!read_active && !dma_srch_rd_beat_valid, "every list beat taken before the done");
  check(count_gathers(src, src + 128 * 64) == 0, "nothing decoded after an abort in the list read");
  follow_up("srch_search_abort_list");
  report("srch_search_abort_list", errors_before);
endtask

// abort between the two sizes of a candidate whose first size passed
task automatic test_search_abort_sizes();
  int unsigned errors_before = failures;
  int unsigned first = dones.size();
  int unsigned starts_first = start_cycles.size();
  logic [AxiAddrW-1:0] src = take_addr(128 * 64), dst = take_addr(64 * 32);
  logic [AxiAddrW-1:0] cand = take_addr(256);
  cand_t list[$];
  gal_job_t job;
  list = '{'{10, 4}, '{20, 4}};
  write_list(cand, list);
  job = search_job(3, 40, 60, 64, list.size(), 1, src, dst, cand);
  plan(src + 128 * 10, 432, 40, 1, 0, 5, 50);
  plan(src + 128 * 10, 432, 60, 0, 0, 0, 400);
  plan(src + 128 * 20, 432, 40, 1, 0, 5, 50);
  plan(src + 128 * 20, 432, 60, 1, 0, 5, 50);
  push_job(job);
  while (start_cycles.size() < starts_first + 2) @(posedge clk);
  wait_cycles(20);
  host_srch_abort[3] <= 1'b1;
  wait_dones(first + 1, "srch_search_abort_sizes");
  host_srch_abort[3] <= 1'b0;
  check_done(first, 3, STATUS_ABORTED, 0, "abort between the sizes of a candidate");
  check(count_writes(dst, dst + 4096) == 0, "the first size's hit is not written after the abort");
  follow_up("srch_search_abort_sizes");
  report("srch_search_abort_sizes", errors_before);
endtask

// a CCE buffer placed so that the start CCE offset carries into the upper address bits
task automatic test_search_carry();
  int unsigned errors_before = failures;
  logic [AxiAddrW-1:0] src = take_addr(128 * 256 + 32768) + 40'h7f80;
  logic [AxiAddrW-1:0] dst = take_addr(64 * 32);
  logic [AxiAddrW-1:0] cand = take_addr(256);
  cand_t list[$];
  gal_job_t job;
  list = '{'{0, 1}, '{1, 2}, '{200, 16}, '{255, 1}};
  write_list(cand, list);
  job = search_job(2, 12, 0, 256, list.size(), 1, src, dst, cand);
  foreach (list[i]) begin
    plan(src + AxiAddrW'(128 * list[i].start_cce), 108 * list[i].agg_level, 12, 1, 0, i, 20);
  end
  run_search("srch_search_carry", job, list);
  report("srch_search_carry", errors_before);
endtask

// reset in mid-traffic, then a job offered in the first cycle after the reset ends
task automatic test_reset();
  int unsigned errors_before = failures;
  int unsigned first;
  int unsigned dones_at_reset;
  logic [AxiAddrW-1:0] src_a = take_addr(512), dst_a = take_addr(32);
  logic [AxiAddrW-1:0] search_src = take_addr(128 * 64), search_dst = take_addr(64 * 32);
  logic [AxiAddrW-1:0] cand = take_addr(256);
  cand_t list[$];
  gal_job_t job_a, search;
  gal_job_t after;
  for (int i = 0; i < 8; i++) list.push_back('{CceIdxW'(8 * i), 8});
  write_list(cand, list);
  search = search_job(1, 40, 70, 64, list.size(), 2, search_src, search_dst, cand);
  foreach (list[i]) begin
    plan(search_src + AxiAddrW'(128 * list[i].start_cce), 864, 40, 1, 0, i, 100);
    plan(search_src + AxiAddrW'(128 * list[i].start_cce), 864, 70, 1, 1, i, 100);
  end
  job_a = decode_job(2, 40, 432, 3, 1, src_a, dst_a);
  plan(src_a, 432, 40, 1, 0, 4, 200);
  job_queue.push_back(job_a);
  job_queue.push_back(search);
  wait_cycles($urandom_range(1500, 100));
  #1 rst_n = 1'b0;
  dones_at_reset = dones.size();
  job_queue.delete();
  code_queue.delete();
  gathers.delete();
  fills.delete();
  builds.delete();
  start_keys.delete();
  start_cycles.delete();
  verdict_cycles.delete();
  end_cycles.delete();
  verdict_tags.delete();
  wait_cycles(3);
  src_a = take_addr(512);
  dst_a = take_addr(32);
  after = decode_job(3, 41, 500, 2, 2, src_a, dst_a);
  plan(src_a, 500, 41, 1, 1, 44, 60);
  job_queue.push_back(after);
  #1 rst_n = 1'b1;
  first = dones.size();
  check(first == dones_at_reset, "no done during reset");
  wait_dones(first + 1, "srch_reset");
  check_done(first, 3, STATUS_OK, 1, "first job after reset");
  check_record(dst_a, expected_record(after, src_a, 500, 41, 0, 0, 0), "record after reset");
  wait_cycles(200);
  check(dones.size() == first + 1, "no stale done after reset");
  follow_up("srch_reset");
  report("srch_reset", errors_before);
endtask

// random searches against the reference rules: duplicates, nested candidates, equal sizes,
// sizes that do not fit and close metrics
task automatic search_random(int unsigned searches);
  for (int n = 0; n < int'(searches); n++) begin
    logic [AxiAddrW-1:0] src = take_addr(128 * 256), dst = take_addr(64 * 32);
    logic [AxiAddrW-1:0] cand = take_addr(256);
    int unsigned cce_count = $urandom_range(256, 1);
    int unsigned cand_count = $urandom_range(CandListMax, 1);
    int unsigned size0 = $urandom_range(DciAMax, 1);
    int unsigned size1;
    int unsigned rnti_count = $urandom_range(RntiMax, 1);
    int unsigned levels[5] = '{1, 2, 4, 8, 16};
    cand_t list[$];
    gal_job_t job;
    case ($urandom_range(2))
      0: size1 = 0;
      1: size1 = size0;
      default: size1 = $urandom_range(DciAMax, 1);
    endcase
    for (int i = 0; i < int'(cand_count); i++) begin
      cand_t c;
      int unsigned level;
      if (i > 0 && $urandom_range(3) == 0) begin
        c = list[$urandom_range(i - 1)];
        if ($urandom_range(1) == 0) begin
          level = levels[$urandom_range(4)];
          if (int'(c.start_cce) + level <= cce_count) c.agg_level = 8'(level);
        end
      end else begin
        do level = levels[$urandom_range(4)]; while (level > cce_count);
        c.agg_level = 8'(level);
        c.start_cce = CceIdxW'($urandom_range(cce_count - level));
      end
      list.push_back(c);
    end
    write_list(cand, list);
    job = search_job($urandom_range(RingCount - 1), size0, size1, cce_count, cand_count,
                     rnti_count, src, dst, cand);
    if ($urandom_range(3) == 0) job.desc.rnti[rnti_count-1] = job.desc.rnti[0];
    job.desc.threshold = $urandom();
    if ($urandom_range(2) == 0) job.desc.threshold[31:16] = '0;
    foreach (list[i]) begin
      logic [AxiAddrW-1:0] addr = src + AxiAddrW'(128 * list[i].start_cce);
      int unsigned e = 108 * list[i].agg_level;
      if (!verdict_plan.exists(plan_key(addr, e, size0))) begin
        plan(addr, e, size0, $urandom_range(2) == 0, $urandom_range(rnti_count - 1),
             $urandom_range(3), $urandom_range(60, 10));
      end
      if (size1 != 0 && !verdict_plan.exists(plan_key(addr, e, size1))) begin
        plan(addr, e, size1, $urandom_range(2) == 0, $urandom_range(rnti_count - 1),
             $urandom_range(3), $urandom_range(60, 10));
      end
    end
    run_search("srch_search_random", job, list);
  end
endtask

task automatic test_search_random(int unsigned searches);
  int unsigned errors_before = failures;
  search_random(searches);
  report("srch_search_random", errors_before);
endtask

// verdicts of later numbers overtake an earlier one on another engine, so hits wait in the store
// behind a long decode and the store fills, and random searches run with random decode lengths
int unsigned room_low_cycles;

always @(posedge clk) begin
  if (rst_n && (u_dut.job_valid_q != '0) && !u_dut.store_front_room) begin
    room_low_cycles <= room_low_cycles + 1;
  end
end

function automatic int unsigned verdicts_overtaken(int unsigned from);
  int unsigned count = 0;
  for (int j = int'(from) + 1; j < verdict_tags.size(); j++) begin
    if (HypTagW'(verdict_tags[j-1] - verdict_tags[j]) < HypTagW'(1 << (HypTagW - 1)) &&
        verdict_tags[j-1] != verdict_tags[j]) begin
      count++;
    end
  end
  return count;
endfunction

// pairs given their next hypothesis before the verdict of the previous one, from fill index
// first on
function automatic int unsigned early_refills_since(int unsigned first);
  int unsigned count = 0;
  for (int n = int'(first) + 1; n < fills.size() && n < gathers.size(); n++) begin
    for (int m = n - 1; m >= int'(first); m--) begin
      if (fills[m].fill.buffer == fills[n].fill.buffer) begin
        if (verdict_cycle_of.exists(fills[m].fill.tag) &&
            gathers[n].cycle < verdict_cycle_of[fills[m].fill.tag]) begin
          count++;
        end
        break;
      end
    end
  end
  return count;
endfunction

task automatic test_search_engines();
  int unsigned errors_before = failures;
  int unsigned verdicts_first = verdict_tags.size();
  int unsigned room_low_first = room_low_cycles;
  int unsigned fills_first = fills.size();
  int unsigned refills;
  int unsigned starts_first[EngineCount];
  int unsigned overtaken;
  int unsigned lags_first = commit_lags.size();
  longint unsigned search_start;
  longint unsigned search_cycles;
  longint unsigned lag_min;
  logic [AxiAddrW-1:0] src = take_addr(128 * 64), dst = take_addr(64 * 32);
  logic [AxiAddrW-1:0] cand = take_addr(256);
  cand_t list[$];
  gal_job_t job;
  for (int e = 0; e < EngineCount; e++) starts_first[e] = engine_starts[e];
  for (int i = 0; i < 16; i++) list.push_back('{CceIdxW'(2 * i), 2});
  list.push_back('{0, 1});
  list.push_back('{2, 2});
  write_list(cand, list);
  job = search_job(1, 30, 50, 64, list.size(), 2, src, dst, cand);
  foreach (list[i]) begin
    int unsigned e = CceLlrs * list[i].agg_level;
    logic [AxiAddrW-1:0] addr = src + AxiAddrW'(CceBytes * list[i].start_cce);
    if (!verdict_plan.exists(plan_key(addr, e, 30))) begin
      plan(addr, e, 30, (i % 3) != 2, i % 2, 100 + i, (i == 0) ? 1500 : 20);
      plan(addr, e, 50, (i % 4) == 1, 1, 100 + (i % 5), 20);
    end
  end
  search_start = cycle;
  run_search("srch_search_engines", job, list);
  search_cycles = cycle - search_start;
  overtaken = verdicts_overtaken(verdicts_first);
  refills = early_refills_since(fills_first);
  lag_min = commit_lag_min(lags_first);
  $display(
      "engines: %0d verdicts overtook an earlier number, store full for %0d cycles, %0d pairs refilled before their verdict, search %0d cycles, verdict to hit logic at least %0d cycles",
      overtaken, room_low_cycles - room_low_first, refills, search_cycles, lag_min);
  check(refills > 0, "a pair is refilled while its previous verdict is still due");
  check(lag_min == 1, "a verdict of the oldest number reaches the hit logic in the next cycle");
  if (EngineCount > 1) begin
    check(overtaken > 0, "a later number's verdict comes before an earlier one");
    check(room_low_cycles > room_low_first, "the store fills behind a long decode");
  end
  for (int e = 0; e < EngineCount; e++) begin
    check(engine_starts[e] > starts_first[e], $sformatf("engine %0d decodes", e));
  end

  decode_jitter_max = 150;
  search_random(6);
  decode_jitter_max = 0;
  report("srch_search_engines", errors_before);
endtask

// cycles from an engine's verdict to its commit to the hit logic
longint unsigned commit_lags[$];

always @(posedge clk) begin
  if (rst_n && u_dut.store_hit_valid && u_dut.hit_store_ready &&
      verdict_cycle_of.exists(u_dut.store_hit_hyp.tag)) begin
    commit_lags.push_back(cycle - verdict_cycle_of[u_dut.store_hit_hyp.tag]);
  end
end

function automatic longint unsigned commit_lag_min(int unsigned from);
  longint unsigned lag = 1 << 30;
  for (int i = int'(from); i < commit_lags.size(); i++) begin
    if (commit_lags[i] < lag) lag = commit_lags[i];
  end
  return lag;
endfunction

task automatic wait_until_fills(int unsigned count, int unsigned limit);
  for (int i = 0; i < int'(limit) && fills.size() < count; i++) @(posedge clk);
endtask

task automatic wait_until_ends(int unsigned engine, int unsigned count, int unsigned limit);
  for (int i = 0; i < int'(limit) && engine_ends[engine] < count; i++) @(posedge clk);
endtask

// Engine 0 holds two long decodes while engine 1 runs short ones with its verdicts held back.
// Engine 1 then takes a hypothesis into a pair whose decode has ended, and later into its free
// pair beside a refilled one, both with as many hypotheses without a verdict as engine 0.
task automatic test_search_choice();
  int unsigned errors_before = failures;
  int unsigned first = dones.size();
  int unsigned fills_first = fills.size();
  int unsigned ends_first = engine_ends[EngineCount-1];
  int unsigned pair_expected[7] = '{0, 2, 1, 3, 2, 2, 3};
  logic [AxiAddrW-1:0] src = take_addr(128 * 64), dst = take_addr(64 * 32);
  logic [AxiAddrW-1:0] cand = take_addr(256);
  logic [AxiAddrW-1:0] src_decode[2], dst_decode[2];
  cand_t list[$];
  gal_job_t job, job_decode[2];
  hyp_expect_t hyps[$];
  gal_hit_t hits[$];
  for (int i = 0; i < 5; i++) list.push_back('{CceIdxW'(2 * i), 2});
  write_list(cand, list);
  job = search_job(2, 30, 0, 64, list.size(), 1, src, dst, cand);
  foreach (list[i]) begin
    plan(src + AxiAddrW'(CceBytes * list[i].start_cce), 216, 30, i % 2, 0, 10 + i,
         (i == 0 || i == 2) ? 6000 : 20);
  end
  search_expect(job, list, hyps, hits);
  for (int d = 0; d < 2; d++) begin
    src_decode[d] = take_addr(512);
    dst_decode[d] = take_addr(32);
    job_decode[d] = decode_job(2, 40, 432, 3, 2, src_decode[d], dst_decode[d]);
    plan(src_decode[d], 432, 40, 1, d, 200 + d, 20);
  end

  if (EngineCount > 1) begin
    verdict_gate[1]   = 1'b1;
    verdict_credit[1] = 0;
    push_job(job);
    wait_until_ends(1, ends_first + 2, 2000);
    wait_cycles(50);
    verdict_credit[1] = 1;
    wait_until_ends(1, ends_first + 3, 2000);
    wait_cycles(50);
    push_job(job_decode[0]);
    wait_until_fills(fills_first + 6, 300);
    wait_cycles(50);
    push_job(job_decode[1]);
    wait_cycles(100);
    check(fills.size() == fills_first + 6, "engine 1 takes hypothesis 5 and holds hypothesis 6 back while it refills a pair");
    verdict_credit[1] = 1;
    wait_until_fills(fills_first + 7, 300);
    verdict_gate[1] = 1'b0;
  end else begin
    push_job(job);
    push_job(job_decode[0]);
    push_job(job_decode[1]);
  end
  wait_dones(first + 3, "srch_search_choice");

  check_done(first, 2, STATUS_OK, hits.size(), "choice search");
  foreach (hits[h]) begin
    check_record(dst + AxiAddrW'(HitBytes * h), hits[h], $sformatf("choice search hit %0d", h));
  end
  for (int d = 0; d < 2; d++) begin
    check_done(first + 1 + d, 2, STATUS_OK, 1, $sformatf("choice decode %0d", d));
    check_record(dst_decode[d], expected_record(job_decode[d], src_decode[d], 432, 40, 0, 0, 0),
                 $sformatf("choice decode %0d record", d));
  end

  if (EngineCount > 1) begin
    longint refill_margin = -1;
    longint free_wait = -1;
    check(fills.size() == fills_first + 7, $sformatf("%0d hypotheses assigned, expected 7",
                                                     fills.size() - fills_first));
    if (fills.size() == fills_first + 7) begin
      logic [HypTagW-1:0] ended_tag = fills[fills_first+4].fill.tag;
      logic [HypTagW-1:0] freed_tag = fills[fills_first+3].fill.tag;
      for (int n = 0; n < 7; n++) begin
        check(int'(fills[fills_first+n].fill.buffer) == pair_expected[n], $sformatf(
              "choice hypothesis %0d in pair %0d, expected %0d", n,
              fills[fills_first+n].fill.buffer, pair_expected[n]));
      end
      refill_margin = longint'(verdict_cycle_of[ended_tag]) -
          longint'(gathers[fills_first+5].cycle);
      free_wait = longint'(gathers[fills_first+6].cycle) - longint'(verdict_cycle_of[freed_tag]);
      check(refill_margin > 0, "an ended pair of engine 1 is refilled before its verdict");
      check(free_wait > 0 && free_wait <= 8,
            "the free pair of engine 1 is taken within 8 cycles of its verdict");
    end
    $display(
        "choice: refill %0d cycles before the verdict of the ended pair, free pair taken %0d cycles after its verdict",
        refill_margin, free_wait);
  end else begin
    $display("choice: one list engine, so only the hits and records are checked");
  end
  follow_up("srch_search_choice");
  report("srch_search_choice", errors_before);
endtask

// searches stopped at random points, with random fill, build and decode times: the hits
// written are the first ones of the reference, and the count in the done matches them
task automatic test_search_stop(int unsigned searches);
  int unsigned errors_before = failures;
  decode_jitter_max = 60;
  for (int n = 0; n < int'(searches); n++) begin
    int unsigned first = dones.size();
    logic [AxiAddrW-1:0] src = take_addr(128 * 64), dst = take_addr(64 * 32);
    logic [AxiAddrW-1:0] cand = take_addr(256);
    int unsigned ring = $urandom_range(RingCount - 1);
    int unsigned cand_count = $urandom_range(24, 8);
    int unsigned writes;
    cand_t list[$];
    hyp_expect_t hyps[$];
    gal_hit_t hits[$];
    gal_job_t job;
    for (int i = 0; i < int'(cand_count); i++) begin
      list.push_back('{CceIdxW'($urandom_range(62)), 2});
    end
    write_list(cand, list);
    job = search_job(ring, 20 + $urandom_range(20), 50 + $urandom_range(20), 64, list.size(), 2,
                     src, dst, cand);
    foreach (list[i]) begin
      logic [AxiAddrW-1:0] addr = src + AxiAddrW'(CceBytes * list[i].start_cce);
      plan(addr, 216, job.desc.a_len, $urandom_range(1), $urandom_range(1), $urandom_range(3),
           $urandom_range(80, 10));
      plan(addr, 216, job.desc.size1, $urandom_range(1), $urandom_range(1), $urandom_range(3),
           $urandom_range(80, 10));
    end
    search_expect(job, list, hyps, hits);
    fill_delay_max  = $urandom_range(80, 4);
    build_delay_max = $urandom_range(80, 4);
    push_job(job);
    wait_cycles($urandom_range(600, 20));
    host_srch_abort[ring] <= 1'b1;
    wait_dones(first + 1, "srch_search_stop");
    host_srch_abort[ring] <= 1'b0;
    writes = count_writes(dst, dst + 4096);
    check(dones[first].ring == RingIdxW'(ring) &&
              (dones[first].status == STATUS_ABORTED || dones[first].status == STATUS_OK),
          $sformatf("srch_search_stop %0d: done ring and status", n));
    check(dones[first].hit_count == HitCountW'(writes) && writes <= hits.size(), $sformatf(
          "srch_search_stop %0d: %0d hits counted, %0d written, %0d in the reference", n,
          dones[first].hit_count, writes, hits.size()));
    if (dones[first].status == STATUS_OK) begin
      check(writes == hits.size(), $sformatf("srch_search_stop %0d: every hit written", n));
    end
    for (int h = 0; h < writes && h < hits.size(); h++) begin
      check_record(dst + AxiAddrW'(HitBytes * h), hits[h], $sformatf(
                   "srch_search_stop %0d hit %0d", n, h));
    end
  end
  fill_delay_max  = 40;
  build_delay_max = 40;
  decode_jitter_max = 0;
  follow_up("srch_search_stop");
  report("srch_search_stop", errors_before);
endtask

// random decode traffic with random aborts
task automatic test_random(int unsigned jobs);
  int unsigned errors_before = failures;
  int unsigned first = dones.size();
  gal_job_t job[$];
  logic [AxiAddrW-1:0] src[$], dst[$];
  bit will_abort[$];
  for (int n = 0; n < int'(jobs); n++) begin
    int unsigned a = $urandom_range(140, 1);
    int unsigned e = $urandom_range(1024, a + 24);
    src.push_back(take_addr(e));
    dst.push_back(take_addr(32));
    job.push_back(
        decode_job(
        $urandom_range(RingCount - 1), a, e, $urandom_range(3), $urandom_range(4, 1), src[n], dst[n]
        ));
    plan(src[n], e, a, $urandom_range(1), $urandom_range(job[n].desc.rnti_count - 1),
         $urandom_range(1 << 20), $urandom_range(400, 20));
    if ($urandom_range(9) == 0) gather_err_plan[src[n]] = 1;
  end
  fork
    begin
      for (int n = 0; n < int'(jobs); n++) push_job(job[n]);
    end
    begin
      while (dones.size() < first + jobs) begin
        int unsigned ring = $urandom_range(RingCount - 1);
        wait_cycles($urandom_range(3000, 500));
        host_srch_abort[ring] <= 1'b1;
        wait_cycles($urandom_range(60, 1));
        host_srch_abort[ring] <= 1'b0;
      end
    end
  join_any
  wait_dones(first + jobs, "srch_random");
  disable fork;
  host_srch_abort <= '0;
  for (int n = 0; n < int'(jobs); n++) begin
    gal_job_done_t d = dones[first+n];
    verdict_plan_t p = verdict_plan[plan_key(src[n], job[n].desc.e_len, job[n].desc.a_len)];
    int writes = count_writes(dst[n], dst[n] + 4096);
    check(d.ring == job[n].ring, $sformatf("random job %0d ring", n));
    case (d.status)
      STATUS_OK: begin
        check(!gather_err_plan.exists(src[n]), $sformatf("random job %0d missed its error", n));
        check(d.hit_count == HitCountW'(p.hit) && writes == int'(p.hit), $sformatf(
              "random job %0d hit count", n));
        if (p.hit) begin
          check_record(dst[n], expected_record(
                       job[n], src[n], job[n].desc.e_len, job[n].desc.a_len, 0, 0, 0), $sformatf(
                       "random job %0d", n));
        end
      end
      STATUS_BUS_ERR: begin
        check(gather_err_plan.exists(src[n]), $sformatf("random job %0d bus error", n));
        check(d.hit_count == 0 && writes == 0, $sformatf("random job %0d error hits", n));
      end
      STATUS_ABORTED: begin
        check(d.hit_count == HitCountW'(writes), $sformatf("random job %0d aborted hits", n));
      end
      default: check(0, $sformatf("random job %0d status %s", n, d.status.name()));
    endcase
  end
  follow_up("srch_random");
  report("srch_random", errors_before);
endtask

// verdicts held back well past the end event
task automatic test_search_refill();
  int unsigned errors_before = failures;
  int unsigned refills_first = refill_count;
  int unsigned started_first = refill_started_count;
  int unsigned commits_first = refill_commit_count;
  int unsigned refills;
  verdict_lag_min = 60;
  verdict_lag_max = 140;
  refill_strict   = 1;
  for (int n = 0; n < 3; n++) begin
    logic [AxiAddrW-1:0] src = take_addr(128 * 64), dst = take_addr(64 * 32);
    logic [AxiAddrW-1:0] cand = take_addr(256);
    cand_t list[$];
    gal_job_t job;
    for (int i = 0; i < 12; i++) list.push_back('{CceIdxW'(2 * i), 2});
    write_list(cand, list);
    job = search_job(n % RingCount, 30, 0, 64, list.size(), 2, src, dst, cand);
    foreach (list[i]) begin
      plan(src + AxiAddrW'(CceBytes * list[i].start_cce), 216, 30, $urandom_range(1),
           $urandom_range(1), 100 + i, $urandom_range(60, 20));
    end
    run_search("srch_search_refill", job, list);
  end
  refill_strict   = 0;
  verdict_lag_min = 1;
  verdict_lag_max = 12;
  refills = refill_count - refills_first;
  $display(
      "refill: %0d pairs refilled before their verdict in srch_search_refill, %0d refilled hypotheses started on their pair, %0d ended decodes committed after their pair's refill",
      refills, refill_started_count - started_first, refill_commit_count - commits_first);
  check(refills > 0, "no pair refilled before its verdict");
  check(refill_started_count - started_first == refills,
        "a refilled hypothesis did not start on its pair");
  check(refill_commit_count - commits_first == refills,
        "an ended decode of a refilled pair was not committed");
  report("srch_search_refill", errors_before);
endtask

// abort with a committed verdict in the store's output register
task automatic test_store_withdraw();
  int unsigned errors_before = failures;
  int unsigned first = dones.size();
  int unsigned withdrawn_first = u_dut.u_store.u_gal_srch_store_chk.cover_withdraw_hits;
  int unsigned offered = 0;
  int unsigned writes;
  logic [AxiAddrW-1:0] src = take_addr(128 * 64), dst = take_addr(64 * 32);
  logic [AxiAddrW-1:0] cand = take_addr(256);
  cand_t list[$];
  hyp_expect_t hyps[$];
  gal_hit_t hits[$];
  gal_job_t job;
  for (int i = 0; i < 10; i++) list.push_back('{CceIdxW'(2 * i), 2});
  write_list(cand, list);
  job = search_job(3, 30, 0, 64, list.size(), 1, src, dst, cand);
  foreach (list[i]) plan(src + AxiAddrW'(CceBytes * list[i].start_cce), 216, 30, 1, 0, i, 20);
  search_expect(job, list, hyps, hits);
  write_rsp_delay = 300;
  push_job(job);
  for (int i = 0; i < 20000 && offered < 8; i++) begin
    @(posedge clk);
    offered = (u_dut.store_hit_valid && !u_dut.hit_store_ready) ? offered + 1 : 0;
  end
  check(offered == 8, "no committed verdict held in the output register");
  host_srch_abort[3] <= 1'b1;
  wait_dones(first + 1, "srch_store_withdraw");
  host_srch_abort[3] <= 1'b0;
  write_rsp_delay = 3;
  writes = count_writes(dst, dst + 4096);
  check_done(first, 3, STATUS_ABORTED, writes, "search stopped with a verdict in the output register");
  check(writes < hits.size(), "hits written after the abort");
  for (int h = 0; h < writes && h < hits.size(); h++) begin
    check_record(dst + AxiAddrW'(HitBytes * h), hits[h], $sformatf("hit %0d before the abort", h));
  end
  check(u_dut.u_store.u_gal_srch_store_chk.cover_withdraw_hits > withdrawn_first,
        "the verdict offered at the abort was not withdrawn");
  follow_up("srch_store_withdraw");
  report("srch_store_withdraw", errors_before);
endtask

// store path covers over the run
task automatic report_store_covers();
  int unsigned errors_before = failures;
  int unsigned withdrawn = u_dut.u_store.u_gal_srch_store_chk.cover_withdraw_hits;
  int unsigned waited = u_dut.u_store.u_gal_srch_store_chk.cover_wait_hits;
  int unsigned both = u_dut.u_store.u_gal_srch_store_chk.cover_both_hits;
  $display(
      "store covers: %0d committed verdicts withdrawn by a stop, %0d verdicts committed after waiting behind an older number, %0d verdict pairs of both engines in one cycle committed",
      withdrawn, waited, both);
  check(withdrawn > 0, "cover committed_verdict_withdrawn never hit");
  if (EngineCount > 1) begin
    check(waited > 0, "cover younger_verdict_waits_then_commits never hit");
    check(both > 0, "cover both_engines_in_one_cycle never hit");
  end else begin
    $display(
        "store covers: one list engine returns verdicts in number order, so only the withdrawal is required");
  end
`ifndef GAL_COV_NAME
  check(0, "built without user coverage (COV=0), so no cover action ran");
`endif
  report("srch_store_covers", errors_before);
endtask

task automatic check_idle();
  int unsigned errors_before = failures;
  wait_cycles(20);
  check(u_dut.u_front.pair_busy_q == '0, "both buffer pairs free");
  check(u_dut.job_valid_q == '0, "no job held");
  check(!u_dut.u_front.engine_busy_q, "engine free");
  check(
      !srch_host_done_valid && !srch_dma_wr_req_valid && !srch_dma_gather_req_valid &&
          !srch_tree_start_valid,
      "no request pending");
  report("srch_idle_after", errors_before);
endtask

initial begin
  int unsigned seed;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  void'($urandom(seed));
  $display("seed %0d", seed);
  cycle = 0;
  failures = 0;
  abort_seen_count = 0;
  room_low_cycles = 0;
  rst_n = 1'b1;
  host_srch_abort = '0;
  #1 rst_n = 1'b0;
  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
  repeat (5) @(posedge clk);

  test_decode_basic();
  test_decode_overlap();
  test_gather_error();
  test_write_error();
  test_bad_code();
  test_abort_gather();
  test_abort_staged();
  test_abort_decode();
  test_abort_write();
  test_abort_at_accept();
  test_abort_verdict();
  test_search_basic();
  test_search_sizes();
  test_search_threshold();
  test_search_bad_list();
  test_search_abort();
  test_search_full();
  test_search_abort_list();
  test_search_abort_sizes();
  test_search_carry();
  test_search_random(25);
  test_search_engines();
  test_search_choice();
  test_search_stop(30);
  test_random(40);
  test_search_refill();
  test_store_withdraw();
  test_reset();
  check_idle();
  report_store_covers();
  $display("refill: %0d pairs refilled before their verdict in the run, %0d with the verdict in the cycle of the fill",
           refill_count, refill_same_cycle_count);

  $display("srch testbench: %0d errors", failures);
  if (failures != 0) $fatal(1, "srch testbench failed");
  $finish;
end
