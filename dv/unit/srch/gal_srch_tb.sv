module gal_srch_tb;
  import gal_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned PlanKeyW = AxiAddrW + EW + DciAW;

  logic clk;
  logic rst_n;

  logic host_srch_job_valid;
  logic srch_host_job_ready;
  gal_job_t host_srch_job;
  logic srch_host_done_valid;
  logic host_srch_done_ready;
  gal_job_done_t srch_host_done;
  logic [RingCount-1:0] host_srch_abort;
  logic srch_dma_rd_req_valid;
  logic dma_srch_rd_req_ready;
  gal_dma_req_t srch_dma_rd_req;
  logic dma_srch_rd_beat_valid;
  logic srch_dma_rd_beat_ready;
  gal_dma_rd_beat_t dma_srch_rd_beat;
  logic srch_dma_gather_req_valid;
  logic dma_srch_gather_req_ready;
  gal_gather_req_t srch_dma_gather_req;
  logic srch_dma_wr_req_valid;
  logic dma_srch_wr_req_ready;
  gal_dma_req_t srch_dma_wr_req;
  logic srch_dma_wr_beat_valid;
  logic dma_srch_wr_beat_ready;
  gal_dma_wr_beat_t srch_dma_wr_beat;
  logic dma_srch_wr_rsp_valid;
  logic srch_dma_wr_rsp_ready;
  logic dma_srch_wr_rsp_err;
  logic srch_cons_code_req_valid;
  logic cons_srch_code_req_ready;
  gal_code_req_t srch_cons_code_req;
  logic cons_srch_code_rsp_valid;
  logic srch_cons_code_rsp_ready;
  gal_code_rsp_t cons_srch_code_rsp;
  logic srch_cons_build_valid;
  logic cons_srch_build_ready;
  gal_build_req_t srch_cons_build;
  logic cons_srch_built_valid;
  logic srch_cons_built_ready;
  gal_buf_done_t cons_srch_built;
  logic srch_rrec_fill_valid;
  logic rrec_srch_fill_ready;
  gal_fill_req_t srch_rrec_fill;
  logic rrec_srch_filled_valid;
  logic srch_rrec_filled_ready;
  gal_fill_done_t rrec_srch_filled;
  logic [EngineCount-1:0] srch_tree_start_valid;
  logic [EngineCount-1:0] tree_srch_start_ready;
  gal_engine_start_t [EngineCount-1:0] srch_tree_start;
  logic [EngineCount-1:0] srch_eng_abort;
  logic [EngineCount-1:0] tree_srch_end_valid;
  logic [EngineCount-1:0] crc_srch_verdict_valid;
  logic [EngineCount-1:0] srch_crc_verdict_ready;
  gal_verdict_t [EngineCount-1:0] crc_srch_verdict;

  gal_srch u_dut (.*);

  // clock, cycle count and watchdog
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST srch_watchdog FAIL (no progress after %0d cycles)", WatchdogCycles);
      $fatal(1, "watchdog");
    end
  end

  // test plan tables
  typedef struct {
    bit hit;
    int unsigned rnti_index;
    int unsigned abs_metric;
    logic [PayloadW-1:0] payload;
    int unsigned delay;
  } verdict_plan_t;

  typedef struct {
    logic [AxiAddrW-1:0] addr;
    logic cce_mode;
    int unsigned llr_count;
    longint unsigned cycle;
  } gather_seen_t;

  typedef struct {
    gal_fill_req_t   fill;
    longint unsigned cycle;
  } fill_seen_t;

  typedef struct {
    gal_build_req_t  build;
    longint unsigned cycle;
  } build_seen_t;

  verdict_plan_t verdict_plan[logic [PlanKeyW-1:0]];
  bit gather_err_plan[logic [AxiAddrW-1:0]];
  bit list_err_plan[logic [AxiAddrW-1:0]];
  bit write_err_plan[logic [AxiAddrW-1:0]];
  bit code_invalid_plan[int unsigned];
  logic [7:0] mem[logic [AxiAddrW-1:0]];

  int unsigned fill_delay_min = 4;
  int unsigned fill_delay_max = 40;
  int unsigned build_delay_min = 4;
  int unsigned build_delay_max = 40;
  int unsigned write_rsp_delay = 3;
  int unsigned ready_percent = 70;
  int unsigned read_beat_percent = 60;

  // observations
  gather_seen_t gathers[$];
  fill_seen_t fills[$];
  build_seen_t builds[$];
  gal_job_done_t dones[$];
  longint unsigned done_cycles[$];
  longint unsigned start_cycles[$];
  logic [PlanKeyW-1:0] start_keys[$];
  longint unsigned verdict_cycles[$];
  logic [HypTagW-1:0] verdict_tags[$];
  longint unsigned start_cycle_of[logic [HypTagW-1:0]];
  longint unsigned end_cycle_of[logic [HypTagW-1:0]];
  longint unsigned verdict_cycle_of[logic [HypTagW-1:0]];
  int unsigned engine_starts[EngineCount];
  logic [AxiAddrW-1:0] write_addrs[$];
  longint unsigned write_cycles[$];
  int unsigned abort_seen_count;
  int unsigned failures;

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // stand-in gal_cons code parameters, N made up but the mode true to E and N
  function automatic gal_code_rsp_t code_of(logic [DciAW-1:0] a, logic [EW-1:0] e);
    gal_code_rsp_t rsp;
    rsp.n_log2 = LogNW'(5 + ((int'(a) + int'(e)) % 5));
    if (int'(e) >= (1 << rsp.n_log2)) begin
      rsp.mode = RM_REPETITION;
    end else begin
      rsp.mode = ((int'(a) ^ int'(e)) % 2 == 0) ? RM_PUNCTURING : RM_SHORTENING;
    end
    rsp.valid_code = !code_invalid_plan.exists(int'(a));
    return rsp;
  endfunction

  logic [DciAW+EW-1:0] code_queue[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cons_srch_code_req_ready <= 1'b0;
      cons_srch_code_rsp_valid <= 1'b0;
      cons_srch_code_rsp <= '0;
    end else begin
      cons_srch_code_req_ready <= chance(ready_percent);
      if (srch_cons_code_req_valid && cons_srch_code_req_ready) begin
        code_queue.push_back({srch_cons_code_req.a, srch_cons_code_req.e});
      end
      if (cons_srch_code_rsp_valid && srch_cons_code_rsp_ready) begin
        cons_srch_code_rsp_valid <= 1'b0;
      end else if (!cons_srch_code_rsp_valid && code_queue.size() > 0 && chance(50)) begin
        logic [DciAW+EW-1:0] request;
        request = code_queue.pop_front();
        cons_srch_code_rsp_valid <= 1'b1;
        cons_srch_code_rsp <= code_of(request[DciAW+EW-1:EW], request[EW-1:0]);
      end
    end
  end

  // stand-in gather: records each request for the fill that consumes it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_srch_gather_req_ready <= 1'b0;
    end else begin
      dma_srch_gather_req_ready <= chance(ready_percent);
      if (srch_dma_gather_req_valid && dma_srch_gather_req_ready) begin
        gathers.push_back('{srch_dma_gather_req.addr, srch_dma_gather_req.cce_mode,
                          int'(srch_dma_gather_req.llr_count), cycle});
      end
    end
  end

  // stand-in gal_rrec: fills finish in order, after their gather and a delay
  int unsigned fill_done_count;
  int unsigned fill_wait;
  bit fill_timing;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rrec_srch_fill_ready <= 1'b0;
      rrec_srch_filled_valid <= 1'b0;
      rrec_srch_filled <= '0;
      fill_done_count <= 0;
      fill_timing <= 1'b0;
    end else begin
      rrec_srch_fill_ready <= chance(ready_percent);
      if (srch_rrec_fill_valid && rrec_srch_fill_ready) begin
        fills.push_back('{srch_rrec_fill, cycle});
      end
      if (rrec_srch_filled_valid && srch_rrec_filled_ready) begin
        rrec_srch_filled_valid <= 1'b0;
        fill_done_count <= fill_done_count + 1;
        fill_timing <= 1'b0;
      end else if (!rrec_srch_filled_valid && fills.size() > fill_done_count &&
                   gathers.size() > fill_done_count) begin
        if (!fill_timing) begin
          fill_timing <= 1'b1;
          fill_wait   <= $urandom_range(fill_delay_max, fill_delay_min);
        end else if (fill_wait != 0) begin
          fill_wait <= fill_wait - 1;
        end else begin
          rrec_srch_filled_valid <= 1'b1;
          rrec_srch_filled.buffer <= fills[fill_done_count].fill.buffer;
          rrec_srch_filled.tag <= fills[fill_done_count].fill.tag;
          rrec_srch_filled.err <= gather_err_plan.exists(gathers[fill_done_count].addr);
        end
      end
    end
  end

  // stand-in gal_cons schedule build
  int unsigned build_done_count;
  int unsigned build_wait;
  bit build_timing;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cons_srch_build_ready <= 1'b0;
      cons_srch_built_valid <= 1'b0;
      cons_srch_built <= '0;
      build_done_count <= 0;
      build_timing <= 1'b0;
    end else begin
      cons_srch_build_ready <= chance(ready_percent);
      if (srch_cons_build_valid && cons_srch_build_ready) begin
        builds.push_back('{srch_cons_build, cycle});
      end
      if (cons_srch_built_valid && srch_cons_built_ready) begin
        cons_srch_built_valid <= 1'b0;
        build_done_count <= build_done_count + 1;
        build_timing <= 1'b0;
      end else if (!cons_srch_built_valid && builds.size() > build_done_count) begin
        if (!build_timing) begin
          build_timing <= 1'b1;
          build_wait   <= $urandom_range(build_delay_max, build_delay_min);
        end else if (build_wait != 0) begin
          build_wait <= build_wait - 1;
        end else begin
          cons_srch_built_valid <= 1'b1;
          cons_srch_built.buffer <= builds[build_done_count].build.buffer;
          cons_srch_built.tag <= builds[build_done_count].build.ctx.tag;
        end
      end
    end
  end

  // stand-in list engines: the plan is found from the gather and build of the started pair
  function automatic logic [PlanKeyW-1:0] key_of_pair(logic [PairIdxW-1:0] pair,
                                                      logic [HypTagW-1:0] tag);
    logic [AxiAddrW-1:0] addr;
    logic [EW-1:0] llr_count;
    logic [DciAW-1:0] a;
    addr = 'x;
    llr_count = 'x;
    a = 'x;
    for (int i = fills.size() - 1; i >= 0; i--) begin
      if (fills[i].fill.buffer == pair && fills[i].fill.tag == tag) begin
        addr = gathers[i].addr;
        llr_count = EW'(gathers[i].llr_count);
        break;
      end
    end
    for (int i = builds.size() - 1; i >= 0; i--) begin
      if (builds[i].build.buffer == pair && builds[i].build.ctx.tag == tag) begin
        a = builds[i].build.ctx.a;
        break;
      end
    end
    return {addr, llr_count, a};
  endfunction

  // each engine sends its end event and takes the next start while the verdict of the decode
  // it ended waits behind it, as gal_crc does
  typedef struct {
    gal_verdict_t verdict;
    int unsigned  delay;
  } verdict_wait_t;

  longint unsigned end_cycles[$];
  int unsigned verdict_lag_max = 12;
  int unsigned decode_jitter_max = 0;

  // a gated engine sends only as many verdicts as it has credits
  bit verdict_gate[EngineCount];
  int unsigned verdict_credit[EngineCount];
  int unsigned engine_ends[EngineCount];

  for (genvar e = 0; e < EngineCount; e++) begin : g_engine_model
    bit engine_busy;
    int unsigned engine_wait;
    bit engine_aborted;
    gal_engine_start_t engine_job;
    verdict_plan_t engine_plan;
    verdict_wait_t verdict_queue[$];

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tree_srch_start_ready[e] <= 1'b0;
        tree_srch_end_valid[e] <= 1'b0;
        crc_srch_verdict_valid[e] <= 1'b0;
        crc_srch_verdict[e] <= '0;
        engine_busy <= 1'b0;
        engine_aborted <= 1'b0;
        verdict_queue.delete();
      end else begin
        tree_srch_start_ready[e] <= !engine_busy && !tree_srch_end_valid[e] &&
            chance(ready_percent);
        tree_srch_end_valid[e] <= 1'b0;
        if (srch_tree_start_valid[e] && tree_srch_start_ready[e]) begin
          logic [PlanKeyW-1:0] key;
          int unsigned jitter;
          key = key_of_pair(PairIdxW'(PairsPerEngine * e + int'(srch_tree_start[e].buffer)),
                            srch_tree_start[e].tag);
          jitter = $urandom_range(decode_jitter_max);
          engine_busy <= 1'b1;
          engine_job <= srch_tree_start[e];
          engine_aborted <= 1'b0;
          tree_srch_start_ready[e] <= 1'b0;
          start_cycles.push_back(cycle);
          start_keys.push_back(key);
          start_cycle_of[srch_tree_start[e].tag] = cycle;
          engine_starts[e]++;
          if (verdict_plan.exists(key)) begin
            engine_plan <= verdict_plan[key];
            engine_wait <= verdict_plan[key].delay + jitter;
          end else begin
            $display("ERROR: engine %0d started on %h with no plan", e, key);
            failures++;
            engine_plan <= '{0, 0, 0, '0, 10};
            engine_wait <= 10;
          end
        end else if (engine_busy) begin
          if (srch_eng_abort[e] && !engine_aborted) begin
            engine_aborted <= 1'b1;
            abort_seen_count++;
            if (engine_wait > 3) begin
              engine_wait <= 3;
            end
          end else if (engine_wait != 0) begin
            engine_wait <= engine_wait - 1;
          end else begin
            verdict_wait_t pending;
            pending.verdict = '0;
            pending.verdict.buffer = engine_job.buffer;
            pending.verdict.tag = engine_job.tag;
            pending.verdict.hit = engine_plan.hit;
            pending.verdict.aborted = engine_aborted || srch_eng_abort[e];
            pending.verdict.rnti_index = RntiIdxW'(engine_plan.rnti_index);
            pending.verdict.abs_metric = AbsPmW'(engine_plan.abs_metric);
            pending.verdict.payload = engine_plan.payload;
            pending.delay = 1 + $urandom_range(verdict_lag_max);
            verdict_queue.push_back(pending);
            engine_busy <= 1'b0;
            tree_srch_end_valid[e] <= 1'b1;
            tree_srch_start_ready[e] <= 1'b0;
            engine_ends[e]++;
            end_cycles.push_back(cycle);
            end_cycle_of[engine_job.tag] = cycle;
          end
        end

        if (crc_srch_verdict_valid[e] && srch_crc_verdict_ready[e]) begin
          crc_srch_verdict_valid[e] <= 1'b0;
          verdict_cycles.push_back(cycle);
          verdict_tags.push_back(crc_srch_verdict[e].tag);
          verdict_cycle_of[crc_srch_verdict[e].tag] = cycle;
          void'(verdict_queue.pop_front());
        end else if (!crc_srch_verdict_valid[e] && verdict_queue.size() > 0) begin
          if (verdict_queue[0].delay != 0) begin
            verdict_queue[0].delay--;
          end else if (!verdict_gate[e] || verdict_credit[e] != 0) begin
            if (verdict_gate[e]) verdict_credit[e]--;
            crc_srch_verdict_valid[e] <= 1'b1;
            crc_srch_verdict[e] <= verdict_queue[0].verdict;
          end
        end
      end
    end
  end

  // stand-in candidate-list read client
  gal_dma_req_t read_req;
  int unsigned read_beat;
  bit read_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_srch_rd_req_ready <= 1'b0;
      dma_srch_rd_beat_valid <= 1'b0;
      dma_srch_rd_beat <= '0;
      read_active <= 1'b0;
    end else begin
      dma_srch_rd_req_ready <= !read_active && chance(ready_percent);
      if (srch_dma_rd_req_valid && dma_srch_rd_req_ready) begin
        read_active <= 1'b1;
        read_req <= srch_dma_rd_req;
        read_beat <= 0;
        dma_srch_rd_req_ready <= 1'b0;
      end
      if (dma_srch_rd_beat_valid && srch_dma_rd_beat_ready) begin
        dma_srch_rd_beat_valid <= 1'b0;
        if (dma_srch_rd_beat.last) begin
          read_active <= 1'b0;
        end
      end else if (read_active && !dma_srch_rd_beat_valid && chance(read_beat_percent)) begin
        logic [AxiAddrW-1:0] addr;
        addr = read_req.addr + AxiAddrW'(16 * read_beat);
        for (int i = 0; i < AxiBeatBytes; i++) begin
          dma_srch_rd_beat.data[8*i+:8] <= mem.exists(addr + AxiAddrW'(i)) ?
              mem[addr+AxiAddrW'(i)] : 8'h00;
        end
        dma_srch_rd_beat.err <= list_err_plan.exists(read_req.addr);
        dma_srch_rd_beat.last <= (read_beat + 1 == int'(read_req.beats));
        dma_srch_rd_beat_valid <= 1'b1;
        read_beat <= read_beat + 1;
      end
    end
  end

  // stand-in write client
  gal_dma_req_t write_req;
  int unsigned write_beat;
  bit write_active;
  bit write_data_done;
  int unsigned write_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_srch_wr_req_ready <= 1'b0;
      dma_srch_wr_beat_ready <= 1'b0;
      dma_srch_wr_rsp_valid <= 1'b0;
      dma_srch_wr_rsp_err <= 1'b0;
      write_active <= 1'b0;
      write_data_done <= 1'b0;
    end else begin
      dma_srch_wr_req_ready  <= !write_active && chance(ready_percent);
      dma_srch_wr_beat_ready <= write_active && !write_data_done && chance(ready_percent);
      if (srch_dma_wr_req_valid && dma_srch_wr_req_ready) begin
        write_active <= 1'b1;
        write_data_done <= 1'b0;
        write_req <= srch_dma_wr_req;
        write_beat <= 0;
        write_wait <= write_rsp_delay;
        dma_srch_wr_req_ready <= 1'b0;
        write_addrs.push_back(srch_dma_wr_req.addr);
        write_cycles.push_back(cycle);
      end
      if (srch_dma_wr_beat_valid && dma_srch_wr_beat_ready) begin
        for (int i = 0; i < AxiBeatBytes; i++) begin
          mem[write_req.addr+AxiAddrW'(16*write_beat+i)] = srch_dma_wr_beat.data[8*i+:8];
        end
        if (srch_dma_wr_beat.strb != '1) begin
          $display("ERROR: partial write strobe %h", srch_dma_wr_beat.strb);
          failures++;
        end
        write_beat <= write_beat + 1;
        if (srch_dma_wr_beat.last) begin
          write_data_done <= 1'b1;
          dma_srch_wr_beat_ready <= 1'b0;
          if (write_beat + 1 != int'(write_req.beats)) begin
            $display("ERROR: write of %0d beats ended after %0d", write_req.beats, write_beat + 1);
            failures++;
          end
        end
      end
      if (dma_srch_wr_rsp_valid && srch_dma_wr_rsp_ready) begin
        dma_srch_wr_rsp_valid <= 1'b0;
        write_active <= 1'b0;
        write_data_done <= 1'b0;
      end else if (write_data_done && !dma_srch_wr_rsp_valid) begin
        if (write_wait != 0) begin
          write_wait <= write_wait - 1;
        end else begin
          dma_srch_wr_rsp_valid <= 1'b1;
          dma_srch_wr_rsp_err   <= write_err_plan.exists(write_req.addr);
        end
      end
    end
  end

  // host side: dones
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_srch_done_ready <= 1'b0;
    end else begin
      host_srch_done_ready <= chance(ready_percent);
      if (srch_host_done_valid && host_srch_done_ready) begin
        dones.push_back(srch_host_done);
        done_cycles.push_back(cycle);
      end
    end
  end

  `include "gal_srch_tb_tests.svh"

endmodule
