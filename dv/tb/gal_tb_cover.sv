module gal_tb_cover
  import gal_pkg::*;
  import gal_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  localparam int unsigned CoalCountOffset = 12'h018;
  localparam int unsigned CoalTimerOffset = 12'h01C;
  localparam int unsigned CplBaseLoOffset = 12'h020;
  localparam int unsigned CplHeadOffset = 12'h02C;

  // abort phases
  localparam int PhaseQueued = 0;
  localparam int PhaseHeld = 1;
  localparam int PhaseStaged = 2;
  localparam int PhaseFront = 3;
  localparam int PhaseDecode = 4;
  localparam int PhaseWrite = 5;
  localparam int PhaseConstruct = 6;
  localparam int PhaseCount = 7;

  typedef struct {
    gal_job_t job;
    longint unsigned submit_cycle;
    bit engine_done;
    bit cons_asked;
    bit cons_done;
    int abort_phase;
  } engine_job_t;

  // sampled values
  int node_class;
  int node_size;
  int node_list;
  int search_level;
  bit search_duplicate;
  bit search_two_sizes;
  bit search_hit;
  bit search_abandon;
  int abort_kind;
  int encode_kind;
  int cpl_ring;
  int cpl_status;
  int priority_pair;
  int irq_cause;

  // node class x size x list size of every node that the list engine decodes
  covergroup node_cg;
    cp_class: coverpoint node_class {
      bins rate0 = {NODE_RATE0};
      bins rate1 = {NODE_RATE1};
      bins rep = {NODE_REP};
      bins spc = {NODE_SPC};
      bins type1 = {NODE_TYPE1};
      bins type2 = {NODE_TYPE2};
      bins type3 = {NODE_TYPE3};
      bins type4 = {NODE_TYPE4};
      bins type5 = {NODE_TYPE5};
    }
    cp_size: coverpoint node_size {
      bins n8 = {3};
      bins n16 = {4};
      bins n32 = {5};
    }
    cp_list: coverpoint node_list {
      bins l1 = {0};
      bins l2 = {1};
      bins l4 = {2};
      bins l8 = {3};
    }
    x_class_size_list: cross cp_class, cp_size, cp_list;
  endgroup

  // one sample per aggregation level present in the candidate list of a finished SEARCH job
  covergroup search_cg;
    cp_level: coverpoint search_level {
      bins al1 = {1};
      bins al2 = {2};
      bins al4 = {4};
      bins al8 = {8};
      bins al16 = {16};
    }
    cp_duplicate: coverpoint search_duplicate {
      bins unique_only = {0};
      bins merged = {1};
    }
    cp_sizes: coverpoint search_two_sizes {
      bins one = {0};
      bins two = {1};
    }
    cp_hit: coverpoint search_hit {
      bins none = {0};
      bins hit = {1};
    }
    cp_abandon: coverpoint search_abandon {
      bins off = {0};
      bins on = {1};
    }
    x_search: cross cp_level, cp_duplicate, cp_sizes, cp_hit, cp_abandon;
  endgroup

  // opcode x phase of an aborted job, PhaseCount * opcode + phase
  covergroup abort_cg;
    cp_abort: coverpoint abort_kind {
      bins decode_queued = {PhaseCount * OP_DECODE + PhaseQueued};
      bins decode_held = {PhaseCount * OP_DECODE + PhaseHeld};
      bins decode_staged = {PhaseCount * OP_DECODE + PhaseStaged};
      bins decode_front = {PhaseCount * OP_DECODE + PhaseFront};
      bins decode_decode = {PhaseCount * OP_DECODE + PhaseDecode};
      bins decode_write = {PhaseCount * OP_DECODE + PhaseWrite};
      bins search_queued = {PhaseCount * OP_SEARCH + PhaseQueued};
      bins search_held = {PhaseCount * OP_SEARCH + PhaseHeld};
      bins search_staged = {PhaseCount * OP_SEARCH + PhaseStaged};
      bins search_front = {PhaseCount * OP_SEARCH + PhaseFront};
      bins search_decode = {PhaseCount * OP_SEARCH + PhaseDecode};
      bins search_write = {PhaseCount * OP_SEARCH + PhaseWrite};
      bins encode_queued = {PhaseCount * OP_ENCODE + PhaseQueued};
      bins encode_held = {PhaseCount * OP_ENCODE + PhaseHeld};
      bins encode_construct = {PhaseCount * OP_ENCODE + PhaseConstruct};
      bins encode_write = {PhaseCount * OP_ENCODE + PhaseWrite};
    }
  endgroup

  // rate-matching mode x code, 4 * mode + code with code 0 CRC6 and three parity-check bits,
  // 1 the same with the minimum-weight bit, 2 CRC11 and one segment, 3 CRC11 and two segments.
  // Shortening with the minimum-weight bit is left out because it needs K/E above 7/16 and
  // E - K + 3 above 192 with K at most 25.
  covergroup encode_cg;
    cp_encode: coverpoint encode_kind {
      bins repetition_crc6_pc = {4 * RM_REPETITION + 0};
      bins repetition_crc6_pc_wm = {4 * RM_REPETITION + 1};
      bins repetition_crc11_one = {4 * RM_REPETITION + 2};
      bins repetition_crc11_two = {4 * RM_REPETITION + 3};
      bins puncturing_crc6_pc = {4 * RM_PUNCTURING + 0};
      bins puncturing_crc6_pc_wm = {4 * RM_PUNCTURING + 1};
      bins puncturing_crc11_one = {4 * RM_PUNCTURING + 2};
      bins puncturing_crc11_two = {4 * RM_PUNCTURING + 3};
      bins shortening_crc6_pc = {4 * RM_SHORTENING + 0};
      bins shortening_crc11_one = {4 * RM_SHORTENING + 2};
      bins shortening_crc11_two = {4 * RM_SHORTENING + 3};
    }
  endgroup

  covergroup host_cpl_cg;
    cp_ring: coverpoint cpl_ring {
      bins ring0 = {0};
      bins ring1 = {1};
      bins ring2 = {2};
      bins ring3 = {3};
    }
    cp_status: coverpoint cpl_status {
      bins ok = {STATUS_OK};
      bins bad_desc = {STATUS_BAD_DESC};
      bins desc_fetch = {STATUS_DESC_FETCH};
      bins bus_err = {STATUS_BUS_ERR};
      bins aborted = {STATUS_ABORTED};
    }
  endgroup

  // a job dispatched ahead of an older job of a lower-priority ring for the same engine,
  // 4 * dispatched ring + waiting ring
  covergroup host_priority_cg;
    cp_priority: coverpoint priority_pair {
      bins ring0_over_ring1 = {1};
      bins ring0_over_ring2 = {2};
      bins ring0_over_ring3 = {3};
      bins ring1_over_ring2 = {6};
      bins ring1_over_ring3 = {7};
      bins ring2_over_ring3 = {11};
    }
  endgroup

  // cause of each rising edge of irq from the coalescing registers and the pending count
  covergroup host_irq_cg;
    cp_cause: coverpoint irq_cause {
      bins count_one = {0};
      bins count_many = {1};
      bins timer = {2};
    }
  endgroup

  // starts on each list engine, with the other list engine idle or decoding. Line and branch
  // figures merge the generate copies of the engines, so these bins show that each one ran
  int start_engine;
  bit start_overlap;

  covergroup engine_cg;
    cp_engine: coverpoint start_engine {
      bins engine0 = {0};
      bins engine1 = {1};
    }
    cp_overlap: coverpoint start_overlap {
      bins alone = {0};
      bins beside_other = {1};
    }
  endgroup

  node_cg node_cover = new();
  search_cg search_cover = new();
  abort_cg abort_cover = new();
  encode_cg encode_cover = new();
  host_cpl_cg host_cpl_cover = new();
  host_priority_cg host_priority_cover = new();
  host_irq_cg host_irq_cover = new();
  engine_cg engine_cover = new();

  function automatic logic [31:0] load32(addr_t addr);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) begin
      value[8*i+:8] = mem_read8(addr + addr_t'(i));
    end
    return value;
  endfunction

  function automatic gal_desc_t load_desc(addr_t addr);
    gal_desc_t desc;
    for (int i = 0; i < DescBytes; i++) begin
      desc[8*i+:8] = mem_read8(addr + addr_t'(i));
    end
    return desc;
  endfunction

  function automatic int engine_of(logic [7:0] opcode);
    return (opcode == OP_ENCODE) ? 1 : 0;
  endfunction

  // list engine, at the first LLR beat of each node, because tree_node_start marks only the
  // first node of a decode
  logic [EngineCount-1:0] node_first;
  gal_node_cmd_t [EngineCount-1:0] node_cmd;

  for (genvar e = 0; e < EngineCount; e++) begin : g_node_probe
    assign node_first[e] = gal_tb.u_dut.g_engine[e].u_engine.tree_node_llr_valid &&
        gal_tb.u_dut.g_engine[e].u_engine.tree_node_llr_first;
    assign node_cmd[e] = gal_tb.u_dut.g_engine[e].u_engine.tree_node_cmd;
  end

  always @(posedge clk) begin
    for (int e = 0; e < EngineCount; e++) begin
      if (rst_n && node_first[e]) begin
        node_class = int'(node_cmd[e].node_class);
        node_size = int'(node_cmd[e].level);
        node_list = int'(node_cmd[e].list_log2);
        node_cover.sample();
      end
    end
  end

  // jobs at the two engines, oldest first
  engine_job_t dec_jobs[$];
  engine_job_t enc_jobs[$];
  logic [RingCount-1:0] dec_abort_q;
  logic [RingCount-1:0] enc_abort_q;
  bit [EngineCount-1:0] dec_running;
  int dispatched[int];

  function automatic int dispatch_key(int ring, int slot);
    return ring * 65536 + slot;
  endfunction

  function automatic longint unsigned submit_cycle_of(int ring, int slot);
    int key = dispatch_key(ring, slot);
    if (gal_tb.job_table.exists(key)) begin
      return gal_tb.job_table[key].submit_cycle;
    end
    return cycle;
  endfunction

  // older jobs of lower-priority rings for the same engine that are still waiting
  function automatic void sample_priority(gal_job_t job);
    longint unsigned own = submit_cycle_of(int'(job.ring), int'(job.slot));
    bit [RingCount-1:0] waiting = '0;
    foreach (gal_tb.job_table[key]) begin
      if (gal_tb.job_table[key].ring > int'(job.ring) &&
          gal_tb.job_table[key].submit_cycle < own && !dispatched.exists(key) &&
          engine_of(gal_tb.job_table[key].opcode) == engine_of(job.desc.opcode)) begin
        waiting[gal_tb.job_table[key].ring] = 1'b1;
      end
    end
    for (int ring = 0; ring < RingCount; ring++) begin
      if (waiting[ring]) begin
        priority_pair = 4 * int'(job.ring) + ring;
        host_priority_cover.sample();
      end
    end
  endfunction

  function automatic engine_job_t new_job(gal_job_t job);
    engine_job_t entry;
    entry.job = job;
    entry.submit_cycle = submit_cycle_of(int'(job.ring), int'(job.slot));
    entry.engine_done = 1'b0;
    entry.cons_asked = 1'b0;
    entry.cons_done = 1'b0;
    entry.abort_phase = -1;
    return entry;
  endfunction

  function automatic int decoder_phase(int index);
    if (index > 0) begin
      return PhaseStaged;
    end
    if (dec_running != '0) begin
      return PhaseDecode;
    end
    return dec_jobs[index].engine_done ? PhaseWrite : PhaseFront;
  endfunction

  // the encoder asks for its masks as it starts the payload read, so the read counts as construction
  function automatic int encoder_phase(int index);
    return enc_jobs[index].cons_done ? PhaseWrite : PhaseConstruct;
  endfunction

  // K of the construction request of an ENCODE job, TS 38.212 section 6.3.1.2.1
  function automatic int encode_k(gal_desc_t desc);
    int a = int'(desc.a_len);
    bit two = a >= 1013 || (a >= 360 && int'(desc.e_len) >= 1088);
    if (a <= 19) begin
      return a + 6;
    end
    return (two ? (a + 1) / 2 : a) + 11;
  endfunction

  function automatic void sample_encode(gal_enc_cons_req_t req);
    foreach (enc_jobs[i]) begin
      int a = int'(enc_jobs[i].job.desc.a_len);
      bit two = a >= 1013 || (a >= 360 && int'(enc_jobs[i].job.desc.e_len) >= 1088);
      if (!enc_jobs[i].cons_done && encode_k(enc_jobs[i].job.desc) == int'(req.k)) begin
        int code = (a <= 19) ? int'(req.pc_wm) : (two ? 3 : 2);
        enc_jobs[i].cons_asked = 1'b1;
        encode_kind = 4 * int'(req.mode) + code;
        encode_cover.sample();
        return;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_jobs.delete();
      enc_jobs.delete();
      dec_abort_q <= '0;
      enc_abort_q <= '0;
      dec_running = '0;
    end else begin
      // dispatch
      if (gal_tb.u_dut.host_srch_job_valid && gal_tb.u_dut.srch_host_job_ready) begin
        sample_priority(gal_tb.u_dut.host_srch_job);
        dispatched[dispatch_key(int'(gal_tb.u_dut.host_srch_job.ring),
                                int'(gal_tb.u_dut.host_srch_job.slot))] = 1;
        dec_jobs.push_back(new_job(gal_tb.u_dut.host_srch_job));
      end
      if (gal_tb.u_dut.host_enc_job_valid && gal_tb.u_dut.enc_host_job_ready) begin
        sample_priority(gal_tb.u_dut.host_enc_job);
        dispatched[dispatch_key(int'(gal_tb.u_dut.host_enc_job.ring),
                                int'(gal_tb.u_dut.host_enc_job.slot))] = 1;
        enc_jobs.push_back(new_job(gal_tb.u_dut.host_enc_job));
      end

      // decoder progress
      for (int e = 0; e < EngineCount; e++) begin
        if (gal_tb.u_dut.srch_tree_start_valid[e] && gal_tb.u_dut.tree_srch_start_ready[e]) begin
          start_engine = e;
          start_overlap = 1'b0;
          for (int other = 0; other < EngineCount; other++) begin
            if (other != e && dec_running[other]) start_overlap = 1'b1;
          end
          engine_cover.sample();
          dec_running[e] = 1'b1;
        end
        if (gal_tb.u_dut.crc_srch_verdict_valid[e] && gal_tb.u_dut.srch_crc_verdict_ready[e]) begin
          dec_running[e] = 1'b0;
          if (dec_jobs.size() != 0) begin
            dec_jobs[0].engine_done = 1'b1;
          end
        end
      end

      // encoder progress
      if (gal_tb.u_dut.enc_cons_req_valid && gal_tb.u_dut.cons_enc_req_ready) begin
        sample_encode(gal_tb.u_dut.enc_cons_req);
      end
      if (gal_tb.u_dut.cons_enc_mask_valid && gal_tb.u_dut.enc_cons_mask_ready &&
          gal_tb.u_dut.cons_enc_mask.last) begin
        foreach (enc_jobs[i]) begin
          if (enc_jobs[i].cons_asked && !enc_jobs[i].cons_done) begin
            enc_jobs[i].cons_done = 1'b1;
            break;
          end
        end
      end

      // the phase of each job at the first cycle of its ring's abort
      foreach (dec_jobs[i]) begin
        int ring;
        ring = int'(dec_jobs[i].job.ring);
        if (gal_tb.u_dut.host_srch_abort[ring] && !dec_abort_q[ring] &&
            dec_jobs[i].abort_phase < 0) begin
          dec_jobs[i].abort_phase = decoder_phase(i);
        end
      end
      foreach (enc_jobs[i]) begin
        int ring;
        ring = int'(enc_jobs[i].job.ring);
        if (gal_tb.u_dut.host_enc_abort[ring] && !enc_abort_q[ring] &&
            enc_jobs[i].abort_phase < 0) begin
          enc_jobs[i].abort_phase = encoder_phase(i);
        end
      end
      dec_abort_q <= gal_tb.u_dut.host_srch_abort;
      enc_abort_q <= gal_tb.u_dut.host_enc_abort;

      // done, oldest job of the ring first
      if (gal_tb.u_dut.srch_host_done_valid && gal_tb.u_dut.host_srch_done_ready) begin
        foreach (dec_jobs[i]) begin
          if (dec_jobs[i].job.ring == gal_tb.u_dut.srch_host_done.ring) begin
            if (gal_tb.u_dut.srch_host_done.status == STATUS_ABORTED &&
                dec_jobs[i].abort_phase >= 0) begin
              abort_kind = PhaseCount * int'(dec_jobs[i].job.desc.opcode) +
                  dec_jobs[i].abort_phase;
              abort_cover.sample();
            end
            dec_jobs.delete(i);
            break;
          end
        end
      end
      if (gal_tb.u_dut.enc_host_done_valid && gal_tb.u_dut.host_enc_done_ready) begin
        foreach (enc_jobs[i]) begin
          if (enc_jobs[i].job.ring == gal_tb.u_dut.enc_host_done.ring) begin
            if (gal_tb.u_dut.enc_host_done.status == STATUS_ABORTED &&
                enc_jobs[i].abort_phase >= 0) begin
              abort_kind = PhaseCount * OP_ENCODE + enc_jobs[i].abort_phase;
              abort_cover.sample();
            end
            enc_jobs.delete(i);
            break;
          end
        end
      end
    end
  end

  // SEARCH jobs from their descriptor, candidate list and hit records
  function automatic void sample_search(gal_desc_t desc, gal_cpl_t record);
    int levels[$];
    bit [4:0] present = '0;
    bit [4:0] duplicate = '0;
    bit [4:0] hit = '0;
    for (int c = 0; c < int'(desc.cand_count); c++) begin
      logic [31:0] entry = load32(addr_t'(desc.cand_addr) + addr_t'(4 * c));
      int level = $clog2(int'(entry[15:8]));
      if (level > 4 || (1 << level) != int'(entry[15:8])) begin
        continue;
      end
      present[level] = 1'b1;
      levels.push_back(int'(entry[15:0]));
      for (int d = 0; d < levels.size() - 1; d++) begin
        if (levels[d] == int'(entry[15:0])) begin
          duplicate[level] = 1'b1;
        end
      end
    end
    for (int h = 0; h < int'(record.hit_count); h++) begin
      logic [31:0] word = load32(addr_t'(desc.dst_addr) + addr_t'(HitBytes * h + 8));
      int level = $clog2(int'(word[31:24]));
      if (level <= 4) begin
        hit[level] = 1'b1;
      end
    end
    search_two_sizes = desc.size1 != 0;
    search_abandon = desc.threshold != 0;
    for (int level = 0; level <= 4; level++) begin
      if (present[level]) begin
        search_level = 1 << level;
        search_duplicate = duplicate[level];
        search_hit = hit[level];
        search_cover.sample();
      end
    end
  endfunction

  // completions as the host model collects them
  int cpl_done;

  always @(posedge clk) begin
    if (gal_tb.cpl_seen.size() < cpl_done) begin
      cpl_done = 0;
    end
    while (cpl_done < gal_tb.cpl_seen.size()) begin
      gal_cpl_t record;
      gal_desc_t desc;
      int ring;
      int key;
      record = gal_tb.cpl_seen[cpl_done];
      ring = int'(record.ring);
      desc = load_desc(gal_tb.ring_base[ring] + addr_t'(int'(record.slot) * DescBytes));
      key = dispatch_key(ring, int'(record.slot));
      cpl_ring = ring;
      cpl_status = int'(record.status);
      host_cpl_cover.sample();
      if (record.status == STATUS_ABORTED && !dispatched.exists(key)) begin
        abort_kind = PhaseCount * int'(desc.opcode) + ((record.tag == 0) ? PhaseQueued : PhaseHeld);
        abort_cover.sample();
      end
      if (record.status == STATUS_OK && desc.opcode == OP_SEARCH && desc.tag == record.tag) begin
        sample_search(desc, record);
      end
      dispatched.delete(key);
      cpl_done++;
    end
  end

  // interrupt coalescing
  logic [11:0] lite_addr;
  logic [31:0] lite_data;
  int unsigned coal_count;
  int unsigned coal_timer;
  int unsigned cpl_written;
  int unsigned cpl_head_seen;
  logic irq_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      coal_count = 0;
      coal_timer = 0;
      cpl_written = 0;
      cpl_head_seen = 0;
      irq_q <= 1'b0;
    end else begin
      if (gal_tb.s_axil_awvalid && gal_tb.s_axil_awready) begin
        lite_addr = gal_tb.s_axil_awaddr;
      end
      if (gal_tb.s_axil_wvalid && gal_tb.s_axil_wready) begin
        lite_data = gal_tb.s_axil_wdata;
      end
      if (gal_tb.s_axil_bvalid && gal_tb.s_axil_bready) begin
        case (int'(lite_addr))
          CoalCountOffset: coal_count = lite_data;
          CoalTimerOffset: coal_timer = lite_data;
          CplHeadOffset: cpl_head_seen = lite_data[15:0];
          CplBaseLoOffset: begin
            cpl_written = 0;
            cpl_head_seen = 0;
          end
          default: ;
        endcase
      end
      if (gal_tb.m_axi_awvalid && gal_tb.m_axi_awready &&
          gal_tb.m_axi_awaddr >= gal_tb.cpl_base &&
          gal_tb.m_axi_awaddr < gal_tb.cpl_base + addr_t'(CplBytes << gal_tb.cpl_log2)) begin
        cpl_written += int'(gal_tb.m_axi_awlen) + 1;
      end
      if (gal_tb.irq && !irq_q) begin
        int unsigned size;
        int unsigned pending;
        int unsigned count;
        size = 1 << gal_tb.cpl_log2;
        pending = (cpl_written + size - cpl_head_seen % size) % size;
        count = (coal_count == 0) ? 1 : coal_count;
        if (pending < count && coal_timer != 0) begin
          irq_cause = 2;
        end else begin
          irq_cause = (count > 1) ? 1 : 0;
        end
        host_irq_cover.sample();
      end
      irq_q <= gal_tb.irq;
    end
  end

endmodule
