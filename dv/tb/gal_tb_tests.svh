  // common start
  task automatic start(bit random_bus);
    if (random_bus) begin
      bus_random();
    end else begin
      bus_ideal();
    end
    err_clear();
    reset_dut(8);
    wait_cycles(4);
    service_on = 1'b0;
    service_irq = 1'b1;
    tag_next = $urandom;
  endtask

  task automatic start_service(bit use_irq);
    service_irq = use_irq;
    service_on = 1'b1;
  endtask

  // register access
  localparam int RegRo = 0;
  localparam int RegRw = 1;
  localparam int RegSpecial = 2;

  typedef struct {
    logic [11:0] offset;
    logic [31:0] reset;
    logic [31:0] rw_mask;
    int kind;
  } reg_info_t;

  function automatic void reg_table(ref reg_info_t regs[$]);
    regs.delete();
    regs.push_back('{OffsetId, IdValue, 32'h0, RegRo});
    regs.push_back('{OffsetBuild, {12'h0, 4'(EngineCount), 12'h48A, 4'(DecLogNMax)}, 32'h0, RegRo});
    regs.push_back('{OffsetCtrl, 32'h0, 32'h1, RegRw});
    regs.push_back('{OffsetIrqEnable, 32'h0, 32'h3, RegRw});
    regs.push_back('{OffsetCoalCount, 32'h1, 32'hFFFF, RegRw});
    regs.push_back('{OffsetCoalTimer, 32'h0, 32'hFFFF_FFFF, RegRw});
    regs.push_back('{OffsetCplBaseLo, 32'h0, 32'hFFFF_FFF0, RegRw});
    regs.push_back('{OffsetCplBaseHi, 32'h0, 32'hFF, RegRw});
    regs.push_back('{OffsetCplSize, 32'h1, 32'hF, RegSpecial});
    regs.push_back('{OffsetCplHead, 32'h0, 32'h1, RegRw});
    regs.push_back('{OffsetCplTail, 32'h0, 32'h0, RegRo});
    regs.push_back('{OffsetJobsDone, 32'h0, 32'h0, RegRo});
    regs.push_back('{OffsetIrqStatus, 32'h0, 32'h0, RegSpecial});
    for (int r = 0; r < RingCount; r++) begin
      regs.push_back('{ring_reg(r, OffsetRingBaseLo), 32'h0, 32'hFFFF_FFC0, RegRw});
      regs.push_back('{ring_reg(r, OffsetRingBaseHi), 32'h0, 32'hFF, RegRw});
      regs.push_back('{ring_reg(r, OffsetRingSize), 32'h1, 32'hF, RegSpecial});
      regs.push_back('{ring_reg(r, OffsetRingHead), 32'h0, 32'h0, RegRo});
      regs.push_back('{ring_reg(r, OffsetRingTail), 32'h0, 32'h1, RegRw});
      regs.push_back('{ring_reg(r, OffsetRingCtrl), 32'h0, 32'h3, RegSpecial});
      regs.push_back('{ring_reg(r, OffsetRingStatus), 32'h0, 32'h0, RegRo});
    end
  endfunction

  task automatic check_reset_values();
    reg_info_t regs[$];
    logic [31:0] value;
    reg_table(regs);
    foreach (regs[i]) begin
      reg_read(regs[i].offset, value);
      expect_equal($sformatf("reset value of 0x%03h", regs[i].offset), value, regs[i].reset);
    end
    reg_read(OffsetStatus, value);
    expect_equal("STATUS after reset (IDLE only)", value, 32'h8);
  endtask

  task automatic test_reg_access();
    reg_info_t regs[$];
    logic [31:0] value;
    logic [31:0] prior;
    logic [31:0] data;
    logic [3:0] strb;
    logic [1:0] resp;
    logic [11:0] unmapped[$];

    start(1'b1);
    check_reset_values();
    reg_table(regs);

    // full-word writes
    foreach (regs[i]) begin
      if (regs[i].kind != RegRw) continue;
      reg_read(regs[i].offset, prior);
      data = $urandom;
      if (regs[i].offset == OffsetCoalTimer || regs[i].offset == OffsetCoalCount) begin
        data = data | 32'h8000;
      end
      reg_write(regs[i].offset, data);
      reg_read(regs[i].offset, value);
      expect_equal($sformatf("0x%03h after writing 0x%08h", regs[i].offset, data), value,
                   (prior & ~regs[i].rw_mask) | (data & regs[i].rw_mask));
    end

    // byte lanes
    for (int round = 0; round < 40; round++) begin
      int pick = $urandom % regs.size();
      logic [31:0] lanes;
      if (regs[pick].kind != RegRw) continue;
      reg_read(regs[pick].offset, prior);
      data = $urandom;
      strb = 4'($urandom);
      lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      lite_write(regs[pick].offset, data, strb, resp);
      expect_equal($sformatf("write response of 0x%03h", regs[pick].offset), resp,
                   AXI_RESP_OKAY);
      reg_read(regs[pick].offset, value);
      expect_equal($sformatf("0x%03h after strobe %b write of 0x%08h", regs[pick].offset, strb,
                             data), value,
                   (prior & ~(regs[pick].rw_mask & lanes)) | (data & regs[pick].rw_mask & lanes));
    end

    // indices keep only the ring size bits
    reg_write(ring_reg(2, OffsetRingSize), 32'd5);
    reg_write(ring_reg(2, OffsetRingTail), 32'hFFFF_FFFF);
    reg_read(ring_reg(2, OffsetRingTail), value);
    expect_equal("RING_TAIL(2) with RING_SIZE 5", value, 32'h1F);
    reg_write(OffsetCplSize, 32'd3);
    reg_write(OffsetCplHead, 32'hFFFF_FFFF);
    reg_read(OffsetCplHead, value);
    expect_equal("CPL_HEAD with CPL_SIZE 3", value, 32'h7);

    // size writes reset the indices
    reg_write(OffsetCplSize, 32'd4);
    reg_read(OffsetCplHead, value);
    expect_equal("CPL_HEAD after a CPL_SIZE write", value, 32'h0);
    reg_write(ring_reg(2, OffsetRingSize), 32'd6);
    reg_read(ring_reg(2, OffsetRingTail), value);
    expect_equal("RING_TAIL(2) after a RING_SIZE write", value, 32'h0);

    // out-of-range sizes
    for (int log_size = 0; log_size < 16; log_size += 13) begin
      reg_read(OffsetCplSize, prior);
      lite_write(OffsetCplSize, 32'(log_size), 4'hF, resp);
      expect_equal($sformatf("CPL_SIZE write of %0d answers SLVERR", log_size), resp,
                   AXI_RESP_SLVERR);
      reg_read(OffsetCplSize, value);
      expect_equal($sformatf("CPL_SIZE after a write of %0d", log_size), value, prior);
      reg_read(ring_reg(1, OffsetRingSize), prior);
      lite_write(ring_reg(1, OffsetRingSize), 32'(log_size), 4'hF, resp);
      expect_equal($sformatf("RING_SIZE(1) write of %0d answers SLVERR", log_size), resp,
                   AXI_RESP_SLVERR);
      reg_read(ring_reg(1, OffsetRingSize), value);
      expect_equal($sformatf("RING_SIZE(1) after a write of %0d", log_size), value, prior);
    end
    lite_write(OffsetCplSize, 32'd13, 4'hF, resp);
    expect_equal("CPL_SIZE write of 13 answers SLVERR", resp, AXI_RESP_SLVERR);

    // ring base and size are locked while the ring is enabled
    reg_write(ring_reg(3, OffsetRingSize), 32'h1);
    reg_write(ring_reg(3, OffsetRingBaseLo), 32'h0000_1000);
    reg_write(ring_reg(3, OffsetRingCtrl), 32'h1);
    lite_write(ring_reg(3, OffsetRingBaseLo), 32'h0000_2000, 4'hF, resp);
    expect_equal("RING_BASE_LO(3) write while enabled answers SLVERR", resp, AXI_RESP_SLVERR);
    lite_write(ring_reg(3, OffsetRingSize), 32'h3, 4'hF, resp);
    expect_equal("RING_SIZE(3) write while enabled answers SLVERR", resp, AXI_RESP_SLVERR);
    reg_read(ring_reg(3, OffsetRingBaseLo), value);
    expect_equal("RING_BASE_LO(3) unchanged", value, 32'h0000_1000);
    reg_write(ring_reg(3, OffsetRingCtrl), 32'h0);

    // read-only registers
    foreach (regs[i]) begin
      if (regs[i].kind != RegRo) continue;
      reg_read(regs[i].offset, prior);
      lite_write(regs[i].offset, $urandom, 4'hF, resp);
      expect_equal($sformatf("write to read-only 0x%03h answers OKAY", regs[i].offset), resp,
                   AXI_RESP_OKAY);
      reg_read(regs[i].offset, value);
      expect_equal($sformatf("read-only 0x%03h unchanged", regs[i].offset), value, prior);
    end
    reg_read(OffsetStatus, prior);
    lite_write(OffsetStatus, 32'hFFFF_FFFE, 4'hF, resp);
    reg_read(OffsetStatus, value);
    expect_equal("STATUS unchanged by writes of 0 to FATAL", value, prior);

    // unmapped offsets
    for (logic [11:0] offset = 12'h038; offset < 12'h100; offset += 12'h4) unmapped.push_back(offset);
    for (int r = 0; r < RingCount; r++) unmapped.push_back(ring_reg(r, 12'h11C));
    for (int i = 0; i < 24; i++) unmapped.push_back(12'h180 + 12'(($urandom % 928) * 4));
    unmapped.push_back(12'hFFC);
    for (int i = 0; i < 8; i++) unmapped.push_back(12'(($urandom % 32'h17C) | (1 + $urandom % 3)));
    reg_read(OffsetCtrl, prior);
    foreach (unmapped[i]) begin
      lite_read(unmapped[i], value, resp);
      expect_equal($sformatf("read of unmapped 0x%03h answers SLVERR", unmapped[i]), resp,
                   AXI_RESP_SLVERR);
      expect_equal($sformatf("read of unmapped 0x%03h returns 0", unmapped[i]), value, 0);
      lite_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, resp);
      expect_equal($sformatf("write of unmapped 0x%03h answers SLVERR", unmapped[i]), resp,
                   AXI_RESP_SLVERR);
    end
    lite_write(12'h009, 32'hFFFF_FFFF, 4'hF, resp);
    reg_read(OffsetCtrl, value);
    expect_equal("CTRL unchanged by a misaligned write", value, prior);

    // every value back to reset
    reset_dut(3);
    wait_cycles(4);
    check_reset_values();
  endtask

  // an access in the first cycle after reset ends
  task automatic test_reset_first_access();
    logic [31:0] value;
    logic [1:0] resp;
    int ready_edge = -1;
    start(1'b1);
    for (int round = 0; round < 4; round++) begin
      @(negedge clk);
      rst_n = 1'b0;
      lite_idle();
      repeat (3 + round) @(negedge clk);
      fork
        begin
          // ready edges counted from the release of rst_n
          for (int edge_count = 1; edge_count <= 6; edge_count++) begin
            @(negedge clk);
            if (ready_edge < 0 && (s_axil_awready || s_axil_arready || s_axil_wready)) begin
              ready_edge = edge_count;
            end
          end
        end
        begin
          rst_n = 1'b1;
          lite_busy = 1'b1;
          if (round % 2 == 0) begin
            lite_read_raw(OffsetId, 0, value, resp);
            expect_equal("ID read in the first cycle after reset", value, IdValue);
            expect_equal("ID read response", resp, AXI_RESP_OKAY);
          end else begin
            lite_write_raw(OffsetCoalTimer, 32'h1234_5678, 4'hF, 0, resp);
            expect_equal("write response in the first cycle after reset", resp, AXI_RESP_OKAY);
          end
          lite_busy = 1'b0;
        end
      join
      if (round % 2 == 1) begin
        reg_read(OffsetCoalTimer, value);
        expect_equal("COAL_TIMER written in the first cycle after reset", value, 32'h1234_5678);
      end
      expect_true($sformatf("axi-lite ready first seen at edge %0d after release", ready_edge),
                  ready_edge >= 3);
      ready_edge = -1;
    end
    host_setup(3, 4, 1'b1);
    start_service(1'b1);
    for (int i = 0; i < 6; i++) begin
      job_t job;
      host_submit(i % RingCount, desc_bad(i), STATUS_BAD_DESC, ExpectAny, 0, JobPlain, 0, 1'b1,
                  job);
    end
    host_drain(20000);
  endtask

  // malformed descriptors
  typedef struct {
    string name;
    gal_desc_t desc;
  } bad_case_t;

  function automatic gal_desc_t good_decode();
    return desc_decode(40, 432, 3, 2, 64'h0000_0000_BEEF_1234, alloc(448, 16), alloc(32, 32));
  endfunction

  function automatic gal_desc_t good_search();
    return desc_search(40, 0, 3, 1, 64'h1234, alloc(128 * 16, 128), 16, alloc(64, 16), 4,
                       alloc(128, 32));
  endfunction

  function automatic gal_desc_t good_encode();
    return desc_encode(100, 400, alloc(256, 16), alloc(64, 16));
  endfunction

  function automatic void bad_table(ref bad_case_t cases[$]);
    gal_desc_t d;
    cases.delete();

    // opcode and reserved bytes
    d = good_decode(); d.opcode = 8'h00; cases.push_back('{"opcode_0", d});
    d = good_decode(); d.opcode = 8'h04; cases.push_back('{"opcode_4", d});
    d = good_decode(); d.opcode = 8'hFF; cases.push_back('{"opcode_ff", d});
    d = good_decode(); d.reserved_3 = 8'h80; cases.push_back('{"reserved_3", d});
    d = good_decode(); d.reserved_42 = 16'h0100; cases.push_back('{"reserved_42", d});
    d = good_decode(); d.reserved_56 = 64'h8000_0000_0000_0000; cases.push_back('{"reserved_63", d});
    d = good_decode(); d.reserved_56 = 64'h1; cases.push_back('{"reserved_56", d});
    d = good_encode(); d.reserved_56[31:24] = 8'h10; cases.push_back('{"encode_reserved_59", d});

    // decode fields
    d = good_decode(); d.list_log2 = 8'd4; cases.push_back('{"decode_list_log2_4", d});
    d = good_decode(); d.list_log2 = 8'h80; cases.push_back('{"decode_list_log2_128", d});
    d = good_decode(); d.rnti_count = 8'd0; cases.push_back('{"decode_rnti_count_0", d});
    d = good_decode(); d.rnti_count = 8'd5; d.rnti = '1; cases.push_back('{"decode_rnti_count_5", d});
    d = good_decode(); d.rnti[2] = 16'h0001; cases.push_back('{"decode_rnti_unused", d});
    d = good_decode(); d.rnti_count = 1; cases.push_back('{"decode_rnti1_unused", d});
    d = good_decode(); d.a_len = 16'd0; d.e_len = 16'd432; cases.push_back('{"decode_a_0", d});
    d = good_decode(); d.a_len = 16'd141; d.e_len = 16'd432; cases.push_back('{"decode_a_141", d});
    d = good_decode(); d.a_len = 16'h8028; cases.push_back('{"decode_a_high_bit", d});
    d = good_decode(); d.a_len = 16'd40; d.e_len = 16'd63; cases.push_back('{"decode_e_below_k", d});
    d = good_decode(); d.a_len = 16'd140; d.e_len = 16'd163; cases.push_back('{"decode_e_163_a_140", d});
    d = good_decode(); d.e_len = 16'd8193; cases.push_back('{"decode_e_8193", d});
    d = good_decode(); d.e_len = 16'hFFFF; cases.push_back('{"decode_e_ffff", d});
    d = good_decode(); d.e_len = 16'd0; cases.push_back('{"decode_e_0", d});
    d = good_decode(); d.cand_addr = 64'h100; cases.push_back('{"decode_cand_addr", d});
    d = good_decode(); d.size1 = 16'd40; cases.push_back('{"decode_size1", d});
    d = good_decode(); d.cce_count = 16'd1; cases.push_back('{"decode_cce_count", d});
    d = good_decode(); d.cand_count = 16'd1; cases.push_back('{"decode_cand_count", d});
    d = good_decode(); d.src_addr[3:0] = 4'h8; cases.push_back('{"decode_src_align", d});
    d = good_decode(); d.dst_addr[4:0] = 5'h10; cases.push_back('{"decode_dst_align", d});
    d = good_decode(); d.src_addr[40] = 1'b1; cases.push_back('{"decode_src_bit40", d});
    d = good_decode(); d.dst_addr[63] = 1'b1; cases.push_back('{"decode_dst_bit63", d});

    // search fields
    d = good_search(); d.list_log2 = 8'd4; cases.push_back('{"search_list_log2_4", d});
    d = good_search(); d.rnti_count = 8'd0; cases.push_back('{"search_rnti_count_0", d});
    d = good_search(); d.rnti_count = 8'd5; cases.push_back('{"search_rnti_count_5", d});
    d = good_search(); d.rnti[3] = 16'h8000; cases.push_back('{"search_rnti_unused", d});
    d = good_search(); d.a_len = 16'd0; cases.push_back('{"search_a_0", d});
    d = good_search(); d.a_len = 16'd141; cases.push_back('{"search_a_141", d});
    d = good_search(); d.size1 = 16'd141; cases.push_back('{"search_size1_141", d});
    d = good_search(); d.e_len = 16'd432; cases.push_back('{"search_e_len", d});
    d = good_search(); d.cce_count = 16'd0; cases.push_back('{"search_cce_count_0", d});
    d = good_search(); d.cce_count = 16'd257; cases.push_back('{"search_cce_count_257", d});
    d = good_search(); d.cand_count = 16'd0; cases.push_back('{"search_cand_count_0", d});
    d = good_search(); d.cand_count = 16'd65; cases.push_back('{"search_cand_count_65", d});
    d = good_search(); d.src_addr[6:0] = 7'h40; cases.push_back('{"search_src_align", d});
    d = good_search(); d.cand_addr[3:0] = 4'h4; cases.push_back('{"search_cand_align", d});
    d = good_search(); d.dst_addr[4:0] = 5'h08; cases.push_back('{"search_dst_align", d});
    d = good_search(); d.cand_addr[47] = 1'b1; cases.push_back('{"search_cand_bit47", d});

    // encode fields
    d = good_encode(); d.list_log2 = 8'd1; cases.push_back('{"encode_list_log2", d});
    d = good_encode(); d.rnti_count = 8'd1; cases.push_back('{"encode_rnti_count", d});
    d = good_encode(); d.rnti[0] = 16'h1; cases.push_back('{"encode_rnti", d});
    d = good_encode(); d.a_len = 16'd11; cases.push_back('{"encode_a_11", d});
    d = good_encode(); d.a_len = 16'd1707; d.e_len = 16'd4000; cases.push_back('{"encode_a_1707", d});
    d = good_encode(); d.a_len = 16'd200; d.e_len = 16'd100; cases.push_back('{"encode_a200_e100", d});
    d = good_encode(); d.a_len = 16'd19; d.e_len = 16'd26; cases.push_back('{"encode_a19_e26", d});
    d = good_encode(); d.a_len = 16'd12; d.e_len = 16'd20; cases.push_back('{"encode_a12_e20", d});
    d = good_encode(); d.a_len = 16'd20; d.e_len = 16'd30; cases.push_back('{"encode_a20_e30", d});
    d = good_encode(); d.a_len = 16'd100; d.e_len = 16'd8193; cases.push_back('{"encode_e_8193_one_segment", d});
    d = good_encode(); d.a_len = 16'd1706; d.e_len = 16'd16386; cases.push_back('{"encode_e_16386", d});
    d = good_encode(); d.a_len = 16'd1706; d.e_len = 16'd1727; cases.push_back('{"encode_a1706_e1727", d});
    d = good_encode(); d.a_len = 16'd1013; d.e_len = 16'd1035; cases.push_back('{"encode_a1013_e1035", d});
    d = good_encode(); d.e_len = 16'd0; cases.push_back('{"encode_e_0", d});
    d = good_encode(); d.threshold = 32'h10; cases.push_back('{"encode_threshold", d});
    d = good_encode(); d.cand_addr = 64'h40; cases.push_back('{"encode_cand_addr", d});
    d = good_encode(); d.size1 = 16'd1; cases.push_back('{"encode_size1", d});
    d = good_encode(); d.cce_count = 16'd1; cases.push_back('{"encode_cce_count", d});
    d = good_encode(); d.cand_count = 16'd1; cases.push_back('{"encode_cand_count", d});
    d = good_encode(); d.src_addr[3:0] = 4'h1; cases.push_back('{"encode_src_align", d});
    d = good_encode(); d.dst_addr[3:0] = 4'h8; cases.push_back('{"encode_dst_align", d});
    d = good_encode(); d.src_addr[39:0] = 40'h0; d.src_addr[41] = 1'b1; cases.push_back('{"encode_src_bit41", d});
  endfunction

  task automatic test_bad_desc();
    bad_case_t cases[$];
    int unsigned errors_before;
    int unsigned failed = 0;
    start(1'b1);
    host_setup(2, 3, 1'b1);
    start_service(1'b1);
    bad_table(cases);
    foreach (cases[i]) begin
      job_t job;
      errors_before = error_count;
      host_submit(i % RingCount, cases[i].desc, STATUS_BAD_DESC, ExpectAny, 0, JobPlain, 0, 1'b1,
                  job);
      host_drain(20000);
      if (error_count == errors_before) begin
        $display("TEST bad_desc.%s PASS", cases[i].name);
      end else begin
        $display("TEST bad_desc.%s FAIL", cases[i].name);
        failed++;
      end
    end
    note($sformatf("%0d of %0d malformed descriptor cases failed", failed, cases.size()));
    expect_idle(2000);
  endtask

  // descriptor read errors
  task automatic test_desc_fetch_error();
    start(1'b1);
    host_setup(3, 4, 1'b1);
    start_service(1'b1);
    for (int i = 0; i < 12; i++) begin
      job_t job;
      int ring = i % RingCount;
      bit broken = (i % 3 != 2);
      addr_t slot_addr = ring_base[ring] + addr_t'(ring_tail[ring] * DescBytes);
      err_clear();
      if (broken) begin
        // one beat of the four is enough
        err_add_range(slot_addr + addr_t'(16 * (i % 4)), 16, 1'b0,
                      (i % 2 != 0) ? AXI_RESP_DECERR : AXI_RESP_SLVERR);
      end
      host_submit(ring, desc_bad(i), broken ? STATUS_DESC_FETCH : STATUS_BAD_DESC, ExpectAny, 0,
                  JobPlain, 0, 1'b1, job);
      host_drain(20000);
    end

    // the next read burst fails, counted instead of placed
    for (int i = 0; i < 2; i++) begin
      job_t job;
      err_clear();
      err_count_resp = (i == 0) ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
      err_read_after = 0;
      host_submit(i + 1, desc_bad(i), STATUS_DESC_FETCH, ExpectAny, 0, JobPlain, 0, 1'b1, job);
      host_drain(20000);
      expect_equal("counted read error used once", err_read_after, -1);
    end
    err_clear();
    expect_idle(2000);
  endtask

  // rings, indices, phase and JOBS_DONE
  task automatic test_ring_basic();
    logic [31:0] value;
    int total = 0;
    start(1'b1);
    host_setup(2, 2, 1'b1);
    start_service(1'b1);
    for (int round = 0; round < 5; round++) begin
      for (int r = 0; r < RingCount; r++) begin
        for (int j = 0; j < 2; j++) begin
          job_t job;
          host_submit(r, desc_bad(round + j + r), STATUS_BAD_DESC, ExpectAny, 0, JobPlain, 0,
                      1'b0, job);
          total++;
        end
      end
      for (int r = RingCount - 1; r >= 0; r--) begin
        ring_publish(r);
      end
      host_drain(50000);
    end
    for (int r = 0; r < RingCount; r++) begin
      reg_read(ring_reg(r, OffsetRingHead), value);
      expect_equal($sformatf("RING_HEAD(%0d)", r), value, 32'(ring_tail[r]));
    end
    reg_read(OffsetJobsDone, value);
    expect_equal("JOBS_DONE", value, 32'(total));
    expect_equal("completions seen", cpl_seen.size(), total);
    reg_read(OffsetCplTail, value);
    expect_equal("CPL_TAIL", value, 32'(total % 4));
    expect_idle(2000);
  endtask

  // completion ring full
  task automatic test_cpl_full();
    logic [31:0] value;
    gal_cpl_t record;
    start(1'b1);
    host_setup(3, 2, 1'b1);
    for (int i = 0; i < 10; i++) begin
      job_t job;
      host_submit(i % 2, desc_bad(i), STATUS_BAD_DESC, ExpectAny, 0, JobPlain, 0, 1'b1, job);
    end
    wait_cycles(3000);
    reg_read(OffsetCplTail, value);
    expect_equal("CPL_TAIL stops one short of the head", value, 32'd3);
    reg_read(OffsetJobsDone, value);
    expect_equal("JOBS_DONE while full", value, 32'd3);
    record = cpl_load(cpl_base + addr_t'(3 * CplBytes));
    expect_equal("free entry not written while full", record, '0);
    reg_read(OffsetStatus, value);
    expect_true("STATUS.IDLE is 0 while completions wait", !value[StatusIdle]);
    start_service(1'b0);
    host_drain(50000);
    reg_read(OffsetJobsDone, value);
    expect_equal("JOBS_DONE after draining", value, 32'd10);
    expect_idle(2000);
  endtask

  // completion write error
  task automatic test_cpl_fatal();
    logic [31:0] value;
    addr_t bad_entry;
    start(1'b1);
    host_setup(3, 3, 1'b1);
    bad_entry = cpl_base + addr_t'(2 * CplBytes);
    err_add_range(bad_entry, CplBytes, 1'b1, AXI_RESP_SLVERR);
    start_service(1'b1);
    for (int i = 0; i < 8; i++) begin
      job_t job;
      host_submit(i % 3, desc_bad(i), STATUS_BAD_DESC, ExpectAny, 0, JobPlain, 0, 1'b1, job);
    end
    wait_cycles(3000);
    expect_true("irq raised by the failed completion write", irq);
    expect_true("host model saw IRQ_STATUS.FATAL", fatal_seen);
    reg_read(OffsetStatus, value);
    expect_true("STATUS.FATAL set", value[StatusFatal]);
    reg_read(OffsetIrqStatus, value);
    expect_true("IRQ_STATUS.FATAL set", value[1]);
    reg_read(OffsetCplTail, value);
    expect_equal("CPL_TAIL stops at the failed entry", value, 32'd2);
    expect_equal("completions taken prior the failure", jobs_completed, 2);

    // no dispatch while FATAL is set
    if (load_decode_cases("decode_clean.txt") > 0) begin
      job_t job;
      byte llr[EMax];
      demap(dec_cases[0].code, dec_cases[0].e, LlrClean, 0.0, 10.0, llr);
      submit_decode_llr(0, dec_cases[0], 3, llr, llr_buffer(llr, dec_cases[0].e, 1'b0),
                        STATUS_OK, ExpectAny, job);
      wait_cycles(2000);
      reg_read(OffsetStatus, value);
      expect_true("no decode dispatched while STATUS.FATAL is set", !value[StatusDecBusy]);
      reg_read(ring_reg(0, OffsetRingStatus), value);
      expect_true("ring 0 holds the decode job while STATUS.FATAL is set", value[0]);
    end

    // clear with the strobe off does nothing
    begin
      logic [1:0] resp;
      lite_write(OffsetStatus, 32'h1, 4'hE, resp);
      wait_cycles(200);
      reg_read(OffsetStatus, value);
      expect_true("STATUS.FATAL kept by a write with byte lane 0 off", value[StatusFatal]);
    end

    err_clear();
    reg_write(OffsetStatus, 32'h1);
    reg_write(OffsetIrqStatus, 32'h2);
    fatal_seen = 1'b0;
    wait_cycles(20);
    reg_read(OffsetStatus, value);
    expect_true("STATUS.FATAL cleared", !value[StatusFatal]);
    host_drain(50000);
    reg_read(OffsetJobsDone, value);
    expect_equal("JOBS_DONE counts each record once", value, 32'd9);
    expect_equal("completions", jobs_completed, 9);
    reg_read(OffsetIrqStatus, value);
    expect_true("IRQ_STATUS.FATAL cleared", !value[1]);
    expect_idle(2000);
  endtask

  // interrupt coalescing by count
  task automatic test_coal_count();
    logic [31:0] value;
    logic [1:0] resp;
    start(1'b1);
    host_setup(3, 4, 1'b1);
    reg_write(OffsetCoalCount, 32'd4);
    for (int i = 0; i < 3; i++) begin
      job_t job;
      host_submit(0, desc_bad(i), STATUS_BAD_DESC, ExpectAny, 0, JobPlain, 0, 1'b1, job);
    end
    wait_cycles(2000);
    reg_read(OffsetCplTail, value);
    expect_equal("three completions written", value, 32'd3);
    expect_true("no irq below the count", !irq);
    reg_read(OffsetIrqStatus, value);
    expect_equal("IRQ_STATUS below the count", value, 32'h0);
    begin
      job_t job;
      host_submit(1, desc_bad(7), STATUS_BAD_DESC, ExpectAny, 0, JobPlain, 0, 1'b1, job);
    end
    wait_cycles(1000);
    expect_true("irq at the count", irq);
    reg_read(OffsetIrqStatus, value);
    expect_equal("IRQ_STATUS.CPL at the count", value, 32'h1);

    // the condition still holds, so a clear does not stick
    reg_write(OffsetIrqStatus, 32'h1);
    reg_read(OffsetIrqStatus, value);
    expect_equal("IRQ_STATUS.CPL set again while the count holds", value, 32'h1);

    // head write drops the pending count
    service_ack = 1'b1;
    host_collect();
    wait_cycles(4);
    expect_true("irq low after head write and clear", !irq);
    reg_read(OffsetIrqStatus, value);
    expect_equal("IRQ_STATUS after the handler", value, 32'h0);

    // strobe off leaves the bit
    reg_write(OffsetCoalCount, 32'd0);
    begin
      job_t job;
      host_submit(2, desc_bad(2), STATUS_BAD_DESC, ExpectAny, 0, JobPlain, 0, 1'b1, job);
    end
    wait_cycles(1000);
    expect_true("COAL_COUNT 0 acts as 1", irq);
    service_ack = 1'b0;
    host_collect();
    reg_write(OffsetCplHead, 32'(cpl_head));
    lite_write(OffsetIrqStatus, 32'h1, 4'hE, resp);
    wait_cycles(4);
    expect_true("IRQ_STATUS.CPL kept when byte lane 0 is off", irq);
    lite_write(OffsetIrqStatus, 32'h1, 4'h1, resp);
    wait_cycles(4);
    expect_true("IRQ_STATUS.CPL cleared with byte lane 0 on", !irq);
    service_ack = 1'b1;

    // irq follows IRQ_ENABLE
    reg_write(OffsetIrqEnable, 32'h0);
    begin
      job_t job;
      host_submit(3, desc_bad(5), STATUS_BAD_DESC, ExpectAny, 0, JobPlain, 0, 1'b1, job);
    end
    wait_cycles(1000);
    reg_read(OffsetIrqStatus, value);
    expect_equal("IRQ_STATUS.CPL with the interrupt disabled", value, 32'h1);
    expect_true("irq masked by IRQ_ENABLE", !irq);
    reg_write(OffsetIrqEnable, 32'h1);
    wait_cycles(3);
    expect_true("irq after enabling", irq);
    host_collect();
    host_drain(1000);
  endtask

  // interrupt coalescing by timer
  task automatic test_coal_timer();
    logic [31:0] value;
    int unsigned timer = 400;
    start(1'b1);
    host_setup(3, 4, 1'b1);
    reg_write(OffsetCoalCount, 32'd100);
    reg_write(OffsetCoalTimer, 32'(timer));
    for (int round = 0; round < 3; round++) begin
      job_t job;
      longint unsigned b_cycle = 0;
      longint unsigned irq_cycle = 0;
      addr_t entry = cpl_base + addr_t'(cpl_head * CplBytes);
      host_submit(round, desc_bad(round), STATUS_BAD_DESC, ExpectAny, 0, JobPlain, 0, 1'b1, job);
      while (b_cycle == 0 || irq_cycle == 0) begin
        @(negedge clk);
        if (b_cycle == 0) begin
          foreach (write_log[i]) begin
            if (write_log[i].lo == entry && write_log[i].b_cycle != 0) b_cycle = write_log[i].b_cycle;
          end
        end
        if (irq && irq_cycle == 0) irq_cycle = cycle;
        if (cycle > job.submit_cycle + 20000) break;
      end
      note($sformatf("timer %0d: completion response at %0d, irq at %0d", timer, b_cycle,
                     irq_cycle));
      // tail moves the cycle after the response, the timer counts from there and irq lags by two
      expect_true($sformatf("irq %0d cycles after the completion response, timer %0d",
                            irq_cycle - b_cycle, timer),
                  b_cycle != 0 && irq_cycle >= b_cycle + timer &&
                  irq_cycle <= b_cycle + timer + 6);
      host_collect();
      wait_cycles(4);
      expect_true("irq low after the handler", !irq);
    end
    host_drain(1000);
  endtask

  // abort of a ring with queued jobs
  task automatic test_abort_queued();
    logic [31:0] value;
    job_t jobs[$];
    start(1'b1);
    host_setup(3, 4, 1'b0);
    start_service(1'b1);
    for (int i = 0; i < 5; i++) begin
      job_t job;
      host_submit(2, good_decode(), STATUS_ABORTED, ExpectAny, 0, JobPlain, 0, 1'b0, job);
      jobs.push_back(job);
    end
    ring_publish(2);
    do begin
      reg_read(ring_reg(2, OffsetRingHead), value);
    end while (value != 1);
    wait_cycles(50);
    reg_read(ring_reg(2, OffsetRingStatus), value);
    expect_equal("RING_STATUS(2) holding a job with RUN off", value, 32'h1);

    // unread descriptors complete with tag 0
    for (int i = 1; i < 5; i++) begin
      job_table[job_key(2, jobs[i].slot)].tag = 0;
    end
    reg_write(ring_reg(2, OffsetRingCtrl), 32'h3);
    reg_read(ring_reg(2, OffsetRingCtrl), value);
    expect_true("ABORT reads 1 during the abort", value[1] || jobs_completed == 5);
    host_drain(20000);
    foreach (cpl_seen[i]) begin
      expect_equal($sformatf("slot of aborted completion %0d (ring order)", i), cpl_seen[i].slot,
                   i);
      if (i > 0) begin
        expect_equal("cycles of a job aborted prior its read", cpl_seen[i].cycles, 0);
      end
    end
    wait_cycles(20);
    reg_read(ring_reg(2, OffsetRingCtrl), value);
    expect_equal("RING_CTRL(2) after the abort", value, 32'h1);
    reg_read(ring_reg(2, OffsetRingHead), value);
    expect_equal("RING_HEAD(2) advanced over the aborted jobs", value, 32'd5);

    // the ring serves again
    for (int i = 0; i < 3; i++) begin
      job_t job;
      host_submit(2, desc_bad(i), STATUS_BAD_DESC, ExpectAny, 0, JobPlain, 0, 1'b1, job);
    end
    host_drain(20000);
    expect_idle(2000);
  endtask

  // reset in mid-traffic
  task automatic test_reset_traffic();
    addr_t old_lo[$];
    addr_t old_hi[$];
    longint unsigned reset_at[$];
    logic [31:0] value;
    start(1'b1);
    void'(load_decode_cases("decode_clean.txt"));
    for (int round = 0; round < 3; round++) begin
      old_lo.push_back(alloc_next);
      host_setup(3, 4, 1'b1);
      start_service(1'b1);
      for (int i = 0; i < 16; i++) begin
        job_t job;
        if (i % 4 == 1) begin
          byte llr[EMax];
          dec_case_t item = dec_cases[(4 * round + i / 4) % dec_cases.size()];
          demap(item.code, item.e, LlrClean, 0.0, 10.0, llr);
          submit_decode_llr(i % RingCount, item, 3, llr, llr_buffer(llr, item.e, 1'b0),
                            STATUS_OK, ExpectAny, job);
        end else begin
          host_submit(i % RingCount, desc_bad(i), STATUS_BAD_DESC, ExpectAny, 0, JobPlain, 0,
                      1'b0, job);
        end
      end
      old_hi.push_back(alloc_next);
      for (int r = 0; r < RingCount; r++) ring_publish(r);
      wait_cycles(urange(100, 1500));
      service_on = 1'b0;
      while (service_busy) @(negedge clk);
      note($sformatf("reset with %0d jobs outstanding", job_table.size()));
      @(negedge clk);
      rst_n = 1'b0;
      lite_idle();
      reset_at.push_back(cycle);
      wait_cycles(urange(1, 5));
      rst_n = 1'b1;
      lite_busy = 1'b1;
      begin
        logic [1:0] resp;
        lite_read_raw(OffsetJobsDone, 0, value, resp);
        expect_equal("JOBS_DONE read in the first cycle after reset", value, 0);
      end
      lite_busy = 1'b0;
      check_reset_values();
      host_model_clear();
    end
    host_setup(3, 4, 1'b1);
    start_service(1'b1);
    for (int i = 0; i < 8; i++) begin
      job_t job;
      if (i % 2 == 1) begin
        byte llr[EMax];
        dec_case_t item = dec_cases[20 + i];
        demap(item.code, item.e, LlrClean, 0.0, 10.0, llr);
        submit_decode_llr(i % RingCount, item, 3, llr, llr_buffer(llr, item.e, 1'b0), STATUS_OK,
                          ExpectAny, job);
      end else begin
        host_submit(i % RingCount, desc_bad(i), STATUS_BAD_DESC, ExpectAny, 0, JobPlain, 0, 1'b1,
                    job);
      end
    end
    host_drain(200000);
    expect_idle(2000);

    // nothing from before a reset reaches the bus after it
    foreach (reset_at[round]) begin
      foreach (read_log[i]) begin
        if (read_log[i].cycle > reset_at[round] && read_log[i].lo >= old_lo[round] &&
            read_log[i].lo < old_hi[round]) begin
          fail($sformatf("read at 0x%0h of a ring set up before the reset at %0d", read_log[i].lo,
                         reset_at[round]));
        end
      end
      foreach (write_log[i]) begin
        if (write_log[i].aw_cycle > reset_at[round] && write_log[i].lo >= old_lo[round] &&
            write_log[i].lo < old_hi[round]) begin
          fail($sformatf("write at 0x%0h of a ring set up before the reset at %0d",
                         write_log[i].lo, reset_at[round]));
        end
      end
    end
    checks++;
  endtask

  // ENCODE jobs aborted while held and unread with RUN off, then at the encoder in each phase
  task automatic test_encode_abort();
    logic [31:0] value;
    job_t jobs[$];
    string phase_name[3] = '{"payload read", "construction", "output"};
    void'(load_encode_cases("encode_two_seg.txt"));
    start(1'b1);
    host_setup(3, 6, 1'b0);
    start_service(1'b1);
    for (int i = 0; i < 3; i++) begin
      job_t job;
      submit_encode(2, enc_cases[i], STATUS_ABORTED, job);
      jobs.push_back(job);
    end
    do begin
      reg_read(ring_reg(2, OffsetRingHead), value);
    end while (value != 1);
    wait_cycles(50);
    for (int i = 1; i < 3; i++) begin
      job_table[job_key(2, jobs[i].slot)].tag = 0;
    end
    reg_write(ring_reg(2, OffsetRingCtrl), 32'h3);
    host_drain(20000);
    reg_read(ring_reg(2, OffsetRingCtrl), value);
    expect_equal("RING_CTRL(2) after the abort of held and unread jobs", value, 32'h1);
    reg_write(OffsetCtrl, 32'h1);

    // a job that finished before the abort reached it keeps STATUS_OK and is checked in full
    for (int phase = 0; phase < 3; phase++) begin
      job_t job;
      enc_case_t item = enc_cases[phase];
      int payload_bytes = (item.a + 7) / 8;
      if (phase == 0) begin
        bus_cfg.read_latency_min = 200;
        bus_cfg.read_latency_max = 300;
      end else if (phase == 2) begin
        bus_cfg.write_latency_min = 300;
        bus_cfg.write_latency_max = 400;
      end
      submit_encode(2, item, STATUS_ABORTED, job);
      job_table[job_key(job.ring, job.slot)].alt_status = STATUS_OK;
      case (phase)
        0: wait_for("payload read issued", 0, job.src_lo, job.src_lo + 15, 20000);
        1: wait_for("payload read", 1, job.src_lo + addr_t'((payload_bytes - 1) & ~15),
                    job.src_lo + addr_t'(payload_bytes - 1), 20000);
        default: wait_for("codeword write issued", 2, job.data_lo,
                          job.data_lo + addr_t'((item.e + 7) / 8 - 1), 40000);
      endcase
      note($sformatf("encode abort in the %s phase", phase_name[phase]));
      reg_write(ring_reg(2, OffsetRingCtrl), 32'h3);
      host_drain(200_000);
      reg_read(ring_reg(2, OffsetRingCtrl), value);
      expect_equal("RING_CTRL(2) after the abort", value, 32'h1);
      bus_random();

      // the encoder serves the next jobs correctly
      for (int j = 0; j < 2; j++) begin
        job_t next;
        submit_encode_at((j == 0) ? 2 : 0, enc_cases[(3 + 2 * phase + j) % enc_cases.size()], 1'b0,
                         next);
      end
      host_drain(200_000);
    end
    engine_finish(10_000);
  endtask

  // tests that read the probes bound into gal_engine and gal_srch_store
  function automatic bit needs_probes(string name);
    return name inside {"decode_3000", "search_noise_time", "search_schedule_reuse",
                        "engine2_hit_order", "engine2_two_sizes", "engine2_stop", "engine2_reset",
                        "engine2_mixed_jobs", "engine2_stop_random"};
  endfunction

  task automatic run_test(string name);
    // a gate-level build has neither module, so these tests fail there rather than pass on
    // counts of zero
    if (needs_probes(name) && (engine_probes != EngineCount || store_probes != 1)) begin
      fail($sformatf("%s needs the engine and verdict store probes, and %0d of %0d and %0d of 1 are bound",
                     name, engine_probes, EngineCount, store_probes));
      return;
    end
    case (name)
      "search_bench": test_search_bench(0);
      "search_bench_default": test_search_bench(AbandonDefault);
      "search_cand_error": test_search_cand_error();
      "search_gather_error": test_search_gather_error();
      "search_size_repeat": test_search_size_repeat();
      "search_random": test_search_random();
      "search_two_sizes": test_search_two_sizes();
      "search_nested": test_search_nested();
      "search_abort": test_search_abort();
      "search_abort_phases": test_search_abort_phases();
      "search_cover": test_search_cover();
      "search_reset": test_search_reset();
      "search_noise_time": test_search_noise_time();
      "search_schedule_reuse": test_search_schedule_reuse();
      "threshold_halves": test_threshold_halves();
      "mixed_rings": test_mixed_rings();
      "reg_access": test_reg_access();
      "reset_first_access": test_reset_first_access();
      "bad_desc": test_bad_desc();
      "desc_fetch_error": test_desc_fetch_error();
      "ring_basic": test_ring_basic();
      "cpl_full": test_cpl_full();
      "cpl_fatal": test_cpl_fatal();
      "coal_count": test_coal_count();
      "coal_timer": test_coal_timer();
      "abort_queued": test_abort_queued();
      "reset_traffic": test_reset_traffic();
      "reset_quiet": test_reset_quiet();
      "reset_encode": test_reset_encode();
      "decode_clean": test_decode_clean();
      "decode_awgn": test_decode_awgn();
      "decode_3000": test_decode_3000();
      "decode_l1": test_decode_l1();
      "decode_n32": test_decode_n32();
      "decode_zero_llr": test_decode_zero_llr();
      "decode_rep_sat": test_decode_rep_sat();
      "decode_b2b": test_decode_b2b();
      "decode_latency": test_decode_latency();
      "front_end_time": test_front_end_time();
      "decode_abort": test_decode_abort();
      "decode_bus_error": test_decode_bus_error();
      "reads_in_flight": test_reads_in_flight();
      "split_4k": test_split_4k();
      "cpl_order": test_cpl_order();
      "bus_stress": test_bus_stress();
      "ring_priority": test_ring_priority();
      "encode_grid": test_encode_grid();
      "encode_two_seg": test_encode_two_seg();
      "encode_odd_e": test_encode_odd_e();
      "encode_bus_error": test_encode_bus_error();
      "encode_latency": test_encode_latency();
      "encode_abort": test_encode_abort();
      "desc_edges": test_desc_edges();
      "gate_smoke": test_gate_smoke();
      "decode_full_clean": test_decode_full_clean();
      "decode_class_cover": test_decode_class_cover();
      "decode_full_l1": test_decode_full_l1();
      "decode_full_zero": test_decode_full_zero();
      "decode_full_ties": test_decode_full_ties();
      "decode_full_rep_sat": test_decode_full_rep_sat();
      "decode_full_root": test_decode_full_root();
      "noise_time": test_noise_time();
      "encode_bounds": test_encode_bounds();
      "encode_latency_edges": test_encode_latency_edges();
      "encode_strobes": test_encode_strobes();
      "encode_one_write": test_encode_one_write();
      "encode_bus_errors": test_encode_bus_errors();
      "data_bus_errors": test_data_bus_errors();
      "axi_rules": test_axi_rules();
      "axi_backpressure": test_axi_backpressure();
      "encode_abort_write": test_encode_abort_write();
      "gather_in_flight": test_gather_in_flight();
      "corner_rep_order": test_corner_rep_order();
      "corner_zero_rule": test_corner_zero_rule();
      "corner_two_sizes": test_corner_two_sizes();
      "corner_abort_sizes": test_corner_abort_sizes();
      "corner_reset_async": test_corner_reset_async();
      "abort_in_flight": test_abort_in_flight();
      "abort_tail_moves": test_abort_tail_moves();
      "cpl_retry": test_cpl_retry();
      "coal_exact": test_coal_exact();
      "index_race": test_index_race();
      "tail_back": test_tail_back();
      "enable_clear": test_enable_clear();
      "fetch_order": test_fetch_order();
      "slot_reuse": test_slot_reuse();
      "lite_overlap": test_lite_overlap();
      "busy_flags": test_busy_flags();
      "bad_desc_fields": test_bad_desc_fields();
      "cpl_fields": test_cpl_fields();
      "reset_async": test_reset_async();
      "abort_sweep": test_abort_sweep();
      "engine2_hit_order": test_engine2_hit_order();
      "engine2_two_sizes": test_engine2_two_sizes();
      "engine2_stop": test_engine2_stop();
      "engine2_reset": test_engine2_reset();
      "engine2_mixed_jobs": test_engine2_mixed_jobs();
      "engine2_stop_random": test_engine2_stop_random();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
